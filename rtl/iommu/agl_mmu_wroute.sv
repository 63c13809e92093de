// ============================================================================
// agl_mmu_wroute.sv : write data router, W beats forwarded or drained
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_wroute
  import agl_mmu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    route_valid_i,
    input  wroute_t route_i,
    output logic    route_ready_o,

    input  logic       up_wvalid_i,
    input  line_data_t up_wdata_i,
    input  line_strb_t up_wstrb_i,
    input  logic       up_wlast_i,
    output logic       up_wready_o,

    output logic       dn_wvalid_o,
    output line_data_t dn_wdata_o,
    output line_strb_t dn_wstrb_o,
    output logic       dn_wlast_o,
    input  logic       dn_wready_i,

    output logic drop_done_o
);

  // Decisions queued behind the current write
  localparam int unsigned ROUTE_DEPTH = 4;
  localparam int unsigned ROUTE_COUNT_WIDTH = $clog2(ROUTE_DEPTH + 1);

  typedef struct packed {
    line_data_t data;
    line_strb_t strb;
    logic       last;
  } w_beat_t;

  // ==========================================================================
  // Decision queue
  // ==========================================================================

  logic                             route_fire;
  logic                             fifo_push;
  logic                             fifo_pop;
  logic                             fifo_full;
  logic                             fifo_empty;
  wroute_t                          fifo_head;
  logic     [ROUTE_COUNT_WIDTH-1:0] decision_count;

  logic                             cur_valid_q;
  logic                             cur_valid_d;
  logic                             cur_forward_q;
  logic                             cur_forward_d;
  axi_len_t                         cur_left_q;
  axi_len_t                         cur_left_d;
  logic                             cur_last;
  logic                             cur_free;

  logic                             wready_q;
  logic                             up_fire;

  assign route_fire    = route_valid_i && route_ready_o;
  assign route_ready_o = !fifo_full;

  assign up_fire       = up_wvalid_i && wready_q;
  assign cur_last      = (cur_left_q == '0);
  assign cur_free      = !cur_valid_q || (up_fire && cur_last);

  // A decision goes straight to the current write when nothing waits ahead
  assign fifo_pop      = cur_free && !fifo_empty;
  assign fifo_push     = route_fire && !(cur_free && fifo_empty);

  agl_fifo #(
      .WIDTH($bits(wroute_t)),
      .DEPTH(ROUTE_DEPTH)
  ) u_decisions (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push),
      .data_i (route_i),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .count_o(decision_count)
  );

  always_comb begin
    cur_valid_d   = cur_valid_q;
    cur_forward_d = cur_forward_q;
    cur_left_d    = cur_left_q;

    if (cur_free) begin
      if (!fifo_empty) begin
        cur_valid_d   = 1'b1;
        cur_forward_d = fifo_head.forward;
        cur_left_d    = fifo_head.len;
      end else if (route_fire) begin
        cur_valid_d   = 1'b1;
        cur_forward_d = route_i.forward;
        cur_left_d    = route_i.len;
      end else begin
        cur_valid_d = 1'b0;
      end
    end else if (up_fire) begin
      cur_left_d = cur_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_forward_q <= 1'b0;
      cur_left_q    <= '0;
    end else begin
      cur_valid_q   <= cur_valid_d;
      cur_forward_q <= cur_forward_d;
      cur_left_q    <= cur_left_d;
    end
  end

  // ==========================================================================
  // Downstream beat buffer
  // ==========================================================================

  logic    fwd_fire;
  logic    dn_fire;
  logic    main_valid_q;
  logic    main_valid_d;
  logic    skid_valid_q;
  logic    skid_valid_d;
  w_beat_t main_beat_q;
  w_beat_t skid_beat_q;
  w_beat_t up_beat;

  assign fwd_fire     = up_fire && cur_forward_q;
  assign dn_fire      = dn_wvalid_o && dn_wready_i;

  assign up_beat.data = up_wdata_i;
  assign up_beat.strb = up_wstrb_i;
  assign up_beat.last = up_wlast_i;

  always_comb begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (dn_fire || !main_valid_q) begin
      main_valid_d = skid_valid_q || fwd_fire;
      skid_valid_d = 1'b0;
    end else if (fwd_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dn_fire || !main_valid_q) begin
      main_beat_q <= skid_valid_q ? skid_beat_q : up_beat;
    end
    if (fwd_fire && main_valid_q && !dn_fire) begin
      skid_beat_q <= up_beat;
    end
  end

  assign dn_wvalid_o = main_valid_q;
  assign dn_wdata_o  = main_beat_q.data;
  assign dn_wstrb_o  = main_beat_q.strb;
  assign dn_wlast_o  = main_beat_q.last;

  // ==========================================================================
  // Upstream ready and drain pulse
  // ==========================================================================

  logic drop_done_q;

  // A dropped beat needs no buffer room, so only a forwarded one waits for it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wready_q    <= 1'b0;
      drop_done_q <= 1'b0;
    end else begin
      wready_q    <= cur_valid_d && (!cur_forward_d || !skid_valid_d);
      drop_done_q <= up_fire && !cur_forward_q && cur_last;
    end
  end

  assign up_wready_o = wready_q;
  assign drop_done_o = drop_done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_route, route_valid_i, route_ready_o, route_i)
  `AGL_ASSERT_HANDSHAKE(a_up_w, up_wvalid_i, up_wready_o, up_beat)
  `AGL_ASSERT_HANDSHAKE(a_dn_w, dn_wvalid_o, dn_wready_i, main_beat_q)
  `AGL_ASSERT_KNOWN(a_route_known, route_valid_i, route_i)
  `AGL_ASSERT(a_ready_has_decision, up_wready_o |-> cur_valid_q)
  `AGL_ASSERT(a_queue_behind_current, (decision_count != '0) |-> cur_valid_q)
  `AGL_ASSERT(a_wlast_matches_len, up_fire |-> (up_wlast_i == cur_last))
  `AGL_ASSERT(a_no_skid_overrun, fwd_fire |-> !skid_valid_q)
  `AGL_COVER(c_bypass_decision, route_fire && cur_free && fifo_empty)
  `AGL_COVER(c_decisions_full, fifo_full && route_valid_i)
  `AGL_COVER(c_drop_beat, up_fire && !cur_forward_q)
  `AGL_COVER(c_skid_used, skid_valid_q)

endmodule
