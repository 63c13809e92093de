// ============================================================================
// agl_mmu_walk_nru.sv : not-recently-used victim pick
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_walk_nru #(
    parameter int unsigned ENTRIES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ENTRIES-1:0] valid_i,
    input  logic [ENTRIES-1:0] touch_i,
    output logic [ENTRIES-1:0] victim_o
);

  localparam int unsigned IDX_WIDTH = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  logic [  ENTRIES-1:0] used_q;
  logic [  ENTRIES-1:0] used_d;
  logic [  ENTRIES-1:0] free_onehot;
  logic [  ENTRIES-1:0] old_onehot;
  logic [IDX_WIDTH-1:0] free_idx;
  logic [IDX_WIDTH-1:0] old_idx;
  logic                 free_any;
  logic                 old_any;

  // ==========================================================================
  // Use bits
  // ==========================================================================
  // When every valid entry has been used, only the latest touches stay set

  always_comb begin
    used_d = used_q | touch_i;
    if ((valid_i & ~used_d) == '0) begin
      used_d = touch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_d;
    end
  end

  // ==========================================================================
  // Victim
  // ==========================================================================
  // An invalid entry first, then the lowest valid entry not used lately

  agl_pick_lowest #(
      .N(ENTRIES)
  ) u_free_pick (
      .vec_i   (~valid_i),
      .onehot_o(free_onehot),
      .idx_o   (free_idx),
      .any_o   (free_any)
  );

  agl_pick_lowest #(
      .N(ENTRIES)
  ) u_old_pick (
      .vec_i   (~used_q),
      .onehot_o(old_onehot),
      .idx_o   (old_idx),
      .any_o   (old_any)
  );

  always_comb begin
    if (free_any) begin
      victim_o = free_onehot;
    end else if (old_any) begin
      victim_o = old_onehot;
    end else begin
      victim_o    = '0;
      victim_o[0] = 1'b1;
    end
  end

  `AGL_ASSERT(a_victim_onehot, $onehot(victim_o))
  `AGL_ASSERT(a_victim_index, free_any ? victim_o[free_idx] : (!old_any || victim_o[old_idx]))

endmodule
