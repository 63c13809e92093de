.. ============================================================================
.. interface.rst : Angelica-IOCB interface specification
.. ============================================================================

=================================
Angelica-IOCB I/O-Coherent Bridge
=================================

Interface Specification
=======================

This specification describes release 1.0 of the bridge.

1. Design
=========

Angelica-IOCB connects a 512-bit AXI4 slave port to a directory-based coherent
fabric. Every AXI burst is split into 64-byte lines. A write line is held in a
write tracker, asks the home node for ownership of its line (a grant) and
commits its data to the home once it holds the grant and the ordering rules
allow it. A read line waits until every older strict write has committed,
reads the line from the home and returns through a per-ID reorder buffer. The
bridge keeps no cached copy of any line.

Writes carry an ordering class. A strict write becomes visible at the home in
AXI acceptance order. A relaxed write (AWUSER set) may pass strict writes, but a
strict write never passes any older write. Writes request their grants in
parallel and commit one line per cycle from the head of the ordering engine.

The block has one clock, ``clk_i``, for the AXI, APB and fabric ports, and one
active-low asynchronous reset, ``rst_ni``. The target clock is 384 MHz.

1.1 Units
---------

The bridge is built from the units listed below.

====================== ==================== ==================================================
Unit                   Top module           Function
====================== ==================== ==================================================
AXI front end          ``agl_axi_front``    AW and W acceptance, line splitting, B completion
Write ordering engine  ``agl_wr_order``     write trackers, strict and relaxed streams, commit
Snoop and hazard unit  ``agl_snoop_hazard`` line records, same-line chains, snoop decisions
Read engine            ``agl_rd_engine``    AR ordering gate, read trackers, R reorder buffer
Fabric protocol engine ``agl_fab_engine``   link credits, request arbitration, retry, dispatch
Data buffers           ``agl_line_buffer``  write data, read data, byte mask and AR queue RAMs
Partial-line merge     ``agl_merge``        merge of home data into partial lines
Control and status     ``agl_csr``          APB registers, error log, interrupt, quiesce
====================== ==================== ==================================================

1.2 Parameters
--------------

The module parameters of ``agl_iocb`` are listed below. Every size must be a
power of two, because the BUILD_CFG register reports each as its base-2
logarithm.

================ ======= ============================================================
Parameter        Default Meaning
================ ======= ============================================================
``WR_TRACKERS``  128     write trackers and write data buffer lines, at most 128
``RD_TRACKERS``  128     read trackers and read data buffer lines, at most 128
``LINE_RECORDS`` 256     line records, at least twice ``WR_TRACKERS`` and at most 256
``B_SLOTS``      256     write transactions in flight, at most 256
``AR_QUEUE``     128     read transactions waiting at the ordering gate, at most 128
``MERGE_EN``     1       partial-line merge engine present
``RELAXED_EN``   1       AWUSER relaxed-ordering bit honoured (0 makes every write strict)
================ ======= ============================================================

The fixed widths below are package constants. Index fields on the fabric are
sized for the largest build, and a smaller build leaves the upper index bits
at zero.

===================== ===== =====================================================
Constant              Value Meaning
===================== ===== =====================================================
``ADDR_WIDTH``        48    AXI address bits
``ID_WIDTH``          8     AXI ID bits
``DATA_WIDTH``        512   AXI and fabric data bits, one line
``LINE_ADDR_WIDTH``   42    line address, byte address bits 47:6
``NODE_WIDTH``        8     fabric node ID
``TAG_WIDTH``         9     request tag
``SNP_TAG_WIDTH``     8     snoop tag
``SEQ_WIDTH``         16    strict sequence number, compared modulo 2^16
``RX_CREDITS``        8     credits the bridge advertises on each receiving lane
``CREDIT_WIDTH``      5     bridge credit counters, so a lane holds at most 31 credits
``RETRY_CNT_WIDTH``   4     retry count and RETRY_LIMIT field
===================== ===== =====================================================

2. Ports
========

Every output leaves a flop. Inputs can reach logic in the cycle they are
sampled, and the setup and hold budget of every port is given in the Physical
Layout specification, section 2. Struct ports are packed, with the first field
of the struct in the most significant bits.

2.1 Clock, reset and sideband
-----------------------------

The clock, reset and sideband ports are listed below.

===================== === ===== ===========================================================
Port                  Dir Width Description
===================== === ===== ===========================================================
``clk_i``             in  1     clock for every port
``rst_ni``            in  1     asynchronous reset, active low, released through a two-stage synchronizer
``quiesce_req_i``     in  1     quiesce request, level, ORed with CTRL.QUIESCE
``quiesce_ack_o``     out 1     bridge drained while quiesce is requested
``irq_o``             out 1     OR of the ERR_STATUS bits enabled in IRQ_ENABLE
``node_id_i``         in  8     static strap, sent as the source of every outbound message
===================== === ===== ===========================================================

2.2 AXI4 slave
--------------

The AXI4 slave carries 512-bit data, 64-bit strobes, 8-bit IDs and a 1-bit
AWUSER. The write address channel is listed below.

===================== === ===== =========================================================
Port                  Dir Width Description
===================== === ===== =========================================================
``s_axi_awid_i``      in  8     write ID
``s_axi_awaddr_i``    in  48    start byte address, may be unaligned
``s_axi_awlen_i``     in  8     beats minus one
``s_axi_awsize_i``    in  3     bytes per beat, log2, at most 6
``s_axi_awburst_i``   in  2     0 FIXED (rejected), 1 INCR, 2 WRAP, 3 reserved (rejected)
``s_axi_awlock_i``    in  1     exclusive access, treated as a normal write
``s_axi_awcache_i``   in  4     accepted and ignored
``s_axi_awprot_i``    in  3     accepted and ignored
``s_axi_awqos_i``     in  4     accepted and ignored
``s_axi_awregion_i``  in  4     accepted and ignored
``s_axi_awuser_i``    in  1     1 marks a relaxed write, ignored when ``RELAXED_EN`` is 0
``s_axi_awvalid_i``   in  1     valid
``s_axi_awready_o``   out 1     ready, low while no B slot is free, the AW input stage is full, AW is blocked by quiesce, or the sequence hold or age hold applies
===================== === ===== =========================================================

The write data and write response channels are listed below. W beats carry no
ID, so they belong to accepted AWs in acceptance order.

===================== === ===== =========================================================
Port                  Dir Width Description
===================== === ===== =========================================================
``s_axi_wdata_i``     in  512   data, byte i on bits 8i+7:8i, which is line byte i
``s_axi_wstrb_i``     in  64    byte strobes
``s_axi_wlast_i``     in  1     last beat of the burst
``s_axi_wvalid_i``    in  1     valid
``s_axi_wready_o``    out 1     ready, low until the beat's AW is accepted and while the W input stage is full
``s_axi_bid_o``       out 8     write ID
``s_axi_bresp_o``     out 2     0 OKAY or 2 SLVERR
``s_axi_bvalid_o``    out 1     valid
``s_axi_bready_i``    in  1     ready
===================== === ===== =========================================================

The read address and read data channels are listed below.

===================== === ===== =========================================================
Port                  Dir Width Description
===================== === ===== =========================================================
``s_axi_arid_i``      in  8     read ID
``s_axi_araddr_i``    in  48    start byte address, may be unaligned
``s_axi_arlen_i``     in  8     beats minus one
``s_axi_arsize_i``    in  3     bytes per beat, log2, at most 6
``s_axi_arburst_i``   in  2     0 FIXED (rejected), 1 INCR, 2 WRAP, 3 reserved (rejected)
``s_axi_arlock_i``    in  1     exclusive access, treated as a normal read
``s_axi_arcache_i``   in  4     accepted and ignored
``s_axi_arprot_i``    in  3     accepted and ignored
``s_axi_arqos_i``     in  4     accepted and ignored
``s_axi_arregion_i``  in  4     accepted and ignored
``s_axi_arvalid_i``   in  1     valid
``s_axi_arready_o``   out 1     ready, low while the AR queue is full or AR is blocked by quiesce
``s_axi_rid_o``       out 8     read ID
``s_axi_rdata_o``     out 512   the whole line holding the beat, every byte on its own lane
``s_axi_rresp_o``     out 2     0 OKAY or 2 SLVERR
``s_axi_rlast_o``     out 1     last beat of the burst
``s_axi_rvalid_o``    out 1     valid
``s_axi_rready_i``    in  1     ready
===================== === ===== =========================================================

The master must never make RREADY wait for the acceptance or the B of an AW
that the bridge has not yet accepted. The sequence hold (section 5.1) and the
age hold (section 3.7) can keep AWREADY low until reads accepted earlier have
given their R beats, so such a master could stop both channels.

2.3 APB4 slave
--------------

The register port is an APB4 slave with a 12-bit address and 32-bit data. It
is listed below.

===================== === ===== =========================================================
Port                  Dir Width Description
===================== === ===== =========================================================
``apb_psel_i``        in  1     select
``apb_penable_i``     in  1     access phase
``apb_pwrite_i``      in  1     write
``apb_paddr_i``       in  12    byte address, bits 1:0 ignored
``apb_pwdata_i``      in  32    write data
``apb_pstrb_i``       in  4     byte strobes, a cleared strobe leaves its byte unchanged
``apb_pprot_i``       in  3     accepted and ignored
``apb_pready_o``      out 1     ready
``apb_prdata_o``      out 32    read data
``apb_pslverr_o``     out 1     error, set for an unmapped address
===================== === ===== =========================================================

2.4 Fabric link
---------------

Each fabric lane has a valid, a payload and a credit-return pulse that flows
against it. A message is transferred in every cycle its valid is high, and the
receiver must take it in that cycle. The lanes and the link state signals are
listed below. Payload layouts are given in section 3.4.

======================== === ===== ================= ===============================================
Port                     Dir Width Type              Description
======================== === ===== ================= ===============================================
``fab_link_active_o``    out 1                       bridge out of reset and ready to receive credits
``fab_link_active_i``    in  1                       peer out of reset and ready to receive credits
``fab_reqw_valid_o``     out 1                       REQ.W valid
``fab_reqw_o``           out 63    ``req_msg_t``     REQ.W payload
``fab_reqw_crd_i``       in  1                       REQ.W credit return
``fab_reqr_valid_o``     out 1                       REQ.R valid
``fab_reqr_o``           out 63    ``req_msg_t``     REQ.R payload
``fab_reqr_crd_i``       in  1                       REQ.R credit return
``fab_snp_valid_i``      in  1                       SNP valid
``fab_snp_i``            in  50    ``snp_msg_t``     SNP payload
``fab_snp_crd_o``        out 1                       SNP credit return
``fab_rsps_valid_o``     out 1                       RSP.S valid
``fab_rsps_o``           out 17    ``snp_rsp_msg_t`` RSP.S payload
``fab_rsps_crd_i``       in  1                       RSP.S credit return
``fab_rspa_valid_i``     in  1                       RSP.A valid
``fab_rspa_i``           in  11    ``rspa_msg_t``    RSP.A payload
``fab_rspa_crd_o``       out 1                       RSP.A credit return
``fab_rspc_valid_i``     in  1                       RSP.C valid
``fab_rspc_i``           in  10    ``rspc_msg_t``    RSP.C payload
``fab_rspc_crd_o``       out 1                       RSP.C credit return
``fab_dato_valid_o``     out 1                       DAT.O valid
``fab_dato_o``           out 636   ``dato_msg_t``    DAT.O payload
``fab_dato_crd_i``       in  1                       DAT.O credit return
``fab_dati_valid_i``     in  1                       DAT.I valid
``fab_dati_i``           in  523   ``dati_msg_t``    DAT.I payload
``fab_dati_crd_o``       out 1                       DAT.I credit return
======================== === ===== ================= ===============================================

3. Fabric Protocol
==================

3.1 Channels and lanes
----------------------

The fabric has four channels. The request and response channels have two lanes
each, because one line per cycle in each direction needs more than one request
and one response per cycle. The lanes are listed below.

======== ===== ============== ==========================================================
Channel  Lane  Direction      Messages
======== ===== ============== ==========================================================
Request  REQ.W bridge to home ``GRANT_FULL``, ``GRANT_PART``, ``CANCEL``, ``CRD_RETURN``
Request  REQ.R bridge to home ``READ``
Snoop    SNP   home to bridge ``SNP_INV``
Response RSP.S bridge to home ``SNP_RSP`` with status ``RELEASED`` or ``CANCELLED``
Response RSP.A home to bridge ``GRANT``, ``RETRY``, ``ERROR``, ``CRD_GRANT``
Response RSP.C home to bridge ``COMP`` with status OK or error
Data     DAT.O bridge to home ``COMMIT``
Data     DAT.I home to bridge ``READ_DATA``, ``GRANT_DATA``
======== ===== ============== ==========================================================

Messages on one lane arrive in the order they were sent. No two lanes are
ordered against each other.

3.2 Link credits
----------------

A sender keeps one credit counter per lane. It sends a message only while the
counter is above zero and decrements the counter on each message. A credit
return pulse increments it. A receiver returns at most one credit per cycle
per lane.

