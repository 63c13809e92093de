// ============================================================================
// agl_wr_order_unit.sv : ordering engine with flattened struct ports
// ============================================================================

module agl_wr_order_unit
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter int unsigned WR_TRACKERS = 8,
    parameter bit          MERGE_EN    = 1'b1,
    parameter bit          RELAXED_EN  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic    trk_avail_o,
    output wr_trk_t trk_idx_o,
    input  logic    trk_pop_i,

    input logic       line_valid_i,
    input wr_trk_t    line_trk_i,
    input rec_idx_t   line_rec_i,
    input bslot_t     line_bslot_i,
    input axi_id_t    line_id_i,
    input line_addr_t line_addr_i,
    input line_mask_t line_mask_i,
    input logic       line_strict_i,
    input logic       line_last_i,
    input logic       line_rejected_i,
    input seq_t       line_seq_i,
    input age_t       line_age_i,

    input logic    grant_valid_i,
    input wr_trk_t grant_trk_i,
    input logic    grant_merging_i,
    input logic    merge_done_valid_i,
    input wr_trk_t merge_done_trk_i,
    input logic    merge_done_poison_i,
    input logic    fail_valid_i,
    input wr_trk_t fail_trk_i,

    input  logic    snp_query_valid_i,
    input  wr_trk_t snp_query_trk_i,
    input  logic    snp_query_grant_i,
    output logic    snp_query_eligible_o,
    output logic    snp_query_busy_o,
    input  logic    snp_force_i,
    input  logic    snp_drop_i,

    output logic     retire_valid_o,
    output wr_trk_t  retire_trk_o,
    output rec_idx_t retire_rec_o,
    output logic     retire_forced_o,
    output logic     retire_no_traffic_o,
    output logic     retire_failed_o,
    output logic     bdone_valid_o,
    output bslot_t   bdone_bslot_o,
    output logic     bdone_error_o,

    input  logic       dato_credit_i,
    output logic       dato_reserve_o,
    output logic       dato_valid_o,
    output fab_tag_t   dato_tag_o,
    output line_addr_t dato_addr_o,
    output logic       dato_poison_o,
    output line_mask_t dato_mask_o,
    output line_data_t dato_data_o,

    output logic       wbuf_re_o,
    output wr_trk_t    wbuf_raddr_o,
    input  line_data_t wbuf_rdata_i,
    output logic       wmask_re_o,
    output wr_trk_t    wmask_raddr_o,
    input  line_mask_t wmask_rdata_i,

    input  seq_t strict_seq_i,
    input  logic contain_clear_i,
    output seq_t commit_seq_o,
    output logic contain_open_o,
    output logic contain_closed_o,
    output logic contain_epoch_o,
    output seq_t contain_first_o,
    output seq_t contain_last_o,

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

  wr_line_t    line;
  trk_grant_t  grant;
  merge_done_t merge_done;
  wr_retire_t  retire;
  bdone_t      bdone;
  dato_msg_t   dato;
  contain_t    contain;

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

  assign grant.trk          = grant_trk_i;
  assign grant.merging      = grant_merging_i;
  assign merge_done.trk     = merge_done_trk_i;
  assign merge_done.poison  = merge_done_poison_i;

  assign retire_trk_o        = retire.trk;
  assign retire_rec_o        = retire.rec;
  assign retire_forced_o     = retire.forced;
  assign retire_no_traffic_o = retire.no_traffic;
  assign retire_failed_o     = retire.failed;
  assign bdone_bslot_o       = bdone.bslot;
  assign bdone_error_o       = bdone.error;

  assign dato_tag_o    = dato.tag;
  assign dato_addr_o   = dato.addr;
  assign dato_poison_o = dato.poison;
  assign dato_mask_o   = dato.mask;
  assign dato_data_o   = dato.data;

  assign contain_open_o   = contain.open;
  assign contain_closed_o = contain.closed;
  assign contain_epoch_o  = contain.epoch;
  assign contain_first_o  = contain.first_seq;
  assign contain_last_o   = contain.last_seq;

  // ==========================================================================
  // Unit
  // ==========================================================================

  agl_wr_order #(
      .WR_TRACKERS(WR_TRACKERS),
      .MERGE_EN   (MERGE_EN),
      .RELAXED_EN (RELAXED_EN)
  ) u_order (
      .clk_i               (clk_i),
      .rst_ni              (unit_rst_n),
      .trk_avail_o         (trk_avail_o),
      .trk_idx_o           (trk_idx_o),
      .trk_pop_i           (trk_pop_i),
      .line_valid_i        (line_valid_i),
      .line_i              (line),
      .grant_valid_i       (grant_valid_i),
      .grant_i             (grant),
      .merge_done_valid_i  (merge_done_valid_i),
      .merge_done_i        (merge_done),
      .fail_valid_i        (fail_valid_i),
      .fail_trk_i          (fail_trk_i),
      .snp_query_valid_i   (snp_query_valid_i),
      .snp_query_trk_i     (snp_query_trk_i),
      .snp_query_grant_i   (snp_query_grant_i),
      .snp_query_eligible_o(snp_query_eligible_o),
      .snp_query_busy_o    (snp_query_busy_o),
      .snp_force_i         (snp_force_i),
      .snp_drop_i          (snp_drop_i),
      .retire_valid_o      (retire_valid_o),
      .retire_o            (retire),
      .bdone_valid_o       (bdone_valid_o),
      .bdone_o             (bdone),
      .dato_credit_i       (dato_credit_i),
      .dato_reserve_o      (dato_reserve_o),
      .dato_valid_o        (dato_valid_o),
      .dato_o              (dato),
      .wbuf_re_o           (wbuf_re_o),
      .wbuf_raddr_o        (wbuf_raddr_o),
      .wbuf_rdata_i        (wbuf_rdata_i),
      .wmask_re_o          (wmask_re_o),
      .wmask_raddr_o       (wmask_raddr_o),
      .wmask_rdata_i       (wmask_rdata_i),
      .strict_seq_i        (strict_seq_i),
      .contain_clear_i     (contain_clear_i),
      .commit_seq_o        (commit_seq_o),
      .contain_o           (contain),
      .idle_o              (idle_o)
  );

endmodule
