// ============================================================================
// agl_mmu_txq_walk.sv : oldest-first walk request of one queue
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_txq_walk
  import agl_mmu_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter bit IS_WRITE = 1'b1,
    localparam int unsigned INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [      DEPTH-1:0] waiting_i,
    input logic     [INDEX_WIDTH-1:0] head_index_i,
    input logic     [      DEPTH-1:0] free_i,
    input up_addr_t                   info_i      [DEPTH],
    input logic     [      DEPTH-1:0] no_join_i,

    output logic                        req_valid_o,
    output walk_req_t                   req_o,
    output logic      [INDEX_WIDTH-1:0] req_index_o,
    input  logic                        grant_i,
    output logic                        grant_apply_o
);

  typedef logic [DEPTH-1:0] entry_vec_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  function automatic entry_vec_t onehot(index_t index);
    return entry_vec_t'(1) << index;
  endfunction

  // ==========================================================================
  // Oldest waiting entry
  // ==========================================================================
  // Entries from the head up to the top index are older than those that
  // wrapped below the head.

  logic       req_valid_q;
  index_t     req_index_q;
  walk_req_t  req_q;
  logic       req_stale_q;
  entry_vec_t held;
  entry_vec_t candidates;
  entry_vec_t head_onward;
  entry_vec_t onward_onehot;
  entry_vec_t wrapped_onehot;
  index_t     onward_index;
  index_t     wrapped_index;
  logic       onward_any;
  logic       wrapped_any;
  index_t     pick_index;
  logic       load;

  assign held        = req_valid_q ? onehot(req_index_q) : '0;
  assign candidates  = waiting_i & ~held;
  assign head_onward = ~(onehot(head_index_i) - entry_vec_t'(1));

  agl_pick_lowest #(
      .N(DEPTH)
  ) u_pick_onward (
      .vec_i   (candidates & head_onward),
      .onehot_o(onward_onehot),
      .idx_o   (onward_index),
      .any_o   (onward_any)
  );

  agl_pick_lowest #(
      .N(DEPTH)
  ) u_pick_wrapped (
      .vec_i   (candidates),
      .onehot_o(wrapped_onehot),
      .idx_o   (wrapped_index),
      .any_o   (wrapped_any)
  );

  assign pick_index = onward_any ? onward_index : wrapped_index;

  // ==========================================================================
  // Request register
  // ==========================================================================
  // The request is held until granted. If its entry leaves first
  // (terminated by containment) the request stays up and the grant is
  // ignored, so the request never drops without a grant.

  assign load = !req_valid_q || grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_index_q <= '0;
      req_stale_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= wrapped_any;
      req_index_q <= pick_index;
      req_stale_q <= 1'b0;
    end else if (free_i[req_index_q]) begin
      req_stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q.device     <= info_i[pick_index].device;
      req_q.iova       <= info_i[pick_index].addr;
      req_q.kind.write <= IS_WRITE;
      req_q.kind.priv  <= info_i[pick_index].prot[0];
      req_q.no_join    <= no_join_i[pick_index];
    end
  end

  assign req_valid_o   = req_valid_q;
  assign req_o         = req_q;
  assign req_index_o   = req_index_q;
  assign grant_apply_o = req_valid_q && grant_i && !req_stale_q && !free_i[req_index_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic unused_onehot;

  assign unused_onehot = ^{onward_onehot, wrapped_onehot};

  `AGL_ASSERT_HANDSHAKE(a_req, req_valid_o, grant_i, {req_o, req_index_o})
  `AGL_ASSERT(a_grant_requested, grant_i |-> req_valid_o)
  `AGL_ASSERT(a_pick_stays, load && wrapped_any |-> !free_i[pick_index])
  `AGL_COVER(c_stale, req_valid_q && req_stale_q)
  `AGL_COVER(c_wrapped, load && !onward_any && wrapped_any)

endmodule