The bridge's own counters lag its ports. A credit return pulse in cycle c can
be spent from cycle c+2 on. The credit of a ``COMMIT`` is spent when the
commit is selected, three cycles before the message is on DAT.O, and the
credit of a ``SNP_RSP`` one cycle before the message is on RSP.S. At the
start of cycle c the bridge's DAT.O counter therefore holds the credits
returned up to cycle c-2 less the ``COMMIT`` messages sent up to cycle c+2,
and its RSP.S counter the credits returned up to cycle c-2 less the
``SNP_RSP`` messages sent up to cycle c.

Every counter is zero after reset. ``fab_link_active_o`` is set one cycle
after the bridge leaves reset and stays set until the next reset. The bridge
returns ``RX_CREDITS`` (8) initial credits on each of SNP, RSP.A, RSP.C and
DAT.I, one per cycle, starting only after it has sampled
``fab_link_active_i`` high. The peer must likewise return its buffer depth on
each of REQ.W, REQ.R, RSP.S and DAT.O, one credit per cycle, starting only
after it has sampled ``fab_link_active_o`` high, and may advertise at most 31
credits on a lane. The link-active handshake is there because the two sides
can leave reset in different cycles, and a credit returned while the other
side is still in reset is lost. ``fab_link_active_i`` must stay high until the
bridge is reset.

The bridge sinks RSP.A, RSP.C and DAT.I in the cycle they arrive and returns
each credit within two cycles. A SNP credit is returned for each ``SNP_RSP``
the bridge sends. At the end of every cycle, the SNP credits returned exceed
the ``SNP_RSP`` messages sent by at most ``RX_CREDITS``, so no more than
``RX_CREDITS`` snoops are ever in the bridge between their ``SNP_INV`` and
their ``SNP_RSP``. Once the initial credits have been returned, the pulse
comes in the same cycle as its ``SNP_RSP``. The peer must sink DAT.O and
RSP.S without waiting for any other message (rule 5).

3.3 Tags and encodings
----------------------

A request tag is 9 bits wide. Bit 8 tells a read from a write, as listed
below. The upper index bits are zero in builds with fewer entries.

===== ======================= ===================================================
Bit 8 Index                   Messages
===== ======================= ===================================================
0     line record, bits 7:0   ``GRANT_FULL``, ``GRANT_PART``, ``CANCEL``, ``GRANT``, ``GRANT_DATA``, ``RETRY``, ``ERROR``, ``COMMIT``, ``COMP``
1     read tracker, bits 6:0  ``READ``, ``READ_DATA``, ``RETRY``, ``ERROR``
===== ======================= ===================================================

Bit 7 of a read tag is zero.

A line record lives longer than the write tracker of its line (section 4.3),
so a tag is never reused while the home may still answer it. ``CRD_RETURN``
and ``CRD_GRANT`` carry tag zero, and the receiver ignores it. The snoop tag is
8 bits, chosen by the home and echoed unchanged in ``SNP_RSP``. The home must
not reuse a snoop tag towards one bridge before that snoop has been answered.

The request opcodes on REQ.W and REQ.R are listed below. Zero is never sent.

=============== ======= ===== ====================================================
Opcode          Value   Lane  Meaning
=============== ======= ===== ====================================================
``GRANT_FULL``  3'd1    REQ.W ownership of a line that will be wholly written
``GRANT_PART``  3'd2    REQ.W ownership of a line that will be partly written
``CANCEL``      3'd3    REQ.W release of a grant without writing
``CRD_RETURN``  3'd4    REQ.W return of a credit grant that found nothing to reissue
``READ``        3'd5    REQ.R read of the current line
=============== ======= ===== ====================================================

The response and data opcodes and status codes are listed below.

==================== ===== ===== ========================================================
Code                 Value Lane  Meaning
==================== ===== ===== ========================================================
``GRANT``            2'd0  RSP.A grant without data
``RETRY``            2'd1  RSP.A request dropped, a credit grant will follow
``ERROR``            2'd2  RSP.A request failed at the home
``CRD_GRANT``        2'd3  RSP.A one reissue allowed, marked credited
``RELEASED``         1'd0  RSP.S grant ended by a ``COMMIT`` or ``CANCEL`` sent before the response, or no grant held
``CANCELLED``        1'd1  RSP.S grant dropped, and no ``COMMIT`` or ``CANCEL`` follows for it
``COMP`` OK          1'd0  RSP.C commit visible at the home
``COMP`` error       1'd1  RSP.C commit visible at the home, with an error
``READ_DATA``        1'd0  DAT.I line for a read tracker
``GRANT_DATA``       1'd1  DAT.I grant carrying the current line (merge builds)
==================== ===== ===== ========================================================

3.4 Message formats
-------------------

Each payload is a packed struct. The first field occupies the most significant
bits. The request payload, used by both REQ.W and REQ.R, is listed below.

============ ===== ====== ==================================================================
Field        Width Bits   Content
============ ===== ====== ==================================================================
``op``       3     62:60  request opcode
``credited`` 1     59     1 on a reissue entitled by a ``CRD_GRANT``, else 0
``src``      8     58:51  ``node_id_i``
``tag``      9     50:42  record or read tracker tag, zero for ``CRD_RETURN``
``addr``     42    41:0   line address (byte address bits 47:6), zero for ``CRD_RETURN``
============ ===== ====== ==================================================================

The snoop payload on SNP is listed below. SNP carries a single message,
``SNP_INV``, so it has no opcode.

============ ===== ====== ==================================================================
Field        Width Bits   Content
============ ===== ====== ==================================================================
``stag``     8     49:42  snoop tag
``addr``     42    41:0   line address
============ ===== ====== ==================================================================

The snoop response payload on RSP.S is listed below.

============ ===== ====== ==================================================================
Field        Width Bits   Content
============ ===== ====== ==================================================================
``status``   1     16     ``RELEASED`` 0, ``CANCELLED`` 1
``src``      8     15:8   ``node_id_i``
``stag``     8     7:0    snoop tag of the answered ``SNP_INV``
============ ===== ====== ==================================================================

The RSP.A and RSP.C payloads are listed below.

============= ===== ====== =================================================================
Field         Width Bits   Content
============= ===== ====== =================================================================
RSP.A op      2     10:9   ``GRANT``, ``RETRY``, ``ERROR``, ``CRD_GRANT``
RSP.A tag     9     8:0    tag of the answered request, zero for ``CRD_GRANT``
RSP.C status  1     9      OK 0, error 1
RSP.C tag     9     8:0    record tag of the completed ``COMMIT``
============= ===== ====== =================================================================

The DAT.O payload, which carries ``COMMIT``, is listed below.

============ ===== ======= =================================================================
Field        Width Bits    Content
============ ===== ======= =================================================================
``src``      8     635:628 ``node_id_i``
``tag``      9     627:619 record tag
``addr``     42    618:577 line address
``poison``   1     576     data is poisoned
``mask``     64    575:512 byte mask, bit i enables line byte i
``data``     512   511:0   line data, byte i on bits 8i+7:8i
============ ===== ======= =================================================================

The DAT.I payload is listed below.

============ ===== ======= =================================================================
Field        Width Bits    Content
============ ===== ======= =================================================================
``op``       1     522     ``READ_DATA`` 0, ``GRANT_DATA`` 1
``tag``      9     521:513 read tracker tag or record tag
``poison``   1     512     data is poisoned
``data``     512   511:0   line data, byte i on bits 8i+7:8i
============ ===== ======= =================================================================

A ``COMMIT`` mask is all ones for a full line and, in merge builds, for a
merged partial line. Without the merge engine a partial line commits with the
OR of its W strobes as the mask. Bytes outside the mask carry no meaning.

3.5 Protocol rules
------------------

The rules below bind the bridge and the home together. Where a rule places an
obligation on the home, section 3.6 restates it as a requirement on the fabric
peer.

1. A bridge holds at most one live grant per line. A line record may request a
   grant only when no older record of the same line is requesting, granted, or
   committed without its ``COMP``.
2. Before the home sends any grant, it makes its own copy of the line current
   and invalidates every other copy. Dirty data of another agent is written
   back first. A grant can be cancelled, so the home keeps that data as the
   line's value and replaces it only by the bytes of a ``COMMIT``. In merge
   builds the home answers ``GRANT_PART`` with ``GRANT_DATA`` on DAT.I, which
   is the grant and carries the current line. Otherwise it answers with a
   dataless ``GRANT``, and the ``COMMIT`` carries the byte mask.
3. The home sends ``SNP_INV`` to a bridge only for a line it has granted to
   that bridge, and never before the grant. A snoop can arrive in the same
   cycle as its grant.
4. ``SNP_RSP CANCELLED`` means that the grant is released and that no
   ``COMMIT`` or ``CANCEL`` will follow for it. ``SNP_RSP RELEASED`` means that
   the ``COMMIT`` or ``CANCEL`` that ends the grant was sent before the
   response, or that the bridge held no grant. The home must then wait for
   that ``COMMIT`` or ``CANCEL`` if it has not yet arrived, because DAT.O,
   REQ.W and RSP.S are not ordered against each other. For the same reason the
   home holds a request from a bridge for a line until that bridge's
   ``SNP_RSP`` for the line has arrived, so a re-request cannot overtake its
   own ``CANCELLED``.
5. ``COMMIT`` ends the grant. The home answers with ``COMP`` once the data is
   visible to every agent. The ``COMMIT`` messages of one bridge become visible
   in the order they leave on DAT.O. The home sinks DAT.O and RSP.S without
   waiting for any other message.
6. ``RETRY`` drops the request. A later ``CRD_GRANT`` entitles the bridge to
   one reissue, marked as credited. The bridge takes up credit grants one at
   a time in arrival order. A ``CRD_GRANT`` sampled at edge E is taken up at
   edge E+2 at the earliest, and at least L+1 edges after the previous
   take-up or after a retried request last left the retried set, where L is
   ceil(ceil(log2(LINE_RECORDS + RD_TRACKERS)) / 2), which is 5 at the
   default sizes. The take-up at edge T reissues the oldest request by AXI
   acceptance order, reads and writes together, whose ``RETRY`` was sampled
   at edge T-2 or earlier. It waits until that request's ``RETRY`` was
   sampled at edge T-L-2 or earlier, so a newly retried older request delays
   the take-up by at most L edges. A ``CRD_GRANT`` that finds nothing to
   reissue goes back as ``CRD_RETURN``. Acceptance order is compared as the
   age of section 3.7, which the age hold keeps exact.

   The reissues taken up for one lane leave on it in take-up order. A reissue
   taken up at edge T is valid on its lane from edge T+4 at the earliest, and
   at most four requests that are not credited reissues become valid on the
   lane between its take-up and its departure. Otherwise it waits only for
   earlier credited reissues, ``CRD_RETURN`` on REQ.W, or a link credit.
7. ``READ`` returns the line as it is at the home, after snooping any owner,
   this bridge included. The bridge keeps no copy, so a read never makes it an
   owner.
8. ``CANCEL`` releases a grant without writing. It is sent for a grant that
   arrives after its request timed out and for a granted write that
   containment has failed. It travels on REQ.W, so a later request from the
   bridge for the same line cannot pass it.

3.6 Requirements on the fabric peer
-----------------------------------

The home node, its memory and directory, and any other caching agents are
outside the bridge. The testbench home model must meet every requirement
below, and so must a home that the bridge is integrated with.

#. Answer every ``GRANT_FULL``, ``GRANT_PART`` and ``READ`` with exactly one
   of ``GRANT`` (or ``GRANT_DATA``), ``READ_DATA``, ``RETRY`` or ``ERROR``.
   A ``GRANT_PART`` is answered with ``GRANT_DATA`` in merge builds and with
   ``GRANT`` otherwise. ``READ_DATA`` answers only ``READ``, and ``GRANT``
   only a write request.
#. Before a grant, write back any dirty copy held elsewhere, invalidate every
   other copy and make the home copy current. Never discard the line's value
   because of a grant. Change it only by the masked bytes of a ``COMMIT``.
#. Answer every ``COMMIT`` with exactly one ``COMP``, sent once the data is
   visible to every agent. Make the ``COMMIT`` messages of one bridge visible in
   their DAT.O order, across lines as well as within one line.
#. Send ``SNP_INV`` to a bridge only for a line granted to that bridge, no
   earlier than the cycle of the grant, and with at most one snoop outstanding
   per line and bridge.
#. After ``SNP_RSP RELEASED``, treat the grant as live until its ``COMMIT`` or
   ``CANCEL`` has arrived. After ``SNP_RSP CANCELLED``, treat it as ended.
#. Hold a request from a bridge for a line while a snoop to that bridge for
   that line is unanswered.
#. Sink DAT.O and RSP.S, and return their credits, without waiting for any
   other message.
#. After a ``RETRY``, send a ``CRD_GRANT`` to that bridge in finite time. Never
   send more ``CRD_GRANT`` messages than ``RETRY`` messages, counted since
   reset. Keep a grant resource reserved for each ``CRD_GRANT`` and never
   retry a credited request.
