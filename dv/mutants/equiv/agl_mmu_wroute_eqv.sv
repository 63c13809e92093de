// ============================================================================
// agl_mmu_wroute_eqv.sv : write data router miter, original against mutant
// ============================================================================

module agl_mmu_wroute_eqv
  import agl_mmu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    route_valid_i,
    input wroute_t route_i,

    input logic       up_wvalid_i,
    input line_data_t up_wdata_i,
    input line_strb_t up_wstrb_i,
    input logic       up_wlast_i,

    input logic dn_wready_i
);

  // ==========================================================================
  // Both copies
  // ==========================================================================

  logic       gold_route_ready;
  logic       gold_up_wready;
  logic       gold_dn_wvalid;
  line_data_t gold_dn_wdata;
  line_strb_t gold_dn_wstrb;
  logic       gold_dn_wlast;
  logic       gold_drop_done;

  logic       gate_route_ready;
  logic       gate_up_wready;
  logic       gate_dn_wvalid;
  line_data_t gate_dn_wdata;
  line_strb_t gate_dn_wstrb;
  logic       gate_dn_wlast;
  logic       gate_drop_done;

  agl_mmu_wroute u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .route_valid_i(route_valid_i),
      .route_i      (route_i),
      .route_ready_o(gold_route_ready),
      .up_wvalid_i  (up_wvalid_i),
      .up_wdata_i   (up_wdata_i),
      .up_wstrb_i   (up_wstrb_i),
      .up_wlast_i   (up_wlast_i),
      .up_wready_o  (gold_up_wready),
      .dn_wvalid_o  (gold_dn_wvalid),
      .dn_wdata_o   (gold_dn_wdata),
      .dn_wstrb_o   (gold_dn_wstrb),
      .dn_wlast_o   (gold_dn_wlast),
      .dn_wready_i  (dn_wready_i),
      .drop_done_o  (gold_drop_done)
  );

  agl_mmu_wroute_mut u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .route_valid_i(route_valid_i),
      .route_i      (route_i),
      .route_ready_o(gate_route_ready),
      .up_wvalid_i  (up_wvalid_i),
      .up_wdata_i   (up_wdata_i),
      .up_wstrb_i   (up_wstrb_i),
      .up_wlast_i   (up_wlast_i),
      .up_wready_o  (gate_up_wready),
      .dn_wvalid_o  (gate_dn_wvalid),
      .dn_wdata_o   (gate_dn_wdata),
      .dn_wstrb_o   (gate_dn_wstrb),
      .dn_wlast_o   (gate_dn_wlast),
      .dn_wready_i  (dn_wready_i),
      .drop_done_o  (gate_drop_done)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is held in the first cycle and is free after it.

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // The beat buffer is not reset, but it is loaded at the first edge, while
  // WVALID is low, so the payload is compared in every cycle after the first.

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assert (gold_route_ready == gate_route_ready);
      assert (gold_up_wready == gate_up_wready);
      assert (gold_dn_wvalid == gate_dn_wvalid);
      assert (gold_dn_wdata == gate_dn_wdata);
      assert (gold_dn_wstrb == gate_dn_wstrb);
      assert (gold_dn_wlast == gate_dn_wlast);
      assert (gold_drop_done == gate_drop_done);
    end
  end

endmodule
