// ============================================================================
// agl_line_buffer.sv : write data, write mask, read data and AR queue RAMs
// ============================================================================

`include "agl_assert.svh"

module agl_line_buffer
  import agl_pkg::*;
#(
  parameter int unsigned WR_TRACKERS = 128,
  parameter int unsigned RD_TRACKERS = 128,
  parameter int unsigned AR_QUEUE    = 128
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  input  logic                            wbuf_we_i,
  output logic                            wbuf_ready_o,
  input  wr_trk_t                         wbuf_waddr_i,
  input  line_data_t                      wbuf_wdata_i,
  input  line_mask_t                      wbuf_wbe_i,
  input  logic                            mwr_we_i,
  input  wr_trk_t                         mwr_addr_i,
  input  line_data_t                      mwr_data_i,
  input  line_mask_t                      mwr_be_i,
  input  logic                            wbuf_re_i,
  input  wr_trk_t                         wbuf_raddr_i,
  output line_data_t                      wbuf_rdata_o,

  input  logic                            wmask_we_i,
  input  wr_trk_t                         wmask_waddr_i,
  input  line_mask_t                      wmask_wdata_i,
  input  logic                            wmask_re_i,
  input  wr_trk_t                         wmask_raddr_i,
  output line_mask_t                      wmask_rdata_o,

  input  logic                            rbuf_we_i,
  input  rd_trk_t                         rbuf_waddr_i,
  input  line_data_t                      rbuf_wdata_i,
  input  logic                            rbuf_re_i,
  input  rd_trk_t                         rbuf_raddr_i,
  output line_data_t                      rbuf_rdata_o,

  input  logic                            arq_we_i,
  input  logic [$clog2(MAX_AR_QUEUE)-1:0] arq_waddr_i,
  input  logic [ARQ_WORD_WIDTH-1:0]       arq_wdata_i,
  input  logic                            arq_re_i,
  input  logic [$clog2(MAX_AR_QUEUE)-1:0] arq_raddr_i,
  output logic [ARQ_WORD_WIDTH-1:0]       arq_rdata_o
);

endmodule
