# Angelica-IOCB

Angelica-IOCB is an I/O-coherent bridge from a 512-bit AXI4 slave port into a
credit-flowed, directory-based coherent fabric. NIC and storage DMA engines
write receive buffers, completion queues and doorbells through it into cached
host memory. Posted strict writes become visible at the home in AXI acceptance
order, so a consumer core never sees a flag before the data it guards.

Every AXI burst is split into 64-byte lines. A write line holds a write
tracker, asks the home for ownership of its line, and commits its data once it
holds the grant and the ordering rules allow it. A read line waits until every
older strict write has committed, reads the line from the home and returns
through a per-ID reorder buffer. The specification is `doc/interface.rst`.

```
                 +--------------------------------------------------------------+
  AXI4 AW/W/B -->| AXI front end  -->  write data / mask RAMs  <-- merge engine  |
  (512-bit)      |   |  line close                 |  commit read       ^        |
                 |   v                             v                    |        |
                 | snoop and hazard  <------>  write ordering engine    |        |
                 | (line CAM, chains,          (128 trackers, age       |        |
                 |  snoop decision)             matrix, commit pipe)    |        |
                 |   |  REQ.W / RSP.S              |  DAT.O             |        |
                 |   v                             v                    |        |
                 | fabric protocol engine (credits, retry, dispatch) ---+--------|--> REQ.W REQ.R RSP.S DAT.O
                 |   ^                                                           |<-- SNP RSP.A RSP.C DAT.I
  AXI4 AR/R  <-->| read engine (AR queue RAM, gate, 128 trackers, ROB, R gen)    |
  APB4       <-->| control and status (registers, error log, quiesce)           |
                 +--------------------------------------------------------------+
```

## Features

- AXI4 slave with 512-bit data, 8-bit IDs, INCR and WRAP bursts up to 4 KiB,
  unaligned starts, every AxSIZE, byte strobes and one relaxed-ordering bit in
  AWUSER. FIXED and illegal WRAP bursts are answered SLVERR.
- 128 write trackers, 256 line records, 256 B slots, 128 read trackers and a
  128-entry AR queue, each a parameter.
- Grant-then-commit with a single-triangle age matrix for the head, one commit
  per cycle, relaxed writes picked round robin and passing strict ones, and
  same-line chains.
- Snoop cancellation with head protection, retry with age-ordered reissue and
  a retry limit, timeouts with orphan records, and containment windows of
  strict sequence numbers after a failed write. AW acceptance is held before
  the 16-bit strict sequence can run half its range past a waiting read or an
  open window, and before the 16-bit AW count can run half its range past a
  retried request that waits for its credit grant.
- Partial-line merge engine (`MERGE_EN`) and relaxed ordering (`RELAXED_EN`),
  each removable at build time.
- APB4 registers with an 8-entry error log, interrupt, and a quiesce-and-drain
  handshake. The C register header is `sw/agl_iocb_regs.h`.
- Every AXI ready and every other output is driven from a flop.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog, one folder per unit, with `.f` file lists (`rtl/agl_iocb.f` is the top) |
| `dv/tb/`, `dv/tests/` | top-level cocotb testbenches for one bridge and for two bridges on one home, home node models, reference model and tests |
| `dv/unit/` | unit testbenches of the ordering engine, read reorder buffer and snoop unit |
| `dv/protocol/` | Murphi models of the fabric protocol and of the hazard pipeline |
| `dv/formal/` | SymbiYosys proofs of the ordering engine, the index pool, the B-slot ring, the snoop unit and the read reorder buffer |
| `dv/coverage/` | coverage report, exclusions with their reasons, test plan cover points and their bind module |
| `dv/mutants/` | mutant table (deliberate test bugs, applied to copies only) and its runner |
| `dv/gls/` | netlist simulation: register-file model, sized shell around the netlist, reset testbench and runner |
| `doc/` | specification (`interface.rst`) and design review |
| `syn/` | synthesis configuration, constraints, pre-placement report and elaboration checks, and in `syn/pnr/` the unit layout flow |
| `sw/` | C register header |

## Building and testing

The test command is the three lines below, which CI runs through `.ci/run`.

