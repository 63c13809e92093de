// ============================================================================
// agl_snoop_request.sv : grant request queue and grant delivery
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_request
  import agl_pkg::*;
  import agl_snoop_pkg::*;
#(
    parameter  int unsigned LINE_RECORDS = 256,
    localparam int unsigned REC_BITS     = $clog2(LINE_RECORDS),
    localparam int unsigned COUNT_BITS   = $clog2(LINE_RECORDS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Record fields
    input rec_state_e                    state_i   [LINE_RECORDS],
    input wr_trk_t                       trk_i     [LINE_RECORDS],
    input age_t                          age_i     [LINE_RECORDS],
    input logic       [LINE_RECORDS-1:0] full_i,
    input logic       [LINE_RECORDS-1:0] credited_i,
    input logic       [LINE_RECORDS-1:0] merging_i,
    input logic       [LINE_RECORDS-1:0] pend_i,
    input logic       [LINE_RECORDS-1:0] gpend_i,

    // Records held back this cycle
    input logic [LINE_RECORDS-1:0] request_hold_i,
    input logic                    retire_now_i,
    input logic [    REC_BITS-1:0] retire_now_rec_i,
    input wr_trk_t                 retire_now_trk_i,
    input logic                    retire_valid_i,
    input logic [    REC_BITS-1:0] retire_rec_i,
    input wr_trk_t                 retire_trk_i,
    input logic                    grant_hold_i,
    input logic [    REC_BITS-1:0] grant_hold_rec_i,

    // Credited reissues in bind order
    input logic                reissue_i,
    input logic [REC_BITS-1:0] reissue_rec_i,

    // Request queue
    output logic       [LINE_RECORDS-1:0] request_sent_o,
    output logic       [LINE_RECORDS-1:0] request_pick_o,
    output logic                          cancel_sent_o,
    input  line_addr_t                    request_addr_i,

    output logic  wreq_valid_o,
    input  logic  wreq_ready_i,
    output wreq_t wreq_o,

    // Grant arrivals and the snoop decision
    input  logic                rspa_grant_i,
    input  logic [REC_BITS-1:0] rspa_rec_i,
    input  logic                gdata_grant_i,
    input  logic [REC_BITS-1:0] gdata_rec_i,
    input  logic                snoop_valid_i,
    input  logic [REC_BITS-1:0] snoop_rec_i,
    input  logic                snoop_grant_i,
    output logic                snoop_gdata_o,

    // Grant delivery
    output logic       [LINE_RECORDS-1:0] grant_sent_o,
    output logic                          grant_valid_o,
    output trk_grant_t                    grant_o
);

  typedef logic [REC_BITS-1:0] rec_sel_t;
  typedef logic [LINE_RECORDS-1:0] rec_vec_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  function automatic rec_vec_t rec_onehot(logic valid, rec_sel_t idx);
    rec_vec_t vec;
    vec      = '0;
    vec[idx] = valid;
    return vec;
  endfunction

  rec_vec_t                   wreq_req;
  logic                       cand_valid_q;
  logic                       cand_credited_q;
  rec_vec_t                   cand_vec_q;
  rec_sel_t                   cand_idx_q;
  logic                       cand_live;
  logic                       cand_ok;
  logic                       cand_take;
  logic                       cand_next;
  logic                       credit_empty;
  logic                       credit_full;
  logic                       credit_pop;
  rec_sel_t                   credit_rec;
  count_t                     credit_count;
  rec_vec_t                   wreq_gnt;
  rec_sel_t                   wreq_idx;
  logic                       wreq_pick;
  logic                       wreq_load;
  logic                       wreq_fire;
  logic                       wreq_valid_q;
  wreq_t                      wreq_q;
  rec_vec_t                   cancel_vec;
  logic       [AGE_WIDTH-1:0] pick_age;
  logic                       pick_cancel;
  logic                       pick_full;
  logic                       pick_credited;

  logic                       gdata_valid_q;
  rec_sel_t                   gdata_rec_q;
  logic                       rspa_valid_q;
  rec_sel_t                   rspa_rec_q;
  logic                       backlog_valid_q;
  rec_sel_t                   backlog_rec_q;
  rec_vec_t                   backlog_req;
  rec_vec_t                   backlog_gnt;
  rec_sel_t                   backlog_idx;
  logic                       backlog_pick;
  logic                       gdata_ready;
  logic                       rspa_ready;
  logic                       backlog_ready;
  logic                       send_valid;
  rec_sel_t                   send_rec;
  trk_grant_t                 send_grant;

  // ==========================================================================
  // Request queue
  // ==========================================================================
  // Pending requests are picked one cycle ahead into a candidate register.
  // The candidate loads the output register only if its record still waits
  // and is not held back in that cycle, so the record table sees the send
  // from a register. A record that retires or meets a snoop decision is
  // held back. The hold is checked only on the candidate, which keeps it off
  // the pick.
  //
  // Credited reissues leave in the order the fabric engine bound their
  // credit grants, because each holds a home resource reserved for it. They
  // wait in a FIFO of record indices and take the candidate ahead of any
  // fresh request. A held credited candidate stays in place until it is
  // sent, while a held fresh candidate is replaced by the next round-robin
  // pick.

  agl_fifo #(
      .WIDTH(REC_BITS),
      .DEPTH(LINE_RECORDS)
  ) u_credit_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (reissue_i),
      .data_i (reissue_rec_i),
      .full_o (credit_full),
      .pop_i  (credit_pop),
      .data_o (credit_rec),
      .empty_o(credit_empty),
      .count_o(credit_count)
  );

  assign cand_live  = cand_valid_q && |(cand_vec_q & pend_i);
  assign cand_ok    = cand_live && !(|(cand_vec_q & request_hold_i));
  assign wreq_load  = !wreq_valid_q || wreq_ready_i;
  assign wreq_fire  = wreq_valid_q && wreq_ready_i;
  assign cand_take  = cand_ok && wreq_load;
  assign cand_next  = cand_credited_q ? cand_take : (!cand_ok || wreq_load);
  assign credit_pop = cand_next && !credit_empty;

  // Fresh requests only, round robin
  assign wreq_req = pend_i & ~credited_i & ~(cand_vec_q & {LINE_RECORDS{cand_valid_q}});

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_wreq_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wreq_req),
      .advance_i  (cand_next && credit_empty),
      .gnt_o      (wreq_gnt),
      .gnt_idx_o  (wreq_idx),
      .gnt_valid_o(wreq_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q    <= 1'b0;
      cand_credited_q <= 1'b0;
      cand_vec_q      <= '0;
    end else if (cand_next) begin
      cand_valid_q    <= wreq_pick || !credit_empty;
      cand_credited_q <= !credit_empty;
      cand_vec_q      <= credit_empty ? wreq_gnt : rec_onehot(1'b1, credit_rec);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_next) begin
      cand_idx_q <= credit_empty ? wreq_idx : credit_rec;
    end
  end

  // Candidate fields
  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      cancel_vec[r] = (state_i[r] == REC_CANCEL_QUEUED);
    end
  end

  for (genvar b = 0; b < AGE_WIDTH; b++) begin : g_pick_age
    rec_vec_t column;

    always_comb begin
      for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
        column[r] = age_i[r][b];
      end
    end

    assign pick_age[b] = |(column & cand_vec_q);
  end

  assign pick_cancel   = |(cancel_vec & cand_vec_q);
  assign pick_full     = |(full_i & cand_vec_q);
  assign pick_credited = |(credited_i & cand_vec_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wreq_valid_q <= 1'b0;
    end else if (wreq_load) begin
      wreq_valid_q <= cand_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_take) begin
      if (pick_cancel) begin
        wreq_q.kind <= WREQ_CANCEL;
      end else if (pick_full) begin
        wreq_q.kind <= WREQ_GRANT_FULL;
      end else begin
        wreq_q.kind <= WREQ_GRANT_PART;
      end
      wreq_q.rec      <= rec_idx_t'(cand_idx_q);
      wreq_q.addr     <= request_addr_i;
      wreq_q.age      <= pick_age;
      wreq_q.credited <= pick_credited;
    end
  end

  assign request_pick_o = cand_vec_q;
  // Same as the candidate vector gated by cand_take, but kept per record so
  // that no reduction lies between the hold vector and the record table
  assign request_sent_o = cand_vec_q & pend_i & ~request_hold_i &
      {LINE_RECORDS{cand_valid_q && wreq_load}};
  assign cancel_sent_o = wreq_fire && (wreq_q.kind == WREQ_CANCEL);
  assign wreq_valid_o = wreq_valid_q;
  assign wreq_o = wreq_q;

  // ==========================================================================
  // Grant delivery
  // ==========================================================================
  // One grant reaches the ordering engine per cycle on the grant port, always
  // from a register. GRANT_DATA goes first, in the cycle after it arrived,
  // because its merge done follows one cycle later and must never reach the
  // ordering engine ahead of the grant. A GRANT that lost the port joins the
  // backlog, which is picked round robin one cycle ahead.
  //
  // A GRANT still waiting when a snoop decision meets its record travels
  // with the snoop query instead, so the ordering engine judges the query
  // with the grant in hand even while GRANT_DATA holds the port. The port
  // skips that record in the decision cycle to avoid a second delivery.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gdata_valid_q   <= 1'b0;
      rspa_valid_q    <= 1'b0;
      backlog_valid_q <= 1'b0;
    end else begin
      gdata_valid_q <= gdata_grant_i;
      rspa_valid_q  <= rspa_grant_i;
      if (!backlog_ready || (send_rec == backlog_rec_q)) begin
        backlog_valid_q <= backlog_pick;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    gdata_rec_q <= gdata_rec_i;
    rspa_rec_q  <= rspa_rec_i;
    if (!backlog_ready || (send_rec == backlog_rec_q)) begin
      backlog_rec_q <= backlog_idx;
    end
  end

  // A grant is sent only while it is still waiting. The retire port and its
  // registered copy both block it, because the record state clears the
  // waiting grant only two cycles after the tracker retired. A grant that a
  // snoop dropped last cycle is blocked as well.
  //
  // A retire blocks only when the record still links the retiring tracker.
  // A failed line's record ends before its tracker retires and can be taken
  // by a newer line, and that line's GRANT_DATA must not lose the port,
  // because its merge runs regardless.
  function automatic logic blocked(rec_sel_t rec);
    return (retire_now_i && (retire_now_rec_i == rec) && (retire_now_trk_i == trk_i[rec])) ||
        (retire_valid_i && (retire_rec_i == rec) && (retire_trk_i == trk_i[rec])) ||
        (grant_hold_i && (grant_hold_rec_i == rec));
  endfunction

  function automatic logic snooped(rec_sel_t rec);
    return snoop_valid_i && (snoop_rec_i == rec);
  endfunction

  assign gdata_ready = gdata_valid_q && gpend_i[gdata_rec_q] && !blocked(gdata_rec_q);
  assign rspa_ready = rspa_valid_q && gpend_i[rspa_rec_q] && !blocked(
      rspa_rec_q
  ) && !snooped(
      rspa_rec_q
  );
  assign backlog_ready = backlog_valid_q && gpend_i[backlog_rec_q] && !blocked(
      backlog_rec_q
  ) && !snooped(
      backlog_rec_q
  );

  // Each source reads its own tracker, and the priority select comes last
  always_comb begin
    send_valid = 1'b1;
    if (gdata_ready) begin
      send_rec   = gdata_rec_q;
      send_grant = '{trk: trk_i[gdata_rec_q], merging: merging_i[gdata_rec_q]};
    end else if (rspa_ready) begin
      send_rec   = rspa_rec_q;
      send_grant = '{trk: trk_i[rspa_rec_q], merging: merging_i[rspa_rec_q]};
    end else begin
      send_rec   = backlog_rec_q;
      send_grant = '{trk: trk_i[backlog_rec_q], merging: merging_i[backlog_rec_q]};
      send_valid = backlog_ready;
    end
  end

  // Grants that arrived last cycle and the current candidate are not picked
  assign backlog_req = gpend_i & ~rec_onehot(
      gdata_valid_q, gdata_rec_q
  ) & ~rec_onehot(
      rspa_valid_q, rspa_rec_q
  ) & ~rec_onehot(
      backlog_valid_q, backlog_rec_q
  );

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_backlog_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (backlog_req),
      .advance_i  (1'b1),
      .gnt_o      (backlog_gnt),
      .gnt_idx_o  (backlog_idx),
      .gnt_valid_o(backlog_pick)
  );

  assign snoop_gdata_o = gdata_ready && snooped(gdata_rec_q);
  assign grant_sent_o = rec_onehot(
      gdata_ready, gdata_rec_q
  ) | rec_onehot(
      !gdata_ready && rspa_ready, rspa_rec_q
  ) | rec_onehot(
      !gdata_ready && !rspa_ready && backlog_ready, backlog_rec_q
  ) | rec_onehot(
      snoop_grant_i, snoop_rec_i
  );

  assign grant_valid_o = send_valid;
  assign grant_o = send_grant;

  logic unused_signals;
  assign unused_signals = ^{backlog_gnt, credit_full};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_wreq, wreq_valid_o, wreq_ready_i, wreq_o)
  `AGL_ASSERT(a_request_sent, request_sent_o == (cand_vec_q & {LINE_RECORDS{cand_take}}))
  `AGL_ASSERT(a_candidate_onehot, $onehot0(cand_vec_q))

  // Credited queue
  `AGL_ASSERT(a_reissue_once, reissue_i |-> !credited_i[reissue_rec_i] && !pend_i[reissue_rec_i])
  `AGL_ASSERT(a_credited_waits, (cand_valid_q && cand_credited_q) |-> cand_live && pick_credited)
  `AGL_ASSERT(a_fresh_uncredited, (cand_valid_q && !cand_credited_q && cand_live) |-> !pick_credited)
  `AGL_ASSERT(a_credited_all_queued,
              $countones(pend_i & credited_i) == int'(credit_count) + int'(cand_valid_q && cand_credited_q))

  // Merge done follows GRANT_DATA by two cycles, so its grant is never late
  `AGL_ASSERT(
      a_gdata_in_time,
      gdata_valid_q |-> (send_valid && (send_rec == gdata_rec_q)) || !gpend_i[gdata_rec_q] || blocked(
      gdata_rec_q))
  `AGL_ASSERT(a_merging_grant_in_time,
              (grant_valid_o && grant_o.merging) |-> (gdata_ready && (send_rec == gdata_rec_q)))
  `AGL_ASSERT(a_grant_waiting, grant_valid_o |-> gpend_i[send_rec])
  `AGL_ASSERT(a_snoop_grant_waiting, snoop_grant_i |-> (snoop_valid_i && gpend_i[snoop_rec_i]))
  `AGL_ASSERT(a_snoop_grant_once,
              snoop_grant_i |-> !(send_valid && (send_rec == snoop_rec_i)) && !snoop_gdata_o)

  // Credited requests leave REQ.W in the order their reissues were bound
`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT
  int unsigned bind_count_q;
  int unsigned leave_count_q;
  int unsigned bind_order_q  [LINE_RECORDS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_count_q  <= 0;
      leave_count_q <= 0;
    end else begin
      bind_count_q  <= bind_count_q + 32'(reissue_i);
      leave_count_q <= leave_count_q + 32'(wreq_fire && wreq_q.credited);
    end
  end

  always_ff @(posedge clk_i) begin
    if (reissue_i) begin
      bind_order_q[reissue_rec_i] <= bind_count_q;
    end
  end

  `AGL_ASSERT(a_credited_bind_order,
              (wreq_fire && wreq_q.credited) |-> (bind_order_q[rec_sel_t'(wreq_q.rec)] == leave_count_q))
  `AGL_COVER(c_credited_behind_credited, cand_take && cand_credited_q && !credit_empty)
  `AGL_COVER(c_credited_held, cand_valid_q && cand_credited_q && cand_live && !cand_ok)
`endif
`endif

endmodule