#. Whenever a retried request waits for a credit grant and no grant resource
   is free, snoop a granted line of any bridge to reclaim a resource and keep
   it for the credit grant.
#. Answer ``READ`` with the line as it is at the home, snooping any owner
   first, this bridge included.
#. Be reset together with the bridge, and follow the credit start-up of
   section 3.2.

3.7 Age hold
------------

Every request carries the age of its AXI transaction, and rule 6 reissues
retried requests by age. The age is the count of AWs accepted since reset,
modulo 2^16. A write takes the count after its own AW, so the first AW after
reset has age 1. A read takes the count at its AR handshake, so an AW
accepted in the same cycle counts as older, and a read accepted before any AW
has age 0. Two ages compared modulo 2^16 give the true order only while they
lie less than 2^15 apart, so AW acceptance is held before a pending age can
fall that far behind the count.

The count is divided into quarters of 2^14 AWs, numbered by its two top
bits. A request is pending while its age can still be compared, over the
spans listed below.

============ ============================ =====================================================================================================
Request      Pending from                 Pending until
============ ============================ =====================================================================================================
write line   the handshake of its AW      its line record ends (section 4.2), including an orphan (section 8.2)
read         the handshake of its AR      every read tracker of the read has been freed. A tracker is freed once its line has given its last
                                          R beat and, for a line whose request timed out, once the home has answered its last request,
                                          which after a ``RETRY`` is the credited reissue (section 8.2)
============ ============================ =====================================================================================================

AWREADY is low in cycle n+1 when the count after cycle n is 2^14 k - 1 for
some k, so that the next AW would open a new quarter, and a request whose age
lies in the quarter before the current one is pending. The hold comes on top
of the other conditions that hold AWREADY low and applies to AWs of both
classes. A request counts as pending in the cycle of the port event that
ends it, and stops holding AWREADY no later than the 12th cycle after that
event. The event is the ``COMP``, the ``ERROR``, the ``RETRY`` that passes
RETRY_LIMIT or the late answer that ends a timed-out request (section 8.2)
arriving, the ``CANCEL`` or ``SNP_RSP`` leaving, or the last R beat being
taken. A write line that retires without fabric traffic ends when it retires
(section 4.3) and the previous line to the same address has ended.

For example, with one read of age 5 pending, the AWs of ages 6 to 32,767 are
accepted, and the AW that would take age 32,768 is held until the read has
ended. Every pending age therefore lies in the current quarter or the one
before it, less than 2^15 behind the count, and so does every age that the
reissue order compares, whatever the waits and whatever the TIMEOUT and
RETRY_LIMIT registers hold. The count needs at least 16,384 cycles to pass a
quarter, so traffic whose requests end within a few thousand cycles never
meets the hold.

The hold cannot deadlock the bridge. It waits only for requests accepted
before the current quarter. A write line ends through messages that the home
must send in finite time (section 3.6), and its commit waits only for older
writes. A read ends once the home has answered it and its R beats have been
taken, and section 2.2 forbids a master to make RREADY wait for an AW that
the bridge has not yet accepted.

Ages can be equal. The lines of one AW share its age, so do reads with no AW
accepted between them, and a read shares the age of an AW accepted in the
same cycle. Of retried requests with equal ages, writes are reissued before
reads, and the order is otherwise free.

4. Write Operation
==================

4.1 Acceptance and lines
------------------------

One AW and one W beat are accepted per cycle. A W beat is accepted only after
its AW. Each AW takes a B slot. AWREADY is low in every case that section 2.2
lists for it, which include the sequence hold of section 5.1 and the age hold
of section 3.7. Strict AWs are numbered
in acceptance order by a 16-bit strict sequence number. The first strict AW
after reset gets number 1.

The line walker holds the AW whose W beats are being taken, and up to two
more AWs wait in the AW input stage, so at most three accepted AWs wait for W
beats. AWREADY is low while the input stage holds two AWs. W beats pass
through a two-entry W input stage, from which the walker takes at most one
beat per cycle. It takes a beat once the beat's line holds a write tracker
and a line record, the merge engine does not hold the write port of the data
buffer, and, for the last beat of a line, the previous closed line has been
taken by the snoop unit. The walker takes the next AW from the input stage
at the edge at which it takes the last beat of the walked AW, or at a later
edge while no B slot is free, so at the earliest at the edge after the one at
which that beat is accepted. AWREADY is high again from the cycle after the
walker takes it, unless another case of section 2.2 holds it low. WREADY is
low while the W input stage holds two beats and while no accepted AW is owed
a beat.

The address of every beat follows the AXI rules for INCR and WRAP bursts,
including an unaligned first beat and narrow sizes. Each beat is written into
the line's buffer slot with WSTRB as the byte enables, because the AXI data
lanes are the line's byte positions. Strobes must be zero outside the beat's
active lanes. The line's mask is the OR of the strobes of its beats. A line
closes when the next beat of the burst falls in another line, or at WLAST.
A line takes a write tracker and a line record at its first beat.

A WRAP burst that comes back to its first line makes a second line for it.
For example, 32-byte beats starting at offset 0x20 in a 128-byte wrap touch
line 0, line 1 and line 0 again, which makes three lines in that order.

A line whose mask is all zero retires in order without fabric traffic. An INCR
burst that crosses a 4 KiB boundary breaks the AXI rules, and the bridge
continues the addresses and flags it with an assertion.

4.2 Grants and chains
---------------------

A closed line is looked up against the line records. If a live older record
of the same line exists, the new record is chained behind it and sends its
request only when that record has ended. Otherwise it sends its request at
once. A full mask asks ``GRANT_FULL`` and any other mask asks ``GRANT_PART``.
Chaining applies across AXI IDs and to relaxed writes, so writes to one line
reach the home in acceptance order.

A record ends, waking its successor, on exactly one of the events below. A
record never ends because its tracker retired.

* Its ``COMP`` arrives.
* Its ``CANCEL`` leaves on REQ.W, or a snoop answered ``CANCELLED`` replaces a
  queued ``CANCEL``.
* ``ERROR`` arrives, or the retry limit is passed, while it holds no grant.
* It retires without fabric traffic (all-zero mask, rejected burst, or failed
  before its request was sent), once its predecessor has ended.
* It has failed or timed out, holds no grant and has no request outstanding
  or retried, once its predecessor has ended. A retried line that fails or
  times out keeps its record and spends its reissue as sections 8.2 and 8.3
  give.
* The late answer to its timed-out request or commit arrives. A late
  ``GRANT`` or ``GRANT_DATA`` is answered with ``CANCEL`` first, and a late
  ``RETRY`` within RETRY_LIMIT leads to a credited reissue whose answer ends
  the record (section 8.2).

4.3 Ordering and commit
-----------------------

The head is the oldest uncommitted write tracker of either class. A granted
tracker may commit when it is relaxed or the head. Relaxed writes therefore
pass strict ones, and a strict write never passes any older write. One line
commits per cycle. A snoop's forced commit goes first, then the head, then a
relaxed line picked round robin. Forced commits are selected in the order of
the snoop decisions that forced them. A line forced during its merge keeps its
place in that order, and lines forced after it may pass it until its merge has
ended (section 6). A failed line, and a line with an all-zero mask, retires
through the same selection without a ``COMMIT``. A failed relaxed line retires
only as the head. A relaxed line with an all-zero mask, or a rejected relaxed
burst, needs no grant and may retire ahead of older lines, so its B can return
before theirs. When the last line of a strict AW retires, the committed strict
sequence advances to that AW's number.

A forced commit always carries data and competes only while a DAT.O credit is
free. In a cycle without a free credit the head and the relaxed pick are
judged as if no forced commit were pending. A head is ready when it holds its
grant and any merge has ended, or when it has failed or has an all-zero mask.
It needs a credit when it holds its grant, has not failed and is outside the
containment window (section 8). A ready head that needs no credit is
therefore selected in a cycle without a free credit unless a snoop decision
locks it.

A stream of forced commits could take every free credit from a head that
carries data, so the head counts the selections that it loses to forced
commits of other lines while it is ready and not locked by a snoop decision.
Once it has lost eight (``RX_CREDITS``, or half of ``WR_TRACKERS`` if that is
smaller), it wins its next selection ahead of them, and the count starts
again at the next head. At least that many forced commits therefore go
between two head turns, so at the default sizes a forced commit that waits
behind at most seven others loses at most one selection to a head.

A ready head is selected before it has waited ``WR_TRACKERS`` cycles, not
counting cycles in which it needs a DAT.O credit and none is free. The count
starts again when the head changes or is no longer ready.

Relaxed lines carry no order among themselves, so the relaxed pick does not
follow age. A round-robin pointer offers one ready relaxed line per cycle and
moves on to the next ready relaxed line in every cycle, whether or not the
offer commits. A ready relaxed line is offered within ``WR_TRACKERS`` cycles,
and a relaxed line that keeps losing its turn to the head still commits once
it is the head itself. Age order is kept only for the head, which needs the
oldest and second-oldest uncommitted trackers, and the age matrix holds the
order of each pair of trackers in one flop.

In merge builds a partial line waits for ``GRANT_DATA``, merges the home's
data under the inverse of its mask, and commits a full line. The merge ends in
the third cycle after ``GRANT_DATA`` arrives, and the line can commit from the
next cycle. The line holds its grant from ``GRANT_DATA`` on, so a snoop decided
while the merge is still in progress treats it as granted (section 6). Its
``COMMIT`` carries the merged line and the poison of that ``GRANT_DATA``. If
the grant is cancelled and requested again, the new ``GRANT_DATA`` is merged
afresh.

4.4 Write responses
-------------------

A B slot counts the open lines of its AW. A line closes its count on ``COMP``,
on retirement without fabric traffic, or on failure. B is sent when the count
is zero, the last line has been made, and every older AW of the same ID has
sent its B. BRESP is SLVERR when any line of the AW failed, was rejected,
timed out (including a ``COMMIT`` whose ``COMP`` timed out), received ``COMP``
with error, or sent a ``COMMIT`` carrying poison from ``GRANT_DATA``, and OKAY
otherwise. B responses of different IDs are not ordered against each other.
EXOKAY and DECERR are never returned.

5. Read Operation
=================

Each AR is stamped with the strict sequence number of the youngest strict AW
accepted before it. An AW accepted in the same cycle as the AR counts as
older. The AR waits in the AR queue, in acceptance order, until the committed
strict sequence reaches its stamp, so a read issues only after every strict
write accepted before it has committed. The AR then passes the gate, is split
into lines, and each line takes a read tracker and sends ``READ``. As with
writes, a WRAP read that comes back to its first line reads that line again.

R returns the bursts of one ID in AR order, and the beats of one burst are
never interleaved with another burst of the same ID. Beats of different IDs
may interleave. RDATA carries the whole line holding the beat, so lanes
outside the beat's active bytes carry the line's other bytes. RRESP is SLVERR
with zero data on every beat of a rejected read, of a read answered by
containment (section 8.3), and of a line that got ``ERROR``, passed the retry
limit or timed out. It is SLVERR with the data as received on every beat of a
line whose ``READ_DATA`` is poisoned, and OKAY on every other beat.

5.1 Sequence hold
-----------------

Strict sequence numbers, read stamps and window numbers are 16 bits wide and
are compared modulo 2^16, which gives the true order only while the two
numbers lie less than 2^15 apart. A read can stay in the AR queue for as long
as the read trackers and the R channel hold it, and a containment window
stays open until software clears it, while strict AWs go on being accepted.
AW acceptance is therefore held whenever the accepted strict sequence has
run 2^14 ahead of a number that is still compared.

The terms of the rule are listed below. A read is in the AR queue from the
cycle after its AR handshake up to and including the cycle in which the line
split takes it.

========================= ===========================================================================
Term                      Meaning
========================= ===========================================================================
A(n)                      accepted strict sequence, the number of the youngest strict AW accepted before cycle n (0 after reset)
read reference, cycle k   the stamp of the oldest read in the AR queue at the start of cycle k, or A(k+1) when the AR queue is empty at the start of cycle k
window reference, cycle k the first number of the containment window minus one, when a window is open at the start of cycle k (none otherwise)
R(k)                      whichever of the two references of cycle k lies farther behind A(k+1), modulo 2^16
========================= ===========================================================================

AWREADY is low in cycle n+1 when A(n+1) minus R(n-2), taken modulo 2^16, is
2^14 (16,384) or more. A(n+1) counts a strict AW accepted in cycle n. The hold
comes on top of the other conditions that hold AWREADY low, and it holds
every AW, strict or relaxed, because AWREADY is a flop that is set before
AWUSER is seen.

A(n+1) minus R(n-2) therefore never exceeds 2^14. No strict AW is accepted
whose number is more than 2^14 ahead of the stamp of a read in the AR queue,
or more than 2^14 minus 1 ahead of the first number of an open window. For
one read with stamp T that cannot leave the AR queue, the strict AWs numbered
T+1 to T+2^14 are accepted, and no AW of either class is accepted after the
one numbered T+2^14 until the read has left. While a window with first number
F stays open, the strict AWs numbered F to F+2^14-1 are accepted and no AW
after them. When the oldest read leaves the AR queue in cycle m, it no longer
holds AWREADY from cycle m+4 on, and when the window is cleared in cycle m,
it no longer holds AWREADY from cycle m+4 on.

