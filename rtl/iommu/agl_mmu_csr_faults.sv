// ============================================================================
// agl_mmu_csr_faults.sv : fault record queue with two pushes
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_csr_faults
  import agl_mmu_pkg::*;
#(
    parameter  int unsigned FAULT_DEPTH = 16,
    localparam int unsigned COUNT_WIDTH = $clog2(FAULT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        push_valid_i[2],
    input fault_push_t push_i      [2],

    input logic pop_i,

    output logic       [COUNT_WIDTH-1:0] count_o,
    output fault_rec_t                   head_o,
    output logic                         drop_o
);

  localparam int unsigned PTR_WIDTH = $clog2(FAULT_DEPTH);

  typedef logic [PTR_WIDTH-1:0] ptr_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  if ((FAULT_DEPTH < 2) || ((FAULT_DEPTH & (FAULT_DEPTH - 1)) != 0)) begin : g_depth_check
    $error("FAULT_DEPTH must be a power of two and at least 2");
  end

  // ==========================================================================
  // Push and pop
  // ==========================================================================
  // The pop frees its place before the pushes of the same edge, and the AW
  // record takes a place before the AR record.

  fault_rec_t mem_q    [FAULT_DEPTH];
  ptr_t       rd_ptr_q;
  ptr_t       wr_ptr_q;
  count_t     count_q;
  count_t     count_d;
  count_t     room;
  logic       pop_fire;
  logic       store_aw;
  logic       store_ar;
  logic       keep_aw;
  logic       keep_ar;
  ptr_t       ar_ptr;

  assign pop_fire = pop_i && (count_q != '0);
  assign room     = count_t'(FAULT_DEPTH) - count_q + count_t'(pop_fire);

  assign store_aw = push_valid_i[0] && !push_i[0].suppress;
  assign store_ar = push_valid_i[1] && !push_i[1].suppress;
  assign keep_aw  = store_aw && (room != '0);
  assign keep_ar  = store_ar && (room > count_t'(keep_aw));
  assign ar_ptr   = keep_aw ? wr_ptr_q + 1'b1 : wr_ptr_q;

  assign count_d  = count_q - count_t'(pop_fire) + count_t'(keep_aw) + count_t'(keep_ar);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop_fire) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      wr_ptr_q <= wr_ptr_q + ptr_t'(keep_aw) + ptr_t'(keep_ar);
      count_q  <= count_d;
    end
  end

  // Records hold data only, so they need no reset
  always_ff @(posedge clk_i) begin
    if (keep_aw) begin
      mem_q[wr_ptr_q] <= push_i[0].rec;
    end
    if (keep_ar) begin
      mem_q[ar_ptr] <= push_i[1].rec;
    end
  end

  assign count_o = count_q;
  assign head_o  = (count_q != '0) ? mem_q[rd_ptr_q] : '0;
  assign drop_o  = (store_aw && !keep_aw) || (store_ar && !keep_ar);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_count_range, count_q <= count_t'(FAULT_DEPTH))
  `AGL_ASSERT(a_pointers, wr_ptr_q == ptr_t'(rd_ptr_q + count_q))
  `AGL_ASSERT(a_aw_first, (store_aw && store_ar && !keep_aw) |-> !keep_ar)
  `AGL_ASSERT_KNOWN(a_push_aw_known, push_valid_i[0], push_i[0])
  `AGL_ASSERT_KNOWN(a_push_ar_known, push_valid_i[1], push_i[1])
  `AGL_COVER(c_two_pushes, keep_aw && keep_ar)
  `AGL_COVER(c_pop_frees_place, pop_fire && (count_q == count_t'(FAULT_DEPTH)) && store_aw)
  `AGL_COVER(c_drop, drop_o)

endmodule
