// ============================================================================
// agl_rd_track.sv : read trackers, fabric requests and timeouts
// ============================================================================

`include "agl_assert.svh"

module agl_rd_track
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
#(
    parameter  int unsigned RD_TRACKERS = 128,
    localparam int unsigned IDX_WIDTH   = $clog2(RD_TRACKERS)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic       alloc_avail_o,
    output rd_trk_t    alloc_trk_o,
    input  logic       alloc_i,
    input  axi_id_t    alloc_id_i,
    input  line_addr_t alloc_addr_i,
    input  age_t       alloc_age_i,
    input  logic       alloc_fabric_i,

    input logic    done_valid_i,
    input rd_trk_t done_trk_i,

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

    output logic       rbuf_we_o,
    output rd_trk_t    rbuf_waddr_o,
    output line_data_t rbuf_wdata_o,

    output logic [RD_TRACKERS-1:0] arrive_o,
    output logic [RD_TRACKERS-1:0] arrive_err_o,
    output logic [RD_TRACKERS-1:0] arrive_zero_o,

    input  logic       timeout_tick_i,
    output logic       err_valid_o,
    output err_event_t err_o,

    output logic [1:0] age_phase_o,
    output logic       busy_o
);

  localparam int unsigned TIMER_WIDTH = 2;
  localparam int unsigned COUNT_WIDTH = $clog2(RD_TRACKERS + 1);

  typedef logic [IDX_WIDTH-1:0] idx_t;
  typedef logic [TIMER_WIDTH-1:0] timer_t;
  typedef logic [RD_TRACKERS-1:0] trk_vec_t;

  localparam timer_t TIMER_LAST = '1;

  // ==========================================================================
  // Tracker state
  // ==========================================================================
  // alloc    the tracker is out of the free list
  // listed   its line still sits on its ID list
  // waiting  a fabric response is owed for it
  // pending  its READ waits to be sent
  // dead     it timed out, and its late response is dropped

  trk_vec_t   alloc_q;
  trk_vec_t   listed_q;
  trk_vec_t   waiting_q;
  trk_vec_t   pending_q;
  trk_vec_t   credited_q;
  trk_vec_t   dead_q;
  trk_vec_t   err_pending_q;
  err_type_e  err_kind_q      [RD_TRACKERS];
  timer_t     timer_q         [RD_TRACKERS];
  axi_id_t    id_q            [RD_TRACKERS];
  line_addr_t addr_q          [RD_TRACKERS];
  age_t       age_q           [RD_TRACKERS];

  // ==========================================================================
  // Free list
  // ==========================================================================

  logic       free_avail;
  idx_t       free_idx;
  logic       release_valid_q;
  idx_t       release_idx_q;
  logic       free_empty;
  logic       free_full;

  agl_free_list #(
      .ENTRIES  (RD_TRACKERS),
      .IDX_WIDTH(IDX_WIDTH)
  ) u_free (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .avail_o   (free_avail),
      .idx_o     (free_idx),
      .pop_i     (alloc_i),
      .push_i    (release_valid_q),
      .push_idx_i(release_idx_q),
      .empty_o   (free_empty),
      .full_o    (free_full)
  );

  assign alloc_avail_o = free_avail;
  assign alloc_trk_o   = rd_trk_t'(free_idx);

  // ==========================================================================
  // Inbound decode
  // ==========================================================================

  logic data_hit;
  logic error_hit;
  logic retry_hit;
  logic limit_hit;
  logic reissue_hit;
  idx_t data_idx;
  idx_t error_idx;
  idx_t limit_idx;
  idx_t reissue_idx;

  assign data_hit    = dati_valid_i && (dati_i.op == DATI_READ_DATA) && tag_is_rd(dati_i.tag);
  assign error_hit   = rspa_valid_i && (rspa_i.op == RSPA_ERROR) && tag_is_rd(rspa_i.tag);
  assign retry_hit   = rspa_valid_i && (rspa_i.op == RSPA_RETRY) && tag_is_rd(rspa_i.tag);
  assign limit_hit   = limit_valid_i && tag_is_rd(limit_tag_i);
  assign reissue_hit = reissue_valid_i && tag_is_rd(reissue_tag_i);

  assign data_idx    = dati_i.tag[IDX_WIDTH-1:0];
  assign error_idx   = rspa_i.tag[IDX_WIDTH-1:0];
  assign limit_idx   = limit_tag_i[IDX_WIDTH-1:0];
  assign reissue_idx = reissue_tag_i[IDX_WIDTH-1:0];

  // Data for a live tracker goes straight into its buffer slot
  assign rbuf_we_o    = data_hit && !dead_q[data_idx];
  assign rbuf_waddr_o = rd_trk_t'(data_idx);
  assign rbuf_wdata_o = dati_i.data;

  // ==========================================================================
  // Request pick
  // ==========================================================================
  // Credited reissues leave in the order the fabric engine bound their
  // credit grants, ahead of fresh reads, because each holds a home resource
  // reserved for it. Fresh reads are picked round robin.

  trk_vec_t                   fresh_grant;
  idx_t                       fresh_idx;
  logic                       fresh_valid;
  logic                       credit_empty;
  logic                       credit_full;
  logic                       credit_pop;
  idx_t                       credit_idx;
  logic     [COUNT_WIDTH-1:0] credit_count;
  trk_vec_t                   send_grant;
  idx_t                       send_idx;
  logic                       send_valid;
  logic                       send_take;
  logic                       stage_valid_q;
  idx_t                       stage_idx_q;
  logic                       stage_move;
  logic                       out_free;
  logic                       rreq_valid_q;
  rreq_t                      rreq_q;

  assign out_free   = !rreq_valid_q || rreq_ready_i;
  assign stage_move = stage_valid_q && out_free;
  assign send_take  = send_valid && (!stage_valid_q || stage_move);
  assign credit_pop = send_take && !credit_empty;

  agl_fifo #(
      .WIDTH(IDX_WIDTH),
      .DEPTH(RD_TRACKERS)
  ) u_credit_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (reissue_hit),
      .data_i (reissue_idx),
      .full_o (credit_full),
      .pop_i  (credit_pop),
      .data_o (credit_idx),
      .empty_o(credit_empty),
      .count_o(credit_count)
  );

  agl_rr_arb #(
      .N(RD_TRACKERS)
  ) u_send_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pending_q & ~credited_q),
      .advance_i  (send_take && credit_empty),
      .gnt_o      (fresh_grant),
      .gnt_idx_o  (fresh_idx),
      .gnt_valid_o(fresh_valid)
  );

  assign send_valid = fresh_valid || !credit_empty;
  assign send_idx   = credit_empty ? fresh_idx : credit_idx;
  assign send_grant = credit_empty ? fresh_grant : (trk_vec_t'(1) << credit_idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_idx_q   <= '0;
      rreq_valid_q  <= 1'b0;
    end else begin
      if (send_take) begin
        stage_valid_q <= 1'b1;
        stage_idx_q   <= send_idx;
      end else if (stage_move) begin
        stage_valid_q <= 1'b0;
      end
      if (out_free) begin
        rreq_valid_q <= stage_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_move) begin
      rreq_q.trk      <= rd_trk_t'(stage_idx_q);
      rreq_q.addr     <= addr_q[stage_idx_q];
      rreq_q.age      <= age_q[stage_idx_q];
      rreq_q.credited <= credited_q[stage_idx_q];
    end
  end

  assign rreq_valid_o = rreq_valid_q;
  assign rreq_o       = rreq_q;

  // ==========================================================================
  // Error event pick
  // ==========================================================================
  // Each tracker reports at most one error, so a pending bit per tracker
  // queues simultaneous events without any chance of overflow.

  trk_vec_t   report_grant;
  idx_t       report_idx;
  logic       report_valid;
  logic       report_stage_valid_q;
  idx_t       report_stage_idx_q;
  logic       err_valid_q;
  err_event_t err_q;

  agl_rr_arb #(
      .N(RD_TRACKERS)
  ) u_report_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (err_pending_q),
      .advance_i  (report_valid),
      .gnt_o      (report_grant),
      .gnt_idx_o  (report_idx),
      .gnt_valid_o(report_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_stage_valid_q <= 1'b0;
      report_stage_idx_q   <= '0;
      err_valid_q          <= 1'b0;
    end else begin
      report_stage_valid_q <= report_valid;
      report_stage_idx_q   <= report_idx;
      err_valid_q          <= report_stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_stage_valid_q) begin
      err_q.kind <= err_kind_q[report_stage_idx_q];
      err_q.id   <= id_q[report_stage_idx_q];
      err_q.tag  <= tag_of_rd(rd_trk_t'(report_stage_idx_q));
      err_q.addr <= addr_q[report_stage_idx_q];
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ==========================================================================
  // Release pick
  // ==========================================================================

  trk_vec_t report_stage_vec;
  trk_vec_t release_ready;
  trk_vec_t release_grant;
  idx_t     release_idx;
  logic     release_valid;

  assign report_stage_vec = report_stage_valid_q ? (trk_vec_t'(1) << report_stage_idx_q) : '0;
  assign release_ready    = alloc_q & ~listed_q & ~waiting_q & ~pending_q &
                            ~err_pending_q & ~report_stage_vec;

  agl_rr_arb #(
      .N(RD_TRACKERS)
  ) u_release_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (release_ready),
      .advance_i  (release_valid),
      .gnt_o      (release_grant),
      .gnt_idx_o  (release_idx),
      .gnt_valid_o(release_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_idx_q   <= '0;
    end else begin
      release_valid_q <= release_valid;
      release_idx_q   <= release_idx;
    end
  end

  // ==========================================================================
  // Per-tracker events
  // ==========================================================================

  trk_vec_t alloc_vec;
  trk_vec_t done_vec;
  trk_vec_t data_vec;
  trk_vec_t error_vec;
  trk_vec_t retry_vec;
  trk_vec_t limit_vec;
  trk_vec_t reissue_vec;
  trk_vec_t resolve_vec;
  trk_vec_t counting_vec;
  trk_vec_t expire_vec;
  trk_vec_t local_vec;

  always_comb begin
    for (int unsigned i = 0; i < RD_TRACKERS; i++) begin
      alloc_vec[i]   = alloc_i && (free_idx == idx_t'(i));
      done_vec[i]    = done_valid_i && (done_trk_i[IDX_WIDTH-1:0] == idx_t'(i));
      data_vec[i]    = data_hit && (data_idx == idx_t'(i));
      error_vec[i]   = error_hit && (error_idx == idx_t'(i));
      retry_vec[i]   = retry_hit && (error_idx == idx_t'(i));
      limit_vec[i]   = limit_hit && (limit_idx == idx_t'(i));
      reissue_vec[i] = reissue_hit && (reissue_idx == idx_t'(i));
    end
  end

  // Lines without fabric traffic arrive with their allocation
  assign local_vec    = alloc_fabric_i ? '0 : alloc_vec;
  assign resolve_vec  = data_vec | error_vec | limit_vec;
  assign counting_vec = waiting_q & ~pending_q & ~dead_q;

  always_comb begin
    for (int unsigned i = 0; i < RD_TRACKERS; i++) begin
      expire_vec[i] = timeout_tick_i && counting_vec[i] && (timer_q[i] == TIMER_LAST) &&
                      !resolve_vec[i] && !retry_vec[i];
    end
  end

  assign arrive_o      = (resolve_vec & ~dead_q) | expire_vec | local_vec;
  assign arrive_zero_o = ((error_vec | limit_vec) & ~dead_q) | expire_vec | local_vec;
  assign arrive_err_o  = arrive_zero_o | (dati_i.poison ? (data_vec & ~dead_q) : '0);

  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      listed_q      <= '0;
      waiting_q     <= '0;
      pending_q     <= '0;
      credited_q    <= '0;
      dead_q        <= '0;
      err_pending_q <= '0;
      for (int unsigned i = 0; i < RD_TRACKERS; i++) begin
        timer_q[i]    <= '0;
        err_kind_q[i] <= ERR_TYPE_FABRIC;
      end
    end else begin
      for (int unsigned i = 0; i < RD_TRACKERS; i++) begin
        if (alloc_vec[i]) begin
          alloc_q[i]    <= 1'b1;
          listed_q[i]   <= 1'b1;
          waiting_q[i]  <= alloc_fabric_i;
          pending_q[i]  <= alloc_fabric_i;
          credited_q[i] <= 1'b0;
          dead_q[i]     <= 1'b0;
          timer_q[i]    <= '0;
        end else begin
          if (release_grant[i]) begin
            alloc_q[i] <= 1'b0;
          end
          if (done_vec[i]) begin
            listed_q[i] <= 1'b0;
          end
          if (resolve_vec[i]) begin
            waiting_q[i] <= 1'b0;
          end
          if (reissue_vec[i]) begin
            pending_q[i]  <= 1'b1;
            credited_q[i] <= 1'b1;
          end else if (send_grant[i] && send_take) begin
            pending_q[i] <= 1'b0;
          end
          if (expire_vec[i]) begin
            dead_q[i] <= 1'b1;
          end

          // Timer runs while the READ is out and restarts on every send
          if ((send_grant[i] && send_take) || retry_vec[i]) begin
            timer_q[i] <= '0;
          end else if (timeout_tick_i && counting_vec[i] && (timer_q[i] != TIMER_LAST)) begin
            timer_q[i] <= timer_q[i] + 1'b1;
          end
        end

        // Error events
        if (report_grant[i] && report_valid) begin
          err_pending_q[i] <= 1'b0;
        end
        if (expire_vec[i]) begin
          err_pending_q[i] <= 1'b1;
          err_kind_q[i]    <= ERR_TYPE_TIMEOUT;
        end else if (!dead_q[i]) begin
          if (error_vec[i]) begin
            err_pending_q[i] <= 1'b1;
            err_kind_q[i]    <= ERR_TYPE_FABRIC;
          end else if (limit_vec[i]) begin
            err_pending_q[i] <= 1'b1;
            err_kind_q[i]    <= ERR_TYPE_RETRY_LIMIT;
          end else if (data_vec[i] && dati_i.poison) begin
            err_pending_q[i] <= 1'b1;
            err_kind_q[i]    <= ERR_TYPE_POISON;
          end
        end
      end
    end
  end

  // Line attributes are data only
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RD_TRACKERS; i++) begin
      if (alloc_vec[i]) begin
        id_q[i]   <= alloc_id_i;
        addr_q[i] <= alloc_addr_i;
        age_q[i]  <= alloc_age_i;
      end
    end
  end

  assign busy_o = |alloc_q;

  // ==========================================================================
  // Age phases
  // ==========================================================================
  // A tracker holds its age until its line has left the ID list and its
  // response, late or not, has come.

  localparam int unsigned PHASE_BIT = AGE_WIDTH - 2;

  logic [RD_TRACKERS-1:0] age_phase_vec;

  always_comb begin
    for (int unsigned entry = 0; entry < RD_TRACKERS; entry++) begin
      age_phase_vec[entry] = age_q[entry][PHASE_BIT];
    end
  end

  agl_age_phase #(
      .ENTRIES(RD_TRACKERS)
  ) u_age_phase (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pending_i(listed_q | waiting_q),
      .phase_i  (age_phase_vec),
      .phase_o  (age_phase_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic unused_free;

  assign unused_free = free_empty ^ free_full ^ credit_full;

`ifndef SYNTHESIS
  `AGL_ASSERT(a_alloc_once, alloc_i |-> !alloc_q[free_idx])
  `AGL_ASSERT(a_release_allocated, release_valid_q |-> !alloc_q[release_idx_q])
  `AGL_ASSERT(a_done_listed, done_valid_i |-> listed_q[done_trk_i[IDX_WIDTH-1:0]])
  `AGL_ASSERT(a_data_expected, data_hit |-> waiting_q[data_idx] && !pending_q[data_idx])
  `AGL_ASSERT(a_error_expected, error_hit |-> waiting_q[error_idx] && !pending_q[error_idx])
  `AGL_ASSERT(a_retry_expected, retry_hit |-> waiting_q[error_idx] && !pending_q[error_idx])
  `AGL_ASSERT(a_limit_expected, limit_hit |-> waiting_q[limit_idx] && !pending_q[limit_idx])
  `AGL_ASSERT(a_reissue_expected, reissue_hit |-> waiting_q[reissue_idx] && !pending_q[reissue_idx])
  `AGL_ASSERT(
      a_one_response, $onehot0(data_vec | error_vec | limit_vec | retry_vec)
      || ((data_vec & error_vec) == '0) && ((data_vec & limit_vec) == '0) && ((error_vec & limit_vec) == '0) && ((data_vec & retry_vec) == '0) && ((limit_vec & retry_vec) == '0))
  `AGL_ASSERT(a_tag_in_range,
              data_hit |-> (RD_TRK_WIDTH'(data_idx) == dati_i.tag[RD_TRK_WIDTH-1:0]))
  `AGL_ASSERT_HANDSHAKE(a_rreq, rreq_valid_o, rreq_ready_i, rreq_o)
  `AGL_ASSERT(a_credited_all_queued, $countones(pending_q & credited_q) == int'(credit_count))
  `AGL_ASSERT(a_credited_head, !credit_empty |-> pending_q[credit_idx] && credited_q[credit_idx])
  `AGL_COVER(c_timeout, |expire_vec)
  `AGL_COVER(c_late_data, data_hit && dead_q[data_idx])
  `AGL_COVER(c_reissue, reissue_hit)
  `AGL_COVER(c_error_burst, report_valid && (err_pending_q != report_grant))
  `AGL_COVER(c_credited_ahead_of_fresh, credit_pop && fresh_valid)

  // Credited reads leave REQ.R in the order their reissues were bound
  int unsigned bind_count_q;
  int unsigned leave_count_q;
  int unsigned bind_order_q  [RD_TRACKERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_count_q  <= 0;
      leave_count_q <= 0;
    end else begin
      bind_count_q  <= bind_count_q + 32'(reissue_hit);
      leave_count_q <= leave_count_q + 32'(rreq_valid_o && rreq_ready_i && rreq_o.credited);
    end
  end

  always_ff @(posedge clk_i) begin
    if (reissue_hit) begin
      bind_order_q[reissue_idx] <= bind_count_q;
    end
  end

  `AGL_ASSERT(
      a_credited_bind_order,
      (rreq_valid_o && rreq_ready_i && rreq_o.credited) |-> (bind_order_q[rreq_o.trk[IDX_WIDTH-1:0]] == leave_count_q))
`endif

endmodule
