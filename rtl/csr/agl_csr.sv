// ============================================================================
// agl_csr.sv : APB registers, error log, interrupt and quiesce
// ============================================================================

`include "agl_assert.svh"

module agl_csr
  import agl_pkg::*;
  import agl_csr_pkg::*;
#(
  parameter int unsigned WR_TRACKERS  = 128,
  parameter int unsigned RD_TRACKERS  = 128,
  parameter int unsigned LINE_RECORDS = 256,
  parameter int unsigned B_SLOTS      = 256,
  parameter int unsigned AR_QUEUE     = 128,
  parameter bit          MERGE_EN     = 1'b1,
  parameter bit          RELAXED_EN   = 1'b1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  input  logic                      apb_psel_i,
  input  logic                      apb_penable_i,
  input  logic                      apb_pwrite_i,
  input  logic [APB_ADDR_WIDTH-1:0] apb_paddr_i,
  input  logic [APB_DATA_WIDTH-1:0] apb_pwdata_i,
  input  logic [3:0]                apb_pstrb_i,
  input  logic [2:0]                apb_pprot_i,
  output logic                      apb_pready_o,
  output logic [APB_DATA_WIDTH-1:0] apb_prdata_o,
  output logic                      apb_pslverr_o,

  input  logic                      quiesce_req_i,
  output logic                      quiesce_ack_o,
  output logic                      irq_o,

  input  csr_status_t               status_i,
  input  logic                      err_valid_i [ERR_SOURCES],
  input  err_event_t                err_i       [ERR_SOURCES],
  output csr_cfg_t                  cfg_o
);

endmodule
