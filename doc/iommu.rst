.. ============================================================================
.. iommu.rst : Angelica-IOMMU interface specification
.. ============================================================================

======================================
Angelica-IOMMU Interface Specification
======================================

1. Design
=========

Angelica-IOMMU is a two-stage I/O memory management unit. It is placed in
front of the Angelica-IOCB bridge, and it can also be used alone in front of
any AXI4 slave. DMA masters address memory with an I/O virtual address (IOVA)
and a device ID. The IOMMU reads the device's context from memory, translates
the IOVA through the device's stage-1 tables into an intermediate physical
address (IPA), translates the IPA through the stage-2 tables of the device's
virtual machine into a physical address (PA), checks permissions and forwards
the transaction with the PA. A transaction that fails is terminated with
SLVERR and recorded in a fault queue.

One translation serves a whole AXI burst. A legal burst never crosses a 4 KiB
boundary and the smallest page is 4 KiB, so every beat lies in the page of the
start address. Translations are cached in an IOTLB. A miss starts a table walk
on the walk port, and several walks run at once while each channel forwards
its transactions strictly in acceptance order.

The block has one clock, ``clk_i``, for every port, and one active-low
asynchronous reset, ``rst_ni``. The target clock is 384 MHz.

1.1 Units
---------

The IOMMU is built from the units listed below. The top level is
``agl_iommu``.

================== ================== ========================================================================================================================================
Unit               Top module         Function
================== ================== ========================================================================================================================================
Translation queues ``agl_mmu_txq``    one per channel, address acceptance, IOTLB lookup, walk requests, permission check, in-order issue, and in the AR instance the read gate
Write data router  ``agl_mmu_wroute`` W beats forwarded or drained in AW order
IOTLB              ``agl_mmu_tlb``    translation cache with two lookup ports and one fill port
Walk caches        ``agl_mmu_wcache`` context cache, stage-1 walk cache and stage-2 TLB
Table walker       ``agl_mmu_walker`` walk slots, walk port, entry checks, nested stage-2 walks
Response unit      ``agl_mmu_resp``   per-ID response order, local error responses, B and R multiplexers
Control and status ``agl_mmu_csr``    APB registers, fault queue, containment table, invalidation, interrupt, event counters
================== ================== ========================================================================================================================================

1.2 Parameters
--------------

The module parameters of ``agl_iommu`` are listed below. Every size must be a
power of two and at least 2.

=================== ======= ================================================================
Parameter           Default Meaning
=================== ======= ================================================================
``TXQ_DEPTH``       16      entries of each translation queue
``TLB_ENTRIES``     64      IOTLB entries
``WALKS``           8       walk slots and walk-port reads in flight, at most 16
``CTX_ENTRIES``     16      context cache entries
``S1W_ENTRIES``     16      stage-1 walk cache entries
``S2_ENTRIES``      32      stage-2 TLB entries
``LOCAL_RSP``       8       terminated transactions waiting for their response, per channel
``OUTSTANDING``     256     forwarded transactions without an upstream response, per channel
``FAULT_DEPTH``     16      fault queue records, at most 16
``CONTAIN_ENTRIES`` 8       containment table entries, at most 8
=================== ======= ================================================================

The fixed widths below are package constants.

================== ===== ===============================================
Constant           Value Meaning
================== ===== ===============================================
``IOVA_WIDTH``     64    upstream address bits
``PA_WIDTH``       48    downstream, walk-port and physical address bits
``DEVICE_WIDTH``   16    device ID bits
``VMID_WIDTH``     16    virtual machine ID bits
``ID_WIDTH``       8     AXI ID bits
``DATA_WIDTH``     512   AXI data bits on every port
``WALK_ID_WIDTH``  4     walk-port ID bits
``APB_ADDR_WIDTH`` 12    APB address bits
``APB_DATA_WIDTH`` 32    APB data bits
================== ===== ===============================================

2. Ports
========

Every output leaves a flop. Edges in this specification are rising edges of
``clk_i``. A signal is sampled at an edge with the value it held in the cycle
before that edge, and a flop output changes at an edge. A handshake occurs at
an edge at which VALID and READY are both sampled high. A transaction is
accepted at the edge of its upstream address handshake. An APB access
completes at the edge at which PSEL, PENABLE and PREADY are sampled high, and
a register write takes effect at that edge.

2.1 Clock, reset and interrupt
------------------------------

The clock, reset and interrupt ports are listed below.

========== === ===== =========================================================================
Port       Dir Width Description
========== === ===== =========================================================================
``clk_i``  in  1     clock for every port
``rst_ni`` in  1     asynchronous reset, active low, released through a two-stage synchronizer
``irq_o``  out 1     level interrupt (section 10.3)
========== === ===== =========================================================================

2.2 Upstream AXI4 slave
-----------------------

The upstream port is an AXI4 slave with 512-bit data, 64-bit strobes, 8-bit
IDs and 64-bit addresses. AWUSER carries the relaxed-ordering bit and the
device ID, and ARUSER the device ID. The write address channel is listed
below.

==================== === ===== =========================================================
Port                 Dir Width Description
==================== === ===== =========================================================
``s_axi_awid_i``     in  8     write ID
``s_axi_awaddr_i``   in  64    IOVA of the first byte, may be unaligned
``s_axi_awlen_i``    in  8     beats minus one
``s_axi_awsize_i``   in  3     bytes per beat, log2
``s_axi_awburst_i``  in  2     burst type, only INCR (1) is checked for a 4 KiB crossing
``s_axi_awlock_i``   in  1     passed downstream
``s_axi_awcache_i``  in  4     passed downstream
``s_axi_awprot_i``   in  3     passed downstream, bit 0 set marks a privileged access
``s_axi_awqos_i``    in  4     passed downstream
``s_axi_awregion_i`` in  4     passed downstream
``s_axi_awuser_i``   in  17    bit 16 relaxed ordering, bits 15:0 device ID
``s_axi_awvalid_i``  in  1     valid
``s_axi_awready_o``  out 1     ready, low while the AW queue is full
==================== === ===== =========================================================

The write data and write response channels are listed below. W beats carry no
ID, so they belong to accepted AWs in acceptance order.

================== === ===== ======================================================================
Port               Dir Width Description
================== === ===== ======================================================================
``s_axi_wdata_i``  in  512   write data
``s_axi_wstrb_i``  in  64    byte strobes
``s_axi_wlast_i``  in  1     last beat of the burst, passed downstream
``s_axi_wvalid_i`` in  1     valid
``s_axi_wready_o`` out 1     ready, low for a beat whose AW has not left the AW queue (section 6.3)
``s_axi_bid_o``    out 8     write ID
``s_axi_bresp_o``  out 2     downstream BRESP, or 2 (SLVERR) for a terminated write
``s_axi_bvalid_o`` out 1     valid
``s_axi_bready_i`` in  1     ready
================== === ===== ======================================================================

The read address and read data channels are listed below.

==================== === ===== =========================================================
Port                 Dir Width Description
==================== === ===== =========================================================
``s_axi_arid_i``     in  8     read ID
``s_axi_araddr_i``   in  64    IOVA of the first byte, may be unaligned
``s_axi_arlen_i``    in  8     beats minus one
``s_axi_arsize_i``   in  3     bytes per beat, log2
``s_axi_arburst_i``  in  2     burst type, only INCR (1) is checked for a 4 KiB crossing
``s_axi_arlock_i``   in  1     passed downstream
``s_axi_arcache_i``  in  4     passed downstream
``s_axi_arprot_i``   in  3     passed downstream, bit 0 set marks a privileged access
``s_axi_arqos_i``    in  4     passed downstream
``s_axi_arregion_i`` in  4     passed downstream
``s_axi_aruser_i``   in  16    device ID
``s_axi_arvalid_i``  in  1     valid
``s_axi_arready_o``  out 1     ready, low while the AR queue is full
``s_axi_rid_o``      out 8     read ID
``s_axi_rdata_o``    out 512   downstream RDATA, or zero for a terminated read
``s_axi_rresp_o``    out 2     downstream RRESP, or 2 (SLVERR) for a terminated read
``s_axi_rlast_o``    out 1     last beat of the burst
``s_axi_rvalid_o``   out 1     valid
``s_axi_rready_i``   in  1     ready
==================== === ===== =========================================================

2.3 Downstream AXI4 master
--------------------------

The downstream port is an AXI4 master that matches the slave port of
Angelica-IOCB signal for signal, with 512-bit data, 8-bit IDs, 48-bit
addresses and a 1-bit AWUSER. Only the address and AWUSER differ from the
upstream transaction. Every other field is passed through unchanged in both
directions. The ports are listed below.

