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
| `make model` | fifteen configurations, each passing with every enabled cover point reached: snoop 130,007 states in 13 s, retry 1,343,434 in 133 s, fault 1,024,261 in 84 s, two-window containment 632,457 in 51 s, phantom-owner read 500,527 in 51 s, read under resource shortage 177,958 in 19 s, faulted partial write 48,526 in 4 s, two reads across two clears 1,222,740 in 118 s, read with a faulted partial write 1,008,887 in 93 s, phantom with `ERROR` 729,228 in 64 s, phantom with a timeout 565,770 in 69 s, two reads with relaxed and partial writes 97,775 in 7 s, three windows 827,881 in 95 s, poisoned `READ_DATA` 312,966 in 28 s, pipeline model 42,352 in 3 s, at a load average of 11 to 17. These were run one or a few configurations at a time through the same script, not as one `make model` run, and four of them before poison was added to `READ_DATA`, which their configurations do not reach. the script that `make model-faulty` runs gave the five deliberate read-gate bugs of section 12.5 of the specification, each caught with a counterexample of 10 to 24 steps |
| `make regress` | 450 runs of `test_random_mixed`, `test_phantom_dirty_lines_random` and `test_fault_mix` (seeds 1001 to 1050, three reduced builds, 66.5 minutes on 3 workers) all passed, on the RTL before the sequence hold, the quiesce acknowledge change and the merge fixes. `test_fault_mix_dense` joined the regression afterwards, and its 150 runs on the same seeds and builds gave 148 passed and 2 failed on the ordering-engine assertion `a_merge_done_expected` (small seed 1029, small_no_relaxed seed 1007). Both came from a failed line's stale record index that blocked the `GRANT_DATA` of the record's next owner, and both pass on the fixed RTL, where they run in CI. On the RTL before the retry age hold the whole regression, 600 runs of the four tests on seeds 1001 to 1050 and the three reduced builds, passed, in two parts (seeds 1001 to 1010 on 5 workers, 1011 to 1050 on 6 workers, 28 minutes in all). It has not been run since the retry age hold was added |
| `make pnr` | revision 146954c at the layout sizes, one attempt per unit: the fabric engine passes (17,233 cells, every net routed, no DRC violation, worst slack WC setup +422.4 ps, WC hold +31.3 ps, BC setup +857.2 ps, BC hold +29.5 ps, 113 minutes). Merge (4,527 cells), ordering (6,270) and control (4,964) are routed with no DRC violation and meet hold at both corners, but fail setup at WC (-49.1, -420.1 and -68.2 ps) and BC (-24.4, -192.4 and -33.2 ps) on their input-to-output paths alone. The front end was stopped in detailed routing, the buffers stopped with an error in clock-tree synthesis on hold repair at the macro inputs, and the snoop unit and read engine were not run. Details are in Physical Layout |
| `make gls` | netlist of the top at the layout sizes (86,540 cells, final RTL) in Icarus: all 17 control outputs known in every one of 205 sampled cycles from the fourth reset cycle on, when started from unknown state, and `test_incr_full_lines` (430 s) and `test_read_behind_strict_write` (889 s) pass through the home and reference models |
| CI time | `.ci/run` on a fresh clone with an empty HOME took 45 minutes on this 8-core machine, with two unit layouts running beside it: lint and elaboration of the three builds, the 13 proof tasks (all PASS) beside the test builds, 205 test cases (all passed, in 6 minutes on 8 workers), coverage, and the mutants. The half-hour aim is missed, and no 2-core run has been timed |

## Physical Layout

