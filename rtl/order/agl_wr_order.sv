// ============================================================================
// agl_wr_order.sv : write trackers, ordering and commit pipeline
// ============================================================================

`include "agl_assert.svh"

module agl_wr_order
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
  parameter int unsigned WR_TRACKERS = 128,
  parameter bit          MERGE_EN    = 1'b1,
  parameter bit          RELAXED_EN  = 1'b1
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  output logic        trk_avail_o,
  output wr_trk_t     trk_idx_o,
  input  logic        trk_pop_i,

  input  logic        line_valid_i,
  input  wr_line_t    line_i,

  input  logic        grant_valid_i,
  input  trk_grant_t  grant_i,
  input  logic        merge_done_valid_i,
  input  merge_done_t merge_done_i,
  input  logic        fail_valid_i,
  input  wr_trk_t     fail_trk_i,

  input  logic        snp_query_valid_i,
  input  wr_trk_t     snp_query_trk_i,
  output logic        snp_query_eligible_o,
  output logic        snp_query_busy_o,
  input  logic        snp_force_i,
  input  logic        snp_drop_i,

  output logic        retire_valid_o,
  output wr_retire_t  retire_o,
  output logic        bdone_valid_o,
  output bdone_t      bdone_o,

  input  logic        dato_credit_i,
  output logic        dato_reserve_o,
  output logic        dato_valid_o,
  output dato_msg_t   dato_o,

  output logic        wbuf_re_o,
  output wr_trk_t     wbuf_raddr_o,
  input  line_data_t  wbuf_rdata_i,
  output logic        wmask_re_o,
  output wr_trk_t     wmask_raddr_o,
  input  line_mask_t  wmask_rdata_i,

  input  seq_t        strict_seq_i,
  input  logic        contain_clear_i,
  output seq_t        commit_seq_o,
  output contain_t    contain_o,

  output logic        idle_o
);

endmodule