The hold is reached only when one read waits in the AR queue behind 16,384 or
more strict AWs, or a window stays open across 16,384 strict AWs. AWREADY is
low because of it in cycle n+1 only if a read that was in the AR queue at the
start of cycle n-2 has a stamp 2^14 or more behind A(n+1), or a window that
was open at the start of cycle n-2 has first number F with A(n+1) at or above
F+2^14-1. With the AR queue empty and no window open the hold never applies.
In normal traffic a read leaves the AR queue within a few hundred cycles, so
the hold does not touch the targets of section 11.

The hold cannot deadlock the bridge. It waits only for reads already in the
AR queue and for an open window. Every such read has a stamp no later than
the accepted strict sequence, so it depends only on strict AWs already
accepted, whose W beats, grants and commits never wait for a later AW. It
leaves the AR queue once those writes have committed, or it is answered by
containment, and the line split can take it, which needs a free read tracker
and so needs R beats to be taken. Section 2.2 therefore forbids a master to
make RREADY wait for an AW that the bridge has not yet accepted. A window holds AW only
until software writes CTRL.CONTAIN_CLEAR, which the APB port accepts whatever
the state of the AXI port.

The largest distance in every comparison the bridge makes between sequence
numbers follows from the hold and from the ``B_SLOTS`` limit on strict AWs
accepted but not yet selected for commit. The distances are listed below.
Each is below 2^15, so every comparison modulo 2^16 gives the true order.

============== ============================================================================ ================================================
Comparison     Numbers compared                                                             Largest distance
============== ============================================================================ ================================================
read ordering  committed strict sequence and the stamp of a read in the AR queue            stamp up to ``B_SLOTS`` ahead or 2^14 behind
read window    stamp of a read in the AR queue and the first number of a window kept for    2^14+1 either way
               the current or the previous read epoch (section 8.3)
open window    number of a strict line not yet selected and the first number of the open    0 to 2^14-1 ahead of the first number
               window
closed window  number of a strict line not yet selected and the first number F and the      0 to 2^14 ahead of F, ``B_SLOTS`` either way of C
               clear sequence C of the latest window, while its lines retire
clear          selected strict sequence and the clear sequence C                            ``B_SLOTS`` either way
============== ============================================================================ ================================================

CONTAIN_FIRST and CONTAIN_LAST are reported modulo 2^16 and are not compared
by the bridge.

6. Snoops
=========

A snoop is looked up against the line records ahead of any new line. The
lookup sees the state of the cycle after the snoop enters it, so a grant that
arrives in the same cycle as its snoop is seen. The decision acts on the one
record that holds the grant, as listed below.

============================================= ========================================= ======================================
Record state at the decision                  Action                                    Response
============================================= ========================================= ======================================
no grant held                                 none                                      ``RELEASED`` at once
committed and waiting for ``COMP``            none                                      ``RELEASED`` at once
selected for commit before the decision       commit completes                          ``RELEASED`` after the ``COMMIT`` left
granted and eligible to commit                forced commit (section 4.3)               ``RELEASED`` after the ``COMMIT`` left
merging and eligible to commit                forced commit once the merge has ended    ``RELEASED`` after the ``COMMIT`` left
granted (or merging) and not eligible         grant dropped, request sent again         ``CANCELLED``
granted with a ``CANCEL`` queued but not sent queued ``CANCEL`` dropped, record ends    ``CANCELLED``
``CANCEL`` already sent                       none                                      ``RELEASED``
============================================= ========================================= ======================================

A ``CANCEL`` counts as sent once it has been handed to the REQ.W output
stage, where it waits only for a link credit. A snoop that finds it there is
answered ``RELEASED``, and the home then waits for the ``CANCEL`` as rule 4
requires, because REQ.W and RSP.S are not ordered.

The head and every granted relaxed line are eligible, so they keep their
grant and commit at once. A line whose ``GRANT_DATA`` merge is still in
progress at the decision is judged in the same way, and an eligible one keeps
its grant. Its forced commit waits until the cycle after the merge ends, then
competes as any forced commit does, and carries the merged line with the
poison of the ``GRANT_DATA``. A later snoop of a line whose forced commit has
not left yet gets ``RELEASED`` after that same ``COMMIT``. A strict line
behind an uncommitted older write is cancelled, which keeps two bridges from
waiting on each other. For the cycle of its decision the snoop locks its
record out of the commit selection.

The ``SNP_RSP`` of a snoop whose ``SNP_INV`` arrives in cycle a leaves by
cycle a+16, provided DAT.O and RSP.S have credits in every cycle from a to
a+15 that comes before the ``SNP_RSP``. A lane has credits in a cycle when
the bridge's counter of that lane is above zero at the start of the cycle
(section 3.2).

7. Ordering Where Requests Meet
===============================

The outcome wherever two requests can meet on one address or resource is
listed below. Where the table says the order is free, the testbench must
accept every order.

================================================= ===============================================================================
Case                                              Outcome
================================================= ===============================================================================
two writes to one line, any IDs and classes       commit at the home in acceptance order (chain order), the later bytes win
WRAP burst returning to its first line            two lines for that line, committed in beat order
strict writes to different lines                  commit in acceptance order
relaxed write and older strict write              order free
strict write and older relaxed write              the relaxed write commits first
two relaxed writes to different lines             order free
read after strict writes                          data includes every strict write accepted before the AR
read after relaxed writes, same or other line     order free per line, and each line is seen whole before or after a commit
AW and AR accepted in one cycle                   the AW counts as older than the AR
snoop against a write                             by the decision table in section 6
commit selection and snoop decision in one cycle  the snoop's lock wins, the line then commits as forced and ``RELEASED`` follows
snoop in the same cycle as its grant              the grant is seen, and the decision table applies
B within one ID                                   in AW order
B across IDs                                      order free
R within one ID                                   in AR order, bursts not interleaved
R across IDs                                      order free, beats may interleave
two bridges writing one line                      home order, each bridge's commits visible in its DAT.O order
window opening and clear in one cycle             the clear finds no open window and changes nothing, and the window stays open
AW while a read waits behind 2^14 strict AWs      AW held until the read leaves the AR queue (section 5.1)
AW opening a quarter, older request pending       AW held until every request of the quarter before the current one has ended (section 3.7)
two retried requests of equal age                 the write is reissued first, otherwise order free (section 3.7)
================================================= ===============================================================================

8. Errors and Containment
=========================

8.1 Error cases
---------------

Each error with a log type sets its sticky bit in ERR_STATUS and pushes an
entry into the 8-entry error log. A full log drops the entry and sets the
overflow bit. The cases are listed below.

========================================= ============================================= =============================== ===========
Event                                     Line outcome                                  AXI response                    Log type
========================================= ============================================= =============================== ===========
rejected write burst                      one zero-mask line, no fabric traffic         B SLVERR                        none
rejected read burst                       no fabric traffic                             R SLVERR, zero data, every beat none
exclusive access (AxLOCK set)             normal access                                 OKAY                            none
``ERROR`` on a write request              failed, not committed                         B SLVERR                        fabric
``ERROR`` on a read                       no data                                       R SLVERR, zero data             fabric
``COMP`` with error                       committed                                     B SLVERR                        fabric
poison on ``READ_DATA``                   data as received                              R SLVERR                        poison
poison on ``GRANT_DATA``                  merged line committed with poison set         B SLVERR                        poison
retries above RETRY_LIMIT                 failed, not committed                         B or R SLVERR                   retry limit
no answer to a request within the timeout failed, record waits for the late response    B or R SLVERR                   timeout
no ``COMP`` within the timeout            committed, record waits for the late ``COMP`` B SLVERR                        timeout
========================================= ============================================= =============================== ===========

A burst is rejected when it is FIXED or of the reserved type, or when it is a
WRAP burst whose length is not 2, 4, 8 or 16 beats or whose start address is
not aligned to the beat size. A rejected write consumes all its W beats.

A poisoned ``GRANT_DATA`` pushes its entry when it arrives, even if a snoop
then cancels the grant, but BRESP is SLVERR only when the line's ``COMMIT``
carries the poison.

8.2 Timeouts
------------

The TIMEOUT register sets a prescaler that gives one tick every TIMEOUT plus
one cycles, and zero disables timeouts. A request waiting for its answer, a
commit waiting for ``COMP`` and a read waiting for its data each count ticks
in a 2-bit age. A wait starts when its request enters the output stage of its
lane, where it may still wait for a link credit, and a commit's wait starts
when its line retires. Such a wait times out on the fourth tick, so between
three and four tick periods after it started. The wait of a retried request
starts again at its ``RETRY`` and runs while it waits for its credit grant.

Every wait that times out on a tick does so at that tick, however many time
out together. An answer to a write request or commit that arrives at the
fabric port in the cycle of that tick or later is late. A timed-out write record drops its links to its
tracker and B slot and becomes an orphan. A timed-out read tracker stays
allocated, outside its ID list. The log entries, failed lines and B
completions of waits that timed out together follow at one per cycle. A late ``GRANT`` is returned with ``CANCEL`` and late data is dropped.
The late answer ends the orphan or frees the read tracker, unless it is a
``RETRY`` within RETRY_LIMIT.

Such a late ``RETRY`` leaves the orphan or read tracker waiting for a credit
grant like any retried request, and a request that times out while it waits
for its credit grant keeps waiting for it. In both cases the reissue is spent
on a credited request and its answer is discarded (a ``GRANT`` is returned
with ``CANCEL`` and ``READ_DATA`` is dropped), so a credit grant is never
lost.

A late response pushes no log entry and sets no ERR_STATUS bit. A late message
never changes a tracker, B slot or response that has been reused. A commit
that times out waiting for ``COMP`` has already been sent, so its line stays
committed and opens no window, while its B is SLVERR as for any timeout.

8.3 Containment
---------------

A failed write line opens containment, because a consumer could otherwise
see a later flag without the data it guards. A line fails when it gets
``ERROR``, passes the retry limit, or times out before it commits. Every
failed line retires in order as the head, and the window opens at the
committed strict sequence plus one in the cycle it retires. For a failed
strict line this is its own number. A line that fails only because it lies in
a window does not open one. A failure while a window is open opens no new
window, because the open window already covers every later strict line. A
line of a closed window that fails on its own (by ``ERROR``, the retry limit or
a timeout) opens none either. A rejected burst does not open containment,
and nor does a ``COMP`` with error status, which arrives after its line has
committed.

While the window is open, every strict line numbered at or above its first
number retires failed with SLVERR when it reaches the head. A granted line
retires at once and sends ``CANCEL``. A line whose request is still
outstanding keeps it, and retires once the grant arrives (then sends
``CANCEL``) or once the request ends by ``ERROR``, the retry limit or a
timeout. A retried request is reissued on its credit grant as usual, so every
such line ends. Relaxed writes proceed. While the window stays open, the
sequence hold of section 5.1 limits the strict AWs accepted into it.

A clear is written as CTRL.CONTAIN_CLEAR and takes effect in the cycle in
which its APB write completes (PREADY high). A clear that finds a window open
closes it at the strict sequence C of that cycle, which counts an AW accepted
in the same cycle. Strict lines numbered up to C still retire failed, and
later strict lines proceed. A clear that finds no window open changes
nothing, and this includes a closed window whose lines are still retiring.
A window that opens in the cycle a clear takes effect stays open, because the
clear sees the window as it was at the start of that cycle.
A later failure opens a new window at the committed strict sequence plus one,
as above, even while lines of a closed window are still retiring. A strict
line therefore fails when its number lies in any window, and a window's first
number is never below that of an earlier window.

A read is answered by containment when some window W meets both conditions
below. Such a read gets SLVERR with zero data on every beat, sends nothing to
the fabric, and keeps its place in the R order of its ID.

* The first number of W is at or below the read's stamp.
* W is still open, or the read was accepted no later than the cycle in which
  the clear of W took effect.

Every other read is answered from the fabric as in section 5. The rule counts
every window since reset. It does not matter whether W opened before the read
was accepted or while the read waited at the gate, nor how many windows
opened and closed while it waited. A window that opens after a read has
passed the gate never changes its outcome, because a read that is not
answered by containment passes only once the committed strict sequence has
reached its stamp, and a window opens above that sequence. A read accepted after a clear is judged only by windows
open at its acceptance or opened later. So a read accepted after the clear
with no new strict write, whose stamp is C, proceeds unless a new window
opens at or below C. The cases are listed below, for a window W with first
number F closed by a clear at sequence C.

============================================================= ==============================================
Read                                                          Outcome
============================================================= ==============================================
stamp below F                                                 not affected by W
stamp at or above F, accepted while W is open                 SLVERR
stamp at or above F, accepted before W opened                 SLVERR
accepted no later than the clear, still waiting after it      SLVERR when its stamp is at or above F
accepted no later than the clear, a second window opens later SLVERR when its stamp is at or above F
accepted no later than the clear, more clears follow          SLVERR when its stamp is at or above F
accepted after the clear, stamp C                             not affected by W
accepted after the clear, stamp above C                       not affected by W
============================================================= ==============================================

