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
snoop unit is fixed at the middle of the lower edge, and no other pin is
placed within 2 um of it (``syn/pnr/snoop_pins.tcl``). The clock pin of the
buffers unit is fixed in the same way (``syn/pnr/buffer_pins.tcl``). Its
clock tree is built from BUFx12f with at most two sinks per buffer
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
units have gained the pending age logic since, and ``make pnr-synth`` has not
been run on them again. Their placed cell counts at the release RTL are given
in section 4.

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

Every layout listed in this section was made under an earlier hold budget,
which credited each input with a change 130 ps after the edge and let each
output change 130 ps before it, with no hold uncertainty. That budget checked
hold on neither side of a net between units. Under it, ``make pnr`` passed
for the front end, ordering, fabric, merge, control and snoop units, and the
read and buffers units did not finish detailed routing in any attempt. No
unit has yet been laid out under the budgets of section 2.2, so ``make pnr``
has not passed for any unit under the present constraints.

4.1 Units that passed
---------------------

Every figure of the units that passed comes from ``make pnr``, its report check
and the flow's logs. The placed cell count includes tap cells and the final
count does not. Slack is the worst over all endpoints, in ps, and memory is
the peak of one flow step. The attempt count takes in every run of the unit
under the layout configuration, and for most units the first of these used
half-cycle budgets on every port. The results are listed below.

========= ======== ============ ============ =========== ======== === ======== ======= ======== ======= ========== ============ =======
Unit      Attempts Die (um)     Cells placed Cells final Unrouted DRC WC setup WC hold BC setup BC hold Time (min) Memory (GB)  Threads
========= ======== ============ ============ =========== ======== === ======== ======= ======== ======= ========== ============ =======
front end 3        82.8 x 82.8  20,392       21,569      0        0   +121.6   +37.9   +511.8   +37.6   135        6.7          2
ordering  2        48.0 x 48.0  6,486        6,289       0        0   +71.9    +26.6   +232.7   +29.9   80         2.8          2
fabric    3        71.3 x 71.3  15,988       17,572      0        0   +204.4   +33.4   +427.4   +33.5   104        5.5          2
merge     2        40.3 x 40.3  4,749        4,540       0        0   +223.1   +22.1   +382.9   +40.5   75         1.9          1
control   2        42.4 x 42.4  5,287        5,139       0        0   +187.8   +14.5   +256.4   +34.2   85         2.0          1
snoop     3        81.4 x 81.4  19,886       19,778      0        0   +29.6    +19.1   +156.5   +26.6   95         6.7          2
========= ======== ============ ============ =========== ======== === ======== ======= ======== ======= ========== ============ =======

The ordering, merge and control units failed setup on their input-to-output
paths under half-cycle budgets, and passed with the setup budgets of
section 2.1. The front end passed on its third attempt, the first under these
budgets to reach the end of detailed routing.

The snoop unit passed on its third attempt. Its second attempt routed
every net and met setup and hold at both corners (WC setup +30.8 ps, WC
hold +30.0 ps, BC setup +143.5 ps, BC hold +23.1 ps), but left two M5 metal
spacing violations at the lower die edge. They lay between the ``clk_i`` pin
and the ``line_i[29]`` and ``line_i[30]`` pins, which the pin placer had put
one track to either side of it, and the router could not clear them in its
stubborn-tile passes. For the third attempt the clock pin was fixed alone at
the middle of the lower edge (section 1), with its nearest pins 2.0 um away.
The router then ended its seventh pass with no violation. The first attempt
was stopped by hand with 6,368 violations after the first router pass.

The worst setup path of the snoop unit runs from the query register to
``snp_query_valid_o``, whose query compare must end by the 0.22 point of the
cycle. After global routing it had +18.2 ps in the first attempt, +2.0 ps in
the second, whose RTL adds the pending age tree, and +1.5 ps in the third.
After detailed routing it had +30.8 ps in the second attempt and +29.6 ps in
the third.

4.2 Units that did not pass
---------------------------

The other two units are listed below. Each ran on two threads. Setup slack
is at the WC corner after global routing, the violation count is the router's
count after its last finished pass, and the report check was not run.

========= ======== ============== ===================== ======== ======= ======== ======= ========== =========== ===========================================================================================
Unit      Attempts Die (um)       Cells placed          WC setup WC hold BC setup BC hold Violations Memory (GB) State at the end of the last attempt
========= ======== ============== ===================== ======== ======= ======== ======= ========== =========== ===========================================================================================
read      2        about 95.6     25,412                +525.7                              6,104      6.0         in the second router pass when the work ended, after 110 min of detailed routing
buffers   5        136.8 x 136.8  20,715 with tap cells +182.9                              1,130      7.0         stopped by the kernel for lack of memory in the second router pass, after 86 min of detailed routing
========= ======== ============== ===================== ======== ======= ======== ======= ========== =========== ===========================================================================================

In the first attempt of the read engine, detailed routing had 337 violations
left after its second pass when that work ended. In the second, the router
was paused for an hour to keep the machine's memory for the other units.

The buffers unit needed four runs to get past global routing. The first, on an
earlier revision, ended in clock-tree synthesis, where hold repair at the
macro data pins reached the buffer limit of the flow. Its port delays were
then measured from the clock at a macro, with which 125 to 290 hold buffers
were enough. Its global route then overflowed beside the macros at 40%
utilization (104 gcell overflows) and at 30% (178). With 30% and 4 um
channels around the macros it completes. Its fourth run was still in
detailed routing when that work ended, and the fifth was stopped by the
kernel while four other units routed beside it.

4.3 Revisions
-------------

The front end, read, fabric and buffers units were laid out from revision
97c75b8, whose RTL is the release RTL. The ordering, merge and control units
were laid out from revision 5b226f7, and their RTL is unchanged since. The
buffers were first given their floorplan at revision 765f307. The first two
attempts of the snoop unit were laid out from revision 97c75b8. Its third was
laid out from revision f8ab17d, whose RTL and layout scripts are those of
97c75b8, with the clock pin placement of section 1 added.

5. Memory and Run Time
======================

A unit of about 20,000 cells needs 6 to 7 GB in detailed routing, so a
machine with 24 GiB holds three such runs at a time beside the test builds.
Four routes and a synthesis beside them ran out of memory. Each run takes
one and a half to three hours on two threads at a load average of 8 to 19.
