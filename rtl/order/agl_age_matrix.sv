// ============================================================================
// agl_age_matrix.sv : allocation order with oldest and second-oldest picks
// ============================================================================

`include "agl_assert.svh"

module agl_age_matrix #(
    parameter  int unsigned ENTRIES   = 128,
    parameter  int unsigned PORTS     = 2,
    localparam int unsigned IDX_WIDTH = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 insert_i,
    input logic [IDX_WIDTH-1:0] insert_idx_i,

    input  logic [PORTS-1:0][ENTRIES-1:0] req_i,
    output logic [PORTS-1:0][ENTRIES-1:0] first_o,
    output logic [PORTS-1:0][ENTRIES-1:0] second_o
);

  typedef logic [ENTRIES-1:0] row_t;

  // ==========================================================================
  // Order rows
  // ==========================================================================
  // older_q[i][j] is set when entry j was inserted before entry i. Both
  // triangles are kept, so every update and every pick is a whole-row
  // operation and no transpose is needed. An inserted entry sees every other
  // entry as older, and drops out of every other row.

  row_t older_q[ENTRIES];
  row_t older_d[ENTRIES];
  row_t insert_onehot;

  assign insert_onehot = insert_i ? (row_t'(1) << insert_idx_i) : '0;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (insert_onehot[i]) begin
        older_d[i] = ~insert_onehot;
      end else begin
        older_d[i] = older_q[i] & ~insert_onehot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        older_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        older_q[i] <= older_d[i];
      end
    end
  end

  // ==========================================================================
  // Older-requester count
  // ==========================================================================
  // Each step folds the upper half of the live width onto the lower half,
  // which gives a balanced tree for "any older requester". Two requesters
  // differ in at least one index bit, so "more than one" is found as a
  // requester on both sides of some bit. Before the step for a bit, the two
  // sides are the halves of the live width.

  function automatic logic [1:0] count_older(input row_t vec);
    row_t                        any_bits;
    row_t                        low_mask;
    row_t                        high_mask;
    logic        [IDX_WIDTH-1:0] split;
    int unsigned                 bit_index;
    any_bits  = vec;
    bit_index = IDX_WIDTH;
    for (int unsigned half = ENTRIES >> 1; half >= 1; half = half >> 1) begin
      bit_index        = bit_index - 1;
      low_mask         = (row_t'(1) << half) - row_t'(1);
      high_mask        = low_mask << half;
      split[bit_index] = (|(any_bits & low_mask)) & (|(any_bits & high_mask));
      any_bits         = (any_bits | (any_bits >> half)) & low_mask;
    end
    return {|split, any_bits[0]};
  endfunction

  // ==========================================================================
  // Oldest and second-oldest per port
  // ==========================================================================

  logic [PORTS-1:0][ENTRIES-1:0][1:0] count;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        count[p][i]    = count_older(older_q[i] & req_i[p]);
        first_o[p][i]  = req_i[p][i] & ~count[p][i][0];
        second_o[p][i] = req_i[p][i] & count[p][i][0] & ~count[p][i][1];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar p = 0; p < PORTS; p++) begin : g_check
    `AGL_ASSERT(a_first_onehot, $onehot0(first_o[p]))
    `AGL_ASSERT(a_second_onehot, $onehot0(second_o[p]))
    `AGL_ASSERT(a_first_when_req, (|req_i[p]) |-> (|first_o[p]))
    `AGL_ASSERT(a_second_after_first, (|second_o[p]) |-> (|first_o[p]))
  end

endmodule