==================== === ===== ============================================
Port                 Dir Width Description
==================== === ===== ============================================
``m_axi_awid_o``     out 8     upstream AWID
``m_axi_awaddr_o``   out 48    PA of the first byte
``m_axi_awlen_o``    out 8     upstream AWLEN
``m_axi_awsize_o``   out 3     upstream AWSIZE
``m_axi_awburst_o``  out 2     upstream AWBURST
``m_axi_awlock_o``   out 1     upstream AWLOCK
``m_axi_awcache_o``  out 4     upstream AWCACHE
``m_axi_awprot_o``   out 3     upstream AWPROT
``m_axi_awqos_o``    out 4     upstream AWQOS
``m_axi_awregion_o`` out 4     upstream AWREGION
``m_axi_awuser_o``   out 1     relaxed-ordering bit, upstream AWUSER bit 16
``m_axi_awvalid_o``  out 1     valid
``m_axi_awready_i``  in  1     ready
``m_axi_wdata_o``    out 512   upstream WDATA
``m_axi_wstrb_o``    out 64    upstream WSTRB
``m_axi_wlast_o``    out 1     upstream WLAST
``m_axi_wvalid_o``   out 1     valid
``m_axi_wready_i``   in  1     ready
``m_axi_bid_i``      in  8     write ID, passed upstream
``m_axi_bresp_i``    in  2     write response, passed upstream
``m_axi_bvalid_i``   in  1     valid
``m_axi_bready_o``   out 1     ready (section 6.4)
``m_axi_arid_o``     out 8     upstream ARID
``m_axi_araddr_o``   out 48    PA of the first byte
``m_axi_arlen_o``    out 8     upstream ARLEN
``m_axi_arsize_o``   out 3     upstream ARSIZE
``m_axi_arburst_o``  out 2     upstream ARBURST
``m_axi_arlock_o``   out 1     upstream ARLOCK
``m_axi_arcache_o``  out 4     upstream ARCACHE
``m_axi_arprot_o``   out 3     upstream ARPROT
``m_axi_arqos_o``    out 4     upstream ARQOS
``m_axi_arregion_o`` out 4     upstream ARREGION
``m_axi_arvalid_o``  out 1     valid
``m_axi_arready_i``  in  1     ready
``m_axi_rid_i``      in  8     read ID, passed upstream
``m_axi_rdata_i``    in  512   read data, passed upstream
``m_axi_rresp_i``    in  2     read response, passed upstream
``m_axi_rlast_i``    in  1     last beat, passed upstream
``m_axi_rvalid_i``   in  1     valid
``m_axi_rready_o``   out 1     ready (section 6.4)
==================== === ===== ============================================

2.4 Walk port
-------------

The walk port is a read-only AXI4 master with the AR and R channels only. Each
walk read fetches one 64-byte line, holding either a device context or the
page table entry that the walk needs. The fixed fields take the values in the
table below, which lists the ports.

==================== === ===== ==================================================
Port                 Dir Width Description
==================== === ===== ==================================================
``w_axi_arid_o``     out 4     walk slot
``w_axi_araddr_o``   out 48    line address, bits 5:0 zero
``w_axi_arlen_o``    out 8     always 0, one beat
``w_axi_arsize_o``   out 3     always 6, 64 bytes
``w_axi_arburst_o``  out 2     always 1, INCR
``w_axi_arlock_o``   out 1     always 0
``w_axi_arcache_o``  out 4     always 0b0010, normal non-cacheable non-bufferable
``w_axi_arprot_o``   out 3     always 0b001, privileged secure data access
``w_axi_arqos_o``    out 4     always 0
``w_axi_arregion_o`` out 4     always 0
``w_axi_arvalid_o``  out 1     valid
``w_axi_arready_i``  in  1     ready
``w_axi_rid_i``      in  4     walk slot of the read
``w_axi_rdata_i``    in  512   the line, byte i on bits 8i+7:8i
``w_axi_rresp_i``    in  2     any value other than OKAY is a walk-port error
``w_axi_rlast_i``    in  1     ignored, every read has one beat
``w_axi_rvalid_i``   in  1     valid
``w_axi_rready_o``   out 1     ready
==================== === ===== ==================================================

At most ``WALKS`` reads are outstanding, at most one for each slot, so RID
always names exactly one outstanding read. The table memory may return reads
in any order.

2.5 APB4 slave
--------------

The register port is an APB4 slave with a 12-bit address and 32-bit data. It
is listed below.

================= === ===== =================================
Port              Dir Width Description
================= === ===== =================================
``apb_psel_i``    in  1     select
``apb_penable_i`` in  1     access phase
``apb_pwrite_i``  in  1     write
``apb_paddr_i``   in  12    byte address, bits 1:0 ignored
``apb_pwdata_i``  in  32    write data
``apb_pstrb_i``   in  4     byte strobes (section 10.1)
``apb_pprot_i``   in  3     accepted and ignored
``apb_pready_o``  out 1     ready, high in every access phase
``apb_prdata_o``  out 32    read data
``apb_pslverr_o`` out 1     error (section 10.1)
================= === ===== =================================

2.6 Requirements on the system
------------------------------

The IOMMU relies on the rules below.

* The upstream master never makes BREADY or RREADY wait for the acceptance or
  the response of another transaction. WLAST agrees with AWLEN, because the
  IOMMU counts W beats by AWLEN.
* The downstream slave returns the responses of each ID in order, as AXI
  requires, and may interleave R beats of different IDs.
* Walk reads reach memory on a path that the traffic of the downstream port
  cannot block, because a walk may be all that keeps an older transaction
  from being forwarded.
* The downstream slave and the table memory are reset together with the
  IOMMU (section 11).

3. Translation Structures
=========================

3.1 Device context
------------------

The device context table is placed in memory at ``DCT_BASE``, a 4 KiB aligned
PA. It holds one 64-byte context for each device ID below ``DCT_LIMIT``, the
context of device d at ``DCT_BASE`` + 64 d (modulo 2^48), so one walk read
fetches a whole context. A context is eight little-endian 64-bit words, with
word w at byte offset 8w. Its fields are listed below.

====== ===== ======== ===================================================================================
Word   Bits  Field    Meaning
====== ===== ======== ===================================================================================
0      0     V        context valid
0      2:1   S1_MODE  stage-1 mode
0      4:3   S2_MODE  stage-2 mode
0      5     FSUP     suppress the fault records of this device (section 8.2)
0      15:6  reserved must be zero
0      31:16 VMID     virtual machine ID
0      63:32 reserved must be zero
1      11:0  reserved must be zero
1      47:12 S1_ROOT  page number of the stage-1 root table, an IPA when stage 2 is on and a PA otherwise
1      63:48 reserved must be zero
2      11:0  reserved must be zero
2      47:12 S2_ROOT  page number of the stage-2 root table, a PA
2      63:48 reserved must be zero
3 to 7 63:0  reserved must be zero
====== ===== ======== ===================================================================================

The mode encodings of both stages are listed below.

==== =========== =========== ===========
Mode Meaning     Input width Start level
==== =========== =========== ===========
0    stage off   none        none
1    three-level 39 bits     1
2    four-level  48 bits     0
3    reserved    none        none
==== =========== =========== ===========

A context is malformed when V is clear, when a reserved bit is set or when
either mode is 3. Reserved bits are checked whatever the modes, but the root
field of a stage that is off is ignored.

Stage-2 TLB entries are tagged by VMID and not by device (section 5.2). Every
context with stage 2 on and a given VMID must therefore hold the same S2_MODE
and S2_ROOT. Otherwise a device can be translated through the stage-2 tables
of another device of its VMID.

3.2 Page table entries
----------------------

Both stages use one table format. A table is 4 KiB of 512 little-endian
eight-byte entries and is 4 KiB aligned. The entry fields are listed below.

===== ======== ===================================================
Bits  Field    Meaning
===== ======== ===================================================
0     V        valid
1     R        read permitted
2     W        write permitted
3     U        unprivileged access permitted, used at stage 1 only
4     A        accessed, must be set in a leaf
5     D        dirty, must be set in a leaf for a write
11:6  reserved must be zero
47:12 PPN      page number of the next table or of the mapped page
63:48 reserved must be zero
===== ======== ===================================================

A valid entry with R and W clear is a pointer to the next table at PPN times
4096, and its U, A and D bits are ignored. Every other valid entry is a leaf.
The IOMMU never writes an entry, so software sets A and D.

3.3 Levels
----------

Levels are numbered the same way in both stages, whatever the mode. Each level
indexes 9 input address bits, as listed below.

===== ================== ===============
Level Input bits indexed Leaf maps
===== ================== ===============
0     47:39              no leaf allowed
1     38:30              1 GiB
2     29:21              2 MiB
3     20:12              4 KiB
===== ================== ===============

A four-level stage starts at level 0 and a three-level stage at level 1. The
entry for input address x in the table at base B (a page number times 4096) is
at B + 8 times the bits of x that the level indexes. The walk read fetches the
64-byte line holding it (address bits 5:0 cleared) and takes the entry from
RDATA bits 64k+63:64k, where k is address bits 5:3. A leaf maps a page of its
level's size at PPN times 4096, and an input address maps to that page base
plus its bits below the page size.

4. Translation
==============

4.1 Order of checks
-------------------

Each transaction is checked in the order below, and the first failing check
decides its outcome. Containment (section 9) is decided apart and overrides
every outcome of this section.

1. An INCR burst whose last byte lies in another 4 KiB page than its first
   byte faults CROSS_4K. The first byte is AxADDR. The last byte is AxADDR
   with its low AxSIZE bits cleared, plus (AxLEN + 1) times 2^AxSIZE, minus
   one. Other burst types are never checked. The check applies whatever
   CTRL holds.
2. With CTRL.ENABLE clear, translation is off (section 4.6).
3. With CTRL.ENABLE set, the IOTLB is looked up (section 5.1). A hit whose
   permissions pass gives the translation. Otherwise the transaction walks,
   and the checks of sections 4.2 to 4.5 are made in that order.

