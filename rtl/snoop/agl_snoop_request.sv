// ============================================================================
// agl_snoop_request.sv : grant request queue and grant delivery
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_request
  import agl_pkg::*;
  import agl_snoop_pkg::*;
#(
    parameter  int unsigned LINE_RECORDS = 256,
    localparam int unsigned REC_BITS     = $clog2(LINE_RECORDS)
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
    input logic [LINE_RECORDS-1:0] hold_i,

    // Request queue
    output logic                      request_load_o,
    output logic                      request_pick_o,
    output logic       [REC_BITS-1:0] request_rec_o,
    output logic                      cancel_sent_o,
    input  line_addr_t                request_addr_i,

    output logic  wreq_valid_o,
    input  logic  wreq_ready_i,
    output wreq_t wreq_o,

    // Grant delivery
    output logic                      grant_pick_o,
    output logic       [REC_BITS-1:0] grant_rec_o,
    output logic                      grant_valid_o,
    output trk_grant_t                grant_o
);

  typedef logic [LINE_RECORDS-1:0] rec_vec_t;

  rec_vec_t                wreq_req;
  rec_vec_t                wreq_gnt;
  logic     [REC_BITS-1:0] wreq_idx;
  logic                    wreq_pick;
  logic                    wreq_load;
  logic                    wreq_fire;
  logic                    wreq_valid_q;
  wreq_t                   wreq_q;

  rec_vec_t                grant_req;
  rec_vec_t                grant_gnt;
  logic     [REC_BITS-1:0] grant_idx;
  logic                    grant_pick;

  // ==========================================================================
  // Request queue
  // ==========================================================================
  // Pending requests are picked round robin into one output register. A
  // record that retires or meets a snoop decision this cycle is held back.

  assign wreq_req  = pend_i & ~hold_i;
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
      if (state_i[wreq_idx] == REC_CANCEL_QUEUED) begin
        wreq_q.kind <= WREQ_CANCEL;
      end else if (full_i[wreq_idx]) begin
        wreq_q.kind <= WREQ_GRANT_FULL;
      end else begin
        wreq_q.kind <= WREQ_GRANT_PART;
      end
      wreq_q.rec      <= rec_idx_t'(wreq_idx);
      wreq_q.addr     <= request_addr_i;
      wreq_q.age      <= age_i[wreq_idx];
      wreq_q.credited <= credited_i[wreq_idx];
    end
  end

  assign request_load_o = wreq_load;
  assign request_pick_o = wreq_pick;
  assign request_rec_o  = wreq_idx;
  assign cancel_sent_o  = wreq_fire && (wreq_q.kind == WREQ_CANCEL);
  assign wreq_valid_o   = wreq_valid_q;
  assign wreq_o         = wreq_q;

  // ==========================================================================
  // Grant delivery
  // ==========================================================================
  // GRANT and GRANT_DATA can land in one cycle, so grants reach the ordering
  // engine one per cycle through this pick. A grant still waiting here is
  // cancelled by a snoop without involving the ordering engine.

  assign grant_req      = gpend_i & ~hold_i;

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

  assign grant_pick_o    = grant_pick;
  assign grant_rec_o     = grant_idx;
  assign grant_valid_o   = grant_pick;
  assign grant_o.trk     = trk_i[grant_idx];
  assign grant_o.merging = merging_i[grant_idx];

  logic unused_signals;
  assign unused_signals = ^{wreq_gnt, grant_gnt};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_wreq, wreq_valid_o, wreq_ready_i, wreq_o)

endmodule
