// ============================================================================
// agl_snoop_hazard_unit.sv : snoop and hazard unit with flattened struct ports
// ============================================================================

module agl_snoop_hazard_unit
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
#(
    parameter int unsigned LINE_RECORDS = 16,
    parameter int unsigned WR_TRACKERS  = 8,
    parameter bit          MERGE_EN     = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic     rec_avail_o,
    output rec_idx_t rec_idx_o,
    input  logic     rec_pop_i,

    input  logic       line_valid_i,
    output logic       line_ready_o,
    input  wr_trk_t    line_trk_i,
    input  rec_idx_t   line_rec_i,
    input  bslot_t     line_bslot_i,
    input  axi_id_t    line_id_i,
    input  line_addr_t line_addr_i,
    input  line_mask_t line_mask_i,
    input  logic       line_strict_i,
    input  logic       line_last_i,
    input  logic       line_rejected_i,
    input  seq_t       line_seq_i,
    input  age_t       line_age_i,

    output logic       wreq_valid_o,
    input  logic       wreq_ready_i,
    output logic [1:0] wreq_kind_o,
    output rec_idx_t   wreq_rec_o,
    output line_addr_t wreq_addr_o,
    output age_t       wreq_age_o,
    output logic       wreq_credited_o,

    input logic       rspa_valid_i,
    input logic [1:0] rspa_op_i,
    input fab_tag_t   rspa_tag_i,
    input logic       rspc_valid_i,
    input logic       rspc_status_i,
    input fab_tag_t   rspc_tag_i,
    input logic       dati_valid_i,
    input logic       dati_op_i,
    input fab_tag_t   dati_tag_i,
    input logic       dati_poison_i,
    input logic       reissue_valid_i,
    input fab_tag_t   reissue_tag_i,
    input logic       limit_valid_i,
    input fab_tag_t   limit_tag_i,

    input  logic       snp_valid_i,
    input  snp_tag_t   snp_stag_i,
    input  line_addr_t snp_addr_i,
    output logic       snp_rsp_valid_o,
    input  logic       snp_rsp_ready_i,
    output logic       snp_rsp_status_o,
    output snp_tag_t   snp_rsp_stag_o,

    output logic    grant_valid_o,
    output wr_trk_t grant_trk_o,
    output logic    grant_merging_o,
    output logic    fail_valid_o,
    output wr_trk_t fail_trk_o,
    output logic    snp_query_valid_o,
    output wr_trk_t snp_query_trk_o,
    output logic    snp_query_grant_o,
    input  logic    snp_query_eligible_i,
    input  logic    snp_query_busy_i,
    output logic    snp_force_o,
    output logic    snp_drop_o,
    input  logic    retire_valid_i,
    input  wr_trk_t retire_trk_i,
    input  rec_idx_t retire_rec_i,
    input  logic    retire_forced_i,
    input  logic    retire_no_traffic_i,
    input  logic    retire_failed_i,

    output wr_trk_t gdata_trk_o,
    output logic    gdata_live_o,

    output logic   bdone_valid_o,
    output bslot_t bdone_bslot_o,
    output logic   bdone_error_o,

    input  logic       timeout_tick_i,
    output logic       err_valid_o,
    output logic [1:0] err_kind_o,
    output fab_tag_t   err_tag_o,
    output line_addr_t err_addr_o,

    output logic idle_o
);

  // ==========================================================================
  // Power-up reset
  // ==========================================================================
  // The unit is held in reset until the testbench has applied one. Without
  // this, a random clock level at time zero clocks random state past the
  // assertions before any reset is seen.

  logic reset_seen = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  assign unit_rst_n = rst_ni & reset_seen;

  // ==========================================================================
  // Struct packing
  // ==========================================================================

  wr_line_t     line;
  wreq_t        wreq;
  rspa_msg_t    rspa;
  rspc_msg_t    rspc;
  snp_msg_t     snp;
  snp_rsp_msg_t snp_rsp;
  trk_grant_t   grant;
  wr_retire_t   retire;
  bdone_t       bdone;
  err_event_t   err;

  assign line.trk      = line_trk_i;
  assign line.rec      = line_rec_i;
  assign line.bslot    = line_bslot_i;
  assign line.id       = line_id_i;
  assign line.addr     = line_addr_i;
  assign line.mask     = line_mask_i;
  assign line.strict   = line_strict_i;
  assign line.last     = line_last_i;
  assign line.rejected = line_rejected_i;
  assign line.seq      = line_seq_i;
  assign line.age      = line_age_i;

  assign wreq_kind_o     = wreq.kind;
  assign wreq_rec_o      = wreq.rec;
  assign wreq_addr_o     = wreq.addr;
  assign wreq_age_o      = wreq.age;
  assign wreq_credited_o = wreq.credited;

  assign rspa.op     = rspa_op_e'(rspa_op_i);
  assign rspa.tag    = rspa_tag_i;
  assign rspc.status = comp_status_e'(rspc_status_i);
  assign rspc.tag    = rspc_tag_i;
  assign snp.stag    = snp_stag_i;
  assign snp.addr    = snp_addr_i;

  assign snp_rsp_status_o = snp_rsp.status;
  assign snp_rsp_stag_o   = snp_rsp.stag;

  assign grant_trk_o     = grant.trk;
  assign grant_merging_o = grant.merging;

  assign retire.trk        = retire_trk_i;
  assign retire.rec        = retire_rec_i;
  assign retire.forced     = retire_forced_i;
  assign retire.no_traffic = retire_no_traffic_i;
  assign retire.failed     = retire_failed_i;

  assign bdone_bslot_o = bdone.bslot;
  assign bdone_error_o = bdone.error;

  assign err_kind_o = err.kind;
  assign err_tag_o  = err.tag;
  assign err_addr_o = err.addr;

  // ==========================================================================
  // Unit
  // ==========================================================================

  agl_snoop_hazard #(
      .LINE_RECORDS(LINE_RECORDS),
      .WR_TRACKERS (WR_TRACKERS),
      .MERGE_EN    (MERGE_EN)
  ) u_snoop (
      .clk_i               (clk_i),
      .rst_ni              (unit_rst_n),
      .rec_avail_o         (rec_avail_o),
      .rec_idx_o           (rec_idx_o),
      .rec_pop_i           (rec_pop_i),
      .line_valid_i        (line_valid_i),
      .line_ready_o        (line_ready_o),
      .line_i              (line),
      .wreq_valid_o        (wreq_valid_o),
      .wreq_ready_i        (wreq_ready_i),
      .wreq_o              (wreq),
      .rspa_valid_i        (rspa_valid_i),
      .rspa_i              (rspa),
      .rspc_valid_i        (rspc_valid_i),
      .rspc_i              (rspc),
      .dati_valid_i        (dati_valid_i),
      .dati_op_i           (dati_op_e'(dati_op_i)),
      .dati_tag_i          (dati_tag_i),
      .dati_poison_i       (dati_poison_i),
      .reissue_valid_i     (reissue_valid_i),
      .reissue_tag_i       (reissue_tag_i),
      .limit_valid_i       (limit_valid_i),
      .limit_tag_i         (limit_tag_i),
      .snp_valid_i         (snp_valid_i),
      .snp_i               (snp),
      .snp_rsp_valid_o     (snp_rsp_valid_o),
      .snp_rsp_ready_i     (snp_rsp_ready_i),
      .snp_rsp_o           (snp_rsp),
      .grant_valid_o       (grant_valid_o),
      .grant_o             (grant),
      .fail_valid_o        (fail_valid_o),
      .fail_trk_o          (fail_trk_o),
      .snp_query_valid_o   (snp_query_valid_o),
      .snp_query_trk_o     (snp_query_trk_o),
      .snp_query_grant_o   (snp_query_grant_o),
      .snp_query_eligible_i(snp_query_eligible_i),
      .snp_query_busy_i    (snp_query_busy_i),
      .snp_force_o         (snp_force_o),
      .snp_drop_o          (snp_drop_o),
      .retire_valid_i      (retire_valid_i),
      .retire_i            (retire),
      .gdata_trk_o         (gdata_trk_o),
      .gdata_live_o        (gdata_live_o),
      .bdone_valid_o       (bdone_valid_o),
      .bdone_o             (bdone),
      .timeout_tick_i      (timeout_tick_i),
      .err_valid_o         (err_valid_o),
      .err_o               (err),
      .age_phase_o         (),
      .idle_o              (idle_o)
  );

endmodule
