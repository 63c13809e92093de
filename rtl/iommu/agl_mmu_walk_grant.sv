// ============================================================================
// agl_mmu_walk_grant.sv : walk request join and slot allocation
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_walk_grant
  import agl_mmu_pkg::*;
#(
    parameter  int unsigned WALKS      = 8,
    localparam int unsigned SLOT_WIDTH = (WALKS > 1) ? $clog2(WALKS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      req_valid_i[2],
    input walk_req_t req_i      [2],
    input logic      ar_first_i,

    input logic    [WALKS-1:0] busy_i,
    input logic    [WALKS-1:0] live_i,
    input device_t             slot_device_i[WALKS],
    input iova_t               slot_iova_i  [WALKS],

    output logic                     grant_o        [2],
    output logic [WALK_ID_WIDTH-1:0] grant_slot_o,
    output logic                     alloc_o,
    output logic [        WALKS-1:0] alloc_vec_o,
    output logic                     alloc_channel_o
);

  localparam int unsigned CH_AW = 0;
  localparam int unsigned CH_AR = 1;

  // ==========================================================================
  // Join match
  // ==========================================================================
  // The whole page number above bit 12 is compared, so an IOVA with bits
  // 63:48 set never takes the result of a walk that had them clear.

  logic [     WALKS-1:0] join_hit   [2];
  logic [     WALKS-1:0] join_onehot[2];
  logic [SLOT_WIDTH-1:0] join_slot  [2];
  logic                  join_found [2];

  for (genvar ch = 0; ch < 2; ch++) begin : g_channel
    for (genvar slot = 0; slot < WALKS; slot++) begin : g_slot
      assign join_hit[ch][slot] = live_i[slot] && !req_i[ch].no_join &&
          (slot_device_i[slot] == req_i[ch].device) &&
          (slot_iova_i[slot][IOVA_WIDTH-1:PAGE_OFFSET_WIDTH] ==
           req_i[ch].iova[IOVA_WIDTH-1:PAGE_OFFSET_WIDTH]);
    end

    agl_pick_lowest #(
        .N(WALKS)
    ) u_join_pick (
        .vec_i   (join_hit[ch]),
        .onehot_o(join_onehot[ch]),
        .idx_o   (join_slot[ch]),
        .any_o   (join_found[ch])
    );
  end

  // ==========================================================================
  // Free slot
  // ==========================================================================

  logic [     WALKS-1:0] free_onehot;
  logic [SLOT_WIDTH-1:0] free_slot;
  logic                  free_any;

  agl_pick_lowest #(
      .N(WALKS)
  ) u_free_pick (
      .vec_i   (~busy_i),
      .onehot_o(free_onehot),
      .idx_o   (free_slot),
      .any_o   (free_any)
  );

  // ==========================================================================
  // Grant
  // ==========================================================================
  // The older candidate goes first, and the younger one is granted only
  // when the older can neither join nor take a slot

  logic can_grant[2];
  logic older;
  logic younger;
  logic granted;

  assign can_grant[CH_AW] = req_valid_i[CH_AW] && (join_found[CH_AW] || free_any);
  assign can_grant[CH_AR] = req_valid_i[CH_AR] && (join_found[CH_AR] || free_any);

  assign older = ar_first_i;
  assign younger = !ar_first_i;

  always_comb begin
    granted = older;
    if (!can_grant[older]) begin
      granted = younger;
    end

    grant_o[CH_AW]   = 1'b0;
    grant_o[CH_AR]   = 1'b0;
    grant_o[granted] = can_grant[granted];

    alloc_o          = can_grant[granted] && !join_found[granted];
    alloc_vec_o      = alloc_o ? free_onehot : '0;
    alloc_channel_o  = granted;
    grant_slot_o     = WALK_ID_WIDTH'(join_found[granted] ? join_slot[granted] : free_slot);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_one_grant, !(grant_o[CH_AW] && grant_o[CH_AR]))
  `AGL_ASSERT(a_grant_requested,
              (!grant_o[CH_AW] || req_valid_i[CH_AW]) && (!grant_o[CH_AR] || req_valid_i[CH_AR]))
  `AGL_ASSERT(a_alloc_free, (alloc_vec_o & busy_i) == '0)
  `AGL_ASSERT(a_alloc_onehot, $onehot0(alloc_vec_o))
  `AGL_ASSERT(
      a_join_live,
      (grant_o[CH_AW] || grant_o[CH_AR]) && !alloc_o |-> ((join_onehot[granted] & live_i) == join_onehot[granted]) && live_i[grant_slot_o[SLOT_WIDTH-1:0]])

endmodule
