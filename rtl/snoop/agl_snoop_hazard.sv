// ============================================================================
// agl_snoop_hazard.sv : line records, same-line chains and snoop decisions
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_hazard
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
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
    output logic         snp_ready_o,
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

    output logic idle_o
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int unsigned REC_BITS = $clog2(LINE_RECORDS);
  localparam int unsigned TRK_BITS = $clog2(WR_TRACKERS);
  localparam int unsigned CAM_BANKS = 4;
  localparam int unsigned SNP_SLOTS = 4;
  localparam int unsigned SNP_COUNT_BITS = $clog2(SNP_SLOTS + 1);
  localparam int unsigned ERR_KINDS = 4;
  localparam int unsigned TIMEOUT_AGE = 2;

  // End ports, one record each per cycle
  localparam int unsigned END_COMP = 0;
  localparam int unsigned END_RSPA = 1;
  localparam int unsigned END_LIMIT = 2;
  localparam int unsigned END_CANCEL = 3;
  localparam int unsigned END_RETIRE = 4;
  localparam int unsigned END_SNOOP = 5;
  localparam int unsigned END_CHAIN = 6;
  localparam int unsigned END_TIMEOUT = 7;
  localparam int unsigned END_PORTS = 8;

  typedef logic [REC_BITS-1:0] rec_sel_t;
  typedef logic [LINE_RECORDS-1:0] rec_vec_t;
  typedef logic [TRK_BITS-1:0] trk_sel_t;
  typedef logic [WR_TRACKERS-1:0] trk_vec_t;
  typedef logic [TIMEOUT_AGE-1:0] tout_age_t;
  typedef logic [ERR_KINDS-1:0] err_kinds_t;

  typedef enum logic [3:0] {
    REC_FREE          = 4'd0,
    REC_LOOKUP        = 4'd1,
    REC_WAIT          = 4'd2,
    REC_IDLE          = 4'd3,
    REC_QUEUED        = 4'd4,
    REC_REQUEST       = 4'd5,
    REC_RETRIED       = 4'd6,
    REC_GRANTED       = 4'd7,
    REC_COMMITTED     = 4'd8,
    REC_CANCEL_QUEUED = 4'd9,
    REC_CANCEL_SENT   = 4'd10,
    REC_DONE_WAIT     = 4'd11
  } rec_state_e;

  // Reduced builds leave the upper index bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rec_sel_t rec_sel(rec_idx_t idx);
    return idx[REC_BITS-1:0];
  endfunction

  function automatic trk_sel_t trk_sel(wr_trk_t trk);
    return trk[TRK_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic rec_vec_t rec_onehot(logic valid, rec_sel_t idx);
    rec_vec_t vec;
    vec      = '0;
    vec[idx] = valid;
    return vec;
  endfunction

  function automatic trk_vec_t trk_onehot(logic valid, trk_sel_t idx);
    trk_vec_t vec;
    vec      = '0;
    vec[idx] = valid;
    return vec;
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Record table
  rec_state_e                      state_q             [LINE_RECORDS];
  rec_state_e                      state_d             [LINE_RECORDS];
  wr_trk_t                         trk_q               [LINE_RECORDS];
  bslot_t                          bslot_q             [LINE_RECORDS];
  axi_id_t                         id_q                [LINE_RECORDS];
  age_t                            age_q               [LINE_RECORDS];
  rec_sel_t                        succ_q              [LINE_RECORDS];
  rec_sel_t                        succ_d              [LINE_RECORDS];
  tout_age_t                       tage_q              [LINE_RECORDS];
  tout_age_t                       tage_d              [LINE_RECORDS];
  err_kinds_t                      err_pend_q          [LINE_RECORDS];
  err_kinds_t                      err_pend_d          [LINE_RECORDS];
  rec_vec_t                        full_q;
  rec_vec_t                        empty_q;
  rec_vec_t                        tail_q;
  rec_vec_t                        tail_d;
  rec_vec_t                        pred_q;
  rec_vec_t                        pred_d;
  rec_vec_t                        succ_valid_q;
  rec_vec_t                        succ_valid_d;
  rec_vec_t                        linked_q;
  rec_vec_t                        linked_d;
  rec_vec_t                        credited_q;
  rec_vec_t                        credited_d;
  rec_vec_t                        poison_q;
  rec_vec_t                        poison_d;
  rec_vec_t                        merging_q;
  rec_vec_t                        merging_d;
  rec_vec_t                        pend_q;
  rec_vec_t                        pend_d;
  rec_vec_t                        gpend_q;
  rec_vec_t                        gpend_d;
  rec_vec_t                        release_q;
  rec_vec_t                        release_d;
  rec_vec_t                        late_q;
  rec_vec_t                        late_d;
  trk_vec_t                        fail_pend_q;
  trk_vec_t                        fail_pend_d;

  // State classes
  rec_vec_t                        live_vec;
  rec_vec_t                        owner_vec;
  rec_vec_t                        chain_done_vec;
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
  wr_trk_t                         query_trk_q;
  rec_state_e                      s2_state;
  logic                            s2_owner;
  logic                            owner_granted;
  logic                            owner_grant_pending;
  logic                            owner_cancel_queued;
  logic                            snp_requeue;
  logic                            snp_replace;
  logic                            retire_absorb;
  logic       [SNP_COUNT_BITS-1:0] snp_count_q;

  // Inbound events
  rec_sel_t                        rspa_rec;
  logic                            rspa_write;
  logic                            rspa_expected;
  logic                            grant_event;
  logic                            late_grant;
  logic                            retry_event;
  logic                            error_event;
  logic                            late_close;
  rec_sel_t                        dati_rec;
  logic                            gdata_write;
  logic                            gdata_event;
  logic                            late_gdata;
  rec_sel_t                        rspc_rec;
  logic                            comp_event;
  logic                            comp_linked;
  rec_sel_t                        limit_rec;
  logic                            limit_event;
  rec_sel_t                        reissue_rec;
  logic                            reissue_event;
  rec_sel_t                        retire_rec;
  logic                            retire_match;
  logic                            retire_commit;
  logic                            retire_end;
  rec_vec_t                        retire_mask;

  // Request queue
  rec_vec_t                        wreq_req;
  rec_vec_t                        wreq_gnt;
  rec_sel_t                        wreq_idx;
  logic                            wreq_pick;
  logic                            wreq_load;
  logic                            wreq_fire;
  line_addr_t                      wreq_addr;
  logic                            wreq_valid_q;
  wreq_t                           wreq_q;

  // Grant delivery
  rec_vec_t                        grant_req;
  rec_vec_t                        grant_gnt;
  rec_sel_t                        grant_idx;
  logic                            grant_pick;

  // Timeouts
  rec_vec_t                        tout_req;
  rec_vec_t                        tout_gnt;
  rec_sel_t                        tout_idx;
  logic                            tout_pick;
  logic                            tout_conflict;
  logic                            tout_fire;
  rec_state_e                      tout_state;

  // Chain release
  rec_vec_t                        chain_gnt;
  rec_sel_t                        chain_idx;
  logic                            chain_pick;

  // Ends and wakes
  logic       [     END_PORTS-1:0] end_valid;
  rec_sel_t                        end_rec             [   END_PORTS];
  rec_vec_t                        end_vec;
  rec_vec_t                        wake_vec;

  // Fail, bdone and error outputs
  trk_vec_t                        fail_req;
  trk_vec_t                        fail_gnt;
  trk_sel_t                        fail_idx;
  logic                            fail_pick;
  logic                            bdone_valid_q;
  bdone_t                          bdone_q;
  rec_vec_t                        err_gnt;
  rec_sel_t                        err_idx;
  logic                            err_pick;
  err_kinds_t                      err_kinds;
  err_type_e                       err_kind;
  line_addr_t                      err_addr;
  logic                            err_valid_q;
  err_event_t                      err_q;
  logic                            idle_q;

  // ==========================================================================
  // State classes
  // ==========================================================================

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      live_vec[r] = (state_q[r] != REC_FREE);
      owner_vec[r]      = (state_q[r] == REC_REQUEST) || (state_q[r] == REC_GRANTED) ||
          (state_q[r] == REC_COMMITTED) || (state_q[r] == REC_CANCEL_QUEUED) ||
          (state_q[r] == REC_CANCEL_SENT);
      chain_done_vec[r] = (state_q[r] == REC_DONE_WAIT) && !pred_q[r];
      err_any_vec[r] = |err_pend_q[r];
    end
  end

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
  assign release_req = release_q & ~err_any_vec;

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
  // Lookup pipeline
  // ==========================================================================
  // A snoop takes the lookup port ahead of a closing line. Cycle 1 compares
  // addresses, cycle 2 qualifies the hits with the state of that cycle.

  assign snp_ready_o  = (snp_count_q < SNP_COUNT_BITS'(SNP_SLOTS));
  assign snp_fire     = snp_valid_i && snp_ready_o;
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
      lk_stag_q <= snp_i.stag;
    end
  end

  // Line lookups see the chain tail. A record that ends in this cycle is
  // masked out, so the new record never waits behind a finished one, and the
  // record under lookup never matches itself.
  assign cam_qualify = lk_snoop_q ? owner_vec : (tail_q & live_vec & ~end_vec & ~rec_onehot(
      1'b1, lk_rec_q
  ));

  agl_line_cam #(
      .ENTRIES(LINE_RECORDS),
      .BANKS  (CAM_BANKS)
  ) u_cam (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (line_fire),
      .write_idx_i  (line_rec),
      .write_addr_i (line_i.addr),
      .lookup_i     (lookup_fire),
      .lookup_addr_i(lookup_addr),
      .qualify_i    (cam_qualify),
      .hit_o        (cam_hit),
      .hit_idx_o    (cam_idx),
      .hit_vec_o    (cam_hit_vec),
      .match_vec_o  (cam_match_vec),
      .read_a_idx_i (wreq_idx),
      .read_a_addr_o(wreq_addr),
      .read_b_idx_i (err_idx),
      .read_b_addr_o(err_addr)
  );

  assign line_decide  = lk_valid_q && !lk_snoop_q;
  assign snoop_lookup = lk_valid_q && lk_snoop_q;

  // Line record fields
  always_ff @(posedge clk_i) begin
    if (line_fire) begin
      trk_q[line_rec]   <= line_i.trk;
      bslot_q[line_rec] <= line_i.bslot;
      id_q[line_rec]    <= line_i.id;
      age_q[line_rec]   <= line_i.age;
      full_q[line_rec]  <= &line_i.mask;
      empty_q[line_rec] <= !(|line_i.mask) || line_i.rejected;
    end
  end

  // ==========================================================================
  // Snoop decision stage
  // ==========================================================================
  // The query goes out registered with the owner found in cycle 2. The
  // decision reads the owner state once more, because a grant or a commit
  // may have landed in between.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_hit_q      <= 1'b0;
      query_valid_q <= 1'b0;
      snp_count_q   <= '0;
    end else begin
      s2_valid_q <= snoop_lookup;
      s2_hit_q <= snoop_lookup && cam_hit;
      query_valid_q <= snoop_lookup && cam_hit && linked_q[cam_idx] &&
          ((state_q[cam_idx] == REC_REQUEST) || (state_q[cam_idx] == REC_GRANTED));
      snp_count_q   <= snp_count_q + SNP_COUNT_BITS'(snp_fire) -
          SNP_COUNT_BITS'(snp_rsp_valid_o && snp_rsp_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_lookup) begin
      s2_rec_q    <= cam_idx;
      s2_stag_q   <= lk_stag_q;
      query_trk_q <= trk_q[cam_idx];
    end
  end

  assign snp_query_valid_o   = query_valid_q;
  assign snp_query_trk_o     = query_trk_q;

  assign s2_state            = state_q[s2_rec_q];
  assign s2_owner            = s2_valid_q && s2_hit_q;
  assign owner_granted       = s2_owner && (s2_state == REC_GRANTED) && !gpend_q[s2_rec_q];
  assign owner_grant_pending = s2_owner && (s2_state == REC_GRANTED) && gpend_q[s2_rec_q];
  assign owner_cancel_queued = s2_owner && (s2_state == REC_CANCEL_QUEUED);

  agl_snoop_decide #(
      .SLOTS(SNP_SLOTS)
  ) u_decide (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .decide_valid_i       (s2_valid_q),
      .decide_stag_i        (s2_stag_q),
      .decide_trk_i         (query_trk_q),
      .owner_granted_i      (owner_granted),
      .owner_grant_pending_i(owner_grant_pending),
      .owner_cancel_queued_i(owner_cancel_queued),
      .query_eligible_i     (snp_query_eligible_i),
      .query_busy_i         (snp_query_busy_i),
      .force_o              (snp_force_o),
      .drop_o               (snp_drop_o),
      .requeue_o            (snp_requeue),
      .replace_o            (snp_replace),
      .retire_valid_i       (retire_valid_i),
      .retire_trk_i         (retire_i.trk),
      .retire_failed_i      (retire_i.failed),
      .retire_absorb_o      (retire_absorb),
      .rsp_valid_o          (snp_rsp_valid_o),
      .rsp_ready_i          (snp_rsp_ready_i),
      .rsp_o                (snp_rsp_o)
  );

  // ==========================================================================
  // Inbound events
  // ==========================================================================
  // A record without links is an orphan. Its late response only closes it.

  assign rspa_rec = rec_sel(rspa_i.tag[REC_WIDTH-1:0]);
  assign rspa_write = rspa_valid_i && !tag_is_rd(rspa_i.tag);
  assign rspa_expected = rspa_write && (state_q[rspa_rec] == REC_REQUEST);
  assign grant_event = rspa_expected && (rspa_i.op == RSPA_GRANT) && linked_q[rspa_rec];
  assign late_grant = rspa_expected && (rspa_i.op == RSPA_GRANT) && !linked_q[rspa_rec];
  assign retry_event = rspa_expected && (rspa_i.op == RSPA_RETRY) && linked_q[rspa_rec];
  assign error_event = rspa_expected && (rspa_i.op == RSPA_ERROR) && linked_q[rspa_rec];
  assign late_close    = rspa_expected && !linked_q[rspa_rec] &&
      ((rspa_i.op == RSPA_RETRY) || (rspa_i.op == RSPA_ERROR));

  assign dati_rec = rec_sel(dati_tag_i[REC_WIDTH-1:0]);
  assign gdata_write = MERGE_EN && dati_valid_i && (dati_op_i == DATI_GRANT_DATA) && !tag_is_rd(
      dati_tag_i
  ) && (state_q[dati_rec] == REC_REQUEST);
  assign gdata_event = gdata_write && linked_q[dati_rec];
  assign late_gdata = gdata_write && !linked_q[dati_rec];
  assign gdata_trk_o = trk_q[dati_rec];
  assign gdata_live_o = gdata_event;

  assign rspc_rec = rec_sel(rspc_i.tag[REC_WIDTH-1:0]);
  assign comp_event = rspc_valid_i && !tag_is_rd(
      rspc_i.tag
  ) && (state_q[rspc_rec] == REC_COMMITTED);
  assign comp_linked = comp_event && linked_q[rspc_rec];

  // The limit may come with the RETRY that crossed it
  assign limit_rec = rec_sel(limit_tag_i[REC_WIDTH-1:0]);
  assign limit_event = limit_valid_i && !tag_is_rd(
      limit_tag_i
  ) && linked_q[limit_rec] &&
      ((state_q[limit_rec] == REC_RETRIED) || (state_q[limit_rec] == REC_REQUEST));

  assign reissue_rec = rec_sel(reissue_tag_i[REC_WIDTH-1:0]);
  assign reissue_event = reissue_valid_i && !tag_is_rd(
      reissue_tag_i
  ) && linked_q[reissue_rec] && !(limit_event && (limit_rec == reissue_rec)) &&
      ((state_q[reissue_rec] == REC_RETRIED) || (retry_event && (rspa_rec == reissue_rec)));

  // A retirement counts only for the record that still links its tracker,
  // because a timed-out or failed record may already have been reused.
  assign retire_rec = rec_sel(retire_i.rec);
  assign retire_match  = retire_valid_i && linked_q[retire_rec] &&
      (trk_q[retire_rec] == retire_i.trk) && (state_q[retire_rec] != REC_FREE);
  assign retire_commit = !retire_i.no_traffic && !retire_i.failed;
  assign retire_mask = rec_onehot(retire_valid_i, retire_rec);

  always_comb begin
    retire_end = 1'b0;
    if (retire_match && !retire_commit) begin
      case (state_q[retire_rec])
        REC_IDLE, REC_QUEUED, REC_RETRIED: retire_end = 1'b1;
        REC_GRANTED:                       retire_end = retire_absorb;
        default:                           retire_end = 1'b0;
      endcase
    end
    if ((error_event && (rspa_rec == retire_rec)) || (limit_event && (limit_rec == retire_rec))) begin
      retire_end = 1'b0;
    end
  end

  // ==========================================================================
  // Request queue
  // ==========================================================================
  // Pending requests are picked round robin into one output register. A
  // record that retires or meets a snoop decision this cycle is held back.

  assign wreq_req  = pend_q & ~retire_mask & ~rec_onehot(s2_valid_q, s2_rec_q);
  assign wreq_load = !wreq_valid_q || wreq_ready_i;
  assign wreq_fire = wreq_valid_q && wreq_ready_i;

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_wreq_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wreq_req),
      .advance_i  (wreq_load),
      .gnt_o      (wreq_gnt),
      .gnt_idx_o  (wreq_idx),
      .gnt_valid_o(wreq_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wreq_valid_q <= 1'b0;
    end else if (wreq_load) begin
      wreq_valid_q <= wreq_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wreq_load && wreq_pick) begin
      if (state_q[wreq_idx] == REC_CANCEL_QUEUED) begin
        wreq_q.kind <= WREQ_CANCEL;
      end else if (full_q[wreq_idx]) begin
        wreq_q.kind <= WREQ_GRANT_FULL;
      end else begin
        wreq_q.kind <= WREQ_GRANT_PART;
      end
      wreq_q.rec      <= rec_idx_t'(wreq_idx);
      wreq_q.addr     <= wreq_addr;
      wreq_q.age      <= age_q[wreq_idx];
      wreq_q.credited <= credited_q[wreq_idx];
    end
  end

  assign wreq_valid_o = wreq_valid_q;
  assign wreq_o       = wreq_q;

  // ==========================================================================
  // Grant delivery
  // ==========================================================================
  // GRANT and GRANT_DATA can land in one cycle, so grants reach the ordering
  // engine one per cycle through this pick. A grant still waiting here is
  // cancelled by a snoop without involving the ordering engine.

  assign grant_req    = gpend_q & ~retire_mask & ~rec_onehot(s2_valid_q, s2_rec_q);

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_grant_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (grant_req),
      .advance_i  (1'b1),
      .gnt_o      (grant_gnt),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_pick)
  );

  assign grant_valid_o   = grant_pick;
  assign grant_o.trk     = trk_q[grant_idx];
  assign grant_o.merging = merging_q[grant_idx];

  // ==========================================================================
  // Timeouts
  // ==========================================================================
  // One expired record is handled per cycle, and only when no other event
  // touches it in that cycle.

  assign tout_req        = late_q & linked_q;

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_tout_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (tout_req),
      .advance_i  (tout_fire),
      .gnt_o      (tout_gnt),
      .gnt_idx_o  (tout_idx),
      .gnt_valid_o(tout_pick)
  );

  assign tout_state = state_q[tout_idx];
  assign tout_conflict = (rspa_write && (rspa_rec == tout_idx)) ||
      (dati_valid_i && (dati_rec == tout_idx)) ||
      rspc_valid_i ||
      (limit_valid_i && (limit_rec == tout_idx)) ||
      (reissue_valid_i && (reissue_rec == tout_idx)) ||
      (retire_valid_i && (retire_rec == tout_idx)) ||
      (s2_valid_q && (s2_rec_q == tout_idx));
  assign tout_fire = tout_pick && !tout_conflict;

  // ==========================================================================
  // Chain release
  // ==========================================================================

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_chain_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (chain_done_vec),
      .advance_i  (1'b1),
      .gnt_o      (chain_gnt),
      .gnt_idx_o  (chain_idx),
      .gnt_valid_o(chain_pick)
  );

  // ==========================================================================
  // Ends and wakes
  // ==========================================================================

  always_comb begin
    end_valid              = '0;
    end_valid[END_COMP]    = comp_event;
    end_valid[END_RSPA]    = error_event || late_close;
    end_valid[END_LIMIT]   = limit_event;
    end_valid[END_CANCEL]  = wreq_fire && (wreq_q.kind == WREQ_CANCEL);
    end_valid[END_RETIRE]  = retire_end;
    end_valid[END_SNOOP]   = snp_replace;
    end_valid[END_CHAIN]   = chain_pick;
    end_valid[END_TIMEOUT] = tout_fire && (tout_state == REC_RETRIED);

    end_rec                = '{default: '0};
    end_rec[END_COMP]      = rspc_rec;
    end_rec[END_RSPA]      = rspa_rec;
    end_rec[END_LIMIT]     = limit_rec;
    end_rec[END_CANCEL]    = rec_sel(wreq_q.rec);
    end_rec[END_RETIRE]    = retire_rec;
    end_rec[END_SNOOP]     = s2_rec_q;
    end_rec[END_CHAIN]     = chain_idx;
    end_rec[END_TIMEOUT]   = tout_idx;
  end

  always_comb begin
    end_vec  = '0;
    wake_vec = '0;
    for (int unsigned p = 0; p < END_PORTS; p++) begin
      end_vec = end_vec | rec_onehot(end_valid[p], end_rec[p]);
      wake_vec = wake_vec |
          rec_onehot(end_valid[p] && succ_valid_q[end_rec[p]], succ_q[end_rec[p]]);
    end
  end

  // ==========================================================================
  // Record state
  // ==========================================================================
  // Events are applied in order and a later one wins. A retirement follows
  // the wake so that a failed waiting record stays finished, and ends come
  // last.

  always_comb begin
    state_d      = state_q;
    succ_d       = succ_q;
    tage_d       = tage_q;
    err_pend_d   = err_pend_q;
    tail_d       = tail_q;
    pred_d       = pred_q;
    succ_valid_d = succ_valid_q;
    linked_d     = linked_q;
    credited_d   = credited_q;
    poison_d     = poison_q;
    merging_d    = merging_q;
    pend_d       = pend_q;
    gpend_d      = gpend_q;
    release_d    = release_q;
    late_d       = late_q;
    fail_pend_d  = fail_pend_q;

    // Timeout ages
    if (timeout_tick_i) begin
      for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
        if (linked_q[r] && ((state_q[r] == REC_REQUEST) || (state_q[r] == REC_RETRIED) ||
                            (state_q[r] == REC_COMMITTED))) begin
          if (tage_q[r] == '1) begin
            late_d[r] = 1'b1;
          end else begin
            tage_d[r] = tage_q[r] + 1'b1;
          end
        end
      end
    end

    // Line entry
    if (line_fire) begin
      state_d[line_rec]      = REC_LOOKUP;
      tail_d[line_rec]       = 1'b1;
      pred_d[line_rec]       = 1'b0;
      succ_valid_d[line_rec] = 1'b0;
      linked_d[line_rec]     = 1'b1;
      credited_d[line_rec]   = 1'b0;
      poison_d[line_rec]     = 1'b0;
      merging_d[line_rec]    = 1'b0;
    end

    // Hazard decision
    if (line_decide) begin
      if (cam_hit) begin
        state_d[lk_rec_q]     = REC_WAIT;
        pred_d[lk_rec_q]      = 1'b1;
        tail_d[cam_idx]       = 1'b0;
        succ_valid_d[cam_idx] = 1'b1;
        succ_d[cam_idx]       = lk_rec_q;
      end else if (empty_q[lk_rec_q]) begin
        state_d[lk_rec_q] = REC_IDLE;
      end else begin
        state_d[lk_rec_q] = REC_QUEUED;
        pend_d[lk_rec_q]  = 1'b1;
      end
    end

    // Request sent to the fabric engine
    if (wreq_load && wreq_pick) begin
      pend_d[wreq_idx] = 1'b0;
      credited_d[wreq_idx] = 1'b0;
      state_d[wreq_idx] = (state_q[wreq_idx] == REC_CANCEL_QUEUED) ? REC_CANCEL_SENT : REC_REQUEST;
    end

    if (grant_pick) begin
      gpend_d[grant_idx] = 1'b0;
    end

    // RSP.A
    if (grant_event) begin
      state_d[rspa_rec]   = REC_GRANTED;
      gpend_d[rspa_rec]   = 1'b1;
      merging_d[rspa_rec] = 1'b0;
    end
    if (late_grant) begin
      state_d[rspa_rec] = REC_CANCEL_QUEUED;
      pend_d[rspa_rec]  = 1'b1;
    end
    if (retry_event) begin
      state_d[rspa_rec] = REC_RETRIED;
    end
    if (error_event) begin
      fail_pend_d[trk_sel(trk_q[rspa_rec])] = 1'b1;
      err_pend_d[rspa_rec][ERR_TYPE_FABRIC] = 1'b1;
    end

    // DAT.I grant data
    if (gdata_event) begin
      state_d[dati_rec]   = REC_GRANTED;
      gpend_d[dati_rec]   = 1'b1;
      merging_d[dati_rec] = 1'b1;
      if (dati_poison_i) begin
        poison_d[dati_rec]                    = 1'b1;
        err_pend_d[dati_rec][ERR_TYPE_POISON] = 1'b1;
      end
    end
    if (late_gdata) begin
      state_d[dati_rec] = REC_CANCEL_QUEUED;
      pend_d[dati_rec]  = 1'b1;
    end

    if (limit_event) begin
      fail_pend_d[trk_sel(trk_q[limit_rec])]      = 1'b1;
      err_pend_d[limit_rec][ERR_TYPE_RETRY_LIMIT] = 1'b1;
    end

    if (reissue_event) begin
      state_d[reissue_rec]    = REC_QUEUED;
      pend_d[reissue_rec]     = 1'b1;
      credited_d[reissue_rec] = 1'b1;
    end

    if (comp_linked && (rspc_i.status == COMP_ERROR)) begin
      err_pend_d[rspc_rec][ERR_TYPE_FABRIC] = 1'b1;
    end

    // Wakes from ended predecessors
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      if (wake_vec[r]) begin
        pred_d[r] = 1'b0;
        if (state_q[r] == REC_WAIT) begin
          if (empty_q[r]) begin
            state_d[r] = REC_IDLE;
          end else begin
            state_d[r] = REC_QUEUED;
            pend_d[r]  = 1'b1;
          end
        end
      end
    end

    // Retirement from the ordering engine
    if (retire_match) begin
      gpend_d[retire_rec] = 1'b0;
      if (retire_commit) begin
        state_d[retire_rec] = REC_COMMITTED;
      end else begin
        case (state_q[retire_rec])
          REC_WAIT: begin
            state_d[retire_rec]  = REC_DONE_WAIT;
            pend_d[retire_rec]   = 1'b0;
            linked_d[retire_rec] = 1'b0;
          end
          REC_REQUEST: begin
            linked_d[retire_rec] = 1'b0;
          end
          REC_GRANTED: begin
            if (!retire_absorb) begin
              state_d[retire_rec]  = REC_CANCEL_QUEUED;
              pend_d[retire_rec]   = 1'b1;
              linked_d[retire_rec] = 1'b0;
            end
          end
          default: begin
          end
        endcase
      end
    end

    // Snoop cancelled the grant
    if (snp_requeue) begin
      state_d[s2_rec_q]    = REC_QUEUED;
      pend_d[s2_rec_q]     = 1'b1;
      credited_d[s2_rec_q] = 1'b0;
      gpend_d[s2_rec_q]    = 1'b0;
      merging_d[s2_rec_q]  = 1'b0;
      poison_d[s2_rec_q]   = 1'b0;
    end

    // Timeout
    if (tout_fire) begin
      late_d[tout_idx]                       = 1'b0;
      tage_d[tout_idx]                       = '0;
      linked_d[tout_idx]                     = 1'b0;
      err_pend_d[tout_idx][ERR_TYPE_TIMEOUT] = 1'b1;
      if (tout_state != REC_COMMITTED) begin
        fail_pend_d[trk_sel(trk_q[tout_idx])] = 1'b1;
      end
    end

    // A new wait phase restarts the timeout age
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      if (state_d[r] != state_q[r]) begin
        tage_d[r] = '0;
        late_d[r] = 1'b0;
      end
    end

    // Ends
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      if (end_vec[r]) begin
        state_d[r]      = REC_FREE;
        tail_d[r]       = 1'b0;
        pred_d[r]       = 1'b0;
        succ_valid_d[r] = 1'b0;
        linked_d[r]     = 1'b0;
        pend_d[r]       = 1'b0;
        gpend_d[r]      = 1'b0;
        late_d[r]       = 1'b0;
        release_d[r]    = 1'b1;
      end
    end

    if (release_valid) begin
      release_d[release_idx] = 1'b0;
    end

    if (fail_pick) begin
      fail_pend_d[fail_idx] = 1'b0;
    end

    // A retired tracker may be reused at once, so a fail not yet sent is dropped
    if (retire_valid_i) begin
      fail_pend_d[trk_sel(retire_i.trk)] = 1'b0;
    end

    if (err_pick) begin
      err_pend_d[err_idx] = err_pend_q[err_idx] & ~err_kinds;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
        state_q[r]    <= REC_FREE;
        tage_q[r]     <= '0;
        err_pend_q[r] <= '0;
      end
      tail_q       <= '0;
      pred_q       <= '0;
      succ_valid_q <= '0;
      linked_q     <= '0;
      credited_q   <= '0;
      poison_q     <= '0;
      merging_q    <= '0;
      pend_q       <= '0;
      gpend_q      <= '0;
      release_q    <= '0;
      late_q       <= '0;
      fail_pend_q  <= '0;
    end else begin
      state_q      <= state_d;
      tage_q       <= tage_d;
      err_pend_q   <= err_pend_d;
      tail_q       <= tail_d;
      pred_q       <= pred_d;
      succ_valid_q <= succ_valid_d;
      linked_q     <= linked_d;
      credited_q   <= credited_d;
      poison_q     <= poison_d;
      merging_q    <= merging_d;
      pend_q       <= pend_d;
      gpend_q      <= gpend_d;
      release_q    <= release_d;
      late_q       <= late_d;
      fail_pend_q  <= fail_pend_d;
    end
  end

  // Successor links are qualified by succ_valid_q
  always_ff @(posedge clk_i) begin
    succ_q <= succ_d;
  end

  // ==========================================================================
  // Tracker failures
  // ==========================================================================

  assign fail_req = fail_pend_q & ~trk_onehot(retire_valid_i, trk_sel(retire_i.trk));

  agl_rr_arb #(
      .N(WR_TRACKERS)
  ) u_fail_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fail_req),
      .advance_i  (1'b1),
      .gnt_o      (fail_gnt),
      .gnt_idx_o  (fail_idx),
      .gnt_valid_o(fail_pick)
  );

  assign fail_valid_o = fail_pick;
  assign fail_trk_o   = wr_trk_t'(fail_idx);

  // ==========================================================================
  // B completions
  // ==========================================================================
  // COMP closes its B slot line. A timed-out commit closes it with an error,
  // and its late COMP is dropped.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bdone_valid_q <= 1'b0;
    end else begin
      bdone_valid_q <= comp_linked || (tout_fire && (tout_state == REC_COMMITTED));
    end
  end

  always_ff @(posedge clk_i) begin
    if (comp_linked) begin
      bdone_q.bslot <= bslot_q[rspc_rec];
      bdone_q.error <= (rspc_i.status == COMP_ERROR) || poison_q[rspc_rec];
    end else if (tout_fire) begin
      bdone_q.bslot <= bslot_q[tout_idx];
      bdone_q.error <= 1'b1;
    end
  end

  assign bdone_valid_o = bdone_valid_q;
  assign bdone_o       = bdone_q;

  // ==========================================================================
  // Error events
  // ==========================================================================

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_err_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (err_any_vec),
      .advance_i  (1'b1),
      .gnt_o      (err_gnt),
      .gnt_idx_o  (err_idx),
      .gnt_valid_o(err_pick)
  );

  always_comb begin
    err_kinds = '0;
    err_kind  = ERR_TYPE_FABRIC;
    for (int k = ERR_KINDS - 1; k >= 0; k--) begin
      if (err_pend_q[err_idx][k]) begin
        err_kinds = err_kinds_t'(1) << k;
        err_kind  = err_type_e'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_pick) begin
      err_q.kind <= err_kind;
      err_q.id   <= id_q[err_idx];
      err_q.tag  <= tag_of_rec(rec_idx_t'(err_idx));
      err_q.addr <= err_addr;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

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

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_signals;
  assign unused_signals = ^{pool_empty, release_gnt, wreq_gnt, grant_gnt, tout_gnt, chain_gnt,
                            fail_gnt, err_gnt, cam_hit_vec, cam_match_vec, line_i.strict, line_i.last,
                            line_i.seq, retire_i.forced};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT
  // Never two live grant holders or requesters of one line
  `AGL_ASSERT(a_one_owner, snoop_lookup |-> $onehot0(cam_hit_vec))
  `AGL_ASSERT(a_one_tail, line_decide |-> $onehot0(cam_hit_vec))

  // A grant request leaves only with no live predecessor
  `AGL_ASSERT(a_request_no_pred, (wreq_load && wreq_pick) |-> !pred_q[wreq_idx])

  // Every end hits a live record, and no record ends twice in one cycle
  for (genvar p = 0; p < END_PORTS; p++) begin : g_end_port
    `AGL_ASSERT(a_end_live, end_valid[p] |-> live_vec[end_rec[p]])
    for (genvar q = p + 1; q < END_PORTS; q++) begin : g_end_pair
      `AGL_ASSERT(a_end_once, !(end_valid[p] && end_valid[q] && (end_rec[p] == end_rec[q])))
    end
  end

  // A wake goes only to a waiting record, from its ended predecessor
  for (genvar r = 0; r < LINE_RECORDS; r++) begin : g_wake
    `AGL_ASSERT(
        a_wake_waiting,
        wake_vec[r] |-> pred_q[r] && ((state_q[r] == REC_WAIT) || (state_q[r] == REC_DONE_WAIT)))
    `AGL_ASSERT(a_pred_cleared_by_end,
                $fell(pred_q[r]) && (state_q[r] != REC_FREE) |-> $past(wake_vec[r]))
  end

  `AGL_ASSERT(a_retire_after_lookup, retire_match |-> (state_q[retire_rec] != REC_LOOKUP))
  `AGL_ASSERT(a_commit_granted,
              (retire_match && retire_commit) |-> (state_q[retire_rec] == REC_GRANTED))
  `AGL_ASSERT(a_query_for_grant, owner_granted |-> query_valid_q)
  `AGL_ASSERT(a_snp_count, snp_count_q <= SNP_COUNT_BITS'(SNP_SLOTS))
  `AGL_ASSERT_HANDSHAKE(a_wreq, wreq_valid_o, wreq_ready_i, wreq_o)

  `AGL_COVER(c_chain_wait, line_decide && cam_hit)
  `AGL_COVER(c_end_bypass, line_decide && |(cam_match_vec & tail_q & end_vec))
  `AGL_COVER(c_snoop_force, snp_force_o)
  `AGL_COVER(c_snoop_drop, snp_drop_o)
  `AGL_COVER(c_snoop_replace, snp_replace)
  `AGL_COVER(c_timeout, tout_fire)
`endif
`endif

endmodule
