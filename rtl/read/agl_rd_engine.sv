// ============================================================================
// agl_rd_engine.sv : AR ordering gate, read trackers and R generation
// ============================================================================

`include "agl_assert.svh"

module agl_rd_engine
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
#(
    parameter int unsigned RD_TRACKERS = 128,
    parameter int unsigned AR_QUEUE    = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input  axi_id_t          s_axi_arid_i,
    input  axi_addr_t        s_axi_araddr_i,
    input  logic       [7:0] s_axi_arlen_i,
    input  logic       [2:0] s_axi_arsize_i,
    input  logic       [1:0] s_axi_arburst_i,
    input  logic             s_axi_arlock_i,
    input  logic       [3:0] s_axi_arcache_i,
    input  logic       [2:0] s_axi_arprot_i,
    input  logic       [3:0] s_axi_arqos_i,
    input  logic       [3:0] s_axi_arregion_i,
    input  logic             s_axi_arvalid_i,
    output logic             s_axi_arready_o,
    output axi_id_t          s_axi_rid_o,
    output line_data_t       s_axi_rdata_o,
    output logic       [1:0] s_axi_rresp_o,
    output logic             s_axi_rlast_o,
    output logic             s_axi_rvalid_o,
    input  logic             s_axi_rready_i,

    input logic         ar_block_next_i,
    input order_stamp_t order_stamp_i,
    input seq_t         commit_seq_i,
    input contain_t     contain_i,

    output logic seq_hold_o,
    output logic seq_hold_edge_o,

    output logic      rreq_valid_o,
    input  logic      rreq_ready_i,
    output rreq_t     rreq_o,
    input  logic      rspa_valid_i,
    input  rspa_msg_t rspa_i,
    input  logic      dati_valid_i,
    input  dati_msg_t dati_i,
    input  logic      reissue_valid_i,
    input  fab_tag_t  reissue_tag_i,
    input  logic      limit_valid_i,
    input  fab_tag_t  limit_tag_i,

    output logic                                  rbuf_we_o,
    output rd_trk_t                               rbuf_waddr_o,
    output line_data_t                            rbuf_wdata_o,
    output logic                                  rbuf_re_o,
    output rd_trk_t                               rbuf_raddr_o,
    input  line_data_t                            rbuf_rdata_i,
    output logic                                  arq_we_o,
    output logic       [$clog2(MAX_AR_QUEUE)-1:0] arq_waddr_o,
    output logic       [      ARQ_WORD_WIDTH-1:0] arq_wdata_o,
    output logic                                  arq_re_o,
    output logic       [$clog2(MAX_AR_QUEUE)-1:0] arq_raddr_o,
    input  logic       [      ARQ_WORD_WIDTH-1:0] arq_rdata_i,

    input  logic       timeout_tick_i,
    output logic       err_valid_o,
    output err_event_t err_o,

    output logic [1:0] age_phase_o,
    output logic       idle_o
);

  localparam int unsigned BEATS_WIDTH = 9;

  typedef logic [BEATS_WIDTH-1:0] beats_t;

  // ==========================================================================
  // AR queue and ordering gate
  // ==========================================================================

  logic            gate_valid;
  logic            gate_ready;
  axi_id_t         gate_id;
  axi_addr_t       gate_addr;
  logic      [7:0] gate_len;
  logic      [2:0] gate_size;
  logic      [1:0] gate_burst;
  age_t            gate_age;
  logic            gate_contained;
  logic            arq_empty;
  logic      [1:0] arq_phase;

  agl_rd_arq #(
      .AR_QUEUE(AR_QUEUE)
  ) u_arq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axi_arid_i    (s_axi_arid_i),
      .s_axi_araddr_i  (s_axi_araddr_i),
      .s_axi_arlen_i   (s_axi_arlen_i),
      .s_axi_arsize_i  (s_axi_arsize_i),
      .s_axi_arburst_i (s_axi_arburst_i),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (s_axi_arready_o),
      .ar_block_next_i (ar_block_next_i),
      .order_stamp_i   (order_stamp_i),
      .commit_seq_i    (commit_seq_i),
      .contain_i       (contain_i),
      .arq_we_o        (arq_we_o),
      .arq_waddr_o     (arq_waddr_o),
      .arq_wdata_o     (arq_wdata_o),
      .arq_re_o        (arq_re_o),
      .arq_raddr_o     (arq_raddr_o),
      .arq_rdata_i     (arq_rdata_i),
      .gate_valid_o    (gate_valid),
      .gate_ready_i    (gate_ready),
      .gate_id_o       (gate_id),
      .gate_addr_o     (gate_addr),
      .gate_len_o      (gate_len),
      .gate_size_o     (gate_size),
      .gate_burst_o    (gate_burst),
      .gate_age_o      (gate_age),
      .gate_contained_o(gate_contained),
      .seq_hold_o      (seq_hold_o),
      .seq_hold_edge_o (seq_hold_edge_o),
      .age_phase_o     (arq_phase),
      .empty_o         (arq_empty)
  );

  // ==========================================================================
  // Line split
  // ==========================================================================
  // The walker takes one line step per cycle. Its remaining beat count is
  // mirrored here to find the burst's last line.

  logic       split_valid;
  line_addr_t split_line_addr;
  logic       split_first;
  beats_t     split_line_beats;
  logic       split_illegal;
  logic       split_load;
  logic       line_step;
  logic       last_line;
  logic       split_free;
  logic       trk_avail;
  rd_trk_t    trk_idx;

  axi_id_t    burst_id_q;
  age_t       burst_age_q;
  logic       burst_contained_q;
  beats_t     burst_rest_q;

  axi_addr_t  unused_beat_addr;
  line_mask_t unused_lane_mask;
  logic       unused_burst_last;
  logic       unused_line_first;
  logic       unused_line_last;
  logic       unused_page_cross;

  assign line_step  = split_valid && trk_avail;
  assign last_line  = (split_line_beats == burst_rest_q);
  assign split_free = !split_valid || (line_step && last_line);
  assign split_load = gate_valid && split_free;
  assign gate_ready = split_free;

  agl_burst_split u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (split_load),
      .addr_i       (gate_addr),
      .len_i        (gate_len),
      .size_i       (gate_size),
      .burst_i      (gate_burst),
      .beat_step_i  (1'b0),
      .line_step_i  (line_step),
      .valid_o      (split_valid),
      .beat_addr_o  (unused_beat_addr),
      .line_addr_o  (split_line_addr),
      .lane_mask_o  (unused_lane_mask),
      .burst_first_o(split_first),
      .burst_last_o (unused_burst_last),
      .line_first_o (unused_line_first),
      .line_last_o  (unused_line_last),
      .line_beats_o (split_line_beats),
      .illegal_o    (split_illegal),
      .page_cross_o (unused_page_cross)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_rest_q <= '0;
    end else if (split_load) begin
      burst_rest_q <= beats_t'(gate_len) + beats_t'(1);
    end else if (line_step) begin
      burst_rest_q <= burst_rest_q - split_line_beats;
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_load) begin
      burst_id_q        <= gate_id;
      burst_age_q       <= gate_age;
      burst_contained_q <= gate_contained;
    end
  end

  // ==========================================================================
  // Trackers and fabric side
  // ==========================================================================

  logic                      line_fabric;
  logic                      done_valid;
  rd_trk_t                   done_trk;
  logic    [RD_TRACKERS-1:0] arrive;
  logic    [RD_TRACKERS-1:0] arrive_err;
  logic    [RD_TRACKERS-1:0] arrive_zero;
  logic                      track_busy;
  logic    [            1:0] track_phase;

  // Rejected and contained bursts keep their place in the ID list but
  // send nothing to the fabric
  assign line_fabric = !split_illegal && !burst_contained_q;

  agl_rd_track #(
      .RD_TRACKERS(RD_TRACKERS)
  ) u_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_avail_o  (trk_avail),
      .alloc_trk_o    (trk_idx),
      .alloc_i        (line_step),
      .alloc_id_i     (burst_id_q),
      .alloc_addr_i   (split_line_addr),
      .alloc_age_i    (burst_age_q),
      .alloc_fabric_i (line_fabric),
      .done_valid_i   (done_valid),
      .done_trk_i     (done_trk),
      .rreq_valid_o   (rreq_valid_o),
      .rreq_ready_i   (rreq_ready_i),
      .rreq_o         (rreq_o),
      .rspa_valid_i   (rspa_valid_i),
      .rspa_i         (rspa_i),
      .dati_valid_i   (dati_valid_i),
      .dati_i         (dati_i),
      .reissue_valid_i(reissue_valid_i),
      .reissue_tag_i  (reissue_tag_i),
      .limit_valid_i  (limit_valid_i),
      .limit_tag_i    (limit_tag_i),
      .rbuf_we_o      (rbuf_we_o),
      .rbuf_waddr_o   (rbuf_waddr_o),
      .rbuf_wdata_o   (rbuf_wdata_o),
      .arrive_o       (arrive),
      .arrive_err_o   (arrive_err),
      .arrive_zero_o  (arrive_zero),
      .timeout_tick_i (timeout_tick_i),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o),
      .age_phase_o    (track_phase),
      .busy_o         (track_busy)
  );

  // ==========================================================================
  // Reorder buffer and R
  // ==========================================================================

  logic [7:0] line_beats_m1;
  logic       rob_idle;
  logic [1:0] rob_phase;

  assign line_beats_m1 = 8'(split_line_beats - beats_t'(1));

  agl_rd_rob #(
      .RD_TRACKERS(RD_TRACKERS)
  ) u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(line_step),
      .append_trk_i  (trk_idx),
      .append_id_i   (burst_id_q),
      .append_beats_i(line_beats_m1),
      .append_last_i (last_line),
      .append_first_i(split_first),
      .arrive_i      (arrive),
      .arrive_err_i  (arrive_err),
      .arrive_zero_i (arrive_zero),
      .append_phase_i(burst_age_q[AGE_WIDTH-2]),
      .done_valid_o  (done_valid),
      .done_trk_o    (done_trk),
      .rbuf_re_o     (rbuf_re_o),
      .rbuf_raddr_o  (rbuf_raddr_o),
      .rbuf_rdata_i  (rbuf_rdata_i),
      .s_axi_rid_o   (s_axi_rid_o),
      .s_axi_rdata_o (s_axi_rdata_o),
      .s_axi_rresp_o (s_axi_rresp_o),
      .s_axi_rlast_o (s_axi_rlast_o),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i),
      .beat_phase_o  (rob_phase),
      .idle_o        (rob_idle)
  );

  // ==========================================================================
  // Age phases
  // ==========================================================================
  // A read is counted in the AR queue, then in the split, then in its
  // trackers and finally in the R output. Each hand-over clears one term at
  // the edge that sets the next, and the queue, split and R terms are
  // delayed to match the two registers of the tracker tree, so no read
  // drops out between stages.

  logic [1:0] split_phase;
  logic [1:0] direct_phase;
  logic [1:0] direct_phase_q[2];
  logic [1:0] age_phase_q;

  assign split_phase  = split_valid ? (2'b01 << burst_age_q[AGE_WIDTH-2]) : 2'b00;
  assign direct_phase = arq_phase | split_phase | rob_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_phase_q[0] <= '0;
      direct_phase_q[1] <= '0;
      age_phase_q       <= '0;
    end else begin
      direct_phase_q[0] <= direct_phase;
      direct_phase_q[1] <= direct_phase_q[0];
      age_phase_q       <= direct_phase_q[1] | track_phase;
    end
  end

  assign age_phase_o = age_phase_q;

  // ==========================================================================
  // Idle
  // ==========================================================================

  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= arq_empty && !split_valid && !track_busy && rob_idle;
    end
  end

  assign idle_o = idle_q;

  // Exclusive and cache attributes do not change how a read is served
  logic unused_ar_attr;

  assign unused_ar_attr = ^{s_axi_arlock_i, s_axi_arcache_i, s_axi_arprot_i,
                            s_axi_arqos_i, s_axi_arregion_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A line arrives once, from its allocation on, which the formal proof of
  // the reorder buffer assumes
  logic [RD_TRACKERS-1:0] line_vec;
  logic [RD_TRACKERS-1:0] done_vec;
  logic [RD_TRACKERS-1:0] line_listed_q;
  logic [RD_TRACKERS-1:0] line_came_q;

  assign line_vec = line_step ? (RD_TRACKERS'(1) << trk_idx) : '0;
  assign done_vec = done_valid ? (RD_TRACKERS'(1) << done_trk) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_listed_q <= '0;
      line_came_q   <= '0;
    end else begin
      line_listed_q <= (line_listed_q & ~done_vec) | line_vec;
      line_came_q   <= (line_came_q & ~done_vec & ~line_vec) | arrive;
    end
  end

  `AGL_ASSERT(a_arrive_listed, (arrive & ~(line_listed_q | line_vec)) == '0)
  `AGL_ASSERT(a_arrive_once, (arrive & line_came_q) == '0)
  `AGL_ASSERT(a_step_has_tracker, line_step |-> trk_avail)
  `AGL_ASSERT(a_rbuf_no_read_of_write, !(rbuf_we_o && rbuf_re_o && (rbuf_waddr_o == rbuf_raddr_o)))
  `AGL_ASSERT(a_ar_blocked, ar_block_next_i |=> !s_axi_arready_o)
  `AGL_ASSERT(a_rest_covers_line, split_valid |-> (split_line_beats <= burst_rest_q))
  `AGL_ASSERT(a_line_beats_fit,
              split_valid |-> (split_line_beats != '0) && (split_line_beats <= beats_t'(256)))
`endif

endmodule
