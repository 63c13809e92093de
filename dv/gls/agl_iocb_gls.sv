// ============================================================================
// agl_iocb_gls.sv : sized shell around the synthesized netlist
// ============================================================================

// The netlist has no parameters, so this shell takes the top's parameters
// and ports and stops the simulation when the testbench asks for sizes that
// were not synthesized. run_gls.sh renames the netlist's module to
// agl_iocb_netlist and defines the synthesized sizes.

module agl_iocb
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
#(
  parameter int unsigned WR_TRACKERS  = `AGL_NETLIST_WR_TRACKERS,
  parameter int unsigned RD_TRACKERS  = `AGL_NETLIST_RD_TRACKERS,
  parameter int unsigned LINE_RECORDS = `AGL_NETLIST_LINE_RECORDS,
  parameter int unsigned B_SLOTS      = `AGL_NETLIST_B_SLOTS,
  parameter int unsigned AR_QUEUE     = `AGL_NETLIST_AR_QUEUE,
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
  // Synthesized sizes
  // ==========================================================================

  localparam int unsigned NETLIST_WR_TRACKERS  = `AGL_NETLIST_WR_TRACKERS;
  localparam int unsigned NETLIST_RD_TRACKERS  = `AGL_NETLIST_RD_TRACKERS;
  localparam int unsigned NETLIST_LINE_RECORDS = `AGL_NETLIST_LINE_RECORDS;
  localparam int unsigned NETLIST_B_SLOTS      = `AGL_NETLIST_B_SLOTS;
  localparam int unsigned NETLIST_AR_QUEUE     = `AGL_NETLIST_AR_QUEUE;

  initial begin
    if (WR_TRACKERS != NETLIST_WR_TRACKERS || RD_TRACKERS != NETLIST_RD_TRACKERS ||
        LINE_RECORDS != NETLIST_LINE_RECORDS || B_SLOTS != NETLIST_B_SLOTS ||
        AR_QUEUE != NETLIST_AR_QUEUE || MERGE_EN != 1'b1 || RELAXED_EN != 1'b1) begin
      $fatal(1, "agl_iocb_gls: sizes differ from the synthesized netlist");
    end
  end

  // ==========================================================================
  // Netlist
  // ==========================================================================

  agl_iocb_netlist u_netlist (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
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
    .s_axi_arid_i     (s_axi_arid_i),
    .s_axi_araddr_i   (s_axi_araddr_i),
    .s_axi_arlen_i    (s_axi_arlen_i),
    .s_axi_arsize_i   (s_axi_arsize_i),
    .s_axi_arburst_i  (s_axi_arburst_i),
    .s_axi_arlock_i   (s_axi_arlock_i),
    .s_axi_arcache_i  (s_axi_arcache_i),
    .s_axi_arprot_i   (s_axi_arprot_i),
    .s_axi_arqos_i    (s_axi_arqos_i),
    .s_axi_arregion_i (s_axi_arregion_i),
    .s_axi_arvalid_i  (s_axi_arvalid_i),
    .s_axi_arready_o  (s_axi_arready_o),
    .s_axi_rid_o      (s_axi_rid_o),
    .s_axi_rdata_o    (s_axi_rdata_o),
    .s_axi_rresp_o    (s_axi_rresp_o),
    .s_axi_rlast_o    (s_axi_rlast_o),
    .s_axi_rvalid_o   (s_axi_rvalid_o),
    .s_axi_rready_i   (s_axi_rready_i),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .apb_pprot_i      (apb_pprot_i),
    .apb_pready_o     (apb_pready_o),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .quiesce_req_i    (quiesce_req_i),
    .quiesce_ack_o    (quiesce_ack_o),
    .irq_o            (irq_o),
    .node_id_i        (node_id_i),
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
    .fab_dati_crd_o   (fab_dati_crd_o)
  );

endmodule
