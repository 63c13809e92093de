// ============================================================================
// agl_rd_rob_unit.sv : read reorder buffer held in reset until first reset
// ============================================================================

module agl_rd_rob_unit
  import agl_pkg::*;
#(
    parameter int unsigned RD_TRACKERS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          append_valid_i,
    input rd_trk_t       append_trk_i,
    input axi_id_t       append_id_i,
    input logic    [7:0] append_beats_i,
    input logic          append_last_i,
    input logic          append_first_i,

    input logic [RD_TRACKERS-1:0] arrive_i,
    input logic [RD_TRACKERS-1:0] arrive_err_i,
    input logic [RD_TRACKERS-1:0] arrive_zero_i,

    output logic    done_valid_o,
    output rd_trk_t done_trk_o,

    output logic       rbuf_re_o,
    output rd_trk_t    rbuf_raddr_o,
    input  line_data_t rbuf_rdata_i,

    output axi_id_t          s_axi_rid_o,
    output line_data_t       s_axi_rdata_o,
    output logic       [1:0] s_axi_rresp_o,
    output logic             s_axi_rlast_o,
    output logic             s_axi_rvalid_o,
    input  logic             s_axi_rready_i,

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
  // Unit
  // ==========================================================================

  agl_rd_rob #(
      .RD_TRACKERS(RD_TRACKERS)
  ) u_rob (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n),
      .append_valid_i(append_valid_i),
      .append_trk_i  (append_trk_i),
      .append_id_i   (append_id_i),
      .append_beats_i(append_beats_i),
      .append_last_i (append_last_i),
      .append_first_i(append_first_i),
      .append_phase_i(1'b0),
      .arrive_i      (arrive_i),
      .arrive_err_i  (arrive_err_i),
      .arrive_zero_i (arrive_zero_i),
      .done_valid_o  (done_valid_o),
      .done_trk_o    (done_trk_o),
      .rbuf_re_o     (rbuf_re_o),
      .rbuf_raddr_o  (rbuf_raddr_o),
      .rbuf_rdata_i  (rbuf_rdata_i),
      .s_axi_rid_o   (s_axi_rid_o),
      .s_axi_rdata_o (s_axi_rdata_o),
      .s_axi_rresp_o (s_axi_rresp_o),
      .s_axi_rlast_o (s_axi_rlast_o),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i),
      .beat_phase_o  (),
      .idle_o        (idle_o)
  );

endmodule
