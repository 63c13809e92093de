// ============================================================================
// agl_rd_engine.sv : AR ordering gate, read trackers and R generation
// ============================================================================

`include "agl_assert.svh"

module agl_rd_engine
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
#(
  parameter int unsigned RD_TRACKERS = 128,
  parameter int unsigned AR_QUEUE    = 128
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  input  axi_id_t                          s_axi_arid_i,
  input  axi_addr_t                        s_axi_araddr_i,
  input  logic [7:0]                       s_axi_arlen_i,
  input  logic [2:0]                       s_axi_arsize_i,
  input  logic [1:0]                       s_axi_arburst_i,
  input  logic                             s_axi_arlock_i,
  input  logic [3:0]                       s_axi_arcache_i,
  input  logic [2:0]                       s_axi_arprot_i,
  input  logic [3:0]                       s_axi_arqos_i,
  input  logic [3:0]                       s_axi_arregion_i,
  input  logic                             s_axi_arvalid_i,
  output logic                             s_axi_arready_o,
  output axi_id_t                          s_axi_rid_o,
  output line_data_t                       s_axi_rdata_o,
  output logic [1:0]                       s_axi_rresp_o,
  output logic                             s_axi_rlast_o,
  output logic                             s_axi_rvalid_o,
  input  logic                             s_axi_rready_i,

  input  logic                             ar_block_i,
  input  order_stamp_t                     order_stamp_i,
  input  seq_t                             commit_seq_i,
  input  contain_t                         contain_i,

  output logic                             rreq_valid_o,
  input  logic                             rreq_ready_i,
  output rreq_t                            rreq_o,
  input  logic                             rspa_valid_i,
  input  rspa_msg_t                        rspa_i,
  input  logic                             dati_valid_i,
  input  dati_msg_t                        dati_i,
  input  logic                             reissue_valid_i,
  input  fab_tag_t                         reissue_tag_i,
  input  logic                             limit_valid_i,
  input  fab_tag_t                         limit_tag_i,

  output logic                             rbuf_we_o,
  output rd_trk_t                          rbuf_waddr_o,
  output line_data_t                       rbuf_wdata_o,
  output logic                             rbuf_re_o,
  output rd_trk_t                          rbuf_raddr_o,
  input  line_data_t                       rbuf_rdata_i,
  output logic                             arq_we_o,
  output logic [$clog2(MAX_AR_QUEUE)-1:0]  arq_waddr_o,
  output logic [ARQ_WORD_WIDTH-1:0]        arq_wdata_o,
  output logic                             arq_re_o,
  output logic [$clog2(MAX_AR_QUEUE)-1:0]  arq_raddr_o,
  input  logic [ARQ_WORD_WIDTH-1:0]        arq_rdata_i,

  input  logic                             timeout_tick_i,
  output logic                             err_valid_o,
  output err_event_t                       err_o,

  output logic                             idle_o
);

endmodule