The default build is several hundred thousand cells, far past one layout, so
`make pnr` lays out each unit alone from one configuration
(`syn/pnr/config.mk`, with the unit's module as `AGL_UNIT`) and one SDC
(`syn/pnr/constraints.sdc`). Every unit uses the same sizes: 8 write and read
trackers, 16 line records, 16 B slots and an 8-entry AR queue, with merge and
relaxed ordering built in. Every unit port has a maximum delay of half the
2.604 ns cycle and a minimum delay of 130 ps, and a unit passes when every net
is routed, the router reports no violation, and setup and hold slack are not
negative at the WC and BC corners. Each die is sized for 40% cell utilization,
and the pins are placed on M4 and M5 at up to one per track.

The figures of this section were taken on revision 146954c. Later changes to
the ordering engine, merge engine, front end, read engine, control unit and
top are not laid out. At that revision every unit synthesizes to fewer than
40,000 cells, and besides the cell count `make pnr-synth` gives the port
bits of each unit and the endpoints reached by a path from an input port to an
output port, as listed below.

| Unit | Cells | Port bits in, out | Input-to-output endpoints | Outputs reached, from the worst input |
|---|---|---|---|---|
| merge (`agl_merge`) | 3,428 | 587, 601 | 64 | `mwr_be_o` from `wmask_rdata_i` |
| ordering (`agl_wr_order`) | 6,383 | 807, 745 | 515 | `dato_o` from `wbuf_rdata_i`, `dato_reserve_o`, `snp_query_eligible_o` and `snp_query_busy_o` from `snp_query_trk_i` |
| control (`agl_csr`) | 4,904 | 220, 43 | 1 | quiesce bit of `cfg_o` from `quiesce_req_i` |
| fabric (`agl_fab_engine`) | 13,077 | 1,411, 1,412 | 0 | |
| front end (`agl_axi_front`) | 18,337 | 708, 805 | 42 | `order_stamp_o` from `s_axi_awvalid_i`, `wbuf_waddr_o` from `trk_idx_i`, `wbuf_we_o`, `trk_pop_o` and `rec_pop_o` from `trk_avail_i` |
| snoop (`agl_snoop_hazard`) | 19,585 | 306, 208 | 22 | `grant_o`, `grant_valid_o`, `fail_valid_o`, `snp_drop_o`, `snp_force_o` and `snp_query_grant_o` from `retire_i`, `gdata_trk_o` and `gdata_live_o` from `dati_tag_i`, `line_ready_o` from `snp_valid_i` |
| read (`agl_rd_engine`) | 23,774 | 1,371, 1,327 | 516 | `rbuf_wdata_o`, `rbuf_waddr_o` and `rbuf_we_o` from `dati_i` |
| buffers (`agl_line_buffer`) | 1,309 with 19 macros | 1,930, 1,217 | 1 | `wbuf_ready_o` from `mwr_we_i` |

An input-to-output path has no time left, because its two port delays add up
to the whole cycle, so each of these endpoints fails setup in the layout
whatever the placement. Only the fabric engine has none. Registering these
outputs in the RTL, or giving such paths a port budget of their own in the
SDC, would remove the failures. Neither has been done.

The layout results are listed below. Each unit was run once (attempt 1) on two
threads, and every figure comes from `make pnr`, its report check and the
flow's logs. The placement count includes tap cells and the final count does
not. Slack is the worst over all endpoints, in picoseconds, with the failing
endpoints in parentheses, and memory is the peak of one flow step.

| Unit | Die (um) | Cells placed, final | Unrouted nets, DRC | WC setup | WC hold | BC setup | BC hold | Flow time | Peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| merge | 40.8 x 40.8 | 4,772, 4,527 | 0, 0 | -49.1 (64) | +23.0 | -24.4 (64) | +42.3 | 57 min | 2.1 GB | fails setup |
| ordering | 47.8 x 47.8 | 6,576, 6,270 | 0, 0 | -420.1 (515) | +30.2 | -192.4 (515) | +31.4 | 61 min | 2.7 GB | fails setup |
| control | 42.3 x 42.3 | 5,244, 4,964 | 0, 0 | -68.2 (1) | +13.0 | -33.2 (1) | +28.4 | 36 min | 2.3 GB | fails setup |
| fabric | 71.1 x 71.1 | 16,116, 17,233 | 0, 0 | +422.4 | +31.3 | +857.2 | +29.5 | 113 min | 5.3 GB | passes |
| front end | 82.6 x 82.6 | 20,746, none | not checked | none | none | none | none | 63 min when stopped | 5.5 GB | stopped in detailed routing |
| buffers | 118.8 x 118.8 | 6,996, none | not checked | none | none | none | none | 12 min | 0.6 GB | flow error in clock-tree synthesis |

The failing endpoints of the merge, ordering and control runs are exactly as
many as their input-to-output endpoints. Their worst paths are
`wmask_rdata_i` to `mwr_be_o` (an inverter between two port buffers),
`snp_query_trk_i` to `dato_reserve_o` (eleven gates) and `quiesce_req_i` to
`cfg_o`. Every other endpoint meets setup and hold at both corners.

The fabric engine, the one unit with no input-to-output path, passes. Its
worst setup path runs from the snoop FIFO read pointer to `snp_o`. In detailed
routing one M5 spacing violation between the `clk_i` pin and the
`fab_reqw_o[50]` pin beside it on the bottom edge stayed through 23 router
passes (about 17 minutes) before the router cleared it.

The front end was stopped in its first detailed-routing pass when time ran
out. After global routing, with no overflow, the flow reported -597.7 ps WC
setup slack on its input-to-output paths (worst `order_stamp_o`). The buffers
run ended with an error in clock-tree synthesis. Hold repair found 1,859
endpoints with hold violations, the worst -187.9 ps at the write-data pins of
the register-file macros, and stopped at the flow's limit on inserted buffers
after 1,402 of them. Its input-to-output path (`mwr_we_i` to `wbuf_ready_o`)
stood at -66.2 ps WC setup at that point. The snoop unit and read engine have
not been laid out, for lack of time, and their input-to-output paths fail
setup whatever the layout. The earlier figure for the control unit (+533 ps
WC setup) is not reproduced at this revision.

A small unit takes 36 to 61 minutes and the fabric engine took 113. In the
merge run (57 minutes), detailed routing took 46 minutes, global routing 6
minutes and every other step less than a minute. Each routing step starts with
pin access, which took 5 and 7.5 minutes, and the router then needed four
passes over 21 mm of wire. In the fabric run, pin access took 11 and 7.5
minutes and the first four router passes 62 minutes over 94 mm of wire. Both
costs follow the instance count and the wire length rather than the port
count. The pins fill at most half of the edge slots (1,188 of 3,280 for the
merge engine, 2,823 of 5,808 for the fabric engine), and repair_timing took at
most four minutes in any step. Pin access cost 0.05 to 0.09 CPU seconds per
instance in every run on this machine, the flow's own `gcd` example included.
The machine was shared with other jobs at a load of 6 to 25 on 8 cores, and
the router had 0.64 of a core on average in the merge run against 1.55 in the
ordering run and 1.66 in the fabric run. No setting of the flow was changed
for run time.

## Known issues

Each entry below is a failing test, a missed target, an unmet check or a
known weakness, with its reason. Failing tests stay in the suite and are
listed in the runners' known-issue lists.

| Item | Reason |
|---|---|
| merge window not reachable at the ports | a snoop is decided at least four cycles after it arrives, and a `GRANT_DATA` merge ends in the third cycle after its arrival, so with a home that keeps rules 3 and 4 no snoop is decided during a merge. The forced commit of a line that is merging at the decision is therefore exercised only by the ordering engine's unit tests and proof, and `agl_iocb.c_head_snoop_merging`, `agl_iocb.c_relaxed_snoop_merging` and `agl_wr_order.c_forced_after_merge` are not hit by top-level tests. Such a commit can be selected up to four cycles later than a plain forced commit, which the snoop answer proof does not model. |
| retry ages | AW acceptance is held while a retried request waits and 16,384 AWs have been accepted since its own AW (section 3.5 of the specification), which `test_retry_waits_across_age_wrap` checks. The hold bounds only requests that have been retried. A request that waits 32,768 or more AWs before its first `RETRY` (behind a slow grant or `COMP`, in a same-line chain or in the AR queue while relaxed traffic flows) can still be reissued out of age order. The assertion `a_retry_age_span` flags this in simulation. Every retried request is still reissued on its own credit grant. |
| CI time | `.ci/run` took 45 minutes on this 8-core machine while two unit layouts ran beside it, over the half-hour aim. A 2-core machine has not been timed, and it may come near the two-hour limit. |
| fault mix limits | `test_fault_mix` opens one window at a time, keeps AW and AR quiet around each clear and puts every fault on a line of its own. `test_fault_mix_dense` lifts these limits, but it binds a fault only to a request whose sender the model can name, never snoops or retries its victim lines at random, has no reset, checks the AR hold only in the cycle after a clear that closes a window, reads the window registers only after the final drain, and issues no clear while the model keeps more than 256 possible retirement orders. Where the ports do not show when a failed line retired, it accepts every order the specification allows. |
| layout | `make pnr` passes only for the fabric engine at revision 146954c. Every other unit has paths from an input port to an output port, and these fail setup under the half-cycle port budgets (merge -49.1 ps, ordering -420.1 ps and control -68.2 ps at WC, each otherwise clean, and the front end -597.7 ps after global routing). The buffers run stopped in clock-tree synthesis, where hold repair at the register-file macro data pins (worst -187.9 ps) reached the flow's buffer limit, so whether the buffers route is still unknown. The front end was stopped in detailed routing, and the snoop unit and read engine have not been laid out. Each unit is laid out alone, so paths between units and the top are not laid out, and the register-file macro has one timing model, which is used at both corners. |
| netlist simulation | `make gls` runs the netlist before placement, without delays and at the layout sizes, with two directed tests. It is outside CI. |
| snoop and reorder buffer proofs | one live grant per line and the snoop answer bound are proved only to depths 16 and 13 (unbounded runs did not finish in 20 and 10 minutes), and the reorder buffer delivery bound only at two trackers. A k-induction of one live grant per line at depth 6, with about 30 strengthening invariants in a copy of the harness that is not kept, failed its induction step on states the harness environment allows but the fabric rules forbid, and abc pdr on the same copy was stopped undecided after 20 minutes. The two lookup cycles ahead of the snoop decision are reasoned, not proved. |
| proof harness inputs | a merge done that arrives after a drop is outside the ordering proof's environment (the merge engine excludes it, and simulation checks it). The ordering proof and unit bench query only trackers that hold or receive a grant, while the snoop unit also queries a tracker whose record was still requesting at the lookup (force and drop stay low and the answer is `RELEASED`), which is reasoned, not proved. |
| protocol model gaps | the read gate is modelled with read epochs as in the bridge. No configuration checks a phantom agent with a read and a fault or with a clear, a third window with relaxed, partial or second-bridge writes, two reads of the last line, or a `COMP` that reports an error, and the RRESP of poisoned `READ_DATA` is not modelled, because the model has no R channel. The phantom-with-fault configuration leaves out the clear to stay under five minutes. |
| full-size mapping script | with the flow's speed script a full-size run spent over half an hour in ABC on four units and was stopped, so `make synth` uses the area script. |
| reset at time zero in simulation | a flop with asynchronous reset that starts in reset sees no falling edge, so its first-edge value is random until the first clock. The testbench checks outputs from the second edge. |
