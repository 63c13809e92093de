// ============================================================================
// agl_axi_front.sv : AXI write acceptance, line assembly and B responses
// ============================================================================

`include "agl_assert.svh"

module agl_axi_front
  import agl_pkg::*;
#(
    parameter int unsigned WR_TRACKERS  = 128,
    parameter int unsigned LINE_RECORDS = 256,
    parameter int unsigned B_SLOTS      = 256,
    parameter bit          RELAXED_EN   = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  axi_id_t          s_axi_awid_i,
    input  axi_addr_t        s_axi_awaddr_i,
    input  logic       [7:0] s_axi_awlen_i,
    input  logic       [2:0] s_axi_awsize_i,
    input  logic       [1:0] s_axi_awburst_i,
    input  logic             s_axi_awlock_i,
    input  logic       [3:0] s_axi_awcache_i,
    input  logic       [2:0] s_axi_awprot_i,
    input  logic       [3:0] s_axi_awqos_i,
    input  logic       [3:0] s_axi_awregion_i,
    input  logic             s_axi_awuser_i,
    input  logic             s_axi_awvalid_i,
    output logic             s_axi_awready_o,
    input  line_data_t       s_axi_wdata_i,
    input  line_mask_t       s_axi_wstrb_i,
    input  logic             s_axi_wlast_i,
    input  logic             s_axi_wvalid_i,
    output logic             s_axi_wready_o,
    output axi_id_t          s_axi_bid_o,
    output logic       [1:0] s_axi_bresp_o,
    output logic             s_axi_bvalid_o,
    input  logic             s_axi_bready_i,

    input  logic         aw_block_next_i,
    input  logic         seq_hold_i,
    input  logic         seq_hold_edge_i,
    output order_stamp_t order_stamp_o,

    input  logic     trk_avail_i,
    input  wr_trk_t  trk_idx_i,
    output logic     trk_pop_o,
    input  logic     rec_avail_i,
    input  rec_idx_t rec_idx_i,
    output logic     rec_pop_o,

    output logic       wbuf_we_o,
    input  logic       wbuf_ready_i,
    output wr_trk_t    wbuf_waddr_o,
    output line_data_t wbuf_wdata_o,
    output line_mask_t wbuf_wbe_o,

    output logic     line_valid_o,
    input  logic     line_ready_i,
    output wr_line_t line_o,

    input logic   bdone_ord_valid_i,
    input bdone_t bdone_ord_i,
    input logic   bdone_rec_valid_i,
    input bdone_t bdone_rec_i,

    output logic idle_o
);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       strict;
    seq_t       seq;
    age_t       age;
  } aw_entry_t;

  typedef struct packed {
    line_data_t data;
    line_mask_t strb;
    logic       last;
  } w_entry_t;

  // ==========================================================================
  // AW acceptance and sequence numbers
  // ==========================================================================

  logic      slot_accept_next;
  logic      aw_accept_en;
  logic      aw_fire;
  logic      aw_strict;
  seq_t      strict_seq_q;
  seq_t      strict_seq_d;
  age_t      age_q;
  age_t      age_d;
  aw_entry_t aw_in;
  logic      seq_hold;

  assign aw_fire                  = s_axi_awvalid_i && s_axi_awready_o;
  assign aw_strict                = !RELAXED_EN || !s_axi_awuser_i;

  // The read engine flags a sequence one strict AW short of the hold, and
  // this cycle's AW decides it, so the hold starts right after that AW.
  assign seq_hold                 = seq_hold_i || (seq_hold_edge_i && aw_fire && aw_strict);
  assign aw_accept_en             = slot_accept_next && !aw_block_next_i && !seq_hold;

  assign strict_seq_d             = strict_seq_q + seq_t'(aw_fire && aw_strict);
  assign age_d                    = age_q + age_t'(aw_fire);

  // An AR taken in this cycle registers this stamp, so it sees this AW as older
  assign order_stamp_o.strict_seq = strict_seq_d;
  assign order_stamp_o.age        = age_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict_seq_q <= '0;
      age_q        <= '0;
    end else begin
      strict_seq_q <= strict_seq_d;
      age_q        <= age_d;
    end
  end

  assign aw_in.id     = s_axi_awid_i;
  assign aw_in.addr   = s_axi_awaddr_i;
  assign aw_in.len    = s_axi_awlen_i;
  assign aw_in.size   = s_axi_awsize_i;
  assign aw_in.burst  = s_axi_awburst_i;
  assign aw_in.strict = aw_strict;
  assign aw_in.seq    = strict_seq_d;
  assign aw_in.age    = age_d;

  logic      aw_valid;
  logic      aw_pop;
  aw_entry_t aw_head;

  agl_skid #(
      .WIDTH($bits(aw_entry_t))
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s_axi_awvalid_i),
      .ready_o    (s_axi_awready_o),
      .accept_en_i(aw_accept_en),
      .data_i     (aw_in),
      .valid_o    (aw_valid),
      .ready_i    (aw_pop),
      .data_o     (aw_head)
  );

  // ==========================================================================
  // W acceptance
  // ==========================================================================

  localparam int unsigned OWED_WIDTH = BSLOT_WIDTH + 10;

  typedef logic [OWED_WIDTH-1:0] owed_t;

  logic     w_valid;
  logic     w_fire;
  logic     w_port_fire;
  logic     w_accept_en;
  owed_t    w_owed_q;
  owed_t    w_owed_d;
  owed_t    owed_keep_add_q;
  owed_t    owed_take_add_q;
  owed_t    owed_keep;
  owed_t    owed_take;
  w_entry_t w_in;
  w_entry_t w_head;

  // The beats of an accepted AW join the owed count one cycle late, from a
  // register. Both next counts are then sums of flops, and the port handshake
  // only selects between them. A beat is taken only against an accepted AW,
  // so W never runs ahead of an AW blocked by quiesce.
  assign w_port_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign owed_keep   = w_owed_q + owed_keep_add_q;
  assign owed_take   = w_owed_q + owed_take_add_q;
  assign w_owed_d    = w_port_fire ? owed_take : owed_keep;
  assign w_accept_en = aw_fire || (w_port_fire ? (owed_take != '0) : (owed_keep != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q        <= '0;
      owed_keep_add_q <= '0;
      owed_take_add_q <= '1;
    end else begin
      w_owed_q        <= w_owed_d;
      owed_keep_add_q <= aw_fire ? owed_t'(s_axi_awlen_i) + owed_t'(1) : '0;
      owed_take_add_q <= aw_fire ? owed_t'(s_axi_awlen_i) : '1;
    end
  end

  assign w_in.data = s_axi_wdata_i;
  assign w_in.strb = s_axi_wstrb_i;
  assign w_in.last = s_axi_wlast_i;

  agl_skid #(
      .WIDTH($bits(w_entry_t))
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s_axi_wvalid_i),
      .ready_o    (s_axi_wready_o),
      .accept_en_i(w_accept_en),
      .data_i     (w_in),
      .valid_o    (w_valid),
      .ready_i    (w_fire),
      .data_o     (w_head)
  );

  // ==========================================================================
  // Burst walker
  // ==========================================================================

  logic             slot_avail;
  bslot_t           slot_idx;
  logic             walk_valid;
  line_addr_t       walk_line_addr;
  line_mask_t       walk_lanes;
  logic             walk_burst_last;
  logic             walk_line_first;
  logic             walk_line_last;
  logic             walk_illegal;
  logic             walk_page_cross;
  logic             walk_free;
  axi_addr_t        unused_beat_addr;
  logic             walk_burst_first;
  logic       [8:0] unused_line_beats;

  assign walk_free = !walk_valid || (w_fire && walk_burst_last);
  assign aw_pop    = aw_valid && slot_avail && walk_free;

  agl_burst_split u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (aw_pop),
      .addr_i       (aw_head.addr),
      .len_i        (aw_head.len),
      .size_i       (aw_head.size),
      .burst_i      (aw_head.burst),
      .beat_step_i  (w_fire),
      .line_step_i  (1'b0),
      .valid_o      (walk_valid),
      .beat_addr_o  (unused_beat_addr),
      .line_addr_o  (walk_line_addr),
      .lane_mask_o  (walk_lanes),
      .burst_first_o(walk_burst_first),
      .burst_last_o (walk_burst_last),
      .line_first_o (walk_line_first),
      .line_last_o  (walk_line_last),
      .line_beats_o (unused_line_beats),
      .illegal_o    (walk_illegal),
      .page_cross_o (walk_page_cross)
  );

  // Burst fields held while its beats are walked
  axi_id_t burst_id_q;
  bslot_t  burst_slot_q;
  logic    burst_strict_q;
  seq_t    burst_seq_q;
  age_t    burst_age_q;

  always_ff @(posedge clk_i) begin
    if (aw_pop) begin
      burst_id_q     <= aw_head.id;
      burst_slot_q   <= slot_idx;
      burst_strict_q <= aw_head.strict;
      burst_seq_q    <= aw_head.seq;
      burst_age_q    <= aw_head.age;
    end
  end

  // ==========================================================================
  // Line assembly
  // ==========================================================================
  // A rejected burst walks at one address, so its beats form one line. They
  // still take a tracker and a record but never write the data RAM.

  logic       line_valid_q;
  logic       line_valid_d;
  wr_line_t   line_q;
  wr_line_t   line_d;
  wr_trk_t    cur_trk_q;
  rec_idx_t   cur_rec_q;
  line_mask_t mask_q;
  logic       pools_ok;
  logic       ram_ok;
  logic       out_ok;
  wr_trk_t    beat_trk;
  rec_idx_t   beat_rec;
  line_mask_t beat_mask;
  line_mask_t line_mask;
  logic       line_fire;

  assign pools_ok = !walk_line_first || (trk_avail_i && rec_avail_i);
  assign ram_ok   = walk_illegal || wbuf_ready_i;
  assign out_ok   = !walk_line_last || !line_valid_q || line_ready_i;
  assign w_fire   = w_valid && walk_valid && pools_ok && ram_ok && out_ok;

  assign beat_trk  = walk_line_first ? trk_idx_i : cur_trk_q;
  assign beat_rec  = walk_line_first ? rec_idx_i : cur_rec_q;
  assign beat_mask = w_head.strb & walk_lanes;
  assign line_mask = (walk_line_first ? '0 : mask_q) | beat_mask;

  assign trk_pop_o = w_fire && walk_line_first;
  assign rec_pop_o = w_fire && walk_line_first;

  assign wbuf_we_o    = w_fire && !walk_illegal;
  assign wbuf_waddr_o = beat_trk;
  assign wbuf_wdata_o = w_head.data;
  assign wbuf_wbe_o   = beat_mask;

  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      cur_trk_q <= beat_trk;
      cur_rec_q <= beat_rec;
      mask_q    <= line_mask;
    end
  end

  assign line_fire = line_valid_q && line_ready_i;

  always_comb begin
    line_valid_d = line_valid_q && !line_ready_i;
    line_d       = line_q;
    if (w_fire && walk_line_last) begin
      line_valid_d    = 1'b1;
      line_d.trk      = beat_trk;
      line_d.rec      = beat_rec;
      line_d.bslot    = burst_slot_q;
      line_d.id       = burst_id_q;
      line_d.addr     = walk_line_addr;
      line_d.mask     = walk_illegal ? '0 : line_mask;
      line_d.strict   = burst_strict_q;
      line_d.last     = walk_burst_last;
      line_d.rejected = walk_illegal;
      line_d.seq      = burst_seq_q;
      line_d.age      = burst_age_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= line_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= line_d;
  end

  assign line_valid_o = line_valid_q;
  assign line_o       = line_q;

  // ==========================================================================
  // Completion counters
  // ==========================================================================

  logic b_idle;

  agl_b_slots #(
      .B_SLOTS(B_SLOTS)
  ) u_b_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accept_i         (aw_fire),
      .accept_ok_next_o (slot_accept_next),
      .alloc_i          (aw_pop),
      .alloc_id_i       (aw_head.id),
      .alloc_avail_o    (slot_avail),
      .alloc_slot_o     (slot_idx),
      .line_valid_i     (line_fire),
      .line_slot_i      (line_q.bslot),
      .line_last_i      (line_q.last),
      .line_error_i     (line_q.rejected),
      .bdone_ord_valid_i(bdone_ord_valid_i),
      .bdone_ord_i      (bdone_ord_i),
      .bdone_rec_valid_i(bdone_rec_valid_i),
      .bdone_rec_i      (bdone_rec_i),
      .s_axi_bid_o      (s_axi_bid_o),
      .s_axi_bresp_o    (s_axi_bresp_o),
      .s_axi_bvalid_o   (s_axi_bvalid_o),
      .s_axi_bready_i   (s_axi_bready_i),
      .idle_o           (b_idle)
  );

  assign idle_o = b_idle && !walk_valid && !line_valid_q;

  // Exclusive and attribute fields are accepted and have no effect
  logic unused_aw_attributes;
  assign unused_aw_attributes = ^{
    s_axi_awlock_i,
    s_axi_awcache_i,
    s_axi_awprot_i,
    s_axi_awqos_i,
    s_axi_awregion_i,
    unused_beat_addr,
    walk_burst_first,
    unused_line_beats
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_aw_port, s_axi_awvalid_i, s_axi_awready_o, {
                        s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i,
                        s_axi_awburst_i, s_axi_awuser_i})
  `AGL_ASSERT_HANDSHAKE(a_w_port, s_axi_wvalid_i, s_axi_wready_o, {s_axi_wdata_i, s_axi_wstrb_i,
                                                                   s_axi_wlast_i})
  `AGL_ASSERT_HANDSHAKE(a_line, line_valid_o, line_ready_i, line_o)
  `AGL_ASSERT_KNOWN(a_line_known, line_valid_o, line_o)
  `AGL_ASSERT(a_wlast, w_fire |-> (w_head.last == walk_burst_last))
  `AGL_ASSERT(a_w_owed, w_port_fire |-> (owed_keep != '0))
  `AGL_ASSERT(a_aw_blocked, aw_block_next_i |=> !s_axi_awready_o)
  `AGL_ASSERT(a_aw_seq_hold, seq_hold |=> !s_axi_awready_o)
  `AGL_COVER(c_aw_seq_hold_edge, seq_hold_edge_i && aw_fire && aw_strict)
  `AGL_ASSERT(a_incr_4k, walk_valid |-> !walk_page_cross)
  `AGL_ASSERT(a_trk_pop, trk_pop_o |-> trk_avail_i && (32'(trk_idx_i) < WR_TRACKERS))
  `AGL_ASSERT(a_rec_pop, rec_pop_o |-> rec_avail_i && (32'(rec_idx_i) < LINE_RECORDS))
  `AGL_ASSERT(a_wbuf_ready, wbuf_we_o |-> wbuf_ready_i)
  `AGL_ASSERT(a_rejected_empty,
              line_valid_o && line_o.rejected |-> (line_o.mask == '0) && line_o.last)
  `AGL_COVER(c_narrow_beat, w_fire && !walk_illegal && (walk_lanes != '1))
  `AGL_COVER(c_rejected, line_fire && line_q.rejected)
  `AGL_COVER(c_line_stall, line_valid_o && !line_ready_i && w_valid && walk_line_last)

endmodule
