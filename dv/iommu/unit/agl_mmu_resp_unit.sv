// ============================================================================
// agl_mmu_resp_unit.sv : response unit with flat local pushes
// ============================================================================

module agl_mmu_resp_unit
  import agl_mmu_pkg::*;
#(
    parameter int unsigned LOCAL_RSP   = 8,
    parameter int unsigned OUTSTANDING = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Forwarded transactions
    input  logic                aw_fwd_i,
    input  logic [ID_WIDTH-1:0] aw_fwd_id_i,
    input  logic                ar_fwd_i,
    input  logic [ID_WIDTH-1:0] ar_fwd_id_i,
    input  logic                aw_pending_i,
    input  logic                ar_pending_i,
    output logic                aw_room_o,
    output logic                ar_room_o,

    // Local responses
    input  logic                 wlocal_valid_i,
    input  logic [ ID_WIDTH-1:0] wlocal_id_i,
    input  logic [LEN_WIDTH-1:0] wlocal_len_i,
    output logic                 wlocal_ready_o,
    input  logic                 rlocal_valid_i,
    input  logic [ ID_WIDTH-1:0] rlocal_id_i,
    input  logic [LEN_WIDTH-1:0] rlocal_len_i,
    output logic                 rlocal_ready_o,
    input  logic                 wdrop_done_i,

    // Downstream responses
    input  logic                  dn_bvalid_i,
    input  logic [  ID_WIDTH-1:0] dn_bid_i,
    input  logic [           1:0] dn_bresp_i,
    output logic                  dn_bready_o,
    input  logic                  dn_rvalid_i,
    input  logic [  ID_WIDTH-1:0] dn_rid_i,
    input  logic [DATA_WIDTH-1:0] dn_rdata_i,
    input  logic [           1:0] dn_rresp_i,
    input  logic                  dn_rlast_i,
    output logic                  dn_rready_o,

    // Upstream responses
    output logic                  up_bvalid_o,
    output logic [  ID_WIDTH-1:0] up_bid_o,
    output logic [           1:0] up_bresp_o,
    input  logic                  up_bready_i,
    output logic                  up_rvalid_o,
    output logic [  ID_WIDTH-1:0] up_rid_o,
    output logic [DATA_WIDTH-1:0] up_rdata_o,
    output logic [           1:0] up_rresp_o,
    output logic                  up_rlast_o,
    input  logic                  up_rready_i,

    // Invalidation drain
    input  logic drain_load_i,
    output logic drain_busy_o
);

  // ==========================================================================
  // Power-up reset
  // ==========================================================================
  // The unit is held in reset until the testbench has applied one, so that
  // random flop values at time zero never reach the assertions.

  logic reset_seen = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  assign unit_rst_n = rst_ni & reset_seen;

  // ==========================================================================
  // Unit
  // ==========================================================================

  local_rsp_t wlocal;
  local_rsp_t rlocal;

  assign wlocal.id  = wlocal_id_i;
  assign wlocal.len = wlocal_len_i;
  assign rlocal.id  = rlocal_id_i;
  assign rlocal.len = rlocal_len_i;

  agl_mmu_resp #(
      .LOCAL_RSP  (LOCAL_RSP),
      .OUTSTANDING(OUTSTANDING)
  ) u_resp (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n),
      .aw_fwd_i      (aw_fwd_i),
      .aw_fwd_id_i   (aw_fwd_id_i),
      .ar_fwd_i      (ar_fwd_i),
      .ar_fwd_id_i   (ar_fwd_id_i),
      .aw_pending_i  (aw_pending_i),
      .ar_pending_i  (ar_pending_i),
      .aw_room_o     (aw_room_o),
      .ar_room_o     (ar_room_o),
      .wlocal_valid_i(wlocal_valid_i),
      .wlocal_i      (wlocal),
      .wlocal_ready_o(wlocal_ready_o),
      .rlocal_valid_i(rlocal_valid_i),
      .rlocal_i      (rlocal),
      .rlocal_ready_o(rlocal_ready_o),
      .wdrop_done_i  (wdrop_done_i),
      .dn_bvalid_i   (dn_bvalid_i),
      .dn_bid_i      (dn_bid_i),
      .dn_bresp_i    (dn_bresp_i),
      .dn_bready_o   (dn_bready_o),
      .dn_rvalid_i   (dn_rvalid_i),
      .dn_rid_i      (dn_rid_i),
      .dn_rdata_i    (dn_rdata_i),
      .dn_rresp_i    (dn_rresp_i),
      .dn_rlast_i    (dn_rlast_i),
      .dn_rready_o   (dn_rready_o),
      .up_bvalid_o   (up_bvalid_o),
      .up_bid_o      (up_bid_o),
      .up_bresp_o    (up_bresp_o),
      .up_bready_i   (up_bready_i),
      .up_rvalid_o   (up_rvalid_o),
      .up_rid_o      (up_rid_o),
      .up_rdata_o    (up_rdata_o),
      .up_rresp_o    (up_rresp_o),
      .up_rlast_o    (up_rlast_o),
      .up_rready_i   (up_rready_i),
      .drain_load_i  (drain_load_i),
      .drain_busy_o  (drain_busy_o)
  );

endmodule