CTRL.ENABLE and CTRL.BYPASS are taken for each transaction as they stand after
its acceptance edge, so a CTRL write that completes at the same edge applies
to it. A transaction accepted earlier keeps the mode it was given.

4.2 Device and context
----------------------

1. A device ID at or above ``DCT_LIMIT`` faults DEVICE_RANGE without a walk
   read.
2. The context comes from the context cache or from one walk read. A
   walk-port error on that read faults WALK_ERROR at stage 0, level 0.
3. A malformed context (section 3.1) faults CONTEXT.

4.3 Stage 1
-----------

With stage 1 off the IPA is the IOVA, all 64 bits of it. With stage 1 on the
steps below give the IPA.

1. IOVA bits above the stage-1 input width (bits 63:39 for three levels,
   63:48 for four) that are not all zero fault ADDRESS_SIZE at stage 1, at the
   start level.
2. The walk starts from the deepest stage-1 walk cache hit (section 5.2), or
   else from S1_ROOT at the start level. It reads one entry per level until it
   reaches a leaf, and checks each entry as section 4.5 gives.
3. With stage 2 on, each table address that does not come from the walk cache
   is an IPA and is translated by stage 2 before the read (section 4.4). This
   covers S1_ROOT and the next table of every pointer.
4. A walk-port error on a stage-1 read faults WALK_ERROR at stage 1, at the
   level of the read.
5. The IPA is the leaf's page base plus the IOVA bits below its page size.

4.4 Stage 2
-----------

With stage 2 off the PA is the IPA. If stage 1 is off too, IPA bits 63:48 that
are not all zero fault ADDRESS_SIZE at stage 0, level 0. With stage 2 on, an
IPA x is translated by the steps below. It is either the address of a stage-1
table or the final IPA of the transaction.

1. Bits of x above the stage-2 input width that are not all zero fault
   ADDRESS_SIZE at stage 2, at the start level.
2. A stage-2 TLB hit whose permissions pass for this use gives the PA.
   Otherwise a stage-2 walk starts from S2_ROOT at the start level. It reads
   one entry per level until it reaches a leaf, and checks each entry as
   section 4.5 gives.
3. A walk-port error on a stage-2 read faults WALK_ERROR at stage 2, at the
   level of the read.

The two uses differ in the permission they need and in the IPA that a fault
reports, as listed below.

===================== ======================= ==========================================================================
Use                   Permission needed       IPA reported by a stage-2 fault
===================== ======================= ==========================================================================
stage-1 table address R, as a read            IPA of the stage-1 entry being fetched (table base plus 8 times its index)
final IPA             that of the transaction final IPA of the transaction's first byte
===================== ======================= ==========================================================================

4.5 Entry checks
----------------

Every entry read at either stage is checked in the order below, and the first
failing check decides. The fault carries the stage and the level of the entry.

===== ======================================================================================= ===========
Order Condition                                                                               Cause
===== ======================================================================================= ===========
1     V clear                                                                                 TRANSLATION
2     a reserved bit set                                                                      TRANSLATION
3     W set with R clear                                                                      TRANSLATION
4     a pointer at level 3, or a leaf at level 0                                              TRANSLATION
5     a leaf at level 1 with PPN bits 17:0 not zero, or at level 2 with PPN bits 8:0 not zero TRANSLATION
6     a leaf with A clear                                                                     ACCESS
7     a leaf without the permission the access needs                                          PERMISSION
8     a leaf with D clear, for a write                                                        ACCESS
===== ======================================================================================= ===========

A read needs R and a write needs W. At stage 1 an unprivileged access (AxPROT
bit 0 clear) also needs U. Stage 2 ignores U. A stage-1 table address is a
read at stage 2, so check 8 never applies to it. Note that every leaf that
passes check 3 has R set, so a read never faults PERMISSION for want of R,
and PERMISSION comes from W for a write or from U at stage 1.

4.6 Translation off
-------------------

Translation is off after reset. While CTRL.ENABLE is clear no lookup, walk or
permission check is made, and CTRL.BYPASS selects the mode below.

* Bypass (BYPASS set). The PA is IOVA bits 47:0. IOVA bits 63:48 that are
  not all zero fault ADDRESS_SIZE at stage 0, level 0.
* Abort (BYPASS clear). Every transaction faults DISABLED.

The caches keep their contents while translation is off. Every write that
faults in abort mode contains its device (section 9), so software clears the
containment table after it enables translation.

4.7 Result
----------

A transaction that passes every check is forwarded with the PA of its first
byte, which is the PA page base plus the IOVA bits below the page size. The
result also holds a page size and the combined permissions below, and is what
the IOTLB caches. A stage that is off counts as a 1 GiB leaf with R, W, U, A
and D set.

* The page size is the smaller of the two stages' leaf sizes.
* R is set when both leaves have R set.
* W is set when both leaves have W and D set.
* U is the U bit of the stage-1 leaf.

5. Caches and Walks
===================

5.1 IOTLB
---------

An IOTLB entry holds a device ID, a VMID, an IOVA page (bits 47:12) and its
size (4 KiB, 2 MiB or 1 GiB), a PA page and the combined R, W and U of section
4.7. A lookup hits an entry of the transaction's device whose page contains
the IOVA, and it never hits when IOVA bits 63:48 are not all zero. The VMID is
used only by invalidation. Both translation queues can look up in the same
cycle.

A hit whose combined permissions fail for the access, by the needs of section
4.5, is handled as a miss. The transaction walks, and the walk reports the
exact fault or translates the transaction if the tables now allow the access.
Faults are never cached.

A fill writes one entry per cycle. It first removes every entry of the same
device whose page overlaps the new one, so an IOVA never has two entries of
one device. A fill never overwrites an entry that a lookup has matched and not
yet used, which includes an entry matched by a compare in the fill's own
cycle, so every hit returns the translation of the entry it matched. Such an
entry can still be removed by the fill, and the lookup that matched it then
returns its translation as it was. Which other entry a fill replaces is not
specified, and tests must not depend on it. Invalidation holds back fills
further (section 7.2).

5.2 Walk caches
---------------

Three walk caches shorten walks. Each holds only what is listed below.

================== =============== ================================================================================= =======================================================================================
Cache              Entries         Looked up by                                                                      Holds
================== =============== ================================================================================= =======================================================================================
context cache      ``CTX_ENTRIES`` device ID                                                                         a context that passed its checks, as read
stage-1 walk cache ``S1W_ENTRIES`` device ID, and IOVA bits 47 down to the lowest bit indexed at the pointer's level a stage-1 pointer's level and VMID, and the PA of its next table
stage-2 TLB        ``S2_ENTRIES``  VMID, and IPA bits 47:12 under the page size                                      a stage-2 leaf's page size and PA page, R, and W set only when the leaf has W and D set
================== =============== ================================================================================= =======================================================================================

A stage-1 walk cache entry is filled once its pointer has passed its checks
and the next table's address has been translated by stage 2 where stage 2 is
on. A stage-1 lookup takes the deepest hit, and the walk continues at the
level below it. A stage-2 TLB entry is filled only from a stage-2 leaf that
passed checks 1 to 6 of section 4.5. It serves stage-1 table addresses and
final IPAs alike, and a hit counts only when its permission passes for its
use, so otherwise stage 2 walks. The context cache holds no stage-2 result, so
a stage-2 change needs no context invalidation.

The following are never cached: a fault, a walk-port error, a malformed
context, a stage-1 leaf outside an IOTLB entry, a stage-2 pointer, a stage-2
leaf with A clear, and anything found by a walk of the old epoch. A cold walk
with two four-level stages therefore takes at most 25 walk reads: one context,
four stage-1 entries, four stage-2 walks of four reads for the stage-1 table
addresses, and four reads for the final IPA.

5.3 Walks, joins and followers
------------------------------

A transaction that misses asks for a walk, and one request is granted each
cycle. A request joins, as a follower and without a slot, a live walk of the
same device and IOVA bits 63:12 that began in the current epoch. A walk is
live from its start until the cycle before its result is broadcast, so no
request joins in the broadcast cycle. A request that
cannot join takes a free walk slot. With no slot free it waits, and the oldest
waiting request of either queue gets the next free slot. The access kind (read
or write, privileged or not) is not part of the join match. A walk computes
its result for the kind of the transaction that started it, and broadcasts it
to that transaction and to every follower. A follower takes the outcome listed
below.

=========== =============================== =================================
Walk result Follower                        Outcome
=========== =============================== =================================
translated  its own permission check passes translated with the walk's result
translated  its own permission check fails  walks again
faulted     same access kind                the same fault
faulted     other access kind               walks again
=========== =============================== =================================

A follower that walks again starts its own walk and never joins another, and
the result of that walk is final for it. Every transaction therefore gets the
outcome that a walk of its own would give over the same tables, and only the
number of walk reads depends on joins. A fault taken over from a walk is
recorded with the follower's own IOVA, AXI ID and direction, and a fault on
the final IPA reports the follower's own IPA, whose bits 11:0 are its own IOVA
bits 11:0.

6. Transaction Flow and Ordering
================================

6.1 Translation queues
----------------------

