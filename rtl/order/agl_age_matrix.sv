// ============================================================================
// agl_age_matrix.sv : allocation order with oldest and second-oldest picks
// ============================================================================

`include "agl_assert.svh"

module agl_age_matrix #(
    parameter  int unsigned ENTRIES   = 128,
    localparam int unsigned IDX_WIDTH = $clog2(ENTRIES),
    localparam int unsigned PAIRS     = ENTRIES * (ENTRIES - 1) / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 insert_i,
    input logic [IDX_WIDTH-1:0] insert_idx_i,

    input  logic [ENTRIES-1:0] req_i,
    output logic [ENTRIES-1:0] first_o,
    output logic [ENTRIES-1:0] second_o
);

  typedef logic [ENTRIES-1:0] row_t;
  typedef logic [PAIRS-1:0] pair_vec_t;

  // Position of pair (row, col), row < col, in the packed upper triangle
  function automatic int unsigned pair_index(input int unsigned row, input int unsigned col);
    return ((row * (2 * ENTRIES - row - 1)) >> 1) + (col - row - 1);
  endfunction

  // ==========================================================================
  // Upper triangle
  // ==========================================================================
  // Bit (i, j), i < j, is set when entry j was inserted before entry i. The
  // lower triangle is its complement and is only wired, so an entry's order
  // against another is held exactly once. An inserted entry sees every
  // other entry as older.

  pair_vec_t order_q;
  pair_vec_t order_d;
  row_t      insert_onehot;
  row_t      older         [ENTRIES];

  assign insert_onehot = insert_i ? (row_t'(1) << insert_idx_i) : '0;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_row
    for (genvar j = 0; j < ENTRIES; j++) begin : g_col
      if (j > i) begin : g_upper
        localparam int unsigned PAIR = pair_index(i, j);

        assign order_d[PAIR] = insert_onehot[i] || (order_q[PAIR] && !insert_onehot[j]);
        assign older[i][j]   = order_q[PAIR];
      end else if (j < i) begin : g_lower
        assign older[i][j] = !order_q[pair_index(j, i)];
      end else begin : g_self
        assign older[i][j] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
    end else begin
      order_q <= order_d;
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
  // Oldest and second-oldest
  // ==========================================================================

  logic [ENTRIES-1:0][1:0] count;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      count[i]    = count_older(older[i] & req_i);
      first_o[i]  = req_i[i] & ~count[i][0];
      second_o[i] = req_i[i] & count[i][0] & ~count[i][1];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic several_req;

  assign several_req = $countones(req_i) > 1;
`endif

  `AGL_ASSERT(a_first_onehot, $onehot0(first_o))
  `AGL_ASSERT(a_second_onehot, $onehot0(second_o))
  `AGL_ASSERT(a_first_when_req, (|req_i) |-> (|first_o))
  `AGL_ASSERT(a_second_when_two, several_req |-> (|second_o))
  `AGL_ASSERT(a_second_after_first, (|second_o) |-> (|first_o))
  `AGL_ASSERT(a_insert_youngest, insert_i |=> (!several_req || !first_o[$past(insert_idx_i)]))

endmodule
