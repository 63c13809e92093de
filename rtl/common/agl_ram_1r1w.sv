// ============================================================================
// agl_ram_1r1w.sv : one-write one-read RAM wrapper with bit mask
// ============================================================================

`include "agl_assert.svh"

module agl_ram_1r1w #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = $clog2(WORDS)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  we_i,
    input  logic [ADDR_WIDTH-1:0] waddr_i,
    input  logic [     WIDTH-1:0] wdata_i,
    input  logic [     WIDTH-1:0] wmask_i,
    input  logic                  re_i,
    input  logic [ADDR_WIDTH-1:0] raddr_i,
    output logic [     WIDTH-1:0] rdata_o
);

  // The macro branch is selected by the synthesis flow with its own define.
  // SYNTHESIS would not do, because the elaboration checks read the RTL
  // through a front end that sets it and have no macro model.
`ifdef AGL_RAM_MACROS

  // ==========================================================================
  // Register-file macro tiles
  // ==========================================================================
  // Words beyond one macro go to further rows, and the read row is selected
  // with the registered address. Padding columns are never written.

  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_WORDS);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned PAD_WIDTH = COLUMNS * MACRO_WIDTH;

  logic [       PAD_WIDTH-1:0] wdata_pad;
  logic [       PAD_WIDTH-1:0] wmask_pad;
  logic [MACRO_ADDR_WIDTH-1:0] waddr_macro;
  logic [MACRO_ADDR_WIDTH-1:0] raddr_macro;
  logic [       PAD_WIDTH-1:0] row_rdata   [ROWS];
  logic                        row_we      [ROWS];

  assign wdata_pad = PAD_WIDTH'(wdata_i);
  assign wmask_pad = PAD_WIDTH'(wmask_i);

  if (ROWS == 1) begin : g_one_row
    assign waddr_macro = MACRO_ADDR_WIDTH'(waddr_i);
    assign raddr_macro = MACRO_ADDR_WIDTH'(raddr_i);
    assign row_we[0]   = we_i;
    assign rdata_o     = row_rdata[0][WIDTH-1:0];
  end else begin : g_rows
    localparam int unsigned ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

    logic [ROW_WIDTH-1:0] read_row_q;

    assign waddr_macro = waddr_i[MACRO_ADDR_WIDTH-1:0];
    assign raddr_macro = raddr_i[MACRO_ADDR_WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row_we
      assign row_we[r] = we_i && (waddr_i[ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == ROW_WIDTH'(r));
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= raddr_i[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_macro),
          .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk_i),
          .wen_in   (row_we[r]),
          .waddr_in (waddr_macro),
          .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

`else

  // Behavioural array. A read of the word written in the same cycle is
  // undefined on the macro, so the model returns X for it.

  logic [WIDTH-1:0] mem_q[WORDS];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      if (we_i && (waddr_i == raddr_i)) begin
        rdata_o <= 'x;
      end else begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

`endif

  `AGL_ASSERT_KNOWN(a_waddr_known, we_i, waddr_i)
  `AGL_ASSERT_KNOWN(a_raddr_known, re_i, raddr_i)

endmodule