Each channel has a translation queue of ``TXQ_DEPTH`` entries. Each queue
accepts one address per cycle while it has a free entry, and AWREADY and
ARREADY are flops. A new entry is checked and translated as section 4 gives.
Translation completes out of order, so younger misses walk while the head
waits.

Entries leave each queue strictly in acceptance order from the head. A
translated head is forwarded downstream and leaves at its downstream address
handshake. Forwarding also needs the channel's count of forwarded transactions
without an upstream response to be below ``OUTSTANDING``. A faulted or
contained head leaves for the local response path of its channel once that
path has one of its ``LOCAL_RSP`` places free. This is its termination. A
faulted head pushes its fault record at the same time (section 8.3).

The write stream, strict and relaxed, therefore reaches the downstream port in
AW acceptance order, and the read stream in AR acceptance order. The order
between the AW and AR channels downstream is free, except as section 6.2
gives.

6.2 Reads behind strict writes
------------------------------

An AR is neither forwarded nor terminated while a strict AW accepted before
it, or at the same edge, is still in the AW queue. A strict AW leaves the
queue at its downstream AW handshake or at its termination. A read is thus
forwarded at a later edge than the downstream AW handshake of every forwarded
strict write accepted before it, so it returns data no older than those writes
as the bridge promises at its own port.

A relaxed AW holds later reads in the same way only until its translation is
known, that is until it is translated without a fault or contained. A relaxed
write that hits in the IOTLB therefore holds reads for a few cycles, one that
walks holds them for its walk, and one that faults holds them until it is
terminated. This keeps the containment of reads of section 9 exact, because a
forwarded read can no longer be withdrawn, and it never orders a read behind
a relaxed write that is forwarded.

6.3 Write data
--------------

As each AW leaves the head, the write data router is told, in AW order,
whether the write is forwarded or dropped, and that it has AWLEN + 1 beats.
WREADY is low for a beat whose AW has not yet left the head. The beats of a
forwarded write are passed downstream unchanged and never ahead of its
downstream AW handshake, and WREADY is also low while the downstream W channel
cannot take them. The beats of a dropped write are accepted and discarded at
up to one per cycle. The B of a terminated write is sent only after its last
beat has been accepted.

6.4 Responses
-------------

B and R keep AXI order within each ID across forwarded and terminated
transactions. Order between IDs is free. A downstream response passes upstream
unchanged, including SLVERR, DECERR and its data. A terminated write gets one
B with BRESP SLVERR. A terminated read gets ARLEN + 1 beats with zero data and
RRESP SLVERR, with RLAST on the last.

A forwarded transaction stays ahead of a younger terminated transaction of the
same ID until its response (its B, or its R beat with RLAST) has had its
upstream handshake. A local response is sent only once every older response of
its ID, forwarded or local, has been delivered upstream. A downstream response
of an ID that is younger than a waiting local response of that ID is held,
with downstream BREADY or RREADY low, until the local response has gone.
Downstream BREADY and RREADY wait for nothing else than the upstream port and
older responses of the same ID.

The R channel can switch between downstream and local beats, and between IDs,
at any beat. The beats of one ID never interleave. A local burst starts only
once every older beat of its ID has been delivered, and holds every younger
beat of its ID until its own RLAST. Waiting for a downstream RLAST before
switching would deadlock when the downstream port interleaves IDs and its next
beat belongs to the local burst's ID.

7. Invalidation
===============

7.1 Commands
------------

Software changes tables, then writes an invalidation command and waits for it
to complete. The command codes of INV_CMD are listed below. The operands are
taken from INV_DEVICE, INV_VMID and INV_ADDR when INV_CMD is written. The
address match uses INV_ADDR bits 47:12 and ignores the other bits.

==== =========== ============================================================================================================================
Code Command     Entries invalidated
==== =========== ============================================================================================================================
1    ALL         every entry of every cache
2    VMID        IOTLB, stage-1 walk cache and stage-2 TLB entries of the VMID
3    DEVICE      the context cache entry of the device, and its IOTLB and stage-1 walk cache entries
4    DEVICE_IOVA IOTLB entries of the device whose page contains the IOVA, and stage-1 walk cache entries of the device whose tag contains it
5    VMID_IPA    stage-2 TLB entries of the VMID whose page contains the IPA, and every IOTLB and stage-1 walk cache entry of the VMID
6    SYNC        none, the command only completes as section 7.2 gives
0, 7 reserved    none, the write is answered PSLVERR and ignored
==== =========== ============================================================================================================================

Only one command runs at a time. A write to INV_CMD whose access phase finds
INV_STATUS.BUSY set is answered PSLVERR and ignored, so software waits for
BUSY to clear.

7.2 Epoch and completion
------------------------

INV_STATUS.BUSY is set at the edge at which the INV_CMD write completes, and
the command runs in the cycle after that edge. In that cycle every matching
entry that was valid at its start is cleared, no cache fill is written, and a
one-bit epoch flips at its end. Every transaction takes the epoch current in
the cycle its IOTLB lookup began, or its latest walk began where it walks. A
walk of the old epoch still delivers its result to its followers, but fills no
cache, its intermediate fills included, and no request joins it. A fill that
is waiting when a command runs is dropped, because the one-bit epoch of a
later command could match it again.

The command completes once the three conditions below have held in turn.
Completion clears BUSY and sets INV_STATUS.DONE. Translation, walks and
forwarding go on throughout, so a command never stops traffic that does not
use the entries it removes.

1. Every matching entry is invalid.
2. No entry of the old epoch is left in either translation queue.
3. Every transaction of either channel that was forwarded before condition 2
   held has had its response delivered upstream.

At the ports this gives the rules below, with E the edge at which the INV_CMD
write completes.

* A transaction accepted after E never uses an entry that the command
  removes.
* A transaction accepted at or before E can use an entry that the command
  removes. If it does and is forwarded, its upstream response handshake
  comes no later than the edge at which BUSY clears. A terminated
  transaction is not waited for.

7.3 What software invalidates
-----------------------------

Software makes its table writes visible to the walk port before it writes
INV_CMD. The command that it must run after each kind of change is listed
below. A transaction accepted at or before the edge at which that INV_CMD
write completes can be translated with either the old or the new value.

=========================================================================== ==============================================
Change                                                                      Command
=========================================================================== ==============================================
any field of a context                                                      DEVICE, or ALL
a stage-1 leaf                                                              DEVICE_IOVA with an IOVA in each affected page
a stage-1 pointer                                                           DEVICE
a stage-2 leaf                                                              VMID_IPA with an IPA in each affected page
a stage-2 pointer                                                           VMID
``DCT_BASE`` or ``DCT_LIMIT``                                               ALL
a context or table entry made valid, or R, W, U, A or D set in a valid leaf none
=========================================================================== ==============================================

The last row needs no command, because nothing invalid is cached, an IOTLB hit
whose permissions fail walks again, and a stage-2 TLB hit counts only when its
permission passes.

8. Faults
=========

8.1 Causes
----------

A fault terminates its transaction with SLVERR and pushes a fault record
unless it is suppressed. The causes, their codes and the stage, level and IPA
fields of their records are listed below. A stage of 0 means that no stage
applies, and the level is then 0.

==== ============ =================================================== ====================================== ============== ===============================
Code Cause        Stage                                               Level                                  IPA field      Suppressible
==== ============ =================================================== ====================================== ============== ===============================
1    DEVICE_RANGE 0                                                   0                                      0              no
2    CONTEXT      0                                                   0                                      0              no
3    WALK_ERROR   0 on the context read, else the stage of the read   level of the read                      set at stage 2 yes, except on the context read
4    TRANSLATION  stage of the entry                                  level of the entry                     set at stage 2 yes
5    PERMISSION   stage of the leaf                                   level of the leaf                      set at stage 2 yes
6    ACCESS       stage of the leaf                                   level of the leaf                      set at stage 2 yes
7    ADDRESS_SIZE 0 with both stages off or in bypass, else the stage start level of the stage, 0 at stage 0 set at stage 2 yes, except in bypass
8    CROSS_4K     0                                                   0                                      0              no
9    DISABLED     0                                                   0                                      0              no
==== ============ =================================================== ====================================== ============== ===============================

Codes 0 and 10 to 15 are unused, and a CAUSE of 0 means that the fault queue
is empty. The IPA of a stage-2 fault is given by section 4.4, and it is 0 for
every other fault.

8.2 Fault records
-----------------

A record holds the cause, stage and level, the device ID, the AXI ID, whether
the transaction is a write, its AxPROT bit 0, its IOVA (AxADDR, 64 bits) and
for a stage-2 fault its IPA (bits 47:0). The register fields are given in
section 10.2.

The FSUP bit of a context that passed its checks suppresses the record of
every later fault of the walk, at either stage. A suppressed fault still
terminates its transaction, counts in EVT_FAULTS and, for a write, contains
the device. Faults found before a good context are always recorded: CROSS_4K,
DISABLED, ADDRESS_SIZE in bypass, DEVICE_RANGE, CONTEXT and WALK_ERROR on the
context read.

8.3 Fault queue
---------------

The fault queue holds ``FAULT_DEPTH`` records. The FLT_REC, FLT_IOVA and
FLT_IPA registers show the oldest record, and a write to FLT_POP removes it. A
record is pushed when its transaction is terminated. When the queue is full
the record is dropped and FLT_STATUS.OVERFLOW is set, while the transaction is
still terminated, counted and, for a write, contains its device. When both
queues terminate a faulted head in the same cycle, the write's record is
pushed first, so with one place left the read's record is dropped.

