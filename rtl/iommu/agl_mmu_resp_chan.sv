// ============================================================================
// agl_mmu_resp_chan.sv : one response channel, B or R
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_resp_chan
  import agl_mmu_pkg::*;
#(
    parameter int unsigned                     LOCAL_RSP     = 8,
    parameter int unsigned                     OUTSTANDING   = 256,
    parameter bit                              IS_READ       = 1'b0,
    parameter int unsigned                     PAYLOAD_WIDTH = 2,
    parameter logic        [PAYLOAD_WIDTH-1:0] LOCAL_PAYLOAD = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    fwd_i,
    input  axi_id_t fwd_id_i,
    input  logic    pending_i,
    output logic    room_o,

    input  logic       local_valid_i,
    input  local_rsp_t local_i,
    output logic       local_ready_o,
    input  logic       drained_i,

    input  logic                        dn_valid_i,
    input  axi_id_t                     dn_id_i,
    input  logic                        dn_last_i,
    input  logic    [PAYLOAD_WIDTH-1:0] dn_payload_i,
    output logic                        dn_ready_o,

    output logic                        up_valid_o,
    output axi_id_t                     up_id_o,
    output logic                        up_last_o,
    output logic    [PAYLOAD_WIDTH-1:0] up_payload_o,
    input  logic                        up_ready_i,

    input  logic drain_load_i,
    output logic drain_nonzero_o
);

  localparam int unsigned COUNT_WIDTH = $clog2(OUTSTANDING + 1);

  typedef struct packed {
    axi_id_t                  id;
    logic                     last;
    logic [PAYLOAD_WIDTH-1:0] payload;
  } beat_t;

  // ==========================================================================
  // Downstream input buffer
  // ==========================================================================
  // Two entries behind a registered READY, so one response a cycle passes.
  // A response is taken only when it is older than every waiting local
  // response of its ID, so the head never waits for a local response.

  localparam int unsigned INFLIGHT = 3;

  beat_t dn_beat;
  beat_t main_beat_q;
  beat_t skid_beat_q;
  logic  main_valid_q;
  logic  main_valid_d;
  logic  skid_valid_q;
  logic  skid_valid_d;
  logic  dn_ready_q;
  logic  dn_fire;
  logic  in_valid;
  logic  in_take;
  beat_t in_beat;
  logic  port_hold;
  logic  armed_next;

  assign dn_beat.id      = dn_id_i;
  assign dn_beat.last    = dn_last_i;
  assign dn_beat.payload = dn_payload_i;

  assign dn_fire         = dn_valid_i && dn_ready_q;
  assign in_valid        = main_valid_q;
  assign in_beat         = main_beat_q;

  always_comb begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (in_take || !main_valid_q) begin
      main_valid_d = skid_valid_q || dn_fire;
      skid_valid_d = 1'b0;
    end else if (dn_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  // While an entry is armed, READY waits one cycle to see which ID is offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      dn_ready_q   <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
      dn_ready_q   <= !skid_valid_d && (!armed_next || (dn_valid_i && !dn_fire && !port_hold));
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take || !main_valid_q) begin
      main_beat_q <= skid_valid_q ? skid_beat_q : dn_beat;
    end
    if (dn_fire && main_valid_q && !in_take) begin
      skid_beat_q <= dn_beat;
    end
  end

  assign dn_ready_o = dn_ready_q;

  // ==========================================================================
  // Counters and local responses
  // ==========================================================================

  logic                      out_valid_q;
  logic                      out_local_q;
  beat_t                     out_beat_q;
  logic                      up_fire;
  logic                      done;
  logic    [COUNT_WIDTH-1:0] push_ahead;
  logic                      head_pending;
  logic                      head_younger;
  logic                      inflight_valid[INFLIGHT];
  axi_id_t                   inflight_id   [INFLIGHT];
  logic                      local_valid;
  axi_id_t                   local_id;
  logic                      local_first;
  logic                      local_last;
  logic                      local_take;

  assign up_fire           = out_valid_q && up_ready_i;
  assign done              = up_fire && !out_local_q && out_beat_q.last;

  // Downstream responses taken in and not yet delivered, by their last beat
  assign inflight_valid[0] = main_valid_q && main_beat_q.last;
  assign inflight_id[0]    = main_beat_q.id;
  assign inflight_valid[1] = skid_valid_q && skid_beat_q.last;
  assign inflight_id[1]    = skid_beat_q.id;
  assign inflight_valid[2] = out_valid_q && !out_local_q && out_beat_q.last;
  assign inflight_id[2]    = out_beat_q.id;

  // The only response ahead of the buffer head is in the output register
  assign head_pending      = inflight_valid[2] && (out_beat_q.id == in_beat.id);

  agl_mmu_resp_count #(
      .OUTSTANDING(OUTSTANDING)
  ) u_count (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fwd_i          (fwd_i),
      .fwd_id_i       (fwd_id_i),
      .pending_i      (pending_i),
      .room_o         (room_o),
      .done_i         (done),
      .done_id_i      (out_beat_q.id),
      .query_id_i     (local_i.id),
      .query_count_o  (push_ahead),
      .drain_load_i   (drain_load_i),
      .drain_nonzero_o(drain_nonzero_o)
  );

  agl_mmu_resp_local #(
      .LOCAL_RSP  (LOCAL_RSP),
      .IS_READ    (IS_READ),
      .COUNT_WIDTH(COUNT_WIDTH),
      .INFLIGHT   (INFLIGHT)
  ) u_local (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (local_valid_i),
      .push_i          (local_i),
      .push_ahead_i    (push_ahead),
      .push_ready_o    (local_ready_o),
      .drained_i       (drained_i),
      .done_i          (done),
      .done_id_i       (out_beat_q.id),
      .inflight_valid_i(inflight_valid),
      .inflight_id_i   (inflight_id),
      .port_id_i       (dn_id_i),
      .port_hold_o     (port_hold),
      .armed_next_o    (armed_next),
      .head_id_i       (in_beat.id),
      .head_pending_i  (head_pending),
      .head_younger_o  (head_younger),
      .local_valid_o   (local_valid),
      .local_id_o      (local_id),
      .local_first_o   (local_first),
      .local_last_o    (local_last),
      .local_take_i    (local_take)
  );

  // ==========================================================================
  // Source select
  // ==========================================================================
  // The sources alternate when both are ready. Either may follow the other
  // at any beat, because beats of one ID never sit in both at once.

  logic  out_free;
  logic  take_local;
  logic  prefer_local_q;
  beat_t local_beat;

  assign out_free           = !out_valid_q || up_ready_i;
  assign take_local         = local_valid && (!in_valid || prefer_local_q);
  assign local_take         = out_free && take_local;
  assign in_take            = out_free && in_valid && !take_local;

  assign local_beat.id      = local_id;
  assign local_beat.last    = local_last;
  assign local_beat.payload = LOCAL_PAYLOAD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_local_q <= 1'b0;
    end else if (out_free && in_valid && local_valid) begin
      prefer_local_q <= !take_local;
    end
  end

  // ==========================================================================
  // Upstream output register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_local_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= in_take || local_take;
      out_local_q <= local_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (local_take) begin
      out_beat_q <= local_beat;
    end else if (in_take) begin
      out_beat_q <= in_beat;
    end
  end

  assign up_valid_o   = out_valid_q;
  assign up_id_o      = out_beat_q.id;
  assign up_last_o    = out_beat_q.last;
  assign up_payload_o = out_beat_q.payload;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_dn, dn_valid_i, dn_ready_o, dn_beat)
  `AGL_ASSERT_HANDSHAKE(a_up, up_valid_o, up_ready_i, out_beat_q)
  `AGL_ASSERT_KNOWN(a_dn_known, dn_valid_i, {dn_id_i, dn_last_i})
  `AGL_ASSERT_KNOWN(a_up_known, up_valid_o, {up_id_o, up_last_o})
  `AGL_ASSERT(a_one_source, !(local_take && in_take))

  // No local response while an older response of its ID is still upstream
  `AGL_ASSERT(
      a_local_after_older,
      (local_take && local_first) |-> !(out_valid_q && !out_local_q && (out_beat_q.id == local_id)))

  // A response taken in is never younger than a waiting local one of its ID
  `AGL_ASSERT(a_taken_older, in_valid |-> !head_younger)
  `AGL_ASSERT(a_younger_held, dn_fire |-> !port_hold)

  if (!IS_READ) begin : g_single_beat
    `AGL_ASSERT(a_b_single, dn_valid_i |-> dn_last_i)
  end

  `AGL_COVER(c_local_beside_dn, local_take && in_valid)
  `AGL_COVER(c_dn_held, dn_valid_i && port_hold && !dn_ready_o)
  `AGL_COVER(c_up_stall, up_valid_o && !up_ready_i && (local_valid || in_valid))
  `AGL_COVER(c_dn_after_local, in_take && out_valid_q && out_local_q)

endmodule
