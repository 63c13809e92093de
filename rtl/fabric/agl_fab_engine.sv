// ============================================================================
// agl_fab_engine.sv : fabric lanes, link credits, retry and dispatch
// ============================================================================

`include "agl_assert.svh"

module agl_fab_engine
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
  parameter int unsigned LINE_RECORDS = 256,
  parameter int unsigned RD_TRACKERS  = 128
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  node_id_t                   node_id_i,
  input  logic [RETRY_CNT_WIDTH-1:0] retry_limit_i,

  output logic                       fab_link_active_o,
  input  logic                       fab_link_active_i,
  output logic                       fab_reqw_valid_o,
  output req_msg_t                   fab_reqw_o,
  input  logic                       fab_reqw_crd_i,
  output logic                       fab_reqr_valid_o,
  output req_msg_t                   fab_reqr_o,
  input  logic                       fab_reqr_crd_i,
  input  logic                       fab_snp_valid_i,
  input  snp_msg_t                   fab_snp_i,
  output logic                       fab_snp_crd_o,
  output logic                       fab_rsps_valid_o,
  output snp_rsp_msg_t               fab_rsps_o,
  input  logic                       fab_rsps_crd_i,
  input  logic                       fab_rspa_valid_i,
  input  rspa_msg_t                  fab_rspa_i,
  output logic                       fab_rspa_crd_o,
  input  logic                       fab_rspc_valid_i,
  input  rspc_msg_t                  fab_rspc_i,
  output logic                       fab_rspc_crd_o,
  output logic                       fab_dato_valid_o,
  output dato_msg_t                  fab_dato_o,
  input  logic                       fab_dato_crd_i,
  input  logic                       fab_dati_valid_i,
  input  dati_msg_t                  fab_dati_i,
  output logic                       fab_dati_crd_o,

  input  logic                       wreq_valid_i,
  output logic                       wreq_ready_o,
  input  wreq_t                      wreq_i,
  input  logic                       rreq_valid_i,
  output logic                       rreq_ready_o,
  input  rreq_t                      rreq_i,
  input  logic                       snp_rsp_valid_i,
  output logic                       snp_rsp_ready_o,
  input  snp_rsp_msg_t               snp_rsp_i,
  output logic                       dato_credit_o,
  input  logic                       dato_reserve_i,
  input  logic                       dato_valid_i,
  input  dato_msg_t                  dato_i,

  output logic                       snp_valid_o,
  input  logic                       snp_ready_i,
  output snp_msg_t                   snp_o,
  output logic                       rspa_valid_o,
  output rspa_msg_t                  rspa_o,
  output logic                       rspc_valid_o,
  output rspc_msg_t                  rspc_o,
  output logic                       dati_valid_o,
  output dati_msg_t                  dati_o,
  output logic                       reissue_valid_o,
  output fab_tag_t                   reissue_tag_o,
  output logic                       limit_valid_o,
  output fab_tag_t                   limit_tag_o,

  output logic                       link_up_o,
  output logic                       idle_o
);

endmodule
