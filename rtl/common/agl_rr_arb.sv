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
    input  logic [        N-1:0] req_i,
    input  logic                 advance_i,
    output logic [        N-1:0] gnt_o,
    output logic [IDX_WIDTH-1:0] gnt_idx_o,
    output logic                 gnt_valid_o
);

  logic [        N-1:0] mask_q;
  logic [        N-1:0] masked_req;
  logic [        N-1:0] masked_gnt;
  logic [        N-1:0] plain_gnt;
  logic [        N-1:0] above_gnt;
  logic                 masked_any;
  logic                 plain_any;
  logic [IDX_WIDTH-1:0] masked_idx;
  logic [IDX_WIDTH-1:0] plain_idx;

  // ==========================================================================
  // Pick
  // ==========================================================================
  // Requesters above the last winner first, otherwise the lowest requester

  assign masked_req = req_i & mask_q;

  agl_pick_lowest #(
      .N(N)
  ) u_pick_masked (
      .vec_i   (masked_req),
      .onehot_o(masked_gnt),
      .idx_o   (masked_idx),
      .any_o   (masked_any)
  );

  agl_pick_lowest #(
      .N(N)
  ) u_pick_plain (
      .vec_i   (req_i),
      .onehot_o(plain_gnt),
      .idx_o   (plain_idx),
      .any_o   (plain_any)
  );

  assign gnt_o       = masked_any ? masked_gnt : plain_gnt;
  assign gnt_idx_o   = masked_any ? masked_idx : plain_idx;
  assign gnt_valid_o = plain_any;

  // ==========================================================================
  // Rotation
  // ==========================================================================

  always_comb begin
    above_gnt = gnt_o << 1;
    for (int unsigned shift = 1; shift < N; shift = shift << 1) begin
      above_gnt = above_gnt | (above_gnt << shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= above_gnt;
    end
  end

  `AGL_ASSERT(a_onehot, $onehot0(gnt_o))
  `AGL_ASSERT(a_grant_requested, (gnt_o & ~req_i) == '0)

endmodule