Each channel pushes its records in acceptance order. The order between the
records of the two channels depends on timing and is free.

9. Containment
==============

A write terminated by a fault contains its device, because a younger write of
the same device may be the flag that guards the lost data. This holds for
every cause and mode, and whether the record is kept, suppressed or dropped. A
write terminated by containment does not contain again.

Let W be a write of device d terminated by a fault, and C the first clear
after W's termination that ends its containment. C is a CONT_CLEAR of d or a
CONT_CLEAR_ALL, or only a CONT_CLEAR_ALL when W set the all-devices fallback
described below. W contains the transactions of d listed below.

* Every write accepted after W and before the edge at which C completes.
* Every read accepted after W and before the edge at which C completes,
  unless it left the AR queue, forwarded or terminated, before W was
  terminated.

An AR accepted at the same edge as W counts as accepted after it. A faulting
W, strict or relaxed, holds every later read at the gate of section 6.2 until
it is terminated, so every read of d accepted after W is contained. A transaction accepted at
the edge at which C completes, or later, is not contained by W, and a clear
never releases a transaction that was already contained.

A contained transaction is terminated as soon as it reaches the head of its
queue, without waiting for its translation, although a contained read still
waits at the gate of section 6.2. It gets SLVERR, has no fault record and
counts in EVT_CONTAINED. Containment decides ahead of every outcome of section
4, so a contained transaction that would also fault gets no record and
contains nothing. A contained transaction can still be looked up and walked,
so it can cause walk reads and cache fills. Other devices are not held while
the table has room.

Contained devices are held in a table of ``CONTAIN_ENTRIES`` entries. A new
containment takes the lowest-numbered free entry. With the table full, a
containment of a device that is not in it sets the all-devices fallback. W
then contains the transactions of every device by the rules above, until
CONT_CLEAR_ALL, which alone clears the fallback. A containment of a device
already in the table changes nothing. CONT_CLEAR of a device frees its entry
and does nothing when the device is not in the table. While the fallback is
set, every device stays contained after a CONT_CLEAR.

A clear sees the table as it stood at the start of its cycle. A termination in
the same cycle as a clear of its device therefore leaves the device contained.
The termination of a write is not seen at the ports, and it falls between the
write's acceptance and its B. A clear that completes in that interval can take
effect before or after the termination, and both outcomes are allowed. The
order also decides whether the write still holds a table entry when a later
write is terminated, and so whether that later write sets the all-devices
fallback.

10. Registers
=============

10.1 Register map
-----------------

The registers sit on APB4 at the offsets below. Every access completes with
PREADY high in its access phase once reset has ended (section 11). An access
to an unmapped offset and a write to a read-only register are answered
PSLVERR, read zero and write nothing. A reserved INV_CMD code and an INV_CMD
write while BUSY is set are also answered PSLVERR. A read of a write-only register returns zero without error. Bits not
listed read zero and ignore writes. A cleared PSTRB bit leaves its byte of a
read-write register unchanged and writes no ones to its byte of a
write-one-to-clear field. A write-only register acts on every write and takes
PWDATA whatever PSTRB holds.

========== ========================== ====== ===========
Offset     Register                   Access Reset value
========== ========================== ====== ===========
0x000      ID                         RO     0x494F4D01
0x004      CTRL                       RW     0x00000000
0x008      DCT_BASE_LO                RW     0x00000000
0x00C      DCT_BASE_HI                RW     0x00000000
0x010      DCT_LIMIT                  RW     0x00000000
0x020      FLT_STATUS                 RW     0x00000000
0x024      FLT_POP                    WO     reads zero
0x028      FLT_REC0                   RO     0x00000000
0x02C      FLT_REC1                   RO     0x00000000
0x030      FLT_IOVA_LO                RO     0x00000000
0x034      FLT_IOVA_HI                RO     0x00000000
0x038      FLT_IPA_LO                 RO     0x00000000
0x03C      FLT_IPA_HI                 RO     0x00000000
0x040      INV_CMD                    WO     reads zero
0x044      INV_DEVICE                 RW     0x00000000
0x048      INV_VMID                   RW     0x00000000
0x04C      INV_ADDR_LO                RW     0x00000000
0x050      INV_ADDR_HI                RW     0x00000000
0x054      INV_STATUS                 RW     0x00000000
0x060      CONT_STATUS                RO     0x00000000
0x064      CONT_CLEAR                 WO     reads zero
0x068      CONT_CLEAR_ALL             WO     reads zero
0x080 + 4i CONT_DEVICE_i (i = 0 to 7) RO     0x00000000
0x0A0      EVT_LOOKUPS                RO     0x00000000
0x0A4      EVT_MISSES                 RO     0x00000000
0x0A8      EVT_WALK_READS             RO     0x00000000
0x0AC      EVT_FAULTS                 RO     0x00000000
0x0B0      EVT_CONTAINED              RO     0x00000000
========== ========================== ====== ===========

10.2 Register fields
--------------------

The register fields are listed below.

============== ===== ============ ====== =========================================================================================
Register       Bits  Field        Access Meaning
============== ===== ============ ====== =========================================================================================
ID             31:0  ID           RO     block and version
CTRL           0     ENABLE       RW     translation on
CTRL           1     BYPASS       RW     with ENABLE clear, bypass when set and abort when clear
CTRL           2     FAULT_IRQ_EN RW     interrupt on a fault record or overflow
CTRL           3     INV_IRQ_EN   RW     interrupt on invalidation completion
DCT_BASE_LO    31:12 BASE         RW     ``DCT_BASE`` bits 31:12, bits 11:0 read zero
DCT_BASE_HI    15:0  BASE         RW     ``DCT_BASE`` bits 47:32
DCT_LIMIT      16:0  LIMIT        RW     ``DCT_LIMIT``, the number of device IDs in the table, a value above 65536 acting as 65536
FLT_STATUS     4:0   COUNT        RO     records in the fault queue
FLT_STATUS     8     OVERFLOW     W1C    a record was dropped from a full queue
FLT_POP        any   POP          WO     a write removes the oldest record, no effect when the queue is empty
FLT_REC0       3:0   CAUSE        RO     cause code (section 8.1)
FLT_REC0       5:4   STAGE        RO     0 none, 1 stage 1, 2 stage 2
FLT_REC0       7:6   LEVEL        RO     level of the fault
FLT_REC0       8     WRITE        RO     the transaction is a write
FLT_REC0       9     PRIV         RO     AxPROT bit 0 of the transaction
FLT_REC0       23:16 AXI_ID       RO     AXI ID of the transaction
FLT_REC1       15:0  DEVICE       RO     device ID
FLT_IOVA_LO    31:0  IOVA         RO     IOVA bits 31:0
FLT_IOVA_HI    31:0  IOVA         RO     IOVA bits 63:32
FLT_IPA_LO     31:0  IPA          RO     IPA bits 31:0
FLT_IPA_HI     15:0  IPA          RO     IPA bits 47:32
INV_CMD        2:0   CMD          WO     command code (section 7.1), the write starts the command
INV_DEVICE     15:0  DEVICE       RW     device operand
INV_VMID       15:0  VMID         RW     VMID operand
INV_ADDR_LO    31:12 ADDR         RW     address operand bits 31:12, bits 11:0 read zero
INV_ADDR_HI    31:0  ADDR         RW     address operand bits 63:32
INV_STATUS     0     BUSY         RO     a command is running
INV_STATUS     1     DONE         W1C    set when a command completes
CONT_STATUS    7:0   VALID        RO     one bit for each containment table entry
CONT_STATUS    8     ALL          RO     all-devices fallback set
CONT_CLEAR     15:0  DEVICE       WO     a write frees the entry of this device
CONT_CLEAR_ALL any   CLEAR        WO     a write frees every entry and clears the fallback
CONT_DEVICE_i  15:0  DEVICE       RO     device of entry i
CONT_DEVICE_i  31    VALID        RO     entry i in use
EVT_LOOKUPS    31:0  COUNT        RO     transactions accepted with ENABLE set and not CROSS_4K, contained ones included
EVT_MISSES     31:0  COUNT        RO     lookups that missed, or hit and failed their permission check
EVT_WALK_READS 31:0  COUNT        RO     walk-port AR handshakes
EVT_FAULTS     31:0  COUNT        RO     transactions terminated by a fault, recorded, suppressed or dropped
EVT_CONTAINED  31:0  COUNT        RO     transactions terminated by containment
============== ===== ============ ====== =========================================================================================

The record registers read zero while the fault queue is empty. CONT_STATUS
bits and CONT_DEVICE registers at or above ``CONTAIN_ENTRIES`` read zero.
INV_STATUS.DONE stays set until software clears it, and a new command does not
clear it.

10.3 Interrupt
--------------

``irq_o`` is driven from a flop. It is high in the cycle after one of the
conditions below holds, and low in the cycle after neither holds.

* CTRL.FAULT_IRQ_EN is set, and FLT_STATUS.COUNT is not zero or
  FLT_STATUS.OVERFLOW is set.
* CTRL.INV_IRQ_EN is set and INV_STATUS.DONE is set.

10.4 Event counters
-------------------

