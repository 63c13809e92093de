// ============================================================================
// agl_iocb.sv : I/O-coherent bridge top level
// ============================================================================

`include "agl_assert.svh"

module agl_iocb
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
#(
  parameter int unsigned WR_TRACKERS  = 128,
  parameter int unsigned RD_TRACKERS  = 128,
  parameter int unsigned LINE_RECORDS = 256,
  parameter int unsigned B_SLOTS      = 256,
  parameter int unsigned AR_QUEUE     = 128,
  parameter bit          MERGE_EN     = 1'b1,
  parameter bit          RELAXED_EN   = 1'b1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // AXI write address
  input  axi_id_t                   s_axi_awid_i,
  input  axi_addr_t                 s_axi_awaddr_i,
  input  logic [7:0]                s_axi_awlen_i,
  input  logic [2:0]                s_axi_awsize_i,
  input  logic [1:0]                s_axi_awburst_i,
  input  logic                      s_axi_awlock_i,
  input  logic [3:0]                s_axi_awcache_i,
  input  logic [2:0]                s_axi_awprot_i,
  input  logic [3:0]                s_axi_awqos_i,
  input  logic [3:0]                s_axi_awregion_i,
  input  logic                      s_axi_awuser_i,
  input  logic                      s_axi_awvalid_i,
  output logic                      s_axi_awready_o,

  // AXI write data
  input  line_data_t                s_axi_wdata_i,
  input  line_mask_t                s_axi_wstrb_i,
  input  logic                      s_axi_wlast_i,
  input  logic                      s_axi_wvalid_i,
  output logic                      s_axi_wready_o,

  // AXI write response
  output axi_id_t                   s_axi_bid_o,
  output logic [1:0]                s_axi_bresp_o,
  output logic                      s_axi_bvalid_o,
  input  logic                      s_axi_bready_i,

  // AXI read address
  input  axi_id_t                   s_axi_arid_i,
  input  axi_addr_t                 s_axi_araddr_i,
  input  logic [7:0]                s_axi_arlen_i,
  input  logic [2:0]                s_axi_arsize_i,
  input  logic [1:0]                s_axi_arburst_i,
  input  logic                      s_axi_arlock_i,
  input  logic [3:0]                s_axi_arcache_i,
  input  logic [2:0]                s_axi_arprot_i,
  input  logic [3:0]                s_axi_arqos_i,
  input  logic [3:0]                s_axi_arregion_i,
  input  logic                      s_axi_arvalid_i,
  output logic                      s_axi_arready_o,

  // AXI read data
  output axi_id_t                   s_axi_rid_o,
  output line_data_t                s_axi_rdata_o,
  output logic [1:0]                s_axi_rresp_o,
  output logic                      s_axi_rlast_o,
  output logic                      s_axi_rvalid_o,
  input  logic                      s_axi_rready_i,

  // APB4 registers
  input  logic                      apb_psel_i,
  input  logic                      apb_penable_i,
  input  logic                      apb_pwrite_i,
  input  logic [APB_ADDR_WIDTH-1:0] apb_paddr_i,
  input  logic [APB_DATA_WIDTH-1:0] apb_pwdata_i,
  input  logic [3:0]                apb_pstrb_i,
  input  logic [2:0]                apb_pprot_i,
  output logic                      apb_pready_o,
  output logic [APB_DATA_WIDTH-1:0] apb_prdata_o,
  output logic                      apb_pslverr_o,

  // Sideband
  input  logic                      quiesce_req_i,
  output logic                      quiesce_ack_o,
  output logic                      irq_o,
  input  node_id_t                  node_id_i,

  // Fabric link state
  output logic                      fab_link_active_o,
  input  logic                      fab_link_active_i,

  // REQ.W
  output logic                      fab_reqw_valid_o,
  output req_msg_t                  fab_reqw_o,
  input  logic                      fab_reqw_crd_i,

  // REQ.R
  output logic                      fab_reqr_valid_o,
  output req_msg_t                  fab_reqr_o,
  input  logic                      fab_reqr_crd_i,

  // SNP
  input  logic                      fab_snp_valid_i,
  input  snp_msg_t                  fab_snp_i,
  output logic                      fab_snp_crd_o,

  // RSP.S
  output logic                      fab_rsps_valid_o,
  output snp_rsp_msg_t              fab_rsps_o,
  input  logic                      fab_rsps_crd_i,

  // RSP.A
  input  logic                      fab_rspa_valid_i,
  input  rspa_msg_t                 fab_rspa_i,
  output logic                      fab_rspa_crd_o,

  // RSP.C
  input  logic                      fab_rspc_valid_i,
  input  rspc_msg_t                 fab_rspc_i,
  output logic                      fab_rspc_crd_o,

  // DAT.O
  output logic                      fab_dato_valid_o,
  output dato_msg_t                 fab_dato_o,
  input  logic                      fab_dato_crd_i,

  // DAT.I
  input  logic                      fab_dati_valid_i,
  input  dati_msg_t                 fab_dati_i,
  output logic                      fab_dati_crd_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  agl_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  csr_cfg_t     cfg;
  csr_status_t  status;
  logic         err_valid [ERR_SOURCES];
  err_event_t   err       [ERR_SOURCES];

  order_stamp_t order_stamp;
  seq_t         commit_seq;
  contain_t     contain;
  logic         aw_block_next;
  logic         ar_block_next;
  logic         seq_hold;
  logic         seq_hold_edge;
  logic         age_hold;
  logic         age_hold_edge;
  logic [1:0]   wr_age_phase;
  logic [1:0]   rd_age_phase;

  // tracker and record pools
  logic         trk_avail;
  wr_trk_t      trk_idx;
  logic         trk_pop;
  logic         rec_avail;
  rec_idx_t     rec_idx;
  logic         rec_pop;

  // closed lines
  logic         line_valid;
  logic         line_ready;
  wr_line_t     line;
  logic         line_fire;

  // B completion
  logic         bdone_ord_valid;
  bdone_t       bdone_ord;
  logic         bdone_rec_valid;
  bdone_t       bdone_rec;

  // ordering engine and records
  logic         grant_valid;
  trk_grant_t   grant;
  logic         fail_valid;
  wr_trk_t      fail_trk;
  logic         retire_valid;
  wr_retire_t   retire;
  logic         snp_query_valid;
  wr_trk_t      snp_query_trk;
  logic         snp_query_grant;
  logic         snp_query_eligible;
  logic         snp_query_busy;
  logic         snp_force;
  logic         snp_drop;

  // merge
  logic         merge_done_valid;
  merge_done_t  merge_done;
  // Merge-engine signals are unused in builds without merge
  /* verilator lint_off UNUSEDSIGNAL */
  wr_trk_t      gdata_trk;
  logic         gdata_live;
  /* verilator lint_on UNUSEDSIGNAL */

  // fabric engine, unit side
  logic         wreq_valid;
  logic         wreq_ready;
  wreq_t        wreq;
  logic         rreq_valid;
  logic         rreq_ready;
  rreq_t        rreq;
  logic         snp_valid;
  snp_msg_t     snp;
  logic         snp_rsp_valid;
  logic         snp_rsp_ready;
  snp_rsp_msg_t snp_rsp;
  logic         dato_credit;
  logic         dato_reserve;
  logic         dato_valid;
  dato_msg_t    dato;
  logic         rspa_valid;
  rspa_msg_t    rspa;
  logic         rspc_valid;
  rspc_msg_t    rspc;
  logic         dati_valid;
  dati_msg_t    dati;
  logic         reissue_valid;
  fab_tag_t     reissue_tag;
  logic         limit_valid;
  fab_tag_t     limit_tag;

  // data buffer ports
  logic         wbuf_we;
  logic         wbuf_ready;
  wr_trk_t      wbuf_waddr;
  line_data_t   wbuf_wdata;
  line_mask_t   wbuf_wbe;
  logic         mwr_we;
  wr_trk_t      mwr_addr;
  line_data_t   mwr_data;
  line_mask_t   mwr_be;
  logic         wbuf_re;
  wr_trk_t      wbuf_raddr;
  line_data_t   wbuf_rdata;
  // The ordering engine reads the mask only in builds without merge
  /* verilator lint_off UNUSEDSIGNAL */
  logic         ord_wmask_re;
  wr_trk_t      ord_wmask_raddr;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic         mrg_wmask_re;
  wr_trk_t      mrg_wmask_raddr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         wmask_re;
  wr_trk_t      wmask_raddr;
  line_mask_t   wmask_rdata;
  logic         rbuf_we;
  rd_trk_t      rbuf_waddr;
  line_data_t   rbuf_wdata;
  logic         rbuf_re;
  rd_trk_t      rbuf_raddr;
  line_data_t   rbuf_rdata;
  logic                           arq_we;
  logic [$clog2(MAX_AR_QUEUE)-1:0] arq_waddr;
  logic [ARQ_WORD_WIDTH-1:0]      arq_wdata;
  logic                           arq_re;
  logic [$clog2(MAX_AR_QUEUE)-1:0] arq_raddr;
  logic [ARQ_WORD_WIDTH-1:0]      arq_rdata;

  logic         front_idle;
  logic         order_idle;
  logic         records_idle;
  logic         read_idle;
  logic         fabric_idle;
  logic         link_up;

  assign line_fire = line_valid && line_ready;

  // ==========================================================================
  // AXI front end
  // ==========================================================================

  // The retry age hold stops AW like quiesce, and at its edge only after an AW
  assign aw_block_next = cfg.quiesce_next || age_hold ||
      (age_hold_edge && s_axi_awvalid_i && s_axi_awready_o);

  agl_axi_front #(
    .WR_TRACKERS (WR_TRACKERS),
    .LINE_RECORDS(LINE_RECORDS),
    .B_SLOTS     (B_SLOTS),
    .RELAXED_EN  (RELAXED_EN)
  ) u_front (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .s_axi_awid_i     (s_axi_awid_i),
    .s_axi_awaddr_i   (s_axi_awaddr_i),
    .s_axi_awlen_i    (s_axi_awlen_i),
    .s_axi_awsize_i   (s_axi_awsize_i),
    .s_axi_awburst_i  (s_axi_awburst_i),
    .s_axi_awlock_i   (s_axi_awlock_i),
    .s_axi_awcache_i  (s_axi_awcache_i),
    .s_axi_awprot_i   (s_axi_awprot_i),
    .s_axi_awqos_i    (s_axi_awqos_i),
    .s_axi_awregion_i (s_axi_awregion_i),
    .s_axi_awuser_i   (s_axi_awuser_i),
    .s_axi_awvalid_i  (s_axi_awvalid_i),
    .s_axi_awready_o  (s_axi_awready_o),
    .s_axi_wdata_i    (s_axi_wdata_i),
    .s_axi_wstrb_i    (s_axi_wstrb_i),
    .s_axi_wlast_i    (s_axi_wlast_i),
    .s_axi_wvalid_i   (s_axi_wvalid_i),
    .s_axi_wready_o   (s_axi_wready_o),
    .s_axi_bid_o      (s_axi_bid_o),
    .s_axi_bresp_o    (s_axi_bresp_o),
    .s_axi_bvalid_o   (s_axi_bvalid_o),
    .s_axi_bready_i   (s_axi_bready_i),
    .aw_block_next_i  (aw_block_next),
    .seq_hold_i       (seq_hold),
    .seq_hold_edge_i  (seq_hold_edge),
    .order_stamp_o    (order_stamp),
    .trk_avail_i      (trk_avail),
    .trk_idx_i        (trk_idx),
    .trk_pop_o        (trk_pop),
    .rec_avail_i      (rec_avail),
    .rec_idx_i        (rec_idx),
    .rec_pop_o        (rec_pop),
    .wbuf_we_o        (wbuf_we),
    .wbuf_ready_i     (wbuf_ready),
    .wbuf_waddr_o     (wbuf_waddr),
    .wbuf_wdata_o     (wbuf_wdata),
    .wbuf_wbe_o       (wbuf_wbe),
    .line_valid_o     (line_valid),
    .line_ready_i     (line_ready),
    .line_o           (line),
    .bdone_ord_valid_i(bdone_ord_valid),
    .bdone_ord_i      (bdone_ord),
    .bdone_rec_valid_i(bdone_rec_valid),
    .bdone_rec_i      (bdone_rec),
    .idle_o           (front_idle)
  );

  // ==========================================================================
  // Write ordering engine
  // ==========================================================================

  agl_wr_order #(
    .WR_TRACKERS(WR_TRACKERS),
    .MERGE_EN   (MERGE_EN),
    .RELAXED_EN (RELAXED_EN)
  ) u_order (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .trk_avail_o         (trk_avail),
    .trk_idx_o           (trk_idx),
    .trk_pop_i           (trk_pop),
    .line_valid_i        (line_fire),
    .line_i              (line),
    .grant_valid_i       (grant_valid),
    .grant_i             (grant),
    .merge_done_valid_i  (merge_done_valid),
    .merge_done_i        (merge_done),
    .fail_valid_i        (fail_valid),
    .fail_trk_i          (fail_trk),
    .snp_query_valid_i   (snp_query_valid),
    .snp_query_trk_i     (snp_query_trk),
    .snp_query_grant_i   (snp_query_grant),
    .snp_query_eligible_o(snp_query_eligible),
    .snp_query_busy_o    (snp_query_busy),
    .snp_force_i         (snp_force),
    .snp_drop_i          (snp_drop),
    .retire_valid_o      (retire_valid),
    .retire_o            (retire),
    .bdone_valid_o       (bdone_ord_valid),
    .bdone_o             (bdone_ord),
    .dato_credit_i       (dato_credit),
    .dato_reserve_o      (dato_reserve),
    .dato_valid_o        (dato_valid),
    .dato_o              (dato),
    .wbuf_re_o           (wbuf_re),
    .wbuf_raddr_o        (wbuf_raddr),
    .wbuf_rdata_i        (wbuf_rdata),
    .wmask_re_o          (ord_wmask_re),
    .wmask_raddr_o       (ord_wmask_raddr),
    .wmask_rdata_i       (wmask_rdata),
    .strict_seq_i        (order_stamp.strict_seq),
    .contain_clear_i     (cfg.contain_clear),
    .commit_seq_o        (commit_seq),
    .contain_o           (contain),
    .idle_o              (order_idle)
  );

  // ==========================================================================
  // Snoop and hazard unit
  // ==========================================================================

  agl_snoop_hazard #(
    .LINE_RECORDS(LINE_RECORDS),
    .WR_TRACKERS (WR_TRACKERS),
    .MERGE_EN    (MERGE_EN)
  ) u_snoop (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .rec_avail_o         (rec_avail),
    .rec_idx_o           (rec_idx),
    .rec_pop_i           (rec_pop),
    .line_valid_i        (line_valid),
    .line_ready_o        (line_ready),
    .line_i              (line),
    .wreq_valid_o        (wreq_valid),
    .wreq_ready_i        (wreq_ready),
    .wreq_o              (wreq),
    .rspa_valid_i        (rspa_valid),
    .rspa_i              (rspa),
    .rspc_valid_i        (rspc_valid),
    .rspc_i              (rspc),
    .dati_valid_i        (dati_valid),
    .dati_op_i           (dati.op),
    .dati_tag_i          (dati.tag),
    .dati_poison_i       (dati.poison),
    .reissue_valid_i     (reissue_valid),
    .reissue_tag_i       (reissue_tag),
    .limit_valid_i       (limit_valid),
    .limit_tag_i         (limit_tag),
    .snp_valid_i         (snp_valid),
    .snp_i               (snp),
    .snp_rsp_valid_o     (snp_rsp_valid),
    .snp_rsp_ready_i     (snp_rsp_ready),
    .snp_rsp_o           (snp_rsp),
    .grant_valid_o       (grant_valid),
    .grant_o             (grant),
    .fail_valid_o        (fail_valid),
    .fail_trk_o          (fail_trk),
    .snp_query_valid_o   (snp_query_valid),
    .snp_query_trk_o     (snp_query_trk),
    .snp_query_grant_o   (snp_query_grant),
    .snp_query_eligible_i(snp_query_eligible),
    .snp_query_busy_i    (snp_query_busy),
    .snp_force_o         (snp_force),
    .snp_drop_o          (snp_drop),
    .retire_valid_i      (retire_valid),
    .retire_i            (retire),
    .gdata_trk_o         (gdata_trk),
    .gdata_live_o        (gdata_live),
    .bdone_valid_o       (bdone_rec_valid),
    .bdone_o             (bdone_rec),
    .timeout_tick_i      (cfg.timeout_tick),
    .err_valid_o         (err_valid[ERR_SRC_WRITE]),
    .err_o               (err[ERR_SRC_WRITE]),
    .age_phase_o         (wr_age_phase),
    .idle_o              (records_idle)
  );

  // ==========================================================================
  // Read engine
  // ==========================================================================

  // A clear that closes a window blocks AR in the next cycle
  assign ar_block_next = cfg.quiesce_next || (cfg.contain_clear && contain.open);

  agl_rd_engine #(
    .RD_TRACKERS(RD_TRACKERS),
    .AR_QUEUE   (AR_QUEUE)
  ) u_read (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .s_axi_arid_i    (s_axi_arid_i),
    .s_axi_araddr_i  (s_axi_araddr_i),
    .s_axi_arlen_i   (s_axi_arlen_i),
    .s_axi_arsize_i  (s_axi_arsize_i),
    .s_axi_arburst_i (s_axi_arburst_i),
    .s_axi_arlock_i  (s_axi_arlock_i),
    .s_axi_arcache_i (s_axi_arcache_i),
    .s_axi_arprot_i  (s_axi_arprot_i),
    .s_axi_arqos_i   (s_axi_arqos_i),
    .s_axi_arregion_i(s_axi_arregion_i),
    .s_axi_arvalid_i (s_axi_arvalid_i),
    .s_axi_arready_o (s_axi_arready_o),
    .s_axi_rid_o     (s_axi_rid_o),
    .s_axi_rdata_o   (s_axi_rdata_o),
    .s_axi_rresp_o   (s_axi_rresp_o),
    .s_axi_rlast_o   (s_axi_rlast_o),
    .s_axi_rvalid_o  (s_axi_rvalid_o),
    .s_axi_rready_i  (s_axi_rready_i),
    .ar_block_next_i (ar_block_next),
    .order_stamp_i   (order_stamp),
    .commit_seq_i    (commit_seq),
    .contain_i       (contain),
    .seq_hold_o      (seq_hold),
    .seq_hold_edge_o (seq_hold_edge),
    .rreq_valid_o    (rreq_valid),
    .rreq_ready_i    (rreq_ready),
    .rreq_o          (rreq),
    .rspa_valid_i    (rspa_valid),
    .rspa_i          (rspa),
    .dati_valid_i    (dati_valid),
    .dati_i          (dati),
    .reissue_valid_i (reissue_valid),
    .reissue_tag_i   (reissue_tag),
    .limit_valid_i   (limit_valid),
    .limit_tag_i     (limit_tag),
    .rbuf_we_o       (rbuf_we),
    .rbuf_waddr_o    (rbuf_waddr),
    .rbuf_wdata_o    (rbuf_wdata),
    .rbuf_re_o       (rbuf_re),
    .rbuf_raddr_o    (rbuf_raddr),
    .rbuf_rdata_i    (rbuf_rdata),
    .arq_we_o        (arq_we),
    .arq_waddr_o     (arq_waddr),
    .arq_wdata_o     (arq_wdata),
    .arq_re_o        (arq_re),
    .arq_raddr_o     (arq_raddr),
    .arq_rdata_i     (arq_rdata),
    .timeout_tick_i  (cfg.timeout_tick),
    .err_valid_o     (err_valid[ERR_SRC_READ]),
    .err_o           (err[ERR_SRC_READ]),
    .age_phase_o     (rd_age_phase),
    .idle_o          (read_idle)
  );

  // ==========================================================================
  // Fabric protocol engine
  // ==========================================================================

  agl_fab_engine #(
    .LINE_RECORDS(LINE_RECORDS),
    .RD_TRACKERS (RD_TRACKERS)
  ) u_fabric (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .node_id_i        (node_id_i),
    .retry_limit_i    (cfg.retry_limit),
    .fab_link_active_o(fab_link_active_o),
    .fab_link_active_i(fab_link_active_i),
    .fab_reqw_valid_o (fab_reqw_valid_o),
    .fab_reqw_o       (fab_reqw_o),
    .fab_reqw_crd_i   (fab_reqw_crd_i),
    .fab_reqr_valid_o (fab_reqr_valid_o),
    .fab_reqr_o       (fab_reqr_o),
    .fab_reqr_crd_i   (fab_reqr_crd_i),
    .fab_snp_valid_i  (fab_snp_valid_i),
    .fab_snp_i        (fab_snp_i),
    .fab_snp_crd_o    (fab_snp_crd_o),
    .fab_rsps_valid_o (fab_rsps_valid_o),
    .fab_rsps_o       (fab_rsps_o),
    .fab_rsps_crd_i   (fab_rsps_crd_i),
    .fab_rspa_valid_i (fab_rspa_valid_i),
    .fab_rspa_i       (fab_rspa_i),
    .fab_rspa_crd_o   (fab_rspa_crd_o),
    .fab_rspc_valid_i (fab_rspc_valid_i),
    .fab_rspc_i       (fab_rspc_i),
    .fab_rspc_crd_o   (fab_rspc_crd_o),
    .fab_dato_valid_o (fab_dato_valid_o),
    .fab_dato_o       (fab_dato_o),
    .fab_dato_crd_i   (fab_dato_crd_i),
    .fab_dati_valid_i (fab_dati_valid_i),
    .fab_dati_i       (fab_dati_i),
    .fab_dati_crd_o   (fab_dati_crd_o),
    .wreq_valid_i     (wreq_valid),
    .wreq_ready_o     (wreq_ready),
    .wreq_i           (wreq),
    .rreq_valid_i     (rreq_valid),
    .rreq_ready_o     (rreq_ready),
    .rreq_i           (rreq),
    .snp_rsp_valid_i  (snp_rsp_valid),
    .snp_rsp_ready_o  (snp_rsp_ready),
    .snp_rsp_i        (snp_rsp),
    .dato_credit_o    (dato_credit),
    .dato_reserve_i   (dato_reserve),
    .dato_valid_i     (dato_valid),
    .dato_i           (dato),
    .accept_age_i     (order_stamp.age),
    .wr_age_phase_i   (wr_age_phase),
    .rd_age_phase_i   (rd_age_phase),
    .snp_valid_o      (snp_valid),
    .snp_o            (snp),
    .rspa_valid_o     (rspa_valid),
    .rspa_o           (rspa),
    .rspc_valid_o     (rspc_valid),
    .rspc_o           (rspc),
    .dati_valid_o     (dati_valid),
    .dati_o           (dati),
    .reissue_valid_o  (reissue_valid),
    .reissue_tag_o    (reissue_tag),
    .limit_valid_o    (limit_valid),
    .limit_tag_o      (limit_tag),
    .age_hold_o       (age_hold),
    .age_hold_edge_o  (age_hold_edge),
    .link_up_o        (link_up),
    .idle_o           (fabric_idle)
  );

  // ==========================================================================
  // Partial-line merge engine
  // ==========================================================================

  if (MERGE_EN) begin : g_merge
    agl_merge #(
      .WR_TRACKERS(WR_TRACKERS)
    ) u_merge (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .gdata_valid_i  (dati_valid && (dati.op == DATI_GRANT_DATA) && gdata_live),
      .gdata_trk_i    (gdata_trk),
      .gdata_i        (dati.data),
      .gdata_poison_i (dati.poison),
      .abandon_valid_i(snp_drop),
      .abandon_trk_i  (snp_query_trk),
      .wmask_re_o     (mrg_wmask_re),
      .wmask_raddr_o  (mrg_wmask_raddr),
      .wmask_rdata_i  (wmask_rdata),
      .mwr_we_o       (mwr_we),
      .mwr_addr_o     (mwr_addr),
      .mwr_data_o     (mwr_data),
      .mwr_be_o       (mwr_be),
      .done_valid_o   (merge_done_valid),
      .done_o         (merge_done)
    );

    assign wmask_re    = mrg_wmask_re;
    assign wmask_raddr = mrg_wmask_raddr;
  end else begin : g_no_merge
    assign mrg_wmask_re     = 1'b0;
    assign mrg_wmask_raddr  = '0;
    assign mwr_we           = 1'b0;
    assign mwr_addr         = '0;
    assign mwr_data         = '0;
    assign mwr_be           = '0;
    assign merge_done_valid = 1'b0;
    assign merge_done       = '0;
    assign wmask_re         = ord_wmask_re;
    assign wmask_raddr      = ord_wmask_raddr;
  end

  // ==========================================================================
  // Data buffers
  // ==========================================================================

  agl_line_buffer #(
    .WR_TRACKERS(WR_TRACKERS),
    .RD_TRACKERS(RD_TRACKERS),
    .AR_QUEUE   (AR_QUEUE)
  ) u_buffer (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .wbuf_we_i    (wbuf_we),
    .wbuf_ready_o (wbuf_ready),
    .wbuf_waddr_i (wbuf_waddr),
    .wbuf_wdata_i (wbuf_wdata),
    .wbuf_wbe_i   (wbuf_wbe),
    .mwr_we_i     (mwr_we),
    .mwr_addr_i   (mwr_addr),
    .mwr_data_i   (mwr_data),
    .mwr_be_i     (mwr_be),
    .wbuf_re_i    (wbuf_re),
    .wbuf_raddr_i (wbuf_raddr),
    .wbuf_rdata_o (wbuf_rdata),
    .wmask_we_i   (line_fire),
    .wmask_waddr_i(line.trk),
    .wmask_wdata_i(line.mask),
    .wmask_re_i   (wmask_re),
    .wmask_raddr_i(wmask_raddr),
    .wmask_rdata_o(wmask_rdata),
    .rbuf_we_i    (rbuf_we),
    .rbuf_waddr_i (rbuf_waddr),
    .rbuf_wdata_i (rbuf_wdata),
    .rbuf_re_i    (rbuf_re),
    .rbuf_raddr_i (rbuf_raddr),
    .rbuf_rdata_o (rbuf_rdata),
    .arq_we_i     (arq_we),
    .arq_waddr_i  (arq_waddr),
    .arq_wdata_i  (arq_wdata),
    .arq_re_i     (arq_re),
    .arq_raddr_i  (arq_raddr),
    .arq_rdata_o  (arq_rdata)
  );

  // ==========================================================================
  // Control and status
  // ==========================================================================

  always_comb begin
    status               = '0;
    status.front_idle    = front_idle;
    status.order_idle    = order_idle;
    status.records_idle  = records_idle;
    status.read_idle     = read_idle;
    status.fabric_idle   = fabric_idle;
    status.link_up       = link_up;
    status.contain_open  = contain.open;
    status.contain_first = contain.first_seq;
    status.contain_last  = contain.last_seq;
  end

  agl_csr #(
    .WR_TRACKERS (WR_TRACKERS),
    .RD_TRACKERS (RD_TRACKERS),
    .LINE_RECORDS(LINE_RECORDS),
    .B_SLOTS     (B_SLOTS),
    .AR_QUEUE    (AR_QUEUE),
    .MERGE_EN    (MERGE_EN),
    .RELAXED_EN  (RELAXED_EN)
  ) u_csr (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .apb_pwdata_i (apb_pwdata_i),
    .apb_pstrb_i  (apb_pstrb_i),
    .apb_pprot_i  (apb_pprot_i),
    .apb_pready_o (apb_pready_o),
    .apb_prdata_o (apb_prdata_o),
    .apb_pslverr_o(apb_pslverr_o),
    .quiesce_req_i(quiesce_req_i),
    .quiesce_ack_o(quiesce_ack_o),
    .irq_o        (irq_o),
    .status_i     (status),
    .err_valid_i  (err_valid),
    .err_i        (err),
    .cfg_o        (cfg)
  );

  // ==========================================================================
  // Parameter checks
  // ==========================================================================

  if (WR_TRACKERS > MAX_WR_TRACKERS || (WR_TRACKERS & (WR_TRACKERS - 1)) != 0) begin : g_bad_wr
    $error("WR_TRACKERS must be a power of two up to %0d", MAX_WR_TRACKERS);
  end
  if (RD_TRACKERS > MAX_RD_TRACKERS || (RD_TRACKERS & (RD_TRACKERS - 1)) != 0) begin : g_bad_rd
    $error("RD_TRACKERS must be a power of two up to %0d", MAX_RD_TRACKERS);
  end
  if (LINE_RECORDS > MAX_LINE_RECORDS || LINE_RECORDS < 2 * WR_TRACKERS) begin : g_bad_rec
    $error("LINE_RECORDS must lie between 2*WR_TRACKERS and %0d", MAX_LINE_RECORDS);
  end
  if (B_SLOTS > MAX_B_SLOTS || AR_QUEUE > MAX_AR_QUEUE) begin : g_bad_size
    $error("B_SLOTS or AR_QUEUE above the field widths");
  end

  `AGL_ASSERT(a_line_has_pools, line_fire |-> !$isunknown(line.trk), clk_i, rst_n)

  // ==========================================================================
  // Head protection
  // ==========================================================================
  // A snoop decision on a record that holds its grant, whose tracker is the
  // uncontained strict head of the ordering engine, forces the commit and
  // never answers CANCELLED, also while the merge of its GRANT_DATA is in
  // progress. The head is read from the ordering engine and the decision
  // from the snoop unit by hierarchical reference, so neither unit needs a
  // port for this check. A granted relaxed line that has not failed is
  // eligible in the same way.

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT
  wr_trk_t head_trk;
  logic    head_merging;
  logic    head_snooped;
  logic    relaxed_merging;
  logic    relaxed_snooped;
  logic    snoop_cancelled;

  assign head_trk = wr_trk_t'(u_order.head_idx);
  assign head_merging = u_order.merging_q[u_order.head_idx] ||
      (grant_valid && (grant.trk == head_trk) && grant.merging);
  assign head_snooped = snp_query_valid && (snp_query_trk == head_trk) &&
      u_snoop.s2_owner && (u_snoop.s2_state == agl_snoop_pkg::REC_GRANTED) &&
      u_order.head_valid && u_order.head_strict && !u_order.head_contained &&
      !u_order.failed_q[u_order.head_idx];
  assign relaxed_merging = u_order.merging_q[u_order.query_idx] ||
      (grant_valid && (grant.trk == snp_query_trk) && grant.merging);
  assign relaxed_snooped = snp_query_valid &&
      u_snoop.s2_owner && (u_snoop.s2_state == agl_snoop_pkg::REC_GRANTED) &&
      !u_order.strict_q[u_order.query_idx] && !u_order.failed_q[u_order.query_idx];
  assign snoop_cancelled = u_snoop.u_decide.answer_now &&
      (u_snoop.u_decide.answer_status == SNP_RSP_CANCELLED);

  `AGL_ASSERT(a_head_snoop_not_cancelled, head_snooped |-> !snoop_cancelled, clk_i, rst_n)
  `AGL_ASSERT(a_head_snoop_forced, head_snooped |-> (snp_force || snp_query_busy), clk_i, rst_n)
  `AGL_COVER(c_head_snoop_query_grant, head_snooped && snp_query_grant, clk_i, rst_n)
  `AGL_COVER(c_head_snoop_merging, head_snooped && head_merging, clk_i, rst_n)
  `AGL_ASSERT(a_relaxed_snoop_not_cancelled, relaxed_snooped |-> !snoop_cancelled, clk_i, rst_n)
  `AGL_ASSERT(a_relaxed_snoop_forced, relaxed_snooped |-> (snp_force || snp_query_busy), clk_i,
              rst_n)
  `AGL_COVER(c_relaxed_snoop_merging, relaxed_snooped && relaxed_merging, clk_i, rst_n)
`endif
`endif

  // ==========================================================================
  // Snoop answer bound
  // ==========================================================================
  // Checked at the fabric ports. A snoop is exempt only if the bridge's
  // credit counter of RSP.S or DAT.O was zero at the start of one of the
  // first 16 cycles from its SNP_INV, before its SNP_RSP. Answers leave in
  // arrival order, so a ring in that order names the snoop being answered.

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT
  localparam int unsigned SNOOP_BOUND = 16;
  localparam int unsigned SNOOP_RING_BITS = $clog2(RX_CREDITS) + 1;
  localparam int unsigned SNOOP_RING = 2 ** SNOOP_RING_BITS;

  typedef logic [SNOOP_RING_BITS-1:0] snoop_ring_t;

  logic        [31:0] port_cycle_q;
  logic        [31:0] snoop_arrival_q[SNOOP_RING];
  snp_tag_t           snoop_stag_q   [SNOOP_RING];
  logic               snoop_starved_q[SNOOP_RING];
  snoop_ring_t        snoop_in_q;
  snoop_ring_t        snoop_out_q;
  snoop_ring_t        snoop_held;
  logic               credit_starved;
  logic               answer_exempt;
  logic        [31:0] answer_wait;

  assign credit_starved = !snp_rsp_ready || !dato_credit;
  assign snoop_held     = snoop_in_q - snoop_out_q;
  assign answer_exempt  = snoop_starved_q[snoop_out_q];
  assign answer_wait    = port_cycle_q - snoop_arrival_q[snoop_out_q];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      port_cycle_q <= '0;
      snoop_in_q   <= '0;
      snoop_out_q  <= '0;
      for (int unsigned e = 0; e < SNOOP_RING; e++) begin
        snoop_starved_q[e] <= 1'b0;
      end
    end else begin
      port_cycle_q <= port_cycle_q + 1'b1;
      for (int unsigned e = 0; e < SNOOP_RING; e++) begin
        if (credit_starved && ((port_cycle_q - snoop_arrival_q[e]) < SNOOP_BOUND)) begin
          snoop_starved_q[e] <= 1'b1;
        end
      end
      if (fab_snp_valid_i) begin
        snoop_arrival_q[snoop_in_q] <= port_cycle_q;
        snoop_stag_q[snoop_in_q]    <= fab_snp_i.stag;
        snoop_starved_q[snoop_in_q] <= credit_starved;
        snoop_in_q                  <= snoop_in_q + 1'b1;
      end
      if (fab_rsps_valid_o) begin
        snoop_out_q <= snoop_out_q + 1'b1;
      end
    end
  end

  `AGL_ASSERT(a_snoop_port_held,
              (32'(snoop_held) + 32'(fab_snp_valid_i)) <= RX_CREDITS, clk_i, rst_n)
  `AGL_ASSERT(a_snoop_port_order,
              fab_rsps_valid_o |-> (snoop_held != '0) && (fab_rsps_o.stag == snoop_stag_q[snoop_out_q]),
              clk_i, rst_n)
  `AGL_ASSERT(a_snoop_port_bound,
              fab_rsps_valid_o && !answer_exempt |-> (answer_wait <= SNOOP_BOUND), clk_i, rst_n)