```
make -j3 lint elab
make -k -j2 -Otarget formal test coverage
make mutants
```

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices,
boolector and abc, and Python 3 with the packages in `dv/requirements.txt`
are needed. `.ci/run` installs make and the Python packages, and stops with
the names of any other tool that is missing.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, no-merge and no-relaxed builds; waivers in `rtl/agl_iocb.vlt` | yes |
| `make elab` | Yosys reads each build and checks for latches, combinational loops, multiple drivers and undriven nets | yes |
| `make test` | compiles every testbench build in parallel, then runs the unit and top-level tests, directed and random on fixed seeds, and the performance targets, on `JOBS` workers (default one per core). Every build carries line, branch and cover-point coverage | yes |
| `make coverage` | merges the coverage of the test run and prints line and branch coverage of `rtl/` per unit and in total, and the test plan cover points. It fails below 90% lines or branches, or while a cover point is unhit. Exclusions are in `dv/coverage/exclusions.tsv`, cover points in `dv/coverage/cover_points.tsv` | yes |
| `make formal` | every SymbiYosys task of `dv/formal/` must end PASS, so an undecided proof fails | yes |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy, builds it at reduced sizes and runs its catching test; fails on an unwaived survivor, a row that does not build or whose line is gone, a crash or a time-out | yes |
| `make model` | rumur on the protocol models | no |
| `make model-faulty` | copies of the message model with deliberate test bugs, each of which must fail with a counterexample | no |
| `make regress` | the four random top-level tests on seeds 1001 to 1050 on each reduced build | no |
| `make age-area` | generic Yosys mapping of the full-size age matrix alone, for its cell count | no |
| `make synth` | synthesis of the full-size build on ASAP7, unit by unit, with cells, area, flops, output drivers and slow-corner setup slack before placement per unit | no |
| `make synth-reduced` | the same at reduced sizes, with the flow's speed script | no |
| `make pnr`, `make pnr-synth` | layout, or synthesis only, of each unit at the layout sizes; `PNR_UNITS` picks units | no |
| `make gls` | synthesis of the top at the layout sizes and simulation of its netlist in Icarus | no |

Most top-level tests run on reduced sizes (32 write and read trackers, 64
records, 64 B slots, 32-entry AR queue). The performance targets, one random
run, a sweep of six directed tests and three control tests run at full size.
Verilator counts statement blocks and branch arms, so a continuous assignment
has no line of its own in the coverage figures. The specification lists no
cover points of its own, so a test plan case has one only where its stimulus
names an event that the RTL or the fabric ports show.

## Measured results

The performance figures were measured by `make test` on the default build
(full size). Each run covers at least 20,000 lines.

| Target | Measured | Required |
|---|---|---|
| strict full-line writes, one ID, 4 KiB bursts, 80-cycle grants, no snoops | 0.995 lines per cycle (`test_write_throughput`) | at least 0.9 |
| reads on 16 IDs, 100-cycle data latency | 0.994 lines per cycle (`test_read_throughput`) | at least 0.85 |
| 50/50 mix, 1 to 64 full lines per transfer | 1.877 lines per cycle, 6.7% of grants snooped, longest snoop 8 cycles (`test_mix_throughput_bursts`) | at least 1.2, no snoop over 24 cycles |
| 50/50 mix, single-line transfers | 1.853 lines per cycle, 7.0% of grants snooped, longest snoop 8 cycles (`test_mix_throughput_single`) | at least 1.2, no snoop over 24 cycles |
| 50/50 mix, single-line transfers, 150-cycle `COMP` (B-slot budget) | 1.852 lines per cycle, 7.1% of grants snooped, longest snoop 8 cycles (`test_mix_throughput_single_long_comp`) | at least 1.2, no snoop over 24 cycles |

The synthesis figures are listed below. Slack is the worst setup slack on flop
D pins and macro inputs at the slow corner before placement, against the
2.604 ns clock, and no data endpoint fails in either run.

| Run | Cells | Area (um2, with 19 macros) | Flops | Worst slack | Per unit |
|---|---|---|---|---|---|
| `make synth`, full size, area script | 911,974 | 117,456 | 99,755 | +765 ps (control) | front end +962, ordering +823, snoop +983, read +1,112, fabric +1,317, merge +1,232, buffers +1,547, control +765 ps |
| `make synth-reduced`, 32/32/64/64/32 sizes, speed script | 225,277 | 34,942 | 31,632 | +678 ps (ordering) | front end +989 (it was -838 before the W acceptance rework), snoop +1,393, read +939, fabric +1,341, merge +1,723, buffers +1,733, control +835 ps |
| `make age-area`, age matrix alone at 128 entries | 98,300 | | 8,128 | | before the single-triangle rework the same command gave 180,989 cells and 16,384 flops |