The five event counters are 32 bits wide, wrap, and are cleared only by reset.
Every terminated transaction counts in exactly one of EVT_FAULTS and
EVT_CONTAINED. EVT_LOOKUPS and EVT_WALK_READS follow exactly from the ports.
EVT_FAULTS and EVT_CONTAINED follow from the outcome of each transaction,
which section 12 fixes except where it leaves an order free. EVT_MISSES
depends on cache replacement and timing, and is bounded only by EVT_LOOKUPS.
While traffic runs a counter can lag its events by a few cycles, so counters
are compared once the IOMMU is idle.

11. Reset
=========

The IOMMU has one reset domain. ``rst_ni`` asserts the reset at once and is
released through a two-stage synchronizer, so the logic leaves reset on the
second rising edge of ``clk_i`` at which ``rst_ni`` is high. While the logic
is in reset every ready and valid output and ``irq_o`` are low, so no port
accepts or offers a transfer.

A reset drops every transaction in flight without a response. It clears every
cache, queue and walk, the fault queue, the containment table and the event
counters, and returns every register to its reset value. The downstream slave
and the table memory must be reset with the IOMMU, because a response to a
dropped transaction would otherwise find no transaction to match.

A transfer may be presented in the first cycle after reset. AWREADY,
ARREADY and PREADY are flops that are cleared by the reset and set in the
first cycle after it, so each rises no later than the fourth rising edge at
which ``rst_ni`` is high. An APB access whose access phase starts earlier is
held with PREADY low until then, and every later access completes in its
first access-phase cycle. WREADY follows
section 6.3, so it rises once the AW of the beat has left the head. After
reset translation is off in abort mode, so every transaction faults DISABLED
until software writes CTRL.

12. Where Requests Meet
=======================

The outcome wherever two requests can meet on one address or resource is
listed below. Where the table says the order is free, the testbench must
accept every order.

======================================================================================================= =========================================================================================================================================================================================================================================
Case                                                                                                    Outcome
======================================================================================================= =========================================================================================================================================================================================================================================
misses of one device and 4 KiB page on both channels, in one cycle or a few apart                       each gets the outcome of its own walk (section 5.3). Whether the second joins the first walk, and so the number of walk reads, is free.
a walk request in the cycle its matching walk broadcasts                                                it does not join and walks itself, with the same outcome
a fill meeting a lookup that hit the entry the fill would replace                                       the hit returns the entry it matched, and the fill waits a cycle
a fill meeting an invalidation command in the same cycle                                                no fill is written in that cycle, and the walk is of the old epoch, so its fills are never written and its followers still take its result
a permission failure on an IOTLB hit                                                                    handled as a miss, the walk reports the exact fault or forwards the transaction, and its fill replaces the old entry
a follower of another access kind on a walk that faults                                                 walks again, and reports its own fault or is forwarded
a fault at the head with transactions of its ID outstanding                                             the local response follows every older response of the ID and goes ahead of every younger one
a downstream response of an ID meeting a local response of that ID                                      the older goes first, and the younger waits with its ready low
responses of different IDs                                                                              order free, and R beats of different IDs may interleave
a local R burst while downstream beats of other IDs interleave                                          the local burst may start and continue between any two beats, and the beats of one ID never interleave
an AW and an AR accepted at the same edge                                                               the AW counts as older, for the read gate and for containment
a read behind a strict write whose downstream AW is stalled                                             the read waits, neither forwarded nor terminated
a W beat presented before its AW has left the head                                                      WREADY stays low for it
a command written while one is busy                                                                     PSLVERR, and the running command is unchanged
a transaction accepted at the edge at which INV_CMD completes                                           it can use an entry that the command removes, and the completion then waits for its response
tables changed under traffic before their command completes                                             each transaction uses the old or the new value, free
``DCT_BASE`` or ``DCT_LIMIT`` written under traffic                                                     either value until an ALL command written after it completes
ENABLE or BYPASS changed under traffic                                                                  each transaction uses CTRL as it stands after its acceptance edge, and earlier transactions keep their mode
a contained device with transactions in both queues                                                     every younger write of the device and every read accepted after the terminated write and not yet forwarded are terminated, older ones proceed, and other devices proceed unless the fallback is set
a relaxed write terminated by a fault while a later read of its device is in the AR queue               the read waits at the gate of section 6.2 until the write is terminated and is then contained, so no read of the device accepted after the write is forwarded.
the containment clear meeting an acceptance at the same edge                                            the transaction is not contained by the cleared containment
a transaction of a device accepted at the edge at which a write of that device is terminated by a fault contained
the containment clear meeting the termination of a write of the same device                             the device stays contained
the containment clear between a faulting write's acceptance and its B                                   containment ends before or after the termination, free
a transaction that is contained and would also fault                                                    terminated by containment, with no record and no new containment
a full fault queue                                                                                      the record is dropped and OVERFLOW set, the transaction is still terminated and counted, and a write contains its device
FLT_POP meeting a push into a full queue                                                                the pop frees a place first, so the record is kept and OVERFLOW is not set
FLT_POP meeting a push into an empty queue                                                              the pop has no effect and the record is kept
an OVERFLOW or DONE clear meeting a new overflow or completion                                          the bit stays set
a full containment table                                                                                a containment of a new device sets the all-devices fallback
two fault records in one cycle                                                                          the write's record first, and with one place left the read's is dropped
records of the two channels                                                                             each channel in acceptance order, order between channels free
a walk-port error                                                                                       never cached, so a later access walks again
======================================================================================================= =========================================================================================================================================================================================================================================

13. Performance Targets
=======================

Each target below is measured over at least 20,000 lines on the default build.
The downstream memory model has a 100-cycle read latency and a 100-cycle write
response and applies no backpressure, and the table memory has a 100-cycle
latency. The performance tests of ``make test`` measure each figure and assert
its target.

======================================================================================================================================================= ==============================================================================================================
Traffic                                                                                                                                                 Target
======================================================================================================================================================= ==============================================================================================================
IOTLB hits, single-line reads and writes 50/50 on 16 IDs                                                                                                at least 1.8 lines per cycle combined
the same, hit latency                                                                                                                                   at most 4 cycles from the upstream handshake to downstream valid on AW and AR, and at most 2 cycles on B and R
writes in 4 KiB bursts on one ID, each burst to a new 4 KiB page, nested four-level stages with 4 KiB stage-1 and 2 MiB stage-2 pages, walk caches warm at least 0.9 lines per cycle
reads in 4 KiB bursts on 16 IDs, each burst to a new page, the same tables                                                                              at least 0.85 lines per cycle
a cold nested walk with two four-level stages                                                                                                           within 25 table reads, each adding at most 8 cycles to the table latency
clock                                                                                                                                                   384 MHz on ASAP7 (2.604 ns) through ``make synth`` and ``make pnr``
======================================================================================================================================================= ==============================================================================================================

The hit latency counts from the edge of the upstream handshake (edge 0) to the
downstream valid being high after edge 4 at the latest, and from the
downstream B or R handshake to the upstream valid being high within 2 cycles.
The AR figure applies to an AR with no older strict AW in the AW queue, and an
AW accepted at the same edge counts as older (section 6.2).

14. Invalidation Model
======================

14.1 The model
--------------

Invalidation against walks in flight and queued transactions is checked with
rumur on a model that steps the IOMMU one clock cycle per rule. The model has
one device with two 4 KiB pages, a translation queue of two entries per
channel, an IOTLB of two entries, one walk slot and one walk cache entry. The
walk cache entry stands for the stage-1 walk cache and the stage-2 TLB. The
tables hold a version number for each page. Software raises the version of a
page to change its mapping, then writes one command and waits for it to
complete. A transaction's data is the version it was translated with. The
commands are DEVICE_IOVA of page 0, DEVICE_IOVA of page 1, ALL and SYNC.

Each cycle chooses its inputs: a new AW, a new AR, the walk taking its next
step, the delivery upstream of the oldest response of each channel, and the
entry that a fill replaces. Every decision in a cycle reads the state at the
start of that cycle, and its results take effect at the end, as flops do. The
model holds the parts below and applies them in the order of the hardware.

* The IOTLB lookup takes two cycles. The compare cycle registers the hit and
  the transaction's epoch, and the select cycle reads the hit entry's
  translation, which a command may have cleared in the meantime.
* A walk reads the tables once, with any latency, and takes the version from
  the walk cache entry when that entry holds its page. Any number of cycles
  later it writes its intermediate fill, and in the next cycle it broadcasts
  its result and tries its IOTLB fill. The slot stays busy until the fill is
  written or dropped.
* A fill removes the entry of its page and writes any entry that no lookup
  has matched and not yet used (section 5.1). A fill that cannot be written
  waits and is tried again in each later cycle.
* One walk request is granted per cycle, by join or by a free slot, as
  section 5.3 gives.
* Each queue forwards its head in acceptance order once it is translated and
  fewer than two of its channel's transactions are without a response. Every
  write is strict, and an AR head waits while a write accepted before it, or
  at the same edge, is still in the AW queue (section 6.2).
* Responses return in order on each channel, with any latency. The downstream
  latency and the upstream handshake are one step, so a response leaves the
  forwarded counter when it is delivered upstream.
* The command runs in the cycle after its write, as section 7.2 gives. Its
  drain counters are loaded in the first cycle that starts with no entry of
  the old epoch in either queue, and it completes in the first cycle that
  starts with both drain counters at zero.