ARREADY is low in the cycle after a clear that closes a window takes effect.
If a read accepted before the previous such clear is still waiting at the
gate, ARREADY stays low until every such read has passed the gate, because
the gate keeps the first numbers of only two closed windows. A further clear
during this hold does not lengthen it. A read passes the gate when it leaves
the AR queue, which it does once it is ordered or answered by containment and
the line split can take it. None of the reads that the hold waits for depends
on a later write, because the strict lines below the first number of their
window were selected before that window opened and every read at or above it
is contained. The hold therefore lasts only as long as the line split and the
R channel stall. AW, W and APB acceptance are not held.

CONTAIN_FIRST, CONTAIN_LAST and STATUS.CONTAIN_OPEN always describe the
latest window, and the AR hold changes none of them. CONTAIN_FIRST shows the
first number of the latest window, and CONTAIN_LAST shows C of the latest
clear that closed a window. A new window leaves CONTAIN_LAST at the value of
the clear before it. STATUS.CONTAIN_OPEN is set while the latest window is
open.

9. Quiesce and Reset
====================

9.1 Quiesce
-----------

Quiesce stops the bridge from taking new AXI transfers and lets the work it
already holds drain. It is requested by ``quiesce_req_i`` or by CTRL.QUIESCE,
and the request is the OR of the two. While the request is high the bridge
accepts no AW and no AR, keeps accepting the W beats of AWs it has already
accepted, returns every B and R beat it owes, finishes every fabric exchange
it has started and keeps answering snoops. Once all of that has drained it
raises ``quiesce_ack_o``, which STATUS.QUIESCE_ACK mirrors.

Edges in this section are rising edges of ``clk_i``. A signal is sampled at an
edge with the value it held in the cycle before that edge, a handshake occurs
at an edge at which VALID and READY are both sampled high, and a flop output
changes at an edge and is first sampled with its new value at the next edge.

Two edges mark the request. R is the first edge at which the request is
sampled high, and D is the first edge after R at which it is sampled low. For
``quiesce_req_i``, R and D are the edges at which the pin is first sampled
high and then low. For CTRL.QUIESCE, R is the edge at which the APB write that
sets the bit completes (PSEL, PENABLE and PREADY sampled high), and D is the
edge at which the write that clears it completes while the pin is low. A
register write therefore acts exactly as if the pin had been raised or lowered
in the cycle before its completing edge. The rules are the same for both
sources and for AW and AR.

The timing of the AXI address channels and the acknowledge is listed below.

=============================== =====================================================================
Event                           Edge
=============================== =====================================================================
last AW or AR handshake         R. AWREADY and ARREADY are flops, so a transfer can still be accepted
                                at R, the edge at which the request is first sampled.
AWREADY and ARREADY held low    low in every cycle from R to D, so they are sampled low at every
                                edge from R+1 to D and no AW or AR handshake occurs at those edges
acknowledge rise                no earlier than R+2, and only once the drain conditions below hold
acknowledge while requested     stays high until D, whatever snoops arrive
acknowledge fall                D, so ``quiesce_ack_o`` is first sampled low at D+1
AWREADY and ARREADY release     can rise at D, so the first AW or AR handshake after the request
                                drops can occur at D+1
=============================== =====================================================================

``quiesce_ack_o`` is never high in a cycle in which AWREADY or ARREADY is
high. If the request drops before the acknowledge has risen, the acknowledge
stays low, and a later request starts again from its own R. A STATUS read
returns in QUIESCE_ACK the value that ``quiesce_ack_o`` had in the first cycle
of its access phase.

Quiesce does not block the W channel. Every W beat of every AW accepted at or
before R, including an AW accepted at R itself, is accepted during quiesce,
and no W beat beyond those is accepted until an AW is accepted after D. An AW
or AR that has been accepted is always carried out in full, wherever it is in
the bridge at R.

The acknowledge rises only when every condition below holds.

1. Every AW accepted at or before R has had all its W beats accepted and its
   B handshake completed.
2. Every AR accepted at or before R has had the handshake of its last R beat.
3. Every line record has ended on one of the events of section 4.2, so no
   ``COMMIT`` or ``CANCEL`` remains to be sent and no ``COMP`` is awaited.
   Every ``READ`` has received its ``READ_DATA`` or ``ERROR``, and no
   ``RETRY`` is waiting for its ``CRD_GRANT``. No request sent on REQ.W or
   REQ.R is therefore waiting for an answer from the home.
4. Every ``SNP_INV`` sampled on SNP before the edge at which the acknowledge
   rises has been answered with ``SNP_RSP`` sampled on RSP.S before that edge.

When no further ``SNP_INV`` arrives, the acknowledge rises at an edge no later
than 16 edges after the last of these events, and never before R+2. While
the acknowledge is high the bridge sends nothing on REQ.W, REQ.R and DAT.O,
and answers every ``SNP_INV`` with ``SNP_RSP`` status ``RELEASED``.

9.2 Reset
---------

The bridge has one reset domain. ``rst_ni`` asserts the reset at once and is
released through a two-stage synchronizer, so the logic leaves reset on the
second rising edge of ``clk_i`` at which ``rst_ni`` is high. While the logic
is in reset every ready, valid and credit-return output is low, so no port
accepts a transfer. A reset drops every transaction in flight without a
response, clears the error log and every register to its reset value, and
zeroes every link credit. The fabric peer must be reset with the bridge. A
transfer may be presented in the first cycle after reset. Every ready output
is a flop that is cleared by the reset and set from the next cycle's room, so
no ready is gated by the reset. AWREADY and ARREADY rise no later than the
fourth rising edge at which ``rst_ni`` is high, and APB accesses complete
from the first cycle after reset. The fabric sends once
credits have returned (section 3.2).

10. Registers
=============

The registers sit on APB4 at the offsets below. Every access completes with
PREADY high in the second cycle of its access phase. An access to an unmapped
offset returns PSLVERR, reads zero and writes nothing. Bits not listed read
zero and ignore writes.

====== =============== ====== ===========================================================================
Offset Register        Access Reset value
====== =============== ====== ===========================================================================
0x000  ID              RO     0x41474C01
0x004  BUILD_CFG       RO     build parameters, listed below
0x008  CTRL            RW     0x00000000
0x00C  STATUS          RO     state dependent
0x010  ERR_STATUS      W1C    0x00000000
0x014  IRQ_ENABLE      RW     0x00000000
0x018  TIMEOUT         RW     0x00000400
0x01C  RETRY_LIMIT     RW     0x00000008
0x020  ERR_LOG_COUNT   RO     0x00000000
0x024  ERR_LOG_INFO    RO     0x00000000
0x028  ERR_LOG_ADDR_LO RO     0x00000000
0x02C  ERR_LOG_ADDR_HI RO     0x00000000
0x030  ERR_LOG_POP     WO     reads zero
0x034  CONTAIN_FIRST   RO     0x00000000
0x038  CONTAIN_LAST    RO     0x00000000
0x03C  SCRATCH         RW     0x00000000
====== =============== ====== ===========================================================================

The register fields are listed below.

=============== ======= ================ ======================================================================
Register        Bits    Field            Meaning
=============== ======= ================ ======================================================================
BUILD_CFG       0       MERGE_EN         merge engine present
BUILD_CFG       1       RELAXED_EN       relaxed ordering honoured
BUILD_CFG       11:8    WR_TRACKERS      log2 of ``WR_TRACKERS``
BUILD_CFG       15:12   RD_TRACKERS      log2 of ``RD_TRACKERS``
BUILD_CFG       19:16   LINE_RECORDS     log2 of ``LINE_RECORDS``
BUILD_CFG       23:20   B_SLOTS          log2 of ``B_SLOTS``
BUILD_CFG       27:24   AR_QUEUE         log2 of ``AR_QUEUE``
CTRL            0       QUIESCE          request quiesce, ORed with ``quiesce_req_i``
CTRL            1       CONTAIN_CLEAR    write 1 to close the containment window, reads zero
STATUS          0       QUIESCE_ACK      same as ``quiesce_ack_o``
STATUS          1       CONTAIN_OPEN     containment window open
STATUS          2       WR_IDLE          no write tracker, record or B slot in use
STATUS          3       RD_IDLE          no read in the AR queue, no read tracker in use, no R beat pending
STATUS          4       LINK_UP          ``fab_link_active_i`` sampled high since reset
ERR_STATUS      0       FABRIC           fabric error seen, write 1 to clear
ERR_STATUS      1       POISON           poison seen, write 1 to clear
ERR_STATUS      2       RETRY_LIMIT      retry limit passed, write 1 to clear
ERR_STATUS      3       TIMEOUT          timeout seen, write 1 to clear
ERR_STATUS      4       LOG_OVERFLOW     an entry was dropped from a full log, write 1 to clear
IRQ_ENABLE      4:0     ENABLE           one enable per ERR_STATUS bit
TIMEOUT         15:0    PRESCALE         tick every PRESCALE plus one cycles, 0 disables timeouts
RETRY_LIMIT     3:0     LIMIT            RETRY messages allowed per request before it fails
ERR_LOG_COUNT   3:0     COUNT            entries in the log, 0 to 8
ERR_LOG_INFO    1:0     TYPE             0 fabric, 1 poison, 2 retry limit, 3 timeout
ERR_LOG_INFO    15:8    ID               AXI ID of the failing transfer
ERR_LOG_INFO    24:16   TAG              fabric tag of the failing request
ERR_LOG_INFO    31      VALID            the log holds an entry, fields valid
ERR_LOG_ADDR_LO 31:0    ADDR             byte address of the line, bits 31:0 (bits 5:0 zero)
ERR_LOG_ADDR_HI 15:0    ADDR             byte address of the line, bits 47:32
ERR_LOG_POP     any     POP              a write removes the oldest entry, whatever PSTRB, ignored when empty
CONTAIN_FIRST   15:0    FIRST            first strict sequence number of the latest window
CONTAIN_LAST    15:0    LAST             C of the latest clear that closed a window
SCRATCH         31:0    DATA             free for software
=============== ======= ================ ======================================================================

The retry count that RETRY_LIMIT bounds starts again with every request that
is not a credited reissue, so a re-request after ``CANCELLED`` starts a new
count. The ERR_LOG_INFO and ERR_LOG_ADDR registers show the oldest entry.
``irq_o`` is high while any ERR_STATUS bit and its IRQ_ENABLE bit are both
set.

An error that sets an ERR_STATUS bit in the cycle of a write that clears the
same bit leaves the bit set. An ERR_LOG_POP write in the cycle that a new
entry reaches a full log frees a place first, so the new entry is kept and
LOG_OVERFLOW is not set.

11. Performance Targets
=======================

The targets below are each measured over at least 20,000 lines by
``make test``.

=========================================================================== ==========================================================================
Traffic                                                                     Target
=========================================================================== ==========================================================================
strict full-line writes on one ID, 4 KiB bursts, 80-cycle grants, no snoops at least 0.9 lines per cycle committed
reads on 16 IDs, 100-cycle data latency                                     at least 0.85 lines per cycle returned
50/50 read and write mix, 5% of granted lines snooped                       at least 1.2 lines per cycle combined, and no snoop waiting over 24 cycles
=========================================================================== ==========================================================================

The mix target holds for bursts of 1 to 64 full lines and for single-line
transfers.

12. Protocol Models
===================

12.1 Message model
------------------

The grant, cancel, retry and snoop protocol is checked with rumur on a
message model of two bridges and one home. Each lane is a queue. REQ.W, RSP.S
and DAT.O are separate queues with no order between them. SNP and RSP.A (with
``GRANT_DATA``) from the home to one bridge share one ordered queue, which is
the order that rule 3 needs. A message that its receiver does not expect in
its current state is an error. The home follows section 3.6, and a phantom
agent can read or write a line through it. The home can answer a ``COMMIT``
with ``COMP`` with error, which ends the record as ``COMP`` does. Section 8.1
counts that line as committed, and none of the failures that open a window in
section 8.3 is a ``COMP``, so the bridge opens no window for it. Reads leave
the AR queue of a bridge in acceptance order, and each read has its own
tracker tag. As in the bridge, each read carries a 1-bit read epoch, and the
gate keeps the first numbers of two windows, one for each epoch. It judges a
read by the rule of section 8.3 and holds AR acceptance as section 8.3
requires. Unlike the bridge, the model gives up the reissue of a line or read
that has failed or timed out, whether its ``RETRY`` comes before or after
that, so the credit grant goes to another retried request or back as
``CRD_RETURN``.

The model checks the properties below in every reachable state. It also
checks that no state other than the drained state is without a next step, and
that the drained state stays reachable from every state, which finds both
deadlock and livelock.

* At most one live grant per line across both bridges.
* A strict ``COMMIT`` reaches the home after every older ``COMMIT`` of its
  bridge, and after every older write has retired.
