// ============================================================================
// agl_fab_rx_credit.sv : receiver credit return for one lane
// ============================================================================

`include "agl_assert.svh"

module agl_fab_rx_credit
  import agl_pkg::*;
#(
    parameter int unsigned CREDITS = RX_CREDITS
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    input  logic free_i,
    output logic crd_o
);

  localparam int unsigned OWED_WIDTH = $clog2(CREDITS + 1);

  // Credits owed to the sender. The buffer depth is owed from reset and is
  // returned one per cycle once the link is enabled, sharing the pulse with
  // the credits of sunk messages.

  logic [OWED_WIDTH-1:0] owed_q;
  logic [OWED_WIDTH-1:0] owed_d;
  logic                  crd_d;
  logic                  crd_q;

  assign crd_d  = enable_i && ((owed_q != '0) || free_i);
  assign owed_d = owed_q + OWED_WIDTH'(free_i) - OWED_WIDTH'(crd_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= OWED_WIDTH'(CREDITS);
      crd_q  <= 1'b0;
    end else begin
      owed_q <= owed_d;
      crd_q  <= crd_d;
    end
  end

  assign crd_o = crd_q;

  `AGL_ASSERT(a_owed_bound, owed_q <= OWED_WIDTH'(CREDITS))
  `AGL_ASSERT(a_no_return_before_link, crd_d |-> enable_i)

endmodule