The model checks the properties below. Each is an invariant or an assertion
of the step in which the event happens.

* A transaction accepted after the edge at which a command was written is
  never forwarded with a version that the command removed.
* No transaction is forwarded after a command completes with a version that
  the command removed.
* When a command completes, no transaction forwarded before the command ran,
  and none with a version that it removed, is still without its response.
* Every accepted transaction is in exactly one place: a queue, the forwarded
  transactions of its channel, or delivered. None is forwarded twice or
  responded twice, and once the model has drained, every accepted transaction
  has been forwarded and responded exactly once.
* A lookup selects an entry of its own page.
* No page has two valid IOTLB entries.
* A follower always waits on a live walk, so it cannot miss its broadcast.
* A fill held for a lookup belongs to the current epoch.
* A drain counter never exceeds the responses outstanding on its channel.
* From every reachable state the drained state stays reachable, with both
  queues empty, no response outstanding, the walk slot free and no command in
  progress. This finds deadlock, a command that never completes and a lost
  transaction.

Each configuration also has cover points, and a run in which an enabled one is
never reached fails. They cover a walk that ends in the command cycle, a walk
of the old epoch in flight, a miss waiting behind a walk of the old epoch on
its page, a select of an entry the command cleared, a fill waiting for a
lookup, drain counters waiting for a response, a removed version queued and
outstanding while a command runs, a new-epoch head forwarded while the command
waits for the other queue, a read held behind an older write, and a second
command.

14.2 Decisions made for the model
---------------------------------

Writing the model needed the decisions below. The first four change or
sharpen the rules of this specification.

* A fill must not replace or remove an entry that a compare in the fill's own
  cycle matches, as well as one set in a registered hit vector. The compare
  registers its hit at the end of that cycle and the select reads the entry in
  the next, so excluding only the registered hit vectors leaves the case of
  review finding I2. A fill in the select cycle is harmless, because the
  select reads the entry as it was at the start of that cycle. The first
  version of the model had only the registered hit vectors and failed in 11
  steps: a fill of page 0 replaced the entry of page 1 in the compare cycle of
  a read of page 1, which then selected page 0's translation.
* A walk that broadcasts in the current cycle takes no new follower, because
  a follower registered at the end of that cycle would wait for a broadcast
  that has already gone. The request walks on its own (section 12).
* The drain counters are loaded with the forwarded counters' values after the
  load cycle, so a response delivered in the load cycle is not counted. A
  count that included it would wait for a response that never comes once
  traffic stops, and the command would never complete.
* A fill that waits is dropped in the first cycle in which its walk's epoch is
  no longer current. The epoch has one bit, so a fill held across two commands
  would match the epoch again and write a translation read before both.
  Completion does not wait for a held fill, so only this rule stops it. A
  stale use from such a fill needs a fourth transaction, accepted after the
  second command, which neither configuration has, so the model checks the
  rule itself: a held fill always belongs to the current epoch.
* A request takes the epoch of its compare cycle, and takes the current epoch
  again whenever it is granted a slot or joins. A request that waits for a
  slot with the old epoch holds the command until it is granted.
* The walk grant serves the oldest request that can be served. With one slot,
  the oldest request gets a free slot, and while a walk of the current epoch
  is live the oldest request of its page joins it. A slot freed in a cycle is
  granted from the next cycle.
* The transactions forwarded in the load cycle are counted by the drain
  counters. They belong to the new epoch, so counting them only delays
  completion.
* The intermediate fill holds the version read some cycles before it, not the
  version in the tables when it is written. A first version of the model wrote
  it in the cycle of the read, so a walk of the old epoch could only fill what
  the new tables held, and removing the rule that stops its intermediate fill
  went unnoticed.
* Software changes the tables only while no command is in progress. With one
  device and one VMID, DEVICE, VMID and VMID_IPA clear the same entries of the
  model as ALL, so ALL stands for them.
* AWREADY and ARREADY follow the queue count at the start of the cycle,
  downstream AWREADY and ARREADY are always high, and each channel carries
  one AXI ID.

14.3 Results
------------

The model is run by ``make model`` beside the bridge's models, and
``make model MODEL_RUNS=iommu_inv.m`` runs only its configurations. Each run
uses two threads and is stopped at five minutes, and a stopped run fails. The
figures below come from one run of ``make model MODEL_RUNS=iommu_inv.m`` with
every check of section 14.1 and every cover point, which took 4 minutes 56
seconds with the verifier builds on a shared machine whose load average was
between 15 and 21 on eight cores. The time is that of the check alone, without
building the verifier.

========= ====== ===== ======== ======= ========= =========== ===== ======
Run       Writes Reads Commands Changes States    Rules fired Time  Result
========= ====== ===== ======== ======= ========= =========== ===== ======
inv_read  1      2     2        1       1,058,810 3,484,896   150 s pass
inv_write 2      1     2        1       1,056,904 3,469,748   131 s pass
========= ====== ===== ======== ======= ========= =========== ===== ======

The columns give the transactions accepted on AW and on AR in a run, the
commands, and the mapping changes. Software may issue any of the four commands
in both runs. With one change and two commands, the change can come before
the first command or between the two, so a transaction, walk or fill that
outlived the first command would meet the second with its epoch bit current
again.

A run with two writes and two reads did not fit. With every check, two
commands and every event, an earlier version of the model was stopped at five
minutes after about 6.9 million states. With one DEVICE_IOVA command and
without the check that the drained state stays reachable, the model as it
stood before its last two invariants were added explored 2,612,982 states in
182 s, and 2,357,846 states in 207 s without the walk cache, at a load average
of about 15. Both were too close to the limit,
so no run has both queues full at once.

Every configuration leaves out the items below.

* Faults, permission checks and the second walk of a follower of another
  access kind, containment, local responses and write data.
* More than one device, VMID or AXI ID per channel, pages other than 4 KiB,
  and more than one walk slot.
* More than one mapping change per run, and table changes while a command is
  in progress.
* Backpressure on the downstream address channels, and a response delay
  between the downstream and the upstream handshake.

14.4 Deliberate test bugs
-------------------------

Each rule below was removed in a copy of the model to show that the model
catches it. These copies are deliberate test bugs and are not part of the
product. ``make model-faulty MODEL_BUGS=iommu_inv.m`` runs only these copies,
and it took 3 minutes 33 seconds at the load given in section 14.3. Each copy
was run in inv_read and failed with a counterexample. The trace length counts
the rules fired after reset, software steps included.

====================================================== ========== ========================================================== =====
Rule removed                                           Name       Check that fails                                           Trace
====================================================== ========== ========================================================== =====
no fill in the command cycle (review finding I3)       cmd_fill   translation removed by a command written before acceptance 12
a walk of the old epoch fills no IOTLB entry           old_fill   translation removed by a command written before acceptance 12
a walk of the old epoch writes no intermediate fill    old_step   completion with a removed translation outstanding          14
no request joins a walk of the old epoch               old_join   translation removed by a command written before acceptance 17
no request joins a walk in its broadcast cycle         end_join   follower without a live walk                               7
a lookup takes the epoch of its compare cycle          late_epoch completion with a removed translation outstanding          14
a fill spares an entry matched in its own cycle (I2)   hit_vector selected IOTLB entry of another page                       17
completion waits for the old epoch to leave the queues old_queued completion with a removed translation outstanding          9
completion waits for the drain counters                no_drain   completion before an earlier forward was responded         11
the drain load leaves out the load cycle's delivery    drain_load drain counter within the outstanding responses             11
a held fill of the old epoch is dropped                held_fill  held fill of the current epoch                             9
the head leaves the queue when it is forwarded         twice      every accepted transaction held once                       8
====================================================== ========== ========================================================== =====

The copies for review finding I3, the old epoch's fills and the join of the
old epoch let a translation read before the table change reach the IOTLB or
the walk cache after the command, or reach a request of the new epoch. A
transaction that uses it is then forwarded after the command, or is still
outstanding when the command completes. The copy in which a lookup takes the
epoch of its select cycle lets a read that compared in the command cycle, and
hit an entry that the command cleared, count as new, so the command completes
while that read's response is outstanding. The copy for I2 is the
counterexample of section 14.2. The copy that joins in the broadcast cycle
leaves the request following a walk that has already ended. The copy that
loads the drain counters before the load cycle's delivery counts one response
too many. An earlier run of that copy, before the drain check of section 14.1
was added, failed the check that the drained state stays reachable after 193
s, with a trace of 11 steps in which the command never completes. The copy
that keeps a held fill of the old epoch holds it past the command. The copy
that forwards the AR head without removing it forwards it a second time.

The counterexamples that show a rule of the design are to become the directed
tests below. The rules of the other copies are stated in sections 5.1, 5.3 and
7.2, and their tests are planned in section 15.

