// ============================================================================
// agl_snoop_hazard.sv : line records, same-line chains and snoop decisions
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_hazard
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
  import agl_snoop_pkg::*;
#(
    parameter int unsigned LINE_RECORDS = 256,
    parameter int unsigned WR_TRACKERS  = 128,
    parameter bit          MERGE_EN     = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic     rec_avail_o,
    output rec_idx_t rec_idx_o,
    input  logic     rec_pop_i,

    input  logic     line_valid_i,
    output logic     line_ready_o,
    input  wr_line_t line_i,

    output logic  wreq_valid_o,
    input  logic  wreq_ready_i,
    output wreq_t wreq_o,

    input logic      rspa_valid_i,
    input rspa_msg_t rspa_i,
    input logic      rspc_valid_i,
    input rspc_msg_t rspc_i,
    input logic      dati_valid_i,
    input dati_op_e  dati_op_i,
    input fab_tag_t  dati_tag_i,
    input logic      dati_poison_i,
    input logic      reissue_valid_i,
    input fab_tag_t  reissue_tag_i,
    input logic      limit_valid_i,
    input fab_tag_t  limit_tag_i,

    input  logic         snp_valid_i,
    input  snp_msg_t     snp_i,
    output logic         snp_rsp_valid_o,
    input  logic         snp_rsp_ready_i,
    output snp_rsp_msg_t snp_rsp_o,

    output logic       grant_valid_o,
    output trk_grant_t grant_o,
    output logic       fail_valid_o,
    output wr_trk_t    fail_trk_o,
    output logic       snp_query_valid_o,
    output wr_trk_t    snp_query_trk_o,
    output logic       snp_query_grant_o,
    input  logic       snp_query_eligible_i,
    input  logic       snp_query_busy_i,
    output logic       snp_force_o,
    output logic       snp_drop_o,
    input  logic       retire_valid_i,
    input  wr_retire_t retire_i,

    output wr_trk_t gdata_trk_o,
    output logic    gdata_live_o,

    output logic   bdone_valid_o,
    output bdone_t bdone_o,

    input  logic       timeout_tick_i,
    output logic       err_valid_o,
    output err_event_t err_o,

    output logic [1:0] age_phase_o,
    output logic       idle_o
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int unsigned REC_BITS = $clog2(LINE_RECORDS);
  localparam int unsigned TRK_BITS = $clog2(WR_TRACKERS);
  // Sizes below 16 records, used by the proofs, keep the CAM in one bank
  localparam int unsigned CAM_BANKS = (LINE_RECORDS >= 16) ? 4 : 1;
  localparam int unsigned SNP_COUNT_BITS = $clog2(RX_CREDITS + 1);

  typedef logic [REC_BITS-1:0] rec_sel_t;
  typedef logic [LINE_RECORDS-1:0] rec_vec_t;
  typedef logic [TRK_BITS-1:0] trk_sel_t;

  // Reduced builds leave the upper index bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rec_sel_t rec_sel(rec_idx_t idx);
    return idx[REC_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic rec_vec_t rec_onehot(logic valid, rec_sel_t idx);
    rec_vec_t vec;
    vec      = '0;
    vec[idx] = valid;
    return vec;
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Record table
  rec_state_e                      state_q             [LINE_RECORDS];
  wr_trk_t                         trk_q               [LINE_RECORDS];
  bslot_t                          bslot_q             [LINE_RECORDS];
  axi_id_t                         id_q                [LINE_RECORDS];
  age_t                            age_q               [LINE_RECORDS];
  err_kinds_t                      err_pend_q          [LINE_RECORDS];
  rec_vec_t                        full_q;
  rec_vec_t                        tail_q;
  rec_vec_t                        linked_q;
  rec_vec_t                        credited_q;
  rec_vec_t                        poison_q;
  rec_vec_t                        merging_q;
  rec_vec_t                        pend_q;
  rec_vec_t                        gpend_q;
  rec_vec_t                        release_q;
  rec_vec_t                        fail_wait_q;
  rec_vec_t                        bdone_wait_q;
  rec_vec_t                        bdone_error_q;
  logic       [   WR_TRACKERS-1:0] fail_pend_q;
  rec_vec_t                        live_vec;
  rec_vec_t                        owner_vec;
  rec_vec_t                        err_any_vec;

  // Record pool
  logic       [      REC_BITS-1:0] pool_idx;
  logic                            pool_empty;
  logic                            pool_full;
  logic                            push_valid_q;
  rec_sel_t                        push_idx_q;
  rec_vec_t                        release_req;
  rec_vec_t                        release_gnt;
  rec_sel_t                        release_idx;
  logic                            release_valid;

  // Lookup pipeline
  logic                            line_fire;
  logic                            snp_fire;
  logic                            lookup_fire;
  line_addr_t                      lookup_addr;
  logic                            lk_valid_q;
  logic                            lk_snoop_q;
  rec_sel_t                        lk_rec_q;
  rec_vec_t                        lk_self_q;
  snp_tag_t                        lk_stag_q;
  rec_vec_t                        cam_qualify;
  logic                            cam_hit;
  rec_sel_t                        cam_idx;
  rec_vec_t                        cam_hit_vec;
  rec_vec_t                        cam_match_vec;
  logic                            line_decide;
  logic                            snoop_lookup;
  rec_sel_t                        line_rec;

  // Snoop decision stage
  logic                            s2_valid_q;
  logic                            s2_hit_q;
  rec_sel_t                        s2_rec_q;
  snp_tag_t                        s2_stag_q;
  logic                            query_valid_q;
  rec_vec_t                        query_state;
  logic                            hit_query;
  wr_trk_t                         hit_trk;
  wr_trk_t                         query_trk_q;
  logic                            query_retired;
  logic                            lk_retire_valid_q;
  wr_trk_t                         lk_retire_trk_q;
  logic                            owner_retired;
  logic                            s2_retire_now;
  logic                            effect_requeue_q;
  logic                            effect_end_q;
  rec_sel_t                        effect_rec_q;
  rec_state_e                      s2_state;
  logic                            s2_owner;
  logic                            owner_granted;
  logic                            owner_cancel_queued;
  logic                            snp_requeue;
  logic                            snp_replace;
  logic                            retire_absorb;
  logic       [SNP_COUNT_BITS-1:0] snp_count_q;

  // Retire event, registered on entry
  logic                            retire_valid_q;
  wr_retire_t                      retire_q;

  // Inbound events
  logic                            rspa_write;
  logic                            gdata_write;
  rec_sel_t                        rspa_rec;
  logic                            grant_event;
  logic                            late_grant;
  logic                            retry_event;
  logic                            error_event;
  logic                            late_close;
  rec_sel_t                        dati_rec;
  logic                            gdata_event;
  logic                            late_gdata;
  rec_sel_t                        rspc_rec;
  logic                            comp_event;
  logic                            comp_linked;
  rec_sel_t                        limit_rec;
  logic                            limit_event;
  logic                            limit_linked;
  rec_sel_t                        reissue_rec;
  logic                            reissue_event;
  rec_sel_t                        retire_rec;
  logic                            retire_match;
  logic                            retire_commit;
  logic                            retire_end;
  rec_vec_t                        retire_mask;

  // Request queue and grant delivery
  rec_vec_t                        hold_vec;
  rec_vec_t                        request_sent;
  rec_vec_t                        request_pick;
  logic                            cancel_sent;
  line_addr_t                      wreq_addr;
  rec_vec_t                        grant_sent;
  logic                            snoop_grant;
  logic                            snoop_gdata;
  logic                            query_grant;
  logic                            s2_retire;

  // Timeouts
  rec_sel_t                        tout_idx;
  logic                            tout_fire;
  logic                            bdone_fire;

  // Ends
  rec_sel_t                        chain_idx;
  logic                            chain_pick;
  logic       [     END_PORTS-1:0] end_valid;
  rec_sel_t                        end_rec             [   END_PORTS];
  rec_vec_t                        end_vec;

  // Output pickers
  logic       [   WR_TRACKERS-1:0] fail_clear;
  rec_sel_t                        err_idx;
  logic                            err_pick;
  err_kinds_t                      err_kinds;
  line_addr_t                      err_addr;
  logic                            idle_q;

  // ==========================================================================
  // Record pool
  // ==========================================================================
  // Ended records are pushed back one per cycle. A record whose error event
  // is still waiting for the log port stays out of the pool, so the event
  // reads the right address and ID.

  agl_free_list #(
      .ENTRIES  (LINE_RECORDS),
      .IDX_WIDTH(REC_BITS)
  ) u_pool (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .avail_o   (rec_avail_o),
      .idx_o     (pool_idx),
      .pop_i     (rec_pop_i),
      .push_i    (push_valid_q),
      .push_idx_i(push_idx_q),
      .empty_o   (pool_empty),
      .full_o    (pool_full)
  );

  assign rec_idx_o   = rec_idx_t'(pool_idx);
  assign release_req = release_q & ~err_any_vec & ~fail_wait_q & ~bdone_wait_q;

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_release_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (release_req),
      .advance_i  (1'b1),
      .gnt_o      (release_gnt),
      .gnt_idx_o  (release_idx),
      .gnt_valid_o(release_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
      push_idx_q   <= '0;
    end else begin
      push_valid_q <= release_valid;
      push_idx_q   <= release_idx;
    end
  end

  // ==========================================================================
  // Retire event
  // ==========================================================================
  // Record state follows the retire one cycle after the ordering engine
  // reports it. Tracker-indexed outputs (grant, fail, query) still watch the
  // port itself, because a retired tracker can be reused at once.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= retire_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    retire_q <= retire_i;
  end

  // ==========================================================================
  // Lookup pipeline
  // ==========================================================================
  // A snoop takes the lookup port ahead of a closing line. Cycle 1 compares
  // addresses, cycle 2 qualifies the hits with the state of that cycle. A
  // snoop is never held at the input, because link credits keep the snoops
  // in the unit within RX_CREDITS, which the answer ring holds.

  assign snp_fire     = snp_valid_i;
  assign line_ready_o = !snp_fire;
  assign line_fire    = line_valid_i && line_ready_o;
  assign lookup_fire  = snp_fire || line_fire;
  assign lookup_addr  = snp_fire ? snp_i.addr : line_i.addr;
  assign line_rec     = rec_sel(line_i.rec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      lk_snoop_q <= 1'b0;
    end else begin
      lk_valid_q <= lookup_fire;
      lk_snoop_q <= snp_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_fire) begin
      lk_rec_q  <= line_rec;
      lk_self_q <= rec_onehot(1'b1, line_rec);
      lk_stag_q <= snp_i.stag;
    end
  end

  // Line lookups see the chain tail, and the record under lookup never
  // matches itself. A tail that ends in this cycle still hits, and the record
  // table wakes the new record one cycle later.
  assign cam_qualify = lk_snoop_q ? owner_vec : (tail_q & live_vec & ~lk_self_q);

  agl_line_cam #(
      .ENTRIES(LINE_RECORDS),
      .BANKS  (CAM_BANKS)
  ) u_cam (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (line_fire),
      .write_idx_i    (line_rec),
      .write_addr_i   (line_i.addr),
      .lookup_i       (lookup_fire),
      .lookup_addr_i  (lookup_addr),
      .qualify_i      (cam_qualify),
      .hit_o          (cam_hit),
      .hit_idx_o      (cam_idx),
      .hit_vec_o      (cam_hit_vec),
      .match_vec_o    (cam_match_vec),
      .read_a_onehot_i(request_pick),
      .read_a_addr_o  (wreq_addr),
      .read_b_idx_i   (err_idx),
      .read_b_addr_o  (err_addr)
  );

  assign line_decide  = lk_valid_q && !lk_snoop_q;
  assign snoop_lookup = lk_valid_q && lk_snoop_q;

  // ==========================================================================
  // Snoop decision stage
  // ==========================================================================
  // The query goes out registered with the owner found in cycle 2. The
  // decision reads the owner state once more, because a grant or a commit
  // may have landed in between.

  // The owner's fields are read through the one-hot hit vector rather than
  // the encoded index, to keep the encode off these paths
  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      query_state[r] = (state_q[r] == REC_REQUEST) || (state_q[r] == REC_GRANTED);
    end
  end

  assign hit_query = |(cam_hit_vec & linked_q & query_state);

  for (genvar b = 0; b < $bits(wr_trk_t); b++) begin : g_hit_trk
    rec_vec_t column;

    always_comb begin
      for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
        column[r] = trk_q[r][b];
      end
    end

    assign hit_trk[b] = |(column & cam_hit_vec);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_hit_q      <= 1'b0;
      query_valid_q <= 1'b0;
      snp_count_q   <= '0;
    end else begin
      s2_valid_q <= snoop_lookup;
      s2_hit_q <= snoop_lookup && cam_hit;
      query_valid_q <= snoop_lookup && hit_query;
      snp_count_q   <= snp_count_q + SNP_COUNT_BITS'(snp_fire) -
          SNP_COUNT_BITS'(snp_rsp_valid_o && snp_rsp_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_lookup) begin
      s2_rec_q    <= cam_idx;
      s2_stag_q   <= lk_stag_q;
      query_trk_q <= hit_trk;
    end
  end

  // The record state at the decision holds retires up to two cycles back.
  // A tracker that retired since the lookup may already be reused, so its
  // query is suppressed. The last retire is bypassed into the decision
  // (owner_retired), and the one before is already in the record state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_retire_valid_q <= 1'b0;
    end else begin
      lk_retire_valid_q <= retire_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    lk_retire_trk_q <= retire_q.trk;
  end

  assign owner_retired = query_valid_q && retire_valid_q && (retire_q.trk == query_trk_q);
  assign query_retired = owner_retired || (lk_retire_valid_q && (lk_retire_trk_q == query_trk_q));
  assign snp_query_valid_o = query_valid_q && !query_retired;
  assign snp_query_trk_o = query_trk_q;

  assign s2_state = state_q[s2_rec_q];
  assign s2_owner = s2_valid_q && s2_hit_q;

  // A grant not yet delivered reaches the ordering engine in the decision
  // cycle, so the engine judges the query with the grant in hand and a drop
  // cancels it there. A GRANT_DATA due on the grant port in this cycle goes
  // there, and every other grant goes with the query. The head therefore
  // keeps a grant that is still queued behind GRANT_DATA.
  assign s2_retire_now = retire_valid_i && (rec_sel(retire_i.rec) == s2_rec_q) &&
      (retire_i.trk == query_trk_q);
  assign s2_retire = s2_retire_now ||
      (retire_valid_q && (retire_rec == s2_rec_q) && (retire_q.trk == query_trk_q));
  assign snoop_grant = s2_owner && (s2_state == REC_GRANTED) && gpend_q[s2_rec_q] && !s2_retire;
  assign query_grant = snoop_grant && !snoop_gdata;
  assign snp_query_grant_o = query_grant;
  assign owner_granted = s2_owner && (s2_state == REC_GRANTED) && !owner_retired &&
      (!gpend_q[s2_rec_q] || snoop_grant || s2_retire_now);
  assign owner_cancel_queued = s2_owner && (s2_state == REC_CANCEL_QUEUED);

  agl_snoop_decide #(
      .SLOTS(RX_CREDITS)
  ) u_decide (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .decide_valid_i       (s2_valid_q),
      .decide_stag_i        (s2_stag_q),
      .decide_trk_i         (query_trk_q),
      .owner_granted_i      (owner_granted),
      .owner_retired_i      (s2_owner && (s2_state == REC_GRANTED) && owner_retired),
      .owner_retire_failed_i(retire_q.failed),
      .owner_cancel_queued_i(owner_cancel_queued),
      .query_eligible_i     (snp_query_eligible_i),
      .query_busy_i         (snp_query_busy_i),
      .force_o              (snp_force_o),
      .drop_o               (snp_drop_o),
      .requeue_o            (snp_requeue),
      .replace_o            (snp_replace),
      .retire_valid_i       (retire_valid_q),
      .retire_trk_i         (retire_q.trk),
      .retire_failed_i      (retire_q.failed),
      .retire_absorb_o      (retire_absorb),
      .rsp_valid_o          (snp_rsp_valid_o),
      .rsp_ready_i          (snp_rsp_ready_i),
      .rsp_o                (snp_rsp_o)
  );

  // The record table takes the decision one cycle later, to keep the
  // ordering engine answers off the record update. Meanwhile the record is
  // held out of the request queue and the grant delivery.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      effect_requeue_q <= 1'b0;
      effect_end_q     <= 1'b0;
    end else begin
      effect_requeue_q <= snp_requeue;
      effect_end_q     <= snp_replace;
    end
  end

  always_ff @(posedge clk_i) begin
    effect_rec_q <= s2_rec_q;
  end

  // ==========================================================================
  // Inbound events
  // ==========================================================================

  agl_snoop_inbound #(
      .LINE_RECORDS(LINE_RECORDS),
      .MERGE_EN    (MERGE_EN)
  ) u_inbound (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .trk_i           (trk_q),
      .linked_i        (linked_q),
      .fail_wait_i     (fail_wait_q),
      .bdone_wait_i    (bdone_wait_q),
      .rspa_valid_i    (rspa_valid_i),
      .rspa_i          (rspa_i),
      .rspc_valid_i    (rspc_valid_i),
      .rspc_i          (rspc_i),
      .dati_valid_i    (dati_valid_i),
      .dati_op_i       (dati_op_i),
      .dati_tag_i      (dati_tag_i),
      .reissue_valid_i (reissue_valid_i),
      .reissue_tag_i   (reissue_tag_i),
      .limit_valid_i   (limit_valid_i),
      .limit_tag_i     (limit_tag_i),
      .retire_now_i    (retire_valid_i),
      .retire_now_rec_i(rec_sel(retire_i.rec)),
      .retire_valid_i  (retire_valid_q),
      .retire_i        (retire_q),
      .retire_absorb_i (retire_absorb),
      .rspa_rec_o      (rspa_rec),
      .grant_o         (grant_event),
      .late_grant_o    (late_grant),
      .retry_o         (retry_event),
      .error_o         (error_event),
      .late_close_o    (late_close),
      .dati_rec_o      (dati_rec),
      .gdata_o         (gdata_event),
      .late_gdata_o    (late_gdata),
      .gdata_trk_o     (gdata_trk_o),
      .rspc_rec_o      (rspc_rec),
      .comp_o          (comp_event),
      .comp_linked_o   (comp_linked),
      .limit_rec_o     (limit_rec),
      .limit_o         (limit_event),
      .limit_linked_o  (limit_linked),
      .reissue_rec_o   (reissue_rec),
      .reissue_o       (reissue_event),
      .retire_rec_o    (retire_rec),
      .retire_match_o  (retire_match),
      .retire_commit_o (retire_commit),
      .retire_end_o    (retire_end),
      .retire_mask_o   (retire_mask),
      .timeout_fire_o  (tout_fire),
      .bdone_fire_o    (bdone_fire),
      .timeout_rec_o   (tout_idx)
  );

  assign gdata_live_o = gdata_event;

  // Operation decode for the record table, which qualifies each event with
  // the record's own state
  assign rspa_write = rspa_valid_i && !tag_is_rd(rspa_i.tag);
  assign gdata_write = MERGE_EN && dati_valid_i && (dati_op_i == DATI_GRANT_DATA) && !tag_is_rd(
      dati_tag_i
  );

  // ==========================================================================
  // Record table
  // ==========================================================================

  agl_snoop_table #(
      .LINE_RECORDS(LINE_RECORDS),
      .WR_TRACKERS (WR_TRACKERS)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timeout_tick_i   (timeout_tick_i),
      .line_fire_i      (line_fire),
      .line_rec_i       (line_rec),
      .line_i           (line_i),
      .decide_i         (line_decide),
      .decide_rec_i     (lk_rec_q),
      .chain_hit_i      (cam_hit),
      .chain_pred_i     (cam_idx),
      .chain_pred_vec_i (cam_hit_vec),
      .request_sent_i   (request_sent),
      .grant_sent_i     (grant_sent),
      .rspa_grant_op_i  (rspa_write && (rspa_i.op == RSPA_GRANT)),
      .rspa_retry_op_i  (rspa_write && (rspa_i.op == RSPA_RETRY)),
      .rspa_error_op_i  (rspa_write && (rspa_i.op == RSPA_ERROR)),
      .rspa_grant_i     (grant_event),
      .rspa_late_grant_i(late_grant),
      .rspa_retry_i     (retry_event),
      .rspa_error_i     (error_event),
      .rspa_rec_i       (rspa_rec),
      .gdata_op_i       (gdata_write),
      .gdata_grant_i    (gdata_event),
      .gdata_late_i     (late_gdata),
      .gdata_poison_i   (dati_poison_i),
      .gdata_rec_i      (dati_rec),
      .limit_op_i       (limit_valid_i && !tag_is_rd(limit_tag_i)),
      .limit_i          (limit_linked),
      .limit_rec_i      (limit_rec),
      .reissue_op_i     (reissue_valid_i && !tag_is_rd(reissue_tag_i)),
      .reissue_i        (reissue_event),
      .reissue_rec_i    (reissue_rec),
      .comp_error_op_i  (rspc_valid_i && !tag_is_rd(rspc_i.tag) && (rspc_i.status == COMP_ERROR)),
      .comp_error_i     (comp_linked && (rspc_i.status == COMP_ERROR)),
      .comp_rec_i       (rspc_rec),
      .comp_defer_i     (comp_linked && bdone_fire),
      .retire_valid_i   (retire_valid_q),
      .retire_trk_i     (retire_q.trk),
      .retire_now_i     (retire_valid_i),
      .retire_now_trk_i (retire_i.trk),
      .retire_match_i   (retire_match),
      .retire_commit_i  (retire_commit),
      .retire_absorb_i  (retire_absorb),
      .retire_rec_i     (retire_rec),
      .snoop_requeue_i  (effect_requeue_q),
      .snoop_rec_i      (effect_rec_q),
      .timeout_fire_i   (tout_fire),
      .bdone_fire_i     (bdone_fire),
      .timeout_rec_i    (tout_idx),
      .end_valid_i      (end_valid),
      .end_rec_i        (end_rec),
      .release_clear_i  (release_gnt),
      .fail_clear_i     (fail_clear),
      .err_pick_i       (err_pick),
      .err_rec_i        (err_idx),
      .err_kinds_i      (err_kinds),
      .state_o          (state_q),
      .trk_o            (trk_q),
      .bslot_o          (bslot_q),
      .id_o             (id_q),
      .age_o            (age_q),
      .err_pend_o       (err_pend_q),
      .full_o           (full_q),
      .tail_o           (tail_q),
      .linked_o         (linked_q),
      .credited_o       (credited_q),
      .poison_o         (poison_q),
      .merging_o        (merging_q),
      .pend_o           (pend_q),
      .gpend_o          (gpend_q),
      .release_o        (release_q),
      .fail_wait_o      (fail_wait_q),
      .bdone_wait_o     (bdone_wait_q),
      .bdone_error_o    (bdone_error_q),
      .fail_pend_o      (fail_pend_q),
      .live_o           (live_vec),
      .owner_o          (owner_vec),
      .err_any_o        (err_any_vec),
      .end_vec_o        (end_vec),
      .chain_pick_o     (chain_pick),
      .chain_rec_o      (chain_idx)
  );

  // ==========================================================================
  // Request queue and grant delivery
  // ==========================================================================

  assign hold_vec = retire_mask | rec_onehot(
      s2_valid_q, s2_rec_q
  ) | rec_onehot(
      effect_requeue_q || effect_end_q, effect_rec_q
  );

  agl_snoop_request #(
      .LINE_RECORDS(LINE_RECORDS)
  ) u_request (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .trk_i           (trk_q),
      .age_i           (age_q),
      .full_i          (full_q),
      .credited_i      (credited_q),
      .merging_i       (merging_q),
      .pend_i          (pend_q),
      .gpend_i         (gpend_q),
      .request_hold_i  (hold_vec),
      .retire_now_i    (retire_valid_i),
      .retire_now_rec_i(rec_sel(retire_i.rec)),
      .retire_now_trk_i(retire_i.trk),
      .retire_valid_i  (retire_valid_q),
      .retire_rec_i    (retire_rec),
      .retire_trk_i    (retire_q.trk),
      .grant_hold_i    (effect_requeue_q),
      .grant_hold_rec_i(effect_rec_q),
      .reissue_i       (reissue_event),
      .reissue_rec_i   (reissue_rec),
      .request_sent_o  (request_sent),
      .request_pick_o  (request_pick),
      .cancel_sent_o   (cancel_sent),
      .request_addr_i  (wreq_addr),
      .wreq_valid_o    (wreq_valid_o),
      .wreq_ready_i    (wreq_ready_i),
      .wreq_o          (wreq_o),
      .rspa_grant_i    (grant_event),
      .rspa_rec_i      (rspa_rec),
      .gdata_grant_i   (gdata_event),
      .gdata_rec_i     (dati_rec),
      .snoop_valid_i   (s2_owner),
      .snoop_rec_i     (s2_rec_q),
      .snoop_grant_i   (query_grant),
      .snoop_gdata_o   (snoop_gdata),
      .grant_sent_o    (grant_sent),
      .grant_valid_o   (grant_valid_o),
      .grant_o         (grant_o)
  );

  // ==========================================================================
  // End ports
  // ==========================================================================

  always_comb begin
    end_valid             = '0;
    end_valid[END_COMP]   = comp_event;
    end_valid[END_RSPA]   = error_event || late_close;
    end_valid[END_LIMIT]  = limit_event;
    end_valid[END_CANCEL] = cancel_sent;
    end_valid[END_RETIRE] = retire_end;
    end_valid[END_SNOOP]  = effect_end_q;
    end_valid[END_CHAIN]  = chain_pick;


    end_rec               = '{default: '0};
    end_rec[END_COMP]     = rspc_rec;
    end_rec[END_RSPA]     = rspa_rec;
    end_rec[END_LIMIT]    = limit_rec;
    end_rec[END_CANCEL]   = rec_sel(wreq_o.rec);
    end_rec[END_RETIRE]   = retire_rec;
    end_rec[END_SNOOP]    = effect_rec_q;
    end_rec[END_CHAIN]    = chain_idx;

  end

  // ==========================================================================
  // Fail, B completion and error outputs
  // ==========================================================================

  agl_snoop_events #(
      .LINE_RECORDS(LINE_RECORDS),
      .WR_TRACKERS (WR_TRACKERS)
  ) u_events (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bslot_i         (bslot_q),
      .id_i            (id_q),
      .err_pend_i      (err_pend_q),
      .err_any_i       (err_any_vec),
      .poison_i        (poison_q),
      .bdone_error_i   (bdone_error_q),
      .fail_pend_i     (fail_pend_q),
      .retire_valid_i  (retire_valid_i),
      .retire_trk_i    (retire_i.trk),
      .fail_clear_o    (fail_clear),
      .fail_valid_o    (fail_valid_o),
      .fail_o          (fail_trk_o),
      .comp_i          (comp_linked),
      .comp_error_i    (rspc_i.status == COMP_ERROR),
      .comp_rec_i      (rspc_rec),
      .late_bdone_i    (bdone_fire),
      .late_bdone_rec_i(tout_idx),
      .bdone_valid_o   (bdone_valid_o),
      .bdone_o         (bdone_o),
      .err_pick_o      (err_pick),
      .err_rec_o       (err_idx),
      .err_kinds_o     (err_kinds),
      .err_addr_i      (err_addr),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o)
  );

  // ==========================================================================
  // Age phases
  // ==========================================================================
  // Bit p is set while a live record has age bit 14 equal to p

  localparam int unsigned PHASE_BIT = AGE_WIDTH - 2;

  logic [LINE_RECORDS-1:0] age_phase_vec;

  always_comb begin
    for (int unsigned entry = 0; entry < LINE_RECORDS; entry++) begin
      age_phase_vec[entry] = age_q[entry][PHASE_BIT];
    end
  end

  agl_age_phase #(
      .ENTRIES(LINE_RECORDS)
  ) u_age_phase (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pending_i(live_vec),
      .phase_i  (age_phase_vec),
      .phase_o  (age_phase_o)
  );

  // ==========================================================================
  // Idle
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= pool_full && !(|release_q) && (snp_count_q == '0) && !push_valid_q;
    end
  end

  assign idle_o = idle_q;

  logic unused_signals;
  assign unused_signals = ^{pool_empty, release_gnt, cam_match_vec,
                            line_i.strict, line_i.last, line_i.seq, retire_q.forced};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT
  // Never two live grant holders or requesters of one line
  `AGL_ASSERT(a_one_owner, snoop_lookup |-> $onehot0(cam_hit_vec))
  `AGL_ASSERT(a_one_tail, line_decide |-> $onehot0(cam_hit_vec))

  // One live grant per line: a grant request leaves only while no other
  // record of its line is requesting, retried, granted, or committed
  // without its COMP
  rec_vec_t same_line_live;

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      same_line_live[r] = (u_cam.addr_q[r] == wreq_addr) &&
          (owner_vec[r] || (state_q[r] == REC_RETRIED));
    end
  end

  `AGL_ASSERT(a_one_live_grant, (|request_sent) |-> ((same_line_live & ~request_sent) == '0))

  `AGL_ASSERT(a_query_for_grant, owner_granted |-> snp_query_valid_o)
  `AGL_ASSERT(a_query_grant_queried, snp_query_grant_o |-> snp_query_valid_o)
  `AGL_ASSERT(a_query_grant_plain, snp_query_grant_o |-> !merging_q[s2_rec_q])

  // Snoops between admission and answer, bounded by the SNP credits
  `AGL_ASSERT(a_snp_count, snp_count_q <= SNP_COUNT_BITS'(RX_CREDITS))

  // Answer bound. A snoop is answered within SNP_UNIT_BOUND counted cycles of
  // its admission. With the SNP input register and snoop stage ahead and the
  // RSP.S register behind, that is the limit from SNP arrival to SNP_RSP of the
  // Interface Specification, section 6. Cycles in which RSP.S has no credit
  // are not counted, nor cycles in which the ordering engine owes a retire
  // longer than RETIRE_WAIT of the decision stage. Answers leave in admission
  // order, so a ring of ages in that order names the one being answered.
  localparam int unsigned SNP_UNIT_BOUND = 13;
  localparam int unsigned BOUND_BITS = 5;
  localparam int unsigned RING_BITS = $clog2(RX_CREDITS) + 1;

  typedef logic [BOUND_BITS-1:0] bound_age_t;

  logic                 bound_count;
  bound_age_t           ring_age_q [2**RING_BITS];
  snp_tag_t             ring_stag_q[2**RING_BITS];
  logic [RING_BITS-1:0] ring_in_q;
  logic [RING_BITS-1:0] ring_out_q;
  logic                 rsp_fire;

  assign bound_count = !(snp_rsp_valid_o && !snp_rsp_ready_i) && !u_decide.retire_late;
  assign rsp_fire    = snp_rsp_valid_o && snp_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_in_q  <= '0;
      ring_out_q <= '0;
    end else begin
      for (int unsigned e = 0; e < 2 ** RING_BITS; e++) begin
        if (bound_count && (ring_age_q[e] != '1)) begin
          ring_age_q[e] <= ring_age_q[e] + 1'b1;
        end
      end
      if (snp_fire) begin
        ring_age_q[ring_in_q]  <= bound_age_t'(bound_count);
        ring_stag_q[ring_in_q] <= snp_i.stag;
        ring_in_q              <= ring_in_q + 1'b1;
      end
      if (rsp_fire) begin
        ring_out_q <= ring_out_q + 1'b1;
      end
    end
  end

  `AGL_ASSERT(a_snp_answer_order, rsp_fire |-> (snp_rsp_o.stag == ring_stag_q[ring_out_q]))
  `AGL_ASSERT(a_snp_answer_bound,
              (ring_out_q != ring_in_q) |-> (ring_age_q[ring_out_q] <= bound_age_t'(SNP_UNIT_BOUND)))

  `AGL_COVER(c_chain_wait, line_decide && cam_hit)
  `AGL_COVER(c_end_bypass, line_decide && |(cam_match_vec & tail_q & end_vec))
  `AGL_COVER(c_snoop_force, snp_force_o)
  `AGL_COVER(c_snoop_drop, snp_drop_o)
  `AGL_COVER(c_snoop_replace, snp_replace)
  `AGL_COVER(c_timeout, tout_fire)
  `AGL_COVER(c_comp_defer, comp_linked && bdone_fire)
`endif
`endif

endmodule
