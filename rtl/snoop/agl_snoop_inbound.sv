// ============================================================================
// agl_snoop_inbound.sv : fabric and retire event decode, timeout pick
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_inbound
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_snoop_pkg::*;
#(
    parameter  int unsigned LINE_RECORDS = 256,
    parameter  bit          MERGE_EN     = 1'b1,
    localparam int unsigned REC_BITS     = $clog2(LINE_RECORDS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Record fields
    input rec_state_e                    state_i [LINE_RECORDS],
    input wr_trk_t                       trk_i   [LINE_RECORDS],
    input logic       [LINE_RECORDS-1:0] linked_i,
    input logic       [LINE_RECORDS-1:0] fail_wait_i,
    input logic       [LINE_RECORDS-1:0] bdone_wait_i,

    // Fabric engine
    input logic      rspa_valid_i,
    input rspa_msg_t rspa_i,
    input logic      rspc_valid_i,
    input rspc_msg_t rspc_i,
    input logic      dati_valid_i,
    input dati_op_e  dati_op_i,
    input fab_tag_t  dati_tag_i,
    input logic      reissue_valid_i,
    input fab_tag_t  reissue_tag_i,
    input logic      limit_valid_i,
    input fab_tag_t  limit_tag_i,

    // Ordering engine and snoop decision
    input logic                      retire_now_i,
    input logic       [REC_BITS-1:0] retire_now_rec_i,
    input logic                      retire_valid_i,
    input wr_retire_t                retire_i,
    input logic                      retire_absorb_i,

    // RSP.A
    output logic [REC_BITS-1:0] rspa_rec_o,
    output logic                grant_o,
    output logic                late_grant_o,
    output logic                retry_o,
    output logic                error_o,
    output logic                late_close_o,

    // DAT.I grant data
    output logic    [REC_BITS-1:0] dati_rec_o,
    output logic                   gdata_o,
    output logic                   late_gdata_o,
    output wr_trk_t                gdata_trk_o,

    // RSP.C, retry limit and reissue
    output logic [REC_BITS-1:0] rspc_rec_o,
    output logic                comp_o,
    output logic                comp_linked_o,
    output logic [REC_BITS-1:0] limit_rec_o,
    output logic                limit_o,
    output logic                limit_linked_o,
    output logic [REC_BITS-1:0] reissue_rec_o,
    output logic                reissue_o,

    // Retirement
    output logic [    REC_BITS-1:0] retire_rec_o,
    output logic                    retire_match_o,
    output logic                    retire_commit_o,
    output logic                    retire_end_o,
    output logic [LINE_RECORDS-1:0] retire_mask_o,

    // Timeout follow-up
    output logic                timeout_fire_o,
    output logic                bdone_fire_o,
    output logic [REC_BITS-1:0] timeout_rec_o
);

  typedef logic [REC_BITS-1:0] rec_sel_t;
  typedef logic [LINE_RECORDS-1:0] rec_vec_t;

  // Reduced builds leave the upper index bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rec_sel_t rec_sel(rec_idx_t idx);
    return idx[REC_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic rec_vec_t rec_onehot(logic valid, rec_sel_t idx);
    rec_vec_t vec;
    vec      = '0;
    vec[idx] = valid;
    return vec;
  endfunction

  rec_sel_t rspa_rec;
  logic     rspa_write;
  logic     rspa_expected;
  logic     grant_event;
  logic     late_grant;
  logic     retry_event;
  logic     error_event;
  logic     late_close;
  rec_sel_t dati_rec;
  logic     gdata_write;
  logic     gdata_event;
  logic     late_gdata;
  rec_sel_t rspc_rec;
  logic     comp_event;
  logic     comp_linked;
  rec_sel_t limit_rec;
  logic     limit_event;
  rec_sel_t reissue_rec;
  logic     reissue_event;
  rec_sel_t retire_rec;
  logic     retire_match;
  logic     retire_commit;
  logic     retire_end;
  rec_vec_t tout_req;
  rec_vec_t tout_gnt;
  rec_sel_t tout_idx;
  logic     tout_pick;
  logic     tout_conflict;
  logic     tout_fire;
  logic     bdone_fire;
  logic     tout_cand_q;
  rec_sel_t tout_rec_q;
  logic     limit_linked;

  // ==========================================================================
  // Inbound events
  // ==========================================================================
  // A record without links is an orphan. Its late response only closes it,
  // except a RETRY. The fabric engine then holds the tag as retried, so the
  // orphan waits for its reissue (or the retry limit) and spends the credit
  // on a request whose GRANT it cancels. Freeing it earlier would let the
  // reissue reach a reused record.

  assign rspa_rec = rec_sel(rspa_i.tag[REC_WIDTH-1:0]);
  assign rspa_write = rspa_valid_i && !tag_is_rd(rspa_i.tag);
  assign rspa_expected = rspa_write && (state_i[rspa_rec] == REC_REQUEST);
  assign grant_event = rspa_expected && (rspa_i.op == RSPA_GRANT) && linked_i[rspa_rec];
  assign late_grant = rspa_expected && (rspa_i.op == RSPA_GRANT) && !linked_i[rspa_rec];
  assign retry_event = rspa_expected && (rspa_i.op == RSPA_RETRY);
  assign error_event = rspa_expected && (rspa_i.op == RSPA_ERROR) && linked_i[rspa_rec];
  assign late_close = rspa_expected && !linked_i[rspa_rec] && (rspa_i.op == RSPA_ERROR);

  assign dati_rec = rec_sel(dati_tag_i[REC_WIDTH-1:0]);
  assign gdata_write = MERGE_EN && dati_valid_i && (dati_op_i == DATI_GRANT_DATA) && !tag_is_rd(
      dati_tag_i
  ) && (state_i[dati_rec] == REC_REQUEST);
  assign gdata_event = gdata_write && linked_i[dati_rec];
  assign late_gdata = gdata_write && !linked_i[dati_rec];
  assign gdata_trk_o = trk_i[dati_rec];

  assign rspc_rec = rec_sel(rspc_i.tag[REC_WIDTH-1:0]);
  assign comp_event = rspc_valid_i && !tag_is_rd(
      rspc_i.tag
  ) && (state_i[rspc_rec] == REC_COMMITTED);
  assign comp_linked = comp_event && linked_i[rspc_rec];

  // The limit may come with the RETRY that crossed it
  assign limit_rec = rec_sel(limit_tag_i[REC_WIDTH-1:0]);
  assign limit_event = limit_valid_i && !tag_is_rd(
      limit_tag_i
  ) && ((state_i[limit_rec] == REC_RETRIED) || (state_i[limit_rec] == REC_REQUEST));
  assign limit_linked = limit_event && linked_i[limit_rec];

  assign reissue_rec = rec_sel(reissue_tag_i[REC_WIDTH-1:0]);
  assign reissue_event = reissue_valid_i && !tag_is_rd(
      reissue_tag_i
  ) && !(limit_event && (limit_rec == reissue_rec)) &&
      ((state_i[reissue_rec] == REC_RETRIED) || (retry_event && (rspa_rec == reissue_rec)));

  // A retirement counts only for the record that still links its tracker,
  // because a timed-out or failed record may already have been reused.
  assign retire_rec = rec_sel(retire_i.rec);
  assign retire_match  = retire_valid_i && linked_i[retire_rec] &&
      (trk_i[retire_rec] == retire_i.trk) && (state_i[retire_rec] != REC_FREE);
  assign retire_commit = !retire_i.no_traffic && !retire_i.failed;
  assign retire_mask_o = rec_onehot(retire_valid_i, retire_rec);

  always_comb begin
    retire_end = 1'b0;
    if (retire_match && !retire_commit) begin
      case (state_i[retire_rec])
        REC_IDLE, REC_QUEUED: retire_end = 1'b1;
        REC_GRANTED:          retire_end = retire_absorb_i;
        default:              retire_end = 1'b0;
      endcase
    end
    if ((error_event && (rspa_rec == retire_rec)) || (limit_event && (limit_rec == retire_rec))) begin
      retire_end = 1'b0;
    end
  end


  // ==========================================================================
  // Timeout follow-up
  // ==========================================================================
  // The record table orphans every expired record at its tick. What is left
  // to send, a tracker fail or a B completion, leaves here one record per
  // cycle. The pick is registered and checked again when it is used, and a
  // fail waits while its tracker retires, because the tracker may be reused.

  assign tout_req = (fail_wait_i | bdone_wait_i) & ~rec_onehot(tout_cand_q, tout_rec_q);

  agl_rr_arb #(
      .N(LINE_RECORDS)
  ) u_tout_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (tout_req),
      .advance_i  (1'b1),
      .gnt_o      (tout_gnt),
      .gnt_idx_o  (tout_idx),
      .gnt_valid_o(tout_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tout_cand_q <= 1'b0;
    end else begin
      tout_cand_q <= tout_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    tout_rec_q <= tout_idx;
  end

  assign tout_conflict = (retire_now_i && (retire_now_rec_i == tout_rec_q)) ||
      (retire_valid_i && (retire_rec == tout_rec_q));
  assign tout_fire = tout_cand_q && fail_wait_i[tout_rec_q] && !tout_conflict;
  assign bdone_fire = tout_cand_q && bdone_wait_i[tout_rec_q];

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign rspa_rec_o = rspa_rec;
  assign grant_o = grant_event;
  assign late_grant_o = late_grant;
  assign retry_o = retry_event;
  assign error_o = error_event;
  assign late_close_o = late_close;
  assign dati_rec_o = dati_rec;
  assign gdata_o = gdata_event;
  assign late_gdata_o = late_gdata;
  assign rspc_rec_o = rspc_rec;
  assign comp_o = comp_event;
  assign comp_linked_o = comp_linked;
  assign limit_rec_o = limit_rec;
  assign limit_o = limit_event;
  assign limit_linked_o = limit_linked;
  assign reissue_rec_o = reissue_rec;
  assign reissue_o = reissue_event;
  assign retire_rec_o = retire_rec;
  assign retire_match_o = retire_match;
  assign retire_commit_o = retire_commit;
  assign retire_end_o = retire_end;
  assign timeout_fire_o = tout_fire;
  assign bdone_fire_o = bdone_fire;
  assign timeout_rec_o = tout_rec_q;

  logic unused_signals;
  assign unused_signals = ^{tout_gnt, rspc_i.status, retire_i.forced};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A reissue finds its record still waiting, orphans included
  `AGL_ASSERT(a_reissue_waiting,
              (reissue_valid_i && !tag_is_rd(reissue_tag_i
              )) |-> (reissue_event || (limit_event && (limit_rec == reissue_rec))))
  `AGL_ASSERT(a_retire_after_lookup, retire_match |-> (state_i[retire_rec] != REC_LOOKUP))
  `AGL_ASSERT(a_commit_granted,
              (retire_match && retire_commit) |-> (state_i[retire_rec] == REC_GRANTED))

  // A record waits for one follow-up at a time
  `AGL_ASSERT(a_one_follow_up, (fail_wait_i & bdone_wait_i) == '0)

endmodule
