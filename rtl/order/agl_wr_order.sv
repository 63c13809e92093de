// ============================================================================
// agl_wr_order.sv : write trackers, ordering and commit pipeline
// ============================================================================

`include "agl_assert.svh"

module agl_wr_order
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter int unsigned WR_TRACKERS = 128,
    parameter bit          MERGE_EN    = 1'b1,
    parameter bit          RELAXED_EN  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic    trk_avail_o,
    output wr_trk_t trk_idx_o,
    input  logic    trk_pop_i,

    input logic     line_valid_i,
    input wr_line_t line_i,

    input logic        grant_valid_i,
    input trk_grant_t  grant_i,
    input logic        merge_done_valid_i,
    input merge_done_t merge_done_i,
    input logic        fail_valid_i,
    input wr_trk_t     fail_trk_i,

    input  logic    snp_query_valid_i,
    input  wr_trk_t snp_query_trk_i,
    input  logic    snp_query_grant_i,
    output logic    snp_query_eligible_o,
    output logic    snp_query_busy_o,
    input  logic    snp_force_i,
    input  logic    snp_drop_i,

    output logic       retire_valid_o,
    output wr_retire_t retire_o,
    output logic       bdone_valid_o,
    output bdone_t     bdone_o,

    input  logic      dato_credit_i,
    output logic      dato_reserve_o,
    output logic      dato_valid_o,
    output dato_msg_t dato_o,

    output logic       wbuf_re_o,
    output wr_trk_t    wbuf_raddr_o,
    input  line_data_t wbuf_rdata_i,
    output logic       wmask_re_o,
    output wr_trk_t    wmask_raddr_o,
    input  line_mask_t wmask_rdata_i,

    input  seq_t     strict_seq_i,
    input  logic     contain_clear_i,
    output seq_t     commit_seq_o,
    output contain_t contain_o,

    output logic idle_o
);

  localparam int unsigned IDX_WIDTH = $clog2(WR_TRACKERS);
  localparam int unsigned CHECK_OLDEST = 0;
  localparam int unsigned CHECK_SECOND = 1;
  localparam int unsigned CHECKS = 2;
  localparam int unsigned PICK_OLDEST = 0;
  localparam int unsigned PICK_SECOND = 1;
  localparam int unsigned PICK_RELAXED = 2;
  localparam int unsigned PICKS = 3;

  typedef logic [IDX_WIDTH-1:0] idx_t;
  typedef logic [WR_TRACKERS-1:0] trk_vec_t;

  typedef enum logic [2:0] {
    TRK_FREE     = 3'd0,
    TRK_FILL     = 3'd1,
    TRK_WAIT     = 3'd2,
    TRK_GRANTED  = 3'd3,
    TRK_SELECTED = 3'd4
  } trk_state_e;

  typedef struct packed {
    logic valid;
    logic data;
    logic contained;
    logic failed;
    logic fail_strict;
    logic fail_relaxed;
    logic last;
  } outcome_t;

  // Index of a one-hot vector
  function automatic logic [IDX_WIDTH-1:0] encode(input trk_vec_t onehot);
    logic     [IDX_WIDTH-1:0] index;
    trk_vec_t                 column;
    for (int unsigned b = 0; b < IDX_WIDTH; b++) begin
      for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
        column[i] = i[b];
      end
      index[b] = |(onehot & column);
    end
    return index;
  endfunction

  // ==========================================================================
  // Tracker table
  // ==========================================================================

  trk_state_e state_q       [WR_TRACKERS];
  trk_state_e state_d       [WR_TRACKERS];
  trk_vec_t   strict_q;
  trk_vec_t   strict_d;
  trk_vec_t   last_q;
  trk_vec_t   last_d;
  trk_vec_t   empty_q;
  trk_vec_t   empty_d;
  trk_vec_t   rejected_q;
  trk_vec_t   rejected_d;
  trk_vec_t   full_q;
  trk_vec_t   full_d;
  trk_vec_t   failed_q;
  trk_vec_t   failed_d;
  trk_vec_t   merging_q;
  trk_vec_t   merging_d;
  trk_vec_t   merged_q;
  trk_vec_t   merged_d;
  trk_vec_t   poison_q;
  trk_vec_t   poison_d;
  trk_vec_t   forced_q;
  trk_vec_t   forced_d;
  trk_vec_t   pending_q;
  trk_vec_t   pending_d;

  rec_idx_t   rec_q         [WR_TRACKERS];
  bslot_t     bslot_q       [WR_TRACKERS];
  line_addr_t addr_q        [WR_TRACKERS];
  seq_t       seq_q         [WR_TRACKERS];

  trk_vec_t   uncommitted;
  trk_vec_t   ready;
  trk_vec_t   relaxed_ready;

  idx_t       pool_idx;
  logic       pool_full;
  logic       pool_empty;
  idx_t       line_idx;
  idx_t       grant_idx;
  idx_t       merge_idx;
  idx_t       fail_idx;
  idx_t       query_idx;
  logic       line_empty;
  logic       line_full;

  assign line_idx   = line_i.trk[IDX_WIDTH-1:0];
  assign grant_idx  = grant_i.trk[IDX_WIDTH-1:0];
  assign merge_idx  = merge_done_i.trk[IDX_WIDTH-1:0];
  assign fail_idx   = fail_trk_i[IDX_WIDTH-1:0];
  assign query_idx  = snp_query_trk_i[IDX_WIDTH-1:0];
  assign line_empty = (line_i.mask == '0) || line_i.rejected;
  assign line_full  = (line_i.mask == '1);

  // Commit pipeline registers, declared here for the table update
  logic     select_valid;
  idx_t     select_idx;
  trk_vec_t select_onehot;
  logic     s2_valid_q;
  idx_t     s2_trk_q;
  trk_vec_t s2_onehot_q;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  // A drop in the same cycle as a grant wins, because the snoop unit has
  // already answered CANCELLED for that grant. A drop also clears merging
  // and merged, so a line that fails after the drop retires without waiting
  // for a merge. The merge engine discards a dropped merge that has not
  // reached its last stage, and a done in the cycle of its drop is not
  // taken, so the next grant of the tracker always waits for a done of its
  // own.

  logic merge_take;

  assign merge_take = merge_done_valid_i && merging_q[merge_idx] &&
                      !(snp_query_valid_i && snp_drop_i && (query_idx == merge_idx));

  always_comb begin
    strict_d   = strict_q;
    last_d     = last_q;
    empty_d    = empty_q;
    rejected_d = rejected_q;
    full_d     = full_q;
    failed_d   = failed_q;
    merging_d  = merging_q;
    merged_d   = merged_q;
    poison_d   = poison_q;
    forced_d   = forced_q;
    pending_d  = pending_q;
    for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
      state_d[i] = state_q[i];

      // allocation
      if (trk_pop_i && (pool_idx == idx_t'(i))) begin
        state_d[i] = TRK_FILL;
      end

      // line close
      if (line_valid_i && (line_idx == idx_t'(i))) begin
        state_d[i]    = TRK_WAIT;
        strict_d[i]   = line_i.strict || !RELAXED_EN;
        last_d[i]     = line_i.last;
        empty_d[i]    = line_empty;
        rejected_d[i] = line_i.rejected;
        full_d[i]     = line_full;
        failed_d[i]   = 1'b0;
        merging_d[i]  = 1'b0;
        merged_d[i]   = 1'b0;
        poison_d[i]   = 1'b0;
        forced_d[i]   = 1'b0;
        pending_d[i]  = 1'b0;
      end

      // grant and merge
      if (grant_valid_i && (grant_idx == idx_t'(i))) begin
        state_d[i]   = TRK_GRANTED;
        merging_d[i] = grant_i.merging;
      end
      if (snp_query_valid_i && snp_query_grant_i && (query_idx == idx_t'(i))) begin
        state_d[i]   = TRK_GRANTED;
        merging_d[i] = 1'b0;
      end
      if (merge_take && (merge_idx == idx_t'(i))) begin
        merging_d[i] = 1'b0;
        merged_d[i]  = 1'b1;
        poison_d[i]  = merge_done_i.poison;
      end

      // failure
      if (fail_valid_i && (fail_idx == idx_t'(i))) begin
        failed_d[i] = 1'b1;
      end

      // snoop decision
      if (snp_query_valid_i && (query_idx == idx_t'(i))) begin
        if (snp_drop_i) begin
          state_d[i]   = TRK_WAIT;
          merging_d[i] = 1'b0;
          merged_d[i]  = 1'b0;
        end
        if (snp_force_i) begin
          forced_d[i]  = !merging_d[i];
          pending_d[i] = merging_d[i];
        end
      end

      // A force that meets a merge in progress waits as pending and becomes
      // a forced commit when the merge done arrives, so the commit carries
      // the merged line and its poison. A pending tracker answers busy to
      // later snoops, so no drop can abandon its merge.
      if (pending_q[i] && !merging_d[i]) begin
        forced_d[i]  = 1'b1;
        pending_d[i] = 1'b0;
      end

      // commit select and free
      if (select_valid && select_onehot[i]) begin
        state_d[i]  = TRK_SELECTED;
        forced_d[i] = 1'b0;
      end
      if (s2_onehot_q[i]) begin
        state_d[i] = TRK_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
        state_q[i] <= TRK_FREE;
      end
      strict_q   <= '0;
      last_q     <= '0;
      empty_q    <= '0;
      rejected_q <= '0;
      full_q     <= '0;
      failed_q   <= '0;
      merging_q  <= '0;
      merged_q   <= '0;
      poison_q   <= '0;
      forced_q   <= '0;
      pending_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
        state_q[i] <= state_d[i];
      end
      strict_q   <= strict_d;
      last_q     <= last_d;
      empty_q    <= empty_d;
      rejected_q <= rejected_d;
      full_q     <= full_d;
      failed_q   <= failed_d;
      merging_q  <= merging_d;
      merged_q   <= merged_d;
      poison_q   <= poison_d;
      forced_q   <= forced_d;
      pending_q  <= pending_d;
    end
  end

  // Line fields, written once per line and read only while it is live
  always_ff @(posedge clk_i) begin
    if (line_valid_i) begin
      rec_q[line_idx]   <= line_i.rec;
      bslot_q[line_idx] <= line_i.bslot;
      addr_q[line_idx]  <= line_i.addr;
      seq_q[line_idx]   <= line_i.seq;
    end
  end

  // --------------------------------------------------------------------------
  // Status vectors
  // --------------------------------------------------------------------------

  always_comb begin
    for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
      uncommitted[i] = (state_q[i][2:1] == 2'b01);
      // Bit 0 of an uncommitted state tells TRK_GRANTED from TRK_WAIT
      ready[i]       = (!merging_q[i] && uncommitted[i]) &&
                       (state_q[i][0] || (empty_q[i] || failed_q[i]));
    end
  end

  assign relaxed_ready = ready & (~strict_q & ~failed_q);

  // ==========================================================================
  // Tracker pool
  // ==========================================================================

  agl_free_list #(
      .ENTRIES  (WR_TRACKERS),
      .IDX_WIDTH(IDX_WIDTH)
  ) u_pool (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .avail_o   (trk_avail_o),
      .idx_o     (pool_idx),
      .pop_i     (trk_pop_i),
      .push_i    (s2_valid_q),
      .push_idx_i(s2_trk_q),
      .empty_o   (pool_empty),
      .full_o    (pool_full)
  );

  assign trk_idx_o = wr_trk_t'(pool_idx);

  // ==========================================================================
  // Age order
  // ==========================================================================
  // The oldest and second-oldest uncommitted trackers are registered one-hot.
  // They describe the set as it was one cycle ago, and the only tracker that
  // has left it since is the one selected in that cycle (s2_onehot_q). Lines
  // entered since are younger than both, so they never change the answer.

  trk_vec_t age_first;
  trk_vec_t age_second;

  agl_age_matrix #(
      .ENTRIES(WR_TRACKERS)
  ) u_age (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .insert_i    (line_valid_i),
      .insert_idx_i(line_idx),
      .req_i       (uncommitted),
      .first_o     (age_first),
      .second_o    (age_second)
  );

  // --------------------------------------------------------------------------
  // Relaxed pick
  // --------------------------------------------------------------------------
  // Relaxed lines have no order among themselves, so their candidate comes
  // from a round robin instead of the age matrix. The pointer moves on every
  // cycle, so the pick never repeats last cycle's line while another is
  // ready, and back-to-back relaxed commits need no second pick.

  trk_vec_t relaxed_next;
  idx_t     relaxed_next_idx;
  logic     relaxed_next_valid;

  agl_rr_arb #(
      .N(WR_TRACKERS)
  ) u_relaxed_rr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (relaxed_ready),
      .advance_i  (1'b1),
      .gnt_o      (relaxed_next),
      .gnt_idx_o  (relaxed_next_idx),
      .gnt_valid_o(relaxed_next_valid)
  );

  trk_vec_t pick_d     [ PICKS];
  trk_vec_t pick_q     [ PICKS];
  seq_t     check_seq_d[CHECKS];
  seq_t     check_seq_q[CHECKS];

  assign pick_d[PICK_OLDEST]  = age_first;
  assign pick_d[PICK_SECOND]  = age_second;
  assign pick_d[PICK_RELAXED] = relaxed_next;

  // The head candidates' numbers are registered with the picks. A line
  // entered this cycle is in neither pick, so seq_q needs no bypass.
  always_comb begin
    for (int unsigned c = 0; c < CHECKS; c++) begin
      for (int unsigned b = 0; b < SEQ_WIDTH; b++) begin
        trk_vec_t column;
        for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
          column[i] = seq_q[i][b];
        end
        check_seq_d[c][b] = |(((c == CHECK_OLDEST) ? pick_d[PICK_OLDEST] : pick_d[PICK_SECOND]) &
                              column);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < PICKS; p++) begin
        pick_q[p] <= '0;
      end
      for (int unsigned c = 0; c < CHECKS; c++) begin
        check_seq_q[c] <= '0;
      end
    end else begin
      pick_q      <= pick_d;
      check_seq_q <= check_seq_d;
    end
  end

  // --------------------------------------------------------------------------
  // Per-pick facts
  // --------------------------------------------------------------------------
  // Every fact the select needs is read for all four picks in parallel, as
  // an AND-OR over the one-hot pick, so no index is decoded in the loop.
  // Because a pick is one-hot, ready is read term by term and the terms are
  // combined after the reads. The snoop lock is read at the query index
  // instead, because that index arrives early.

  trk_vec_t granted_vec;
  trk_vec_t retire_vec;
  logic     pick_valid  [PICKS];
  logic     pick_live   [PICKS];
  logic     pick_settled[PICKS];
  logic     pick_ready  [PICKS];
  logic     pick_relaxed[PICKS];
  logic     pick_locked [PICKS];
  logic     pick_open   [PICKS];
  logic     pick_granted[PICKS];
  logic     pick_failed [PICKS];
  logic     pick_strict [PICKS];
  logic     pick_last   [PICKS];
  logic     pick_forced [PICKS];
  idx_t     pick_idx    [PICKS];

  always_comb begin
    for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
      granted_vec[i] = (state_q[i] == TRK_GRANTED);
      retire_vec[i]  = state_q[i][0] || empty_q[i] || failed_q[i];
    end

    for (int unsigned p = 0; p < PICKS; p++) begin
      pick_valid[p]   = |pick_q[p];
      pick_locked[p]  = snp_query_valid_i && pick_q[p][query_idx];
      pick_live[p]    = |(pick_q[p] & uncommitted);
      pick_settled[p] = |(pick_q[p] & ~merging_q);
      pick_ready[p]   = |(pick_q[p] & retire_vec);
      pick_relaxed[p] = |(pick_q[p] & ~strict_q & ~failed_q);
      pick_open[p]    = (pick_live[p] && pick_settled[p]) && (pick_ready[p] && !pick_locked[p]);
      pick_granted[p] = |(pick_q[p] & granted_vec);
      pick_failed[p]  = |(pick_q[p] & failed_q);
      pick_strict[p]  = |(pick_q[p] & strict_q);
      pick_last[p]    = |(pick_q[p] & last_q);
      pick_forced[p]  = |(pick_q[p] & forced_q);
      pick_idx[p]     = encode(pick_q[p]);
    end

    // The relaxed pick must also still be in relaxed_ready
    pick_open[PICK_RELAXED] = (pick_live[PICK_RELAXED] && pick_settled[PICK_RELAXED]) &&
        (pick_ready[PICK_RELAXED] && pick_relaxed[PICK_RELAXED]) && !pick_locked[PICK_RELAXED];
  end

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------

  logic     head_from_second;
  logic     head_valid;
  trk_vec_t head_onehot;
  idx_t     head_idx;
  logic     head_open;
  logic     head_locked;
  logic     head_granted;
  logic     head_failed;
  logic     head_strict;
  logic     head_last;
  logic     head_forced;

  assign head_from_second = s2_valid_q && (|(s2_onehot_q & pick_q[PICK_OLDEST]));

  always_comb begin
    if (head_from_second) begin
      head_valid   = pick_valid[PICK_SECOND];
      head_onehot  = pick_q[PICK_SECOND];
      head_idx     = pick_idx[PICK_SECOND];
      head_open    = pick_open[PICK_SECOND];
      head_locked  = pick_locked[PICK_SECOND];
      head_granted = pick_granted[PICK_SECOND];
      head_failed  = pick_failed[PICK_SECOND];
      head_strict  = pick_strict[PICK_SECOND];
      head_last    = pick_last[PICK_SECOND];
      head_forced  = pick_forced[PICK_SECOND];
    end else begin
      head_valid   = pick_valid[PICK_OLDEST];
      head_onehot  = pick_q[PICK_OLDEST];
      head_idx     = pick_idx[PICK_OLDEST];
      head_open    = pick_open[PICK_OLDEST];
      head_locked  = pick_locked[PICK_OLDEST];
      head_granted = pick_granted[PICK_OLDEST];
      head_failed  = pick_failed[PICK_OLDEST];
      head_strict  = pick_strict[PICK_OLDEST];
      head_last    = pick_last[PICK_OLDEST];
      head_forced  = pick_forced[PICK_OLDEST];
    end
  end

  // ==========================================================================
  // Containment
  // ==========================================================================
  // Both head candidates are checked in parallel, and head_from_second
  // picks the result, to keep the window compares off the select path.

  seq_t check_seq      [CHECKS];
  logic head_contained;
  logic fail_strict;
  logic fail_relaxed;
  logic select_last;
  logic head_check;

  assign check_seq  = check_seq_q;
  assign head_check = head_from_second ? 1'(CHECK_SECOND) : 1'(CHECK_OLDEST);

  agl_wr_contain #(
      .CHECKS(CHECKS)
  ) u_contain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_strict_i   (head_strict),
      .head_check_i    (head_check),
      .head_contained_o(head_contained),
      .select_last_i   (select_last),
      .fail_strict_i   (fail_strict),
      .fail_relaxed_i  (fail_relaxed),
      .clear_i         (contain_clear_i),
      .clear_seq_i     (strict_seq_i),
      .check_seq_i     (check_seq),
      .contain_o       (contain_o)
  );

  // ==========================================================================
  // Commit select
  // ==========================================================================
  // Priority is a forced commit, then the head, then the relaxed pick. A
  // tracker under a snoop query is locked out for the cycle. Each of the
  // three candidates is judged on its own facts, and only the winner is
  // encoded for S2.
  //
  // A forced commit always carries data, so it competes only while a DAT.O
  // credit is free. Otherwise it would hold off a failed, empty or contained
  // head that needs no credit. A forced head without a credit is judged as
  // the head.

  // --------------------------------------------------------------------------
  // Forced queue
  // --------------------------------------------------------------------------
  // Forced commits go in the order of the snoop decisions that forced them,
  // because the answers leave in that order and an early decision whose
  // commit went last would hold back every later answer. Each entry names a
  // forced or pending tracker, and its ready bit follows forced_q, so a
  // pending entry lets later ones pass until its merge ends. An entry leaves
  // when its tracker is selected by either path, so holes are left in the
  // middle and the order is held by a small age matrix. Every entry belongs
  // to an unanswered snoop, so RX_CREDITS entries never overflow.

  localparam int unsigned FORCED_SLOTS = (RX_CREDITS < WR_TRACKERS) ? RX_CREDITS : WR_TRACKERS;
  localparam int unsigned SLOT_WIDTH = $clog2(FORCED_SLOTS);

  typedef logic [FORCED_SLOTS-1:0] slot_vec_t;
  typedef logic [SLOT_WIDTH-1:0] slot_idx_t;

  slot_vec_t slot_valid_q;
  slot_vec_t slot_valid_d;
  slot_vec_t slot_ready_q;
  slot_vec_t slot_ready_d;
  idx_t      slot_trk_q    [FORCED_SLOTS];
  slot_vec_t slot_leave;
  slot_vec_t slot_free;
  slot_vec_t push_onehot;
  slot_idx_t push_idx;
  logic      forced_push;
  logic      query_merging;

  assign forced_push = snp_query_valid_i && snp_force_i;

  // First free entry
  always_comb begin
    slot_free = ~slot_valid_q;
    push_idx  = '0;
    for (int e = FORCED_SLOTS - 1; e >= 0; e--) begin
      if (slot_free[e]) begin
        push_idx = slot_idx_t'(e);
      end
    end
    push_onehot = forced_push ? (slot_vec_t'(1) << push_idx) : '0;
  end

  // The entry is written ready unless the force leaves its tracker pending.
  // This repeats the table's merge update for the query index without the
  // drop, which never comes with a force and arrives too late for the entry.
  assign query_merging = !snp_query_grant_i &&
                         ((grant_valid_i && (grant_idx == query_idx)) ? grant_i.merging :
                          (merging_q[query_idx] && !(merge_done_valid_i && (merge_idx == query_idx))));

  always_comb begin
    for (int unsigned e = 0; e < FORCED_SLOTS; e++) begin
      slot_leave[e]   = select_valid && slot_valid_q[e] && (slot_trk_q[e] == select_idx);
      slot_valid_d[e] = (slot_valid_q[e] && !slot_leave[e]) || push_onehot[e];
      if (push_onehot[e]) begin
        slot_ready_d[e] = !query_merging;
      end else begin
        slot_ready_d[e] = slot_ready_q[e] || (merge_take && (slot_trk_q[e] == merge_idx));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_ready_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_ready_q <= slot_ready_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (forced_push) begin
      slot_trk_q[push_idx] <= query_idx;
    end
  end

  // Decision order of the entries
  slot_vec_t forced_first;
  slot_vec_t forced_second_unused;

  agl_age_matrix #(
      .ENTRIES(FORCED_SLOTS)
  ) u_forced_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .insert_i    (forced_push),
      .insert_idx_i(push_idx),
      .req_i       (slot_valid_q & slot_ready_q),
      .first_o     (forced_first),
      .second_o    (forced_second_unused)
  );

  // Forced candidate. Only the head can be a strict forced tracker, so its
  // strict and last facts are the head's. The head compares are made per
  // entry, ahead of the pick.
  logic     forced_hit;
  idx_t     forced_idx;
  logic     forced_oldest;
  logic     forced_second;
  trk_vec_t forced_onehot;

  always_comb begin
    forced_hit    = |(slot_valid_q & slot_ready_q);
    forced_idx    = '0;
    forced_oldest = 1'b0;
    forced_second = 1'b0;
    for (int unsigned e = 0; e < FORCED_SLOTS; e++) begin
      forced_idx = forced_idx | (forced_first[e] ? slot_trk_q[e] : '0);
      forced_oldest = forced_oldest ||
          (forced_first[e] && pick_valid[PICK_OLDEST] && (slot_trk_q[e] == pick_idx[PICK_OLDEST]));
      forced_second = forced_second ||
          (forced_first[e] && pick_valid[PICK_SECOND] && (slot_trk_q[e] == pick_idx[PICK_SECOND]));
    end
    for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
      forced_onehot[i] = (forced_idx == idx_t'(i));
    end
  end

  // Relaxed candidate. A relaxed pick that hits has not failed.
  logic     relaxed_hit;
  trk_vec_t relaxed_onehot;
  idx_t     relaxed_idx;
  logic     relaxed_granted;

  assign relaxed_hit     = pick_open[PICK_RELAXED];
  assign relaxed_onehot  = pick_q[PICK_RELAXED];
  assign relaxed_idx     = pick_idx[PICK_RELAXED];
  assign relaxed_granted = pick_granted[PICK_RELAXED];

  // Containment reaches a candidate only through the head. A relaxed pick
  // is never strict, so it is never the contained head.
  logic forced_is_head;
  logic head_hit;

  assign forced_is_head = head_from_second ? forced_second : forced_oldest;
  assign head_hit       = head_open;

  // --------------------------------------------------------------------------
  // Head turn
  // --------------------------------------------------------------------------
  // Steady forced commits on scarce DAT.O credits would starve a head that
  // carries data. The open head counts the selections it loses to forced
  // commits of other trackers and wins the next one after HEAD_TURN losses.
  // HEAD_TURN is RX_CREDITS, so a forced commit behind at most seven others
  // waits for at most one head turn. Small engines use half of WR_TRACKERS
  // to keep the head bound.

  localparam int unsigned HEAD_TURN = (RX_CREDITS < WR_TRACKERS / 2) ? RX_CREDITS : WR_TRACKERS / 2;
  localparam int unsigned TURN_WIDTH = $clog2(HEAD_TURN + 1);

  typedef logic [TURN_WIDTH-1:0] turn_count_t;

  turn_count_t head_lost_q;
  turn_count_t head_lost_d;
  logic        head_turn;
  logic        head_lost;
  logic        forced_go;

  assign head_turn = (head_lost_q == turn_count_t'(HEAD_TURN)) && !head_from_second;
  assign forced_go = forced_hit && dato_credit_i && !(head_turn && head_open);
  assign head_lost = forced_go && head_open && !forced_is_head;

  always_comb begin
    if (head_from_second) begin
      head_lost_d = turn_count_t'(head_lost);
    end else if (head_lost) begin
      head_lost_d = head_lost_q + turn_count_t'(1);
    end else begin
      head_lost_d = head_lost_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_lost_q <= '0;
    end else begin
      head_lost_q <= head_lost_d;
    end
  end

  // Winner
  logic select_hit;
  logic select_forced;

  always_comb begin
    select_hit    = 1'b1;
    select_forced = 1'b0;
    if (forced_go) begin
      select_forced = 1'b1;
      select_idx    = forced_idx;
      select_onehot = forced_onehot;
    end else if (head_hit) begin
      select_forced = head_forced;
      select_idx    = head_idx;
      select_onehot = head_onehot;
    end else begin
      select_hit    = relaxed_hit;
      select_idx    = relaxed_hit ? relaxed_idx : head_idx;
      select_onehot = relaxed_onehot;
    end
  end

  // Outcome of one candidate, as if it wins
  function automatic outcome_t judge(input logic hit, input logic granted, input logic failed,
                                     input logic strict, input logic last, input logic contained);
    outcome_t outcome;
    logic     data;
    logic     go;

    data                 = granted && !failed && !contained;
    go                   = hit && (!data || dato_credit_i);
    outcome.valid        = go;
    outcome.data         = go && data;
    outcome.contained    = contained;
    outcome.failed       = failed || contained;
    outcome.fail_strict  = go && (strict && failed && !contained);
    outcome.fail_relaxed = go && (!strict && failed);
    outcome.last         = go && (strict && last);
    return outcome;
  endfunction

  // Outcome of the winner. It is worked out for both values of
  // head_contained, which arrives last, and picked at the end.
  function automatic outcome_t decide(input logic contained);
    outcome_t forced_outcome;
    outcome_t head_outcome;
    outcome_t relaxed_outcome;

    // A forced tracker is granted and has not failed (a_forced_granted)
    forced_outcome = judge(1'b1, 1'b1, 1'b0, forced_is_head && head_strict, head_last,
                           forced_is_head && contained);
    head_outcome = judge(1'b1, head_granted, head_failed, head_strict, head_last, contained);
    relaxed_outcome = judge(relaxed_hit, relaxed_granted, 1'b0, 1'b0, 1'b0, 1'b0);

    if (forced_go) begin
      return forced_outcome;
    end else if (head_hit) begin
      return head_outcome;
    end
    return relaxed_outcome;
  endfunction

  outcome_t outcome_open;
  outcome_t outcome_contained;
  outcome_t outcome;
  logic     select_contained;
  logic     select_failed;
  logic     select_data;

  assign outcome_open      = decide(1'b0);
  assign outcome_contained = decide(1'b1);
  assign outcome           = head_contained ? outcome_contained : outcome_open;

  assign select_valid      = outcome.valid;
  assign select_contained  = outcome.contained;
  assign select_failed     = outcome.failed;
  assign select_data       = outcome.data;
  assign dato_reserve_o    = outcome.data;

  // Containment events. Strict lines are selected only as the head, so the
  // head's number is theirs.
  assign fail_strict       = outcome.fail_strict;
  assign fail_relaxed      = outcome.fail_relaxed;
  assign select_last       = outcome.last;

  // ==========================================================================
  // Snoop query
  // ==========================================================================
  // A grant arriving in the query cycle counts, so a head granted and
  // snooped together keeps its grant. The query itself carries the dataless
  // grant of its tracker when that grant has not been delivered yet, because
  // GRANT_DATA may hold the grant port for several cycles. A merge in
  // progress, or GRANT_DATA on the grant port, leaves eligibility as it is,
  // because the forced commit waits for the merge done (pending_q).

  logic query_granted;
  logic query_is_head;
  logic query_in_s3;

  assign query_granted = (state_q[query_idx] == TRK_GRANTED) ||
                         (((grant_valid_i && (grant_idx == query_idx)) || snp_query_grant_i) &&
                          (state_q[query_idx] == TRK_WAIT));
  assign query_is_head = head_locked;

  assign snp_query_busy_o = snp_query_valid_i &&
                            ((state_q[query_idx] == TRK_SELECTED) || forced_q[query_idx] ||
                             pending_q[query_idx] || query_in_s3);
  assign snp_query_eligible_o = snp_query_valid_i && query_granted && !failed_q[query_idx] &&
                                !snp_query_busy_o &&
                                (!strict_q[query_idx] || (query_is_head && !head_contained));
  // ==========================================================================
  // Commit pipeline
  // ==========================================================================
  // S1 is the select above. S2 reads the data RAM and frees the tracker. S3
  // drives DAT.O, the retire event and the B decrement.

  logic       s2_forced_q;
  logic       s2_data_q;
  logic       s2_failed_q;
  logic       s3_valid_q;
  idx_t       s3_trk_q;
  logic       s3_forced_q;
  logic       s3_data_q;
  logic       s3_failed_q;
  logic       s3_error_q;
  logic       s3_advance_q;
  logic       s3_poison_q;
  rec_idx_t   s3_rec_q;
  bslot_t     s3_bslot_q;
  line_addr_t s3_addr_q;
  seq_t       s3_seq_q;
  seq_t       commit_seq_q;
  seq_t       commit_seq_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_trk_q     <= '0;
      s2_onehot_q  <= '0;
      s2_forced_q  <= 1'b0;
      s2_data_q    <= 1'b0;
      s2_failed_q  <= 1'b0;
      s3_valid_q   <= 1'b0;
      s3_trk_q     <= '0;
      s3_forced_q  <= 1'b0;
      s3_data_q    <= 1'b0;
      s3_failed_q  <= 1'b0;
      s3_error_q   <= 1'b0;
      s3_advance_q <= 1'b0;
      s3_poison_q  <= 1'b0;
      commit_seq_q <= '0;
    end else begin
      s2_valid_q   <= select_valid;
      s2_trk_q     <= select_idx;
      s2_onehot_q  <= select_valid ? select_onehot : '0;
      s2_forced_q  <= select_forced;
      s2_data_q    <= select_data;
      s2_failed_q  <= select_failed;
      s3_valid_q   <= s2_valid_q;
      s3_trk_q     <= s2_trk_q;
      s3_forced_q  <= s2_forced_q;
      s3_data_q    <= s2_data_q;
      s3_failed_q  <= s2_failed_q;
      s3_error_q   <= s2_failed_q || rejected_q[s2_trk_q];
      s3_advance_q <= strict_q[s2_trk_q] && last_q[s2_trk_q];
      s3_poison_q  <= poison_q[s2_trk_q];
      commit_seq_q <= commit_seq_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_rec_q   <= rec_q[s2_trk_q];
      s3_bslot_q <= bslot_q[s2_trk_q];
      s3_addr_q  <= addr_q[s2_trk_q];
      s3_seq_q   <= seq_q[s2_trk_q];
    end
  end

  // S2 RAM reads
  assign wbuf_re_o           = s2_valid_q && s2_data_q;
  assign wbuf_raddr_o        = wr_trk_t'(s2_trk_q);
  assign wmask_re_o          = !MERGE_EN && s2_valid_q && s2_data_q;
  assign wmask_raddr_o       = wr_trk_t'(s2_trk_q);

  // S3 outputs
  assign query_in_s3         = s3_valid_q && (s3_trk_q == query_idx);

  assign retire_valid_o      = s3_valid_q;
  assign retire_o.trk        = wr_trk_t'(s3_trk_q);
  assign retire_o.rec        = s3_rec_q;
  assign retire_o.forced     = s3_forced_q;
  assign retire_o.no_traffic = !s3_data_q;
  assign retire_o.failed     = s3_failed_q;

  assign bdone_valid_o       = s3_valid_q && !s3_data_q;
  assign bdone_o.bslot       = s3_bslot_q;
  assign bdone_o.error       = s3_error_q;

  assign dato_valid_o        = s3_valid_q && s3_data_q;
  assign dato_o.src          = '0;
  assign dato_o.tag          = tag_of_rec(s3_rec_q);
  assign dato_o.addr         = s3_addr_q;
  assign dato_o.poison       = s3_poison_q;
  assign dato_o.mask         = MERGE_EN ? '1 : wmask_rdata_i;
  assign dato_o.data         = wbuf_rdata_i;

  assign commit_seq_d        = (s3_valid_q && s3_advance_q) ? s3_seq_q : commit_seq_q;
  assign commit_seq_o        = commit_seq_q;

  assign idle_o              = pool_full && !s2_valid_q && !s3_valid_q;

  // Fields the ordering engine has no use for, the upper index bits of
  // builds with fewer trackers, the encoded relaxed pick, which is encoded
  // again from the registered one-hot, and the second pick of the forced order
  logic unused_inputs;
  assign unused_inputs = ^{
    line_i.id,
    line_i.age,
    pool_empty,
    fail_trk_i,
    snp_query_trk_i,
    relaxed_next_idx,
    relaxed_next_valid,
    forced_second_unused
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT

  // Reference allocation order, kept as plain counters so the checks below
  // do not lean on the age matrix they are checking.
  longint unsigned ref_count_q;
  longint unsigned ref_stamp_q        [WR_TRACKERS];
  longint unsigned ref_strict_stamp_q;
  logic            ref_strict_seen_q;
  logic            ref_oldest_valid;
  idx_t            ref_oldest_idx;
  int unsigned     reserved_q;
  trk_vec_t        uncommitted_next;
  trk_vec_t        granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q        <= '0;
      ref_strict_stamp_q <= '0;
      ref_strict_seen_q  <= 1'b0;
      reserved_q         <= '0;
    end else begin
      if (line_valid_i) begin
        ref_stamp_q[line_idx] <= ref_count_q;
        ref_count_q           <= ref_count_q + 1;
      end
      if (select_valid && strict_q[select_idx]) begin
        ref_strict_stamp_q <= ref_stamp_q[select_idx];
        ref_strict_seen_q  <= 1'b1;
      end
      reserved_q <= reserved_q + (dato_reserve_o ? 1 : 0) - (dato_valid_o ? 1 : 0);
    end
  end

  // Member with the smallest stamp
  function automatic idx_t oldest_stamped(
      input trk_vec_t members, input longint unsigned stamps[WR_TRACKERS], output logic found);
    idx_t oldest;

    found  = 1'b0;
    oldest = '0;
    for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
      if (members[i] && (!found || (stamps[i] < stamps[oldest]))) begin
        found  = 1'b1;
        oldest = idx_t'(i);
      end
    end
    return oldest;
  endfunction

  always_comb begin
    ref_oldest_idx = oldest_stamped(uncommitted, ref_stamp_q, ref_oldest_valid);
    for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
      uncommitted_next[i] = (state_d[i] == TRK_WAIT) || (state_d[i] == TRK_GRANTED);
      granted[i]          = (state_q[i] == TRK_GRANTED);
    end
  end

  // head
  logic select_is_head;
  assign select_is_head = head_valid && (select_idx == head_idx);

  `AGL_ASSERT(a_head_is_oldest, head_valid |-> (ref_oldest_valid && (head_idx == ref_oldest_idx)))
  `AGL_ASSERT(a_head_lag_only_after_entry, (ref_oldest_valid && !head_valid) |-> ($past
                                           (line_valid_i) && (ref_oldest_idx == $past(line_idx))))

  // exactly once, at most one per cycle
  `AGL_ASSERT(a_pop_free, trk_pop_i |-> (state_q[pool_idx] == TRK_FREE))
  `AGL_ASSERT(
      a_line_filled,
      line_valid_i |-> ((state_q[line_idx] == TRK_FILL) || (trk_pop_i && (pool_idx == line_idx))))
  `AGL_ASSERT(a_select_uncommitted, select_valid |-> uncommitted[select_idx])
  `AGL_ASSERT(a_one_commit_per_cycle, $onehot0(uncommitted & ~uncommitted_next))
  `AGL_ASSERT(a_leave_only_by_select, (|(uncommitted & ~uncommitted_next)) |-> select_valid)

  // ordering and eligibility
  `AGL_ASSERT(
      a_strict_in_order,
      (select_valid && strict_q[select_idx]) |-> ((select_idx == ref_oldest_idx) && (!ref_strict_seen_q || (ref_stamp_q[select_idx] > ref_strict_stamp_q))))
  `AGL_ASSERT(
      a_commit_eligible,
      dato_reserve_o |-> ((state_q[select_idx] == TRK_GRANTED) && !merging_q[select_idx] && (!strict_q[select_idx] || (select_idx == ref_oldest_idx))))
  `AGL_ASSERT(a_failed_relaxed_at_head, fail_relaxed |-> (select_idx == ref_oldest_idx))
  `AGL_ASSERT(a_merge_build_full_line,
              (MERGE_EN && dato_reserve_o) |-> (full_q[select_idx] || merged_q[select_idx]))

  // bounded head commit: a ready head waits for forced commits and snoop
  // locks only. A cycle in which it needs a DAT.O credit and none is free
  // is not counted, and the count holds over it.
  int unsigned head_wait_q;
  logic        head_ready;
  logic        head_needs_credit;
  logic        head_free;

  assign head_ready = ref_oldest_valid && ready[ref_oldest_idx] &&
                      !(select_valid && (select_idx == ref_oldest_idx));
  assign head_needs_credit = granted[ref_oldest_idx] && !failed_q[ref_oldest_idx] &&
                             !(head_valid && head_contained);
  assign head_free = head_valid && ready[ref_oldest_idx] && !head_needs_credit &&
                     !(snp_query_valid_i && (query_idx == ref_oldest_idx));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= 0;
    end else if (!head_ready) begin
      head_wait_q <= 0;
    end else if (dato_credit_i || !head_needs_credit) begin
      head_wait_q <= head_wait_q + 1;
    end
  end

  `AGL_ASSERT(a_head_commit_bounded, head_wait_q < WR_TRACKERS)
  `AGL_ASSERT(a_head_before_relaxed,
              (head_hit && !forced_go) |-> (select_hit && (select_idx == head_idx)))

  // forced commits: first while a DAT.O credit is free, except for a head
  // turn, and never ahead of a head that needs no credit while none is free
  `AGL_ASSERT(
      a_forced_first_with_credit,
      ((|forced_q) && dato_credit_i && !(head_turn && head_open)) |-> (select_valid && forced_q[select_idx]))
  `AGL_ASSERT(a_free_head_without_credit,
              (head_free && !dato_credit_i) |-> (select_valid && (select_idx == ref_oldest_idx)))
  `AGL_ASSERT(a_select_forced_flag, select_valid |-> (select_forced == forced_q[select_idx]))
  `AGL_ASSERT(a_forced_granted, (forced_q & ~(granted & ~failed_q)) == '0)
  `AGL_ASSERT(a_forced_strict_head, (forced_q & strict_q & ~head_onehot) == '0)

  // Reference decision order, kept as stamps so the check below does not
  // lean on the forced queue it is checking
  longint unsigned ref_force_count_q;
  longint unsigned ref_force_stamp_q [WR_TRACKERS];
  logic            ref_forced_valid;
  idx_t            ref_forced_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_force_count_q <= '0;
    end else if (forced_push) begin
      ref_force_stamp_q[query_idx] <= ref_force_count_q;
      ref_force_count_q            <= ref_force_count_q + 1;
    end
  end

  always_comb begin
    ref_forced_idx = oldest_stamped(forced_q, ref_force_stamp_q, ref_forced_valid);
  end

  `AGL_ASSERT(
      a_forced_decision_order,
      (select_valid && select_forced && dato_credit_i && !(head_turn && head_open)) |-> (ref_forced_valid && (select_idx == ref_forced_idx)))

  // forced queue: one entry per forced or pending tracker, ready exactly
  // while its tracker is forced, and room for every force
  trk_vec_t slot_named;
  logic     slot_twice;
  logic     slot_ready_wrong;

  always_comb begin
    slot_named       = '0;
    slot_twice       = 1'b0;
    slot_ready_wrong = 1'b0;
    for (int unsigned e = 0; e < FORCED_SLOTS; e++) begin
      if (slot_valid_q[e]) begin
        slot_twice = slot_twice || slot_named[slot_trk_q[e]];
        slot_named[slot_trk_q[e]] = 1'b1;
        slot_ready_wrong = slot_ready_wrong || (slot_ready_q[e] != forced_q[slot_trk_q[e]]);
      end
    end
  end

  `AGL_ASSERT(a_forced_queue_room, forced_push |-> !(&slot_valid_q))
  `AGL_ASSERT(a_forced_entry_once, !slot_twice)
  `AGL_ASSERT(a_forced_entry_match, slot_named == (forced_q | pending_q))
  `AGL_ASSERT(a_forced_entry_ready, !slot_ready_wrong)

  // head turn: never more than HEAD_TURN losses, and the turn is taken
  `AGL_ASSERT(a_head_lost_bounded, head_lost_q <= turn_count_t'(HEAD_TURN))
  `AGL_ASSERT(
      a_head_turn_taken,
      (head_turn && head_open && dato_credit_i) |-> (select_valid && (select_idx == head_idx)))

  // relaxed offer: a line that stays ready is picked within WR_TRACKERS
  // cycles, counted from the arbiter's grant before it is registered
  int unsigned relaxed_wait_q[WR_TRACKERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
        relaxed_wait_q[i] <= 0;
      end
    end else begin
      for (int unsigned i = 0; i < WR_TRACKERS; i++) begin
        relaxed_wait_q[i] <= (relaxed_ready[i] && !relaxed_next[i]) ? relaxed_wait_q[i] + 1 : 0;
      end
    end
  end

  for (genvar i = 0; i < WR_TRACKERS; i++) begin : g_relaxed_offer
    `AGL_ASSERT(a_relaxed_offer_bounded, relaxed_wait_q[i] < WR_TRACKERS)
  end

  `AGL_ASSERT(a_relaxed_pick_ready, (relaxed_next & ~relaxed_ready) == '0)

  // DAT.O credit
  `AGL_ASSERT(a_reserve_with_credit, dato_reserve_o |-> dato_credit_i)
  `AGL_ASSERT(a_dato_reserved, dato_valid_o |-> (reserved_q > 0))
  `AGL_ASSERT(a_reserved_bounded, reserved_q <= 2)

  // committed sequence
  `AGL_ASSERT(a_commit_seq_monotonic, seq_ge(commit_seq_d, commit_seq_q))

  // inputs from the snoop unit and the merge engine
  `AGL_ASSERT(a_grant_waiting, grant_valid_i |-> (state_q[grant_idx] == TRK_WAIT))
  `AGL_ASSERT(a_query_grant_waiting,
              (snp_query_valid_i && snp_query_grant_i) |-> (state_q[query_idx] == TRK_WAIT))
  `AGL_ASSERT(
      a_query_grant_alone,
      (snp_query_valid_i && snp_query_grant_i) |-> !(grant_valid_i && (grant_idx == query_idx)))
  `AGL_ASSERT(a_merge_done_expected, merge_done_valid_i |-> merging_q[merge_idx])
  `AGL_ASSERT(a_merging_granted, (merging_q & ~granted) == '0)
  `AGL_ASSERT(
      a_failed_head_ready,
      (head_valid && failed_q[head_idx] && (state_q[head_idx] == TRK_WAIT)) |-> ready[head_idx])
  `AGL_ASSERT(a_fail_waiting, fail_valid_i |-> (state_q[fail_idx] == TRK_WAIT))
  `AGL_ASSERT(a_force_eligible, snp_force_i |-> (snp_query_valid_i && snp_query_eligible_o))
  `AGL_ASSERT(a_drop_idle,
              snp_drop_i |-> (snp_query_valid_i && !snp_query_eligible_o && !snp_query_busy_o))
  `AGL_ASSERT(a_force_or_drop, !(snp_force_i && snp_drop_i))
  `AGL_ASSERT(a_forced_ready, (|forced_q) |-> (|(forced_q & ready)))
  `AGL_ASSERT(a_forced_ready_all, (forced_q & ~ready) == '0)
  `AGL_ASSERT(a_pending_merging, (pending_q & ~merging_q) == '0)
  `AGL_ASSERT(a_forced_commits, (select_valid && select_forced) |-> select_data)
  `AGL_ASSERT(a_pending_not_forced, (pending_q & forced_q) == '0)

  // outputs
  `AGL_ASSERT_KNOWN(a_retire_known, retire_valid_o, retire_o)
  `AGL_ASSERT_KNOWN(a_bdone_known, bdone_valid_o, bdone_o)
  `AGL_ASSERT_KNOWN(a_dato_known, dato_valid_o, dato_o.addr)

  `AGL_COVER(c_back_to_back_strict, select_valid && strict_q[select_idx] && $past(select_valid)
             && head_from_second)
  `AGL_COVER(c_forced_commit, retire_valid_o && retire_o.forced && !retire_o.no_traffic)
  `AGL_COVER(c_forced_after_merge, |(pending_q & forced_d))
  `AGL_COVER(c_relaxed_pass, select_valid && !select_is_head && (state_q[head_idx] == TRK_WAIT))
  `AGL_COVER(c_contained_retire, select_valid && select_contained)

`endif
`endif

endmodule
