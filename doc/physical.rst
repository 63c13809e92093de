.. ============================================================================
.. physical.rst : unit-by-unit layout of the bridge on ASAP7
.. ============================================================================

=================================
Angelica-IOCB I/O-Coherent Bridge
=================================

Physical Layout
===============

1. Design
=========

The default build holds several hundred thousand cells, far more than one
layout can take, so ``make pnr`` lays out each unit alone. Every unit is built
from one flow configuration (``syn/pnr/config.mk``, with the unit's module
given as ``AGL_UNIT``) and one SDC (``syn/pnr/constraints.sdc``), and
``PNR_UNITS`` picks the units of a run. ``make pnr-synth`` runs the synthesis
step alone.

A unit passes when every net is routed, the router reports no DRC violation,
and neither setup nor hold slack is negative at the WC and BC corners with the
2.604 ns clock. Each die is sized for 40% utilization, except the buffers unit,
which is sized for 30% with 4 um channels around its register-file macros.
Pins are placed on M4 and M5 at up to one per track. The clock pin of the
snoop unit and of the buffers unit is fixed at the middle of the lower edge,
and no other pin is placed within 2 um of it (``syn/pnr/clock_pin.tcl``).
The clock tree of the buffers unit is built from BUFx12f with at most two
sinks per buffer
(``syn/pnr/buffer_cts.tcl``), and its hold repair may use the HB4xp67 delay
cell, which the platform otherwise excludes.

Each unit is laid out alone, so the paths between units are covered only by
the port budgets of section 2. The register-file macro has one timing model,
which is used at both corners.

1.1 Layout sizes
----------------

Every unit is built at the sizes listed below, with the merge engine and
relaxed ordering present. ``make gls`` simulates the netlist of the top at the
same sizes.

================ =========== =======
Parameter        Layout size Default
================ =========== =======
``WR_TRACKERS``  8           128
``RD_TRACKERS``  8           128
``LINE_RECORDS`` 16          256
``B_SLOTS``      16          256
``AR_QUEUE``     8           128
``MERGE_EN``     1           1
``RELAXED_EN``   1           1
================ =========== =======

2. Port Budgets
===============

2.1 Setup budgets
-----------------

Every net between two units is given a point in the cycle by which its driver
must settle it. The driver sees the rest of the cycle as its output delay, and
each receiver sees the point as its input delay, so the two budgets of a net
add up to one cycle. A net that is not listed settles at half the cycle. A
port of the top keeps the 40% external budget of the top-level constraints.

Several nets pass through a unit without a register. Their points are spread
along each such chain by the depth of logic on either side, which
``make pnr-synth`` reports for every unit as slack per input and output bus.
The chains and their points, as fractions of the cycle, are listed below.

================= =========================================================================================================================================================
Chain             Nets and points
================= =========================================================================================================================================================
write acceptance  tracker and record availability 0.35, ``line_ready`` 0.38, ``wbuf_ready`` 0.35 (from ``mwr_we`` at 0.20), then the tracker and record pops and the data buffer write 0.70
order stamp       AWVALID and AWUSER at the top port 0.40, then the stamp to the read engine, the ordering engine and the fabric engine 0.72
snoop decision    ``retire`` and the snoop query 0.22, the grant, fail and query-grant outputs of the snoop unit 0.58, the eligible and busy answers of the ordering engine 0.72, the force and drop of the snoop unit 0.81
DAT.O reservation ``dato_credit`` 0.35, ``dato_reserve`` 0.62
buffer reads      every register-file read port 0.30, then DAT.O data 0.50 and the merge write 0.55
DAT.I             the DAT.I outputs of the fabric engine and ``snp_valid`` of the snoop unit 0.25, the read buffer write 0.65, the ``GRANT_DATA`` tracker and live flag 0.60
control           ``cfg_o``, with the quiesce request passed through from its top port, 0.52
================= =========================================================================================================================================================

2.2 Hold budgets
----------------

Every port has the same hold budget, and the ports of the top are included.
Every delay is measured from the edge at the clock port of the unit, the
buffers unit included. The figures are listed below and apply at both
corners.

====================================== ======= ====================================
Figure                                 Value   Constraint
====================================== ======= ====================================
Earliest input change after the edge   100 ps  ``set_input_delay -min 100``
Minimum output delay                   -100 ps ``set_output_delay -min -100``
Hold clock uncertainty                 20 ps   ``set_clock_uncertainty -hold 20``
====================================== ======= ====================================

With the uncertainty, a driver must hold each output until 120 ps after the
edge at its own clock port, and a receiver meets hold for data that changes
100 ps after the edge at its own. The uncertainty is charged on both sides
of a net, so the assembled block must bring the clock to the clock ports of
two units that share a net within 40 ps of each other. The uncertainty also
applies to every hold check inside a unit.

The arrival is set just below the earliest change of a flop output at the BC
corner. There the clock tree of a unit reaches its flops about 80 to 100 ps
after the clock port (clock-tree synthesis of the merge and control units in
``make pnr``), and a flop adds 34 to 45 ps from clock to output, so a flop
output meets the 120 ps with little or no buffering. At the WC corner the
same trees take about 150 to 180 ps, so receivers are given hold buffers
mainly for that corner, where the budget is pessimistic.

The register-file macro has a 50 ps hold time at both corners, and the
macros of the buffers unit are spread over its whole die, so their clock
pins are reached late. Most macro input bits therefore need hold buffers.
With the flow's default of up to 15 sinks per clock buffer, one buffer drove
as many as 12 macro clock pins over long wires, and the worst hold slack at
the macro inputs was -493 ps before repair. With the clock tree of
section 1 it is -166 ps, and hold repair closes it with about 3,200 cells,
nearly all HB4xp67 (``make pnr``, clock-tree synthesis log). One HB4xp67
gives two to three times the delay of a BUFx2 at either corner. The repair
still takes more buffers than the flow's hold repair allows by default (one
for every five instances), so the layout lifts that limit to one buffer per
instance (``syn/pnr/hold_repair.tcl``).

