// ============================================================================
// agl_snoop_events.sv : tracker fail, B completion and error outputs
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_events
  import agl_pkg::*;
  import agl_fabric_pkg::*;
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

    // Record fields
    input bslot_t                        bslot_i    [LINE_RECORDS],
    input axi_id_t                       id_i       [LINE_RECORDS],
    input err_kinds_t                    err_pend_i [LINE_RECORDS],
    input logic       [LINE_RECORDS-1:0] err_any_i,
    input logic       [LINE_RECORDS-1:0] poison_i,
    input logic       [LINE_RECORDS-1:0] bdone_error_i,
    input logic       [ WR_TRACKERS-1:0] fail_pend_i,

    // Tracker failures
    input  logic                      retire_valid_i,
    input  wr_trk_t                   retire_trk_i,
    output logic    [WR_TRACKERS-1:0] fail_clear_o,
    output logic                      fail_valid_o,
    output wr_trk_t                   fail_o,

    // B completions
    input  logic                  comp_i,
    input  logic                  comp_error_i,
    input  logic   [REC_BITS-1:0] comp_rec_i,
    input  logic                  late_bdone_i,
    input  logic   [REC_BITS-1:0] late_bdone_rec_i,
    output logic                  bdone_valid_o,
    output bdone_t                bdone_o,

    // Error events
    output logic                      err_pick_o,
    output logic       [REC_BITS-1:0] err_rec_o,
    output err_kinds_t                err_kinds_o,
    input  line_addr_t                err_addr_i,
    output logic                      err_valid_o,
    output err_event_t                err_o
);

  typedef logic [TRK_BITS-1:0] trk_sel_t;
  typedef logic [WR_TRACKERS-1:0] trk_vec_t;

  // Reduced builds leave the upper index bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trk_sel_t trk_sel(wr_trk_t trk);
    return trk[TRK_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LINE_RECORDS-1:0] err_in_flight(logic valid, logic [REC_BITS-1:0] idx);
    logic [LINE_RECORDS-1:0] vec;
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

  trk_vec_t                      fail_req;
  trk_vec_t                      fail_gnt;
  trk_sel_t                      fail_idx;
  logic                          fail_pick;
  logic                          fail_valid_q;
  trk_sel_t                      fail_trk_q;
  logic       [LINE_RECORDS-1:0] err_req;
  logic                          err_pick;
  logic                          err_cand_q;
  logic       [    REC_BITS-1:0] err_rec_q;
  logic                          bdone_valid_q;
  bdone_t                        bdone_q;
  logic       [LINE_RECORDS-1:0] err_gnt;
  logic       [    REC_BITS-1:0] err_idx;
  err_kinds_t                    err_kinds;
  err_type_e                     err_kind;
  logic                          err_valid_q;
  err_event_t                    err_q;

  // ==========================================================================
  // Tracker failures
  // ==========================================================================

  assign fail_req = fail_pend_i & ~trk_onehot(retire_valid_i, trk_sel(retire_trk_i));

  agl_rr_arb #(
      .N(WR_TRACKERS)
  ) u_fail_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fail_req),
      .advance_i  (1'b1),
      .gnt_o      (fail_gnt),
      .gnt_idx_o  (fail_idx),
      .gnt_valid_o(fail_pick)
  );

  // The fail leaves from a register. A tracker that retires meanwhile may be
  // reused at once, so its fail is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_q <= 1'b0;
    end else begin
      fail_valid_q <= fail_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    fail_trk_q <= fail_idx;
  end

  assign fail_clear_o = fail_gnt;
  assign fail_valid_o = fail_valid_q && !(retire_valid_i && (trk_sel(retire_trk_i) == fail_trk_q));
  assign fail_o       = wr_trk_t'(fail_trk_q);

  // ==========================================================================
  // B completions
  // ==========================================================================
  // COMP closes its B slot line. A timed-out commit closes it with an error,
  // and its late COMP is dropped. A completion from the follow-up pick goes
  // first, and a COMP in the same cycle waits in the pick instead.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bdone_valid_q <= 1'b0;
    end else begin
      bdone_valid_q <= comp_i || late_bdone_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (late_bdone_i) begin
      bdone_q.bslot <= bslot_i[late_bdone_rec_i];
      bdone_q.error <= bdone_error_i[late_bdone_rec_i] || poison_i[late_bdone_rec_i];
    end else if (comp_i) begin
      bdone_q.bslot <= bslot_i[comp_rec_i];
      bdone_q.error <= comp_error_i || poison_i[comp_rec_i];
    end
  end

  assign bdone_valid_o = bdone_valid_q;
  assign bdone_o       = bdone_q;

  // ==========================================================================
  // Error events
  // ==========================================================================
  // The pick is registered, and its kinds are read and cleared one cycle
  // later. Only an error event clears its record's pending kinds, so the
  // registered pick stays valid, and it is masked while in flight.

  assign err_req       = err_any_i & ~err_in_flight(err_cand_q, err_rec_q);

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_err_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (err_req),
      .advance_i  (1'b1),
      .gnt_o      (err_gnt),
      .gnt_idx_o  (err_idx),
      .gnt_valid_o(err_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_cand_q <= 1'b0;
    end else begin
      err_cand_q <= err_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    err_rec_q <= err_idx;
  end

  assign err_pick_o = err_cand_q;

  always_comb begin
    err_kinds = '0;
    err_kind  = ERR_TYPE_FABRIC;
    for (int k = ERR_KINDS - 1; k >= 0; k--) begin
      if (err_pend_i[err_rec_q][k]) begin
        err_kinds = err_kinds_t'(1) << k;
        err_kind  = err_type_e'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_cand_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_cand_q) begin
      err_q.kind <= err_kind;
      err_q.id   <= id_i[err_rec_q];
      err_q.tag  <= tag_of_rec(rec_idx_t'(err_rec_q));
      err_q.addr <= err_addr_i;
    end
  end

  assign err_rec_o   = err_rec_q;
  assign err_kinds_o = err_kinds;
  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  logic unused_signals;
  assign unused_signals = ^{err_gnt};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_err_pending, err_cand_q |-> (err_pend_i[err_rec_q] != '0))

endmodule
