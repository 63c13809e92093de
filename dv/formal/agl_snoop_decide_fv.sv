// ============================================================================
// agl_snoop_decide_fv.sv : formal harness for the snoop answer bound
// ============================================================================

module agl_snoop_decide_fv
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter int unsigned SLOTS        = 12,
    parameter int unsigned TRACKERS     = 16,
    parameter int unsigned FIFO_DEPTH   = 8,
    parameter int unsigned RETIRE_WAIT  = 8,
    parameter int unsigned PORT_BOUND   = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic snp_valid_i,
    input logic watch_i,
    input logic park_i,
    input logic busy_i,
    input logic retire_failed_i
);

  localparam int unsigned TRK_BITS = $clog2(TRACKERS);
  localparam int unsigned AGE_BITS = $clog2(PORT_BOUND + 2);
  localparam int unsigned COUNT_BITS = $clog2(FIFO_DEPTH + 1);

  typedef logic [TRK_BITS-1:0] trk_sel_t;
  typedef logic [AGE_BITS-1:0] age_t;

  // ==========================================================================
  // Watched snoop and trackers
  // ==========================================================================
  // The decision stage stores tags and trackers and never branches on their
  // values. One snoop at a time, chosen freely, is watched and carries tag 1,
  // and every other snoop carries tag 0, so the bound proven for the watched
  // snoop holds for every snoop. Every parked owner takes the next tracker,
  // which is never still owed, because no more than RETIRE_WAIT owners wait
  // for their retire at once (checked below).

  logic     watched_q;
  logic     watch;
  trk_sel_t decide_trk;
  logic     park;

  assign watch = snp_valid_i && watch_i && !watched_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      decide_trk <= '0;
    end else begin
      decide_trk <= decide_trk + trk_sel_t'(park);
    end
  end

  // ==========================================================================
  // SNP input path
  // ==========================================================================
  // As in the fabric engine, an arriving snoop is registered and pushed into
  // an 8-entry FIFO, which the snoop unit pops. Snoops may arrive in any
  // cycle, without the credits that limit a legal home, so every legal home
  // is covered.

  logic                  snp_in_valid_q;
  logic                  snp_in_tag_q;
  logic                  fifo_full;
  logic                  fifo_empty;
  logic [COUNT_BITS-1:0] fifo_count;
  logic                  fifo_tag;
  logic                  admit;
  logic                  admit_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snp_in_valid_q <= 1'b0;
    end else begin
      snp_in_valid_q <= snp_valid_i;
    end
    snp_in_tag_q <= watch;
  end

  agl_fifo #(
      .WIDTH(1),
      .DEPTH(FIFO_DEPTH)
  ) u_snp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (snp_in_valid_q),
      .data_i (snp_in_tag_q),
      .full_o (fifo_full),
      .pop_i  (admit),
      .data_o (fifo_tag),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  assign admit = !fifo_empty && admit_ready;

  // ==========================================================================
  // Lookup
  // ==========================================================================
  // A snoop reaches the decision two cycles after it is admitted.

  logic look_valid_q;
  logic look_tag_q;
  logic decide_valid_q;
  logic decide_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      look_valid_q   <= 1'b0;
      decide_valid_q <= 1'b0;
    end else begin
      look_valid_q   <= admit;
      decide_valid_q <= look_valid_q;
    end
    look_tag_q   <= fifo_tag;
    decide_tag_q <= look_tag_q;
  end

  // ==========================================================================
  // Ordering engine
  // ==========================================================================
  // A decision either parks its owner, forced or busy, or answers at once.
  // The stage times every answer at once alike, whatever the owner's state,
  // so one free input makes the choice. A parked owner retires, as seen
  // through the snoop unit's retire register, exactly RETIRE_WAIT cycles
  // after its decision. That is the latest the engine allows while DAT.O has
  // a credit, four cycles for a forced commit and four more for one that
  // waits for its merge. A later retire never makes an answer or an
  // admission earlier, because answers leave in order and the admission
  // count falls only when an answer is loaded, so the latest retire is the
  // worst case.

  logic     [RETIRE_WAIT-1:0] due_q;
  trk_sel_t                   due_trk_q[RETIRE_WAIT];
  logic                       retire_valid;
  trk_sel_t                   retire_trk;

  assign park = decide_valid_q && park_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[RETIRE_WAIT-2:0], park};
    end
    due_trk_q[0] <= decide_trk;
    for (int unsigned k = 1; k < RETIRE_WAIT; k++) begin
      due_trk_q[k] <= due_trk_q[k-1];
    end
  end

  assign retire_valid = due_q[RETIRE_WAIT-1];
  assign retire_trk   = due_trk_q[RETIRE_WAIT-1];

  // ==========================================================================
  // Decision stage under proof
  // ==========================================================================

  logic         force_valid;
  logic         drop_valid;
  logic         requeue;
  logic         replace;
  logic         retire_absorb;
  logic         rsp_valid;
  snp_rsp_msg_t rsp;

  agl_snoop_decide #(
      .SLOTS      (SLOTS),
      .RETIRE_WAIT(RETIRE_WAIT)
  ) u_decide (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .admit_i              (admit),
      .admit_ready_o        (admit_ready),
      .decide_valid_i       (decide_valid_q),
      .decide_stag_i        (snp_tag_t'(decide_tag_q)),
      .decide_trk_i         (wr_trk_t'(decide_trk)),
      .owner_granted_i      (park_i),
      .owner_retired_i      (1'b0),
      .owner_retire_failed_i(1'b0),
      .owner_cancel_queued_i(1'b0),
      .query_eligible_i     (park_i && !busy_i),
      .query_busy_i         (park_i && busy_i),
      .force_o              (force_valid),
      .drop_o               (drop_valid),
      .requeue_o            (requeue),
      .replace_o            (replace),
      .retire_valid_i       (retire_valid),
      .retire_trk_i         (wr_trk_t'(retire_trk)),
      .retire_failed_i      (retire_failed_i),
      .retire_absorb_o      (retire_absorb),
      .rsp_valid_o          (rsp_valid),
      .rsp_ready_i          (1'b1),
      .rsp_o                (rsp)
  );

  // RSP.S output register of the fabric engine, which always has a credit
  logic port_rsp_valid_q;
  logic port_rsp_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_rsp_valid_q <= 1'b0;
    end else begin
      port_rsp_valid_q <= rsp_valid;
    end
    port_rsp_tag_q <= rsp.stag[0];
  end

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
  // Shadow of the watched snoop and the slots
  // ==========================================================================
  // Each slot's age counts from its allocation, and the FIFO shadow holds
  // what was pushed in the last cycle.

  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned SLOT_COUNT_BITS = $clog2(SLOTS + 1);

  typedef logic [SLOT_BITS-1:0] slot_sel_t;

  age_t                       port_age_q;
  age_t                       slot_age_q [SLOTS];
  logic                       pushed_q;
  logic                       pushed_tag_q;
  logic                       allocate;
  logic                       watched_in_slot;
  logic [SLOT_COUNT_BITS-1:0] slots_used;
  logic [          SLOTS-1:0] slot_used;
  logic [SLOT_COUNT_BITS-1:0] slot_place [SLOTS];
  logic [SLOT_COUNT_BITS-1:0] ring_used;

  assign allocate = u_decide.park || u_decide.answer_now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q  <= 1'b0;
      port_age_q <= '0;
      pushed_q   <= 1'b0;
      for (int unsigned k = 0; k < SLOTS; k++) begin
        slot_age_q[k] <= '0;
      end
    end else begin
      pushed_q <= snp_in_valid_q;
      if (watched_q && (port_age_q != '1)) begin
        port_age_q <= port_age_q + 1'b1;
      end
      if (port_rsp_valid_q && port_rsp_tag_q) begin
        watched_q <= 1'b0;
      end
      if (watch) begin
        watched_q  <= 1'b1;
        port_age_q <= '0;
      end
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (slot_age_q[k] != '1) begin
          slot_age_q[k] <= slot_age_q[k] + 1'b1;
        end
      end
      if (allocate) begin
        slot_age_q[u_decide.alloc_idx] <= '0;
      end
    end
    pushed_tag_q <= snp_in_tag_q;
  end

  // Ring places, counted from the head
  always_comb begin
    slots_used = '0;
    watched_in_slot = 1'b0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      slot_used[k] = (u_decide.slot_state_q[k] != 2'd0);
      slots_used = slots_used + SLOT_COUNT_BITS'(slot_used[k]);
      watched_in_slot = watched_in_slot || (slot_used[k] && u_decide.slot_stag_q[k][0]);
      slot_place[k] = (slot_sel_t'(k) >= u_decide.send_idx) ?
          SLOT_COUNT_BITS'(k) - SLOT_COUNT_BITS'(u_decide.send_idx) :
          SLOT_COUNT_BITS'(k) + SLOT_COUNT_BITS'(SLOTS) - SLOT_COUNT_BITS'(u_decide.send_idx);
    end
    ring_used = (u_decide.alloc_idx >= u_decide.send_idx) ?
        SLOT_COUNT_BITS'(u_decide.alloc_idx) - SLOT_COUNT_BITS'(u_decide.send_idx) :
        SLOT_COUNT_BITS'(u_decide.alloc_idx) + SLOT_COUNT_BITS'(SLOTS) -
        SLOT_COUNT_BITS'(u_decide.send_idx);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The first group is the claim. The rest are invariants that make the
  // claim provable by induction.

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // SNP arrival to SNP_RSP at the ports within PORT_BOUND cycles
      assert (!watched_q || (port_age_q < age_t'(PORT_BOUND)));

      // Admission never waits, so no snoop waits in the FIFO behind another
      // and the FIFO never fills
      assert (admit_ready);
      assert (fifo_count <= COUNT_BITS'(1));

      // FIFO contents
      assert (fifo_count == COUNT_BITS'(pushed_q));
      assert (u_snp_fifo.wr_ptr_q == (u_snp_fifo.rd_ptr_q + 3'(fifo_count)));
      assert (!pushed_q || (fifo_tag == pushed_tag_q));

      // Admitted snoops are in lookup or in a slot, and the slots in use
      // form the ring from its head, oldest first
      assert (SLOT_COUNT_BITS'(u_decide.admit_count_q) == SLOT_COUNT_BITS'(look_valid_q) +
              SLOT_COUNT_BITS'(decide_valid_q) + slots_used);
      assert (SLOT_COUNT_BITS'(u_decide.alloc_idx) < SLOT_COUNT_BITS'(SLOTS));
      assert (SLOT_COUNT_BITS'(u_decide.send_idx) < SLOT_COUNT_BITS'(SLOTS));
      assert (ring_used == slots_used);
      for (int unsigned k = 0; k < SLOTS; k++) begin
        assert (u_decide.slot_state_q[k] != 2'd3);
        assert (slot_used[k] == (slot_place[k] < ring_used));
        assert (!slot_used[k] || (slot_age_q[k] <= age_t'(RETIRE_WAIT + 1)));
        for (int unsigned m = 0; m < SLOTS; m++) begin
          assert (!(slot_used[k] && slot_used[m] && (slot_place[k] < slot_place[m])) ||
                  (slot_age_q[k] > slot_age_q[m]));
        end
      end

      // A parked slot waits for the retire due at its age, with its own
      // tracker, and a retire always finds its slot
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (u_decide.slot_state_q[k] == 2'd1) begin
          assert (slot_age_q[k] < age_t'(RETIRE_WAIT));
          assert (due_q[slot_age_q[k]]);
          assert (u_decide.slot_trk_q[k] == wr_trk_t'(due_trk_q[slot_age_q[k]]));
        end
      end
      for (int unsigned d = 0; d < RETIRE_WAIT; d++) begin
        logic found;
        found = 1'b0;
        for (int unsigned k = 0; k < SLOTS; k++) begin
          found = found || ((u_decide.slot_state_q[k] == 2'd1) &&
                            (slot_age_q[k] == age_t'(d)));
        end
        assert (!due_q[d] || found);
        assert (!due_q[d] || ((trk_sel_t'(decide_trk - due_trk_q[d]) >= trk_sel_t'(1)) &&
                              (trk_sel_t'(decide_trk - due_trk_q[d]) <= trk_sel_t'(d + 1))));
        for (int unsigned e = d + 1; e < RETIRE_WAIT; e++) begin
          assert (!(due_q[d] && due_q[e]) ||
                  ((trk_sel_t'(due_trk_q[d] - due_trk_q[e]) >= trk_sel_t'(1)) &&
                   (trk_sel_t'(due_trk_q[d] - due_trk_q[e]) <= trk_sel_t'(e - d))));
        end
      end

      // The watched snoop is in exactly one place, and its age follows from
      // that place
      assert (watched_q == ((snp_in_valid_q && snp_in_tag_q) || (pushed_q && pushed_tag_q) ||
                            (look_valid_q && look_tag_q) || (decide_valid_q && decide_tag_q) ||
                            watched_in_slot || (u_decide.rsp_valid_q && u_decide.rsp_q.stag[0]) ||
                            (port_rsp_valid_q && port_rsp_tag_q)));
      assert ($countones({snp_in_valid_q && snp_in_tag_q, pushed_q && pushed_tag_q,
                          look_valid_q && look_tag_q, decide_valid_q && decide_tag_q,
                          watched_in_slot, u_decide.rsp_valid_q && u_decide.rsp_q.stag[0],
                          port_rsp_valid_q && port_rsp_tag_q}) <= 1);
      assert (!(snp_in_valid_q && snp_in_tag_q) || (port_age_q == age_t'(0)));
      assert (!(pushed_q && pushed_tag_q) || (port_age_q == age_t'(1)));
      assert (!(look_valid_q && look_tag_q) || (port_age_q == age_t'(2)));
      assert (!(decide_valid_q && decide_tag_q) || (port_age_q == age_t'(3)));
      for (int unsigned k = 0; k < SLOTS; k++) begin
        snp_tag_t tag;
        tag = u_decide.slot_stag_q[k];
        assert (!(slot_used[k] && tag[0]) || (port_age_q == slot_age_q[k] + age_t'(4)));
        assert (!slot_used[k] || (tag[$bits(tag)-1:1] == '0));
      end
      assert (!(u_decide.rsp_valid_q && u_decide.rsp_q.stag[0]) ||
              (port_age_q <= age_t'(RETIRE_WAIT + 6)));
      assert (!(port_rsp_valid_q && port_rsp_tag_q) || (port_age_q <= age_t'(RETIRE_WAIT + 7)));
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (force_valid);
      cover (rsp_valid && (rsp.status == SNP_RSP_CANCELLED) && retire_absorb);
      cover (port_rsp_valid_q && port_rsp_tag_q && (port_age_q == age_t'(RETIRE_WAIT + 6)));
      cover (SLOT_COUNT_BITS'(u_decide.admit_count_q) == SLOT_COUNT_BITS'(RETIRE_WAIT + 3));
    end
  end

  logic unused_signals;
  assign unused_signals = ^{drop_valid, requeue, replace, rsp.src, rsp.stag, fifo_full};

endmodule
