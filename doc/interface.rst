.. ============================================================================
.. interface.rst : Angelica-IOCB interface specification
.. ============================================================================

=================================
Angelica-IOCB I/O-Coherent Bridge
=================================

Interface Specification
=======================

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

Every output leaves a flop. Every input is registered before it reaches logic
with fan-out. Struct ports are packed, with the first field of the struct in
the most significant bits.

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
``s_axi_awready_o``   out 1     ready, low while no B slot is free or AW is blocked by quiesce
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
``s_axi_wready_o``    out 1     ready, low until the beat's AW is accepted and while no tracker or record is free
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
each credit within two cycles. A SNP credit is returned when the snoop leaves
the snoop FIFO for lookup. The peer must sink DAT.O and RSP.S without waiting
for any other message (rule 5).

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
   one reissue, marked as credited. The bridge reissues its oldest retried
   request by AXI acceptance order, reads and writes together. A
   ``CRD_GRANT`` that finds nothing to reissue goes back as ``CRD_RETURN``.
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
