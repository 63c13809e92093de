// ============================================================================
// agl_b_slots.sv : write completion counters and B response order
// ============================================================================

`include "agl_assert.svh"

module agl_b_slots
  import agl_pkg::*;
#(
    parameter int unsigned B_SLOTS = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic accept_i,
    output logic accept_ok_next_o,

    input  logic    alloc_i,
    input  axi_id_t alloc_id_i,
    output logic    alloc_avail_o,
    output bslot_t  alloc_slot_o,

    input logic   line_valid_i,
    input bslot_t line_slot_i,
    input logic   line_last_i,
    input logic   line_error_i,

    input logic   bdone_ord_valid_i,
    input bdone_t bdone_ord_i,
    input logic   bdone_rec_valid_i,
    input bdone_t bdone_rec_i,

    output axi_id_t       s_axi_bid_o,
    output logic    [1:0] s_axi_bresp_o,
    output logic          s_axi_bvalid_o,
    input  logic          s_axi_bready_i,

    output logic idle_o
);

  // ==========================================================================
  // Local widths
  // ==========================================================================

  localparam int unsigned SLOT_WIDTH = $clog2(B_SLOTS);
  localparam int unsigned SLOT_CREDIT_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned COUNT_WIDTH = REC_WIDTH + 1;
  localparam int unsigned IDS = 2 ** ID_WIDTH;
  localparam int unsigned BRESP_WIDTH = 2;

  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic [SLOT_CREDIT_WIDTH-1:0] slot_credit_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [B_SLOTS-1:0] slot_vec_t;

  // ==========================================================================
  // Slot state
  // ==========================================================================
  // A slot is open from its AW until its B enters the output buffer. The head
  // flag marks the oldest open slot of an ID, and complete marks a slot whose
  // lines are all made and done.

  slot_vec_t    open_q;
  slot_vec_t    open_d;
  slot_vec_t    head_q;
  slot_vec_t    head_d;
  slot_vec_t    last_q;
  slot_vec_t    last_d;
  slot_vec_t    error_q;
  slot_vec_t    error_d;
  slot_vec_t    complete_q;
  slot_vec_t    complete_d;
  slot_vec_t    next_valid_q;
  slot_vec_t    next_valid_d;
  count_t       count_q      [B_SLOTS];
  count_t       count_d      [B_SLOTS];
  axi_id_t      id_q         [B_SLOTS];
  slot_t        next_q       [B_SLOTS];
  slot_t        tail_q       [    IDS];

  slot_credit_t credits_q;
  slot_credit_t credits_d;
  logic         credits_zero;
  logic         credits_one;

  logic         link_valid_q;
  slot_t        link_slot_q;
  axi_id_t      link_id_q;

  // ==========================================================================
  // Slot pool
  // ==========================================================================
  // Free slot numbers sit in a ring that starts full, so taking and returning
  // a slot needs no search.

  slot_t        free_ring_q  [B_SLOTS];
  slot_t        free_rd_q;
  slot_t        free_wr_q;
  slot_credit_t free_count_q;
  slot_credit_t free_count_d;
  logic         free_avail_q;
  slot_t        free_idx;
  logic         b_port_fire;
  logic         send_fire;
  slot_t        send_idx;

  assign free_idx      = free_ring_q[free_rd_q];
  assign free_count_d  = free_count_q - slot_credit_t'(alloc_i) + slot_credit_t'(send_fire);
  assign alloc_avail_o = free_avail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < B_SLOTS; s++) begin
        free_ring_q[s] <= slot_t'(s);
      end
      free_rd_q    <= '0;
      free_wr_q    <= '0;
      free_count_q <= slot_credit_t'(B_SLOTS);
      free_avail_q <= 1'b1;
    end else begin
      if (send_fire) begin
        free_ring_q[free_wr_q] <= send_idx;
        free_wr_q              <= free_wr_q + slot_t'(1);
      end
      if (alloc_i) begin
        free_rd_q <= free_rd_q + slot_t'(1);
      end
      free_count_q <= free_count_d;
      free_avail_q <= free_count_d != '0;
    end
  end

  assign alloc_slot_o = bslot_t'(free_idx);

  // Port credits run from AW acceptance to the B handshake, so at most
  // B_SLOTS writes are open at the port. AWs in the skid buffer hold a credit
  // but no slot yet, and a slot is freed as soon as its B is buffered.
  assign b_port_fire = s_axi_bvalid_o && s_axi_bready_i;
  assign credits_d = credits_q - slot_credit_t'(accept_i) + slot_credit_t'(b_port_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= slot_credit_t'(B_SLOTS);
    end else begin
      credits_q <= credits_d;
    end
  end

  // The front end registers AWREADY from this, so the zero test of the next
  // count is decoded from credits_q and the two handshakes, not from the sum
  assign credits_zero     = credits_q == '0;
  assign credits_one      = credits_q == slot_credit_t'(1);
  assign accept_ok_next_o = !((credits_zero && (accept_i == b_port_fire)) ||
                              (credits_one && accept_i && !b_port_fire));

  // ==========================================================================
  // B pick
  // ==========================================================================
  // The request vector is an AND of flops. A send promotes the next slot of
  // the same ID in the same cycle, so one ID can send on every cycle.

  slot_vec_t send_req;
  slot_vec_t send_gnt;
  slot_vec_t send_oh;
  logic      send_valid;
  logic      b_ready;
  axi_id_t   send_id;
  logic      send_error;
  slot_t     send_next;
  logic      send_next_valid;

  assign send_req = head_q & complete_q;

  agl_b_pick #(
      .N(B_SLOTS)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (send_req),
      .advance_i  (b_ready),
      .gnt_o      (send_gnt),
      .gnt_idx_o  (send_idx),
      .gnt_valid_o(send_valid)
  );

  assign send_fire = send_valid && b_ready;
  assign send_oh   = send_fire ? send_gnt : '0;

  // Slot fields selected by the one-hot grant as AND-OR trees
  slot_vec_t id_column  [  ID_WIDTH];
  slot_vec_t next_column[SLOT_WIDTH];

  for (genvar slot = 0; slot < B_SLOTS; slot++) begin : g_column
    for (genvar bit_pos = 0; bit_pos < ID_WIDTH; bit_pos++) begin : g_id
      assign id_column[bit_pos][slot] = id_q[slot][bit_pos];
    end
    for (genvar bit_pos = 0; bit_pos < SLOT_WIDTH; bit_pos++) begin : g_next
      assign next_column[bit_pos][slot] = next_q[slot][bit_pos];
    end
  end

  for (genvar bit_pos = 0; bit_pos < ID_WIDTH; bit_pos++) begin : g_send_id
    assign send_id[bit_pos] = |(send_gnt & id_column[bit_pos]);
  end

  for (genvar bit_pos = 0; bit_pos < SLOT_WIDTH; bit_pos++) begin : g_send_next
    assign send_next[bit_pos] = |(send_gnt & next_column[bit_pos]);
  end

  assign send_error      = |(send_gnt & error_q);
  assign send_next_valid = |(send_gnt & next_valid_q);

  // ==========================================================================
  // B output buffer
  // ==========================================================================

  logic [ID_WIDTH+BRESP_WIDTH-1:0] b_in;
  logic [ID_WIDTH+BRESP_WIDTH-1:0] b_out;

  assign b_in = {send_id, send_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY};

  agl_skid #(
      .WIDTH(ID_WIDTH + BRESP_WIDTH)
  ) u_b_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (send_valid),
      .ready_o    (b_ready),
      .accept_en_i(1'b1),
      .data_i     (b_in),
      .valid_o    (s_axi_bvalid_o),
      .ready_i    (s_axi_bready_i),
      .data_o     (b_out)
  );

  assign s_axi_bid_o   = b_out[ID_WIDTH+BRESP_WIDTH-1:BRESP_WIDTH];
  assign s_axi_bresp_o = b_out[BRESP_WIDTH-1:0];

  // ==========================================================================
  // Same-ID link
  // ==========================================================================
  // The link is made one cycle after the slot is taken. A new slot cannot
  // complete that early, because its first line is still being assembled.
  // The tail table is never cleared, so a stale tail is recognised by its
  // slot being closed, reused by another ID, or the new slot itself.

  slot_t tail;
  logic  tail_live;

  assign tail = tail_q[link_id_q];
  assign tail_live = open_q[tail] && (id_q[tail] == link_id_q) && (tail != link_slot_q) && !send_oh[tail];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_slot_q  <= '0;
      link_id_q    <= '0;
    end else begin
      link_valid_q <= alloc_i;
      if (alloc_i) begin
        link_slot_q <= free_idx;
        link_id_q   <= alloc_id_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < IDS; i++) begin
        tail_q[i] <= '0;
      end
    end else if (link_valid_q) begin
      tail_q[link_id_q] <= link_slot_q;
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================

  slot_t     line_slot;
  slot_t     order_slot;
  slot_t     record_slot;
  slot_vec_t line_hit;
  slot_vec_t order_hit;
  slot_vec_t record_hit;
  slot_vec_t alloc_oh;
  slot_vec_t promote_oh;
  slot_vec_t link_tail_oh;
  slot_vec_t link_head_oh;
  slot_vec_t underflow;

  assign line_slot = slot_t'(line_slot_i);
  assign order_slot = slot_t'(bdone_ord_i.bslot);
  assign record_slot = slot_t'(bdone_rec_i.bslot);

  assign line_hit = line_valid_i ? slot_vec_t'(1) << line_slot : '0;
  assign order_hit = bdone_ord_valid_i ? slot_vec_t'(1) << order_slot : '0;
  assign record_hit = bdone_rec_valid_i ? slot_vec_t'(1) << record_slot : '0;
  assign alloc_oh = alloc_i ? slot_vec_t'(1) << free_idx : '0;
  assign promote_oh = (send_fire && send_next_valid) ? slot_vec_t'(1) << send_next : '0;
  assign link_tail_oh = (link_valid_q && tail_live) ? slot_vec_t'(1) << tail : '0;
  assign link_head_oh = (link_valid_q && !tail_live) ? slot_vec_t'(1) << link_slot_q : '0;

  // A new slot clears every flag. The sent slot hands its head flag to its
  // successor, and the slot taken last cycle is either linked behind its
  // ID's tail or becomes the head itself.
  assign open_d = (open_q & ~send_oh) | alloc_oh;
  assign head_d = ((head_q & ~send_oh) | promote_oh | link_head_oh) & ~alloc_oh;
  assign last_d = (last_q | (line_last_i ? line_hit : '0)) & ~alloc_oh;
  assign error_d = (error_q | (line_error_i ? line_hit : '0) | (bdone_ord_i.error ? order_hit : '0) |
                    (bdone_rec_i.error ? record_hit : '0)) & ~alloc_oh;
  assign next_valid_d = (next_valid_q | link_tail_oh) & ~alloc_oh;

  always_comb begin
    for (int unsigned s = 0; s < B_SLOTS; s++) begin
      if (alloc_oh[s]) begin
        count_d[s] = '0;
      end else begin
        count_d[s] = count_q[s] + count_t'(line_hit[s]) - count_t'(order_hit[s]) - count_t'(record_hit[s]);
      end
      underflow[s]  = ({1'b0, count_q[s]} + (COUNT_WIDTH + 1)'(line_hit[s])) <
                      ((COUNT_WIDTH + 1)'(order_hit[s]) + (COUNT_WIDTH + 1)'(record_hit[s]));
      complete_d[s] = open_d[s] && last_d[s] && (count_d[s] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      head_q       <= '0;
      last_q       <= '0;
      error_q      <= '0;
      complete_q   <= '0;
      next_valid_q <= '0;
      for (int unsigned s = 0; s < B_SLOTS; s++) begin
        count_q[s] <= '0;
      end
    end else begin
      open_q       <= open_d;
      head_q       <= head_d;
      last_q       <= last_d;
      error_q      <= error_d;
      complete_q   <= complete_d;
      next_valid_q <= next_valid_d;
      for (int unsigned s = 0; s < B_SLOTS; s++) begin
        count_q[s] <= count_d[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      id_q[free_idx] <= alloc_id_i;
    end
    if (link_valid_q && tail_live) begin
      next_q[tail] <= link_slot_q;
    end
  end

  assign idle_o = (credits_q == slot_credit_t'(B_SLOTS)) && !s_axi_bvalid_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_accept_ok, accept_i |-> !credits_zero)
  `AGL_ASSERT(a_accept_ok_next, accept_ok_next_o == (credits_d != '0))
  `AGL_ASSERT(a_alloc_avail, alloc_i |-> alloc_avail_o)
  `AGL_ASSERT(a_idle_pool, idle_o |-> (free_count_q == slot_credit_t'(B_SLOTS)))
  `AGL_ASSERT(a_pool_credits, free_count_q >= credits_q)
  `AGL_ASSERT(a_pool_free_open, (int'(free_count_q) + $countones(open_q)) == B_SLOTS)
  `AGL_ASSERT(a_pool_avail, alloc_avail_o == (open_q != '1))
  `AGL_ASSERT(a_credits_range, credits_q <= slot_credit_t'(B_SLOTS))
  `AGL_ASSERT(a_line_open, line_valid_i |-> open_q[line_slot])
  `AGL_ASSERT(a_bdone_ord_open, bdone_ord_valid_i |-> open_q[order_slot])
  `AGL_ASSERT(a_bdone_rec_open, bdone_rec_valid_i |-> open_q[record_slot])
  `AGL_ASSERT(a_count_underflow, underflow == '0)
  `AGL_ASSERT(a_send_ready, send_fire |-> $onehot(send_oh & head_q & complete_q & open_q))
  `AGL_ASSERT(a_alloc_closed, alloc_i |-> !open_q[free_idx])
  `AGL_ASSERT(a_promote_open,
              (send_fire && send_next_valid) |-> open_q[send_next] && !head_q[send_next])
  `AGL_ASSERT_HANDSHAKE(a_b_port, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `AGL_ASSERT_KNOWN(a_b_known, s_axi_bvalid_o, {s_axi_bid_o, s_axi_bresp_o})

endmodule
