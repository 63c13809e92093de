// ============================================================================
// agl_mmu_txq_eqv.sv : translation queue miter, original against mutant
// ============================================================================

module agl_mmu_txq_eqv
  import agl_mmu_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter bit IS_WRITE = 1'b1,
    localparam int unsigned INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     up_valid_i,
    input up_addr_t up_addr_i,

    input logic ctrl_enable_i,
    input logic ctrl_bypass_i,
    input logic epoch_i,

    input tlb_result_t tlb_result_i,

    input logic         [  INDEX_WIDTH-1:0] peer_walk_index_i,
    input logic                             walk_grant_i,
    input logic         [WALK_ID_WIDTH-1:0] walk_grant_slot_i,
    input logic                             walk_done_valid_i,
    input walk_result_t                     walk_done_i,

    input logic [DEPTH-1:0] peer_valid_i,
    input logic [DEPTH-1:0] peer_strict_i,
    input logic [DEPTH-1:0] peer_alloc_i,
    input logic [DEPTH-1:0] peer_free_i,

    input logic                      peer_contain_valid_i,
    input device_t                   peer_contain_device_i,
    input logic    [INDEX_WIDTH-1:0] peer_contain_index_i,
    input logic                      contain_query_hit_i,
    input logic                      contain_fallback_i,

    input logic local_ready_i,
    input logic route_ready_i,
    input logic fwd_room_i,
    input logic dn_ready_i
);

  typedef logic [DEPTH-1:0] entry_vec_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  // ==========================================================================
  // Both copies
  // ==========================================================================

  logic        gold_up_ready;
  logic        gold_tlb_lookup_valid;
  tlb_lookup_t gold_tlb_lookup;
  logic        gold_walk_req_valid;
  walk_req_t   gold_walk_req;
  index_t      gold_walk_req_index;
  logic        gold_walk_req_older;
  entry_vec_t  gold_entry_valid;
  entry_vec_t  gold_entry_strict;
  entry_vec_t  gold_entry_alloc;
  entry_vec_t  gold_entry_free;
  logic        gold_contain_valid;
  device_t     gold_contain_device;
  index_t      gold_contain_index;
  device_t     gold_contain_query_device;
  logic        gold_fault_valid;
  fault_push_t gold_fault;
  logic        gold_local_valid;
  local_rsp_t  gold_local;
  logic        gold_route_valid;
  wroute_t     gold_route;
  logic        gold_dn_valid;
  dn_addr_t    gold_dn_addr;
  logic        gold_old_epoch_pending;
  logic        gold_evt_lookup;
  logic        gold_evt_miss;
  logic        gold_evt_contained;

  logic        gate_up_ready;
  logic        gate_tlb_lookup_valid;
  tlb_lookup_t gate_tlb_lookup;
  logic        gate_walk_req_valid;
  walk_req_t   gate_walk_req;
  index_t      gate_walk_req_index;
  logic        gate_walk_req_older;
  entry_vec_t  gate_entry_valid;
  entry_vec_t  gate_entry_strict;
  entry_vec_t  gate_entry_alloc;
  entry_vec_t  gate_entry_free;
  logic        gate_contain_valid;
  device_t     gate_contain_device;
  index_t      gate_contain_index;
  device_t     gate_contain_query_device;
  logic        gate_fault_valid;
  fault_push_t gate_fault;
  logic        gate_local_valid;
  local_rsp_t  gate_local;
  logic        gate_route_valid;
  wroute_t     gate_route;
  logic        gate_dn_valid;
  dn_addr_t    gate_dn_addr;
  logic        gate_old_epoch_pending;
  logic        gate_evt_lookup;
  logic        gate_evt_miss;
  logic        gate_evt_contained;

  agl_mmu_txq #(
      .DEPTH   (DEPTH),
      .IS_WRITE(IS_WRITE)
  ) u_gold (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .up_valid_i            (up_valid_i),
      .up_addr_i             (up_addr_i),
      .up_ready_o            (gold_up_ready),
      .ctrl_enable_i         (ctrl_enable_i),
      .ctrl_bypass_i         (ctrl_bypass_i),
      .epoch_i               (epoch_i),
      .tlb_lookup_valid_o    (gold_tlb_lookup_valid),
      .tlb_lookup_o          (gold_tlb_lookup),
      .tlb_result_i          (tlb_result_i),
      .walk_req_valid_o      (gold_walk_req_valid),
      .walk_req_o            (gold_walk_req),
      .walk_req_index_o      (gold_walk_req_index),
      .walk_req_older_o      (gold_walk_req_older),
      .peer_walk_index_i     (peer_walk_index_i),
      .walk_grant_i          (walk_grant_i),
      .walk_grant_slot_i     (walk_grant_slot_i),
      .walk_done_valid_i     (walk_done_valid_i),
      .walk_done_i           (walk_done_i),
      .entry_valid_o         (gold_entry_valid),
      .entry_strict_o        (gold_entry_strict),
      .entry_alloc_o         (gold_entry_alloc),
      .entry_free_o          (gold_entry_free),
      .peer_valid_i          (peer_valid_i),
      .peer_strict_i         (peer_strict_i),
      .peer_alloc_i          (peer_alloc_i),
      .peer_free_i           (peer_free_i),
      .contain_valid_o       (gold_contain_valid),
      .contain_device_o      (gold_contain_device),
      .contain_index_o       (gold_contain_index),
      .peer_contain_valid_i  (peer_contain_valid_i),
      .peer_contain_device_i (peer_contain_device_i),
      .peer_contain_index_i  (peer_contain_index_i),
      .contain_query_device_o(gold_contain_query_device),
      .contain_query_hit_i   (contain_query_hit_i),
      .contain_fallback_i    (contain_fallback_i),
      .fault_valid_o         (gold_fault_valid),
      .fault_o               (gold_fault),
      .local_valid_o         (gold_local_valid),
      .local_o               (gold_local),
      .local_ready_i         (local_ready_i),
      .route_valid_o         (gold_route_valid),
      .route_o               (gold_route),
      .route_ready_i         (route_ready_i),
      .fwd_room_i            (fwd_room_i),
      .dn_valid_o            (gold_dn_valid),
      .dn_addr_o             (gold_dn_addr),
      .dn_ready_i            (dn_ready_i),
      .old_epoch_pending_o   (gold_old_epoch_pending),
      .evt_lookup_o          (gold_evt_lookup),
      .evt_miss_o            (gold_evt_miss),
      .evt_contained_o       (gold_evt_contained)
  );

  agl_mmu_txq_mut #(
      .DEPTH   (DEPTH),
      .IS_WRITE(IS_WRITE)
  ) u_gate (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .up_valid_i            (up_valid_i),
      .up_addr_i             (up_addr_i),
      .up_ready_o            (gate_up_ready),
      .ctrl_enable_i         (ctrl_enable_i),
      .ctrl_bypass_i         (ctrl_bypass_i),
      .epoch_i               (epoch_i),
      .tlb_lookup_valid_o    (gate_tlb_lookup_valid),
      .tlb_lookup_o          (gate_tlb_lookup),
      .tlb_result_i          (tlb_result_i),
      .walk_req_valid_o      (gate_walk_req_valid),
      .walk_req_o            (gate_walk_req),
      .walk_req_index_o      (gate_walk_req_index),
      .walk_req_older_o      (gate_walk_req_older),
      .peer_walk_index_i     (peer_walk_index_i),
      .walk_grant_i          (walk_grant_i),
      .walk_grant_slot_i     (walk_grant_slot_i),
      .walk_done_valid_i     (walk_done_valid_i),
      .walk_done_i           (walk_done_i),
      .entry_valid_o         (gate_entry_valid),
      .entry_strict_o        (gate_entry_strict),
      .entry_alloc_o         (gate_entry_alloc),
      .entry_free_o          (gate_entry_free),
      .peer_valid_i          (peer_valid_i),
      .peer_strict_i         (peer_strict_i),
      .peer_alloc_i          (peer_alloc_i),
      .peer_free_i           (peer_free_i),
      .contain_valid_o       (gate_contain_valid),
      .contain_device_o      (gate_contain_device),
      .contain_index_o       (gate_contain_index),
      .peer_contain_valid_i  (peer_contain_valid_i),
      .peer_contain_device_i (peer_contain_device_i),
      .peer_contain_index_i  (peer_contain_index_i),
      .contain_query_device_o(gate_contain_query_device),
      .contain_query_hit_i   (contain_query_hit_i),
      .contain_fallback_i    (contain_fallback_i),
      .fault_valid_o         (gate_fault_valid),
      .fault_o               (gate_fault),
      .local_valid_o         (gate_local_valid),
      .local_o               (gate_local),
      .local_ready_i         (local_ready_i),
      .route_valid_o         (gate_route_valid),
      .route_o               (gate_route),
      .route_ready_i         (route_ready_i),
      .fwd_room_i            (fwd_room_i),
      .dn_valid_o            (gate_dn_valid),
      .dn_addr_o             (gate_dn_addr),
      .dn_ready_i            (dn_ready_i),
      .old_epoch_pending_o   (gate_old_epoch_pending),
      .evt_lookup_o          (gate_evt_lookup),
      .evt_miss_o            (gate_evt_miss),
      .evt_contained_o       (gate_evt_contained)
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
  // Containment query
  // ==========================================================================
  // The queue reads the containment table's answer only in the cycle after
  // an acceptance, so the query device is compared only then. That cycle is
  // worked out here from the upstream handshake.

  logic query_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_valid_q <= 1'b0;
    end else begin
      query_valid_q <= up_valid_i && gold_up_ready;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Payloads that come from flops without reset are compared only with their
  // valid. The downstream address is an AXI4 address channel (Angelica-IOMMU
  // Interface Specification, section 2.3). The other gated ports stay inside
  // the IOMMU and the specification does not describe them, so they follow
  // the same valid rule.

  always_comb begin
    if (!init_q) begin
      assert (gold_up_ready == gate_up_ready);

      assert (gold_tlb_lookup_valid == gate_tlb_lookup_valid);
      assert (!gold_tlb_lookup_valid || (gold_tlb_lookup == gate_tlb_lookup));

      assert (gold_walk_req_valid == gate_walk_req_valid);
      assert (!gold_walk_req_valid || (gold_walk_req == gate_walk_req));
      assert (gold_walk_req_index == gate_walk_req_index);
      assert (gold_walk_req_older == gate_walk_req_older);

      assert (gold_entry_valid == gate_entry_valid);
      assert (gold_entry_strict == gate_entry_strict);
      assert (gold_entry_alloc == gate_entry_alloc);
      assert (gold_entry_free == gate_entry_free);

      assert (gold_contain_valid == gate_contain_valid);
      assert (!gold_contain_valid || (gold_contain_device == gate_contain_device));
      assert (gold_contain_index == gate_contain_index);
      assert (!query_valid_q || (gold_contain_query_device == gate_contain_query_device));

      assert (gold_fault_valid == gate_fault_valid);
      assert (!gold_fault_valid || (gold_fault == gate_fault));

      assert (gold_local_valid == gate_local_valid);
      assert (!gold_local_valid || (gold_local == gate_local));

      assert (gold_route_valid == gate_route_valid);
      assert (!gold_route_valid || (gold_route == gate_route));

      assert (gold_dn_valid == gate_dn_valid);
      assert (!gold_dn_valid || (gold_dn_addr == gate_dn_addr));

      assert (gold_old_epoch_pending == gate_old_epoch_pending);
      assert (gold_evt_lookup == gate_evt_lookup);
      assert (gold_evt_miss == gate_evt_miss);
      assert (gold_evt_contained == gate_evt_contained);
    end
  end

endmodule
