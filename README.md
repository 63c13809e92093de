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
through a per-ID reorder buffer. The ports, registers and fabric protocol are
given in the Interface Specification. This is release 1.0, and its open items
are listed under Known issues.

```
                 +----------------------------------------------------------------+
  AXI4 AW/W/B <->| AXI front end  -->  data buffers (write data,   <-- merge      |
  (512-bit)      |   |  line close      byte mask, read data and        engine    |
                 |   |                  AR queue RAMs)                    ^       |
                 |   v                    |  commit read                  |       |
                 | snoop and hazard  <-->  write ordering engine          |       |
                 | (line CAM, chains,     (128 trackers, age              |       |
                 |  snoop decision)        matrix, commit pipe)           |       |
                 |   |  REQ.W / RSP.S        |  DAT.O                     |       |
                 |   v                       v                            |       |
                 | fabric protocol engine (credits, retry, dispatch) -----+-------|--> REQ.W REQ.R RSP.S DAT.O
                 |   ^                                                            |<-- SNP RSP.A RSP.C DAT.I
  AXI4 AR/R  <-->| read engine (gate, 128 trackers, ROB, R generator)             |
  APB4       <-->| control and status (registers, error log, quiesce)             |
                 +----------------------------------------------------------------+
```

## Features

- AXI4 slave with 512-bit data, 8-bit IDs, INCR and WRAP bursts up to 4 KiB, unaligned starts, every AxSIZE, byte strobes and one relaxed-ordering bit in AWUSER. FIXED and illegal WRAP bursts are answered SLVERR.
- 128 write trackers, 256 line records, 256 B slots, 128 read trackers and a 128-entry AR queue, each a parameter.
- Grant-then-commit with a single-triangle age matrix for the head, one commit per cycle, relaxed writes picked round robin and passing strict ones, and same-line chains.
- Snoop cancellation with head protection, retry with age-ordered reissue and a retry limit, timeouts with orphan records, and containment windows of strict sequence numbers after a failed write.
- Each SNP credit returns with its snoop's answer, so at most eight snoops are inside the bridge. Forced commits leave in the order of the snoop decisions, and a snoop is answered within 16 cycles of its arrival while the bridge's DAT.O and RSP.S counters have credits (Interface Specification, section 6). A ready head that loses eight selections in a row to forced commits wins the next one.
- AW acceptance is held while the 16-bit strict sequence runs 2^14 ahead of a waiting read or an open window (Interface Specification, section 5.1). It is also held at a quarter boundary of the 16-bit AW count while a request from the quarter before is pending (section 3.7), so the reissue order after a retry is exact.
- Partial-line merge engine (`MERGE_EN`) and relaxed ordering (`RELAXED_EN`), each removable at build time.
- APB4 registers with an 8-entry error log, an interrupt and a quiesce-and-drain handshake. The C register header is `sw/agl_iocb_regs.h`.
- Every AXI ready and every other output is driven from a flop.

## Angelica-IOMMU

Angelica-IOMMU is a two-stage I/O memory management unit that is placed in
front of the bridge, or in front of any AXI4 slave. A DMA master addresses
memory with an I/O virtual address and a device ID carried in AWUSER and
ARUSER. The IOMMU finds the device's context, translates the address through
the device's stage-1 tables and the virtual machine's stage-2 tables, checks
permissions and forwards the transaction with the physical address. A
transaction that fails is answered SLVERR and recorded in a fault queue, and a
failed write contains its device so that a flag written after lost data never
becomes visible. Its downstream port matches the bridge's AXI slave port
signal for signal. The ports, formats, registers and rules are given in the
Angelica-IOMMU Interface Specification (`doc/iommu.rst`). The block is under
development, and coverage, proofs, layout and its release follow in later
work.

```
                 +-------------------------------------------------------------+
  AXI4 AW/W/B <->| AW translation queue --+--> write data router --------------|--> AXI4 AW/W/B
  (IOVA, device) |   (16, in order)       |    (forward or drain per AW)       |    (PA, to the bridge)
                 |        |  ^            v                                     |
                 |        v  |     response unit (per-ID counters, local  <-----|--- B / R
                 |   IOTLB (64, two lookup ports)   SLVERR responses, drain)    |
                 |        ^  |            ^                                     |
  AXI4 AR/R  <-->| AR translation queue --+-- read gate ----------------------- |--> AXI4 AR/R
                 |        |  ^                                                  |
                 |        v  |                                                  |
                 |   table walker (8 slots, nested walks) <-> walk caches  -----|--> walk port (AR/R)
  APB4       <-->| control and status (registers, fault queue, containment,    |
  irq_o      <-- |   invalidation sequencer, event counters)                   |
                 +-------------------------------------------------------------+
```

