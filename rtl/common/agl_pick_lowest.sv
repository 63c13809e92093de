// ============================================================================
// agl_pick_lowest.sv : log-depth lowest-set-bit pick and encode
// ============================================================================

module agl_pick_lowest #(
    parameter int unsigned N = 8,
    localparam int unsigned IDX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic [        N-1:0] vec_i,
    output logic [        N-1:0] onehot_o,
    output logic [IDX_WIDTH-1:0] idx_o,
    output logic                 any_o
);

  // Prefix OR by doubling spans, so the depth is log2(N) rather than N
  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] prefix[LEVELS+1];

  assign prefix[0] = vec_i;

  for (genvar level = 0; level < LEVELS; level++) begin : g_prefix
    assign prefix[level+1] = prefix[level] | (prefix[level] << (1 << level));
  end

  assign onehot_o = vec_i & ~(prefix[LEVELS] << 1);
  assign any_o    = prefix[LEVELS][N-1];

  // Encoder as one OR reduction per index bit
  function automatic logic [N-1:0] bit_mask(int unsigned position);
    logic [N-1:0] mask;
    for (int unsigned i = 0; i < N; i++) begin
      mask[i] = ((i >> position) & 1) == 1;
    end
    return mask;
  endfunction

  for (genvar position = 0; position < IDX_WIDTH; position++) begin : g_encode
    localparam logic [N-1:0] MASK = bit_mask(position);
    assign idx_o[position] = |(onehot_o & MASK);
  end

endmodule