* A read returns data no older than every strict write to its line accepted
  before it.
* The home copy equals the newest data unless a phantom holds the line
  modified, and a phantom's shared copy is never stale.
* A merged partial line is committed over current grant data and carries the
  poison of that data.
* A read answered from the fabric has no lost strict write at or below its
  stamp, unless the number of that write is at or below the strict sequence C
  of a clear taken before the read was accepted.
* A read is answered by containment exactly when a window that was open at
  its acceptance, or that opened while it waited at the gate, has its first
  number at or below its stamp.
* While AR acceptance is held after a clear, every read that the hold waits
  for is answered by containment or has its stamp at or below the committed
  strict sequence, so the hold ends without any later write.
* Without any error every write commits exactly once, and every record,
  credit grant and home resource is returned. A ``COMP`` with error does not
  count as an error here.
* No line or read fails unless the home has sent ``ERROR`` or ``RETRY`` or a
  wait has timed out. This is checked only where ``COMP`` with error can
  occur, to keep the state counts of the other configurations.

The two containment checks of a read use their own record of clears and
window openings, not the epochs and first numbers that the gate uses. Each
configuration also has cover points for its events, and a run in which an
enabled event is never reached fails.

One configuration with every event ran past five minutes, so the model is
checked in the nineteen configurations below. Each configuration enables a
subset of the events at the smallest size at which its requests collide.
The first write of bridge 0 goes to line 0 and that of bridge 1 to line 0 or
1. Later writes may go to any line.

============ ===== ========= ======= ===== ============================================================================================================================================================================
Run          Lines Resources Writes  DAT.O Events
============ ===== ========= ======= ===== ============================================================================================================================================================================
msg_snoop    2     4         2 and 2 2     phantom read or write, relaxed or partial second write of bridge 0, snoops, cancel and head protection
msg_retry    3     2         2 and 2 1     retries for lack of a resource, credit grants, home reclaim, retry limit, one ``ERROR`` and containment
msg_fault    2     4         2 and 1 1     one ``ERROR``, timeout or ``RETRY`` with a resource free, late responses, containment and one clear, one read, relaxed second write of bridge 0
msg_contain  2     4         2 and 1 1     two ``ERROR`` messages, two containment windows and two clears, one read, relaxed second write of bridge 0
msg_phread   2     4         2 and 1 2     one read of bridge 0 while a phantom holds line 0 modified and strict writes of bridge 0 are in flight, relaxed or partial second write of bridge 0
msg_rdshort  3     2         2 and 1 1     one read that needs a grant resource, retries of reads and writes for lack of a resource, credit grants in acceptance order, home reclaim, retry limit
msg_partfail 2     4         2 and 1 1     partial second write of bridge 0 merged over ``GRANT_DATA``, one ``ERROR``, timeout or poisoned home copy, late responses, containment and one clear
msg_tworead  2     4         2 and 1 1     two reads of bridge 0 from line 0 in one AR queue, strict writes, two ``ERROR`` messages, two containment windows and two clears, the AR hold after the second clear
msg_rdpart   2     4         2 and 1 1     one read of bridge 0, partial second write of bridge 0 merged over ``GRANT_DATA``, one ``ERROR`` or timeout, late responses, containment and one clear
msg_phfault  2     4         2 and 2 2     phantom read or write, relaxed or partial second write of bridge 0, one ``ERROR`` and containment, snoops, cancel and head protection
msg_phtime   2     4         2 and 2 2     phantom read or write, relaxed or partial second write of bridge 0, one timeout, late responses and containment
msg_tworelax 2     4         2 and 0 1     two reads of bridge 0 from line 0, relaxed or partial second write of bridge 0, two ``ERROR`` messages, two containment windows and two clears, the AR hold
msg_three    2     4         3 and 0 1     two reads of bridge 0 from line 0, three ``ERROR`` messages, three containment windows and three clears, a clear during the AR hold, a read accepted in the cycle of a clear
msg_rdpoison 2     4         2 and 1 1     one read of bridge 0, relaxed or partial second write of bridge 0 merged over ``GRANT_DATA``, a poisoned home copy and poisoned ``READ_DATA``
msg_phclear  2     4         2 and 1 1     one read of bridge 0 while a phantom reads or writes line 0, relaxed second write of bridge 0, one ``ERROR``, containment and one clear
msg_comperr  2     4         2 and 1 1     one read of bridge 0, relaxed or partial second write of bridge 0, two faults of ``COMP`` with error or timeout, late responses, containment
msg_twolast  2     4         2 and 0 1     two reads of bridge 0 from line 0 or the last line, relaxed or partial second write of bridge 0, two ``ERROR`` messages, two windows and two clears
msg_phtread  2     4         2 and 1 1     one read of bridge 0 while a phantom reads or writes line 0, relaxed second write of bridge 0, one timeout, late responses, containment and one clear
msg_threerlx 2     4         3 and 0 1     two reads of bridge 0 from line 0, relaxed second write of bridge 0, three ``ERROR`` messages, three windows and three clears, a clear during the AR hold
============ ===== ========= ======= ===== ============================================================================================================================================================================

The columns give the lines, the home grant resources, the writes of bridge 0
and of bridge 1, and the depth of DAT.O. Every other lane holds one message.
With a resource for every write, the home of the four-resource runs never
retries for lack of a resource. In msg_rdshort a read takes a grant resource
for its data, so the home answers a ``READ`` that is not credited with
``RETRY`` while no resource is free or a credit grant is owed, as it does a
write request. In msg_partfail the home copy of a line may turn poisoned once,
while no grant of the line is live. In msg_tworead the second read is accepted
only after the first, and it can wait at the gate behind the first across
both clears. In msg_comperr the two faults can be a timeout of a commit and a
late ``COMP`` with error for it. The properties apply as listed below.

=================================== ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= =========== ============= ============= =============
Property                            msg_snoop     msg_retry     msg_fault     msg_contain   msg_phread    msg_rdshort   msg_partfail  msg_tworead   msg_rdpart    msg_phfault   msg_phtime    msg_tworelax  msg_three     msg_rdpoison  msg_phclear   msg_comperr msg_twolast   msg_phtread   msg_threerlx
=================================== ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= =========== ============= ============= =============
one live grant per line             checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked     checked       checked       checked
strict order at the home            checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked     checked       checked       checked
read freshness                      no read       no read       checked       checked       checked       checked       no read       checked       checked       no read       no read       checked       checked       checked       checked       checked     checked       checked       checked
no lost dirty data, no stale copy   checked       no phantom    no phantom    no phantom    checked       no phantom    no phantom    no phantom    no phantom    checked       checked       no phantom    no phantom    no phantom    checked       no phantom  no phantom    checked       no phantom
merge over current grant data       checked       no merge      no merge      no merge      checked       no merge      checked       no merge      checked       checked       checked       checked       no merge      checked       no merge      checked     checked       no merge      no merge
poison kept by a merge              no poison     no poison     no poison     no poison     no poison     no poison     checked       no poison     no poison     no poison     no poison     no poison     no poison     checked       no poison     no poison   no poison     no poison     no poison
read containment, both checks       no read       no read       checked       checked       no window     checked       no read       checked       checked       no read       no read       checked       checked       no window     checked       checked     checked       checked       checked
AR hold waits on no later write     no read       no read       one clear     checked       no clear      no clear      no read       checked       one clear     no read       no read       checked       checked       no clear      one clear     no clear    checked       one clear     checked
exactly-once commit without errors  checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked     checked       checked       checked
no failure without an outside fault no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error no COMP error checked     no COMP error no COMP error no COMP error
deadlock, drained state reachable   checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked       checked     checked       checked       checked
=================================== ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= ============= =========== ============= ============= =============

12.2 Decisions made for the models
----------------------------------

Writing the message model needed the decisions below. They are part of this
specification.

* A retried line that fails or times out keeps its record and spends its
  reissue as sections 8.2 and 8.3 give.
* A strict line that lies in a containment window opens no window, even when
  it also gets ``ERROR``, passes the retry limit or times out. Its data was
  given up with that window, so strict lines accepted after the window's clear
  still proceed.
* A request waiting for a credit grant does not age towards a timeout in the
  model. The bridge keeps ageing it (section 8.2), so the model leaves out a
  timeout during that wait.
* The home may hold a request at the head of REQ.W or REQ.R while it waits for
  a snoop. It never holds DAT.O or RSP.S.
* While any credit grant is owed, the home answers requests that are not
  credited with ``RETRY``, so that a freed resource goes to the credit grant.
* The home snoops a bridge for its own ``READ`` when that bridge holds the
  line's grant, and after ``RELEASED`` waits for the ``COMMIT`` before it
  reads, because REQ.R and DAT.O are not ordered.
* The home has at most one snoop outstanding per line and bridge, so the snoop
  tag can name the line's snoop.
* A request from a bridge never tells the home that the bridge's snooped grant
  has ended. Only the ``SNP_RSP``, ``COMMIT`` or ``CANCEL`` does.
* A clear that closes a window is one step, and the cycle after it is a
  second step, in which AR acceptance is held and the read epoch advances or
  the clear starts to wait. No clear comes between the two, because APB
  writes are at least two cycles apart.
* A read accepted in the cycle of a clear is one step with that clear. It
  takes the read epoch and the window of the start of that cycle. Only
  msg_three and msg_threerlx have this step.

12.3 Pipeline model
-------------------

A second rumur model steps the bridge's record pipeline one clock cycle per
rule, with three records, two lines and four accepted lines. Each cycle
chooses its inputs: a new line, a snoop on a granted line, one grant and one
``COMP``. The model holds the record table, the two lookup stages, the
decision stage with its lock, the forced-commit flag and the commit selection,
and applies them in the order of the hardware. It has only the stalls and
bypasses of sections 4.2 and 6. The lookup sees records written during it, and
drops a hit on a record that ends during it. It checks one live grant per
line, that no record waits on a freed record, strict commit order, that a
forced commit leaves in the cycle after its decision, and that the pipeline
always drains. All writes are strict, and credits, retries, merges and faults
are left to the message model.

12.4 Results
------------

The models are run by ``make model`` through the script beside them. Each run
uses two threads and is stopped at five minutes, and a stopped run fails. The
verifier is built with deadlock detection and without symmetry reduction. The
figures below come from one run of ``make model`` on revision 843ed1e, which
took 91 minutes with the verifier builds on a shared machine whose load
average was between 8 and 19 on eight cores. The time is that of the check
alone, without building the verifier.

============ ========= =========== ===== ======
Run          States    Rules fired Time  Result
============ ========= =========== ===== ======
msg_snoop    130,007   447,226     24 s  pass
msg_retry    1,343,434 5,536,040   246 s pass
msg_fault    1,024,261 3,685,421   154 s pass
msg_contain  632,457   2,517,894   100 s pass
msg_phread   500,527   1,802,876   88 s  pass
msg_rdshort  177,958   669,629     20 s  pass
msg_partfail 48,526    150,541     5 s   pass
msg_tworead  1,222,740 5,319,309   92 s  pass
msg_rdpart   1,008,887 3,874,095   79 s  pass
msg_phfault  729,228   2,889,787   64 s  pass
msg_phtime   565,770   2,141,601   42 s  pass
msg_tworelax 97,775    312,363     7 s   pass
msg_three    827,881   2,961,503   91 s  pass
msg_rdpoison 312,966   1,047,771   28 s  pass
msg_phclear  1,575,810 6,477,455   141 s pass
msg_comperr  1,007,202 3,889,023   124 s pass
msg_twolast  313,085   1,035,528   25 s  pass
msg_phtread  2,283,882 9,215,881   184 s pass
msg_threerlx 1,667,077 5,925,948   158 s pass
pipe         42,352    157,912     2 s   pass
============ ========= =========== ===== ======

The time of a run grows with the load. With the earlier gate, runs of ``make
model`` at a load average of about 20 took 293 s for msg_fault, and two runs
of msg_retry were stopped at five minutes while they proved that the drained
state stays reachable, after exploring its states in 197 s and 241 s.

A snoop configuration that also held the read explored about 3.9 million
states in 147 s, and its check that the drained state stays reachable then
proved only a few thousand states per second. That run was stopped, and the
read was moved to configurations with fewer writes. The read multiplies the
state count about thirty times, because it can be accepted at any point of
the write traffic. For the same reason msg_fault keeps one fault and one
clear, and the second fault and clear are checked in msg_contain with
``ERROR`` as the only fault. Run through the same script, a fault
configuration with two faults of every kind and two clears explored about
2.9 million states in 254 s, and one with ``ERROR`` and timeouts as the two
faults explored about 1.65 million states in 229 s. Both were stopped at five
minutes. An earlier revision of the model, with one window, checked 885,858
states of msg_fault in 57 s on a less loaded machine.