### Features

- AXI4 slave with 512-bit data, 8-bit IDs and 64-bit IOVAs, a 16-bit device ID and the relaxed-ordering bit in AWUSER, and the device ID in ARUSER. The downstream AXI4 master matches the bridge's slave port, and the read-only walk port fetches one 64-byte line per table read with up to 8 reads outstanding.
- Device contexts in a table at `DCT_BASE`, stage 1 and stage 2 each off, three-level or four-level, with 4 KiB, 2 MiB and 1 GiB pages at both stages and nested walks.
- A 64-entry IOTLB with two lookup ports, a 16-entry context cache, a 16-entry stage-1 walk cache and a 32-entry stage-2 TLB. A hit whose permissions fail walks again, so every fault record is exact.
- Two translation queues of 16 that translate out of order and issue in order, with walks joined per device and page. Reads wait behind older strict writes, and behind relaxed writes until their translation is known.
- Per-ID response order across forwarded and terminated transactions, with an R mux that may switch at any beat.
- Six invalidation commands with an epoch and a completion that waits only for the traffic that could use a removed entry.
- A 16-record fault queue, containment of a device after a failed write in an 8-entry table with an all-devices fallback, five event counters and a level interrupt. The C register header is `sw/agl_iommu_regs.h`.
- Every size is a parameter. Every output is driven from a flop.

### Measured results

The IOMMU figures are listed below. Each performance run uses the full-size build, covers at least 20,000 lines and asserts its target.

| Check or target | Result | Make target | Revision |
|---|---|---|---|
| IOTLB hits, single-line reads and writes 50/50 on 16 IDs (target at least 1.8 lines per cycle, hit latency at most 4 cycles on AW and AR and 2 on B and R) | 1.979 lines per cycle, 20,480 lines in 10,350 cycles, hit latency 4 cycles to downstream AW and AR valid and 1 cycle to upstream B and R valid (`test_hit_throughput`) | `make test` | 17acf14 |
| Writes in 4 KiB bursts on one ID, each to a new page, nested four-level stages, 4 KiB stage-1 and 2 MiB stage-2 pages, walk caches warm (target at least 0.9 lines per cycle) | 0.994 lines per cycle, 20,480 lines in 320 bursts, 1.00 walk read per burst (`test_nested_write_bursts`) | `make test` | 17acf14 |
| Reads in 4 KiB bursts on 16 IDs, each to a new page, the same tables (target at least 0.85 lines per cycle) | 0.989 lines per cycle, 20,480 lines in 320 bursts, 1.00 walk read per burst (`test_nested_read_bursts`) | `make test` | 17acf14 |
| Cold nested walk with two four-level stages (target within 25 table reads, each adding at most 8 cycles) | 25 table reads, but up to 10 cycles added for the first read, so the target is missed (`test_cold_nested_walk`, a known issue) | `make test` | 17acf14 |
| Bridge targets with the IOMMU in front on IOTLB hits (writes at least 0.9, reads at least 0.85 lines per cycle) | writes 0.995 and reads 0.994 lines per cycle, 20,480 lines each (`test_write_throughput_through_iommu`, `test_read_throughput_through_iommu`) | `make test` | 17acf14 |
| Tests | 452 cases of both blocks: 451 passed and the known issue `test_cold_nested_walk` failed, in 8.3 minutes on 4 workers. The IOMMU's share is 65 top-level cases, 66 walker and response unit bench cases, 10 system cases and 74 tests of the reference model | `make test` | 0f0f599 |
| Lint and elaboration of the full and reduced builds | clean | `make lint`, `make elab` | 17acf14 |
| Full-size synthesis (no negative setup slack at 2.604 ns) | 304,836 cells, 41,816 um2, 42,307 flops, no macros, worst setup slack on flop D pins before placement at the slow corner +706.2 ps (AR queue). Per unit: AW queue +755.5, AR queue +706.2, IOTLB +954.6, walker +1,011.2, walk caches +975.3, write data router +1,130.1, response unit +820.3, control +913.7 ps. No data endpoint fails, every output is driven by a flop, and the worst output path leaves 1,332.9 ps. Mapped in 24 minutes with the speed script | `make synth-iommu` | bebaed7 |
| Invalidation model | both configurations pass with every cover point reached: one write and two reads 1,058,810 states in 150 s, two writes and one read 1,056,904 states in 131 s | `make model MODEL_RUNS=iommu_inv.m` | 2de89bf, run before a three-line comment of that revision was added |
| Deliberate model bugs | all 12 deliberate test bugs of the invalidation model (section 14.4 of the Angelica-IOMMU Interface Specification, each applied to a copy) are caught with counterexamples of 7 to 17 steps | `make model-faulty MODEL_BUGS=iommu_inv.m` | 2de89bf, as above |
| Mutants (30 faults, at most two waived) | 30 one-line faults drawn across the seven units (deliberate test bugs, applied to copies only), every row run in `make mutants`. 24 are killed by tests. M03, M05 and M25 change only a reset value and are proved equivalent to the original from reset by SymbiYosys, each on a miter of its module and the mutated copy (`dv/mutants/equiv/`): M05 at DEPTH 16, M25 at full width, and M03 in the write and the read queue at DEPTH 2. Each proof fails on a row of the same module that tests kill (M24, M04, M01). M06 and M08 (the IOTLB's choice of victim) and M23 (the response mux's first source after reset) survive every test: M06 and M23 are waived, and M08 is a known issue. In CI the table printed 24 killed, 3 proved equivalent, 2 survived and waived and 1 survived and known, with every proof's control found not equivalent, in 16 minutes on 8 jobs | `make mutants` (in `.ci/run`) | a8e7c94 |

