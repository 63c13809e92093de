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
- Grant-then-commit with an age matrix, one commit per cycle from the head,
  relaxed writes passing strict ones, and same-line chains.
- Snoop cancellation with head protection, retry with age-ordered reissue and
  a retry limit, timeouts with orphan records, and a containment window of
  strict sequence numbers after a failed write.
- Partial-line merge engine (`MERGE_EN`) and relaxed ordering (`RELAXED_EN`),
  each removable at build time.
- APB4 registers with an 8-entry error log, interrupt, and a quiesce-and-drain
  handshake. The C register header is `sw/agl_iocb_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog, one folder per unit, with `.f` file lists (`rtl/agl_iocb.f` is the top) |
| `dv/tb/`, `dv/tests/` | top-level cocotb testbenches for one bridge and for two bridges on one home, home node models, reference model and tests |
| `dv/unit/` | unit testbenches of the ordering engine, read reorder buffer and snoop unit |
| `dv/protocol/` | Murphi models of the fabric protocol and of the hazard pipeline |
| `dv/formal/` | SymbiYosys proofs of the ordering engine, the index pool, the B-slot ring, the snoop unit and the read reorder buffer |
| `dv/mutants/` | mutant table (deliberate test bugs, applied to copies only) and its runner |
| `dv/coverage/` | coverage report, exclusions with their reasons, test plan cover points and their bind module |
| `doc/` | specification and design review |
| `dv/gls/` | netlist simulation: register-file model, sized shell around the netlist, reset testbench and runner |
| `syn/` | OpenROAD flow configuration, constraints, pre-placement report and elaboration checks |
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
| `make test` | compiles every testbench build in parallel, then runs the unit and top-level tests, directed and random on fixed seeds, and the performance targets, on `JOBS` workers (default: one per core). Every build carries line, branch and cover-point coverage | yes |
| `make coverage` | merges the coverage of the last test run with `verilator_coverage` and prints line and branch coverage of `rtl/` per unit and in total, and the test plan cover points. It fails below 90% lines or branches, or while a cover point is unhit. Exclusions are listed in `dv/coverage/exclusions.tsv` and cover points in `dv/coverage/cover_points.tsv`. Run alone, it runs the tests first | yes |
| `make formal` | SymbiYosys proofs of a four-entry ordering engine, the index pool, the B-slot ring a four-record snoop unit and a four-tracker read reorder buffer; every task must end PASS, so an undecided proof fails | yes |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy, builds it at reduced sizes and runs its catching test, in parallel; fails on a survivor without a waiver, a row that does not build or whose line is gone, a crash or a time-out | yes |
| `make model` | rumur on the protocol models | no |
| `make age-area` | generic Yosys mapping of the full-size age matrix alone, for its cell count | no |
| `make synth` | OpenROAD flow synthesis and pre-placement timing of the full-size build on ASAP7 | no |
| `make synth-reduced` | the same at reduced sizes | no |
| `make regress` | `test_random_mixed`, `test_phantom_dirty_lines_random` and `test_fault_mix` on seeds 1001 to 1050 on each of the small, small_no_merge and small_no_relaxed builds, 450 runs in 1 h 41 min with 3 workers: 392 pass and 58 fail, all of them `test_fault_mix`. 52 fail on the reopened window after a clear (known issues), 1 on the ordering-engine assertion `a_merge_done_expected` (small, seed 1015), and 5 on an AW count error of the test itself, fixed during the run (4 of them pass on a rerun, the fifth fails on the reopened window). `test_fault_mix` changed twice during the run (the AW count fix, then reset ahead of a pending clear), so its seeds did not all run the same revision | no |
| `make pnr` | layout of each unit at the layout sizes, checked for routing, DRC and slack at both corners; `PNR_UNITS` picks units | no |
| `make pnr-synth` | synthesis only of each unit at the layout sizes, for cell counts | no |
| `make gls` | synthesis of the top at the layout sizes and simulation of its netlist in Icarus | no |

Most top-level tests run on reduced sizes (32 write and read trackers, 64
records, 64 B slots, 32-entry AR queue). The performance targets, one random
run, a sweep of six directed tests and three control tests run at full size.
Verilator counts statement blocks and branch arms, so a continuous assignment
has no line of its own in the coverage figures. The specification lists no
cover points of its own, so a test plan case has one only where its stimulus
names an event that the RTL or the fabric ports show. 13 cases have one or
more, bound in from `dv/coverage/agl_iocb_cover.sv` or taken from the cover
properties of the RTL.

## Measured results

The figures below were measured by `make test` on the default build (full
size). Each performance run covers at least 20,000 lines.

| Target | Measured | Required |
|---|---|---|
| strict full-line writes, one ID, 4 KiB bursts, 80-cycle grants, no snoops | 0.995 lines per cycle (`test_write_throughput`) | at least 0.9 |
| reads on 16 IDs, 100-cycle data latency | 0.994 lines per cycle (`test_read_throughput`) | at least 0.85 |
| 50/50 mix, 1 to 64 full lines per transfer, 6.7% of grants snooped | 1.877 lines per cycle, longest snoop 8 cycles (`test_mix_throughput_bursts`) | at least 1.2, no snoop over 24 cycles |
| 50/50 mix, single-line transfers, 7.0% of grants snooped | 1.853 lines per cycle, longest snoop 8 cycles (`test_mix_throughput_single`) | at least 1.2, no snoop over 24 cycles |
| 50/50 mix, single-line transfers, 150-cycle `COMP`, 7.1% of grants snooped | 1.852 lines per cycle, longest snoop 8 cycles (`test_mix_throughput_single_long_comp`, run alone) | at least 1.2, no snoop over 24 cycles |

Other results are listed below.

| Check | Result |
|---|---|
| `make model` | eight runs pass: snoop configuration 130,007 states in 20 s, retry configuration 1,343,434 states in 124 s, fault configuration 917,584 states in 293 s, two-window containment configuration 458,662 states in 70 s, phantom-owner read configuration 500,527 states in 88 s, read under resource shortage 177,958 states in 92 s, faulted partial write 39,623 states in 9 s, pipeline model 42,352 states in 13 s (load average about 20 on 8 cores, about 10 for the retry configuration) |
| `make formal` | every proof below is unbounded (abc pdr), and the run took 8 min 11 s on a shared machine. Ordering engine at four trackers: exactly-once in-order commit, and a granted head with DAT.O credit retires within 7 cycles; 10 cover points reached. Index pool (`agl_free_list`, which holds the write trackers, line records and read trackers) at 4 and 8 entries, and the B-slot ring at 4 slots: no index is handed out twice without a return, every returned index was taken, free plus taken entries stay constant, and an allocation succeeds whenever an entry is free, given that users pop only an offered index and return only a taken one; 5 cover points reached Snoop unit at four line records: no two records of one line requesting, retried, granted or committed without `COMP` at once, no counterexample to depth 16 (abc bmc3, bounded); 6 cover points reached. Snoop decision stage at four answer slots: every decided snoop answered within 9 cycles while RSP.S has a credit and the ordering engine retires a forced or busy tracker within 4 cycles, no counterexample to depth 13 (abc bmc3, bounded). Adding the two lookup cycles and the port registers, by reasoning and not by proof, gives at most 14 cycles from SNP to `SNP_RSP` for a snoop that finds a free slot Read reorder buffer with two ID lists, bursts of up to two lines and lines of up to two beats: at four trackers every delivered line was appended, has arrived, is delivered once and in the order of its ID list, proved unbounded (abc pdr, 115 s); at two trackers an arrived list head is delivered within 6 cycles in which RREADY is high, proved unbounded (5 fails); 5 cover points reached |
| `make coverage` | 109 runs merged: 98.6% of lines (1,934 of 1,961) and 98.3% of branches (562 of 572) of `rtl/`, 78 checker lines excluded. Per unit, lines and branches: buffer 100% and 100%, common 92.8% and 97.8%, control 100% and 100%, fabric 99.1% and 96.1%, front end 99.5% and 97.6%, merge 100% and 100%, ordering 99.2% and 98.9%, packages 100% (no branches), read 100% and 100%, snoop 97.2% and 97.3%, top 100% (no branches). All 18 test plan cover points are hit. Measured on a revision before the latest front-end, ordering and snoop changes |
| `make age-area` | age matrix alone at 128 entries, generic mapping: 98,300 cells, of which 8,128 flops and 90,172 gates. The same command on the revision that kept both triangles and a second pick port gave 180,989 cells, of which 16,384 flops and 164,605 gates |

The per-unit figures of `make synth-reduced` are listed below. The top row
holds the reset synchronizer and the glue outside the units.

| Unit | Cells | Area (um2) | Flops | Macros | Worst setup slack |
|---|---|---|---|---|---|
| AXI front end (`u_front`) | 33,287 | 4,701 | 5,713 | 0 | +989 ps |
| write ordering engine (`u_order`) | 24,300 | 3,230 | 3,609 | 0 | +678 ps |
| snoop and hazard unit (`u_snoop`) | 77,225 | 9,643 | 8,226 | 0 | +1,393 ps |
| read engine (`u_read`) | 48,101 | 6,345 | 7,641 | 0 | +939 ps |
| fabric protocol engine (`u_fabric`) | 32,495 | 4,304 | 4,658 | 0 | +1,341 ps |
| merge engine (`u_merge`) | 3,428 | 602 | 1,042 | 0 | +1,723 ps |
| data buffers (`u_buffer`) | 23 | 5,337 | 0 | 19 | +1,733 ps |
| control and status (`u_csr`) | 4,888 | 644 | 741 | 0 | +835 ps |
| top | 1,530 | 136 | 2 | 0 | +2,475 ps |
| design | 225,277 | 34,942 | 31,632 | 19 | +678 ps |
| `make mutants` | 30 one-line faults (deliberate test bugs on copies), each built at reduced sizes and run against its catching test: 29 killed, 1 survivor waived as equivalent (M03, a reset value that is overwritten before any read). M09 left the table because the age matrix rework removed its line, and M34 was drawn in its place. The whole table took 46 minutes on a shared machine (load average about 22), 102 minutes of CPU. After later changes to the ordering engine, the snoop decision and the read engine, their fourteen rows were run again on the newer revisions and all were killed, as was M30, which the first run had recorded as a crash because the runner did not yet read a PSLVERR check as a check. `dv/mutants/mutants.tsv` names each catching test |
| `make synth-reduced` | 32 write and read trackers, 64 records, 64 B slots, 32-entry AR queue: 207,203 cells, 33,314 um2 including 19 macros. Worst setup slack on flop D pins and macro inputs at the slow corner before placement (2.604 ns clock): -838 ps in the front end (W acceptance counter), +515 ps ordering engine, +651 ps control, +848 ps read engine, +1,242 ps snoop unit, +1,330 ps fabric engine, +1,454 ps buffers, +1,593 ps merge. An earlier run on a previous revision gave +712 ps worst |
| `make synth` | full size not finished: ABC mapping of about 873,000 gates ran for over 85 minutes and was stopped |

## Layout and netlist simulation

The default build is several hundred thousand cells, far past one layout, so
`make pnr` lays out each unit alone at reduced sizes. Every unit is built from
one configuration (`syn/pnr/config.mk`, which takes the unit's module as
`AGL_UNIT`) and one SDC (`syn/pnr/constraints.sdc`), with the sizes listed
below. `make gls` synthesizes the top at the same sizes.

| Parameter | Layout size |
|---|---|
| `WR_TRACKERS` | 8 |
| `RD_TRACKERS` | 8 |
| `LINE_RECORDS` | 16 |
| `B_SLOTS` | 16 |
| `AR_QUEUE` | 8 |
| `MERGE_EN`, `RELAXED_EN` | 1 |

The clock is 2.604 ns (384 MHz), timed at the WC and BC corners of ASAP7. A
unit port faces another unit on the same clock, so every input and output
has a maximum delay of half the cycle (1,302 ps) and a minimum delay of 130
ps. A unit passes when every signal net is routed, the detailed router ends
with no violation, and the worst setup and hold slack at both corners is not
negative. `syn/pnr/check_reports.py` reads these figures from the flow's
reports and fails when a report or a figure in it is missing.

The cell counts after synthesis at the layout sizes, measured by
`make pnr-synth`, are listed below. Every unit stays under 40,000 cells.

| Unit | Module | Cells | Port bits |
|---|---|---|---|
| AXI front end | `agl_axi_front` | 18,221 | 1,513 |
| Write ordering engine | `agl_wr_order` | 7,097 | 1,551 |
| Snoop and hazard unit | `agl_snoop_hazard` | 19,878 | 513 |
| Read engine | `agl_rd_engine` | 23,615 | 2,698 |
| Fabric protocol engine | `agl_fab_engine` | 13,077 | 2,823 |
| Data buffers | `agl_line_buffer` | 1,309 (19 macros) | 3,147 |
| Partial-line merge engine | `agl_merge` | 3,428 | 1,188 |
| Control and status | `agl_csr` | 4,996 | 263 |

The layout results, measured by `make pnr`, are listed below. Slack is the
worst slack and the total negative slack in picoseconds, timed on extracted
parasitics over every endpoint, recovery and removal checks included. Cells
exclude fill and tap cells.

| Unit | Cells | Routed | DRC | WC setup | WC hold | BC setup | BC hold | Wall time | Result |
|---|---|---|---|---|---|---|---|---|---|
| `agl_csr` | 5,079 | all 5,255 signal nets | 0 | +533.4 / 0 | +14.4 / 0 | +967.9 / 0 | +34.2 / 0 | 100 min | pass |

The other seven units have not been laid out yet (see the known issues). The
`agl_csr` layout ran before the pin-spacing line was added to
`syn/pnr/config.mk`, so its pins kept the flow's default spacing. The wall
time was taken on a shared 8-core machine with the flow limited to two
threads.

The netlist simulation runs the synthesized top (86,486 cells at the layout
sizes, before placement) in Icarus with the platform's RVT cell models,
without delays, and with `dv/gls/fakeregfile_128x64.v` for the register-file
macros. The results, measured by `make gls`, are listed below.

| Check | Result |
|---|---|
| reset from unknown state (`dv/gls/agl_reset_x_tb.sv`) | every flop, RAM word and input starts unknown. All 17 valid, ready, credit-return, link-active, quiesce-acknowledge and interrupt outputs are known from the fourth reset cycle through 200 cycles after it, and the ready, valid, credit-return and link-active outputs are low in reset. 67 s |
| `test_incr_full_lines`, seed 4 | passes through the home model and reference model, 1,000 cycles, 26 commits and 26 reads, 158 s |
| `test_read_behind_strict_write`, seed 4 | passes, 2,936 cycles, 36 commits and 36 reads, 442 s |
| run time | synthesis of the top 17 minutes, whole `make gls` 11.6 minutes with the netlist up to date, on a shared 8-core machine |

## Known issues

Each entry below is a failing test, a missed target, an unmet check or a
known weakness, with its reason. The failing tests stay in the suite and are
marked in the runners' known-issue lists.

| Item | Reason |
|---|---|
| full-size mapping script | with the flow's speed script a full-size run spent over half an hour in ABC on its first four units and was stopped, so `make synth` uses the area script while `make synth-reduced` keeps the speed script. |
| full size far past a single layout | the default build is several hundred thousand cells (age matrix alone 98,300 cells in a generic mapping), so `make pnr` must run at reduced sizes or unit by unit; it has not been run. |
| CI time | on this 8-core machine, shared with other jobs (load average 22 to 27), `.ci/run` on a fresh clone with an empty HOME took 6 minutes for lint and elaboration and 39 minutes for the proofs, tests and coverage (17 minutes of it compiling the eight testbench builds, 17 minutes in pytest with 147 passed and 1 known issue). Its mutant stage was stopped before it finished, and `make mutants` alone took 46 minutes, so CI takes about 91 minutes here, over the half-hour aim. No unloaded or 2-core run has been timed. |
| unhit cover properties | three cover properties of the RTL outside the test plan are never hit: `agl_csr.c_status_clear_race`, `agl_err_log.c_push_pop_full` and `agl_fab_engine.c_crd_return_blocks_wreq`. |
| coverage holes | the unhit lines left are constant functions that Verilator folds at build time (`agl_pick_lowest.sv`, `agl_line_cam.sv`), the read-during-write case of the RAM model, and short arms in the snoop decision, the commit select, the retry tree and the burst splitter; `build/coverage/holes.txt` lists them. |
| B-slot count checked only in the proof | `agl_b_slots` checks in simulation that a slot is not handed out while open and that a B leaves only from an open slot, but the free-plus-taken count of its ring is checked only in the formal harness, not by a concurrent assertion in the module. |
| protocol model gaps | no configuration checks a read together with a partial write and a fault, a phantom agent together with any fault, or two reads, so the AR hold after a containment clear and the two closed windows that the read gate keeps are not model-checked. |
| `make model` times under load | at a load average of about 20 on 8 cores the retry configuration was stopped at 300 s twice while proving that the drained state stays reachable, and the fault configuration took 293 s. The retry configuration passed in 124 s at a load of about 10. On a busy machine both can reach the five-minute limit. |
| snoop proofs bounded | one live grant per line is proved on a four-record snoop unit only to depth 16, and the snoop answer bound only to depth 13 on the decision stage alone (the two lookup cycles ahead of it have no stall and are not part of the proof). Unbounded runs with abc pdr did not finish in about 20 minutes (one grant per line) and 10 minutes (answer bound). |
| head answered `CANCELLED` while merging | a strict head whose `GRANT_DATA` merge is still in progress (two cycles) is not eligible in the ordering engine, so a snoop in that window is answered `CANCELLED`. The head-protection assertion leaves that window out. |
| grant carried by the snoop query | the ordering engine's own proof and unit bench tie the new query-grant input to zero, so only the snoop unit bench and the top-level tests drive it. |
| reads across two windows | `test_read_waits_across_two_windows` and `test_read_waits_across_two_clears` (reduced and full size) fail on the single-window RTL. A read stamped in a cleared window that is still held at the gate when a second window opens, or after a second clear, is answered OKAY. |
| failure right after a clear | when the first strict write after a clear fails (by `ERROR` or a timeout), the bridge reopens the cleared window instead of opening one at that write's number. CONTAIN_FIRST keeps the old first number, and a read stamped in the cleared window but accepted after the clear is answered SLVERR. `test_error_right_after_clear`, `test_timeout_right_after_clear`, `test_timeout_after_contain_clear` and `test_fault_mix` seed 51 fail on it, while `test_error_after_clear_and_write` (one good strict write between) passes. |
| merge assertion in the fault mix | `test_fault_mix` seed 1015 on the small build stops on the ordering-engine assertion `a_merge_done_expected` about three cycles after a strict partial line gets its third `GRANT_DATA`, each earlier grant having been cancelled by a snoop while an older strict write waited. `test_partial_regranted_after_snoops` and `test_contain_meets_merge` do not reproduce it, so the case is not reduced yet. |
| fault mix limits | `test_fault_mix` opens one window at a time, keeps AW and AR quiet around each clear, and puts every injected fault on a line of its own, so a clear in the cycle of an AW, a fault on a contained line and a second window under waiting reads are left to the directed tests. |
| read held across three clears | `test_read_held_across_three_clears` fails. Each strict write that fails right after a clear reopens the cleared window (CONTAIN_FIRST reads 3 where 11, 13 and 14 are expected), so read D, stamped 13 and accepted after the third clear, is answered SLVERR where the window rule needs OKAY. |
| sequence wrap under a waiting read | `test_read_waits_across_sequence_wrap` fails. Reads stamped 2 wait at the gate while 32,769 strict writes commit, then a strict write fails, and the read engine's `a_gate_ordered` assertion fires as R resumes. Strict numbers are compared modulo 2^16, and the specification does not bound how far the committed sequence may run ahead of a waiting read. |
| failure rules missing from the specification | section 8.3 does not say what a failure while a window is open does, or an `ERROR` that reaches a line of a window after its clear. `test_failure_while_window_open` and `test_error_after_clear` test the rule that such a failure opens no window and that a clear closes every open window. Both pass. |
| reorder buffer bound at four trackers | the delivery bound is proved only at two trackers. At four trackers abc pdr did not settle it in the runs made (the longest about 30 minutes), so `make formal` leaves that size out. The same bound, with a limit for full-size bursts, is checked as concurrent SVA in every simulation. |
| reset at time zero in simulation | a flop with asynchronous reset that starts in reset sees no falling edge, so its first-edge value is random until the first clock; the testbench checks outputs from the second edge. |
| layout of the units | `make pnr` has passed for `agl_csr` only. `agl_merge` was started and has no result yet, and `agl_wr_order`, `agl_fab_engine`, `agl_axi_front`, `agl_rd_engine`, `agl_snoop_hazard` and `agl_line_buffer` have not been run. The synthesis-only pass (`make pnr-synth`) has run for all eight. |
| layout port budgets | each unit is laid out alone with half-cycle budgets on its ports, so a path that crosses units is timed in two halves and the wires between units are not seen. The top itself is not laid out. |
| pin-heavy units | the fabric engine, read engine and data buffers have 2,700 to 3,150 port bits on dies sized for 40% utilization. Pin placement on every edge track is allowed for them, and it is not known yet whether they route. |
| netlist simulation coverage | `make gls` runs the netlist before placement, without delays, at the layout sizes, with two directed tests and the reset check. It is outside CI and takes about 12 minutes with the netlist built. |