A second read multiplies the state count again. In trial runs built as the
script builds them, two reads from either line did not finish within five
minutes, with or without a relaxed second write. With both reads on line 0 and
a relaxed second write the run finished, but with far more states than
msg_tworead, which would bring it near the limit at the load of about 20 seen
in earlier runs, so msg_tworead keeps every write strict. A relaxed line that
fails above the stamp of a waiting read is checked with one read in
msg_contain, and two reads meet a relaxed or partial write in msg_tworelax,
which leaves out the writes of bridge 1 for that. Run through the same script,
msg_phfault with one clear as well explored 1,508,136 states in 157 s at a
load average of about 13, so msg_phfault leaves the clear out. The read with a
faulted partial write was stopped while a poisoned home copy was a third fault
kind, because its check that the drained state stays reachable was on course
to run well past five minutes, so msg_rdpart leaves poison to msg_partfail.
msg_phclear holds the read and the clear beside the phantom by keeping one
write of bridge 1, one message of DAT.O and no partial write. It took 174 s,
so a second fault kind was not tried in it. msg_twolast leaves out the writes
of bridge 1, as msg_tworelax does, because the trial runs with two reads from
either line and those writes did not finish within five minutes. msg_comperr
was not tried with a clear, so a window that a timeout opens in it stays open
to the end of the run. msg_phtread is msg_phclear with a timeout in place of
``ERROR``, and msg_threerlx is msg_three with a relaxed second write. Both
took over two and a half minutes, so neither was tried with a partial write.

Every configuration leaves out the items below.

* Every write is one line of its own AXI transaction, so B slots, bursts and
  zero-mask lines are absent.
* Each bridge makes at most two writes, except bridge 0 in msg_three and
  msg_threerlx, which makes three. Only the second write of bridge 0 may be
  relaxed or partial.
* Only bridge 0 reads, once from line 0 or the last line, except in
  msg_tworead, msg_tworelax, msg_three and msg_threerlx, where it reads twice
  from line 0, and in msg_twolast, where it reads twice from line 0 or the
  last line.
  The gate judges a read only once it is ordered. A read that containment
  would answer earlier gets the same answer then, because a window never
  stops containing a read that it contains.
* At most two windows open in a run, except in msg_three and msg_threerlx,
  which have three.
* The phantom agent acts once, on line 0, and never evicts on its own. A grant
  or read at the home writes back or invalidates its copy instead.
* Each lane other than DAT.O in msg_snoop and msg_phread holds one message,
  and link credits are the room in a lane.
* The retry limit is one. ``COMP`` with error occurs only in msg_comperr, and
  poisoned ``READ_DATA`` only in msg_rdpoison. The model has no B or R
  channel, so the BRESP and RRESP that they cause are not checked. Poison
  reaches the home copy only while the line has no live grant, because a
  merged ``COMMIT`` rewrites every byte.
* At most one fault and one clear occur per run, except in msg_contain,
  msg_tworead, msg_tworelax, msg_three, msg_twolast and msg_threerlx, and in
  msg_comperr, which has two faults and no clear.

Each configuration also leaves out the items below, and another configuration
checks them.

============ ===================================================================================================================================================================================
Run          Left out
============ ===================================================================================================================================================================================
msg_snoop    reads, retries and credit grants, faults and containment
msg_retry    phantom agent, reads, relaxed and partial writes, timeouts and late responses, containment clear, DAT.O deeper than one
msg_fault    phantom agent, partial writes, resource shortage and reclaim, the retry limit, a second write of bridge 1, DAT.O deeper than one, a second fault and clear
msg_contain  phantom agent, partial writes, timeouts and late responses, ``RETRY`` with a resource free, resource shortage, a second write of bridge 1
msg_phread   retries and credit grants, faults and containment, a second write of bridge 1
msg_rdshort  phantom agent, relaxed and partial writes, faults other than the retry limit, containment clear, a second write of bridge 1
msg_partfail phantom agent, reads, resource shortage and reclaim, ``RETRY`` with a resource free, a second write of bridge 1
msg_tworead  phantom agent, relaxed and partial writes, reads of the last line, timeouts and late responses, ``RETRY`` with a resource free, resource shortage, a second write of bridge 1
msg_rdpart   phantom agent, a poisoned home copy, resource shortage and reclaim, ``RETRY`` with a resource free, a second write of bridge 1, a second read
msg_phfault  reads, retries and credit grants, timeouts and late responses, ``RETRY`` with a resource free, containment clear
msg_phtime   reads, retries and credit grants, ``ERROR``, ``RETRY`` with a resource free, containment clear
msg_tworelax phantom agent, writes of bridge 1, reads of the last line, timeouts and late responses, ``RETRY`` with a resource free, resource shortage
msg_three    phantom agent, relaxed and partial writes, writes of bridge 1, reads of the last line, timeouts and late responses, ``RETRY`` with a resource free, resource shortage
msg_rdpoison phantom agent, faults other than a poisoned home copy, containment, resource shortage and reclaim, a second write of bridge 1
msg_phclear  partial writes, retries and credit grants, timeouts and late responses, ``RETRY`` with a resource free, a second write of bridge 1, DAT.O deeper than one, a second fault and clear
msg_comperr  phantom agent, ``ERROR``, ``RETRY`` with a resource free, resource shortage, containment clear, a second write of bridge 1, a second read
msg_twolast  phantom agent, writes of bridge 1, timeouts and late responses, ``RETRY`` with a resource free, resource shortage
msg_phtread  partial writes, retries and credit grants, ``ERROR``, ``RETRY`` with a resource free, a second write of bridge 1, DAT.O deeper than one, a second fault and clear
msg_threerlx phantom agent, partial writes, writes of bridge 1, reads of the last line, timeouts and late responses, ``RETRY`` with a resource free, resource shortage
============ ===================================================================================================================================================================================

No configuration checks a phantom agent together with a read and a partial
write or a second clear, or with two reads. None checks a third window
together with partial or bridge 1 writes, two reads of the last line together
with writes of bridge 1, or ``COMP`` with error together with a phantom agent,
``ERROR``, a clear or a second read.

12.5 Review faults in the models
--------------------------------

Each fix below was removed in a copy of a model to show that the model
catches it. These copies are deliberate test bugs and are not part of the
product. Each copy was run in the configuration named, and each failed with a
counterexample. The trace length counts the rules fired after reset.

========================================================================= ============ ================================================= ===== ======================================
Fix removed                                                               Run          Check that fails                                  Trace Test
========================================================================= ============ ================================================= ===== ======================================
review finding 1, a lookup drops a hit on a record that ends during it    pipe         no wait on a free record                          5     test_lookup_hit_ends_in_second_cycle
review finding 3, the home reclaims a resource for a credit grant         msg_retry    deadlock                                          16    test_both_heads_retried_resources_held
review finding 4, the home holds a request until the bridge's ``SNP_RSP`` msg_snoop    one live grant per line                           17    test_rerequest_overtakes_cancelled
review finding 8, a snoop drops a queued ``CANCEL``                       msg_fault    ``CANCELLED`` for a grant that is not live        12    test_snoop_drops_queued_cancel
second review case 17, a grant invalidates every other copy               msg_snoop    no stale shared copy                              8     test_grant_with_phantom_shared_copy
second review case 17, commits become visible in DAT.O order              msg_snoop    strict order at the home                          14    test_two_commits_queued_on_dato
second review case 19, a retried line failed by containment ends          msg_retry    deadlock                                          29    test_contained_retry_ends_record
section 8.3, a read is judged by every containment window since reset     msg_contain  read stamped in an uncleared window answered OKAY 13    test_read_held_past_clear_relaxed_fail
section 8.3, the gate keeps the first numbers of two closed windows       msg_tworead  read stamped in an uncleared window answered OKAY 14    test_read_waits_across_two_clears
section 8.3, ARREADY stays low while reads of the previous epoch wait     msg_tworead  read outside every window answered by containment 21    none
section 8.3, ARREADY is low in the cycle after a clear                    msg_contain  read outside every window answered by containment 10    none
section 8.3, a clear waits for the reads of the previous epoch            msg_contain  read in a window answered from the fabric         23    none
section 8.3, the previous epoch is judged by the window that ended it     msg_contain  read in a window answered from the fabric         12    none
section 8.3, a clear during the AR hold keeps the held first number       msg_three    read in a window answered from the fabric         24    none
section 8.3, ARREADY is low in the cycle after a clear                    msg_phclear  read outside every window answered by containment 11    none
section 8.1, a ``COMP`` with error leaves its line committed              msg_comperr  no failure without ERROR, RETRY or a timeout      11    none
section 12.2, the home reads a granted line only after its ``COMMIT``     msg_twolast  read passed an uncommitted strict write           18    none
section 8.2, a timed-out record waits for the late response               msg_phtread  unexpected response to a write request            7     none
section 8.3, a clear during the AR hold keeps the held first number       msg_threerlx read in a window answered from the fabric         24    none
========================================================================= ============ ================================================= ===== ======================================

Removing the hold of finding 4 leaves the home to do something else with the
early re-request. The copy takes the request as the end of the snooped grant
and grants again. The copy for finding 8 answers ``CANCELLED`` and still sends
the queued ``CANCEL``. The first copy for case 17 writes back a modified copy
but leaves a shared copy valid, and the second applies the younger of two
``COMMIT`` messages waiting on DAT.O first. The copy for case 19 leaves the
contained line waiting for a credit grant, which skips it because its tracker
has retired. The copy for section 8.3 keeps only the latest window and judges
a closed window by a 1-bit epoch, as the earlier rule did. Once a relaxed
line's failure has opened a second window above the read's stamp, the copy
answers the read from the fabric, although the strict write at its stamp was
lost and the read was accepted before the clear. The copy for the two closed
windows keeps only the latest closed window. A read stamped in the first
window waits at the gate while a strict write of another line fails and its
window is cleared. The copy then judges the read by the second window alone
and answers it from the fabric, although the strict write at its stamp was
lost.

The two copies for section 8.3 above were made from an earlier model, whose
gate kept a table of closed windows, and their traces come from that model.
The last five copies were made from the model with read epochs, and their
traces were measured by ``make model-faulty``, which ``make model`` does not
run. The copy without the AR hold accepts a
second read while a clear waits for the first, and at the clear's window it
contains that read, although the read was accepted after the clear. The copy
without the one-cycle hold accepts a read in the cycle after a clear, and the
read then counts as a read of the previous epoch and is contained in the same
way. The copy in which a clear never waits advances the epoch twice over a
waiting read, which is then judged as a read of the current epoch and is
answered from the fabric although it lies in a window. The copy that judges
the previous epoch by the latest window answers a read stamped in a closed
window from the fabric. The copy that takes the first number of every clear,
even during the hold, judges a read by a third window that starts above its
stamp instead of the second window, which contains it.

The last five copies were made from the model with ``COMP`` with error, one
for each configuration added with it, and their traces were measured by
``make model-faulty``. The copy without the one-cycle hold fails in
msg_phclear as it does in msg_contain, and its trace passes no step of the
phantom. The copy that opens a window when a ``COMP`` with error arrives
fails the younger strict write of bridge 0, which had not committed and had
lost nothing. The copy in which the home answers a ``READ`` of the last line
without waiting for the line's grant to end sends the second of two reads of
that line the data from before a strict write to it, whose ``COMMIT`` is still
on DAT.O. The copy in which a timed-out request ends its record at once meets
the late ``GRANT`` with no record waiting for it. The copy that takes the
first number of every clear fails in msg_threerlx as it does in msg_three,
and its trace has no relaxed write.

Once any fault has occurred, no property requires that a line outside every
window and without a fault of its own still commits. A copy in which a failed
relaxed line retires before it is the head, so that its window opens below an
older strict line, passed msg_threerlx with 1,851,838 states, and the model
does not catch that bug.

13. Test Plan
=============

Each case below is a directed top-level test. The first group comes from the
model runs and the review, and the second from the corner cases of the
requirements.

