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
    input logic                    line_fire_i,
    input logic     [REC_BITS-1:0] line_rec_i,
    input wr_line_t                line_i,
    input logic                    decide_i,
    input logic     [REC_BITS-1:0] decide_rec_i,
    input logic                    chain_hit_i,
    input logic     [REC_BITS-1:0] chain_pred_i,

    // Request queue and grant delivery
    input logic [LINE_RECORDS-1:0] request_sent_i,
    input logic [LINE_RECORDS-1:0] grant_sent_i,

    // Inbound events
    input logic                rspa_grant_i,
    input logic                rspa_late_grant_i,
    input logic                rspa_retry_i,
    input logic                rspa_error_i,
    input logic [REC_BITS-1:0] rspa_rec_i,
    input logic                gdata_grant_i,
    input logic                gdata_late_i,
    input logic                gdata_poison_i,
    input logic [REC_BITS-1:0] gdata_rec_i,
    input logic                limit_i,
    input logic [REC_BITS-1:0] limit_rec_i,
    input logic                reissue_i,
    input logic [REC_BITS-1:0] reissue_rec_i,
    input logic                comp_error_i,
    input logic [REC_BITS-1:0] comp_rec_i,

    // Retirement from the ordering engine
    input logic                   retire_valid_i,
    input wr_trk_t                retire_trk_i,
    input logic                   retire_match_i,
    input logic                   retire_commit_i,
    input logic                   retire_absorb_i,
    input logic    [REC_BITS-1:0] retire_rec_i,

    // Snoop requeue and timeout
    input logic                snoop_requeue_i,
    input logic [REC_BITS-1:0] snoop_rec_i,
    input logic                timeout_fire_i,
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
    output logic       [LINE_RECORDS-1:0] late_o,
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

  // ==========================================================================
  // Declarations
  // ==========================================================================

  rec_state_e                 state_q        [LINE_RECORDS];
  rec_state_e                 state_d        [LINE_RECORDS];
  wr_trk_t                    trk_q          [LINE_RECORDS];
  bslot_t                     bslot_q        [LINE_RECORDS];
  axi_id_t                    id_q           [LINE_RECORDS];
  age_t                       age_q          [LINE_RECORDS];
  rec_sel_t                   succ_q         [LINE_RECORDS];
  rec_sel_t                   succ_d         [LINE_RECORDS];
  tout_age_t                  tage_q         [LINE_RECORDS];
  tout_age_t                  tage_d         [LINE_RECORDS];
  err_kinds_t                 err_pend_q     [LINE_RECORDS];
  err_kinds_t                 err_pend_d     [LINE_RECORDS];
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
  rec_vec_t                   late_q;
  rec_vec_t                   late_d;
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
  rec_vec_t                   end_onehot     [   END_PORTS];
  rec_vec_t                   wake_onehot    [   END_PORTS];
  logic                       link_valid_q;
  rec_sel_t                   link_rec_q;
  rec_sel_t                   link_pred_q;
  logic       [END_PORTS-1:0] end_valid_q;
  rec_sel_t                   end_rec_q      [   END_PORTS];
  logic       [END_PORTS-1:0] link_end_hit;
  logic                       link_wake;

  // ==========================================================================
  // State classes
  // ==========================================================================

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      live_o[r] = (state_q[r] != REC_FREE);
      owner_o[r]        = (state_q[r] == REC_REQUEST) || (state_q[r] == REC_GRANTED) ||
          (state_q[r] == REC_COMMITTED) || (state_q[r] == REC_CANCEL_QUEUED) ||
          (state_q[r] == REC_CANCEL_SENT);
      chain_done_vec[r] = (state_q[r] == REC_DONE_WAIT) && !pred_q[r];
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

  for (genvar p = 0; p < END_PORTS; p++) begin : g_end_onehot
    assign end_onehot[p] = rec_onehot(end_valid_i[p], end_rec_i[p]);
    assign wake_onehot[p] = rec_onehot(
        end_valid_i[p] && succ_valid_q[end_rec_i[p]], succ_q[end_rec_i[p]]
    );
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
    if (line_fire_i) begin
      state_d[line_rec_i]      = REC_LOOKUP;
      tail_d[line_rec_i]       = 1'b1;
      pred_d[line_rec_i]       = 1'b0;
      succ_valid_d[line_rec_i] = 1'b0;
      linked_d[line_rec_i]     = 1'b1;
      credited_d[line_rec_i]   = 1'b0;
      poison_d[line_rec_i]     = 1'b0;
      merging_d[line_rec_i]    = 1'b0;
    end

    // Hazard decision
    if (decide_i) begin
      if (chain_hit_i) begin
        state_d[decide_rec_i]      = REC_WAIT;
        pred_d[decide_rec_i]       = 1'b1;
        tail_d[chain_pred_i]       = 1'b0;
        succ_valid_d[chain_pred_i] = 1'b1;
        succ_d[chain_pred_i]       = decide_rec_i;
      end else if (empty_q[decide_rec_i]) begin
        state_d[decide_rec_i] = REC_IDLE;
      end else begin
        state_d[decide_rec_i] = REC_QUEUED;
        pend_d[decide_rec_i]  = 1'b1;
      end
    end

    // Request sent to the fabric engine, grant sent to the ordering engine
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      if (request_sent_i[r]) begin
        pend_d[r]     = 1'b0;
        credited_d[r] = 1'b0;
        state_d[r]    = (state_q[r] == REC_CANCEL_QUEUED) ? REC_CANCEL_SENT : REC_REQUEST;
      end
      if (grant_sent_i[r]) begin
        gpend_d[r] = 1'b0;
      end
    end

    // RSP.A
    if (rspa_grant_i) begin
      state_d[rspa_rec_i]   = REC_GRANTED;
      gpend_d[rspa_rec_i]   = 1'b1;
      merging_d[rspa_rec_i] = 1'b0;
    end
    if (rspa_late_grant_i) begin
      state_d[rspa_rec_i] = REC_CANCEL_QUEUED;
      pend_d[rspa_rec_i]  = 1'b1;
    end
    if (rspa_retry_i) begin
      state_d[rspa_rec_i] = REC_RETRIED;
    end
    if (rspa_error_i) begin
      fail_pend_d[trk_sel(trk_q[rspa_rec_i])] = 1'b1;
      err_pend_d[rspa_rec_i][ERR_TYPE_FABRIC] = 1'b1;
    end

    // DAT.I grant data
    if (gdata_grant_i) begin
      state_d[gdata_rec_i]   = REC_GRANTED;
      gpend_d[gdata_rec_i]   = 1'b1;
      merging_d[gdata_rec_i] = 1'b1;
      if (gdata_poison_i) begin
        poison_d[gdata_rec_i]                    = 1'b1;
        err_pend_d[gdata_rec_i][ERR_TYPE_POISON] = 1'b1;
      end
    end
    if (gdata_late_i) begin
      state_d[gdata_rec_i] = REC_CANCEL_QUEUED;
      pend_d[gdata_rec_i]  = 1'b1;
    end

    if (limit_i) begin
      fail_pend_d[trk_sel(trk_q[limit_rec_i])]      = 1'b1;
      err_pend_d[limit_rec_i][ERR_TYPE_RETRY_LIMIT] = 1'b1;
    end

    if (reissue_i) begin
      state_d[reissue_rec_i]    = REC_QUEUED;
      pend_d[reissue_rec_i]     = 1'b1;
      credited_d[reissue_rec_i] = 1'b1;
    end

    if (comp_error_i) begin
      err_pend_d[comp_rec_i][ERR_TYPE_FABRIC] = 1'b1;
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
    if (retire_match_i) begin
      gpend_d[retire_rec_i] = 1'b0;
      if (retire_commit_i) begin
        state_d[retire_rec_i] = REC_COMMITTED;
      end else begin
        case (state_q[retire_rec_i])
          REC_WAIT: begin
            state_d[retire_rec_i]  = REC_DONE_WAIT;
            pend_d[retire_rec_i]   = 1'b0;
            linked_d[retire_rec_i] = 1'b0;
          end
          REC_REQUEST, REC_RETRIED: begin
            linked_d[retire_rec_i] = 1'b0;
          end
          REC_GRANTED: begin
            if (!retire_absorb_i) begin
              state_d[retire_rec_i]  = REC_CANCEL_QUEUED;
              pend_d[retire_rec_i]   = 1'b1;
              linked_d[retire_rec_i] = 1'b0;
            end
          end
          default: begin
          end
        endcase
      end
    end

    // Snoop cancelled the grant
    if (snoop_requeue_i) begin
      state_d[snoop_rec_i]    = REC_QUEUED;
      pend_d[snoop_rec_i]     = 1'b1;
      credited_d[snoop_rec_i] = 1'b0;
      gpend_d[snoop_rec_i]    = 1'b0;
      merging_d[snoop_rec_i]  = 1'b0;
      poison_d[snoop_rec_i]   = 1'b0;
    end

    // Timeout
    if (timeout_fire_i) begin
      late_d[timeout_rec_i]                       = 1'b0;
      tage_d[timeout_rec_i]                       = '0;
      linked_d[timeout_rec_i]                     = 1'b0;
      err_pend_d[timeout_rec_i][ERR_TYPE_TIMEOUT] = 1'b1;
      if (state_q[timeout_rec_i] != REC_COMMITTED) begin
        fail_pend_d[trk_sel(trk_q[timeout_rec_i])] = 1'b1;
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

    release_d   = release_d & ~release_clear_i;
    fail_pend_d = fail_pend_d & ~fail_clear_i;

    // A retired tracker may be reused at once, so a fail not yet sent is dropped
    if (retire_valid_i) begin
      fail_pend_d[trk_sel(retire_trk_i)] = 1'b0;
    end

    if (err_pick_i) begin
      err_pend_d[err_rec_i] = err_pend_q[err_rec_i] & ~err_kinds_i;
    end
  end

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
  assign late_o      = late_q;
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
