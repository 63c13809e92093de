// ============================================================================
// agl_b_pick.sv : log-depth round-robin pick for wide request vectors
// ============================================================================

`include "agl_assert.svh"

module agl_b_pick #(
    parameter  int unsigned N         = 256,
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

  typedef logic [N-1:0] vec_t;

  // Every position ORed with all positions below it, built as a prefix tree
  // so that no priority chain is left for synthesis to map serially.
  function automatic vec_t prefix_or(vec_t x);
    vec_t p;
    p = x;
    for (int unsigned k = 1; k < N; k = k * 2) begin
      p = p | (p << k);
    end
    return p;
  endfunction

  vec_t mask_q;
  vec_t masked_req;
  vec_t masked_prefix;
  vec_t plain_prefix;
  vec_t masked_gnt;
  vec_t plain_gnt;
  vec_t gnt_prefix;

  assign masked_req    = req_i & mask_q;
  assign masked_prefix = prefix_or(masked_req);
  assign plain_prefix  = prefix_or(req_i);
  assign masked_gnt    = masked_req & ~(masked_prefix << 1);
  assign plain_gnt     = req_i & ~(plain_prefix << 1);
  assign gnt_o         = masked_prefix[N-1] ? masked_gnt : plain_gnt;
  assign gnt_valid_o   = plain_prefix[N-1];
  assign gnt_prefix    = masked_prefix[N-1] ? masked_prefix : plain_prefix;

  // Index bits as OR trees over the positions that carry them
  for (genvar bit_pos = 0; bit_pos < IDX_WIDTH; bit_pos++) begin : g_index
    vec_t column;
    for (genvar i = 0; i < N; i++) begin : g_column
      assign column[i] = ((i >> bit_pos) & 1) != 0;
    end
    assign gnt_idx_o[bit_pos] = |(gnt_o & column);
  end

  // Positions above the winner go first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= gnt_prefix << 1;
    end
  end

  `AGL_ASSERT(a_onehot, $onehot0(gnt_o))
  `AGL_ASSERT(a_grant_requested, (gnt_o & ~req_i) == '0)

endmodule
