// ============================================================================
// agl_snoop_table.sv : line record state, chains, ends and wakes
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_table
  import agl_pkg::*;
  import agl_csr_pkg::*;
  import agl_snoop_pkg::*;
#(
    parameter  int unsigned LINE_RECORDS = 256,
    parameter  int unsigned WR_TRACKERS  = 128,
    localparam int unsigned REC_BITS     = $clog2(LINE_RECORDS),
    localparam int unsigned TRK_BITS     = $clog2(WR_TRACKERS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic timeout_tick_i,

    // Line entry and hazard decision
    input logic                        line_fire_i,
    input logic     [    REC_BITS-1:0] line_rec_i,
    input wr_line_t                    line_i,
    input logic                        decide_i,
    input logic     [    REC_BITS-1:0] decide_rec_i,
    input logic                        chain_hit_i,
    input logic     [    REC_BITS-1:0] chain_pred_i,
    input logic     [LINE_RECORDS-1:0] chain_pred_vec_i,

    // Request queue and grant delivery
    input logic [LINE_RECORDS-1:0] request_sent_i,
    input logic [LINE_RECORDS-1:0] grant_sent_i,

    // Inbound events
    input logic                rspa_grant_op_i,
    input logic                rspa_retry_op_i,
    input logic                rspa_error_op_i,
    input logic                rspa_grant_i,
    input logic                rspa_late_grant_i,
    input logic                rspa_retry_i,
    input logic                rspa_error_i,
    input logic [REC_BITS-1:0] rspa_rec_i,
    input logic                gdata_op_i,
    input logic                gdata_grant_i,
    input logic                gdata_late_i,
    input logic                gdata_poison_i,
    input logic [REC_BITS-1:0] gdata_rec_i,
    input logic                limit_op_i,
    input logic                limit_i,
    input logic [REC_BITS-1:0] limit_rec_i,
    input logic                reissue_op_i,
    input logic                reissue_i,
    input logic [REC_BITS-1:0] reissue_rec_i,
    input logic                comp_error_op_i,
    input logic                comp_error_i,
    input logic [REC_BITS-1:0] comp_rec_i,
    input logic                comp_defer_i,

    // Retirement from the ordering engine
    input logic                   retire_valid_i,
    input wr_trk_t                retire_trk_i,
    input logic                   retire_now_i,
    input wr_trk_t                retire_now_trk_i,
    input logic                   retire_match_i,
    input logic                   retire_commit_i,
    input logic                   retire_absorb_i,
    input logic    [REC_BITS-1:0] retire_rec_i,

    // Snoop requeue and timeout follow-up
    input logic                snoop_requeue_i,
    input logic [REC_BITS-1:0] snoop_rec_i,
    input logic                timeout_fire_i,
    input logic                bdone_fire_i,
    input logic [REC_BITS-1:0] timeout_rec_i,

    // Ends
    input logic [END_PORTS-1:0] end_valid_i,
    input logic [ REC_BITS-1:0] end_rec_i  [END_PORTS],

    // Pool and output pickers
    input logic       [LINE_RECORDS-1:0] release_clear_i,
    input logic       [ WR_TRACKERS-1:0] fail_clear_i,
    input logic                          err_pick_i,
    input logic       [    REC_BITS-1:0] err_rec_i,
    input err_kinds_t                    err_kinds_i,

    // Record fields
    output rec_state_e                    state_o    [LINE_RECORDS],
    output wr_trk_t                       trk_o      [LINE_RECORDS],
    output bslot_t                        bslot_o    [LINE_RECORDS],
    output axi_id_t                       id_o       [LINE_RECORDS],
    output age_t                          age_o      [LINE_RECORDS],
    output err_kinds_t                    err_pend_o [LINE_RECORDS],
    output logic       [LINE_RECORDS-1:0] full_o,
    output logic       [LINE_RECORDS-1:0] tail_o,
    output logic       [LINE_RECORDS-1:0] linked_o,
    output logic       [LINE_RECORDS-1:0] credited_o,
    output logic       [LINE_RECORDS-1:0] poison_o,
    output logic       [LINE_RECORDS-1:0] merging_o,
    output logic       [LINE_RECORDS-1:0] pend_o,
    output logic       [LINE_RECORDS-1:0] gpend_o,
    output logic       [LINE_RECORDS-1:0] release_o,
    output logic       [LINE_RECORDS-1:0] fail_wait_o,
    output logic       [LINE_RECORDS-1:0] bdone_wait_o,
    output logic       [LINE_RECORDS-1:0] bdone_error_o,
    output logic       [ WR_TRACKERS-1:0] fail_pend_o,

    // State classes
    output logic [LINE_RECORDS-1:0] live_o,
    output logic [LINE_RECORDS-1:0] owner_o,
    output logic [LINE_RECORDS-1:0] err_any_o,
    output logic [LINE_RECORDS-1:0] end_vec_o,
    output logic                    chain_pick_o,
    output logic [    REC_BITS-1:0] chain_rec_o
);

  // ==========================================================================
  // Types and helpers
  // ==========================================================================

  localparam int unsigned TIMEOUT_AGE = 2;
  localparam int unsigned STATE_EVENTS = 14;

  typedef logic [REC_BITS-1:0] rec_sel_t;
  typedef logic [LINE_RECORDS-1:0] rec_vec_t;
  typedef logic [TRK_BITS-1:0] trk_sel_t;
  typedef logic [WR_TRACKERS-1:0] trk_vec_t;
  typedef logic [TIMEOUT_AGE-1:0] tout_age_t;

  // Reduced builds leave the upper index bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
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

  // State classes, indexed by state
  localparam logic [15:0] OWNER_STATES = (16'd1 << REC_REQUEST) | (16'd1 << REC_GRANTED) |
      (16'd1 << REC_COMMITTED) | (16'd1 << REC_CANCEL_QUEUED) | (16'd1 << REC_CANCEL_SENT);
  localparam logic [15:0] TIMED_STATES = (16'd1 << REC_REQUEST) | (16'd1 << REC_RETRIED) |
      (16'd1 << REC_COMMITTED);

  // State written by each event of the next-state order
  localparam rec_state_e STATE_VALUE[STATE_EVENTS] = '{
      REC_CANCEL_SENT,
      REC_REQUEST,
      REC_GRANTED,
      REC_CANCEL_QUEUED,
      REC_RETRIED,
      REC_GRANTED,
      REC_CANCEL_QUEUED,
      REC_QUEUED,
      REC_IDLE,
      REC_QUEUED,
      REC_COMMITTED,
      REC_DONE_WAIT,
      REC_CANCEL_QUEUED,
      REC_QUEUED
  };

  // ==========================================================================
  // Declarations
  // ==========================================================================

  rec_state_e                 state_q           [LINE_RECORDS];
  rec_state_e                 state_d           [LINE_RECORDS];
  wr_trk_t                    trk_q             [LINE_RECORDS];
  bslot_t                     bslot_q           [LINE_RECORDS];
  axi_id_t                    id_q              [LINE_RECORDS];
  age_t                       age_q             [LINE_RECORDS];
  rec_sel_t                   succ_q            [LINE_RECORDS];
  rec_sel_t                   succ_d            [LINE_RECORDS];
  tout_age_t                  tage_q            [LINE_RECORDS];
  tout_age_t                  tage_d            [LINE_RECORDS];
  err_kinds_t                 err_pend_q        [LINE_RECORDS];
  err_kinds_t                 err_pend_d        [LINE_RECORDS];
  rec_vec_t                   full_q;
  rec_vec_t                   empty_q;
  rec_vec_t                   tail_q;
  rec_vec_t                   tail_d;
  rec_vec_t                   pred_q;
  rec_vec_t                   pred_d;
  rec_vec_t                   succ_valid_q;
  rec_vec_t                   succ_valid_d;
  rec_vec_t                   linked_q;
  rec_vec_t                   linked_d;
  rec_vec_t                   credited_q;
  rec_vec_t                   credited_d;
  rec_vec_t                   poison_q;
  rec_vec_t                   poison_d;
  rec_vec_t                   merging_q;
  rec_vec_t                   merging_d;
  rec_vec_t                   pend_q;
  rec_vec_t                   pend_d;
  rec_vec_t                   gpend_q;
  rec_vec_t                   gpend_d;
  rec_vec_t                   release_q;
  rec_vec_t                   release_d;
  rec_vec_t                   fail_wait_q;
  rec_vec_t                   fail_wait_d;
  rec_vec_t                   bdone_wait_q;
  rec_vec_t                   bdone_wait_d;
  rec_vec_t                   bdone_error_q;
  rec_vec_t                   bdone_error_d;
  trk_vec_t                   fail_pend_q;
  trk_vec_t                   fail_pend_d;

  rec_vec_t                   chain_done_vec;
  rec_vec_t                   chain_req;
  rec_vec_t                   chain_gnt;
  rec_sel_t                   chain_idx;
  logic                       chain_pick;
  logic                       chain_pick_q;
  rec_sel_t                   chain_rec_q;
  rec_vec_t                   end_vec;
  rec_vec_t                   wake_vec;
  rec_vec_t                   end_onehot        [   END_PORTS];
  rec_vec_t                   wake_onehot       [   END_PORTS];
  logic       [END_PORTS-1:0] wake_valid_q;
  rec_sel_t                   wake_rec_q        [   END_PORTS];
  rec_vec_t                   timed_vec;
  rec_vec_t                   restart_vec;
  logic                       link_valid_q;
  rec_sel_t                   link_rec_q;
  rec_sel_t                   link_pred_q;
  logic       [END_PORTS-1:0] end_valid_q;
  rec_sel_t                   end_rec_q         [   END_PORTS];
  logic       [END_PORTS-1:0] link_end_hit;
  logic                       link_wake;

  rec_vec_t                   line_vec;
  rec_vec_t                   decide_vec;
  rec_vec_t                   pred_vec;
  rec_vec_t                   wait_vec;
  rec_vec_t                   rspa_vec;
  rec_vec_t                   gdata_vec;
  rec_vec_t                   reissue_vec;
  rec_vec_t                   requeue_vec;
  rec_vec_t                   expire_vec;
  rec_vec_t                   touch_vec;
  rec_vec_t                   fire_vec;
  rec_vec_t                   bdone_fire_vec;
  rec_vec_t                   defer_vec;
  rec_vec_t                   trk_retired_vec;
  rec_vec_t                   retire_vec;
  rec_vec_t                   wait_state;
  rec_vec_t                   cancel_state;
  rec_vec_t                   timed_state;
  rec_vec_t                   grant_state;
  rec_vec_t                   retire_commit_vec;
  rec_vec_t                   retire_other_vec;
  rec_vec_t                   retire_wait_vec;
  rec_vec_t                   retire_cancel_vec;
  rec_vec_t                   retire_unlink_vec;
  rec_vec_t                   wake_wait_vec;
  rec_vec_t                   state_event       [STATE_EVENTS];
  rec_state_e                 decide_state;
  rec_vec_t                   pend_set;
  rec_vec_t                   age_step;
  rec_vec_t                   age_clear;
  rec_vec_t                   age_full;
  rec_vec_t                   error_vec;
  rec_vec_t                   limit_vec;
  rec_vec_t                   limit_hit_vec;
  rec_vec_t                   comp_error_vec;
  rec_vec_t                   grant_vec;
  rec_vec_t                   late_grant_vec;
  rec_vec_t                   retry_vec;
  rec_vec_t                   gdata_grant_vec;
  rec_vec_t                   gdata_late_vec;
  rec_vec_t                   request_state;
  rec_vec_t                   retried_state;
  rec_vec_t                   commit_state;
  rec_vec_t                   retire_trk;
  rec_vec_t                   err_clear_vec;
  trk_vec_t                   fail_set;

  // ==========================================================================
  // State classes
  // ==========================================================================

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      live_o[r] = (state_q[r] != REC_FREE);
      owner_o[r] = OWNER_STATES[state_q[r]];
      chain_done_vec[r] = (state_q[r] == REC_DONE_WAIT) && !pred_q[r];
      timed_vec[r] = TIMED_STATES[state_q[r]];
      err_any_o[r] = |err_pend_q[r];
    end
  end

  // ==========================================================================
  // Line fields
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (line_fire_i) begin
      trk_q[line_rec_i]   <= line_i.trk;
      bslot_q[line_rec_i] <= line_i.bslot;
      id_q[line_rec_i]    <= line_i.id;
      age_q[line_rec_i]   <= line_i.age;
      full_q[line_rec_i]  <= &line_i.mask;
      empty_q[line_rec_i] <= !(|line_i.mask) || line_i.rejected;
    end
  end

  // ==========================================================================
  // Chain release
  // ==========================================================================

  // The pick is registered and ends its record one cycle later. The record
  // stays finished meanwhile, so only the one in flight is masked.

  assign chain_req = chain_done_vec & ~rec_onehot(chain_pick_q, chain_rec_q);

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_chain_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (chain_req),
      .advance_i  (1'b1),
      .gnt_o      (chain_gnt),
      .gnt_idx_o  (chain_idx),
      .gnt_valid_o(chain_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_pick_q <= 1'b0;
    end else begin
      chain_pick_q <= chain_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    chain_rec_q <= chain_idx;
  end

  assign chain_pick_o = chain_pick_q;
  assign chain_rec_o  = chain_rec_q;

  // ==========================================================================
  // Ends and wakes
  // ==========================================================================

  // A line lookup does not mask records that end in its second cycle, to
  // keep the end ports off the CAM encode. A record linked behind such a
  // record is woken one cycle later from the registered end ports.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      end_valid_q  <= '0;
    end else begin
      link_valid_q <= decide_i && chain_hit_i;
      end_valid_q  <= end_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    link_rec_q  <= decide_rec_i;
    link_pred_q <= chain_pred_i;
    end_rec_q   <= end_rec_i;
  end

  always_comb begin
    for (int unsigned p = 0; p < END_PORTS; p++) begin
      link_end_hit[p] = end_valid_q[p] && (end_rec_q[p] == link_pred_q);
    end
  end

  assign link_wake = link_valid_q && (|link_end_hit);

  // A successor is woken one cycle after its predecessor ends, from
  // registered end ports, so the end events stay off the wake decode. The
  // successor keeps waiting in between, because nothing else ends or wakes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < END_PORTS; p++) begin
        wake_valid_q[p] <= end_valid_i[p] && succ_valid_q[end_rec_i[p]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < END_PORTS; p++) begin
      wake_rec_q[p] <= succ_q[end_rec_i[p]];
    end
  end

  for (genvar p = 0; p < END_PORTS; p++) begin : g_end_onehot
    assign end_onehot[p]  = rec_onehot(end_valid_i[p], end_rec_i[p]);
    assign wake_onehot[p] = rec_onehot(wake_valid_q[p], wake_rec_q[p]);
  end

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      logic [END_PORTS-1:0] ends;
      logic [END_PORTS-1:0] wakes;
      for (int unsigned p = 0; p < END_PORTS; p++) begin
        ends[p]  = end_onehot[p][r];
        wakes[p] = wake_onehot[p][r];
      end
      end_vec[r]  = |ends;
      wake_vec[r] = (|wakes) || (link_wake && (link_rec_q == rec_sel_t'(r)));
    end
  end

  assign end_vec_o = end_vec;

  // ==========================================================================
  // Next state
  // ==========================================================================
  // Every event is decoded into a record vector and the updates are combined
  // in parallel. Where two events meet one record, the later one in the
  // event order wins. A retirement follows the wake so that a failed waiting
  // record stays finished, and an end overrides everything.

  // Event vectors. Inbound events are qualified here per record with its own
  // state, which keeps the indexed state reads of the scalar events out of
  // the update.
  assign line_vec    = rec_onehot(line_fire_i, line_rec_i);
  assign decide_vec  = rec_onehot(decide_i, decide_rec_i);
  assign pred_vec    = chain_pred_vec_i & {LINE_RECORDS{decide_i}};
  assign wait_vec    = decide_vec & {LINE_RECORDS{chain_hit_i}};
  assign requeue_vec = rec_onehot(snoop_requeue_i, snoop_rec_i);

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      wait_state[r]    = (state_q[r] == REC_WAIT);
      cancel_state[r]  = (state_q[r] == REC_CANCEL_QUEUED);
      timed_state[r]   = (state_q[r] == REC_REQUEST) || (state_q[r] == REC_RETRIED);
      grant_state[r]   = (state_q[r] == REC_GRANTED);
      request_state[r] = (state_q[r] == REC_REQUEST);
      retried_state[r] = (state_q[r] == REC_RETRIED);
      commit_state[r]  = (state_q[r] == REC_COMMITTED);
      retire_trk[r]    = (trk_q[r] == retire_trk_i);
    end
  end

  assign rspa_vec = rec_onehot(1'b1, rspa_rec_i) & request_state;
  assign grant_vec = rspa_vec & {LINE_RECORDS{rspa_grant_op_i}} & linked_q;
  assign late_grant_vec = rspa_vec & {LINE_RECORDS{rspa_grant_op_i}} & ~linked_q;
  assign retry_vec = rspa_vec & {LINE_RECORDS{rspa_retry_op_i}};
  assign error_vec = rspa_vec & {LINE_RECORDS{rspa_error_op_i}} & linked_q;
  assign gdata_vec = rec_onehot(gdata_op_i, gdata_rec_i) & request_state;
  assign gdata_grant_vec = gdata_vec & linked_q;
  assign gdata_late_vec = gdata_vec & ~linked_q;
  assign limit_hit_vec = rec_onehot(limit_op_i, limit_rec_i) & (retried_state | request_state);
  assign limit_vec = limit_hit_vec & linked_q;
  assign reissue_vec = rec_onehot(
      reissue_op_i, reissue_rec_i
  ) & ~limit_hit_vec & (retried_state | retry_vec);
  assign comp_error_vec = rec_onehot(comp_error_op_i, comp_rec_i) & commit_state & linked_q;
  assign retire_vec = rec_onehot(retire_valid_i, retire_rec_i) & linked_q & retire_trk & live_o;

  assign retire_commit_vec = retire_vec & {LINE_RECORDS{retire_commit_i}};
  assign retire_other_vec = retire_vec & {LINE_RECORDS{!retire_commit_i}};
  assign retire_wait_vec = retire_other_vec & wait_state;
  assign retire_cancel_vec = retire_other_vec & grant_state & {LINE_RECORDS{!retire_absorb_i}};
  assign retire_unlink_vec = retire_wait_vec | retire_cancel_vec | (retire_other_vec & timed_state);
  assign wake_wait_vec = wake_vec & wait_state;

  assign state_event[0] = request_sent_i & cancel_state;
  assign state_event[1] = request_sent_i & ~cancel_state;
  assign state_event[2] = grant_vec;
  assign state_event[3] = late_grant_vec;
  assign state_event[4] = retry_vec;
  assign state_event[5] = gdata_grant_vec;
  assign state_event[6] = gdata_late_vec;
  assign state_event[7] = reissue_vec;
  assign state_event[8] = wake_wait_vec & empty_q;
  assign state_event[9] = wake_wait_vec & ~empty_q;
  assign state_event[10] = retire_commit_vec;
  assign state_event[11] = retire_wait_vec;
  assign state_event[12] = retire_cancel_vec;
  assign state_event[13] = requeue_vec;

  // Line entry and the hazard decision meet only a record in lookup, which
  // no other event touches, so they take no part in the priority.
  always_comb begin
    if (!chain_hit_i) begin
      decide_state = empty_q[decide_rec_i] ? REC_IDLE : REC_QUEUED;
    end else begin
      decide_state = REC_WAIT;
    end
  end

  // Record state
  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      logic       [STATE_EVENTS-1:0] events;
      logic       [STATE_EVENTS-1:0] wins;
      logic       [STATE_EVENTS-1:0] column;
      logic       [             3:0] bits;
      rec_state_e                    entry_state;
      for (int unsigned k = 0; k < STATE_EVENTS; k++) begin
        events[k] = state_event[k][r];
      end
      for (int unsigned k = 0; k < STATE_EVENTS; k++) begin
        wins[k] = events[k] && !(|(events >> (k + 1)));
      end
      for (int unsigned b = 0; b < 4; b++) begin
        for (int unsigned k = 0; k < STATE_EVENTS; k++) begin
          column[k] = wins[k] && STATE_VALUE[k][b];
        end
        bits[b] = (|column) || (!(|events) && state_q[r][b]);
      end
      if (end_vec[r]) begin
        entry_state = REC_FREE;
      end else if (decide_vec[r]) begin
        entry_state = decide_state;
      end else begin
        entry_state = REC_LOOKUP;
      end
      state_d[r] = (end_vec[r] || decide_vec[r] || line_vec[r]) ? entry_state : rec_state_e'(bits);
    end
  end

  // Flags
  assign pend_set = late_grant_vec | gdata_late_vec | reissue_vec | (wake_wait_vec & ~empty_q) |
      retire_cancel_vec;

  assign tail_d = (tail_q | line_vec) & ~pred_vec & ~end_vec;
  assign pred_d = ((pred_q & ~line_vec) | wait_vec) & ~wake_vec & ~end_vec;
  assign succ_valid_d = ((succ_valid_q & ~line_vec) | pred_vec) & ~end_vec;
  assign linked_d = (linked_q | line_vec) & ~retire_unlink_vec & ~expire_vec & ~end_vec;
  assign credited_d = ((credited_q & ~line_vec & ~request_sent_i) | reissue_vec) & ~requeue_vec;
  assign poison_d = ((poison_q & ~line_vec) | (gdata_grant_vec & {LINE_RECORDS{gdata_poison_i}})) &
      ~requeue_vec;
  assign merging_d = ((merging_q & ~line_vec & ~grant_vec) | gdata_grant_vec) & ~requeue_vec;
  assign pend_d = ((((pend_q & ~request_sent_i) | pend_set) & ~retire_wait_vec) | requeue_vec |
                   (decide_vec & ~wait_vec & ~empty_q)) & ~end_vec;
  assign gpend_d = ((gpend_q & ~grant_sent_i) | grant_vec | gdata_grant_vec) & ~retire_vec &
      ~requeue_vec & ~end_vec;
  assign release_d = (release_q | end_vec) & ~release_clear_i;

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      succ_d[r] = pred_vec[r] ? decide_rec_i : succ_q[r];
    end
  end

  // Timeout ages. Entering a timed state restarts the age, so the age of a
  // record in any other state is stale.
  assign restart_vec = request_sent_i | retry_vec | retire_commit_vec;
  assign age_step = linked_q & timed_vec & {LINE_RECORDS{timeout_tick_i}};
  assign age_clear = expire_vec | restart_vec;

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      age_full[r] = (tage_q[r] == '1);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      if (age_clear[r]) begin
        tage_d[r] = '0;
      end else if (age_step[r] && !age_full[r]) begin
        tage_d[r] = tage_q[r] + 1'b1;
      end else begin
        tage_d[r] = tage_q[r];
      end
    end
  end

  // Every record whose wait ends on this tick becomes an orphan at the tick,
  // so an answer in the next cycle is already late. A record that an event
  // meets in the tick cycle leaves its timed state or restarts its age, so it
  // is left alone.
  always_comb begin
    touch_vec = end_vec | retire_unlink_vec;
    for (int unsigned k = 0; k < STATE_EVENTS; k++) begin
      touch_vec = touch_vec | state_event[k];
    end
  end

  assign expire_vec = age_step & age_full & ~touch_vec;

  // Timeout follow-up. The tracker fail and the B completion of a timed-out
  // record leave one per cycle through the follow-up pick. A COMP that meets
  // a B completion from that pick gives way and waits there itself, so
  // neither can hold the other off for good. The record stays out of the
  // pool until its follow-up has left.
  assign fire_vec        = rec_onehot(timeout_fire_i, timeout_rec_i);
  assign bdone_fire_vec  = rec_onehot(bdone_fire_i, timeout_rec_i);
  assign defer_vec       = rec_onehot(comp_defer_i, comp_rec_i);
  assign trk_retired_vec = rec_onehot(retire_valid_i, retire_rec_i) & retire_trk;

  assign fail_wait_d = (fail_wait_q | (expire_vec & ~commit_state)) & ~fire_vec & ~trk_retired_vec;
  assign bdone_wait_d = (bdone_wait_q | (expire_vec & commit_state) | defer_vec) & ~bdone_fire_vec;
  assign bdone_error_d = (bdone_error_q & ~expire_vec & ~defer_vec) | (expire_vec & commit_state) |
      (defer_vec & {LINE_RECORDS{comp_error_op_i}});

  // Pending errors
  assign err_clear_vec = rec_onehot(err_pick_i, err_rec_i);

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      err_kinds_t kinds;
      kinds = '0;
      kinds[ERR_TYPE_FABRIC] = error_vec[r] || comp_error_vec[r];
      kinds[ERR_TYPE_POISON] = gdata_grant_vec[r] && gdata_poison_i;
      kinds[ERR_TYPE_RETRY_LIMIT] = limit_vec[r];
      kinds[ERR_TYPE_TIMEOUT] = expire_vec[r];
      err_pend_d[r] = err_clear_vec[r] ? (err_pend_q[r] & ~err_kinds_i) : (err_pend_q[r] | kinds);
    end
  end

  // Tracker fails. A retired tracker may be reused at once, so a fail not
  // yet sent is dropped.
  assign fail_set = trk_onehot(
      rspa_error_i, trk_sel(trk_q[rspa_rec_i])
  ) | trk_onehot(
      limit_i, trk_sel(trk_q[limit_rec_i])
  ) | trk_onehot(
      timeout_fire_i, trk_sel(trk_q[timeout_rec_i])
  );
  assign fail_pend_d = (fail_pend_q | fail_set) & ~fail_clear_i & ~trk_onehot(
      retire_now_i, trk_sel(retire_now_trk_i)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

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
      fail_wait_q  <= '0;
      bdone_wait_q <= '0;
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
      fail_wait_q  <= fail_wait_d;
      bdone_wait_q <= bdone_wait_d;
      fail_pend_q  <= fail_pend_d;
    end
  end

  // Successor links are qualified by succ_valid_q, error bits by bdone_wait_q
  always_ff @(posedge clk_i) begin
    succ_q        <= succ_d;
    bdone_error_q <= bdone_error_d;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign state_o     = state_q;
  assign trk_o       = trk_q;
  assign bslot_o     = bslot_q;
  assign id_o        = id_q;
  assign age_o       = age_q;
  assign err_pend_o  = err_pend_q;
  assign full_o      = full_q;
  assign tail_o      = tail_q;
  assign linked_o    = linked_q;
  assign credited_o  = credited_q;
  assign poison_o    = poison_q;
  assign merging_o   = merging_q;
  assign pend_o      = pend_q;
  assign gpend_o     = gpend_q;
  assign release_o   = release_q;
  assign fail_wait_o   = fail_wait_q;
  assign bdone_wait_o  = bdone_wait_q;
  assign bdone_error_o = bdone_error_q;
  assign fail_pend_o = fail_pend_q;

  logic unused_signals;
  assign unused_signals = ^{chain_gnt, line_i.rec, line_i.addr, line_i.strict, line_i.last,
                            line_i.seq};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT
  // A grant request leaves only with no live predecessor
  `AGL_ASSERT(a_request_no_pred, (request_sent_i & pred_q) == '0)

  // Every end hits a live record, and no record ends twice in one cycle
  for (genvar p = 0; p < END_PORTS; p++) begin : g_end_port
    `AGL_ASSERT(a_end_live, end_valid_i[p] |-> live_o[end_rec_i[p]])
    for (genvar q = p + 1; q < END_PORTS; q++) begin : g_end_pair
      `AGL_ASSERT(a_end_once, !(end_valid_i[p] && end_valid_i[q] && (end_rec_i[p] == end_rec_i[q])))
    end
  end

  // Per-record events match the scalar events of the inbound decode
  `AGL_ASSERT(a_grant_vec, grant_vec == rec_onehot(rspa_grant_i, rspa_rec_i))
  `AGL_ASSERT(a_late_grant_vec, late_grant_vec == rec_onehot(rspa_late_grant_i, rspa_rec_i))
  `AGL_ASSERT(a_retry_vec, retry_vec == rec_onehot(rspa_retry_i, rspa_rec_i))
  `AGL_ASSERT(a_error_vec, error_vec == rec_onehot(rspa_error_i, rspa_rec_i))
  `AGL_ASSERT(a_gdata_vec, gdata_grant_vec == rec_onehot(gdata_grant_i, gdata_rec_i))
  `AGL_ASSERT(a_gdata_late_vec, gdata_late_vec == rec_onehot(gdata_late_i, gdata_rec_i))
  `AGL_ASSERT(a_limit_vec, limit_vec == rec_onehot(limit_i, limit_rec_i))
  `AGL_ASSERT(a_reissue_vec, reissue_vec == rec_onehot(reissue_i, reissue_rec_i))
  `AGL_ASSERT(a_comp_error_vec, comp_error_vec == rec_onehot(comp_error_i, comp_rec_i))
  `AGL_ASSERT(a_retire_vec, retire_vec == rec_onehot(retire_match_i, retire_rec_i))

  // Line entry and the hazard decision meet no other state event
  rec_vec_t state_any;
  always_comb begin
    state_any = '0;
    for (int unsigned k = 0; k < STATE_EVENTS; k++) begin
      state_any = state_any | state_event[k];
    end
  end
  `AGL_ASSERT(a_entry_alone, ((line_vec | decide_vec) & state_any) == '0)

  // A timed-out record is an orphan until its follow-up has left, and it is
  // never handed out again meanwhile
  `AGL_ASSERT(a_wait_orphan, ((fail_wait_q | bdone_wait_q) & linked_q) == '0)
  `AGL_ASSERT(a_wait_kept, ((fail_wait_q | bdone_wait_q) & line_vec) == '0)
  `AGL_ASSERT(a_fire_waiting, timeout_fire_i |-> fail_wait_q[timeout_rec_i])
  `AGL_ASSERT(a_bdone_fire_waiting, bdone_fire_i |-> bdone_wait_q[timeout_rec_i])
  `AGL_ASSERT(a_defer_free, comp_defer_i |-> !bdone_wait_q[comp_rec_i])

  // A wake goes only to a waiting record, from its ended predecessor
  for (genvar r = 0; r < LINE_RECORDS; r++) begin : g_wake
    `AGL_ASSERT(
        a_wake_waiting,
        wake_vec[r] |-> pred_q[r] && ((state_q[r] == REC_WAIT) || (state_q[r] == REC_DONE_WAIT)))
    `AGL_ASSERT(a_pred_cleared_by_end,
                $fell(pred_q[r]) && (state_q[r] != REC_FREE) |-> $past(wake_vec[r]))
  end
`endif
`endif

endmodule
