// ============================================================================
// agl_free_list.sv : index pool with a registered head
// ============================================================================

`include "agl_assert.svh"

module agl_free_list #(
    parameter int unsigned ENTRIES   = 128,
    parameter int unsigned IDX_WIDTH = $clog2(ENTRIES)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    output logic                 avail_o,
    output logic [IDX_WIDTH-1:0] idx_o,
    input  logic                 pop_i,
    input  logic                 push_i,
    input  logic [IDX_WIDTH-1:0] push_idx_i,
    output logic                 empty_o,
    output logic                 full_o
);

  // A bit vector of free entries. The head is the lowest free entry other
  // than the one just handed out, and is registered so the pop loop is a
  // single flop-to-flop step.

  logic [        ENTRIES-1:0] free_q;
  logic [        ENTRIES-1:0] free_d;
  logic                       head_valid_q;
  logic [      IDX_WIDTH-1:0] head_q;
  logic [        ENTRIES-1:0] pick_vec;
  logic [      IDX_WIDTH-1:0] pick_idx;
  logic [$clog2(ENTRIES)-1:0] pick_idx_short;
  logic                       pick_any;

  // Only the encoded index of the pick is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        ENTRIES-1:0] pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    free_d = free_q;
    if (pop_i) begin
      free_d[head_q] = 1'b0;
    end
    if (push_i) begin
      free_d[push_idx_i[$clog2(ENTRIES)-1:0]] = 1'b1;
    end
  end

  // Next head from the current vector, excluding the head being popped now
  always_comb begin
    pick_vec = free_q;
    if (head_valid_q) begin
      pick_vec[head_q] = 1'b0;
    end
    if (push_i) begin
      pick_vec[push_idx_i[$clog2(ENTRIES)-1:0]] = 1'b1;
    end
  end

  agl_pick_lowest #(
      .N(ENTRIES)
  ) u_pick (
      .vec_i   (pick_vec),
      .onehot_o(pick_onehot),
      .idx_o   (pick_idx_short),
      .any_o   (pick_any)
  );

  assign pick_idx = IDX_WIDTH'(pick_idx_short);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      head_valid_q <= 1'b1;
      head_q       <= '0;
    end else begin
      free_q <= free_d;
      if (pop_i || !head_valid_q) begin
        head_valid_q <= pick_any;
        head_q       <= pick_idx;
      end
    end
  end

  assign avail_o = head_valid_q;
  assign idx_o   = head_q;
  assign empty_o = !(|free_q);
  assign full_o  = &free_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_pop_avail, pop_i |-> avail_o)
  `AGL_ASSERT(a_push_not_free, push_i |-> !free_q[push_idx_i[$clog2(ENTRIES)-1:0]])

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT

  // Entries handed out and not yet returned, kept from the port events alone
  // so the checks below do not lean on free_q
  logic [ENTRIES-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      if (push_i) begin
        taken_q[push_idx_i[$clog2(ENTRIES)-1:0]] <= 1'b0;
      end
      if (pop_i) begin
        taken_q[head_q] <= 1'b1;
      end
    end
  end

  `AGL_ASSERT(a_pop_not_taken, pop_i |-> !taken_q[head_q])
  `AGL_ASSERT(a_push_was_taken, push_i |-> taken_q[push_idx_i[$clog2(ENTRIES)-1:0]])
  `AGL_ASSERT(a_count_constant, ($countones(free_q) + $countones(taken_q)) == ENTRIES)
  `AGL_ASSERT(a_avail_when_free, (taken_q != '1) |-> avail_o)
  `AGL_ASSERT(a_avail_only_free, avail_o |-> !taken_q[head_q])

`endif
`endif

endmodule
