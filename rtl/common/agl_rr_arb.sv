// ============================================================================
// agl_rr_arb.sv : round-robin arbiter with one-hot grant
// ============================================================================

`include "agl_assert.svh"

module agl_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [N-1:0]         req_i,
  input  logic                 advance_i,
  output logic [N-1:0]         gnt_o,
  output logic [IDX_WIDTH-1:0] gnt_idx_o,
  output logic                 gnt_valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;

  // lowest set bit
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt  = req_i & ~(req_i - 1'b1);
  assign gnt_o       = (|masked_req) ? masked_gnt : plain_gnt;
  assign gnt_valid_o = |req_i;

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IDX_WIDTH'(i);
      end
    end
  end

  // Requesters above the winner go first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= ~((gnt_o << 1) - 1'b1);
    end
  end

  `AGL_ASSERT(a_onehot, $onehot0(gnt_o))

endmodule
