// ============================================================================
// agl_snoop_decide_fv.sv : formal harness for the snoop answer bound
// ============================================================================

module agl_snoop_decide_fv
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter int unsigned SLOTS        = RX_CREDITS,
    parameter int unsigned HEAD_TURN    = 8,
    parameter int unsigned HOME_CREDITS = 16,
    parameter int unsigned PORT_BOUND   = 16,
    parameter int unsigned RETIRE_WAIT  = 12,
    parameter int unsigned COVER_AGE    = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // Home
    input logic snp_send_i,
    input logic watch_i,
    input logic rsps_free_i,
    input logic dato_credit_i,

    // Ordering engine
    input logic [              1:0] decide_kind_i,
    input logic                     busy_stage_i,
    input logic                     head_turn_i,
    input logic                     turn_select_i,
    input logic [$clog2(SLOTS)-1:0] join_trk_i,
    input logic [$clog2(SLOTS)-1:0] select_trk_i,
    input logic                     retire_failed_i
);

  localparam int unsigned TRACKERS = SLOTS;
  localparam int unsigned TRK_BITS = $clog2(TRACKERS);
  localparam int unsigned AGE_BITS = $clog2(PORT_BOUND + 2);
  localparam int unsigned TURN_BITS = $clog2(HEAD_TURN + 1);
  localparam int unsigned HOME_BITS = $clog2(HOME_CREDITS + 1);
  localparam int unsigned SNP_BITS = $clog2(RX_CREDITS + 1);

  localparam logic [1:0] KIND_ANSWER = 2'd0;
  localparam logic [1:0] KIND_FORCE = 2'd1;
  localparam logic [1:0] KIND_JOIN = 2'd2;
  localparam logic [1:0] KIND_SELECTED = 2'd3;

  typedef logic [TRK_BITS-1:0] trk_sel_t;
  typedef logic [AGE_BITS-1:0] age_t;

  typedef enum logic [2:0] {
    PH_IDLE = 3'd0,
    PH_POOL = 3'd1,
    PH_S2   = 3'd2,
    PH_S3   = 3'd3,
    PH_RET  = 3'd4
  } phase_e;

  // ==========================================================================
  // Reset
  // ==========================================================================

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
  // Fabric engine
  // ==========================================================================
  // The real engine holds the SNP input and snoop stage registers, the SNP
  // credit return and the RSP.S credit counter and output register. Lanes
  // that play no part in snoops are tied off.

  logic         watch;
  logic         watched_q;
  snp_msg_t     port_snp;
  logic         port_snp_crd;
  logic         port_rsps_valid;
  snp_rsp_msg_t port_rsps;

  logic         unit_snp_valid;
  snp_msg_t     unit_snp;
  logic         unit_rsp_valid;
  logic         unit_rsp_ready;
  snp_rsp_msg_t unit_rsp;

  assign watch          = snp_send_i && watch_i && !watched_q;
  assign port_snp.stag  = snp_tag_t'(watch);
  assign port_snp.addr  = '0;

  /* verilator lint_off PINCONNECTEMPTY */
  agl_fab_engine #(
      .LINE_RECORDS(4),
      .RD_TRACKERS (4)
  ) u_fab (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .node_id_i        ('0),
      .retry_limit_i    ('0),
      .fab_link_active_o(),
      .fab_link_active_i(1'b1),
      .fab_reqw_valid_o (),
      .fab_reqw_o       (),
      .fab_reqw_crd_i   (1'b0),
      .fab_reqr_valid_o (),
      .fab_reqr_o       (),
      .fab_reqr_crd_i   (1'b0),
      .fab_snp_valid_i  (snp_send_i),
      .fab_snp_i        (port_snp),
      .fab_snp_crd_o    (port_snp_crd),
      .fab_rsps_valid_o (port_rsps_valid),
      .fab_rsps_o       (port_rsps),
      .fab_rsps_crd_i   (rsps_free_i),
      .fab_rspa_valid_i (1'b0),
      .fab_rspa_i       ('0),
      .fab_rspa_crd_o   (),
      .fab_rspc_valid_i (1'b0),
      .fab_rspc_i       ('0),
      .fab_rspc_crd_o   (),
      .fab_dato_valid_o (),
      .fab_dato_o       (),
      .fab_dato_crd_i   (1'b0),
      .fab_dati_valid_i (1'b0),
      .fab_dati_i       ('0),
      .fab_dati_crd_o   (),
      .wreq_valid_i     (1'b0),
      .wreq_ready_o     (),
      .wreq_i           ('0),
      .rreq_valid_i     (1'b0),
      .rreq_ready_o     (),
      .rreq_i           ('0),
      .snp_rsp_valid_i  (unit_rsp_valid),
      .snp_rsp_ready_o  (unit_rsp_ready),
      .snp_rsp_i        (unit_rsp),
      .dato_credit_o    (),
      .dato_reserve_i   (1'b0),
      .dato_valid_i     (1'b0),
      .dato_i           ('0),
      .accept_age_i     ('0),
      .wr_age_phase_i   ('0),
      .rd_age_phase_i   ('0),
      .snp_valid_o      (unit_snp_valid),
      .snp_o            (unit_snp),
      .rspa_valid_o     (),
      .rspa_o           (),
      .rspc_valid_o     (),
      .rspc_o           (),
      .dati_valid_o     (),
      .dati_o           (),
      .reissue_valid_o  (),
      .reissue_tag_o    (),
      .limit_valid_o    (),
      .limit_tag_o      (),
      .age_hold_o       (),
      .age_hold_edge_o  (),
      .link_up_o        (),
      .idle_o           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Home
  // ==========================================================================
  // The home sends a snoop only against a SNP credit and returns an RSP.S
  // credit only for a place it has, from HOME_CREDITS places. Both may
  // otherwise act or wait in any cycle, so a lack of RSP.S credits of any
  // length and any refill pattern is covered. The DAT.O credit seen by the
  // ordering engine (dato_credit_i) is free in every cycle.

  logic [SNP_BITS-1:0]  snp_held_q;
  logic [HOME_BITS-1:0] rsps_given_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snp_held_q   <= '0;
      rsps_given_q <= '0;
    end else begin
      snp_held_q   <= snp_held_q + SNP_BITS'(port_snp_crd) - SNP_BITS'(snp_send_i);
      rsps_given_q <= rsps_given_q + HOME_BITS'(rsps_free_i) - HOME_BITS'(port_rsps_valid);
    end
  end

  always_comb begin
    if (!init_q) begin
      if (snp_send_i) begin
        assume (snp_held_q != '0);
      end
      if (rsps_free_i) begin
        assume (rsps_given_q < HOME_BITS'(HOME_CREDITS));
      end
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================
  // The snoop unit is not instantiated. As in its RTL, a snoop is assumed to
  // take the lookup port in the cycle it reaches the unit and its decision
  // two cycles later.

  logic     look_valid_q;
  snp_tag_t look_tag_q;
  logic     decide_valid_q;
  snp_tag_t decide_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      look_valid_q   <= 1'b0;
      decide_valid_q <= 1'b0;
    end else begin
      look_valid_q   <= unit_snp_valid;
      decide_valid_q <= look_valid_q;
    end
    look_tag_q   <= unit_snp.stag;
    decide_tag_q <= look_tag_q;
  end

  // ==========================================================================
  // Ordering engine
  // ==========================================================================
  // The ordering engine is not instantiated. Its behaviour towards parked
  // snoops is assumed as below. The pool rule is checked on the real engine
  // by the forced task of the ordering proofs, at four trackers only, and
  // the other points are not proved.
  //
  // Each tracker that a decision parks goes through these phases, and its
  // retire reaches the decision stage in PH_RET, one cycle after the
  // ordering engine reports it.
  //   forced:   PH_POOL from the next cycle
  //   PH_POOL:  in every cycle with a DAT.O credit the tracker of the oldest
  //             decision in the pool is selected, and none without a credit.
  //             The head may take a cycle with a credit instead, once
  //             HEAD_TURN selects in decision order have gone since its last
  //             turn, and it may then select any tracker of the pool or none,
  //             because the head can itself be forced.
  //   selected: PH_S2, PH_S3, PH_RET
  //
  // A busy owner either joins a tracker already on its way, or is a line
  // that the head or relaxed pick selected one or two cycles before the
  // decision. Head and relaxed commits never delay a forced one except by a
  // head turn, so they appear only as busy owners. A new owner takes the
  // number of its ring slot as its tracker, which is free because a slot
  // empties only after the retire of its tracker. Ring slots are filled in
  // decision order, so the oldest decision in the pool is the pool tracker
  // nearest the ring head.
  //
  // No owner is merging at its decision. A home never sends a snoop before
  // its grant, and GRANT_DATA ends its merge in the third cycle after
  // arrival, before the decision in the fourth.

  trk_sel_t                decide_count_q;
  trk_sel_t                decide_trk;
  phase_e                  phase_q    [TRACKERS];
  phase_e                  phase_d    [TRACKERS];
  logic   [  TRACKERS-1:0] in_pool;
  logic   [  TRACKERS-1:0] in_s2;
  logic   [  TRACKERS-1:0] in_s3;
  logic   [  TRACKERS-1:0] in_ret;
  trk_sel_t                pool_first;
  logic                    select_first;
  logic                    select_other;
  logic                    select_valid;
  trk_sel_t                select_trk;
  logic                    turn;
  logic   [ TURN_BITS-1:0] turn_count_q;
  logic                    park_force;
  logic                    park_join;
  logic                    park_selected;
  logic                    retire_valid;
  trk_sel_t                retire_trk;

  assign turn = (HEAD_TURN != 0) && head_turn_i && dato_credit_i &&
                (turn_count_q == TURN_BITS'(HEAD_TURN));
  assign select_first  = dato_credit_i && (in_pool != '0) && !turn;
  assign select_other  = turn && turn_select_i && (in_pool != '0);
  assign select_valid  = select_first || select_other;
  assign select_trk    = select_first ? pool_first : select_trk_i;
  assign park_force    = decide_valid_q && (decide_kind_i == KIND_FORCE);
  assign park_join     = decide_valid_q && (decide_kind_i == KIND_JOIN);
  assign park_selected = decide_valid_q && (decide_kind_i == KIND_SELECTED);
  assign decide_trk    = park_join ? join_trk_i : decide_count_q;

  // Oldest decision in the pool, searched from the ring head
  always_comb begin
    pool_first = '0;
    for (int k = TRACKERS - 1; k >= 0; k--) begin
      if (in_pool[trk_sel_t'(u_decide.send_idx + trk_sel_t'(k))]) begin
        pool_first = trk_sel_t'(u_decide.send_idx + trk_sel_t'(k));
      end
    end
  end

  always_comb begin
    retire_valid = 1'b0;
    retire_trk   = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      in_pool[t] = (phase_q[t] == PH_POOL);
      in_s2[t]   = (phase_q[t] == PH_S2);
      in_s3[t]   = (phase_q[t] == PH_S3);
      in_ret[t]  = (phase_q[t] == PH_RET);
      if (in_ret[t]) begin
        retire_valid = 1'b1;
        retire_trk   = trk_sel_t'(t);
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      phase_d[t] = phase_q[t];
      unique case (phase_q[t])
        PH_POOL: begin
          if (select_valid && (select_trk == trk_sel_t'(t))) begin
            phase_d[t] = PH_S2;
          end
        end
        PH_S2:   phase_d[t] = PH_S3;
        PH_S3:   phase_d[t] = PH_RET;
        PH_RET:  phase_d[t] = PH_IDLE;
        default: phase_d[t] = phase_q[t];
      endcase
    end
    if (park_force) begin
      phase_d[decide_trk] = PH_POOL;
    end
    if (park_selected) begin
      phase_d[decide_trk] = busy_stage_i ? PH_RET : PH_S3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      decide_count_q <= '0;
      turn_count_q   <= '0;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        phase_q[t] <= PH_IDLE;
      end
    end else begin
      if (decide_valid_q) begin
        decide_count_q <= decide_count_q + 1'b1;
      end
      if (turn) begin
        turn_count_q <= '0;
      end else if (select_first && (turn_count_q != TURN_BITS'(HEAD_TURN))) begin
        turn_count_q <= turn_count_q + 1'b1;
      end
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        phase_q[t] <= phase_d[t];
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      if (select_other) begin
        assume (in_pool[select_trk_i]);
      end
      if (park_join) begin
        assume ((phase_q[join_trk_i] != PH_IDLE) && (phase_q[join_trk_i] != PH_RET));
      end
      if (park_selected) begin
        if (busy_stage_i) begin
          assume (in_s3 == '0);
        end else begin
          assume (in_s2 == '0);
        end
      end
    end
  end

  // ==========================================================================
  // Decision stage under proof
  // ==========================================================================

  logic force_valid;
  logic drop_valid;
  logic requeue;
  logic replace;
  logic retire_absorb;

  agl_snoop_decide #(
      .SLOTS(SLOTS)
  ) u_decide (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .decide_valid_i       (decide_valid_q),
      .decide_stag_i        (decide_tag_q),
      .decide_trk_i         (wr_trk_t'(decide_trk)),
      .owner_granted_i      (decide_kind_i != KIND_ANSWER),
      .owner_retired_i      (1'b0),
      .owner_retire_failed_i(1'b0),
      .owner_cancel_queued_i(1'b0),
      .query_eligible_i     (decide_kind_i == KIND_FORCE),
      .query_busy_i         (decide_kind_i[1]),
      .force_o              (force_valid),
      .drop_o               (drop_valid),
      .requeue_o            (requeue),
      .replace_o            (replace),
      .retire_valid_i       (retire_valid),
      .retire_trk_i         (wr_trk_t'(retire_trk)),
      .retire_failed_i      (retire_failed_i),
      .retire_absorb_o      (retire_absorb),
      .rsp_valid_o          (unit_rsp_valid),
      .rsp_ready_i          (unit_rsp_ready),
      .rsp_o                (unit_rsp)
  );

  // ==========================================================================
  // Watched snoop
  // ==========================================================================
  // One snoop at a time, chosen freely, carries tag 1 and every other snoop
  // tag 0. No unit on the path branches on the tag, so the bound proven for
  // the watched snoop holds for every snoop. Its life counts as clean while
  // both RSP.S and DAT.O have a credit at the bridge in every cycle since
  // its arrival. Its retire wait, if parked, is judged while DAT.O has had
  // a credit in every cycle after its decision (dato_kept_q).

  logic credits_ok;
  logic clean_q;
  logic dato_kept_q;
  logic watched_parked;
  age_t port_age_q;

  assign credits_ok = u_fab.rsps_avail && dato_credit_i;

  always_comb begin
    watched_parked = 1'b0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      watched_parked = watched_parked ||
                       ((u_decide.slot_state_q[k] == 2'd1) && u_decide.slot_stag_q[k][0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dato_kept_q <= 1'b0;
    end else if (decide_valid_q && decide_tag_q[0]) begin
      dato_kept_q <= 1'b1;
    end else begin
      dato_kept_q <= dato_kept_q && dato_credit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q  <= 1'b0;
      clean_q    <= 1'b0;
      port_age_q <= '0;
    end else begin
      if (watched_q) begin
        clean_q <= clean_q && credits_ok;
        if (port_age_q != '1) begin
          port_age_q <= port_age_q + 1'b1;
        end
      end
      if (port_rsps_valid && port_rsps.stag[0]) begin
        watched_q <= 1'b0;
      end
      if (watch) begin
        watched_q  <= 1'b1;
        clean_q    <= credits_ok;
        port_age_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // SNP arrival to SNP_RSP at the ports within PORT_BOUND cycles
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (!(watched_q && clean_q) || (port_age_q < age_t'(PORT_BOUND)));
    end
  end

  // Decision to retire of a parked snoop within RETIRE_WAIT cycles. The
  // decision is three cycles after arrival, and the slot waits up to and
  // including the cycle in which the retire reaches it.
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (!(watched_parked && dato_kept_q) || (port_age_q <= age_t'(3 + RETIRE_WAIT)));
    end
  end

  // A new owner finds its tracker free
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && (park_force || park_selected)) begin
      assert (phase_q[decide_count_q] == PH_IDLE);
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // They describe every reachable state, so that the induction starts only
  // from such states. The induction depth covers the whole life of the
  // watched snoop, so no invariant speaks of its timing.

  localparam int unsigned PLACE_BITS = $clog2(SLOTS + 1);

  logic [         SLOTS-1:0] slot_used;
  logic [         SLOTS-1:0] slot_tagged;
  logic [PLACE_BITS-1:0]     slots_used;
  logic [PLACE_BITS-1:0]     slot_place [SLOTS];
  logic [               6:0] watched_at;
  int unsigned               in_bridge;

  always_comb begin
    slots_used = '0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      slot_used[k]  = (u_decide.slot_state_q[k] != 2'd0);
      slot_tagged[k] = u_decide.slot_stag_q[k][0];
      slots_used    = slots_used + PLACE_BITS'(slot_used[k]);
      slot_place[k] = PLACE_BITS'(trk_sel_t'(trk_sel_t'(k) - u_decide.send_idx));
    end

    in_bridge = 32'(u_fab.snp_in_valid_q) + 32'(u_fab.snp_valid_q) + 32'(look_valid_q) +
                32'(decide_valid_q) + 32'(slots_used) + 32'(u_decide.rsp_valid_q);

    watched_at[0] = u_fab.snp_in_valid_q && u_fab.snp_in_q.stag[0];
    watched_at[1] = u_fab.snp_valid_q && u_fab.snp_q.stag[0];
    watched_at[2] = look_valid_q && look_tag_q[0];
    watched_at[3] = decide_valid_q && decide_tag_q[0];
    watched_at[4] = 1'b0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      watched_at[4] = watched_at[4] || (slot_used[k] && u_decide.slot_stag_q[k][0]);
    end
    watched_at[5] = u_decide.rsp_valid_q && u_decide.rsp_q.stag[0];
    watched_at[6] = port_rsps_valid && port_rsps.stag[0];
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // SNP credits, held by the home, owed by the bridge or spent on a
      // snoop inside it
      assert (32'(snp_held_q) + 32'(u_fab.u_snp_rx_credit.crd_q) +
              32'(u_fab.u_snp_rx_credit.owed_q) + in_bridge == RX_CREDITS);

      // RSP.S credits given by the home
      assert (32'(rsps_given_q) == 32'(u_fab.u_rsps_tx_credit.crd_q) +
              32'(u_fab.u_rsps_tx_credit.count_q) + 32'(port_rsps_valid));
      assert (u_fab.u_rsps_tx_credit.avail_q == (u_fab.u_rsps_tx_credit.count_q != '0));

      // Ring of slots in decision order from its head
      assert (u_decide.alloc_idx == decide_count_q);
      assert (trk_sel_t'(u_decide.alloc_idx - u_decide.send_idx) == trk_sel_t'(slots_used));
      for (int unsigned k = 0; k < SLOTS; k++) begin
        assert (u_decide.slot_state_q[k] != 2'd3);
        assert (slot_used[k] == (slot_place[k] < slots_used));
      end

      // Trackers and the slots that wait for them
      assert ($countones(in_s2) <= 1);
      assert ($countones(in_s3) <= 1);
      assert ($countones(in_ret) <= 1);
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        assert (phase_q[t] <= PH_RET);
        if (phase_q[t] != PH_IDLE) begin
          assert (u_decide.slot_state_q[t] == 2'd1);
          assert (u_decide.slot_trk_q[t] == wr_trk_t'(t));
        end
      end
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (u_decide.slot_state_q[k] == 2'd1) begin
          assert (u_decide.slot_trk_q[k] < wr_trk_t'(TRACKERS));
          assert (phase_q[trk_sel_t'(u_decide.slot_trk_q[k])] != PH_IDLE);

          // a busy owner joins a tracker of an older snoop
          if (u_decide.slot_trk_q[k] != wr_trk_t'(k)) begin
            assert (slot_place[trk_sel_t'(u_decide.slot_trk_q[k])] < slot_place[k]);
          end
        end
      end
      assert (turn_count_q <= TURN_BITS'(HEAD_TURN));

      // The watched snoop is in exactly one place
      assert (watched_q == (watched_at != '0));
      assert ($countones(watched_at) <= 1);
      assert ($countones(slot_used & slot_tagged) <= 1);
      assert (!watched_at[0] || (port_age_q == age_t'(0)));
      assert (!watched_at[1] || (port_age_q == age_t'(1)));
      assert (!watched_at[2] || (port_age_q == age_t'(2)));
      assert (!watched_at[3] || (port_age_q == age_t'(3)));
      assert (!watched_at[4] || (port_age_q >= age_t'(4)));
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic                rsps_had_q;
  logic                lack_seen_q;
  logic                lack_before_q;
  logic [SNP_BITS-1:0] ahead_q;
  logic                answered;

  assign answered = watched_q && clean_q && port_rsps_valid && port_rsps.stag[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsps_had_q    <= 1'b0;
      lack_seen_q   <= 1'b0;
      lack_before_q <= 1'b0;
      ahead_q       <= '0;
    end else begin
      rsps_had_q  <= rsps_had_q || u_fab.rsps_avail;
      lack_seen_q <= lack_seen_q || (rsps_had_q && !u_fab.rsps_avail);
      if (watch) begin
        lack_before_q <= lack_seen_q;
        ahead_q       <= SNP_BITS'(in_bridge);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (answered && lack_before_q && (ahead_q == SNP_BITS'(RX_CREDITS - 1)));
      cover (answered && (port_age_q >= age_t'(COVER_AGE)));
      cover (turn && (in_pool != '0) && dato_credit_i && decide_valid_q);
    end
  end

  logic unused_signals;
  assign unused_signals = ^{drop_valid, requeue, replace, retire_absorb, port_rsps.status,
                            port_rsps.src, port_rsps.stag};

endmodule