`endif
`endif

  // ==========================================================================
  // Quiesce
  // ==========================================================================
  // The drain check reads the unit state directly, because the read engine
  // and the snoop unit register their idle outputs.

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT
  logic aw_handshake;
  logic ar_handshake;
  logic inputs_empty;
  logic read_drained;
  logic snoop_drained;
  logic drained;

  assign aw_handshake  = s_axi_awvalid_i && s_axi_awready_o;
  assign ar_handshake  = s_axi_arvalid_i && s_axi_arready_o;
  assign inputs_empty  = !u_front.aw_valid && !u_front.w_valid && (u_front.w_owed_q == '0) &&
      (u_front.owed_keep_add_q == '0) && !u_read.u_arq.in_valid;
  assign read_drained  = u_read.arq_empty && !u_read.split_valid && !u_read.track_busy &&
      u_read.rob_idle;
  assign snoop_drained = u_snoop.pool_full && !(|u_snoop.release_q) &&
      (u_snoop.snp_count_q == '0) && !u_snoop.push_valid_q;
  assign drained       = inputs_empty && front_idle && order_idle && read_drained &&
      snoop_drained && fabric_idle;

  `AGL_ASSERT(a_quiesce_last_accept, cfg.quiesce_next |=> !aw_handshake && !ar_handshake, clk_i,
              rst_n)
  `AGL_ASSERT(a_quiesce_ack_ports_closed, quiesce_ack_o |-> !s_axi_awready_o && !s_axi_arready_o,
              clk_i, rst_n)
  `AGL_ASSERT(a_quiesce_ack_drained, $rose(quiesce_ack_o) |-> $past(drained), clk_i, rst_n)
  `AGL_ASSERT(a_quiesce_ack_inputs_empty, quiesce_ack_o |-> inputs_empty, clk_i, rst_n)
  `AGL_ASSERT(a_quiesce_ack_writes_reads_idle,
              quiesce_ack_o |-> front_idle && order_idle && read_drained && u_snoop.pool_full,
              clk_i, rst_n)
  `AGL_ASSERT(a_quiesce_ack_no_requests,
              quiesce_ack_o |-> !fab_reqw_valid_o && !fab_reqr_valid_o && !fab_dato_valid_o,
              clk_i, rst_n)
  `AGL_ASSERT(a_quiesce_ack_released,
              quiesce_ack_o && fab_rsps_valid_o |-> (fab_rsps_o.status == SNP_RSP_RELEASED), clk_i,
              rst_n)
  `AGL_COVER(c_quiesce_meets_aw, cfg.quiesce_next && !u_csr.quiesce_q && aw_handshake, clk_i,
             rst_n)
  `AGL_COVER(c_quiesce_meets_ar, cfg.quiesce_next && !u_csr.quiesce_q && ar_handshake, clk_i,
             rst_n)
  // Age quarters, checked from the full ages of the records, trackers and
  // read stages rather than from the phase vectors. An AW that opens a
  // quarter must find no pending request of the quarter two back. Writes
  // not yet in a line record are left out, because at most a few AWs wait
  // for their beats.
  localparam int unsigned QUARTER_BIT = AGE_WIDTH - 2;

  typedef logic [1:0] quarter_t;

  age_t     ar_ages_q   [$];
  age_t     beat_ages_q [$];
  logic     quarter_open;
  quarter_t stale_quarter;
  logic     stale_found_q;

  assign quarter_open  = aw_handshake && (order_stamp.age[QUARTER_BIT-1:0] == '0);
  assign stale_quarter = order_stamp.age[AGE_WIDTH-1:QUARTER_BIT] - quarter_t'(2);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ar_ages_q.delete();
      beat_ages_q.delete();
      stale_found_q <= 1'b0;
    end else begin
      logic found;

      found = 1'b0;
      if (quarter_open) begin
        for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
          quarter_t quarter;
          quarter = u_snoop.age_q[r][AGE_WIDTH-1:QUARTER_BIT];
          found |= u_snoop.live_vec[r] && (quarter == stale_quarter);
        end
        for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
          quarter_t quarter;
          quarter = u_read.u_track.age_q[t][AGE_WIDTH-1:QUARTER_BIT];
          found |= (u_read.u_track.listed_q[t] || u_read.u_track.waiting_q[t]) &&
              (quarter == stale_quarter);
        end
        found |= u_read.split_valid &&
            (u_read.burst_age_q[AGE_WIDTH-1:QUARTER_BIT] == stale_quarter);
        foreach (ar_ages_q[k]) begin
          found |= (ar_ages_q[k][AGE_WIDTH-1:QUARTER_BIT] == stale_quarter);
        end
        foreach (beat_ages_q[k]) begin
          found |= (beat_ages_q[k][AGE_WIDTH-1:QUARTER_BIT] == stale_quarter);
        end
      end
      stale_found_q <= found;

      // Reads from the AR handshake to the gate, beats from issue to R
      if (u_read.gate_valid && u_read.gate_ready) begin
        void'(ar_ages_q.pop_front());
      end
      if (ar_handshake) begin
        ar_ages_q.push_back(order_stamp.age);
      end
      if (s_axi_rvalid_o && s_axi_rready_i) begin
        void'(beat_ages_q.pop_front());
      end
      if (u_read.u_rob.issue) begin
        beat_ages_q.push_back(u_read.u_track.age_q[u_read.u_rob.cur_q]);
      end
    end
  end

  `AGL_ASSERT(a_quarter_open_clean, !stale_found_q, clk_i, rst_n)
  `AGL_ASSERT(a_age_hold_blocks, age_hold |=> !s_axi_awready_o, clk_i, rst_n)
  `AGL_COVER(c_quarter_open_with_pending, quarter_open && (|(wr_age_phase | rd_age_phase)), clk_i,
             rst_n)

  `AGL_COVER(c_quiesce_waits_for_inputs, u_csr.quiesce_held_q && !inputs_empty, clk_i, rst_n)
  `AGL_COVER(c_quiesce_ack_with_snoop, quiesce_ack_o && fab_rsps_valid_o, clk_i, rst_n)
`endif
`endif

endmodule
