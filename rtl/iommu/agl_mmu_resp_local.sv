// ============================================================================
// agl_mmu_resp_local.sv : local error responses in per-ID order
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_resp_local
  import agl_mmu_pkg::*;
#(
    parameter int unsigned LOCAL_RSP   = 8,
    parameter bit          IS_READ     = 1'b0,
    parameter int unsigned COUNT_WIDTH = 9,
    parameter int unsigned INFLIGHT    = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         push_valid_i,
    input  local_rsp_t                   push_i,
    input  logic       [COUNT_WIDTH-1:0] push_ahead_i,
    output logic                         push_ready_o,

    input logic drained_i,

    input logic    done_i,
    input axi_id_t done_id_i,

    input logic    inflight_valid_i[INFLIGHT],
    input axi_id_t inflight_id_i   [INFLIGHT],

    input  axi_id_t port_id_i,
    output logic    port_hold_o,
    output logic    armed_next_o,

    input  axi_id_t head_id_i,
    input  logic    head_pending_i,
    output logic    head_younger_o,

    output logic    local_valid_o,
    output axi_id_t local_id_o,
    output logic    local_first_o,
    output logic    local_last_o,
    input  logic    local_take_i
);

  localparam int unsigned SLOT_WIDTH = (LOCAL_RSP > 1) ? $clog2(LOCAL_RSP) : 1;
  localparam int unsigned SLOT_COUNT_WIDTH = $clog2(LOCAL_RSP + 1);

  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic [LOCAL_RSP-1:0] slot_vec_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // ==========================================================================
  // Entry state
  // ==========================================================================
  // An entry waits while its ahead count, the forwarded responses of its ID
  // that are older and not yet delivered upstream, is nonzero, and while an
  // older local entry of its ID is still present.

  slot_vec_t valid_q;
  slot_vec_t valid_d;
  axi_id_t   id_q           [LOCAL_RSP];
  count_t    ahead_q        [LOCAL_RSP];
  count_t    ahead_d        [LOCAL_RSP];
  slot_vec_t older_q        [LOCAL_RSP];
  slot_vec_t older_d        [LOCAL_RSP];
  slot_vec_t drained;

  logic      push_fire;
  logic      push_ready_q;
  slot_vec_t push_oh;
  slot_t     push_slot;
  logic      push_slot_any;
  slot_vec_t push_same_id;
  slot_vec_t done_match;
  slot_vec_t ahead_zero;
  slot_vec_t free_oh;

  logic      active_valid_q;
  slot_t     active_slot_q;
  slot_vec_t active_oh;

  assign push_fire = push_valid_i && push_ready_o;

  agl_pick_lowest #(
      .N(LOCAL_RSP)
  ) u_pick_free (
      .vec_i   (~valid_q),
      .onehot_o(push_oh),
      .idx_o   (push_slot),
      .any_o   (push_slot_any)
  );

  assign active_oh = active_valid_q ? slot_vec_t'(1) << active_slot_q : '0;
  assign free_oh   = (local_take_i && local_last_o) ? active_oh : '0;

  always_comb begin
    for (int unsigned i = 0; i < LOCAL_RSP; i++) begin
      push_same_id[i] = (id_q[i] == push_i.id);
      done_match[i]   = done_i && valid_q[i] && (id_q[i] == done_id_i);
      ahead_zero[i]   = (ahead_q[i] == '0);
    end
  end

  assign valid_d = (valid_q & ~free_oh) | (push_fire ? push_oh : '0);

  always_comb begin
    for (int unsigned i = 0; i < LOCAL_RSP; i++) begin
      if (push_fire && push_oh[i]) begin
        older_d[i] = valid_q & ~free_oh & push_same_id;
        ahead_d[i] = push_ahead_i;
      end else begin
        older_d[i] = older_q[i] & ~free_oh;
        ahead_d[i] = done_match[i] ? ahead_q[i] - 1'b1 : ahead_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      push_ready_q <= 1'b0;
      for (int unsigned i = 0; i < LOCAL_RSP; i++) begin
        ahead_q[i] <= '0;
        older_q[i] <= '0;
      end
    end else begin
      valid_q      <= valid_d;
      push_ready_q <= (valid_d != '1);
      for (int unsigned i = 0; i < LOCAL_RSP; i++) begin
        ahead_q[i] <= ahead_d[i];
        older_q[i] <= older_d[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_fire) begin
      id_q[push_slot] <= push_i.id;
    end
  end

  assign push_ready_o = push_ready_q;

  // ==========================================================================
  // Drained writes
  // ==========================================================================
  // Dropped writes finish draining in the order they were terminated, so a
  // queue of slot numbers tells which entry each drain belongs to.

  if (!IS_READ) begin : g_drain
    slot_vec_t                        drained_q;
    slot_t                            drain_slot;
    logic                             drain_empty;
    logic                             drain_full;
    logic      [SLOT_COUNT_WIDTH-1:0] drain_count;

    agl_fifo #(
        .WIDTH(SLOT_WIDTH),
        .DEPTH(LOCAL_RSP)
    ) u_drain_order (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push_fire),
        .data_i (push_slot),
        .full_o (drain_full),
        .pop_i  (drained_i),
        .data_o (drain_slot),
        .empty_o(drain_empty),
        .count_o(drain_count)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drained_q <= '0;
      end else begin
        drained_q <= (drained_q & ~(push_fire ? push_oh : '0)) |
                     (drained_i ? slot_vec_t'(1) << drain_slot : '0);
      end
    end

    assign drained = drained_q;

    `AGL_ASSERT(a_drain_known_write, drained_i |-> !drain_empty)
    `AGL_ASSERT(a_drain_order_room, push_fire |-> !drain_full)
    `AGL_ASSERT(a_drain_valid_slot, drained_i |-> valid_q[drain_slot])
    `AGL_ASSERT(a_drain_count, int'(drain_count) <= $countones(valid_q))
  end else begin : g_no_drain
    logic unused_drained;
    assign unused_drained = drained_i;
    assign drained        = '1;
  end

  // ==========================================================================
  // Response pick
  // ==========================================================================
  // One entry sends at a time. A new one is picked in the cycle the current
  // one sends its last beat, so local responses can go back to back.

  slot_vec_t eligible;
  slot_vec_t pick_oh;
  slot_t     pick_slot;
  logic      pick_valid;
  logic      pick_open;
  logic      pick_fire;
  axi_len_t  beat_q;
  slot_vec_t older_none;

  always_comb begin
    for (int unsigned i = 0; i < LOCAL_RSP; i++) begin
      older_none[i] = (older_q[i] == '0);
    end
  end

  assign eligible  = valid_q & older_none & ahead_zero & drained & ~active_oh;
  assign pick_open = !active_valid_q || (local_take_i && local_last_o);
  assign pick_fire = pick_open && pick_valid;

  agl_rr_arb #(
      .N(LOCAL_RSP)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (pick_open),
      .gnt_o      (pick_oh),
      .gnt_idx_o  (pick_slot),
      .gnt_valid_o(pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_valid_q <= 1'b0;
      active_slot_q  <= '0;
      beat_q         <= '0;
    end else if (pick_open) begin
      active_valid_q <= pick_valid;
      active_slot_q  <= pick_slot;
      beat_q         <= '0;
    end else if (local_take_i) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  assign local_valid_o = active_valid_q;
  assign local_id_o    = id_q[active_slot_q];
  assign local_first_o = (beat_q == '0);

  if (IS_READ) begin : g_burst
    axi_len_t len_q[LOCAL_RSP];

    always_ff @(posedge clk_i) begin
      if (push_fire) begin
        len_q[push_slot] <= push_i.len;
      end
    end

    assign local_last_o = (beat_q == len_q[active_slot_q]);
  end else begin : g_single
    logic unused_len;
    assign unused_len   = ^push_i.len;
    assign local_last_o = 1'b1;
  end

  // ==========================================================================
  // Downstream hold
  // ==========================================================================
  // A downstream response is younger than a local entry of its ID when the
  // entry's ahead count is no more than the responses of that ID already
  // taken in and not yet delivered. Such a response must not be taken, and
  // READY is a flop, so while any entry is close to that point (armed) READY
  // is raised only for a response already seen at the port and found older.

  typedef logic [$clog2(INFLIGHT + 2)-1:0] inflight_count_t;

  function automatic inflight_count_t inflight_of(axi_id_t id);
    inflight_count_t count;
    count = '0;
    for (int unsigned k = 0; k < INFLIGHT; k++) begin
      count += inflight_count_t'(inflight_valid_i[k] && (inflight_id_i[k] == id));
    end
    return count;
  endfunction

  inflight_count_t port_inflight;
  slot_vec_t       port_vec;
  slot_vec_t       armed_vec;
  slot_vec_t       head_vec;

  assign port_inflight = inflight_of(port_id_i);

  // One more response may be taken at this edge, hence the margin of one. An
  // entry pushed at this edge needs no arming yet, because no response of a
  // transaction forwarded after it can reach the port before the next cycle.
  always_comb begin
    for (int unsigned i = 0; i < LOCAL_RSP; i++) begin
      port_vec[i] = valid_q[i] && (id_q[i] == port_id_i) && (ahead_q[i] <= count_t'(port_inflight));
      armed_vec[i] = valid_q[i] && (ahead_q[i] <= count_t'(inflight_of(id_q[i])) + 1'b1);
      head_vec[i]  = valid_q[i] && (id_q[i] == head_id_i) &&
                     (ahead_zero[i] || (head_pending_i && (ahead_q[i] == count_t'(1))));
    end
  end

  assign port_hold_o    = (port_vec != '0);
  assign armed_next_o   = (armed_vec != '0);
  assign head_younger_o = (head_vec != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_push, push_valid_i, push_ready_o, push_i)
  `AGL_ASSERT_KNOWN(a_push_known, push_valid_i, push_i)
  `AGL_ASSERT(a_push_has_slot, push_fire |-> push_slot_any)
  `AGL_ASSERT(a_ahead_no_underflow, (done_match & ahead_zero) == '0)
  `AGL_ASSERT(a_pick_in_order, pick_fire |-> ahead_zero[pick_slot] && older_none[pick_slot])
  `AGL_ASSERT(a_pick_onehot, pick_fire |-> (pick_oh == (slot_vec_t'(1) << pick_slot)))
  `AGL_ASSERT(a_active_valid, active_valid_q |-> valid_q[active_slot_q])
  `AGL_ASSERT(a_active_ready, active_valid_q |-> ahead_zero[active_slot_q])
  `AGL_ASSERT(a_take_active, local_take_i |-> local_valid_o)
  `AGL_ASSERT(a_older_valid, push_fire |-> ((older_d[push_slot] & ~valid_q) == '0))

  // Two live entries of one ID are ordered exactly one way
  for (genvar i = 0; i < LOCAL_RSP; i++) begin : g_order_check
    for (genvar j = i + 1; j < LOCAL_RSP; j++) begin : g_pair
      `AGL_ASSERT(
          a_pair_ordered,
          (valid_q[i] && valid_q[j] && (id_q[i] == id_q[j])) |-> (older_q[i][j] != older_q[j][i]))
      `AGL_ASSERT(a_pair_same_id,
                  (valid_q[i] && older_q[i][j]) |-> valid_q[j] && (id_q[i] == id_q[j]))
      `AGL_ASSERT(a_pair_same_id_back,
                  (valid_q[j] && older_q[j][i]) |-> valid_q[i] && (id_q[i] == id_q[j]))
    end
  end

  `AGL_COVER(c_local_full, valid_q == '1)
  `AGL_COVER(c_back_to_back, local_take_i && local_last_o && pick_valid)
  `AGL_COVER(c_port_hold, port_hold_o)
  `AGL_COVER(c_armed, armed_next_o)
  `AGL_COVER(c_same_id_locals, push_fire && ((valid_q & push_same_id) != '0))

endmodule
