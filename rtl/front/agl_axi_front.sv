// ============================================================================
// agl_axi_front.sv : AXI write acceptance, line assembly and B responses
// ============================================================================

`include "agl_assert.svh"

module agl_axi_front
  import agl_pkg::*;
#(
  parameter int unsigned WR_TRACKERS  = 128,
  parameter int unsigned LINE_RECORDS = 256,
  parameter int unsigned B_SLOTS      = 256,
  parameter bit          RELAXED_EN   = 1'b1
) (
  input  logic         clk_i,
  input  logic         rst_ni,

  input  axi_id_t      s_axi_awid_i,
  input  axi_addr_t    s_axi_awaddr_i,
  input  logic [7:0]   s_axi_awlen_i,
  input  logic [2:0]   s_axi_awsize_i,
  input  logic [1:0]   s_axi_awburst_i,
  input  logic         s_axi_awlock_i,
  input  logic [3:0]   s_axi_awcache_i,
  input  logic [2:0]   s_axi_awprot_i,
  input  logic [3:0]   s_axi_awqos_i,
  input  logic [3:0]   s_axi_awregion_i,
  input  logic         s_axi_awuser_i,
  input  logic         s_axi_awvalid_i,
  output logic         s_axi_awready_o,
  input  line_data_t   s_axi_wdata_i,
  input  line_mask_t   s_axi_wstrb_i,
  input  logic         s_axi_wlast_i,
  input  logic         s_axi_wvalid_i,
  output logic         s_axi_wready_o,
  output axi_id_t      s_axi_bid_o,
  output logic [1:0]   s_axi_bresp_o,
  output logic         s_axi_bvalid_o,
  input  logic         s_axi_bready_i,

  input  logic         aw_block_i,
  output order_stamp_t order_stamp_o,

  input  logic         trk_avail_i,
  input  wr_trk_t      trk_idx_i,
  output logic         trk_pop_o,
  input  logic         rec_avail_i,
  input  rec_idx_t     rec_idx_i,
  output logic         rec_pop_o,

  output logic         wbuf_we_o,
  input  logic         wbuf_ready_i,
  output wr_trk_t      wbuf_waddr_o,
  output line_data_t   wbuf_wdata_o,
  output line_mask_t   wbuf_wbe_o,

  output logic         line_valid_o,
  input  logic         line_ready_i,
  output wr_line_t     line_o,

  input  logic         bdone_ord_valid_i,
  input  bdone_t       bdone_ord_i,
  input  logic         bdone_rec_valid_i,
  input  bdone_t       bdone_rec_i,

  output logic         idle_o
);

endmodule