====================================== ====================================================================================================== ========================================================================================
Test                                   Stimulus                                                                                               Check
====================================== ====================================================================================================== ========================================================================================
test_same_line_write_meets_comp        write A to line X commits, write C to X is accepted so that its second lookup cycle meets A's ``COMP`` C commits after A, no hang
test_snoop_same_cycle_as_grant         snoop a line in the cycle its grant arrives, for the head and for a younger strict line                head forced commit and ``RELEASED``, younger ``CANCELLED`` and re-request
test_snoop_rsps_starved                hold RSP.S credits at zero during a snoop that cancels, while the re-request is sent                   the home model sees no request before ``CANCELLED``, one owner
test_snoop_meets_queued_cancel         containment cancels a granted line while REQ.W credits are zero, then snoop it                         one ``CANCELLED``, no ``CANCEL`` sent
test_head_retry_resource_reclaim       two home resources, head retried while younger strict writes hold both                                 the home reclaims by snoop, both streams drain
test_resource_limit_random_retries     strict, relaxed, partial and chained writes, reads on six IDs, random ``RETRY``, 2 then 4 resources    commit order, memory, reads, B and R, every credit grant spent once, none left reserved
test_read_same_line_races_commit       home delays DAT.O while a read of the same line arrives after the strict write committed               read data includes the write
test_phantom_dirty_lines_random        phantom agents hold lines modified, random grants and snoops                                           final memory and reads match the model
test_two_bridge_random                 two bridges write strict data and flag pairs and relaxed lines to eight lines, with retries and snoops each bridge's order at the home, final memory, reads, no hang
test_full_empty_full_same_line         full, all-zero-strobe and full writes to one line                                                      commits in order, no early request
test_error_then_same_line_write        ``ERROR``, retry limit and timeout, each followed by a write to the same line                          the second write commits
test_contain_clear_with_writes_waiting fail a strict write, clear containment while older strict writes and reads wait                        window outcome of section 8.3
test_relaxed_fail_then_strict_flag     a relaxed write fails, a strict flag write follows                                                     the flag gets SLVERR and is not committed
test_contain_retried_line              containment fails a line waiting for a credit grant                                                    its reissue is sent credited, the ``GRANT`` is answered with ``CANCEL``, its record ends
test_read_after_contain_clear          reads after the clear with no new strict write                                                         OKAY
test_read_waits_across_two_windows     a read stamped in a window waits at the gate while the window clears and a second opens                SLVERR
test_read_waits_across_two_clears      a read stamped in a window waits at the gate while two windows open and clear                          SLVERR, and reads accepted after the last clear proceed
test_read_waits_across_sequence_wrap   a read with stamp T cannot leave the AR queue (read trackers full, RREADY low) while strict AWs follow   AWs up to number T+2^14 accepted, none after until the read leaves, the read returns OKAY
test_long_open_window                  a strict write gets ``ERROR`` and its window, with first number F, stays open while strict AWs follow  AWs up to number F+2^14-1 accepted, none after until cycle m+4 of a clear in cycle m
test_retry_waits_across_age_wrap       a read, then a strict write retried, credit grants withheld while 2^14+8 relaxed AWs follow            every AW accepted and none held by the age hold, each credit grant then reissues the oldest of the read, the head and three retried relaxed writes
test_age_hold_read_behind_strict       a read waits at the gate behind a strict write whose grant is withheld while 40,000 relaxed AWs        AW of age 32,768 held until the read's R beat and accepted within 12 cycles of it, the read reissued before the younger write
                                       follow, the write of age 32,767 is retried, then the strict write is granted and the read retried
test_age_hold_unanswered_write         a strict write is left unanswered while 40,000 relaxed AWs follow, then the write of age 32,767        AW of age 32,768 held until the strict write's ``COMP`` and accepted within 12 cycles of it, the strict write reissued first
                                       and the strict write are retried in that order
test_age_hold_chained_write            two relaxed writes to one line with the first ``COMP`` withheld, 40,000 relaxed AWs and a read of      AW of age 32,768 held until the second line's ``COMP`` and accepted within 12 cycles of it, the second line reissued before the read
                                       age about 32,700 left unanswered, the read retried, the ``COMP`` sent and the second line retried
test_fixed_write_then_read             FIXED write then a read                                                                                B SLVERR, the read completes
test_late_response_after_timeout       the home answers after the timeout while new traffic reuses slots                                      late messages change no reused tracker, B slot or response
test_reset_skew_credits                the peer leaves reset cycles before or after the bridge                                                every lane gets its full credits
test_head_retry_with_younger_grants    retry the head while younger writes hold grants                                                        order kept, head commits after its credit grant
test_wrap_aliases_partial_write        WRAP burst returning to a line with a partial write in flight                                          chain order, merged bytes correct
test_read_behind_strict_under_snoops   a read behind a strict write to another line under heavy snooping                                      read waits for the write, no snoop over 24 cycles
test_reset_under_traffic               reset in mid-traffic, then access in the first cycle after reset                                       no transfer in reset, clean restart
test_window_opens_with_clear           the clear's APB write swept over 20 cycles around the failing line's ``ERROR``                         one switch from a window kept open to a closed one, registers, later write and read as section 8.3
test_head_merge_snoop                  snoop a partial head or relaxed line 0 to 4 cycles after its ``GRANT_DATA``, six kinds of traffic      forced commit of the merged line, then ``RELEASED``, never ``CANCELLED``
test_partial_takes_failed_record       a failed relaxed line retires as its record's next owner, a partial line, gets ``GRANT_DATA``          the merged line commits, B of each write as the model gives, no hang
test_quiesce_request_meets_valid       quiesce by pin or CTRL.QUIESCE 0 to 3 edges after AWVALID and ARVALID rise                             no AW or AR after edge R, acknowledge after the drain, AW and AR again at D+1
test_quiesce_ack_waits_for_inputs      an AW and an AR accepted as the request arrives, W beats and RREADY held back                          acknowledge only after the beats are taken and every line has drained
test_aw_ready_with_w_held              eight 4-beat AWs back to back with WVALID low, then the W beats of one burst at a time                 three AWs accepted, each later AW at the edge that section 4.1 gives
test_snoop_bound_full_fifo             16 credits on DAT.O and RSP.S, every SNP credit kept in use, the head's grant held while 24 younger    every ``SNP_RSP`` within 16 cycles of its ``SNP_INV`` (section 6)
                                       strict lines are granted and snooped, the head granted 1 to 12 cycles after a snoop of the next line
test_snoop_bound_random                as above, with random line counts, hold times, grant delays, snoop orders and strobes                  as above
test_snoop_bound_after_rsps_lack       16 credits on REQ.W, REQ.R, RSP.S and DAT.O, the head's grant held while 60 strict lines behind it are every ``SNP_RSP`` of a snoop that the credit condition of section 6 covers within 16
                                       granted a cycle after each request and snooped as soon as a SNP credit is free, no RSP.S credit        cycles of its ``SNP_INV``, never more than 8 snoops unanswered and each SNP credit after
                                       returned from edge 108 until edge 176                                                                  the initial ones in the cycle of its ``SNP_RSP`` (section 3.2), ``CANCELLED`` while the
                                                                                                                                              head is held
test_snoop_bound_lack_random           as above, with random RSP.S and DAT.O credit gaps, head hold times, strict and relaxed lines, strobes  as above, with both ``CANCELLED`` and forced ``RELEASED`` answers among the covered
                                       and snoop targets                                                                                      snoops
test_snoop_bound_scarce_dato           2 DAT.O credits, each returned in the cycle after its ``COMMIT``, and 16 on REQ.W, REQ.R and RSP.S,    every ``SNP_RSP`` of a covered snoop within 16 cycles of its ``SNP_INV``, with the DAT.O
                                       four rounds of a held head with 16 strict and 16 relaxed lines behind it in random order, granted a    and RSP.S counters of section 3.2 rebuilt from the ports, no ``COMMIT`` or ``SNP_RSP``
                                       cycle after each request and snooped as soon as a SNP credit is free                                   whose credit was spent at a zero counter, SNP credits as above, and some snoops exempt
                                                                                                                                              by a zero counter while credits returned less messages sent stay above zero
test_snoop_bound_queued_forced         16 credits on REQ.W, REQ.R, RSP.S and DAT.O, 16 relaxed lines spend every DAT.O credit and none is     ``SNP_RSP`` of W within 16 cycles of its ``SNP_INV`` (section 6, with the counters of
                                       returned, eight relaxed lines are granted and seven of them snooped one per cycle, youngest or oldest  section 3.2), seven snoops unanswered when W arrives, each snoop answered ``RELEASED``
                                       line first, DAT.O credits returned one per cycle from 12 cycles after the last of those snoops, and    after a ``COMMIT`` of its line that leaves after the lack
                                       the eighth line W snooped in the first cycle whose DAT.O counter holds a returned credit, four rounds
                                       with W the oldest or the youngest line
test_snoop_bound_queued_random         as above, ten rounds with 1 to 7 forced commits queued, random snoop order, place of W and strobes,    as above, with at least one queued snoop unanswered when W arrives
                                       credits returned from 4 to 40 cycles after the last queued snoop, and W up to 3 cycles late
test_reissue_order_writes              three relaxed writes of rising age retried youngest first, 16-line bursts on REQ.W, ``CRD_GRANT``      each credited request and ``CRD_RETURN`` against the oldest request retried 16 cycles
                                       messages 0, 3 and 8 cycles apart                                                                       before its ``CRD_GRANT`` (section 3.5, rule 6)
test_reissue_order_reads               the same with three reads and ``READ`` messages streaming on REQ.R                                     as above
test_reissue_order_equal_ages          a write and a read of the same age retried, one credit grant at a time                                 the write is reissued first
test_reissue_order_random              40 rounds of retried writes and reads, bursts on both lanes and a burst of credit grants               as test_reissue_order_writes
test_timeouts_expire_together          TIMEOUT 199 and 19, grant and ``COMMIT`` waits started in the same cycles, answers around the          every wait against the window of section 8.2: a late ``GRANT`` gets ``CANCEL``, SLVERR,
                                       window, ``COMP`` held past it                                                                          log entries and ``irq_o``
test_timeout_under_comp_stream         TIMEOUT 99, the head's ``GRANT`` held 3,000 cycles while relaxed 4 KiB writes on four IDs bring a      the head times out in the window, its late ``GRANT`` gets ``CANCEL``, BRESP SLVERR
                                       ``COMP`` in every cycle
test_timeouts_random_edges             TIMEOUT 15 to 199, reads, strict chains, relaxed and retried writes answered within 6 cycles of a tick as test_timeouts_expire_together
test_empty_head_forced_commits         2 DAT.O credits, relaxed 4 KiB bursts on IDs 2 to 5, each line snooped with its ``GRANT``, which waits B of each H within ``WR_TRACKERS`` cycles of the last older ``COMMIT``, plus 16 cycles
                                       for a SNP credit, six strict one-beat writes H with all strobes low, the first near edge 1378 and then to BVALID (section 4.3), every snoop ``RELEASED`` after its ``COMMIT``
                                       one after every two bursts
test_failed_head_forced_commits        as above, with each H a full line whose request gets ``ERROR``                                         as above, BRESP SLVERR for each H
test_data_head_forced_commits          1 DAT.O credit, grants 1 cycle after the request, relaxed 4 KiB bursts, a strict full-line write H     no line that commits as the head is passed by more ``COMMIT`` messages than the head
                                       near edge 1378, then more bursts, and once four lines up to H are left uncommitted, every SNP credit   may lose selections in a row (section 4.3)
                                       spent on a granted line younger than H
test_empty_head_forced_random          as test_empty_head_forced_commits, with random burst lengths and strobes, and a one-beat write with    as test_empty_head_forced_commits for each such write that retires as the head
                                       all strobes low, mostly relaxed, every 150 to 400 cycles
====================================== ====================================================================================================== ========================================================================================

The four tests of the age hold check AW acceptance in every cycle against a
model of section 3.7 in the testbench. The model counts the AWs, gives every
write and read its age and quarter, and ends each request at the port event
that section 3.7 names. It fails an AW that opens a quarter while a request of
the quarter before the current one is pending, and an AW held for 64 cycles or
more that is accepted later than the 12th cycle after the last ending event.
It also fails any run of more than 16 cycles with AWVALID high and AWREADY
low that the hold does not allow, and a credited request that is not the
oldest of the requests retried at least 16 cycles before its ``CRD_GRANT``.

The tests below follow the counterexamples of section 12.5, one test each,
with the events in the order of the trace.

====================================== ============================================================================================================================================================================= ========================================================================
Test                                   Stimulus                                                                                                                                                                      Check
====================================== ============================================================================================================================================================================= ========================================================================
test_lookup_hit_ends_in_second_cycle   lines X, Y and X on three consecutive cycles, X's grant and a snoop of X in the fourth, X's ``COMP`` in the fifth                                                             the second X line requests and commits after the first, no hang
test_both_heads_retried_resources_held two bridges, two home resources, each bridge writes line 0 and then another line, and again with crossed lines, both younger writes are granted first both heads are retried, the home snoops a granted line, both streams drain
test_rerequest_overtakes_cancelled     write line 0 then line 1, another agent requests line 1 after its grant, RSP.S held so the re-request reaches the home first                                                  no second grant before ``CANCELLED``, one owner of line 1
test_snoop_drops_queued_cancel         a write to line 0 times out, a younger write waits for a REQ.W credit, the late grant arrives with no REQ.W credit, the other bridge requests line 0                          one ``CANCELLED`` and no ``CANCEL`` for the late grant
test_grant_with_phantom_shared_copy    a phantom agent reads line 0, then a strict write to line 0 is granted and commits                                                                                            the phantom copy is invalidated before the grant
test_two_commits_queued_on_dato        strict writes to line 1 and then line 0, both granted, both ``COMMIT`` messages on DAT.O before the home takes the first                                                      the home makes line 1 visible before line 0
test_contained_retry_ends_record       the other bridge holds both resources, the first write gets ``ERROR``, the second is retried and containment fails it before its credit grant                                 the credit grant is used or returned, the record ends, the bridge drains
test_read_held_past_clear_relaxed_fail strict write to line 0, relaxed write to line 1, a read of line 0 held at the gate, ``ERROR`` for the strict write, a clear, ``ERROR`` for the relaxed one                    the read gets SLVERR with zero data and sends no ``READ``
====================================== ============================================================================================================================================================================= ========================================================================
