// ============================================================================
// agl_fab_tx_credit.sv : sender credit counter for one lane
// ============================================================================

`include "agl_assert.svh"

module agl_fab_tx_credit
  import agl_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic crd_i,
    input  logic take_i,
    output logic avail_o
);

  localparam credit_t CREDIT_MAX = '1;

  logic    crd_q;
  credit_t count_q;
  credit_t count_d;
  logic    avail_q;

  // The port pulse is registered before it reaches the counter
  always_comb begin
    count_d = count_q + credit_t'(crd_q) - credit_t'(take_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q   <= 1'b0;
      count_q <= '0;
      avail_q <= 1'b0;
    end else begin
      crd_q   <= crd_i;
      count_q <= count_d;
      avail_q <= (count_d != '0);
    end
  end

  assign avail_o = avail_q;

  `AGL_ASSERT(a_take_needs_credit, take_i |-> (count_q != '0))
  `AGL_ASSERT(a_count_bound, !(crd_q && !take_i && (count_q == CREDIT_MAX)))
  `AGL_ASSERT(a_avail_matches, avail_q == (count_q != '0))

endmodule