Every output is driven by a flop in both runs. The full-size run used the
RTL before the retry age hold, which adds a 16-bit count and compare to the
fabric engine, and a run on the final RTL was stopped during synthesis to
free memory for the layouts. The full-size run read the design in 1 minute
and mapped it in 36 minutes with a peak of 2.5 GB, and its worst output path
leaves 1,427 ps. The reduced run
comes from an earlier revision, before the containment-window,
head-protection, sequence-hold and quiesce changes.

Other results are listed below.

| Check | Result |
|---|---|
| `make coverage` | 171 runs merged: 98.9% of lines (1,994 of 2,016) and 99.2% of branches (587 of 592) of `rtl/`, with 160 checker lines excluded. Per unit, lines and branches: buffer 100% and 100%, common 93.3% and 97.8%, control 100% and 100%, fabric 99.1% and 97.4%, front end 99.6% and 98.9%, merge 100% and 100%, ordering 99.2% and 98.8%, read 100% and 100%, snoop 98.1% and 100%, packages and top 100% of lines with no branches. All 26 test plan cover points are hit. The remaining holes are constant functions folded at build time, the RAM model's read-during-write case and short arms in the commit select, the retry tree and the burst splitter |
| `make formal` | unbounded (abc pdr): the ordering engine at four trackers with the snoop query free to carry a grant (exactly-once in-order commit, a granted head with DAT.O credit retires within 7 cycles, every forced line, one forced during its merge included, retires forced), the index pool at 4 and 8 entries and the B-slot ring at 4 slots (no index handed out twice, every returned index was taken, free plus taken constant, allocation succeeds whenever an entry is free), and the read reorder buffer at four trackers (delivered once, after arrival, in ID order) and its delivery bound at two trackers (6 cycles with RREADY high). Bounded: one live grant per line in a four-record snoop unit to depth 16, and every decided snoop answered within 9 cycles on the decision stage to depth 13 |
| `make mutants` | 30 one-line faults (deliberate test bugs, applied to copies only), each built at reduced sizes and run against its catching test: 29 killed, and M03 survives, waived as equivalent (a reset value that is overwritten before any read). M09 left the table because the age-matrix rework removed its line, and M34 was drawn in its place. `dv/mutants/mutants.tsv` names each catching test |
| `make model` | fifteen configurations, each passing with every enabled cover point reached: snoop 130,007 states in 13 s, retry 1,343,434 in 133 s, fault 1,024,261 in 84 s, two-window containment 632,457 in 51 s, phantom-owner read 500,527 in 51 s, read under resource shortage 177,958 in 19 s, faulted partial write 48,526 in 4 s, two reads across two clears 1,222,740 in 118 s, read with a faulted partial write 1,008,887 in 93 s, phantom with `ERROR` 729,228 in 64 s, phantom with a timeout 565,770 in 69 s, two reads with relaxed and partial writes 97,775 in 7 s, three windows 827,881 in 95 s, poisoned `READ_DATA` 312,966 in 28 s, pipeline model 42,352 in 3 s, at a load average of 11 to 17. These were run one or a few configurations at a time through the same script, not as one `make model` run, and four of them before poison was added to `READ_DATA`, which their configurations do not reach. The script that `make model-faulty` runs gave the five deliberate read-gate bugs of section 12.5 of the specification, each caught with a counterexample of 10 to 24 steps |
| `make regress` | 450 runs of `test_random_mixed`, `test_phantom_dirty_lines_random` and `test_fault_mix` (seeds 1001 to 1050, three reduced builds, 66.5 minutes on 3 workers) all passed, on the RTL before the sequence hold, the quiesce acknowledge change and the merge fixes. `test_fault_mix_dense` joined the regression afterwards, and its 150 runs on the same seeds and builds gave 148 passed and 2 failed on the ordering-engine assertion `a_merge_done_expected` (small seed 1029, small_no_relaxed seed 1007). Both came from a failed line's stale record index that blocked the `GRANT_DATA` of the record's next owner, and both pass on the fixed RTL, where they run in CI. On the RTL before the retry age hold the whole regression, 600 runs of the four tests on seeds 1001 to 1050 and the three reduced builds, passed, in two parts (seeds 1001 to 1010 on 5 workers, 1011 to 1050 on 6 workers, 28 minutes in all). It has not been run since the retry age hold was added |
| `make pnr` | at the layout sizes, with the port budgets of Physical Layout: the ordering (6,289 cells), merge (4,540), control (5,139) and fabric (17,470) units pass, with every net routed, no DRC violation and positive setup and hold slack at WC and BC (worst WC setup +71.9 ps, worst hold +14.5 ps). The read engine (+405.4 ps) and the buffers (+182.9 ps) were still in detailed routing when these figures were taken. The front end and the snoop unit did not finish detailed routing (+80.2 and +18.2 ps WC setup after global routing), so `make pnr` has not passed for the whole block. Details are in Physical Layout |
| `make gls` | netlist of the top at the layout sizes (86,540 cells, final RTL) in Icarus: all 17 control outputs known in every one of 205 sampled cycles from the fourth reset cycle on, when started from unknown state, and `test_incr_full_lines` (430 s) and `test_read_behind_strict_write` (889 s) pass through the home and reference models |
| CI time | `.ci/run` on a fresh clone of the RTL-final revision bdbac70 with an empty HOME, JOBS=3 and three unit layouts beside it: lint and elaboration of the three builds clean, the 13 proof tasks PASS, 210 of 212 test cases passed in 7.3 minutes on 3 workers, and the two failures (new tests written against the home model before its refactor) pass after the fix, in the same clone. The coverage report over its 171 runs passes. Of the mutants, M03 survives as before (waived) and the other 29 are killed. The run took 84 minutes at this load, so its time says nothing about the half-hour aim, and `.ci/run` was not repeated on the final commit |

