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
  input  logic [WIDTH-1:0]      wdata_i,
  input  logic [WIDTH-1:0]      wmask_i,
  input  logic                  re_i,
  input  logic [ADDR_WIDTH-1:0] raddr_i,
  output logic [WIDTH-1:0]      rdata_o
);

  // Behavioural array. A read of the word written in the same cycle is
  // undefined on the macro, so the model returns X for it.

  logic [WIDTH-1:0] mem_q [WORDS];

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

  `AGL_ASSERT_KNOWN(a_waddr_known, we_i, waddr_i)
  `AGL_ASSERT_KNOWN(a_raddr_known, re_i, raddr_i)

endmodule
