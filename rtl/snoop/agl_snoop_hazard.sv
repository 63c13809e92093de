// ============================================================================
// agl_snoop_hazard.sv : line records, same-line chains and snoop decisions
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_hazard
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
#(
  parameter int unsigned LINE_RECORDS = 256,
  parameter int unsigned WR_TRACKERS  = 128,
  parameter bit          MERGE_EN     = 1'b1
) (
  input  logic         clk_i,
  input  logic         rst_ni,

  output logic         rec_avail_o,
  output rec_idx_t     rec_idx_o,
  input  logic         rec_pop_i,

  input  logic         line_valid_i,
  output logic         line_ready_o,
  input  wr_line_t     line_i,

  output logic         wreq_valid_o,
  input  logic         wreq_ready_i,
  output wreq_t        wreq_o,

  input  logic         rspa_valid_i,
  input  rspa_msg_t    rspa_i,
  input  logic         rspc_valid_i,
  input  rspc_msg_t    rspc_i,
  input  logic         dati_valid_i,
  input  dati_op_e     dati_op_i,
  input  fab_tag_t     dati_tag_i,
  input  logic         dati_poison_i,
  input  logic         reissue_valid_i,
  input  fab_tag_t     reissue_tag_i,
  input  logic         limit_valid_i,
  input  fab_tag_t     limit_tag_i,

  input  logic         snp_valid_i,
  output logic         snp_ready_o,
  input  snp_msg_t     snp_i,
  output logic         snp_rsp_valid_o,
  input  logic         snp_rsp_ready_i,
  output snp_rsp_msg_t snp_rsp_o,

  output logic         grant_valid_o,
  output trk_grant_t   grant_o,
  output logic         fail_valid_o,
  output wr_trk_t      fail_trk_o,
  output logic         snp_query_valid_o,
  output wr_trk_t      snp_query_trk_o,
  input  logic         snp_query_eligible_i,
  input  logic         snp_query_busy_i,
  output logic         snp_force_o,
  output logic         snp_drop_o,
  input  logic         retire_valid_i,
  input  wr_retire_t   retire_i,

  output wr_trk_t      gdata_trk_o,
  output logic         gdata_live_o,

  output logic         bdone_valid_o,
  output bdone_t       bdone_o,

  input  logic         timeout_tick_i,
  output logic         err_valid_o,
  output err_event_t   err_o,

  output logic         idle_o
);

endmodule