## Physical Layout

The default build is several hundred thousand cells, far past one layout, so
`make pnr` lays out each unit alone from one configuration
(`syn/pnr/config.mk`, with the unit's module as `AGL_UNIT`) and one SDC
(`syn/pnr/constraints.sdc`). Every unit uses the same sizes: 8 write and read
trackers, 16 line records, 16 B slots and an 8-entry AR queue, with merge and
relaxed ordering built in. A unit passes when every net is routed, the router
reports no violation, and setup and hold slack are not negative at the WC and
BC corners. Each die is sized for 40% utilization, except the buffers unit
at 30% with 4 um channels around its macros, and the pins are placed on M4
and M5 at up to one per track.

Every net between two units is given a point in the 2.604 ns cycle by which
its driver must settle it. The driver sees the rest of the cycle as its output
delay and each receiver sees the point as its input delay, so the two budgets
of a net always add up to exactly one cycle. A net that is not listed settles
at half the cycle, and a port of the top keeps the 40% external budget of the
top-level constraints. Several nets pass through a unit without a register,
and their points are spread along each such chain by the depth of logic on
either side, which `make pnr-synth` reports for every unit as slack per
input and output bus. The chains and their points are listed below, as
fractions of the cycle.

| Chain | Nets and points |
|---|---|
| write acceptance | tracker and record availability 0.35, `line_ready` 0.38, `wbuf_ready` 0.35 (from `mwr_we` at 0.20), then the tracker and record pops and the data buffer write 0.70 |
| order stamp | AWVALID and AWUSER at the top port 0.40, the stamp to the read engine, the ordering engine and the fabric engine 0.72 |
| snoop decision | `retire` and the snoop query 0.22, the grant, fail and query-grant outputs of the snoop unit 0.58, the ordering engine's eligible and busy answers 0.72, the snoop unit's force and drop 0.81 |
| DAT.O reservation | `dato_credit` 0.35, `dato_reserve` 0.62 |
| buffer reads | every register-file read port 0.30, then DAT.O data 0.50 and the merge write 0.55 |
| DAT.I | the fabric engine's DAT.I outputs and the snoop unit's `snp_valid` 0.25, the read buffer write 0.65, the `GRANT_DATA` tracker and live flag 0.60 |
| control | `cfg_o` (with the quiesce request passed through from its top port) 0.52 |

The hold budget of every port is 130 ps (5% of the cycle) after the clock.
The buffers unit holds register-file macros and little else, and its own
clock tree reaches them late, while the flops that face it in the other
units hang off the same balanced tree, so its port budgets are taken from the
clock at a macro rather than from the clock port.

`make pnr-synth` gives, for each unit, the cell count, the port bits, the
pairs of input and output buses joined without a register, and the worst
setup slack before placement at the slow corner under the budgets above. The
figures below are from the final RTL.

| Unit | Cells | Port bits in, out | Through pairs | Worst slack before placement |
|---|---|---|---|---|
| merge (`agl_merge`) | 3,438 | 594, 601 | 1 | +403.3 ps |
| control (`agl_csr`) | 5,053 | 219, 43 | 1 | +248.0 ps |
| fabric (`agl_fab_engine`) | 13,002 | 1,426, 1,414 | 0 | +458.9 ps |
| ordering (`agl_wr_order`) | 6,450 | 806, 745 | 11 | +157.4 ps |
| front end (`agl_axi_front`) | 18,480 | 709, 805 | 15 | +247.3 ps |
| read (`agl_rd_engine`) | 24,403 | 1,370, 1,329 | 4 | +511.8 ps |
| snoop (`agl_snoop_hazard`) | 19,777 | 305, 208 | 21 | +181.1 ps |
| buffers (`agl_line_buffer`) | 1,309 with 19 macros | 1,929, 1,217 | 1 | +293.9 ps |

The layout results are listed below. Every figure comes from `make pnr`, its
report check and the flow's logs, with two threads per run unless noted. The
placement count includes tap cells and the final count does not. Slack is the
worst over all endpoints, in picoseconds, and memory is the peak of one flow
step. The attempt counts every run of the unit under the layout
configuration, the first of which, for most units, used half-cycle budgets on
every port.

| Unit | Attempt | Die (um) | Cells placed, final | Unrouted nets, DRC | WC setup | WC hold | BC setup | BC hold | Flow time | Peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| ordering | 2 | 48.0 x 48.0 | 6,486, 6,289 | 0, 0 | +71.9 | +26.6 | +232.7 | +29.9 | 80 min | 2.8 GB | passes |
| merge | 2 (one thread) | 40.3 x 40.3 | 4,749, 4,540 | 0, 0 | +223.1 | +22.1 | +382.9 | +40.5 | 75 min | 1.9 GB | passes |
| control | 2 (one thread) | 42.4 x 42.4 | 5,287, 5,139 | 0, 0 | +187.8 | +14.5 | +256.4 | +34.2 | 85 min | 2.0 GB | passes |
| fabric | 2 | 71.3 x 71.3 | 15,840, 17,470 | 0, 0 | +199.8 | +28.0 | +425.6 | +32.8 | 128 min | 6.2 GB | passes |
| read | 1 | 94.6 x 94.6 | 25,113, none | not checked | +405.4 after global routing | | | | still in detailed routing (third router pass, 337 violations left after the second) | 6.0 GB | not finished |
| front end | 2 | 82.8 x 82.8 | 20,392, none | not checked | +80.2 after global routing | | | | 55 min in detailed routing when stopped | 5.9 GB | stopped in detailed routing |
| snoop | 1 | 81.3 x 81.3 | 19,836, none | not checked | +18.2 after global routing | | | | about 50 min in detailed routing when stopped | 5.9 GB | stopped in detailed routing |
| buffers | 4 | 136.8 x 136.8 | 20,715 with tap cells, none | not checked | +182.9 after global routing | | | | still in detailed routing (second router pass) | 0.8 GB | not finished |

The units were laid out from revision 5b226f7, whose RTL differs from the
final RTL only in the fabric engine, which gained the retry age hold, and in
two assertions of the B-slot ring that synthesis leaves out. The fabric
engine was laid out from revision 9cd50cb, which has its final RTL, and the
buffers from the revision that set their floorplan.

The ordering, merge and control units, which failed setup on their
input-to-output paths under half-cycle budgets, pass with the budgets above.
The front end and the snoop unit did not finish. Five detailed routes of
about 6 GB each and a synthesis filled the 24 GiB of the machine, and the
kernel stopped the front end's router in its first pass. The snoop unit's
router was then stopped by hand in its second pass, with 6,368 violations
left after the first, to let the others finish. Both stood at positive setup
slack after global routing, the snoop unit by only 18.2 ps on
`snp_query_valid_o`, whose compare of the queried tracker ends at the 0.22
point. Neither result shows whether these two units route clean or meet
timing after detailed routing, so `make pnr` has not passed for them.

The buffers unit needed four runs to get past global routing. The first,
in the previous work, ended in clock-tree synthesis, where hold repair at the
macro data pins reached the flow's buffer limit. With its port delays
measured from the clock at a macro, 125 to 290 hold buffers are enough. Its
global route then overflowed beside the macros at 40% utilization (104
gcell overflows) and at 30% (178), and with 30% and 4 um channels around the
macros it completes. The read engine and the buffers were still in detailed
routing when this work ended, so neither result is known.

A unit of about 20,000 cells needs about 6 GB in detailed routing, so the
machine holds three such runs at a time beside the test builds, and each
takes one to two hours on two threads at a load of 10 to 17. Each unit is
laid out alone, so the paths between units are covered only by the budgets,
and the register-file macro has one timing model, which is used at both
corners.

## Known issues

Each entry below is a failing test, a missed target, an unmet check or a
known weakness, with its reason. Failing tests stay in the suite and are
listed in the runners' known-issue lists.

| Item | Reason |
|---|---|
| merge window not reachable at the ports | a snoop is decided at least four cycles after it arrives, and a `GRANT_DATA` merge ends in the third cycle after its arrival, so with a home that keeps rules 3 and 4 no snoop is decided during a merge. The forced commit of a line that is merging at the decision is therefore exercised only by the ordering engine's unit tests and proof, and `agl_iocb.c_head_snoop_merging`, `agl_iocb.c_relaxed_snoop_merging` and `agl_wr_order.c_forced_after_merge` are not hit by top-level tests. Such a commit can be selected up to four cycles later than a plain forced commit, which the snoop answer proof does not model. |
| retry ages | AW acceptance is held while a retried request waits and 16,384 AWs have been accepted since its own AW (section 3.5 of the specification), which `test_retry_waits_across_age_wrap` checks. The hold bounds only requests that have been retried. A request that waits 32,768 or more AWs before its first `RETRY` (behind a slow grant or `COMP`, in a same-line chain or in the AR queue while relaxed traffic flows) can still be reissued out of age order. The assertion `a_retry_age_span` flags this in simulation. Every retried request is still reissued on its own credit grant. |
| CI time | `.ci/run` took 45 minutes on this 8-core machine while two unit layouts ran beside it, over the half-hour aim, and the last check run, with three jobs beside three layouts, took 84 minutes. A 2-core machine has not been timed, and it may come near the two-hour limit. |
| fault mix limits | `test_fault_mix` opens one window at a time, keeps AW and AR quiet around each clear and puts every fault on a line of its own. `test_fault_mix_dense` lifts these limits, but it binds a fault only to a request whose sender the model can name, never snoops or retries its victim lines at random, has no reset, checks the AR hold only in the cycle after a clear that closes a window, reads the window registers only after the final drain, and issues no clear while the model keeps more than 256 possible retirement orders. Where the ports do not show when a failed line retired, it accepts every order the specification allows. |
| layout | `make pnr` has not passed for the front end and the snoop unit. The front end's router was stopped by the kernel for lack of memory in its first pass and the snoop unit's was stopped by hand in its second, both after global routing at positive setup slack (+80.2 and +18.2 ps WC). The read engine and the buffers were still in detailed routing when the work ended (+405.4 and +182.9 ps WC setup after global routing). Each unit is laid out alone, so paths between units are covered only by the port budgets, and the register-file macro has one timing model, which is used at both corners. |
| netlist simulation | `make gls` runs the netlist before placement, without delays and at the layout sizes, with two directed tests. It is outside CI. |
| snoop and reorder buffer proofs | one live grant per line and the snoop answer bound are proved only to depths 16 and 13 (unbounded runs did not finish in 20 and 10 minutes), and the reorder buffer delivery bound only at two trackers. A k-induction of one live grant per line at depth 6, with about 30 strengthening invariants in a copy of the harness that is not kept, failed its induction step on states the harness environment allows but the fabric rules forbid, and abc pdr on the same copy was stopped undecided after 20 minutes. The two lookup cycles ahead of the snoop decision are reasoned, not proved. |
| proof harness inputs | a merge done that arrives after a drop is outside the ordering proof's environment (the merge engine excludes it, and simulation checks it). The ordering proof and unit bench query only trackers that hold or receive a grant, while the snoop unit also queries a tracker whose record was still requesting at the lookup (force and drop stay low and the answer is `RELEASED`), which is reasoned, not proved. |
| protocol model gaps | the read gate is modelled with read epochs as in the bridge. No configuration checks a phantom agent with a read and a fault or with a clear, a third window with relaxed, partial or second-bridge writes, two reads of the last line, or a `COMP` that reports an error, and the RRESP of poisoned `READ_DATA` is not modelled, because the model has no R channel. The phantom-with-fault configuration leaves out the clear to stay under five minutes. |
| full-size mapping script | with the flow's speed script a full-size run spent over half an hour in ABC on four units and was stopped, so `make synth` uses the area script. |
| reset at time zero in simulation | a flop with asynchronous reset that starts in reset sees no falling edge, so its first-edge value is random until the first clock. The testbench checks outputs from the second edge. |