### Known issues

| Item | Reason |
|---|---|
| cold walk, first read | `test_cold_nested_walk` fails and is listed as a known issue. A cold nested walk makes 25 table reads 5 cycles apart and broadcasts 7 cycles after the last read returns, but 10 cycles pass from the upstream AR to the first walk read (IOTLB lookup, walk request and grant, context step), over the 8 cycles per read of the target. The walk as a whole is within 25 reads of 108 cycles. |
| surviving IOMMU mutants | M06 and M08 change only which valid entry a fill replaces in a full IOTLB, and M23 only which source the response mux takes first when a local and a downstream response of another ID first wait together after reset. The specification leaves both free (Angelica-IOMMU Interface Specification, sections 5.1 and 6.4), so no test of it can see them, and they are not equivalent. `test_tlb_thrash`, `test_reset_with_local_responses` and the response unit bench's `meetings_after_resets` were written against them, check rules of the specification and pass, and the mutants survive them (M06 and M08 raise EVT_MISSES by about 17 percent in the thrash). Two rows are waived, so M08 stays in the table as a known issue beyond the two waivers. |
| equivalence proofs | The reset-value proofs compare internal payload ports of a unit only while their valid is high (the translation queue's lookup, walk, fault, local response and route payloads, the front end's line and write-buffer payloads), because those registers hold no reset. That no consumer reads them otherwise was read in part, not proved. M03 of the IOMMU is proved at DEPTH 2 and 4, and DEPTH 16 gave no verdict within 15 minutes. The bridge's M03 is proved at the front end with B_SLOTS 4 by k-induction at depth 2 with strengthening assertions. The splitter's second placement, in the read engine, leaves `line_first_o` unread, which was read, not proved. eqy was tried on these rows and is not used: its default sat strategy passed rows that tests kill (its initial-state options contradict each other after `formalff -ff2anyinit`), and its sby strategy compares next-state functions from any state, which a reset-value fault changes by construction. |
| coverage, proofs and layout | IOMMU line, branch and cover-point coverage is not merged or gated, no SymbiYosys proof of the IOMMU exists, and the IOMMU has not been laid out. These follow in later work. |
| model checks | The reference model accepts a superset of what the specification allows where an outcome depends on cache state it does not track: it counts every walk it considered as a possible fill, does not exclude fills of old-epoch walks and does not model the removal of overlapping IOTLB entries, so some stale uses would pass. It infers terminations from the ports, takes invalidation completion at the register read that sees BUSY low, checks the interrupt only when it changes, and does not check EVT_MISSES or EVT_WALK_READS exactly. Where a faulting write's termination was not seen, or it may have been contained instead, the model keeps both outcomes open for each later transaction that it may contain, directly or through the all-devices fallback, and judges each such transaction alone, so a set of outcomes that no single order of terminations and clears gives can pass. CONT_STATUS and CONT_DEVICE_i are still checked against one replay that takes every such write as a fault terminated at the edge that revealed it, so a read of them can fail where the specification allows the value. The three 20,000-line performance runs compare each downstream address with the model's translation of its page instead of running the full checker, which is too slow at that length. |
| invalidation model size | The invalidation model has no configuration with both queues full, and leaves out faults, re-walks after a failed permission check, containment, local responses, write data, more than one AXI ID, downstream backpressure, more than one mapping change per run and more than one walk slot (Angelica-IOMMU Interface Specification, section 14). |
| walk request order | A translation queue holds its walk request until it is granted, so an older entry that starts waiting later waits behind it, and a request whose entry has left through containment still takes a walk that serves nobody. |
| system test limits | The system test keeps the containment table at 8 entries and reads CONT_STATUS only after traffic has drained, has no reset test and no relaxed flag, and serves the page tables from their own memory model. |
| FIXED and malformed WRAP bursts through both blocks | The IOMMU forwards FIXED and malformed WRAP bursts, and the bridge answers them SLVERR without opening containment (Interface Specification, section 8.3), so a strict flag written after such a data write is committed. Each block follows its own specification, but the pair does not keep a flag behind its data for these bursts. |
| response rate near terminations | While a local response waits for older responses of its ID, the response unit samples each downstream B or R a cycle before taking it, which halves the downstream response rate of that channel until the local response has gone. |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog, one folder per bridge unit and `rtl/iommu/` for the IOMMU, with `.f` file lists (`rtl/agl_iocb.f` and `rtl/agl_iommu.f` are the tops) |
| `dv/tb/`, `dv/tests/`, `dv/unit/` | bridge cocotb testbenches (one bridge, two bridges on one home, ordering engine, read reorder buffer, snoop unit), home models, reference model and tests |
| `dv/iommu/`, `dv/system/` | IOMMU reference model with its own tests, top-level testbench, walker and response unit benches, and the system test of the IOMMU in front of the bridge |
| `dv/protocol/`, `dv/formal/` | Murphi models of the fabric protocol, the hazard pipeline and IOMMU invalidation, and SymbiYosys proofs of the ordering engine, index pool, B-slot ring, snoop unit and read reorder buffer |
| `dv/coverage/`, `dv/mutants/`, `dv/gls/` | coverage exclusions and cover points, the two mutant tables (deliberate test bugs, applied to copies only), their runner and the equivalence proofs of rows that tests cannot kill, and the netlist simulation |
| `doc/` | Interface Specification (`interface.rst`), Angelica-IOMMU Interface Specification (`iommu.rst`), Design Review (`design_review.rst`) and Physical Layout (`physical.rst`) |
| `syn/`, `sw/` | synthesis and elaboration scripts and constraints, the unit layout flow in `syn/pnr/`, and the C register headers |

