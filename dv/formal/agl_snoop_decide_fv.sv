// ============================================================================
// agl_snoop_decide_fv.sv : formal harness for the snoop answer bound
// ============================================================================

module agl_snoop_decide_fv
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter int unsigned SLOTS        = 4,
    parameter int unsigned TRACKERS     = 4,
    parameter int unsigned RETIRE_WAIT  = 4,
    parameter int unsigned ANSWER_BOUND = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        decide_valid_i,
    input logic [   $clog2(SLOTS)-1:0] decide_tag_i,
    input logic [$clog2(TRACKERS)-1:0] decide_trk_i,
    input logic                        owner_granted_i,
    input logic                        owner_retired_i,
    input logic                        owner_retire_failed_i,
    input logic                        owner_cancel_queued_i,
    input logic                        query_eligible_i,
    input logic                        query_busy_i,
    input logic                        retire_valid_i,
    input logic [$clog2(TRACKERS)-1:0] retire_trk_i,
    input logic                        retire_failed_i
);

  localparam int unsigned TAG_BITS = $clog2(SLOTS);
  localparam int unsigned TRK_BITS = $clog2(TRACKERS);
  localparam int unsigned WAIT_BITS = $clog2(RETIRE_WAIT + 1);
  localparam int unsigned AGE_BITS = $clog2(ANSWER_BOUND + 2);

  typedef logic [TAG_BITS-1:0] tag_sel_t;
  typedef logic [TRK_BITS-1:0] trk_sel_t;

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
  logic         park;

  agl_snoop_decide #(
      .SLOTS(SLOTS)
  ) u_decide (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .decide_valid_i       (decide_valid_i),
      .decide_stag_i        (snp_tag_t'(decide_tag_i)),
      .decide_trk_i         (wr_trk_t'(decide_trk_i)),
      .owner_granted_i      (owner_granted_i),
      .owner_retired_i      (owner_retired_i),
      .owner_retire_failed_i(owner_retire_failed_i),
      .owner_cancel_queued_i(owner_cancel_queued_i),
      .query_eligible_i     (query_eligible_i),
      .query_busy_i         (query_busy_i),
      .force_o              (force_valid),
      .drop_o               (drop_valid),
      .requeue_o            (requeue),
      .replace_o            (replace),
      .retire_valid_i       (retire_valid_i),
      .retire_trk_i         (wr_trk_t'(retire_trk_i)),
      .retire_failed_i      (retire_failed_i),
      .retire_absorb_o      (retire_absorb),
      .rsp_valid_o          (rsp_valid),
      .rsp_ready_i          (1'b1),
      .rsp_o                (rsp)
  );

  // A decision parks when the owner holds its grant and is busy or forced
  assign park = decide_valid_i && !owner_retired_i && owner_granted_i &&
      (query_busy_i || query_eligible_i);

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
  // Shadow of open snoops and owed retires
  // ==========================================================================

  tag_sel_t                 rsp_tag;
  logic     [    SLOTS-1:0] open_q;
  logic     [ AGE_BITS-1:0] age_q     [   SLOTS];
  logic     [ TRACKERS-1:0] owed_q;
  logic     [WAIT_BITS-1:0] owed_age_q[TRACKERS];

  assign rsp_tag = rsp.stag[TAG_BITS-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
      owed_q <= '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        age_q[s] <= '0;
      end
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        owed_age_q[t] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (open_q[s] && (age_q[s] != '1)) begin
          age_q[s] <= age_q[s] + 1'b1;
        end
      end
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (owed_q[t] && (owed_age_q[t] != '1)) begin
          owed_age_q[t] <= owed_age_q[t] + 1'b1;
        end
      end
      if (rsp_valid) begin
        open_q[rsp_tag] <= 1'b0;
      end
      if (decide_valid_i) begin
        open_q[decide_tag_i] <= 1'b1;
        age_q[decide_tag_i]  <= '0;
      end
      if (retire_valid_i) begin
        owed_q[retire_trk_i] <= 1'b0;
      end
      if (park) begin
        owed_q[decide_trk_i]     <= 1'b1;
        owed_age_q[decide_trk_i] <= '0;
      end
    end
  end

  // ==========================================================================
  // Environment assumptions
  // ==========================================================================
  // The snoop unit admits no more snoops than there are slots, and each open
  // snoop has its own tag. A parked owner's tracker is not reported retired
  // in the decision cycle, because that case is decided as retired, and no
  // two open snoops wait for one tracker. The ordering engine retires a
  // forced or busy tracker within RETIRE_WAIT cycles of the decision, as
  // seen here through the snoop unit's retire register. RSP.S always has a
  // credit.

  always_comb begin
    if (!init_q) begin
      if (decide_valid_i) begin
        assume (!open_q[decide_tag_i]);
        assume (!(query_eligible_i && query_busy_i));
      end
      if (park) begin
        assume (!owed_q[decide_trk_i]);
        assume (!(retire_valid_i && (retire_trk_i == decide_trk_i)));
      end
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (owed_q[t]) begin
          assume (owed_age_q[t] < WAIT_BITS'(RETIRE_WAIT));
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Every decided snoop is answered within ANSWER_BOUND cycles
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        assert (!open_q[s] || (age_q[s] < AGE_BITS'(ANSWER_BOUND)));
      end
      assert (!rsp_valid || open_q[rsp_tag]);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (force_valid);
      cover (rsp_valid && (rsp.status == SNP_RSP_CANCELLED) && retire_absorb);
      cover (open_q[SLOTS-1] && (age_q[SLOTS-1] == AGE_BITS'(ANSWER_BOUND - 1)));
    end
  end

  logic unused_signals;
  assign unused_signals = ^{drop_valid, requeue, replace, rsp.src};

endmodule
