// ============================================================================
// agl_merge.sv : partial-line merge into the write buffer
// ============================================================================

`include "agl_assert.svh"

module agl_merge
  import agl_pkg::*;
#(
  parameter int unsigned WR_TRACKERS = 128
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  input  logic        gdata_valid_i,
  input  wr_trk_t     gdata_trk_i,
  input  line_data_t  gdata_i,
  input  logic        gdata_poison_i,

  output logic        wmask_re_o,
  output wr_trk_t     wmask_raddr_o,
  input  line_mask_t  wmask_rdata_i,

  output logic        mwr_we_o,
  output wr_trk_t     mwr_addr_o,
  output line_data_t  mwr_data_o,
  output line_mask_t  mwr_be_o,

  output logic        done_valid_o,
  output merge_done_t done_o
);

endmodule