## Building and testing

The test command is the three lines below, which CI runs through `.ci/run`.

```
make -j3 lint elab
make -k -j2 -Otarget formal test coverage
make mutants
```

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices, boolector and abc, and Python 3 with the packages in `dv/requirements.txt` are needed. `.ci/run` installs make and the Python packages, and stops with the names of any other tool that is missing.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the bridge's default, no-merge and no-relaxed builds and the IOMMU's full and reduced builds, with waivers in `rtl/agl_iocb.vlt` and `rtl/agl_iommu.vlt` | yes |
| `make elab` | Yosys reads each build and checks for latches, combinational loops, multiple drivers and undriven nets | yes |
| `make test` | builds every testbench in parallel, then runs the unit, top-level and system tests of both blocks and the IOMMU reference model's own tests (directed, random on fixed seeds, performance targets) on `JOBS` workers (default one per core), with line, branch and cover-point coverage in every build | yes |
| `make coverage` | merges the coverage of the bridge's test runs and prints line and branch coverage of the bridge's `rtl/` per unit and in total, and the cover points. It fails below 90% lines or branches or while a cover point is unhit. Exclusions are in `dv/coverage/exclusions.tsv`, cover points in `dv/coverage/cover_points.tsv`. The IOMMU's coverage is not merged yet | yes |
| `make formal` | every SymbiYosys task of `dv/formal/` must end PASS, so an undecided proof fails | yes |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` and `dv/mutants/mutants_iommu.tsv` to a copy, builds it at reduced sizes and runs its catching test, or, for a row with a proof, proves it equivalent with `dv/mutants/equiv.py` and checks that the proof fails on its control row. It prints the counts of each table and fails on a survivor that is neither waived nor a known issue, more than two waivers, a proof that does not pass or whose control passes, a row that does not build or whose line is gone, a crash or a time-out | yes |
| `make model` | rumur on the protocol models of both blocks (`MODEL_RUNS` picks configurations) | no |
| `make model-faulty` | copies of the message model and the IOMMU invalidation model with deliberate test bugs, each of which must fail with a counterexample (`MODEL_BUGS` picks bugs) | no |
| `make regress` | the four random top-level tests on seeds 1001 to 1050 on each reduced build | no |
| `make age-area` | generic Yosys mapping of the full-size age matrix alone, for its cell count | no |
| `make synth` | synthesis of the full-size build on ASAP7, unit by unit, with cells, area, flops, output drivers and slow-corner setup slack before placement | no |
| `make synth-reduced` | the same at reduced sizes, with the speed script of the flow | no |
| `make synth-iommu` | the same for the full-size IOMMU, with the speed script | no |
| `make pnr`, `make pnr-synth` | layout, or synthesis only, of each unit alone at the layout sizes from one configuration and one SDC (Physical Layout, section 1). `PNR_UNITS` picks units | no |
| `make gls` | synthesis of the top at the layout sizes and simulation of its netlist in Icarus | no |

Most top-level tests run at reduced sizes (32 write and read trackers, 64 records, 64 B slots, 32-entry AR queue). Most IOMMU tests run at reduced sizes too (translation queues of 4, 8 IOTLB entries, 2 walk slots, walk caches of 2, 2 and 4, 2 local responses, `OUTSTANDING` 8, 4 fault records, 2 containment entries), and its performance runs, one random run and four directed tests run at full size. The performance targets, one random run, a sweep of six directed tests and three control tests run at full size. Verilator counts statement blocks and branch arms, so a continuous assignment has no line of its own in the coverage figures. The specification lists no cover points of its own, so a test plan case has a cover point only where its stimulus names an event that the RTL or the fabric ports show.

## Measured results

The results are listed below. The revision is the commit measured. The RTL of the bridge last changed at revision 82ef304 (SNP credit returned with the answer, snoop stage), b02c49d (commit select with DAT.O credit and head turn) and 5c136df (forced commits in decision order), and later commits change only documents, tests, proofs, comments and simulation checks. A row measured on an earlier revision (the reduced synthesis, the regression, the protocol models and the age matrix) predates those changes and the earlier ones to the snoop unit and the read trackers. The performance runs use the full-size default build, cover at least 20,000 lines each and assert their targets.

| Check or target | Result | Make target | Revision |
|---|---|---|---|
| Strict full-line writes, one ID, 4 KiB bursts, 80-cycle grants, no snoops (target at least 0.9 lines per cycle) | 0.995 lines per cycle, 20,480 lines (`test_write_throughput`) | `make test` | 7910767 |
| Reads on 16 IDs, 100-cycle data latency (target at least 0.85 lines per cycle) | 0.994 lines per cycle, 20,480 lines (`test_read_throughput`) | `make test` | 7910767 |
| 50/50 mix, 1 to 64 full lines per transfer (target at least 1.2 lines per cycle, no snoop over 24 cycles) | 1.877 lines per cycle, 20,523 lines, 6.7% of grants snooped, longest snoop 8 cycles (`test_mix_throughput_bursts`) | `make test` | 7910767 |
| 50/50 mix, single-line transfers (same target) | 1.853 lines per cycle, 20,480 lines, 7.0% of grants snooped, longest snoop 8 cycles (`test_mix_throughput_single`) | `make test` | 7910767 |
| 50/50 mix, single-line transfers, 150-cycle `COMP` for the B-slot budget (same target) | 1.852 lines per cycle, 20,480 lines, 7.1% of grants snooped, longest snoop 8 cycles (`test_mix_throughput_single_long_comp`) | `make test` | 7910767 |
| Lint and elaboration of the three builds | clean | `make lint`, `make elab` | 7910767 |
| Test cases | 486 cases of both blocks: 485 passed and the IOMMU's known issue `test_cold_nested_walk` failed as expected, in 8.6 minutes on 4 workers beside the proofs | `make test` (in `.ci/run`) | a8e7c94 |
| Coverage (target 90% of lines and of branches, every cover point hit) | 212 runs merged: 99.0% of lines (2,090 of 2,112) and 99.2% of branches (623 of 628) of `rtl/`, with 272 checker lines excluded. Lines and branches per unit: buffer 100% and 100%, common 94.2% and 98.0%, control 100% and 100%, fabric 99.2% and 97.6%, front end 99.6% and 98.9%, merge 100% and 100%, ordering 99.2% and 98.9%, read 100% and 100%, snoop 98.1% and 100%, packages and top 100% of lines with no branches. All 29 cover points are hit (the same figures again on a8e7c94). The remaining holes are constant functions folded at build time, the read-during-write case of the RAM model and short arms in the commit select, the retry tree and the burst splitter | `make coverage` | 7910767 |
| Proofs | all 16 tasks PASS. Unbounded (abc pdr): the ordering engine at four trackers with the snoop query free to carry a grant (exactly-once in-order commit, a granted head with DAT.O credit retires within 7 cycles, every forced line retires forced, one forced during its merge included, with strengthening invariants on the forced queue and the head turn that are proved with them), the index pool at 4 and 8 entries and the B-slot ring at 4 slots (no index handed out twice, every returned index was taken, free plus taken constant, allocation succeeds whenever an entry is free), the read reorder buffer at four trackers (delivered once, after arrival, in ID order) and its delivery bound at two trackers (6 cycles with RREADY high). Bounded (abc bmc3) at four trackers: a ready head retires within 6 cycles counted while a DAT.O credit is free or not needed, to depth 20, and forced commits are selected in the order of their forces, with head turns at least two in-order selects apart, to depth 16. By k-induction (yices, depth 18): every snoop is answered within 16 cycles of its arrival on SNP while the bridge's DAT.O and RSP.S counters have credits in its first 16 cycles, and a parked snoop retires within 12 cycles of its decision while DAT.O has credits, with the fabric engine's SNP input, snoop stage, SNP credit return and RSP.S counter and the decision stage with eight answer slots, and a home that may withhold RSP.S and DAT.O credits for any stretch. A cover run reaches a snoop answered behind seven others after a lack. Bounded: one live grant per line in a four-record snoop unit to depth 16. A version of the snoop harness that still modelled the snoop FIFO and the admission limit found a 38-step trace on the revision before the SNP credit change, and the head bound fails at step 13 on the revision before the commit select change | `make formal` | a7a0414 |
| Mutants (30 faults, at most two waived) | 31 rows (deliberate test bugs, applied to copies only): the 30 drawn and M07, which left the table unrun when the select rework rewrote its line and is restored with its original fault on the line that took over its job. 30 are killed by tests (M07 by the ordering engine's assertion `a_merge_done_expected` in its unit bench), and M03 is proved equivalent from reset at the front end (`front_walk`), so no row is waived. M09, M12, M13 and M22 left the table, each killed, when their lines were removed, and M32 to M35 were drawn in their places. `dv/mutants/mutants.tsv` names each catching test or proof. In CI the table printed 30 killed and 1 proved equivalent, with the proof's control found not equivalent, in 6 minutes on 8 jobs | `make mutants` (in `.ci/run`) | a8e7c94 |
| CI time (aim half an hour) | `.ci/run` on a fresh clone with an empty HOME passed in 47 minutes on eight cores with no other run beside it: the tests took 9 minutes, the proofs 25 beside them (the forced order task 13 minutes and the snoop bound 6), the bridge's mutant table 6 and the IOMMU's 16 | `.ci/run` | a8e7c94 |
| Protocol models | all twenty configurations pass, each with every enabled cover point reached and under the five-minute limit: snoop 130,007 states in 24 s, retry 1,343,434 in 246 s, fault 1,024,261 in 154 s, two-window containment 632,457 in 100 s, phantom-owner read 500,527 in 88 s, read under resource shortage 177,958 in 20 s, faulted partial write 48,526 in 5 s, two reads across two clears 1,222,740 in 92 s, read with a faulted partial write 1,008,887 in 79 s, phantom with `ERROR` 729,228 in 64 s, phantom with a timeout 565,770 in 42 s, two reads with relaxed and partial writes 97,775 in 7 s, three windows 827,881 in 91 s, poisoned `READ_DATA` 312,966 in 28 s, phantom read with `ERROR` and a clear 1,575,810 in 141 s, `COMP` with error 1,007,202 in 124 s, two reads of the last line 313,085 in 25 s, phantom read with a timeout and a clear 2,283,882 in 184 s, three windows with a relaxed write 1,667,077 in 158 s, pipeline model 42,352 in 2 s. One run of the target, 91 minutes in all with the verifier builds, at a load average of 8 to 19 beside the layouts | `make model` | 843ed1e |
| Deliberate model bugs | all ten deliberate test bugs of the Interface Specification, section 12.5 (five read-gate bugs and one bug for each of the five newest configurations, each applied to a copy of the model) are caught, each with a counterexample of 6 to 25 steps. 23 minutes in all | `make model-faulty` | 843ed1e |
| Regression (every run passes) | 600 runs of `test_random_mixed`, `test_phantom_dirty_lines_random`, `test_fault_mix` and `test_fault_mix_dense` on seeds 1001 to 1050 and the three reduced builds all passed, in 59.7 minutes on 3 workers beside five unit layouts and a synthesis | `make regress` | 97c75b8 |
| Full-size synthesis (no negative setup slack at 2.604 ns, no failing endpoint, every output from a flop, each checked by the target) | 940,847 cells, 121,079 um2 with 19 macros, 103,306 flops, worst setup slack on flop D pins and macro inputs before placement at the slow corner +665.5 ps (control). Per unit: front end +961.6, ordering +800.6, snoop +1,043.7, read +1,035.3, fabric +1,205.3, merge +1,148.7, buffers +1,547.4, control +665.5 ps. No data endpoint fails, every output is driven by a flop, and the worst output path leaves 1,421.8 ps. Mapped with the area script beside unit layouts, formal runs and a test run, 2.6 GB peak. The control unit did not change since the previous run (+744.0 ps), so its figure moved with the mapping alone | `make synth` | 0971c89 with the forced queue of 5c136df |
| Reduced synthesis (32/32/64/64/32 sizes, speed script) | 225,703 cells, 35,010 um2 with 19 macros, 31,886 flops, worst setup slack +736.1 ps (ordering). Per unit: front end +1,058.2, ordering +736.1, snoop +1,283.5, read +940.8, fabric +1,159.8, merge +1,461.0, buffers +1,712.0, control +918.4 ps. No data endpoint fails and every output is driven by a flop. 14 minutes in all | `make synth-reduced` | 26ed841 |
| Age matrix alone at 128 entries | 98,300 cells and 8,128 flops, against 180,989 cells and 16,384 flops before the single-triangle rework | `make age-area` | b1762d1, and 976fe15 before it |
| Layout at the layout sizes (every net routed, no DRC violation, no negative setup or hold slack at WC and BC, hold checked on both sides of every net between units) | every unit passes: front end (22,973 cells), merge (5,586), control (5,451), ordering (7,988), buffers (8,944 with 19 macros), fabric (18,017), read (31,981) and snoop (21,293), with worst WC setup +25.2 ps (snoop) and worst hold +0.4 ps (ordering and read, BC). Details are in the Physical Layout document, section 4 | `make pnr` | merge and control 0a37bc4, buffers 74b8a22 (same RTL as 5aa2a20), read 5aa2a20, front end 271ee21, fabric and snoop 5e0df76, ordering 0971c89 with the forced queue of 5c136df, each with the RTL and flow settings of the current revision |
| Netlist simulation | netlist of the top at the layout sizes (87,007 cells) in Icarus: started from unknown state, all 17 control outputs are known in every one of 205 sampled cycles from the fourth reset cycle on, and `test_incr_full_lines` (58 s) and `test_read_behind_strict_write` (160 s) pass through the home and reference models. About 10 minutes in all | `make gls` | da34610 |

## Known issues

Each entry below is a failing test, a missed target, an unmet check or a known weakness, with its reason. Failing tests stay in the suite and are listed in the known-issue lists of the runners.

| Item | Reason |
|---|---|
| merge window not reachable at the ports | A snoop is decided at least four cycles after it arrives, and a `GRANT_DATA` merge ends in the third cycle after its arrival, so with a home that keeps rules 3 and 4 of the fabric protocol (Interface Specification, section 3.5) no snoop is decided during a merge. The forced commit of a line that is merging at the decision is therefore exercised only by the unit tests and proof of the ordering engine, and `agl_iocb.c_head_snoop_merging`, `agl_iocb.c_relaxed_snoop_merging` and `agl_wr_order.c_forced_after_merge` are not hit by top-level tests. Such a commit can be selected up to four cycles later than a plain forced commit, and the snoop answer proof assumes that no owner is merging at its decision, so this case is outside the proof. |
| CI time | `.ci/run` on a fresh clone of a8e7c94 with an empty HOME passed in 47 minutes on eight cores, 36 minutes less than the 83 of a7a0414 with the same proofs, which took 25 minutes this time against about 50. The longest parts are the bounded forced order proof of the ordering engine (13 minutes at depth 16), the snoop proofs, which run one after another, and the IOMMU's mutant table (16 minutes, most of it the three surviving rows running every reduced-size IOMMU test). The two-hour limit on a two-core machine was not measured, and the half-hour aim is missed. |
| fault mix limits | `test_fault_mix` opens one window at a time, keeps AW and AR quiet around each clear and puts every fault on a line of its own. `test_fault_mix_dense` lifts these limits, but it binds a fault only to a request whose sender the model can name, never snoops or retries its victim lines at random, has no reset, checks the AR hold only in the cycle after a clear that closes a window, reads the window registers only after the final drain, and issues no clear while the model keeps more than 256 possible retirement orders. Where the ports do not show when a failed line retired, it accepts every order the specification allows. |
| timeout test limits | The timeout tests check the error log only up to its eight entries and the overflow bit in each round, so a line beyond the eighth is checked through its response alone. They allow 10 cycles between a request at the port and the start of its wait, test no timed-out retried read, and change TIMEOUT only while the bridge is idle. |
| reissue order checks | The reissue order tests judge each credited request against the requests retried at least 16 cycles before its `CRD_GRANT`, not against the take-up edge of section 3.5, rule 6 of the Interface Specification, so a pick that is late by fewer than 16 cycles passes. REQ.W and REQ.R are not ordered against each other, so a credited write and a credited read that could have answered their credit grants in either order are accepted in either order. The write-first rule for equal ages (section 3.7) is checked only with one credit grant outstanding at a time (`test_reissue_order_equal_ages`). |
| layout | Each unit is laid out alone, so paths between units are covered only by the port budgets. The hold budget assumes that the assembled block brings the clock to the clock ports of two units that share a net within 40 ps of each other, which no run checks. One SDC serves both corners, so WC hold is timed against the 100 ps arrival and costs up to 6,686 hold cells in a unit (read). The register-file macro has one timing model, which is used at both corners. |
| netlist simulation | `make gls` runs the netlist before placement, without delays and at the layout sizes, with two directed tests. It is outside CI. |
| snoop and reorder buffer proofs | One live grant per line is proved only to depth 16 (an unbounded run did not finish in 20 minutes), and the delivery bound of the reorder buffer only at two trackers. The snoop answer bound is proved on the decision stage and the fabric engine under four assumptions that are not proved: the lookup takes two cycles as in the snoop unit, the ordering engine selects one forced tracker per cycle with a DAT.O credit in force order apart from head turns (checked on the engine only at four trackers and to depth 16), a busy owner joins an older snoop's tracker or was selected one or two cycles before, and no owner is merging at its decision. The head bound and the forced order of the ordering engine are bounded proofs, because abc pdr did not settle them in five minutes. The snoop unit's own answer assertion (a_snp_answer_bound) stops counting past 8 cycles of retire wait, while the proof shows 12 reachable with credits, so that unit check is weaker than its bound and the exact bound is checked only at the fabric ports (a_snoop_port_bound). A k-induction of one live grant per line at depth 6, with about 30 strengthening invariants in a copy of the harness that is not kept, failed its induction step on states that the harness environment allows but the fabric rules forbid, and abc pdr on the same copy was stopped undecided after 20 minutes. |
| proof harness inputs | A merge done that arrives after a drop is outside the environment of the ordering proof (the merge engine excludes it, and simulation checks it). The ordering proof and unit bench query only trackers that hold or receive a grant, while the snoop unit also queries a tracker whose record was still requesting at the lookup (force and drop stay low and the answer is `RELEASED`), which is reasoned, not proved. |
| head turn and forced order at the ports | A forced commit waits for at most the older forced commits and one head turn, and a ready head for at most RX_CREDITS forced commits in a row. With DAT.O credits scarce and snoops steady, forced commits still take most credits, so the head commits about once per nine credits, which `test_data_head_forced_commits` checks only against the turn count. `agl_snoop_request.c_credited_held` (a credited write request held at the REQ.W stage) is hit by no test. The reach check of the earlier snoop bound tests asks for seven snoops ahead of a new one, the most the SNP credits allow, and `test_snoop_bound_full_fifo` keeps its name although the snoop FIFO is now one register stage. |
| protocol model gaps | No model configuration checks a phantom agent together with a read and a partial write or a second clear, or with two reads, a third window together with partial or second-bridge writes, two reads of the last line together with second-bridge writes, or a `COMP` with error together with a phantom agent, `ERROR`, a clear or a second read (Interface Specification, section 12.1). The model has no R or B channel, so RRESP and BRESP are not checked there. The model gives up the reissue of a failed or timed-out retried line, where the bridge spends it (section 12.1), so that path is checked only in simulation. Once any fault has occurred, no model property requires that a line outside every window and without a fault of its own still commits, and a deliberate bug of that kind passes msg_threerlx (section 12.5). |
| full-size mapping script | With the speed script of the flow, a full-size run spent over half an hour in ABC on four units and was stopped, so `make synth` uses the area script. |
| reset at time zero in simulation | A flop with asynchronous reset that starts in reset sees no falling edge, so its first-edge value is random until the first clock. The testbench checks outputs from the second edge. |