The constraints of the full-size top (``syn/constraints.sdc``) give its ports
the same hold budget.

3. Synthesis at Layout Sizes
============================

``make pnr-synth`` gives the cell count and port bits of each unit, the pairs
of input and output buses joined without a register, and the worst setup slack
before placement at the slow corner under the budgets of section 2. The
figures listed below are from revision bdbac70. The snoop, read and fabric
units have changed since, and ``make pnr-synth`` has not been run on them
again. Their final cell counts at the current RTL are given in section 4.

========= ==================== ===================== ============ ============= ============= ==================
Unit      Module               Cells                 Port bits in Port bits out Through pairs Worst slack (ps)
========= ==================== ===================== ============ ============= ============= ==================
merge     ``agl_merge``        3,438                 594          601           1             +403.3
control   ``agl_csr``          5,053                 219          43            1             +248.0
fabric    ``agl_fab_engine``   13,002                1,426        1,414         0             +458.9
ordering  ``agl_wr_order``     6,450                 806          745           11            +157.4
front end ``agl_axi_front``    18,480                709          805           15            +247.3
read      ``agl_rd_engine``    24,403                1,370        1,329         4             +511.8
snoop     ``agl_snoop_hazard`` 19,777                305          208           21            +181.1
buffers   ``agl_line_buffer``  1,309 with 19 macros  1,929        1,217         1             +293.9
========= ==================== ===================== ============ ============= ============= ==================

4. Layout Results
=================

Every unit was laid out under the budgets of section 2 from the revisions of
section 4.3, and ``make pnr`` passes for all eight.

4.1 Results
-----------

Every figure comes from ``make pnr``, its report check
and the flow's logs. The cell count is the final count without tap cells, the
hold cells are those inserted by hold repair after clock-tree synthesis,
slack is the worst over all endpoints in ps, time is the sum of the flow
steps, and memory is the peak of one flow step. Each ran on two threads
(merge and control on one) on a machine with eight cores and 23 GiB shared
with other runs. The results are listed below.

========= ============== =========== ========== ======== === ======== ======= ======== ======= ========== ===========
Unit      Die (um)       Cells final Hold cells Unrouted DRC WC setup WC hold BC setup BC hold Time (min) Memory (GB)
========= ============== =========== ========== ======== === ======== ======= ======== ======= ========== ===========
front end 82.8 x 82.8    22,973      2,886      0        0   +49.5    +39.6   +477.2   +17.4   43         6.8
merge     40.3 x 40.3    5,586       1,049      0        0   +220.8   +17.3   +382.1   +4.9    35         2.0
control   42.4 x 42.4    5,451       329        0        0   +142.6   +9.6    +234.6   +6.2    43         3.6
ordering  50.1 x 50.1    7,988       1,121      0        0   +51.4    +15.8   +222.3   +0.4    48         3.8
buffers   136.8 x 136.8  8,944       3,182      0        0   +196.9   +33.6   +304.6   +21.1   27         7.0
fabric    66.3 x 66.3    18,017      4,199      0        0   +276.8   +29.4   +463.0   +10.4   96         5.1
read      95.8 x 95.8    31,981      6,686      0        0   +403.1   +19.9   +654.2   +0.4    87         9.1
snoop     83.9 x 83.9    21,293      276        0        0   +25.2    +16.6   +143.3   +8.3    136        7.3
========= ============== =========== ========== ======== === ======== ======= ======== ======= ========== ===========

The buffers unit takes its hold cells at the macro data pins (section 2.2).

The worst setup path of the snoop unit runs from the query register to
``snp_query_valid_o``, whose query compare must end by the 0.22 point of the
cycle, and leaves +25.2 ps at WC. The router of the snoop unit ended its
fifth pass with no violation (6,874, 955, 724, 8 and 0 after each pass),
with its clock pin fixed as section 1 gives.

4.2 Other runs
--------------

Two earlier runs of the front end from the same revision did not finish.
The first reached the third detailed-routing pass with 202 violations left
and was stopped by the kernel for lack of memory, while three other units
routed beside it and a test run compiled. The second was stopped by hand in
detailed routing to give the snoop and read routes its memory. The third,
listed above, ended its fourth router pass with no violation (4,753, 461,
339, 22 and 0 after each pass).

The ordering engine was also laid out from revision 76b7294, before forced
commits were queued in decision order. That run passed (7,524 cells, +138.0
ps WC setup, +0.4 ps BC hold) and is superseded by the run listed above.

4.3 Revisions
-------------

The merge and control units were laid out from the flow of revision
0a37bc4, the buffers unit from 5aa2a20 with the settings of revision 74b8a22,
the read engine from 5aa2a20, the front end from 271ee21, the fabric and the
snoop unit from 5e0df76, and the ordering engine from 0971c89 with the
forced queue of revision 5c136df. The RTL of each unit at its revision is
the RTL of the current revision, apart from comments and simulation-only
checks, and so are the constraints and flow settings that apply to it.

5. Memory and Run Time
======================

A unit of 20,000 to 30,000 cells needs 6 to 9 GB in detailed routing, so a
machine with 23 GiB holds two such routes at a time beside a test run. Three
routes, a synthesis and a test run beside them ran out of memory. With eight
cores each unit took half an hour to an hour and a half.
