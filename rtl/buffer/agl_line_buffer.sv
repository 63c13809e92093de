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
    input logic clk_i,
    input logic rst_ni,

    input  logic       wbuf_we_i,
    output logic       wbuf_ready_o,
    input  wr_trk_t    wbuf_waddr_i,
    input  line_data_t wbuf_wdata_i,
    input  line_mask_t wbuf_wbe_i,
    input  logic       mwr_we_i,
    input  wr_trk_t    mwr_addr_i,
    input  line_data_t mwr_data_i,
    input  line_mask_t mwr_be_i,
    input  logic       wbuf_re_i,
    input  wr_trk_t    wbuf_raddr_i,
    output line_data_t wbuf_rdata_o,

    input  logic       wmask_we_i,
    input  wr_trk_t    wmask_waddr_i,
    input  line_mask_t wmask_wdata_i,
    input  logic       wmask_re_i,
    input  wr_trk_t    wmask_raddr_i,
    output line_mask_t wmask_rdata_o,

    input  logic       rbuf_we_i,
    input  rd_trk_t    rbuf_waddr_i,
    input  line_data_t rbuf_wdata_i,
    input  logic       rbuf_re_i,
    input  rd_trk_t    rbuf_raddr_i,
    output line_data_t rbuf_rdata_o,

    input  logic                            arq_we_i,
    input  logic [$clog2(MAX_AR_QUEUE)-1:0] arq_waddr_i,
    input  logic [      ARQ_WORD_WIDTH-1:0] arq_wdata_i,
    input  logic                            arq_re_i,
    input  logic [$clog2(MAX_AR_QUEUE)-1:0] arq_raddr_i,
    output logic [      ARQ_WORD_WIDTH-1:0] arq_rdata_o
);

  localparam int unsigned WR_ADDR_WIDTH = $clog2(WR_TRACKERS);
  localparam int unsigned RD_ADDR_WIDTH = $clog2(RD_TRACKERS);
  localparam int unsigned ARQ_ADDR_WIDTH = $clog2(AR_QUEUE);

  // ==========================================================================
  // Write data port
  // ==========================================================================
  // A merge write takes the port ahead of a W beat, and the W beat waits.

  logic                           w_write;
  logic                           wdata_we;
  logic       [WR_ADDR_WIDTH-1:0] wdata_waddr;
  line_data_t                     wdata_wdata;
  line_mask_t                     wdata_be;
  line_data_t                     wdata_wmask;

  assign wbuf_ready_o = !mwr_we_i;
  assign w_write      = wbuf_we_i && wbuf_ready_o;
  assign wdata_we     = w_write || mwr_we_i;

  always_comb begin
    if (mwr_we_i) begin
      wdata_waddr = mwr_addr_i[WR_ADDR_WIDTH-1:0];
      wdata_wdata = mwr_data_i;
      wdata_be    = mwr_be_i;
    end else begin
      wdata_waddr = wbuf_waddr_i[WR_ADDR_WIDTH-1:0];
      wdata_wdata = wbuf_wdata_i;
      wdata_be    = wbuf_wbe_i;
    end
  end

  // byte enables to bit mask
  always_comb begin
    for (int unsigned b = 0; b < STRB_WIDTH; b++) begin
      wdata_wmask[8*b+:8] = {8{wdata_be[b]}};
    end
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  agl_ram_1r1w #(
      .WORDS(WR_TRACKERS),
      .WIDTH(DATA_WIDTH)
  ) u_wdata_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wdata_we),
      .waddr_i(wdata_waddr),
      .wdata_i(wdata_wdata),
      .wmask_i(wdata_wmask),
      .re_i   (wbuf_re_i),
      .raddr_i(wbuf_raddr_i[WR_ADDR_WIDTH-1:0]),
      .rdata_o(wbuf_rdata_o)
  );

  agl_ram_1r1w #(
      .WORDS(WR_TRACKERS),
      .WIDTH(STRB_WIDTH)
  ) u_wmask_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wmask_we_i),
      .waddr_i(wmask_waddr_i[WR_ADDR_WIDTH-1:0]),
      .wdata_i(wmask_wdata_i),
      .wmask_i({STRB_WIDTH{1'b1}}),
      .re_i   (wmask_re_i),
      .raddr_i(wmask_raddr_i[WR_ADDR_WIDTH-1:0]),
      .rdata_o(wmask_rdata_o)
  );

  agl_ram_1r1w #(
      .WORDS(RD_TRACKERS),
      .WIDTH(DATA_WIDTH)
  ) u_rdata_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rbuf_we_i),
      .waddr_i(rbuf_waddr_i[RD_ADDR_WIDTH-1:0]),
      .wdata_i(rbuf_wdata_i),
      .wmask_i({DATA_WIDTH{1'b1}}),
      .re_i   (rbuf_re_i),
      .raddr_i(rbuf_raddr_i[RD_ADDR_WIDTH-1:0]),
      .rdata_o(rbuf_rdata_o)
  );

  agl_ram_1r1w #(
      .WORDS(AR_QUEUE),
      .WIDTH(ARQ_WORD_WIDTH)
  ) u_arq_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (arq_we_i),
      .waddr_i(arq_waddr_i[ARQ_ADDR_WIDTH-1:0]),
      .wdata_i(arq_wdata_i),
      .wmask_i({ARQ_WORD_WIDTH{1'b1}}),
      .re_i   (arq_re_i),
      .raddr_i(arq_raddr_i[ARQ_ADDR_WIDTH-1:0]),
      .rdata_o(arq_rdata_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_one_writer, !(w_write && mwr_we_i))
  `AGL_ASSERT_HANDSHAKE(a_w_beat, wbuf_we_i, wbuf_ready_o, {wbuf_waddr_i, wbuf_wbe_i, wbuf_wdata_i})

  // Indices above the configured size must stay zero
  `AGL_ASSERT(a_wbuf_waddr_range, wbuf_we_i |-> (32'(wbuf_waddr_i) < WR_TRACKERS))
  `AGL_ASSERT(a_mwr_addr_range, mwr_we_i |-> (32'(mwr_addr_i) < WR_TRACKERS))
  `AGL_ASSERT(a_wbuf_raddr_range, wbuf_re_i |-> (32'(wbuf_raddr_i) < WR_TRACKERS))
  `AGL_ASSERT(a_wmask_waddr_range, wmask_we_i |-> (32'(wmask_waddr_i) < WR_TRACKERS))
  `AGL_ASSERT(a_wmask_raddr_range, wmask_re_i |-> (32'(wmask_raddr_i) < WR_TRACKERS))
  `AGL_ASSERT(a_rbuf_waddr_range, rbuf_we_i |-> (32'(rbuf_waddr_i) < RD_TRACKERS))
  `AGL_ASSERT(a_rbuf_raddr_range, rbuf_re_i |-> (32'(rbuf_raddr_i) < RD_TRACKERS))
  `AGL_ASSERT(a_arq_waddr_range, arq_we_i |-> (32'(arq_waddr_i) < AR_QUEUE))
  `AGL_ASSERT(a_arq_raddr_range, arq_re_i |-> (32'(arq_raddr_i) < AR_QUEUE))

endmodule
