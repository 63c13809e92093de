// ============================================================================
// agl_fab_retry.sv : retried tags, retry limit and age-ordered reissue
// ============================================================================

`include "agl_assert.svh"

module agl_fab_retry
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter int unsigned LINE_RECORDS     = 256,
    parameter int unsigned RD_TRACKERS      = 128,
    parameter int unsigned LEVELS_PER_STAGE = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [RETRY_CNT_WIDTH-1:0] retry_limit_i,

    input logic      rspa_valid_i,
    input rspa_msg_t rspa_i,
    input logic      rspc_valid_i,
    input fab_tag_t  rspc_tag_i,
    input logic      dati_valid_i,
    input fab_tag_t  dati_tag_i,

    input logic     wsent_valid_i,
    input rec_idx_t wsent_rec_i,
    input age_t     wsent_age_i,
    input logic     wsent_credited_i,
    input logic     rsent_valid_i,
    input rd_trk_t  rsent_trk_i,
    input age_t     rsent_age_i,
    input logic     rsent_credited_i,
    input age_t     accept_age_i,
    input logic [1:0] wr_age_phase_i,
    input logic [1:0] rd_age_phase_i,

    output logic     crd_return_valid_o,
    input  logic     crd_return_ready_i,
    output logic     reissue_valid_o,
    output fab_tag_t reissue_tag_o,
    output logic     limit_valid_o,
    output fab_tag_t limit_tag_o,
    output logic     age_hold_o,
    output logic     age_hold_edge_o,
    output logic     idle_o
);

  // Write tags take entries 0 to LINE_RECORDS-1 and read tags the entries
  // above, so one tree orders reads and writes together.
  localparam int unsigned ENTRIES = LINE_RECORDS + RD_TRACKERS;
  localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES);
  localparam int unsigned REC_BITS = $clog2(LINE_RECORDS);
  localparam int unsigned TRK_BITS = $clog2(RD_TRACKERS);
  localparam int unsigned TREE_LATENCY = (ENTRY_WIDTH + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam int unsigned PENDING_WIDTH = $clog2(ENTRIES + 1) + 1;

  typedef logic [ENTRY_WIDTH-1:0] entry_t;
  typedef logic [RETRY_CNT_WIDTH-1:0] retry_cnt_t;

  function automatic entry_t entry_of_tag(fab_tag_t tag);
    if (tag_is_rd(tag)) begin
      return entry_t'(LINE_RECORDS) + entry_t'(tag[TRK_BITS-1:0]);
    end
    return entry_t'(tag[REC_BITS-1:0]);
  endfunction

  function automatic fab_tag_t tag_of_entry(entry_t entry);
    if (32'(entry) >= LINE_RECORDS) begin
      return tag_of_rd(rd_trk_t'(entry - entry_t'(LINE_RECORDS)));
    end
    return tag_of_rec(rec_idx_t'(entry));
  endfunction

  // ==========================================================================
  // Sent requests
  // ==========================================================================
  // Sends are registered once before they reach the tables. A response can
  // come back no earlier than two cycles after the send has left.

  logic     wsent_valid_q;
  rec_idx_t wsent_rec_q;
  age_t     wsent_age_q;
  logic     wsent_credited_q;
  logic     rsent_valid_q;
  rd_trk_t  rsent_trk_q;
  age_t     rsent_age_q;
  logic     rsent_credited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wsent_valid_q <= 1'b0;
      rsent_valid_q <= 1'b0;
    end else begin
      wsent_valid_q <= wsent_valid_i;
      rsent_valid_q <= rsent_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wsent_valid_i) begin
      wsent_rec_q      <= wsent_rec_i;
      wsent_age_q      <= wsent_age_i;
      wsent_credited_q <= wsent_credited_i;
    end
    if (rsent_valid_i) begin
      rsent_trk_q      <= rsent_trk_i;
      rsent_age_q      <= rsent_age_i;
      rsent_credited_q <= rsent_credited_i;
    end
  end

  // ==========================================================================
  // Response decode
  // ==========================================================================

  logic                     retry_event;
  logic                     crd_grant_event;
  logic                     rspa_end_event;
  entry_t                   rspa_entry;
  entry_t                   rspc_entry;
  entry_t                   dati_entry;
  retry_cnt_t               retry_count_old;
  retry_cnt_t               retry_count_new;
  logic                     limit_hit;
  logic                     retry_set;

  retry_cnt_t               count_q         [ENTRIES];
  age_t                     age_q           [ENTRIES];
  logic       [ENTRIES-1:0] retried_q;

  assign retry_event     = rspa_valid_i && (rspa_i.op == RSPA_RETRY);
  assign crd_grant_event = rspa_valid_i && (rspa_i.op == RSPA_CRD_GRANT);
  assign rspa_end_event  = rspa_valid_i && ((rspa_i.op == RSPA_GRANT) || (rspa_i.op == RSPA_ERROR));
  assign rspa_entry      = entry_of_tag(rspa_i.tag);
  assign rspc_entry      = entry_of_tag(rspc_tag_i);
  assign dati_entry      = entry_of_tag(dati_tag_i);

  // Retry count, saturating at its field maximum
  assign retry_count_old = count_q[rspa_entry];
  assign retry_count_new = (retry_count_old == '1) ? retry_count_old : retry_count_old + 1'b1;
  assign limit_hit       = retry_count_new > retry_limit_i;
  assign retry_set       = retry_event && !limit_hit;

  // ==========================================================================
  // Reissue select
  // ==========================================================================
  // The tree result lags the retried set by TREE_LATENCY cycles. The ages of
  // the tags retried in that window are kept aside, and the winner is used
  // only when it is strictly older than each of them, so a freshly retried
  // older tag is never passed over and a stream of younger retries cannot
  // hold a reissue back. A winner cleared since the snapshot is skipped
  // until the tree catches up.

  logic                     tree_valid;
  logic [  ENTRY_WIDTH-1:0] tree_index;
  age_t                     tree_age;
  logic [ TREE_LATENCY-1:0] recent_valid_q;
  age_t                     recent_age_q      [TREE_LATENCY];
  logic                     older_than_recent;
  logic [PENDING_WIDTH-1:0] pending_q;
  logic                     any_retried;
  logic                     winner_live;
  logic                     reissue_fire;
  logic                     crd_return_fire;

  agl_fab_oldest #(
      .ENTRIES         (ENTRIES),
      .LEVELS_PER_STAGE(LEVELS_PER_STAGE)
  ) u_oldest (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(retried_q),
      .age_i  (age_q),
      .valid_o(tree_valid),
      .index_o(tree_index),
      .age_o  (tree_age)
  );

  assign any_retried = |retried_q;
  always_comb begin
    older_than_recent = 1'b1;
    for (int unsigned slot = 0; slot < TREE_LATENCY; slot++) begin
      if (recent_valid_q[slot] && !age_lt(tree_age, recent_age_q[slot])) begin
        older_than_recent = 1'b0;
      end
    end
  end

  assign winner_live = tree_valid && retried_q[tree_index] && older_than_recent;
  assign reissue_fire = (pending_q != '0) && winner_live;
  assign crd_return_valid_o = (pending_q != '0) && !any_retried;
  assign crd_return_fire = crd_return_valid_o && crd_return_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      pending_q      <= '0;
    end else begin
      recent_valid_q <= (recent_valid_q << 1) | TREE_LATENCY'(retry_set);
      pending_q <= pending_q + PENDING_WIDTH'(crd_grant_event)
                 - PENDING_WIDTH'(reissue_fire || crd_return_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    recent_age_q[0] <= age_q[rspa_entry];
    for (int unsigned slot = 1; slot < TREE_LATENCY; slot++) begin
      recent_age_q[slot] <= recent_age_q[slot-1];
    end
  end

  // ==========================================================================
  // Age hold
  // ==========================================================================
  // The AW count is split into quarters of 2^14, and every pending request
  // lies in the current quarter or the one before, so age bit 14 (the phase)
  // tells the two apart. AWREADY is held when the next AW would open a
  // quarter while a request of the quarter before the current one is
  // pending. The edge flag covers an AW that reaches that count now.

  // The phase vectors lag the line records and read stages by a few cycles.
  // A request missing from them was accepted within the last few AWs, so it
  // lies in the current quarter and is not one that the hold waits for.

  localparam int unsigned PHASE_BIT = AGE_WIDTH - 2;

  typedef logic [PHASE_BIT-1:0] quarter_pos_t;

  localparam quarter_pos_t LAST_POS = '1;

  age_t       accepted_age_q;
  logic       age_step;
  logic [1:0] pending_phase;
  logic       previous_pending;
  logic       at_last;
  logic       at_last_but_one;
  logic       at_last_but_two;
  logic       age_hold_q;
  logic       age_hold_edge_q;
  logic       age_hold_d;
  logic       age_hold_edge_d;

  // The accepted age steps by at most one, so bit 0 shows an AW
  assign age_step = accept_age_i[0] ^ accepted_age_q[0];

  // Quarter position and phase from the registered count, off the AW path
  assign at_last          = (accepted_age_q[PHASE_BIT-1:0] == LAST_POS);
  assign at_last_but_one  = (accepted_age_q[PHASE_BIT-1:0] == LAST_POS - quarter_pos_t'(1));
  assign at_last_but_two  = (accepted_age_q[PHASE_BIT-1:0] == LAST_POS - quarter_pos_t'(2));
  assign pending_phase    = wr_age_phase_i | rd_age_phase_i;
  assign previous_pending = pending_phase[!accepted_age_q[PHASE_BIT]];

  assign age_hold_d       = previous_pending && (age_step ? at_last_but_one : at_last);
  assign age_hold_edge_d  = previous_pending && (age_step ? at_last_but_two : at_last_but_one);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_age_q  <= '0;
      age_hold_q      <= 1'b0;
      age_hold_edge_q <= 1'b0;
    end else begin
      accepted_age_q  <= accept_age_i;
      age_hold_q      <= age_hold_d;
      age_hold_edge_q <= age_hold_edge_d;
    end
  end

  assign age_hold_o      = age_hold_q;
  assign age_hold_edge_o = age_hold_edge_q;

  // ==========================================================================
  // Per-tag tables
  // ==========================================================================
  // A fresh (uncredited) send starts the tag over, so a retried tag that
  // its owner has abandoned is dropped here.

  logic       [ENTRIES-1:0] sent;
  logic       [ENTRIES-1:0] retried_d;
  retry_cnt_t               count_d   [ENTRIES];

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      logic fresh;
      logic retry_hit;
      logic end_hit;
      logic reissue_hit;

      if (entry < LINE_RECORDS) begin
        sent[entry] = wsent_valid_q && (wsent_rec_q[REC_BITS-1:0] == REC_BITS'(entry));
        fresh       = sent[entry] && !wsent_credited_q;
      end else begin
        sent[entry] = rsent_valid_q
                   && (rsent_trk_q[TRK_BITS-1:0] == TRK_BITS'(entry - LINE_RECORDS));
        fresh = sent[entry] && !rsent_credited_q;
      end
      retry_hit = retry_event && (rspa_entry == entry_t'(entry));
      end_hit     = (rspa_end_event && (rspa_entry == entry_t'(entry)))
                 || (rspc_valid_i && (rspc_entry == entry_t'(entry)))
                 || (dati_valid_i && (dati_entry == entry_t'(entry)));
      reissue_hit = reissue_fire && (tree_index == entry_t'(entry));

      retried_d[entry] = retried_q[entry];
      count_d[entry] = count_q[entry];
      if (fresh) begin
        retried_d[entry] = 1'b0;
        count_d[entry]   = '0;
      end else if (retry_hit) begin
        retried_d[entry] = !limit_hit;
        count_d[entry]   = limit_hit ? '0 : retry_count_new;
      end else if (end_hit) begin
        count_d[entry] = '0;
      end else if (reissue_hit) begin
        retried_d[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retried_q <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        count_q[entry] <= '0;
      end
    end else begin
      retried_q <= retried_d;
      count_q   <= count_d;
    end
  end

  // Age is data, written on every send
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (sent[entry]) begin
        age_q[entry] <= (entry < LINE_RECORDS) ? wsent_age_q : rsent_age_q;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic     reissue_valid_q;
  fab_tag_t reissue_tag_q;
  logic     limit_valid_q;
  fab_tag_t limit_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reissue_valid_q <= 1'b0;
      limit_valid_q   <= 1'b0;
    end else begin
      reissue_valid_q <= reissue_fire;
      limit_valid_q   <= retry_event && limit_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reissue_fire) begin
      reissue_tag_q <= tag_of_entry(tree_index);
    end
    if (retry_event) begin
      limit_tag_q <= rspa_i.tag;
    end
  end

  assign reissue_valid_o = reissue_valid_q;
  assign reissue_tag_o   = reissue_tag_q;
  assign limit_valid_o   = limit_valid_q;
  assign limit_tag_o     = limit_tag_q;
  assign idle_o          = !any_retried && (pending_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_reissue_retried, reissue_fire |-> retried_q[tree_index])
  `AGL_ASSERT(a_no_retry_of_retried, retry_event |-> !retried_q[rspa_entry])
  `AGL_ASSERT(a_one_pending_use, !(reissue_fire && crd_return_valid_o))
  `AGL_ASSERT(a_pending_bound, !(crd_grant_event && (pending_q == '1)))
  `AGL_ASSERT(a_pending_nonneg, (reissue_fire || crd_return_fire) |-> (pending_q != '0))
  `AGL_ASSERT(a_winner_age, winner_live |-> (tree_age == age_q[tree_index]))
  `AGL_ASSERT(a_rspa_tag_range, rspa_valid_i |-> (32'(rspa_entry) < ENTRIES))

  `AGL_COVER(c_reissue, reissue_fire)
  `AGL_COVER(c_reissue_read, reissue_fire && (32'(tree_index) >= LINE_RECORDS))
  `AGL_COVER(c_crd_return, crd_return_fire)
  `AGL_COVER(c_limit, retry_event && limit_hit)
  `AGL_COVER(c_grant_waits_for_tree, (pending_q != '0) && any_retried && !winner_live)
  `AGL_COVER(c_two_grants_pending, pending_q > PENDING_WIDTH'(1))
  `AGL_COVER(c_age_hold, age_hold_q)
  `AGL_COVER(c_age_hold_edge, age_hold_edge_q && age_step)

  // The tag that leaves must map back to an entry that was retried
`ifndef SYNTHESIS
  logic [ENTRIES-1:0] retried_prev_q;

  always_ff @(posedge clk_i) begin
    retried_prev_q <= retried_q;
  end

  `AGL_ASSERT(a_reissue_tag_retried, reissue_valid_q |-> retried_prev_q[entry_of_tag(reissue_tag_q
                                     )])

  // Every age that the tree or the recent slots compare lies less than half
  // the range behind the youngest accepted age, so no two lie 2^15 apart
  localparam age_t HALF_RANGE = age_t'(1) << (AGE_WIDTH - 1);

  logic age_span_far;

  always_comb begin
    age_span_far = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (retried_q[entry] && (age_t'(accept_age_i - age_q[entry]) >= HALF_RANGE)) begin
        age_span_far = 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < TREE_LATENCY; slot++) begin
      if (recent_valid_q[slot] && (age_t'(accept_age_i - recent_age_q[slot]) >= HALF_RANGE)) begin
        age_span_far = 1'b1;
      end
    end
  end

  `AGL_ASSERT(a_retry_age_span, !age_span_far)
`endif

endmodule
