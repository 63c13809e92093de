// ============================================================================
// agl_iommu.sv : two-stage IOMMU top level
// ============================================================================

`include "agl_assert.svh"

module agl_iommu
  import agl_mmu_pkg::*;
  import agl_mmu_csr_pkg::*;
#(
  parameter int unsigned TXQ_DEPTH       = 16,
  parameter int unsigned TLB_ENTRIES     = 64,
  parameter int unsigned WALKS           = 8,
  parameter int unsigned CTX_ENTRIES     = 16,
  parameter int unsigned S1W_ENTRIES     = 16,
  parameter int unsigned S2_ENTRIES      = 32,
  parameter int unsigned LOCAL_RSP       = 8,
  parameter int unsigned OUTSTANDING     = 256,
  parameter int unsigned FAULT_DEPTH     = 16,
  parameter int unsigned CONTAIN_ENTRIES = 8
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // Upstream write address
  input  axi_id_t                   s_axi_awid_i,
  input  iova_t                     s_axi_awaddr_i,
  input  axi_len_t                  s_axi_awlen_i,
  input  logic [2:0]                s_axi_awsize_i,
  input  logic [1:0]                s_axi_awburst_i,
  input  logic                      s_axi_awlock_i,
  input  logic [3:0]                s_axi_awcache_i,
  input  logic [2:0]                s_axi_awprot_i,
  input  logic [3:0]                s_axi_awqos_i,
  input  logic [3:0]                s_axi_awregion_i,
  input  logic [DEVICE_WIDTH:0]     s_axi_awuser_i,
  input  logic                      s_axi_awvalid_i,
  output logic                      s_axi_awready_o,

  // Upstream write data
  input  line_data_t                s_axi_wdata_i,
  input  line_strb_t                s_axi_wstrb_i,
  input  logic                      s_axi_wlast_i,
  input  logic                      s_axi_wvalid_i,
  output logic                      s_axi_wready_o,

  // Upstream write response
  output axi_id_t                   s_axi_bid_o,
  output logic [1:0]                s_axi_bresp_o,
  output logic                      s_axi_bvalid_o,
  input  logic                      s_axi_bready_i,

  // Upstream read address
  input  axi_id_t                   s_axi_arid_i,
  input  iova_t                     s_axi_araddr_i,
  input  axi_len_t                  s_axi_arlen_i,
  input  logic [2:0]                s_axi_arsize_i,
  input  logic [1:0]                s_axi_arburst_i,
  input  logic                      s_axi_arlock_i,
  input  logic [3:0]                s_axi_arcache_i,
  input  logic [2:0]                s_axi_arprot_i,
  input  logic [3:0]                s_axi_arqos_i,
  input  logic [3:0]                s_axi_arregion_i,
  input  device_t                   s_axi_aruser_i,
  input  logic                      s_axi_arvalid_i,
  output logic                      s_axi_arready_o,

  // Upstream read data
  output axi_id_t                   s_axi_rid_o,
  output line_data_t                s_axi_rdata_o,
  output logic [1:0]                s_axi_rresp_o,
  output logic                      s_axi_rlast_o,
  output logic                      s_axi_rvalid_o,
  input  logic                      s_axi_rready_i,

  // Downstream write address
  output axi_id_t                   m_axi_awid_o,
  output pa_t                       m_axi_awaddr_o,
  output axi_len_t                  m_axi_awlen_o,
  output logic [2:0]                m_axi_awsize_o,
  output logic [1:0]                m_axi_awburst_o,
  output logic                      m_axi_awlock_o,
  output logic [3:0]                m_axi_awcache_o,
  output logic [2:0]                m_axi_awprot_o,
  output logic [3:0]                m_axi_awqos_o,
  output logic [3:0]                m_axi_awregion_o,
  output logic                      m_axi_awuser_o,
  output logic                      m_axi_awvalid_o,
  input  logic                      m_axi_awready_i,

  // Downstream write data
  output line_data_t                m_axi_wdata_o,
  output line_strb_t                m_axi_wstrb_o,
  output logic                      m_axi_wlast_o,
  output logic                      m_axi_wvalid_o,
  input  logic                      m_axi_wready_i,

  // Downstream write response
  input  axi_id_t                   m_axi_bid_i,
  input  logic [1:0]                m_axi_bresp_i,
  input  logic                      m_axi_bvalid_i,
  output logic                      m_axi_bready_o,

  // Downstream read address
  output axi_id_t                   m_axi_arid_o,
  output pa_t                       m_axi_araddr_o,
  output axi_len_t                  m_axi_arlen_o,
  output logic [2:0]                m_axi_arsize_o,
  output logic [1:0]                m_axi_arburst_o,
  output logic                      m_axi_arlock_o,
  output logic [3:0]                m_axi_arcache_o,
  output logic [2:0]                m_axi_arprot_o,
  output logic [3:0]                m_axi_arqos_o,
  output logic [3:0]                m_axi_arregion_o,
  output logic                      m_axi_arvalid_o,
  input  logic                      m_axi_arready_i,

  // Downstream read data
  input  axi_id_t                   m_axi_rid_i,
  input  line_data_t                m_axi_rdata_i,
  input  logic [1:0]                m_axi_rresp_i,
  input  logic                      m_axi_rlast_i,
  input  logic                      m_axi_rvalid_i,
  output logic                      m_axi_rready_o,

  // Walk port read address
  output logic [WALK_ID_WIDTH-1:0]  w_axi_arid_o,
  output pa_t                       w_axi_araddr_o,
  output axi_len_t                  w_axi_arlen_o,
  output logic [2:0]                w_axi_arsize_o,
  output logic [1:0]                w_axi_arburst_o,
  output logic                      w_axi_arlock_o,
  output logic [3:0]                w_axi_arcache_o,
  output logic [2:0]                w_axi_arprot_o,
  output logic [3:0]                w_axi_arqos_o,
  output logic [3:0]                w_axi_arregion_o,
  output logic                      w_axi_arvalid_o,
  input  logic                      w_axi_arready_i,

  // Walk port read data
  input  logic [WALK_ID_WIDTH-1:0]  w_axi_rid_i,
  input  line_data_t                w_axi_rdata_i,
  input  logic [1:0]                w_axi_rresp_i,
  input  logic                      w_axi_rlast_i,
  input  logic                      w_axi_rvalid_i,
  output logic                      w_axi_rready_o,

  // APB4 registers
  input  logic                      apb_psel_i,
  input  logic                      apb_penable_i,
  input  logic                      apb_pwrite_i,
  input  apb_addr_t                 apb_paddr_i,
  input  apb_data_t                 apb_pwdata_i,
  input  logic [3:0]                apb_pstrb_i,
  input  logic [2:0]                apb_pprot_i,
  output logic                      apb_pready_o,
  output apb_data_t                 apb_prdata_o,
  output logic                      apb_pslverr_o,

  // Interrupt
  output logic                      irq_o
);

  localparam int unsigned TXQ_INDEX_WIDTH = (TXQ_DEPTH > 1) ? $clog2(TXQ_DEPTH) : 1;

  // Channel index of the two-entry arrays below
  localparam int unsigned CH_AW = 0;
  localparam int unsigned CH_AR = 1;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  agl_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ==========================================================================
  // Shared signals
  // ==========================================================================

  // Configuration and invalidation
  logic                       ctrl_enable;
  logic                       ctrl_bypass;
  ppn_t                       dct_base;
  dct_limit_t                 dct_limit;
  logic                       epoch;
  logic                       inv_valid;
  inv_cmd_t                   inv_cmd;
  logic                       drain_load;
  logic                       drain_busy;
  logic                       old_epoch_pending [2];

  // Upstream addresses
  up_addr_t                   up_aw;
  up_addr_t                   up_ar;

  // IOTLB
  logic                       tlb_lookup_valid [2];
  tlb_lookup_t                tlb_lookup       [2];
  tlb_result_t                tlb_result       [2];
  logic                       tlb_fill_valid;
  tlb_fill_t                  tlb_fill;
  logic                       tlb_fill_ready;

  // Walks
  logic                       walk_req_valid [2];
  walk_req_t                  walk_req       [2];
  logic                       walk_grant     [2];
  logic [WALK_ID_WIDTH-1:0]   walk_grant_slot;
  logic                       walk_done_valid;
  walk_result_t               walk_done;
  logic [TXQ_INDEX_WIDTH-1:0] walk_req_index [2];
  logic                       walk_req_older [2];

  // Walk caches
  logic                       wc_lookup_valid;
  wcache_lookup_t             wc_lookup;
  wcache_result_t             wc_result;
  logic                       wc_fill_valid;
  wcache_fill_t               wc_fill;

  // Queue state seen by the other queue
  logic [TXQ_DEPTH-1:0]       entry_valid  [2];
  logic [TXQ_DEPTH-1:0]       entry_strict [2];
  logic [TXQ_DEPTH-1:0]       entry_alloc  [2];
  logic [TXQ_DEPTH-1:0]       entry_free   [2];

  // Containment
  logic                       contain_valid  [2];
  device_t                    contain_device [2];
  logic [TXQ_INDEX_WIDTH-1:0] contain_index  [2];
  device_t                    contain_query_device [2];
  logic                       contain_query_hit    [2];
  logic                       contain_fallback;

  // Faults, local responses, forwarding room
  logic                       fault_valid [2];
  fault_push_t                fault       [2];
  logic                       local_valid [2];
  local_rsp_t                 local_rsp   [2];
  logic                       local_ready [2];
  logic                       fwd_room    [2];

  // Write routing
  logic                       route_valid [2];
  wroute_t                    route       [2];
  logic                       route_ready;
  logic                       wdrop_done;

  // Downstream addresses
  logic                       dn_valid [2];
  dn_addr_t                   dn_addr  [2];
  logic                       dn_ready [2];

  // Event pulses
  logic                       evt_lookup    [2];
  logic                       evt_miss      [2];
  logic                       evt_contained [2];
  logic                       evt_walk_read;

  // ==========================================================================
  // Upstream address packing
  // ==========================================================================

  always_comb begin
    up_aw.id      = s_axi_awid_i;
    up_aw.addr    = s_axi_awaddr_i;
    up_aw.len     = s_axi_awlen_i;
    up_aw.size    = s_axi_awsize_i;
    up_aw.burst   = s_axi_awburst_i;
    up_aw.lock    = s_axi_awlock_i;
    up_aw.cache   = s_axi_awcache_i;
    up_aw.prot    = s_axi_awprot_i;
    up_aw.qos     = s_axi_awqos_i;
    up_aw.region  = s_axi_awregion_i;
    up_aw.device  = s_axi_awuser_i[DEVICE_WIDTH-1:0];
    up_aw.relaxed = s_axi_awuser_i[DEVICE_WIDTH];

    up_ar.id      = s_axi_arid_i;
    up_ar.addr    = s_axi_araddr_i;
    up_ar.len     = s_axi_arlen_i;
    up_ar.size    = s_axi_arsize_i;
    up_ar.burst   = s_axi_arburst_i;
    up_ar.lock    = s_axi_arlock_i;
    up_ar.cache   = s_axi_arcache_i;
    up_ar.prot    = s_axi_arprot_i;
    up_ar.qos     = s_axi_arqos_i;
    up_ar.region  = s_axi_arregion_i;
    up_ar.device  = s_axi_aruser_i;
    up_ar.relaxed = 1'b0;
  end

  // ==========================================================================
  // Translation queues
  // ==========================================================================

  agl_mmu_txq #(
    .DEPTH    (TXQ_DEPTH),
    .IS_WRITE (1'b1)
  ) u_aw_txq (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .up_valid_i             (s_axi_awvalid_i),
    .up_addr_i              (up_aw),
    .up_ready_o             (s_axi_awready_o),
    .ctrl_enable_i          (ctrl_enable),
    .ctrl_bypass_i          (ctrl_bypass),
    .epoch_i                (epoch),
    .tlb_lookup_valid_o     (tlb_lookup_valid[CH_AW]),
    .tlb_lookup_o           (tlb_lookup[CH_AW]),
    .tlb_result_i           (tlb_result[CH_AW]),
    .walk_req_valid_o       (walk_req_valid[CH_AW]),
    .walk_req_o             (walk_req[CH_AW]),
    .walk_req_index_o       (walk_req_index[CH_AW]),
    .walk_req_older_o       (walk_req_older[CH_AW]),
    .peer_walk_index_i      (walk_req_index[CH_AR]),
    .walk_grant_i           (walk_grant[CH_AW]),
    .walk_grant_slot_i      (walk_grant_slot),
    .walk_done_valid_i      (walk_done_valid),
    .walk_done_i            (walk_done),
    .entry_valid_o          (entry_valid[CH_AW]),
    .entry_strict_o         (entry_strict[CH_AW]),
    .entry_alloc_o          (entry_alloc[CH_AW]),
    .entry_free_o           (entry_free[CH_AW]),
    .peer_valid_i           (entry_valid[CH_AR]),
    .peer_strict_i          (entry_strict[CH_AR]),
    .peer_alloc_i           (entry_alloc[CH_AR]),
    .peer_free_i            (entry_free[CH_AR]),
    .contain_valid_o        (contain_valid[CH_AW]),
    .contain_device_o       (contain_device[CH_AW]),
    .contain_index_o        (contain_index[CH_AW]),
    .peer_contain_valid_i   (contain_valid[CH_AR]),
    .peer_contain_device_i  (contain_device[CH_AR]),
    .peer_contain_index_i   (contain_index[CH_AR]),
    .contain_query_device_o (contain_query_device[CH_AW]),
    .contain_query_hit_i    (contain_query_hit[CH_AW]),
    .contain_fallback_i     (contain_fallback),
    .fault_valid_o          (fault_valid[CH_AW]),
    .fault_o                (fault[CH_AW]),
    .local_valid_o          (local_valid[CH_AW]),
    .local_o                (local_rsp[CH_AW]),
    .local_ready_i          (local_ready[CH_AW]),
    .route_valid_o          (route_valid[CH_AW]),
    .route_o                (route[CH_AW]),
    .route_ready_i          (route_ready),
    .fwd_room_i             (fwd_room[CH_AW]),
    .dn_valid_o             (dn_valid[CH_AW]),
    .dn_addr_o              (dn_addr[CH_AW]),
    .dn_ready_i             (dn_ready[CH_AW]),
    .old_epoch_pending_o    (old_epoch_pending[CH_AW]),
    .evt_lookup_o           (evt_lookup[CH_AW]),
    .evt_miss_o             (evt_miss[CH_AW]),
    .evt_contained_o        (evt_contained[CH_AW])
  );

  agl_mmu_txq #(
    .DEPTH    (TXQ_DEPTH),
    .IS_WRITE (1'b0)
  ) u_ar_txq (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .up_valid_i             (s_axi_arvalid_i),
    .up_addr_i              (up_ar),
    .up_ready_o             (s_axi_arready_o),
    .ctrl_enable_i          (ctrl_enable),
    .ctrl_bypass_i          (ctrl_bypass),
    .epoch_i                (epoch),
    .tlb_lookup_valid_o     (tlb_lookup_valid[CH_AR]),
    .tlb_lookup_o           (tlb_lookup[CH_AR]),
    .tlb_result_i           (tlb_result[CH_AR]),
    .walk_req_valid_o       (walk_req_valid[CH_AR]),
    .walk_req_o             (walk_req[CH_AR]),
    .walk_req_index_o       (walk_req_index[CH_AR]),
    .walk_req_older_o       (walk_req_older[CH_AR]),
    .peer_walk_index_i      (walk_req_index[CH_AW]),
    .walk_grant_i           (walk_grant[CH_AR]),
    .walk_grant_slot_i      (walk_grant_slot),
    .walk_done_valid_i      (walk_done_valid),
    .walk_done_i            (walk_done),
    .entry_valid_o          (entry_valid[CH_AR]),
    .entry_strict_o         (entry_strict[CH_AR]),
    .entry_alloc_o          (entry_alloc[CH_AR]),
    .entry_free_o           (entry_free[CH_AR]),
    .peer_valid_i           (entry_valid[CH_AW]),
    .peer_strict_i          (entry_strict[CH_AW]),
    .peer_alloc_i           (entry_alloc[CH_AW]),
    .peer_free_i            (entry_free[CH_AW]),
    .contain_valid_o        (contain_valid[CH_AR]),
    .contain_device_o       (contain_device[CH_AR]),
    .contain_index_o        (contain_index[CH_AR]),
    .peer_contain_valid_i   (contain_valid[CH_AW]),
    .peer_contain_device_i  (contain_device[CH_AW]),
    .peer_contain_index_i   (contain_index[CH_AW]),
    .contain_query_device_o (contain_query_device[CH_AR]),
    .contain_query_hit_i    (contain_query_hit[CH_AR]),
    .contain_fallback_i     (contain_fallback),
    .fault_valid_o          (fault_valid[CH_AR]),
    .fault_o                (fault[CH_AR]),
    .local_valid_o          (local_valid[CH_AR]),
    .local_o                (local_rsp[CH_AR]),
    .local_ready_i          (local_ready[CH_AR]),
    .route_valid_o          (route_valid[CH_AR]),
    .route_o                (route[CH_AR]),
    .route_ready_i          (1'b1),
    .fwd_room_i             (fwd_room[CH_AR]),
    .dn_valid_o             (dn_valid[CH_AR]),
    .dn_addr_o              (dn_addr[CH_AR]),
    .dn_ready_i             (dn_ready[CH_AR]),
    .old_epoch_pending_o    (old_epoch_pending[CH_AR]),
    .evt_lookup_o           (evt_lookup[CH_AR]),
    .evt_miss_o             (evt_miss[CH_AR]),
    .evt_contained_o        (evt_contained[CH_AR])
  );

  // ==========================================================================
  // IOTLB
  // ==========================================================================

  agl_mmu_tlb #(
    .ENTRIES (TLB_ENTRIES)
  ) u_tlb (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .lookup_valid_i (tlb_lookup_valid),
    .lookup_i       (tlb_lookup),
    .result_o       (tlb_result),
    .fill_valid_i   (tlb_fill_valid),
    .fill_i         (tlb_fill),
    .fill_ready_o   (tlb_fill_ready),
    .epoch_i        (epoch),
    .inv_valid_i    (inv_valid),
    .inv_i          (inv_cmd)
  );

  // ==========================================================================
  // Table walker and walk caches
  // ==========================================================================

  agl_mmu_walker #(
    .WALKS (WALKS)
  ) u_walker (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .dct_base_i       (dct_base),
    .dct_limit_i      (dct_limit),
    .epoch_i          (epoch),
    .req_valid_i      (walk_req_valid),
    .req_i            (walk_req),
    .ar_first_i       (walk_req_older[CH_AR]),
    .grant_o          (walk_grant),
    .grant_slot_o     (walk_grant_slot),
    .done_valid_o     (walk_done_valid),
    .done_o           (walk_done),
    .tlb_fill_valid_o (tlb_fill_valid),
    .tlb_fill_o       (tlb_fill),
    .tlb_fill_ready_i (tlb_fill_ready),
    .wc_lookup_valid_o(wc_lookup_valid),
    .wc_lookup_o      (wc_lookup),
    .wc_result_i      (wc_result),
    .wc_fill_valid_o  (wc_fill_valid),
    .wc_fill_o        (wc_fill),
    .arid_o           (w_axi_arid_o),
    .araddr_o         (w_axi_araddr_o),
    .arvalid_o        (w_axi_arvalid_o),
    .arready_i        (w_axi_arready_i),
    .rid_i            (w_axi_rid_i),
    .rdata_i          (w_axi_rdata_i),
    .rresp_i          (w_axi_rresp_i),
    .rlast_i          (w_axi_rlast_i),
    .rvalid_i         (w_axi_rvalid_i),
    .rready_o         (w_axi_rready_o),
    .evt_walk_read_o  (evt_walk_read)
  );

  agl_mmu_wcache #(
    .CTX_ENTRIES (CTX_ENTRIES),
    .S1W_ENTRIES (S1W_ENTRIES),
    .S2_ENTRIES  (S2_ENTRIES)
  ) u_wcache (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .lookup_valid_i (wc_lookup_valid),
    .lookup_i       (wc_lookup),
    .result_o       (wc_result),
    .fill_valid_i   (wc_fill_valid),
    .fill_i         (wc_fill),
    .epoch_i        (epoch),
    .inv_valid_i    (inv_valid),
    .inv_i          (inv_cmd)
  );

  // Every walk read is one line, privileged data
  assign w_axi_arlen_o    = '0;
  assign w_axi_arsize_o   = WALK_ARSIZE;
  assign w_axi_arburst_o  = WALK_ARBURST;
  assign w_axi_arlock_o   = 1'b0;
  assign w_axi_arcache_o  = WALK_ARCACHE;
  assign w_axi_arprot_o   = WALK_ARPROT;
  assign w_axi_arqos_o    = '0;
  assign w_axi_arregion_o = '0;

  // ==========================================================================
  // Write data router
  // ==========================================================================

  agl_mmu_wroute u_wroute (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .route_valid_i (route_valid[CH_AW]),
    .route_i       (route[CH_AW]),
    .route_ready_o (route_ready),
    .up_wvalid_i   (s_axi_wvalid_i),
    .up_wdata_i    (s_axi_wdata_i),
    .up_wstrb_i    (s_axi_wstrb_i),
    .up_wlast_i    (s_axi_wlast_i),
    .up_wready_o   (s_axi_wready_o),
    .dn_wvalid_o   (m_axi_wvalid_o),
    .dn_wdata_o    (m_axi_wdata_o),
    .dn_wstrb_o    (m_axi_wstrb_o),
    .dn_wlast_o    (m_axi_wlast_o),
    .dn_wready_i   (m_axi_wready_i),
    .drop_done_o   (wdrop_done)
  );

  // ==========================================================================
  // Response unit
  // ==========================================================================

  agl_mmu_resp #(
    .LOCAL_RSP   (LOCAL_RSP),
    .OUTSTANDING (OUTSTANDING)
  ) u_resp (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .aw_fwd_i       (m_axi_awvalid_o && m_axi_awready_i),
    .aw_fwd_id_i    (m_axi_awid_o),
    .ar_fwd_i       (m_axi_arvalid_o && m_axi_arready_i),
    .ar_fwd_id_i    (m_axi_arid_o),
    .aw_pending_i   (m_axi_awvalid_o),
    .ar_pending_i   (m_axi_arvalid_o),
    .aw_room_o      (fwd_room[CH_AW]),
    .ar_room_o      (fwd_room[CH_AR]),
    .wlocal_valid_i (local_valid[CH_AW]),
    .wlocal_i       (local_rsp[CH_AW]),
    .wlocal_ready_o (local_ready[CH_AW]),
    .rlocal_valid_i (local_valid[CH_AR]),
    .rlocal_i       (local_rsp[CH_AR]),
    .rlocal_ready_o (local_ready[CH_AR]),
    .wdrop_done_i   (wdrop_done),
    .dn_bvalid_i    (m_axi_bvalid_i),
    .dn_bid_i       (m_axi_bid_i),
    .dn_bresp_i     (m_axi_bresp_i),
    .dn_bready_o    (m_axi_bready_o),
    .dn_rvalid_i    (m_axi_rvalid_i),
    .dn_rid_i       (m_axi_rid_i),
    .dn_rdata_i     (m_axi_rdata_i),
    .dn_rresp_i     (m_axi_rresp_i),
    .dn_rlast_i     (m_axi_rlast_i),
    .dn_rready_o    (m_axi_rready_o),
    .up_bvalid_o    (s_axi_bvalid_o),
    .up_bid_o       (s_axi_bid_o),
    .up_bresp_o     (s_axi_bresp_o),
    .up_bready_i    (s_axi_bready_i),
    .up_rvalid_o    (s_axi_rvalid_o),
    .up_rid_o       (s_axi_rid_o),
    .up_rdata_o     (s_axi_rdata_o),
    .up_rresp_o     (s_axi_rresp_o),
    .up_rlast_o     (s_axi_rlast_o),
    .up_rready_i    (s_axi_rready_i),
    .drain_load_i   (drain_load),
    .drain_busy_o   (drain_busy)
  );

  // ==========================================================================
  // Control and status
  // ==========================================================================

  agl_mmu_csr #(
    .FAULT_DEPTH     (FAULT_DEPTH),
    .CONTAIN_ENTRIES (CONTAIN_ENTRIES)
  ) u_csr (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .psel_i                 (apb_psel_i),
    .penable_i              (apb_penable_i),
    .pwrite_i               (apb_pwrite_i),
    .paddr_i                (apb_paddr_i),
    .pwdata_i               (apb_pwdata_i),
    .pstrb_i                (apb_pstrb_i),
    .pprot_i                (apb_pprot_i),
    .pready_o               (apb_pready_o),
    .prdata_o               (apb_prdata_o),
    .pslverr_o              (apb_pslverr_o),
    .ctrl_enable_o          (ctrl_enable),
    .ctrl_bypass_o          (ctrl_bypass),
    .dct_base_o             (dct_base),
    .dct_limit_o            (dct_limit),
    .fault_valid_i          (fault_valid),
    .fault_i                (fault),
    .contain_valid_i        (contain_valid[CH_AW]),
    .contain_device_i       (contain_device[CH_AW]),
    .contain_query_device_i (contain_query_device),
    .contain_query_hit_o    (contain_query_hit),
    .contain_fallback_o     (contain_fallback),
    .inv_valid_o            (inv_valid),
    .inv_o                  (inv_cmd),
    .epoch_o                (epoch),
    .old_epoch_pending_i    (old_epoch_pending),
    .drain_load_o           (drain_load),
    .drain_busy_i           (drain_busy),
    .evt_lookup_i           (evt_lookup),
    .evt_miss_i             (evt_miss),
    .evt_walk_read_i        (evt_walk_read),
    .evt_contained_i        (evt_contained),
    .irq_o                  (irq_o)
  );

  // ==========================================================================
  // Downstream address channels
  // ==========================================================================

  assign dn_ready[CH_AW]  = m_axi_awready_i;
  assign dn_ready[CH_AR]  = m_axi_arready_i;

  assign m_axi_awvalid_o  = dn_valid[CH_AW];
  assign m_axi_awid_o     = dn_addr[CH_AW].id;
  assign m_axi_awaddr_o   = dn_addr[CH_AW].addr;
  assign m_axi_awlen_o    = dn_addr[CH_AW].len;
  assign m_axi_awsize_o   = dn_addr[CH_AW].size;
  assign m_axi_awburst_o  = dn_addr[CH_AW].burst;
  assign m_axi_awlock_o   = dn_addr[CH_AW].lock;
  assign m_axi_awcache_o  = dn_addr[CH_AW].cache;
  assign m_axi_awprot_o   = dn_addr[CH_AW].prot;
  assign m_axi_awqos_o    = dn_addr[CH_AW].qos;
  assign m_axi_awregion_o = dn_addr[CH_AW].region;
  assign m_axi_awuser_o   = dn_addr[CH_AW].relaxed;

  assign m_axi_arvalid_o  = dn_valid[CH_AR];
  assign m_axi_arid_o     = dn_addr[CH_AR].id;
  assign m_axi_araddr_o   = dn_addr[CH_AR].addr;
  assign m_axi_arlen_o    = dn_addr[CH_AR].len;
  assign m_axi_arsize_o   = dn_addr[CH_AR].size;
  assign m_axi_arburst_o  = dn_addr[CH_AR].burst;
  assign m_axi_arlock_o   = dn_addr[CH_AR].lock;
  assign m_axi_arcache_o  = dn_addr[CH_AR].cache;
  assign m_axi_arprot_o   = dn_addr[CH_AR].prot;
  assign m_axi_arqos_o    = dn_addr[CH_AR].qos;
  assign m_axi_arregion_o = dn_addr[CH_AR].region;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_dn_aw, m_axi_awvalid_o, m_axi_awready_i,
                        {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awuser_o}, clk_i, rst_n)
  `AGL_ASSERT_HANDSHAKE(a_dn_ar, m_axi_arvalid_o, m_axi_arready_i,
                        {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}, clk_i, rst_n)
  `AGL_ASSERT_HANDSHAKE(a_up_b, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o}, clk_i, rst_n)
  `AGL_ASSERT_HANDSHAKE(a_up_r, s_axi_rvalid_o, s_axi_rready_i,
                        {s_axi_rid_o, s_axi_rresp_o, s_axi_rlast_o, s_axi_rdata_o}, clk_i, rst_n)
  `AGL_ASSERT_HANDSHAKE(a_walk_ar, w_axi_arvalid_o, w_axi_arready_i, {w_axi_arid_o, w_axi_araddr_o}, clk_i, rst_n)

  // Walk reads are whole lines
  `AGL_ASSERT(a_walk_aligned, !w_axi_arvalid_o || (w_axi_araddr_o[5:0] == '0), clk_i, rst_n)

  // Only one walk request is granted per cycle
  `AGL_ASSERT(a_one_grant, !(walk_grant[CH_AW] && walk_grant[CH_AR]), clk_i, rst_n)

endmodule
