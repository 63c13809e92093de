// ============================================================================
// agl_mmu_txq_age.sv : read-queue age vectors against the write queue
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_txq_age #(
    parameter int unsigned DEPTH = 16,
    localparam int unsigned INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [DEPTH-1:0] alloc_i,

    input logic [DEPTH-1:0] peer_valid_i,
    input logic [DEPTH-1:0] peer_strict_i,
    input logic [DEPTH-1:0] peer_alloc_i,
    input logic [DEPTH-1:0] peer_free_i,

    input  logic [INDEX_WIDTH-1:0] issue_index_i,
    output logic                   gate_hold_o,

    input  logic [INDEX_WIDTH-1:0] req_index_i,
    input  logic [INDEX_WIDTH-1:0] peer_req_index_i,
    output logic                   req_older_o,

    input  logic [INDEX_WIDTH-1:0] peer_contain_index_i,
    output logic [      DEPTH-1:0] older_than_contain_o
);

  typedef logic [DEPTH-1:0] peer_vec_t;

  // ==========================================================================
  // Age vectors
  // ==========================================================================
  // Row k holds the write entries accepted before read entry k, a write of
  // the same cycle included. A bit clears when its write leaves, so a write
  // index reused later never shows up as older.

  peer_vec_t age_q    [DEPTH];
  peer_vec_t accepted;

  assign accepted = (peer_valid_i | peer_alloc_i) & ~peer_free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        age_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (alloc_i[entry]) begin
          age_q[entry] <= accepted;
        end else begin
          age_q[entry] <= age_q[entry] & ~peer_free_i;
        end
      end
    end
  end

  // ==========================================================================
  // Read gate and walk order
  // ==========================================================================

  peer_vec_t issue_age;
  peer_vec_t req_age;

  assign issue_age   = age_q[issue_index_i];
  assign req_age     = age_q[req_index_i];
  assign gate_hold_o = (issue_age & peer_valid_i & peer_strict_i) != '0;
  assign req_older_o = !req_age[peer_req_index_i];

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      older_than_contain_o[entry] = age_q[entry][peer_contain_index_i];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_alloc_onehot, $onehot0(alloc_i))
  `AGL_ASSERT(a_peer_alloc_free, (peer_alloc_i & peer_free_i) == '0)
  `AGL_ASSERT(a_peer_alloc_was_free, (peer_alloc_i & peer_valid_i) == '0)
  `AGL_ASSERT(a_peer_free_was_valid, (peer_free_i & ~peer_valid_i) == '0)

endmodule
