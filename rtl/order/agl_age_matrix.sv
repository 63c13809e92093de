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

  // ==========================================================================
  // Order bits
  // ==========================================================================
  // Only the upper triangle is stored, row by row. For i < j the bit of the
  // pair (i, j) is set when entry i was inserted before entry j.

  localparam int unsigned PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  logic [  PAIRS-1:0]              order_q;
  logic [  PAIRS-1:0]              order_d;
  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  always_comb begin
    int unsigned pair;
    order_d = order_q;
    pair    = 0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < ENTRIES; j++) begin
        if (insert_i && (insert_idx_i == IDX_WIDTH'(j))) begin
          order_d[pair] = 1'b1;
        end else if (insert_i && (insert_idx_i == IDX_WIDTH'(i))) begin
          order_d[pair] = 1'b0;
        end
        pair++;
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

  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      older[i][i] = 1'b0;
      for (int unsigned j = i + 1; j < ENTRIES; j++) begin
        older[i][j] = order_q[pair];
        older[j][i] = ~order_q[pair];
        pair++;
      end
    end
  end

  // ==========================================================================
  // Older-requester count
  // ==========================================================================
  // Reduces a vector to "any bit set" and "more than one bit set" in a
  // balanced tree, so the depth is log2(ENTRIES) whatever the synthesis
  // script does with long OR chains.

  function automatic logic [1:0] count_tree(input logic [ENTRIES-1:0] vec);
    logic [ENTRIES-1:0] any_level;
    logic [ENTRIES-1:0] many_level;
    logic               any_pair;
    logic               many_pair;
    any_level  = vec;
    many_level = '0;
    for (int unsigned width = ENTRIES >> 1; width >= 1; width = width >> 1) begin
      for (int unsigned k = 0; k < width; k++) begin
        any_pair = any_level[2*k] | any_level[2*k+1];
        many_pair = many_level[2*k] | many_level[2*k+1] | (any_level[2*k] & any_level[2*k+1]);
        any_level[k] = any_pair;
        many_level[k] = many_pair;
      end
    end
    return {many_level[0], any_level[0]};
  endfunction

  // ==========================================================================
  // Oldest and second-oldest per port
  // ==========================================================================

  always_comb begin
    logic [ENTRIES-1:0] ahead;
    logic [        1:0] count;
    first_o  = '0;
    second_o = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        for (int unsigned j = 0; j < ENTRIES; j++) begin
          ahead[j] = older[j][i] & req_i[p][j];
        end
        count          = count_tree(ahead);
        first_o[p][i]  = req_i[p][i] & ~count[0];
        second_o[p][i] = req_i[p][i] & count[0] & ~count[1];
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
