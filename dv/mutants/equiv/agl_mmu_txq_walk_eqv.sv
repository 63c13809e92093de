// ============================================================================
// agl_mmu_txq_walk_eqv.sv : walk request miter, original against fault
// ============================================================================

module agl_mmu_txq_walk_eqv
  import agl_mmu_pkg::*;
#(
    parameter  int unsigned DEPTH       = 16,
    parameter  bit          IS_WRITE    = 1'b1,
    localparam int unsigned INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [      DEPTH-1:0] waiting_i,
    input logic     [INDEX_WIDTH-1:0] head_index_i,
    input logic     [      DEPTH-1:0] free_i,
    input up_addr_t                   info_i      [DEPTH],
    input logic     [      DEPTH-1:0] no_join_i,
    input logic                       grant_i
);

  // ==========================================================================
  // Copies
  // ==========================================================================

  logic                        gold_req_valid;
  walk_req_t                   gold_req;
  logic      [INDEX_WIDTH-1:0] gold_req_index;
  logic                        gold_grant_apply;
  logic                        gate_req_valid;
  walk_req_t                   gate_req;
  logic      [INDEX_WIDTH-1:0] gate_req_index;
  logic                        gate_grant_apply;

  agl_mmu_txq_walk #(
      .DEPTH   (DEPTH),
      .IS_WRITE(IS_WRITE)
  ) u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .waiting_i    (waiting_i),
      .head_index_i (head_index_i),
      .free_i       (free_i),
      .info_i       (info_i),
      .no_join_i    (no_join_i),
      .req_valid_o  (gold_req_valid),
      .req_o        (gold_req),
      .req_index_o  (gold_req_index),
      .grant_i      (grant_i),
      .grant_apply_o(gold_grant_apply)
  );

  agl_mmu_txq_walk_mut #(
      .DEPTH   (DEPTH),
      .IS_WRITE(IS_WRITE)
  ) u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .waiting_i    (waiting_i),
      .head_index_i (head_index_i),
      .free_i       (free_i),
      .info_i       (info_i),
      .no_join_i    (no_join_i),
      .req_valid_o  (gate_req_valid),
      .req_o        (gate_req),
      .req_index_o  (gate_req_index),
      .grant_i      (grant_i),
      .grant_apply_o(gate_grant_apply)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is forced in the first cycle only and is free afterwards, so it can
  // come back in any later cycle.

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
  // The request payload has no reset and is still compared in every cycle,
  // because the empty request register loads it in the reset cycle.

  always_comb begin
    if (!init_q) begin
      a_req_valid : assert (gold_req_valid == gate_req_valid);
      a_req : assert (gold_req == gate_req);
      a_req_index : assert (gold_req_index == gate_req_index);
      a_grant_apply : assert (gold_grant_apply == gate_grant_apply);
    end
  end

endmodule
