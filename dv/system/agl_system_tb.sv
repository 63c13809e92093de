// ============================================================================
// agl_system_tb.sv : IOMMU in front of the bridge, cocotb wrapper
// ============================================================================

`include "agl_assert.svh"

module agl_system_tb
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
  // IOMMU sizes
  parameter int unsigned TXQ_DEPTH       = 16,
  parameter int unsigned TLB_ENTRIES     = 64,
  parameter int unsigned WALKS           = 8,
  parameter int unsigned CTX_ENTRIES     = 16,
  parameter int unsigned S1W_ENTRIES     = 16,
  parameter int unsigned S2_ENTRIES      = 32,
  parameter int unsigned LOCAL_RSP       = 8,
  parameter int unsigned OUTSTANDING     = 256,
  parameter int unsigned FAULT_DEPTH     = 16,
  parameter int unsigned CONTAIN_ENTRIES = 8,

  // Bridge sizes and options
  parameter int unsigned WR_TRACKERS     = 128,
  parameter int unsigned RD_TRACKERS     = 128,
  parameter int unsigned LINE_RECORDS    = 256,
  parameter int unsigned B_SLOTS         = 256,
  parameter int unsigned AR_QUEUE        = 128,
  parameter bit          MERGE_EN        = 1'b1,
  parameter bit          RELAXED_EN      = 1'b1
) (
  input  logic                                      clk,
  input  logic                                      rst_n,

  // Upstream write address
  input  logic [ID_WIDTH-1:0]                       s_axi_awid,
  input  logic [agl_mmu_pkg::IOVA_WIDTH-1:0]        s_axi_awaddr,
  input  logic [7:0]                                s_axi_awlen,
  input  logic [2:0]                                s_axi_awsize,
  input  logic [1:0]                                s_axi_awburst,
  input  logic                                      s_axi_awlock,
  input  logic [3:0]                                s_axi_awcache,
  input  logic [2:0]                                s_axi_awprot,
  input  logic [3:0]                                s_axi_awqos,
  input  logic [3:0]                                s_axi_awregion,
  input  logic [agl_mmu_pkg::DEVICE_WIDTH:0]        s_axi_awuser,
  input  logic                                      s_axi_awvalid,
  output logic                                      s_axi_awready,

  // Upstream write data
  input  logic [DATA_WIDTH-1:0]                     s_axi_wdata,
  input  logic [STRB_WIDTH-1:0]                     s_axi_wstrb,
  input  logic                                      s_axi_wlast,
  input  logic                                      s_axi_wvalid,
  output logic                                      s_axi_wready,

  // Upstream write response
  output logic [ID_WIDTH-1:0]                       s_axi_bid,
  output logic [1:0]                                s_axi_bresp,
  output logic                                      s_axi_bvalid,
  input  logic                                      s_axi_bready,

  // Upstream read address
  input  logic [ID_WIDTH-1:0]                       s_axi_arid,
  input  logic [agl_mmu_pkg::IOVA_WIDTH-1:0]        s_axi_araddr,
  input  logic [7:0]                                s_axi_arlen,
  input  logic [2:0]                                s_axi_arsize,
  input  logic [1:0]                                s_axi_arburst,
  input  logic                                      s_axi_arlock,
  input  logic [3:0]                                s_axi_arcache,
  input  logic [2:0]                                s_axi_arprot,
  input  logic [3:0]                                s_axi_arqos,
  input  logic [3:0]                                s_axi_arregion,
  input  logic [agl_mmu_pkg::DEVICE_WIDTH-1:0]      s_axi_aruser,
  input  logic                                      s_axi_arvalid,
  output logic                                      s_axi_arready,

  // Upstream read data
  output logic [ID_WIDTH-1:0]                       s_axi_rid,
  output logic [DATA_WIDTH-1:0]                     s_axi_rdata,
  output logic [1:0]                                s_axi_rresp,
  output logic                                      s_axi_rlast,
  output logic                                      s_axi_rvalid,
  input  logic                                      s_axi_rready,

  // IOMMU to bridge link, observed only
  output logic [ID_WIDTH-1:0]                       m_axi_awid,
  output logic [ADDR_WIDTH-1:0]                     m_axi_awaddr,
  output logic [7:0]                                m_axi_awlen,
  output logic [2:0]                                m_axi_awsize,
  output logic [1:0]                                m_axi_awburst,
  output logic                                      m_axi_awlock,
  output logic [3:0]                                m_axi_awcache,
  output logic [2:0]                                m_axi_awprot,
  output logic [3:0]                                m_axi_awqos,
  output logic [3:0]                                m_axi_awregion,
  output logic                                      m_axi_awuser,
  output logic                                      m_axi_awvalid,
  output logic                                      m_axi_awready,
  output logic [DATA_WIDTH-1:0]                     m_axi_wdata,
  output logic [STRB_WIDTH-1:0]                     m_axi_wstrb,
  output logic                                      m_axi_wlast,
  output logic                                      m_axi_wvalid,
  output logic                                      m_axi_wready,
  output logic [ID_WIDTH-1:0]                       m_axi_bid,
  output logic [1:0]                                m_axi_bresp,
  output logic                                      m_axi_bvalid,
  output logic                                      m_axi_bready,
  output logic [ID_WIDTH-1:0]                       m_axi_arid,
  output logic [ADDR_WIDTH-1:0]                     m_axi_araddr,
  output logic [7:0]                                m_axi_arlen,
  output logic [2:0]                                m_axi_arsize,
  output logic [1:0]                                m_axi_arburst,
  output logic                                      m_axi_arlock,
  output logic [3:0]                                m_axi_arcache,
  output logic [2:0]                                m_axi_arprot,
  output logic [3:0]                                m_axi_arqos,
  output logic [3:0]                                m_axi_arregion,
  output logic                                      m_axi_arvalid,
  output logic                                      m_axi_arready,
  output logic [ID_WIDTH-1:0]                       m_axi_rid,
  output logic [DATA_WIDTH-1:0]                     m_axi_rdata,
  output logic [1:0]                                m_axi_rresp,
  output logic                                      m_axi_rlast,
  output logic                                      m_axi_rvalid,
  output logic                                      m_axi_rready,

  // Walk port read address
  output logic [agl_mmu_pkg::WALK_ID_WIDTH-1:0]     w_axi_arid,
  output logic [agl_mmu_pkg::PA_WIDTH-1:0]          w_axi_araddr,
  output logic [7:0]                                w_axi_arlen,
  output logic [2:0]                                w_axi_arsize,
  output logic [1:0]                                w_axi_arburst,
  output logic                                      w_axi_arlock,
  output logic [3:0]                                w_axi_arcache,
  output logic [2:0]                                w_axi_arprot,
  output logic [3:0]                                w_axi_arqos,
  output logic [3:0]                                w_axi_arregion,
  output logic                                      w_axi_arvalid,
  input  logic                                      w_axi_arready,

  // Walk port read data
  input  logic [agl_mmu_pkg::WALK_ID_WIDTH-1:0]     w_axi_rid,
  input  logic [DATA_WIDTH-1:0]                     w_axi_rdata,
  input  logic [1:0]                                w_axi_rresp,
  input  logic                                      w_axi_rlast,
  input  logic                                      w_axi_rvalid,
  output logic                                      w_axi_rready,

  // IOMMU registers
  input  logic                                      mmu_apb_psel,
  input  logic                                      mmu_apb_penable,
  input  logic                                      mmu_apb_pwrite,
  input  logic [agl_mmu_csr_pkg::APB_ADDR_WIDTH-1:0] mmu_apb_paddr,
  input  logic [agl_mmu_csr_pkg::APB_DATA_WIDTH-1:0] mmu_apb_pwdata,
  input  logic [3:0]                                mmu_apb_pstrb,
  input  logic [2:0]                                mmu_apb_pprot,
  output logic                                      mmu_apb_pready,
  output logic [agl_mmu_csr_pkg::APB_DATA_WIDTH-1:0] mmu_apb_prdata,
  output logic                                      mmu_apb_pslverr,
  output logic                                      mmu_irq,

  // Bridge registers and sideband
  input  logic                                      iocb_apb_psel,
  input  logic                                      iocb_apb_penable,
  input  logic                                      iocb_apb_pwrite,
  input  logic [agl_csr_pkg::APB_ADDR_WIDTH-1:0]    iocb_apb_paddr,
  input  logic [agl_csr_pkg::APB_DATA_WIDTH-1:0]    iocb_apb_pwdata,
  input  logic [3:0]                                iocb_apb_pstrb,
  input  logic [2:0]                                iocb_apb_pprot,
  output logic                                      iocb_apb_pready,
  output logic [agl_csr_pkg::APB_DATA_WIDTH-1:0]    iocb_apb_prdata,
  output logic                                      iocb_apb_pslverr,
  input  logic                                      quiesce_req,
  output logic                                      quiesce_ack,
  output logic                                      iocb_irq,
  input  logic [NODE_WIDTH-1:0]                     node_id,

  // Handshake summaries for the per-cycle monitor
  output logic [12:0]                               fire,
  output logic [3:0]                                bridge_crd,
  output logic [3:0]                                bridge_valid,

  // Link state
  output logic                                      bridge_link_active,
  input  logic                                      home_link_active,

  // REQ.W
  output logic                                      reqw_valid,
  output logic [2:0]                                reqw_op,
  output logic                                      reqw_credited,
  output logic [NODE_WIDTH-1:0]                     reqw_src,
  output logic [TAG_WIDTH-1:0]                      reqw_tag,
  output logic [LINE_ADDR_WIDTH-1:0]                reqw_addr,
  input  logic                                      reqw_crd,

  // REQ.R
  output logic                                      reqr_valid,
  output logic [2:0]                                reqr_op,
  output logic                                      reqr_credited,
  output logic [NODE_WIDTH-1:0]                     reqr_src,
  output logic [TAG_WIDTH-1:0]                      reqr_tag,
  output logic [LINE_ADDR_WIDTH-1:0]                reqr_addr,
  input  logic                                      reqr_crd,

  // SNP
  input  logic                                      snp_valid,
  input  logic [SNP_TAG_WIDTH-1:0]                  snp_stag,
  input  logic [LINE_ADDR_WIDTH-1:0]                snp_addr,
  output logic                                      snp_crd,

  // RSP.S
  output logic                                      rsps_valid,
  output logic                                      rsps_status,
  output logic [NODE_WIDTH-1:0]                     rsps_src,
  output logic [SNP_TAG_WIDTH-1:0]                  rsps_stag,
  input  logic                                      rsps_crd,

  // RSP.A
  input  logic                                      rspa_valid,
  input  logic [1:0]                                rspa_op,
  input  logic [TAG_WIDTH-1:0]                      rspa_tag,
  output logic                                      rspa_crd,

  // RSP.C
  input  logic                                      rspc_valid,
  input  logic                                      rspc_status,
  input  logic [TAG_WIDTH-1:0]                      rspc_tag,
  output logic                                      rspc_crd,

  // DAT.O
  output logic                                      dato_valid,
  output logic [NODE_WIDTH-1:0]                     dato_src,
  output logic [TAG_WIDTH-1:0]                      dato_tag,
  output logic [LINE_ADDR_WIDTH-1:0]                dato_addr,
  output logic                                      dato_poison,
  output logic [STRB_WIDTH-1:0]                     dato_mask,
  output logic [DATA_WIDTH-1:0]                     dato_data,
  input  logic                                      dato_crd,

  // DAT.I
  input  logic                                      dati_valid,
  input  logic                                      dati_op,
  input  logic [TAG_WIDTH-1:0]                      dati_tag,
  input  logic                                      dati_poison,
  input  logic [DATA_WIDTH-1:0]                     dati_data,
  output logic                                      dati_crd
);

  // ==========================================================================
  // Link widths
  // ==========================================================================
  // The IOMMU's downstream port must match the bridge's slave port exactly

  if (agl_mmu_pkg::PA_WIDTH != ADDR_WIDTH || agl_mmu_pkg::ID_WIDTH != ID_WIDTH
      || agl_mmu_pkg::DATA_WIDTH != DATA_WIDTH || agl_mmu_pkg::LEN_WIDTH != 8) begin : g_link_mismatch
    $error("IOMMU downstream port and bridge slave port differ in width");
  end

  // ==========================================================================
  // Lane payloads
  // ==========================================================================

  req_msg_t     reqw_msg;
  req_msg_t     reqr_msg;
  snp_msg_t     snp_msg;
  snp_rsp_msg_t rsps_msg;
  rspa_msg_t    rspa_msg;
  rspc_msg_t    rspc_msg;
  dato_msg_t    dato_msg;
  dati_msg_t    dati_msg;

  assign reqw_op         = reqw_msg.op;
  assign reqw_credited   = reqw_msg.credited;
  assign reqw_src        = reqw_msg.src;
  assign reqw_tag        = reqw_msg.tag;
  assign reqw_addr       = reqw_msg.addr;

  assign reqr_op         = reqr_msg.op;
  assign reqr_credited   = reqr_msg.credited;
  assign reqr_src        = reqr_msg.src;
  assign reqr_tag        = reqr_msg.tag;
  assign reqr_addr       = reqr_msg.addr;

  assign snp_msg.stag    = snp_stag;
  assign snp_msg.addr    = snp_addr;

  assign rsps_status     = rsps_msg.status;
  assign rsps_src        = rsps_msg.src;
  assign rsps_stag       = rsps_msg.stag;

  assign rspa_msg.op     = rspa_op_e'(rspa_op);
  assign rspa_msg.tag    = rspa_tag;

  assign rspc_msg.status = comp_status_e'(rspc_status);
  assign rspc_msg.tag    = rspc_tag;

  assign dato_src        = dato_msg.src;
  assign dato_tag        = dato_msg.tag;
  assign dato_addr       = dato_msg.addr;
  assign dato_poison     = dato_msg.poison;
  assign dato_mask       = dato_msg.mask;
  assign dato_data       = dato_msg.data;

  assign dati_msg.op     = dati_op_e'(dati_op);
  assign dati_msg.tag    = dati_tag;
  assign dati_msg.poison = dati_poison;
  assign dati_msg.data   = dati_data;

  // ==========================================================================
  // Handshake summaries
  // ==========================================================================
  // One read per cycle from Python instead of one per channel. The bit order
  // is that of the IOMMU testbench, so its port models step on it unchanged.

  assign fire = {mmu_apb_psel & mmu_apb_penable & mmu_apb_pready,
                 w_axi_rvalid & w_axi_rready,
                 w_axi_arvalid & w_axi_arready,
                 m_axi_rvalid & m_axi_rready,
                 m_axi_arvalid & m_axi_arready,
                 m_axi_bvalid & m_axi_bready,
                 m_axi_wvalid & m_axi_wready,
                 m_axi_awvalid & m_axi_awready,
                 s_axi_rvalid & s_axi_rready,
                 s_axi_arvalid & s_axi_arready,
                 s_axi_bvalid & s_axi_bready,
                 s_axi_wvalid & s_axi_wready,
                 s_axi_awvalid & s_axi_awready};

  assign bridge_crd   = {dati_crd, rspc_crd, rspa_crd, snp_crd};
  assign bridge_valid = {dato_valid, rsps_valid, reqr_valid, reqw_valid};

  // ==========================================================================
  // Link handshakes
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_link_aw,
                        m_axi_awvalid,
                        m_axi_awready,
                        {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awuser},
                        clk,
                        rst_n)
  `AGL_ASSERT_HANDSHAKE(a_link_w,
                        m_axi_wvalid,
                        m_axi_wready,
                        {m_axi_wdata, m_axi_wstrb, m_axi_wlast},
                        clk,
                        rst_n)
  `AGL_ASSERT_HANDSHAKE(a_link_b,
                        m_axi_bvalid,
                        m_axi_bready,
                        {m_axi_bid, m_axi_bresp},
                        clk,
                        rst_n)
  `AGL_ASSERT_HANDSHAKE(a_link_ar,
                        m_axi_arvalid,
                        m_axi_arready,
                        {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst},
                        clk,
                        rst_n)
  `AGL_ASSERT_HANDSHAKE(a_link_r,
                        m_axi_rvalid,
                        m_axi_rready,
                        {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast},
                        clk,
                        rst_n)

  // ==========================================================================
  // IOMMU
  // ==========================================================================

  agl_iommu #(
    .TXQ_DEPTH       (TXQ_DEPTH),
    .TLB_ENTRIES     (TLB_ENTRIES),
    .WALKS           (WALKS),
    .CTX_ENTRIES     (CTX_ENTRIES),
    .S1W_ENTRIES     (S1W_ENTRIES),
    .S2_ENTRIES      (S2_ENTRIES),
    .LOCAL_RSP       (LOCAL_RSP),
    .OUTSTANDING     (OUTSTANDING),
    .FAULT_DEPTH     (FAULT_DEPTH),
    .CONTAIN_ENTRIES (CONTAIN_ENTRIES)
  ) u_iommu (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axi_awid_i     (s_axi_awid),
    .s_axi_awaddr_i   (s_axi_awaddr),
    .s_axi_awlen_i    (s_axi_awlen),
    .s_axi_awsize_i   (s_axi_awsize),
    .s_axi_awburst_i  (s_axi_awburst),
    .s_axi_awlock_i   (s_axi_awlock),
    .s_axi_awcache_i  (s_axi_awcache),
    .s_axi_awprot_i   (s_axi_awprot),
    .s_axi_awqos_i    (s_axi_awqos),
    .s_axi_awregion_i (s_axi_awregion),
    .s_axi_awuser_i   (s_axi_awuser),
    .s_axi_awvalid_i  (s_axi_awvalid),
    .s_axi_awready_o  (s_axi_awready),
    .s_axi_wdata_i    (s_axi_wdata),
    .s_axi_wstrb_i    (s_axi_wstrb),
    .s_axi_wlast_i    (s_axi_wlast),
    .s_axi_wvalid_i   (s_axi_wvalid),
    .s_axi_wready_o   (s_axi_wready),
    .s_axi_bid_o      (s_axi_bid),
    .s_axi_bresp_o    (s_axi_bresp),
    .s_axi_bvalid_o   (s_axi_bvalid),
    .s_axi_bready_i   (s_axi_bready),
    .s_axi_arid_i     (s_axi_arid),
    .s_axi_araddr_i   (s_axi_araddr),
    .s_axi_arlen_i    (s_axi_arlen),
    .s_axi_arsize_i   (s_axi_arsize),
    .s_axi_arburst_i  (s_axi_arburst),
    .s_axi_arlock_i   (s_axi_arlock),
    .s_axi_arcache_i  (s_axi_arcache),
    .s_axi_arprot_i   (s_axi_arprot),
    .s_axi_arqos_i    (s_axi_arqos),
    .s_axi_arregion_i (s_axi_arregion),
    .s_axi_aruser_i   (s_axi_aruser),
    .s_axi_arvalid_i  (s_axi_arvalid),
    .s_axi_arready_o  (s_axi_arready),
    .s_axi_rid_o      (s_axi_rid),
    .s_axi_rdata_o    (s_axi_rdata),
    .s_axi_rresp_o    (s_axi_rresp),
    .s_axi_rlast_o    (s_axi_rlast),
    .s_axi_rvalid_o   (s_axi_rvalid),
    .s_axi_rready_i   (s_axi_rready),
    .m_axi_awid_o     (m_axi_awid),
    .m_axi_awaddr_o   (m_axi_awaddr),
    .m_axi_awlen_o    (m_axi_awlen),
    .m_axi_awsize_o   (m_axi_awsize),
    .m_axi_awburst_o  (m_axi_awburst),
    .m_axi_awlock_o   (m_axi_awlock),
    .m_axi_awcache_o  (m_axi_awcache),
    .m_axi_awprot_o   (m_axi_awprot),
    .m_axi_awqos_o    (m_axi_awqos),
    .m_axi_awregion_o (m_axi_awregion),
    .m_axi_awuser_o   (m_axi_awuser),
    .m_axi_awvalid_o  (m_axi_awvalid),
    .m_axi_awready_i  (m_axi_awready),
    .m_axi_wdata_o    (m_axi_wdata),
    .m_axi_wstrb_o    (m_axi_wstrb),
    .m_axi_wlast_o    (m_axi_wlast),
    .m_axi_wvalid_o   (m_axi_wvalid),
    .m_axi_wready_i   (m_axi_wready),
    .m_axi_bid_i      (m_axi_bid),
    .m_axi_bresp_i    (m_axi_bresp),
    .m_axi_bvalid_i   (m_axi_bvalid),
    .m_axi_bready_o   (m_axi_bready),
    .m_axi_arid_o     (m_axi_arid),
    .m_axi_araddr_o   (m_axi_araddr),
    .m_axi_arlen_o    (m_axi_arlen),
    .m_axi_arsize_o   (m_axi_arsize),
    .m_axi_arburst_o  (m_axi_arburst),
    .m_axi_arlock_o   (m_axi_arlock),
    .m_axi_arcache_o  (m_axi_arcache),
    .m_axi_arprot_o   (m_axi_arprot),
    .m_axi_arqos_o    (m_axi_arqos),
    .m_axi_arregion_o (m_axi_arregion),
    .m_axi_arvalid_o  (m_axi_arvalid),
    .m_axi_arready_i  (m_axi_arready),
    .m_axi_rid_i      (m_axi_rid),
    .m_axi_rdata_i    (m_axi_rdata),
    .m_axi_rresp_i    (m_axi_rresp),
    .m_axi_rlast_i    (m_axi_rlast),
    .m_axi_rvalid_i   (m_axi_rvalid),
    .m_axi_rready_o   (m_axi_rready),
    .w_axi_arid_o     (w_axi_arid),
    .w_axi_araddr_o   (w_axi_araddr),
    .w_axi_arlen_o    (w_axi_arlen),
    .w_axi_arsize_o   (w_axi_arsize),
    .w_axi_arburst_o  (w_axi_arburst),
    .w_axi_arlock_o   (w_axi_arlock),
    .w_axi_arcache_o  (w_axi_arcache),
    .w_axi_arprot_o   (w_axi_arprot),
    .w_axi_arqos_o    (w_axi_arqos),
    .w_axi_arregion_o (w_axi_arregion),
    .w_axi_arvalid_o  (w_axi_arvalid),
    .w_axi_arready_i  (w_axi_arready),
    .w_axi_rid_i      (w_axi_rid),
    .w_axi_rdata_i    (w_axi_rdata),
    .w_axi_rresp_i    (w_axi_rresp),
    .w_axi_rlast_i    (w_axi_rlast),
    .w_axi_rvalid_i   (w_axi_rvalid),
    .w_axi_rready_o   (w_axi_rready),
    .apb_psel_i       (mmu_apb_psel),
    .apb_penable_i    (mmu_apb_penable),
    .apb_pwrite_i     (mmu_apb_pwrite),
    .apb_paddr_i      (mmu_apb_paddr),
    .apb_pwdata_i     (mmu_apb_pwdata),
    .apb_pstrb_i      (mmu_apb_pstrb),
    .apb_pprot_i      (mmu_apb_pprot),
    .apb_pready_o     (mmu_apb_pready),
    .apb_prdata_o     (mmu_apb_prdata),
    .apb_pslverr_o    (mmu_apb_pslverr),
    .irq_o            (mmu_irq)
  );

  // ==========================================================================
  // Bridge
  // ==========================================================================

  agl_iocb #(
    .WR_TRACKERS  (WR_TRACKERS),
    .RD_TRACKERS  (RD_TRACKERS),
    .LINE_RECORDS (LINE_RECORDS),
    .B_SLOTS      (B_SLOTS),
    .AR_QUEUE     (AR_QUEUE),
    .MERGE_EN     (MERGE_EN),
    .RELAXED_EN   (RELAXED_EN)
  ) u_iocb (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .s_axi_awid_i      (m_axi_awid),
    .s_axi_awaddr_i    (m_axi_awaddr),
    .s_axi_awlen_i     (m_axi_awlen),
    .s_axi_awsize_i    (m_axi_awsize),
    .s_axi_awburst_i   (m_axi_awburst),
    .s_axi_awlock_i    (m_axi_awlock),
    .s_axi_awcache_i   (m_axi_awcache),
    .s_axi_awprot_i    (m_axi_awprot),
    .s_axi_awqos_i     (m_axi_awqos),
    .s_axi_awregion_i  (m_axi_awregion),
    .s_axi_awuser_i    (m_axi_awuser),
    .s_axi_awvalid_i   (m_axi_awvalid),
    .s_axi_awready_o   (m_axi_awready),
    .s_axi_wdata_i     (m_axi_wdata),
    .s_axi_wstrb_i     (m_axi_wstrb),
    .s_axi_wlast_i     (m_axi_wlast),
    .s_axi_wvalid_i    (m_axi_wvalid),
    .s_axi_wready_o    (m_axi_wready),
    .s_axi_bid_o       (m_axi_bid),
    .s_axi_bresp_o     (m_axi_bresp),
    .s_axi_bvalid_o    (m_axi_bvalid),
    .s_axi_bready_i    (m_axi_bready),
    .s_axi_arid_i      (m_axi_arid),
    .s_axi_araddr_i    (m_axi_araddr),
    .s_axi_arlen_i     (m_axi_arlen),
    .s_axi_arsize_i    (m_axi_arsize),
    .s_axi_arburst_i   (m_axi_arburst),
    .s_axi_arlock_i    (m_axi_arlock),
    .s_axi_arcache_i   (m_axi_arcache),
    .s_axi_arprot_i    (m_axi_arprot),
    .s_axi_arqos_i     (m_axi_arqos),
    .s_axi_arregion_i  (m_axi_arregion),
    .s_axi_arvalid_i   (m_axi_arvalid),
    .s_axi_arready_o   (m_axi_arready),
    .s_axi_rid_o       (m_axi_rid),
    .s_axi_rdata_o     (m_axi_rdata),
    .s_axi_rresp_o     (m_axi_rresp),
    .s_axi_rlast_o     (m_axi_rlast),
    .s_axi_rvalid_o    (m_axi_rvalid),
    .s_axi_rready_i    (m_axi_rready),
    .apb_psel_i        (iocb_apb_psel),
    .apb_penable_i     (iocb_apb_penable),
    .apb_pwrite_i      (iocb_apb_pwrite),
    .apb_paddr_i       (iocb_apb_paddr),
    .apb_pwdata_i      (iocb_apb_pwdata),
    .apb_pstrb_i       (iocb_apb_pstrb),
    .apb_pprot_i       (iocb_apb_pprot),
    .apb_pready_o      (iocb_apb_pready),
    .apb_prdata_o      (iocb_apb_prdata),
    .apb_pslverr_o     (iocb_apb_pslverr),
    .quiesce_req_i     (quiesce_req),
    .quiesce_ack_o     (quiesce_ack),
    .irq_o             (iocb_irq),
    .node_id_i         (node_id),
    .fab_link_active_o (bridge_link_active),
    .fab_link_active_i (home_link_active),
    .fab_reqw_valid_o  (reqw_valid),
    .fab_reqw_o        (reqw_msg),
    .fab_reqw_crd_i    (reqw_crd),
    .fab_reqr_valid_o  (reqr_valid),
    .fab_reqr_o        (reqr_msg),
    .fab_reqr_crd_i    (reqr_crd),
    .fab_snp_valid_i   (snp_valid),
    .fab_snp_i         (snp_msg),
    .fab_snp_crd_o     (snp_crd),
    .fab_rsps_valid_o  (rsps_valid),
    .fab_rsps_o        (rsps_msg),
    .fab_rsps_crd_i    (rsps_crd),
    .fab_rspa_valid_i  (rspa_valid),
    .fab_rspa_i        (rspa_msg),
    .fab_rspa_crd_o    (rspa_crd),
    .fab_rspc_valid_i  (rspc_valid),
    .fab_rspc_i        (rspc_msg),
    .fab_rspc_crd_o    (rspc_crd),
    .fab_dato_valid_o  (dato_valid),
    .fab_dato_o        (dato_msg),
    .fab_dato_crd_i    (dato_crd),
    .fab_dati_valid_i  (dati_valid),
    .fab_dati_i        (dati_msg),
    .fab_dati_crd_o    (dati_crd)
  );

endmodule
