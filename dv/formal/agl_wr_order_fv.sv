// ============================================================================
// agl_wr_order_fv.sv : formal harness for the write ordering engine
// ============================================================================

module agl_wr_order_fv
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter int unsigned WR_TRACKERS   = 4,
    parameter int unsigned HEAD_BOUND    = 7,
    parameter int unsigned HEAD_GO_BOUND = WR_TRACKERS + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        trk_pop_i,
    input logic        line_valid_i,
    input wr_line_t    line_i,
    input logic        grant_valid_i,
    input trk_grant_t  grant_i,
    input logic        merge_done_valid_i,
    input merge_done_t merge_done_i,
    input logic        fail_valid_i,
    input wr_trk_t     fail_trk_i,
    input logic        snp_query_valid_i,
    input wr_trk_t     snp_query_trk_i,
    input logic        snp_query_grant_i,
    input logic        snp_force_i,
    input logic        snp_drop_i,
    input logic        dato_credit_i,
    input line_data_t  wbuf_rdata_i,
    input line_mask_t  wmask_rdata_i,
    input seq_t        strict_seq_i,
    input logic        contain_clear_i
);

  localparam int unsigned IDX_WIDTH = $clog2(WR_TRACKERS);
  localparam int unsigned COUNT_WIDTH = $clog2(HEAD_BOUND + 1) + 1;
  localparam int unsigned GO_WIDTH = $clog2(HEAD_GO_BOUND + 1) + 1;
  localparam int unsigned HEAD_TURN = (RX_CREDITS < WR_TRACKERS / 2) ? RX_CREDITS :
                                      WR_TRACKERS / 2;
  localparam int unsigned TURN_WIDTH = $clog2(HEAD_TURN + 1);

  typedef logic [IDX_WIDTH-1:0] idx_t;

  typedef enum logic [1:0] {
    SH_FREE    = 2'd0,
    SH_FILL    = 2'd1,
    SH_ENTERED = 2'd2
  } shadow_state_e;

  // ==========================================================================
  // Engine under proof
  // ==========================================================================

  logic       trk_avail;
  wr_trk_t    trk_idx;
  logic       query_eligible;
  logic       query_busy;
  logic       retire_valid;
  wr_retire_t retire;
  logic       bdone_valid;
  bdone_t     bdone;
  logic       dato_reserve;
  logic       dato_valid;
  dato_msg_t  dato;
  logic       wbuf_re;
  wr_trk_t    wbuf_raddr;
  logic       wmask_re;
  wr_trk_t    wmask_raddr;
  seq_t       commit_seq;
  contain_t   contain;
  logic       idle;

  agl_wr_order #(
      .WR_TRACKERS(WR_TRACKERS),
      .MERGE_EN   (1'b1),
      .RELAXED_EN (1'b1)
  ) u_order (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .trk_avail_o         (trk_avail),
      .trk_idx_o           (trk_idx),
      .trk_pop_i           (trk_pop_i),
      .line_valid_i        (line_valid_i),
      .line_i              (line_i),
      .grant_valid_i       (grant_valid_i),
      .grant_i             (grant_i),
      .merge_done_valid_i  (merge_done_valid_i),
      .merge_done_i        (merge_done_i),
      .fail_valid_i        (fail_valid_i),
      .fail_trk_i          (fail_trk_i),
      .snp_query_valid_i   (snp_query_valid_i),
      .snp_query_trk_i     (snp_query_trk_i),
      .snp_query_grant_i   (snp_query_grant_i),
      .snp_query_eligible_o(query_eligible),
      .snp_query_busy_o    (query_busy),
      .snp_force_i         (snp_force_i),
      .snp_drop_i          (snp_drop_i),
      .retire_valid_o      (retire_valid),
      .retire_o            (retire),
      .bdone_valid_o       (bdone_valid),
      .bdone_o             (bdone),
      .dato_credit_i       (dato_credit_i),
      .dato_reserve_o      (dato_reserve),
      .dato_valid_o        (dato_valid),
      .dato_o              (dato),
      .wbuf_re_o           (wbuf_re),
      .wbuf_raddr_o        (wbuf_raddr),
      .wbuf_rdata_i        (wbuf_rdata_i),
      .wmask_re_o          (wmask_re),
      .wmask_raddr_o       (wmask_raddr),
      .wmask_rdata_i       (wmask_rdata_i),
      .strict_seq_i        (strict_seq_i),
      .contain_clear_i     (contain_clear_i),
      .commit_seq_o        (commit_seq),
      .contain_o           (contain),
      .idle_o              (idle)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is held in the first cycle and never again.

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ==========================================================================
  // Shadow of the line lifecycle
  // ==========================================================================
  // Kept from the inputs alone: allocation, line close, grant, merge,
  // failure and snoop decisions, and the retire events seen at the output.
  // A grant carried by a snoop query counts like a port grant, and a drop
  // in the same cycle cancels it.
  // Here merging means a merge done may still come. The merge engine
  // discards a dropped merge, so a done can meet a drop only in one cycle.
  // Held marks a line forced while its merge was in progress, and carried
  // a line whose last grant came with a snoop query.

  shadow_state_e                                    shadow_q   [WR_TRACKERS];
  logic          [WR_TRACKERS-1:0]                  strict_q;
  logic          [WR_TRACKERS-1:0]                  empty_q;
  logic          [WR_TRACKERS-1:0]                  granted_q;
  logic          [WR_TRACKERS-1:0]                  merging_q;
  logic          [WR_TRACKERS-1:0]                  abandoned_q;
  logic          [WR_TRACKERS-1:0]                  failed_q;
  logic          [WR_TRACKERS-1:0]                  forced_q;
  logic          [WR_TRACKERS-1:0]                  held_q;
  logic          [WR_TRACKERS-1:0]                  carried_q;
  logic          [WR_TRACKERS-1:0][WR_TRACKERS-1:0] older_q;

  idx_t                                             pop_idx;
  idx_t                                             line_idx;
  idx_t                                             grant_idx;
  idx_t                                             merge_idx;
  idx_t                                             fail_idx;
  idx_t                                             query_idx;
  idx_t                                             retire_idx;

  assign pop_idx    = trk_idx[IDX_WIDTH-1:0];
  assign line_idx   = line_i.trk[IDX_WIDTH-1:0];
  assign grant_idx  = grant_i.trk[IDX_WIDTH-1:0];
  assign merge_idx  = merge_done_i.trk[IDX_WIDTH-1:0];
  assign fail_idx   = fail_trk_i[IDX_WIDTH-1:0];
  assign query_idx  = snp_query_trk_i[IDX_WIDTH-1:0];
  assign retire_idx = retire.trk[IDX_WIDTH-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < WR_TRACKERS; t++) begin
        shadow_q[t] <= SH_FREE;
      end
      strict_q    <= '0;
      empty_q     <= '0;
      granted_q   <= '0;
      merging_q   <= '0;
      abandoned_q <= '0;
      failed_q    <= '0;
      forced_q    <= '0;
      older_q     <= '0;
      held_q      <= '0;
      carried_q   <= '0;
    end else begin
      if (retire_valid) begin
        shadow_q[retire_idx]  <= SH_FREE;
        granted_q[retire_idx] <= 1'b0;
        merging_q[retire_idx] <= 1'b0;
        failed_q[retire_idx]  <= 1'b0;
        forced_q[retire_idx]  <= 1'b0;
        held_q[retire_idx]    <= 1'b0;
      end
      if (trk_pop_i) begin
        shadow_q[pop_idx] <= SH_FILL;
      end
      if (line_valid_i) begin
        shadow_q[line_idx]    <= SH_ENTERED;
        strict_q[line_idx]    <= line_i.strict;
        empty_q[line_idx]     <= (line_i.mask == '0) || line_i.rejected;
        granted_q[line_idx]   <= 1'b0;
        merging_q[line_idx]   <= 1'b0;
        abandoned_q[line_idx] <= 1'b0;
        failed_q[line_idx]    <= 1'b0;
        forced_q[line_idx]    <= 1'b0;
        held_q[line_idx]      <= 1'b0;
        carried_q[line_idx]   <= 1'b0;
        for (int unsigned j = 0; j < WR_TRACKERS; j++) begin
          older_q[line_idx][j] <= (shadow_q[j] == SH_ENTERED) && (idx_t'(j) != line_idx);
          older_q[j][line_idx] <= 1'b0;
        end
      end
      if (grant_valid_i) begin
        granted_q[grant_idx] <= 1'b1;
        merging_q[grant_idx] <= grant_i.merging;
        carried_q[grant_idx] <= 1'b0;
      end
      if (snp_query_valid_i && snp_query_grant_i) begin
        granted_q[query_idx] <= 1'b1;
        merging_q[query_idx] <= 1'b0;
        carried_q[query_idx] <= 1'b1;
      end
      if (merge_done_valid_i) begin
        merging_q[merge_idx] <= 1'b0;
      end
      if (fail_valid_i) begin
        failed_q[fail_idx] <= 1'b1;
      end
      if (snp_query_valid_i && snp_drop_i) begin
        granted_q[query_idx] <= 1'b0;
        merging_q[query_idx] <= 1'b0;
        if (merging_q[query_idx] || (grant_valid_i && (grant_idx == query_idx) && grant_i.merging)) begin
          abandoned_q[query_idx] <= 1'b1;
        end
      end
      if (snp_query_valid_i && snp_force_i) begin
        forced_q[query_idx] <= 1'b1;
        held_q[query_idx] <= merging_q[query_idx] ||
            (grant_valid_i && (grant_idx == query_idx) && grant_i.merging);
      end
    end
  end

  // ==========================================================================
  // Interface assumptions
  // ==========================================================================
  // These restate what the front end, the snoop unit and the merge engine
  // promise. Every other input (credit, data, sequence numbers, masks,
  // containment clear) is left free.

  logic [WR_TRACKERS-1:0] entered;

  always_comb begin
    for (int unsigned t = 0; t < WR_TRACKERS; t++) begin
      entered[t] = (shadow_q[t] == SH_ENTERED);
    end
  end

  always_comb begin
    if (!init_q) begin
      // front end
      if (trk_pop_i) begin
        assume (trk_avail);
      end
      if (line_valid_i) begin
        assume (line_i.trk < WR_TRACKERS);
        assume (shadow_q[line_idx] == SH_FILL);
      end

      // grants and merges
      if (grant_valid_i) begin
        assume (grant_i.trk < WR_TRACKERS);
        assume (entered[grant_idx] && !granted_q[grant_idx] && !merging_q[grant_idx]);
        assume (!empty_q[grant_idx] && !failed_q[grant_idx]);
      end
      if (merge_done_valid_i) begin
        assume (merge_done_i.trk < WR_TRACKERS);
        assume (merging_q[merge_idx]);
      end
      if (fail_valid_i) begin
        assume (fail_trk_i < WR_TRACKERS);
        assume (entered[fail_idx] && !granted_q[fail_idx] && !empty_q[fail_idx]);
        assume (!failed_q[fail_idx]);
        assume (!(grant_valid_i && (grant_idx == fail_idx)));
      end

      // snoop decisions: force when eligible, drop when neither
      // eligible nor busy, and at most one snoop per tracker outstanding
      if (snp_query_valid_i) begin
        assume (snp_query_trk_i < WR_TRACKERS);
        assume (entered[query_idx] && !forced_q[query_idx]);
        assume (granted_q[query_idx] || (grant_valid_i && (grant_idx == query_idx)) ||
                snp_query_grant_i);
        assume (snp_force_i == query_eligible);
        assume (snp_drop_i == (!query_eligible && !query_busy));
      end else begin
        assume (!snp_force_i && !snp_drop_i);
      end

      // A grant rides on a query only while the snoop unit still holds a
      // dataless GRANT for the tracker, so it meets the rules of a port
      // grant and never comes on the port in the same cycle.
      if (snp_query_grant_i) begin
        assume (snp_query_valid_i);
        assume (entered[query_idx] && !granted_q[query_idx] && !merging_q[query_idx]);
        assume (!empty_q[query_idx] && !failed_q[query_idx]);
        assume (!(grant_valid_i && (grant_idx == query_idx)));
        assume (!(fail_valid_i && (fail_idx == query_idx)));
      end
    end
  end

  // ==========================================================================
  // Reference head
  // ==========================================================================

  logic head_valid;
  idx_t head_idx;

  always_comb begin
    head_valid = 1'b0;
    head_idx   = '0;
    for (int unsigned t = 0; t < WR_TRACKERS; t++) begin
      if (entered[t] && ((older_q[t] & entered) == '0)) begin
        head_valid = 1'b1;
        head_idx   = idx_t'(t);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // exactly once: a retire finds its line entered and not yet retired
`ifndef ORDER_FV_PART
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && retire_valid) begin
      assert (retire.trk < WR_TRACKERS);
      assert (entered[retire_idx]);
    end
  end
`endif

  // a commit with data needs a live grant and a finished merge
`ifndef ORDER_FV_PART
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && retire_valid && !retire.no_traffic) begin
      assert (granted_q[retire_idx] && !merging_q[retire_idx] && !failed_q[retire_idx]);
      assert (dato_valid);
    end
  end
`endif

  // strict lines retire in allocation order, behind every older line
`ifndef ORDER_FV_PART
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && retire_valid && strict_q[retire_idx]) begin
      assert ((older_q[retire_idx] & entered) == '0);
    end
  end
`endif

  // a failed line retires failed, and only as the head
`ifndef ORDER_FV_PART
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && retire_valid && failed_q[retire_idx]) begin
      assert (retire.failed && retire.no_traffic);
      assert ((older_q[retire_idx] & entered) == '0);
    end
  end
`endif

  // A forced line retires through the forced select, also when its merge
  // was in progress at the decision. That it commits only after the merge
  // done is the commit property above.
`ifndef ORDER_FV_PART
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && retire_valid && forced_q[retire_idx]) begin
      assert (retire.forced);
    end
  end
`endif

  // DAT.O only against a reserved credit
  logic [2:0] reserved_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + {2'b00, dato_reserve} - {2'b00, dato_valid};
    end
  end

`ifndef ORDER_FV_PART
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (!dato_reserve || dato_credit_i);
      assert (!dato_valid || (reserved_q != '0));
      assert (reserved_q <= 3'd2);
    end
  end
`endif

  // bounded head commit: a head that is granted and merged, or holds no
  // grant and is failed or empty, retires within HEAD_BOUND cycles while
  // DAT.O has credit in every cycle. At four trackers the worst case is
  // three forced commits of younger relaxed lines, one cycle locked out by
  // a snoop on the head itself, then select and two pipeline stages, so 7
  // is the smallest bound that holds.
  logic                   head_ready;
  logic                   head_waiting;
  logic [COUNT_WIDTH-1:0] head_wait_q;

  assign head_ready = granted_q[head_idx] ? !merging_q[head_idx] :
                                            (failed_q[head_idx] || empty_q[head_idx]);
  assign head_waiting = head_valid && head_ready && dato_credit_i &&
                        !(retire_valid && (retire_idx == head_idx));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !head_waiting) begin
      head_wait_q <= '0;
    end else begin
      head_wait_q <= head_wait_q + 1'b1;
    end
  end

`ifndef ORDER_FV_PART
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (head_wait_q < COUNT_WIDTH'(HEAD_BOUND));
    end
  end
`endif

  // Strengthening invariants on the forced queue and the head turn, each
  // proved with the rest. Without them abc pdr did not settle the forced
  // retire and the head bound above within 44 minutes.
  logic [WR_TRACKERS-1:0] queue_named;
  logic                   queue_twice;
  logic                   queue_ready_wrong;
  logic                   head_in_pipe;

  always_comb begin
    queue_named       = '0;
    queue_twice       = 1'b0;
    queue_ready_wrong = 1'b0;
    for (int unsigned e = 0; e < u_order.FORCED_SLOTS; e++) begin
      if (u_order.slot_valid_q[e]) begin
        queue_twice = queue_twice || queue_named[u_order.slot_trk_q[e]];
        queue_named[u_order.slot_trk_q[e]] = 1'b1;
        queue_ready_wrong = queue_ready_wrong ||
                            (u_order.slot_ready_q[e] != u_order.forced_q[u_order.slot_trk_q[e]]);
      end
    end
  end

  assign head_in_pipe = (u_order.s2_valid_q && u_order.s2_onehot_q[head_idx]) ||
                        (u_order.s3_valid_q && (u_order.s3_trk_q == head_idx));

`ifndef ORDER_FV_PART
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (queue_named == (u_order.forced_q | u_order.pending_q));
      assert (!queue_twice);
      assert (!queue_ready_wrong);
      assert (u_order.head_lost_q <= u_order.HEAD_TURN);
      assert ((u_order.forced_first & (u_order.forced_first - 1'b1)) == '0);
      assert ((|u_order.forced_first) == u_order.forced_hit);
      assert ((u_order.forced_first & ~(u_order.slot_valid_q & u_order.slot_ready_q)) == '0);
      assert (!(head_valid && !head_in_pipe) ||
              (head_wait_q <= COUNT_WIDTH'(u_order.head_lost_q) + COUNT_WIDTH'(2)));
    end
  end
`endif

  // bounded head commit without a steady credit: the count runs while the
  // head is ready and either a DAT.O credit is free or the head needs none,
  // and holds in the other cycles. A head that needs no credit (failed, or
  // empty, and holding no grant) is thus bounded whatever DAT.O does, and a
  // head that carries data is bounded in free credits under any stream of
  // forced commits. The count also runs in the two stages after the select,
  // so HEAD_GO_BOUND is the head bound of the engine, WR_TRACKERS counted
  // cycles before the select, plus two.
  logic                head_needs_credit;
  logic                head_can_go;
  logic                head_retiring;
  logic                head_known_q;
  idx_t                head_idx_q;
  logic [GO_WIDTH-1:0] head_go_wait_q;

  assign head_needs_credit = granted_q[head_idx] && !failed_q[head_idx];
  assign head_can_go       = dato_credit_i || !head_needs_credit;
  assign head_retiring     = retire_valid && (retire_idx == head_idx);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_known_q   <= 1'b0;
      head_idx_q     <= '0;
      head_go_wait_q <= '0;
    end else begin
      head_known_q <= head_valid && head_ready && !head_retiring;
      head_idx_q   <= head_idx;
      if (!head_valid || !head_ready || head_retiring) begin
        head_go_wait_q <= '0;
      end else begin
        head_go_wait_q <= ((head_known_q && (head_idx_q == head_idx)) ? head_go_wait_q : '0) +
                          GO_WIDTH'(head_can_go);
      end
    end
  end

`ifdef ORDER_FV_HEAD_GO
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (head_go_wait_q < GO_WIDTH'(HEAD_GO_BOUND));
    end
  end
`endif

  // Forced select, judged at the retire two cycles later. In a cycle with a
  // DAT.O credit and a forced line whose merge has ended, the line of the
  // earliest force among them is selected, unless the head takes a turn. A
  // turn selects another line or none, and at least HEAD_TURN selects in
  // force order go between two turns. Without a credit no forced line is
  // selected. The snoop answer proof builds its model of the ordering engine
  // on this rule.
  logic [WR_TRACKERS-1:0]                  forced_ready;
  logic [WR_TRACKERS-1:0]                  forced_ready_q [2];
  logic [            1:0]                  forced_credit_q;
  logic [WR_TRACKERS-1:0]                  retire_onehot;
  logic [WR_TRACKERS-1:0]                  retire_onehot_q[2];
  logic [WR_TRACKERS-1:0][WR_TRACKERS-1:0] forced_before_q;
  logic [WR_TRACKERS-1:0]                  forced_pool;
  logic                                    forced_retire;
  logic                                    forced_in_order;
  logic                                    forced_turn;
  logic                                    forced_without_credit;
  logic [ TURN_WIDTH-1:0]                  forced_run_q;

  always_comb begin
    for (int unsigned t = 0; t < WR_TRACKERS; t++) begin
      forced_ready[t]  = entered[t] && forced_q[t] && !merging_q[t];
      retire_onehot[t] = retire_valid && (retire_idx == idx_t'(t));
    end
  end

  // Lines selected one and two cycles before the judged cycle retire in the
  // two cycles before the judged retire. A line in the pool cannot be forced
  // again before it retires, so the force order of the pool still holds at
  // the judged retire.
  assign forced_pool           = forced_ready_q[1] & ~retire_onehot_q[0] & ~retire_onehot_q[1];
  assign forced_retire         = (forced_pool & retire_onehot) != '0;
  assign forced_in_order       = forced_credit_q[1] && forced_retire &&
                                 ((forced_before_q[retire_idx] & forced_pool) == '0);
  assign forced_turn           = forced_credit_q[1] && (forced_pool != '0) && !forced_in_order;
  assign forced_without_credit = !forced_credit_q[1] && forced_retire;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      forced_ready_q[0]  <= '0;
      forced_ready_q[1]  <= '0;
      forced_credit_q    <= '0;
      retire_onehot_q[0] <= '0;
      retire_onehot_q[1] <= '0;
      forced_before_q    <= '0;
      forced_run_q       <= '0;
    end else begin
      forced_ready_q[0]  <= forced_ready;
      forced_ready_q[1]  <= forced_ready_q[0];
      forced_credit_q    <= {forced_credit_q[0], dato_credit_i};
      retire_onehot_q[0] <= retire_onehot;
      retire_onehot_q[1] <= retire_onehot_q[0];

      // force order: a new force comes after every live one
      if (snp_query_valid_i && snp_force_i) begin
        forced_before_q[query_idx] <= forced_q;
        for (int unsigned t = 0; t < WR_TRACKERS; t++) begin
          forced_before_q[t][query_idx] <= 1'b0;
        end
      end

      if (forced_turn) begin
        forced_run_q <= '0;
      end else if (forced_in_order && (forced_run_q != TURN_WIDTH'(HEAD_TURN))) begin
        forced_run_q <= forced_run_q + 1'b1;
      end
    end
  end

`ifdef ORDER_FV_FORCED
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (!forced_turn || (forced_run_q == TURN_WIDTH'(HEAD_TURN)));
      assert (!forced_without_credit);
    end
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // They show that the assumptions leave the interesting traffic reachable.

  logic commit_last_q;
  logic relaxed_pass;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_last_q <= 1'b0;
    end else begin
      commit_last_q <= retire_valid && !retire.no_traffic && strict_q[retire_idx];
    end
  end

  assign relaxed_pass = retire_valid && !strict_q[retire_idx] &&
                        ((older_q[retire_idx] & entered & strict_q) != '0);

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (commit_last_q && retire_valid && !retire.no_traffic && strict_q[retire_idx]);
      cover (retire_valid && retire.forced && !retire.no_traffic && strict_q[retire_idx]);
      cover (retire_valid && retire.forced && !strict_q[retire_idx]);
      cover (retire_valid && retire.failed && !failed_q[retire_idx]);
      cover (retire_valid && failed_q[retire_idx] && !strict_q[retire_idx]);
      cover (relaxed_pass);
      cover (snp_query_valid_i && query_busy);
      cover (snp_query_valid_i && snp_drop_i && strict_q[query_idx]);
      cover (head_wait_q == COUNT_WIDTH'(3));
      cover (retire_valid && failed_q[retire_idx] && abandoned_q[retire_idx]);
      cover (merge_done_valid_i && snp_query_valid_i && snp_drop_i && (merge_idx == query_idx));
      cover (snp_query_valid_i && snp_query_grant_i && snp_force_i && strict_q[query_idx]);
      cover (snp_query_valid_i && snp_query_grant_i && snp_drop_i);
      cover (retire_valid && retire.forced && !retire.no_traffic && carried_q[retire_idx]);
      cover (retire_valid && held_q[retire_idx] && strict_q[retire_idx]);
      cover (retire_valid && held_q[retire_idx] && !strict_q[retire_idx]);
    end
  end

endmodule
