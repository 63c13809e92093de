// ============================================================================
// agl_axi_front_eqv.sv : write front end miter, original against fault
// ============================================================================

module agl_axi_front_eqv_top
  import agl_pkg::*;
#(
    parameter int unsigned WR_TRACKERS  = 128,
    parameter int unsigned LINE_RECORDS = 256,
    parameter int unsigned B_SLOTS      = 256,
    parameter bit          RELAXED_EN   = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input axi_id_t          s_axi_awid_i,
    input axi_addr_t        s_axi_awaddr_i,
    input logic       [7:0] s_axi_awlen_i,
    input logic       [2:0] s_axi_awsize_i,
    input logic       [1:0] s_axi_awburst_i,
    input logic             s_axi_awlock_i,
    input logic       [3:0] s_axi_awcache_i,
    input logic       [2:0] s_axi_awprot_i,
    input logic       [3:0] s_axi_awqos_i,
    input logic       [3:0] s_axi_awregion_i,
    input logic             s_axi_awuser_i,
    input logic             s_axi_awvalid_i,
    input line_data_t       s_axi_wdata_i,
    input line_mask_t       s_axi_wstrb_i,
    input logic             s_axi_wlast_i,
    input logic             s_axi_wvalid_i,
    input logic             s_axi_bready_i,

    input logic aw_block_next_i,
    input logic seq_hold_i,
    input logic seq_hold_edge_i,

    input logic     trk_avail_i,
    input wr_trk_t  trk_idx_i,
    input logic     rec_avail_i,
    input rec_idx_t rec_idx_i,
    input logic     wbuf_ready_i,
    input logic     line_ready_i,

    input logic   bdone_ord_valid_i,
    input bdone_t bdone_ord_i,
    input logic   bdone_rec_valid_i,
    input bdone_t bdone_rec_i
);

  // ==========================================================================
  // Copy outputs
  // ==========================================================================

  typedef struct packed {
    logic         awready;
    logic         wready;
    axi_id_t      bid;
    logic [1:0]   bresp;
    logic         bvalid;
    order_stamp_t order_stamp;
    logic         trk_pop;
    logic         rec_pop;
    logic         wbuf_we;
    wr_trk_t      wbuf_waddr;
    line_data_t   wbuf_wdata;
    line_mask_t   wbuf_wbe;
    logic         line_valid;
    wr_line_t     line;
    logic         idle;
  } front_out_t;

  front_out_t gold;
  front_out_t gate;

  // ==========================================================================
  // Copies
  // ==========================================================================
  // Both copies are agl_axi_front. The configuration at the end of this file
  // binds the walker of u_gate to agl_burst_split_mut.

  agl_axi_front #(
      .WR_TRACKERS (WR_TRACKERS),
      .LINE_RECORDS(LINE_RECORDS),
      .B_SLOTS     (B_SLOTS),
      .RELAXED_EN  (RELAXED_EN)
  ) u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axi_awid_i     (s_axi_awid_i),
      .s_axi_awaddr_i   (s_axi_awaddr_i),
      .s_axi_awlen_i    (s_axi_awlen_i),
      .s_axi_awsize_i   (s_axi_awsize_i),
      .s_axi_awburst_i  (s_axi_awburst_i),
      .s_axi_awlock_i   (s_axi_awlock_i),
      .s_axi_awcache_i  (s_axi_awcache_i),
      .s_axi_awprot_i   (s_axi_awprot_i),
      .s_axi_awqos_i    (s_axi_awqos_i),
      .s_axi_awregion_i (s_axi_awregion_i),
      .s_axi_awuser_i   (s_axi_awuser_i),
      .s_axi_awvalid_i  (s_axi_awvalid_i),
      .s_axi_awready_o  (gold.awready),
      .s_axi_wdata_i    (s_axi_wdata_i),
      .s_axi_wstrb_i    (s_axi_wstrb_i),
      .s_axi_wlast_i    (s_axi_wlast_i),
      .s_axi_wvalid_i   (s_axi_wvalid_i),
      .s_axi_wready_o   (gold.wready),
      .s_axi_bid_o      (gold.bid),
      .s_axi_bresp_o    (gold.bresp),
      .s_axi_bvalid_o   (gold.bvalid),
      .s_axi_bready_i   (s_axi_bready_i),
      .aw_block_next_i  (aw_block_next_i),
      .seq_hold_i       (seq_hold_i),
      .seq_hold_edge_i  (seq_hold_edge_i),
      .order_stamp_o    (gold.order_stamp),
      .trk_avail_i      (trk_avail_i),
      .trk_idx_i        (trk_idx_i),
      .trk_pop_o        (gold.trk_pop),
      .rec_avail_i      (rec_avail_i),
      .rec_idx_i        (rec_idx_i),
      .rec_pop_o        (gold.rec_pop),
      .wbuf_we_o        (gold.wbuf_we),
      .wbuf_ready_i     (wbuf_ready_i),
      .wbuf_waddr_o     (gold.wbuf_waddr),
      .wbuf_wdata_o     (gold.wbuf_wdata),
      .wbuf_wbe_o       (gold.wbuf_wbe),
      .line_valid_o     (gold.line_valid),
      .line_ready_i     (line_ready_i),
      .line_o           (gold.line),
      .bdone_ord_valid_i(bdone_ord_valid_i),
      .bdone_ord_i      (bdone_ord_i),
      .bdone_rec_valid_i(bdone_rec_valid_i),
      .bdone_rec_i      (bdone_rec_i),
      .idle_o           (gold.idle)
  );

  agl_axi_front #(
      .WR_TRACKERS (WR_TRACKERS),
      .LINE_RECORDS(LINE_RECORDS),
      .B_SLOTS     (B_SLOTS),
      .RELAXED_EN  (RELAXED_EN)
  ) u_gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axi_awid_i     (s_axi_awid_i),
      .s_axi_awaddr_i   (s_axi_awaddr_i),
      .s_axi_awlen_i    (s_axi_awlen_i),
      .s_axi_awsize_i   (s_axi_awsize_i),
      .s_axi_awburst_i  (s_axi_awburst_i),
      .s_axi_awlock_i   (s_axi_awlock_i),
      .s_axi_awcache_i  (s_axi_awcache_i),
      .s_axi_awprot_i   (s_axi_awprot_i),
      .s_axi_awqos_i    (s_axi_awqos_i),
      .s_axi_awregion_i (s_axi_awregion_i),
      .s_axi_awuser_i   (s_axi_awuser_i),
      .s_axi_awvalid_i  (s_axi_awvalid_i),
      .s_axi_awready_o  (gate.awready),
      .s_axi_wdata_i    (s_axi_wdata_i),
      .s_axi_wstrb_i    (s_axi_wstrb_i),
      .s_axi_wlast_i    (s_axi_wlast_i),
      .s_axi_wvalid_i   (s_axi_wvalid_i),
      .s_axi_wready_o   (gate.wready),
      .s_axi_bid_o      (gate.bid),
      .s_axi_bresp_o    (gate.bresp),
      .s_axi_bvalid_o   (gate.bvalid),
      .s_axi_bready_i   (s_axi_bready_i),
      .aw_block_next_i  (aw_block_next_i),
      .seq_hold_i       (seq_hold_i),
      .seq_hold_edge_i  (seq_hold_edge_i),
      .order_stamp_o    (gate.order_stamp),
      .trk_avail_i      (trk_avail_i),
      .trk_idx_i        (trk_idx_i),
      .trk_pop_o        (gate.trk_pop),
      .rec_avail_i      (rec_avail_i),
      .rec_idx_i        (rec_idx_i),
      .rec_pop_o        (gate.rec_pop),
      .wbuf_we_o        (gate.wbuf_we),
      .wbuf_ready_i     (wbuf_ready_i),
      .wbuf_waddr_o     (gate.wbuf_waddr),
      .wbuf_wdata_o     (gate.wbuf_wdata),
      .wbuf_wbe_o       (gate.wbuf_wbe),
      .line_valid_o     (gate.line_valid),
      .line_ready_i     (line_ready_i),
      .line_o           (gate.line),
      .bdone_ord_valid_i(bdone_ord_valid_i),
      .bdone_ord_i      (bdone_ord_i),
      .bdone_rec_valid_i(bdone_rec_valid_i),
      .bdone_rec_i      (bdone_rec_i),
      .idle_o           (gate.idle)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is forced in the first cycle only and is free afterwards, so it can
  // come back in any later cycle.

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // The line and data buffer payloads are compared only with line_valid_o
  // and wbuf_we_o. They come from registers without reset, so they differ
  // between two unmutated copies until their first load. These ports are
  // internal, and the Interface Specification has no section on them.

  always_comb begin
    if (!init_q) begin
      a_awready : assert (gold.awready == gate.awready);
      a_wready : assert (gold.wready == gate.wready);
      a_bvalid : assert (gold.bvalid == gate.bvalid);
      a_bid : assert (gold.bid == gate.bid);
      a_bresp : assert (gold.bresp == gate.bresp);
      a_order : assert (gold.order_stamp == gate.order_stamp);
      a_trk_pop : assert (gold.trk_pop == gate.trk_pop);
      a_rec_pop : assert (gold.rec_pop == gate.rec_pop);
      a_wbuf_we : assert (gold.wbuf_we == gate.wbuf_we);
      a_wbuf_write :
      assert (!gold.wbuf_we || ({gold.wbuf_waddr, gold.wbuf_wdata, gold.wbuf_wbe} ==
                                {gate.wbuf_waddr, gate.wbuf_wdata, gate.wbuf_wbe}));
      a_line_valid : assert (gold.line_valid == gate.line_valid);
      a_line : assert (!gold.line_valid || (gold.line == gate.line));
      a_idle : assert (gold.idle == gate.idle);
    end
  end

  // ==========================================================================
  // Strengthening
  // ==========================================================================
  // Relations between the two copies that make the output checks inductive.
  // State that is reset must match. State without reset must match only
  // where it is read: walker and burst fields while a burst is walked, line
  // fields after the first beat of a line, skid data while held, and slot
  // fields while their slot or link is live.

  for (genvar slot = 0; slot < B_SLOTS; slot++) begin : g_slot
    always_comb begin
      if (!init_q) begin
        s_slot_id :
        assert (!u_gold.u_b_slots.open_q[slot] ||
                (u_gold.u_b_slots.id_q[slot] == u_gate.u_b_slots.id_q[slot]));
        s_slot_next :
        assert (!u_gold.u_b_slots.next_valid_q[slot] ||
                (u_gold.u_b_slots.next_q[slot] == u_gate.u_b_slots.next_q[slot]));
        s_slot_count : assert (u_gold.u_b_slots.count_q[slot] == u_gate.u_b_slots.count_q[slot]);
        s_slot_ring :
        assert (u_gold.u_b_slots.free_ring_q[slot] == u_gate.u_b_slots.free_ring_q[slot]);
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      // Sequence counters and W accounting
      s_strict_seq : assert (u_gold.strict_seq_q == u_gate.strict_seq_q);
      s_age : assert (u_gold.age_q == u_gate.age_q);
      s_owed : assert (u_gold.w_owed_q == u_gate.w_owed_q);
      s_owed_keep : assert (u_gold.owed_keep_add_q == u_gate.owed_keep_add_q);
      s_owed_take : assert (u_gold.owed_take_add_q == u_gate.owed_take_add_q);

      // AW and W skid buffers
      s_aw_valid :
      assert ({u_gold.u_aw_skid.main_valid_q, u_gold.u_aw_skid.skid_valid_q,
               u_gold.u_aw_skid.ready_q} ==
              {u_gate.u_aw_skid.main_valid_q, u_gate.u_aw_skid.skid_valid_q,
               u_gate.u_aw_skid.ready_q});
      s_aw_main :
      assert (!u_gold.u_aw_skid.main_valid_q ||
              (u_gold.u_aw_skid.main_data_q == u_gate.u_aw_skid.main_data_q));
      s_aw_skid :
      assert (!u_gold.u_aw_skid.skid_valid_q ||
              (u_gold.u_aw_skid.skid_data_q == u_gate.u_aw_skid.skid_data_q));
      s_w_valid :
      assert ({u_gold.u_w_skid.main_valid_q, u_gold.u_w_skid.skid_valid_q,
               u_gold.u_w_skid.ready_q} ==
              {u_gate.u_w_skid.main_valid_q, u_gate.u_w_skid.skid_valid_q,
               u_gate.u_w_skid.ready_q});
      s_w_main :
      assert (!u_gold.u_w_skid.main_valid_q ||
              (u_gold.u_w_skid.main_data_q == u_gate.u_w_skid.main_data_q));
      s_w_skid :
      assert (!u_gold.u_w_skid.skid_valid_q ||
              (u_gold.u_w_skid.skid_data_q == u_gate.u_w_skid.skid_data_q));

      // Walker
      s_walk_ctrl :
      assert ({u_gold.u_walk.valid_q, u_gold.u_walk.beats_q, u_gold.u_walk.size_q,
               u_gold.u_walk.wrap_q, u_gold.u_walk.one_line_q,
               u_gold.u_walk.wrap_mask_q, u_gold.u_walk.illegal_q,
               u_gold.u_walk.burst_first_q, u_gold.u_walk.page_cross_q} ==
              {u_gate.u_walk.valid_q, u_gate.u_walk.beats_q, u_gate.u_walk.size_q,
               u_gate.u_walk.wrap_q, u_gate.u_walk.one_line_q,
               u_gate.u_walk.wrap_mask_q, u_gate.u_walk.illegal_q,
               u_gate.u_walk.burst_first_q, u_gate.u_walk.page_cross_q});
      s_walk_burst :
      assert (!u_gold.u_walk.valid_q ||
              ({u_gold.u_walk.addr_q, u_gold.u_walk.line_first_q,
                u_gold.burst_id_q, u_gold.burst_slot_q, u_gold.burst_strict_q,
                u_gold.burst_seq_q, u_gold.burst_age_q} ==
               {u_gate.u_walk.addr_q, u_gate.u_walk.line_first_q,
                u_gate.burst_id_q, u_gate.burst_slot_q, u_gate.burst_strict_q,
                u_gate.burst_seq_q, u_gate.burst_age_q}));
      s_walk_line :
      assert (!u_gold.u_walk.valid_q || u_gold.u_walk.line_first_q ||
              ({u_gold.cur_trk_q, u_gold.cur_rec_q, u_gold.mask_q} ==
               {u_gate.cur_trk_q, u_gate.cur_rec_q, u_gate.mask_q}));

      // Line register
      s_line_valid : assert (u_gold.line_valid_q == u_gate.line_valid_q);

      // B slots, reset state
      s_pool :
      assert ({u_gold.u_b_slots.free_rd_q, u_gold.u_b_slots.free_wr_q,
               u_gold.u_b_slots.free_count_q, u_gold.u_b_slots.free_avail_q,
               u_gold.u_b_slots.credits_q} ==
              {u_gate.u_b_slots.free_rd_q, u_gate.u_b_slots.free_wr_q,
               u_gate.u_b_slots.free_count_q, u_gate.u_b_slots.free_avail_q,
               u_gate.u_b_slots.credits_q});
      s_link :
      assert ({u_gold.u_b_slots.link_valid_q, u_gold.u_b_slots.link_slot_q,
               u_gold.u_b_slots.link_id_q} ==
              {u_gate.u_b_slots.link_valid_q, u_gate.u_b_slots.link_slot_q,
               u_gate.u_b_slots.link_id_q});
      s_tail : assert (u_gold.u_b_slots.tail_q == u_gate.u_b_slots.tail_q);
      s_flags :
      assert ({u_gold.u_b_slots.open_q, u_gold.u_b_slots.head_q,
               u_gold.u_b_slots.last_q, u_gold.u_b_slots.error_q,
               u_gold.u_b_slots.complete_q, u_gold.u_b_slots.next_valid_q,
               u_gold.u_b_slots.u_pick.mask_q} ==
              {u_gate.u_b_slots.open_q, u_gate.u_b_slots.head_q,
               u_gate.u_b_slots.last_q, u_gate.u_b_slots.error_q,
               u_gate.u_b_slots.complete_q, u_gate.u_b_slots.next_valid_q,
               u_gate.u_b_slots.u_pick.mask_q});
      s_b_valid :
      assert ({u_gold.u_b_slots.u_b_skid.main_valid_q,
               u_gold.u_b_slots.u_b_skid.skid_valid_q,
               u_gold.u_b_slots.u_b_skid.ready_q} ==
              {u_gate.u_b_slots.u_b_skid.main_valid_q,
               u_gate.u_b_slots.u_b_skid.skid_valid_q,
               u_gate.u_b_slots.u_b_skid.ready_q});
      s_b_main :
      assert (!u_gold.u_b_slots.u_b_skid.main_valid_q ||
              (u_gold.u_b_slots.u_b_skid.main_data_q ==
               u_gate.u_b_slots.u_b_skid.main_data_q));
      s_b_skid :
      assert (!u_gold.u_b_slots.u_b_skid.skid_valid_q ||
              (u_gold.u_b_slots.u_b_skid.skid_data_q ==
               u_gate.u_b_slots.u_b_skid.skid_data_q));

      // A complete slot is open in each copy, so its ID is compared above
      s_complete : assert ((u_gold.u_b_slots.complete_q & ~u_gold.u_b_slots.open_q) == '0);
    end
  end

endmodule

// ============================================================================
// Walker binding
// ============================================================================
// The configuration carries the miter's name and is its top, because only a
// configuration can bind the walker of one copy to the renamed fault.

config agl_axi_front_eqv;
  design agl_axi_front_eqv_top;
  instance agl_axi_front_eqv_top.u_gate.u_walk use agl_burst_split_mut;
endconfig