========== ======================================================================================================================================================================================== ===========================================================================================
Name       Stimulus                                                                                                                                                                                 Expected
========== ======================================================================================================================================================================================== ===========================================================================================
hit_vector a full IOTLB, a walk whose fill cycle is known from a fixed table latency, and a read of each resident page presented so that its compare cycle is the fill cycle, swept over every page each read returns the PA of its own page, and the filled page goes to its own PA afterwards
end_join   a read that misses on a page whose walk broadcasts in the read's select cycle, swept over the cycles around the broadcast                                                                the read is forwarded with the page's PA and nothing hangs
late_epoch a read of a warm page accepted at the edge of an INV_CMD write that removes the page, with RREADY held low                                                                               BUSY stays set until the read's response has been delivered upstream
drain_load SYNC with one forwarded transaction whose response is delivered upstream in the cycle after the last old-epoch entry leaves, swept over the cycles around it, and no later traffic       BUSY clears with no further traffic
held_fill  reads of page P in every cycle, so that a fill of P waits, while a write to P walks after a permission upgrade, then a change of P and two DEVICE_IOVA commands of P                     after the second command completes, P goes to its new PA
========== ======================================================================================================================================================================================== ===========================================================================================

15. Test Plan
=============

The directed top-level tests of each area are listed below. The random tests
check every transaction against the reference model. The tests that cover
each area are named in section 15.1.

======================================== ============================================================================================================================================== =========================================================================================================================
Area                                     Stimulus                                                                                                                                       Check
======================================== ============================================================================================================================================== =========================================================================================================================
DEVICE_RANGE                             device IDs just below and at ``DCT_LIMIT`` and 65535, with ``DCT_LIMIT`` 0 and 65536                                                           cause 1 at the limit and above, with no walk read, and OKAY below it
CONTEXT                                  V clear, each reserved field of words 0 to 7 set, each mode 3, a non-zero root of a stage that is off, FSUP set                                cause 2 recorded even with FSUP set, and the off stage's root ignored
WALK_ERROR                               SLVERR and DECERR on the context read, on a stage-1 read at each level, and on stage-2 reads for a table address and for the final IPA         cause 3 with stage, level and IPA, and the next access walks again and passes
TRANSLATION                              each of checks 1 to 5 of section 4.5 at every level of both stages, in three- and four-level modes                                             cause 4 with stage, level and IPA
PERMISSION                               write without W at each stage, unprivileged access without U at stage 1, U clear at stage 2                                                    cause 5 where section 4.5 gives it, and U ignored at stage 2
ACCESS                                   A clear in a leaf of each stage, writes and reads with D clear                                                                                 cause 6 for A clear and for writes with D clear, and reads with D clear pass
ADDRESS_SIZE                             IOVA bits above each stage-1 width, table and final IPAs above each stage-2 width, bypass and both stages off with IOVA bits 63:48 set         cause 7 with stage, start level and IPA
CROSS_4K                                 INCR bursts ending at and past a 4 KiB boundary with unaligned starts and every AxSIZE, WRAP and FIXED bursts near the boundary, in every mode cause 8 for the crossing INCR bursts only
DISABLED                                 traffic with ENABLE and BYPASS clear                                                                                                           cause 9 for every transaction, and every faulting write contains its device
suppression                              FSUP set with faults found before and after the context checks                                                                                 records only for faults before a good context, counters and containment as without FSUP
followers                                several transactions of one page and of both access kinds while its walk faults or passes                                                      each outcome equals its own walk, and followers' records carry their own IOVA, ID and IPA offset
ALL, VMID, DEVICE, DEVICE_IOVA, VMID_IPA for each command, change the tables it covers while traffic to other pages runs, run the command, then access the changed pages                no removed entry used by a transaction accepted after the command, and traffic to other pages keeps flowing while it runs
SYNC                                     SYNC with forwarded transactions whose responses are held                                                                                      BUSY clears only once those responses have been delivered
command errors                           reserved codes 0 and 7, INV_CMD while BUSY is set                                                                                              PSLVERR and no effect
review finding I1                        downstream model interleaving IDs beat by beat while reads of those IDs fault                                                                  no deadlock, and no interleaving within one ID
review finding I2                        a fill into a full IOTLB in the cycle a lookup hits the victim                                                                                 the hit returns its own entry's PA
review finding I3                        a walk's end lined up with the command cycle of a DEVICE_IOVA command                                                                          no stale translation after completion
review finding I4                        BREADY and RREADY held low while a response of an ID returns and a younger transaction of that ID faults, for B and single-beat R              responses in order within the ID
review finding I5                        data then flag writes with a faulting data write, strict and relaxed, then the clear, and a full table                                         flag terminated, reads of section 9, clear by acceptance order, fallback
review finding I6                        each permission and access case after a warming read, a suppressed device, and a permission upgraded without invalidation                      the exact fault of a walk, and the upgraded access forwarded
enable, bypass and abort under traffic   CTRL written at swept edges under random traffic                                                                                               each transaction's mode by its acceptance edge
full queues                              AW and AR queues, local response places, ``OUTSTANDING`` and walk slots filled, with backpressure on every port                                ready low at each limit, nothing lost, order kept
full fault queue                         more faults than ``FAULT_DEPTH`` without pops, then pops at the edge of a push                                                                 OVERFLOW, the records kept, pop first, interrupt
full containment table                   faulting writes from ``CONTAIN_ENTRIES`` + 1 devices, then CONT_CLEAR and CONT_CLEAR_ALL                                                       fallback, CONT_STATUS and CONT_DEVICE, CONT_CLEAR leaving the fallback
containment clear                        clear swept over the edges around a faulting write, its flag write and reads of the device                                                     section 9 at every edge
read gate                                reads behind strict and relaxed writes with the downstream AW channel stalled                                                                  no read forwarded ahead of an older strict write
write data                               W beats ahead of their AW, long dropped bursts, downstream WREADY low                                                                          beats in order, dropped beats drained, B after the last beat
walk-port errors                         errors at random reads in the random tests                                                                                                     records as the model gives, nothing cached
reset under traffic                      ``rst_ni`` asserted with walks, commands, faults and responses pending, then local and downstream responses waiting together                   no transfer in reset, every register at its reset value, clean restart, and section 6.4 after each reset
first-cycle access                       AW, AR and APB access in the first cycle after reset                                                                                           AWREADY and ARREADY by the fourth edge, APB completes
registers                                every register and field                                                                                                                       reset values, access types, PSLVERR cases and PSTRB of section 10
IOTLB thrash                             more pages than IOTLB entries in every mode and page size, moving hot sets, a 2 MiB page split and joined, failing hits, commands              every check of the random mixes with the IOTLB full and refilling
random mixes                             random tables, traffic, faults, table changes, invalidations, CTRL writes and backpressure, fixed seeds, default and reduced sizes             every downstream address and attribute, responses and their order, records and counters against the model
targets                                  the runs of section 13                                                                                                                         the figures of section 13
======================================== ============================================================================================================================================== =========================================================================================================================

15.1 Tests per area
-------------------

The table below names the cocotb tests of each area. Tests without a prefix
are top-level tests, and the walker and response unit benches drive those
units alone.

======================================= ===================================================================================================================================================================================================================
Area                                    Tests
======================================= ===================================================================================================================================================================================================================
DEVICE_RANGE, CONTEXT                   test_device_range, test_context_invalid, test_context_malformed; walker bench device_range, context_faults
WALK_ERROR                              test_walk_error_context, test_walk_error_stage1, test_walk_error_stage2; walker bench walk_error_context, walk_error_stage1, walk_error_stage2_table, walk_error_stage2_final
TRANSLATION, PERMISSION, ACCESS         test_translation_pte_cases, test_permission_cases, test_access_cases; walker bench translation_cases, permission_cases, access_cases
ADDRESS_SIZE, CROSS_4K, DISABLED        test_address_size_stages, test_address_size_bypass, test_cross_4k, test_disabled; walker bench address_size_cases
suppression, followers                  test_suppressed_records, test_two_misses_same_page; walker bench joins_current_epoch, no_join_requests, follower_kinds, broadcast_cycle_request
translation modes and page sizes        test_translate_modes, test_translate_master, test_page_sizes, test_attributes_pass_through, test_downstream_errors_pass; walker bench nested_page_sizes, walk_cache_reuse
commands                                test_inv_all, test_inv_vmid, test_inv_device, test_inv_device_iova, test_inv_vmid_ipa, test_inv_sync_drains; walker bench invalidate_all, invalidate_vmid, invalidate_device and the other commands, old_epoch_walk
command errors                          test_inv_busy_rejects, test_inv_reserved_command
review findings I1 to I6                the tests named in section 6 of the Angelica-IOCB Design Review
enable, bypass and abort under traffic  test_enable_under_traffic, test_bypass_under_traffic, test_abort_under_traffic
full queues and OUTSTANDING             test_full_queues; response unit bench local_room, outstanding_room
full fault queue                        test_fault_queue_overflow
full containment table, clear           test_i5_table_full, test_i5_clear
read gate                               test_read_behind_strict_write
write data                              test_full_queues and every write test, response unit bench local_b_waits_drain
walk-port errors                        test_walk_errors_under_traffic
reset under traffic, first-cycle access test_reset_under_traffic, test_reset_with_local_responses, test_access_first_cycle_after_reset; response unit bench reset_under_traffic, meetings_after_resets
registers                               test_registers
IOTLB thrash                            test_tlb_thrash
random mixes                            test_random_mix, test_random_tables_under_traffic; walker bench random_walks; response unit bench random_mix, drain_random
targets                                 test_hit_throughput, test_nested_write_bursts, test_nested_read_bursts, test_cold_nested_walk (section 13); walker bench cold_nested_reads
======================================= ===================================================================================================================================================================================================================
