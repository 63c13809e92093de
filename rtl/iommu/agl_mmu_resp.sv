// ============================================================================
// agl_mmu_resp.sv : response unit, per-ID order of B and R
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_resp
  import agl_mmu_pkg::*;
#(
    parameter int unsigned LOCAL_RSP   = 8,
    parameter int unsigned OUTSTANDING = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    aw_fwd_i,
    input  axi_id_t aw_fwd_id_i,
    input  logic    ar_fwd_i,
    input  axi_id_t ar_fwd_id_i,
    input  logic    aw_pending_i,
    input  logic    ar_pending_i,
    output logic    aw_room_o,
    output logic    ar_room_o,

    input  logic       wlocal_valid_i,
    input  local_rsp_t wlocal_i,
    output logic       wlocal_ready_o,
    input  logic       rlocal_valid_i,
    input  local_rsp_t rlocal_i,
    output logic       rlocal_ready_o,
    input  logic       wdrop_done_i,

    input  logic          dn_bvalid_i,
    input  axi_id_t       dn_bid_i,
    input  logic    [1:0] dn_bresp_i,
    output logic          dn_bready_o,

    input  logic             dn_rvalid_i,
    input  axi_id_t          dn_rid_i,
    input  line_data_t       dn_rdata_i,
    input  logic       [1:0] dn_rresp_i,
    input  logic             dn_rlast_i,
    output logic             dn_rready_o,

    output logic          up_bvalid_o,
    output axi_id_t       up_bid_o,
    output logic    [1:0] up_bresp_o,
    input  logic          up_bready_i,

    output logic             up_rvalid_o,
    output axi_id_t          up_rid_o,
    output line_data_t       up_rdata_o,
    output logic       [1:0] up_rresp_o,
    output logic             up_rlast_o,
    input  logic             up_rready_i,

    input  logic drain_load_i,
    output logic drain_busy_o
);

  localparam int unsigned RESP_WIDTH = 2;
  localparam int unsigned R_PAYLOAD_WIDTH = RESP_WIDTH + DATA_WIDTH;

  // A terminated read returns zero data
  localparam logic [R_PAYLOAD_WIDTH-1:0] R_LOCAL_PAYLOAD = {RESP_SLVERR, line_data_t'(0)};

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic b_drain_nonzero;
  logic b_last;

  agl_mmu_resp_chan #(
      .LOCAL_RSP    (LOCAL_RSP),
      .OUTSTANDING  (OUTSTANDING),
      .IS_READ      (1'b0),
      .PAYLOAD_WIDTH(RESP_WIDTH),
      .LOCAL_PAYLOAD(RESP_SLVERR)
  ) u_b (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fwd_i          (aw_fwd_i),
      .fwd_id_i       (aw_fwd_id_i),
      .pending_i      (aw_pending_i),
      .room_o         (aw_room_o),
      .local_valid_i  (wlocal_valid_i),
      .local_i        (wlocal_i),
      .local_ready_o  (wlocal_ready_o),
      .drained_i      (wdrop_done_i),
      .dn_valid_i     (dn_bvalid_i),
      .dn_id_i        (dn_bid_i),
      .dn_last_i      (1'b1),
      .dn_payload_i   (dn_bresp_i),
      .dn_ready_o     (dn_bready_o),
      .up_valid_o     (up_bvalid_o),
      .up_id_o        (up_bid_o),
      .up_last_o      (b_last),
      .up_payload_o   (up_bresp_o),
      .up_ready_i     (up_bready_i),
      .drain_load_i   (drain_load_i),
      .drain_nonzero_o(b_drain_nonzero)
  );

  // ==========================================================================
  // Read responses
  // ==========================================================================

  logic r_drain_nonzero;

  agl_mmu_resp_chan #(
      .LOCAL_RSP    (LOCAL_RSP),
      .OUTSTANDING  (OUTSTANDING),
      .IS_READ      (1'b1),
      .PAYLOAD_WIDTH(R_PAYLOAD_WIDTH),
      .LOCAL_PAYLOAD(R_LOCAL_PAYLOAD)
  ) u_r (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fwd_i          (ar_fwd_i),
      .fwd_id_i       (ar_fwd_id_i),
      .pending_i      (ar_pending_i),
      .room_o         (ar_room_o),
      .local_valid_i  (rlocal_valid_i),
      .local_i        (rlocal_i),
      .local_ready_o  (rlocal_ready_o),
      .drained_i      (1'b0),
      .dn_valid_i     (dn_rvalid_i),
      .dn_id_i        (dn_rid_i),
      .dn_last_i      (dn_rlast_i),
      .dn_payload_i   ({dn_rresp_i, dn_rdata_i}),
      .dn_ready_o     (dn_rready_o),
      .up_valid_o     (up_rvalid_o),
      .up_id_o        (up_rid_o),
      .up_last_o      (up_rlast_o),
      .up_payload_o   ({up_rresp_o, up_rdata_o}),
      .up_ready_i     (up_rready_i),
      .drain_load_i   (drain_load_i),
      .drain_nonzero_o(r_drain_nonzero)
  );

  // ==========================================================================
  // Drain status
  // ==========================================================================
  // Registered, so it shows a drain load from the cycle after the load pulse

  logic drain_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_busy_q <= 1'b0;
    end else begin
      drain_busy_q <= b_drain_nonzero || r_drain_nonzero;
    end
  end

  assign drain_busy_o = drain_busy_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_b_last, up_bvalid_o |-> b_last)
  `AGL_COVER(c_drain_busy, drain_busy_o)
  `AGL_COVER(c_both_locals, wlocal_valid_i && rlocal_valid_i)

endmodule
