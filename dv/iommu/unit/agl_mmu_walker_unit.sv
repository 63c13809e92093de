// ============================================================================
// agl_mmu_walker_unit.sv : table walker with its walk caches
// ============================================================================

module agl_mmu_walker_unit
  import agl_mmu_pkg::*;
#(
    parameter int unsigned WALKS       = 8,
    parameter int unsigned CTX_ENTRIES = 16,
    parameter int unsigned S1W_ENTRIES = 16,
    parameter int unsigned S2_ENTRIES  = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration, epoch and invalidation command
    input logic [   PPN_WIDTH-1:0] dct_base_i,
    input logic [ LIMIT_WIDTH-1:0] dct_limit_i,
    input logic                    epoch_i,
    input logic                    inv_valid_i,
    input logic [             2:0] inv_kind_i,
    input logic [DEVICE_WIDTH-1:0] inv_device_i,
    input logic [  VMID_WIDTH-1:0] inv_vmid_i,
    input logic [  IOVA_WIDTH-1:0] inv_addr_i,

    // Walk requests, AW queue
    input  logic                    aw_req_valid_i,
    input  logic [DEVICE_WIDTH-1:0] aw_req_device_i,
    input  logic [  IOVA_WIDTH-1:0] aw_req_iova_i,
    input  logic                    aw_req_write_i,
    input  logic                    aw_req_priv_i,
    input  logic                    aw_req_no_join_i,
    output logic                    aw_grant_o,

    // Walk requests, AR queue
    input  logic                    ar_req_valid_i,
    input  logic [DEVICE_WIDTH-1:0] ar_req_device_i,
    input  logic [  IOVA_WIDTH-1:0] ar_req_iova_i,
    input  logic                    ar_req_write_i,
    input  logic                    ar_req_priv_i,
    input  logic                    ar_req_no_join_i,
    output logic                    ar_grant_o,

    input  logic                     ar_first_i,
    output logic [WALK_ID_WIDTH-1:0] grant_slot_o,

    // Result broadcast
    output logic                     done_valid_o,
    output logic [WALK_ID_WIDTH-1:0] done_slot_o,
    output logic                     done_write_o,
    output logic                     done_priv_o,
    output logic                     done_ok_o,
    output logic [              1:0] done_size_o,
    output logic [    PPN_WIDTH-1:0] done_ppn_o,
    output logic                     done_r_o,
    output logic                     done_w_o,
    output logic                     done_u_o,
    output logic [              3:0] done_cause_o,
    output logic [              1:0] done_stage_o,
    output logic [              1:0] done_level_o,
    output logic [     PA_WIDTH-1:0] done_ipa_o,
    output logic                     done_ipa_final_o,
    output logic                     done_suppress_o,

    // IOTLB fill
    output logic                    fill_valid_o,
    input  logic                    fill_ready_i,
    output logic                    fill_epoch_o,
    output logic [DEVICE_WIDTH-1:0] fill_device_o,
    output logic [  VMID_WIDTH-1:0] fill_vmid_o,
    output logic [   VPN_WIDTH-1:0] fill_vpn_o,
    output logic [             1:0] fill_size_o,
    output logic [   PPN_WIDTH-1:0] fill_ppn_o,
    output logic                    fill_r_o,
    output logic                    fill_w_o,
    output logic                    fill_u_o,

    // Walk port
    output logic [WALK_ID_WIDTH-1:0] arid_o,
    output logic [     PA_WIDTH-1:0] araddr_o,
    output logic                     arvalid_o,
    input  logic                     arready_i,
    input  logic [WALK_ID_WIDTH-1:0] rid_i,
    input  logic [   DATA_WIDTH-1:0] rdata_i,
    input  logic [              1:0] rresp_i,
    input  logic                     rlast_i,
    input  logic                     rvalid_i,
    output logic                     rready_o,

    output logic evt_walk_read_o
);

  // ==========================================================================
  // Power-up reset
  // ==========================================================================
  // The units are held in reset until the testbench has applied one, so that
  // random flop values at time zero never reach the assertions.

  logic reset_seen = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  assign unit_rst_n = rst_ni & reset_seen;

  // ==========================================================================
  // Requests and command
  // ==========================================================================

  logic      req_valid[2];
  walk_req_t req      [2];
  logic      grant    [2];
  inv_cmd_t  inv;

  assign req_valid[0]      = aw_req_valid_i;
  assign req[0].device     = aw_req_device_i;
  assign req[0].iova       = aw_req_iova_i;
  assign req[0].kind.write = aw_req_write_i;
  assign req[0].kind.priv  = aw_req_priv_i;
  assign req[0].no_join    = aw_req_no_join_i;

  assign req_valid[1]      = ar_req_valid_i;
  assign req[1].device     = ar_req_device_i;
  assign req[1].iova       = ar_req_iova_i;
  assign req[1].kind.write = ar_req_write_i;
  assign req[1].kind.priv  = ar_req_priv_i;
  assign req[1].no_join    = ar_req_no_join_i;

  assign aw_grant_o        = grant[0];
  assign ar_grant_o        = grant[1];

  assign inv.kind          = inv_kind_e'(inv_kind_i);
  assign inv.device        = inv_device_i;
  assign inv.vmid          = inv_vmid_i;
  assign inv.addr          = inv_addr_i;

  // ==========================================================================
  // Walker and walk caches
  // ==========================================================================

  walk_result_t   done;
  tlb_fill_t      fill;
  logic           wc_lookup_valid;
  wcache_lookup_t wc_lookup;
  wcache_result_t wc_result;
  logic           wc_fill_valid;
  wcache_fill_t   wc_fill;

  agl_mmu_walker #(
      .WALKS(WALKS)
  ) u_walker (
      .clk_i            (clk_i),
      .rst_ni           (unit_rst_n),
      .dct_base_i       (dct_base_i),
      .dct_limit_i      (dct_limit_i),
      .epoch_i          (epoch_i),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .ar_first_i       (ar_first_i),
      .grant_o          (grant),
      .grant_slot_o     (grant_slot_o),
      .done_valid_o     (done_valid_o),
      .done_o           (done),
      .tlb_fill_valid_o (fill_valid_o),
      .tlb_fill_o       (fill),
      .tlb_fill_ready_i (fill_ready_i),
      .wc_lookup_valid_o(wc_lookup_valid),
      .wc_lookup_o      (wc_lookup),
      .wc_result_i      (wc_result),
      .wc_fill_valid_o  (wc_fill_valid),
      .wc_fill_o        (wc_fill),
      .arid_o           (arid_o),
      .araddr_o         (araddr_o),
      .arvalid_o        (arvalid_o),
      .arready_i        (arready_i),
      .rid_i            (rid_i),
      .rdata_i          (rdata_i),
      .rresp_i          (rresp_i),
      .rlast_i          (rlast_i),
      .rvalid_i         (rvalid_i),
      .rready_o         (rready_o),
      .evt_walk_read_o  (evt_walk_read_o)
  );

  agl_mmu_wcache #(
      .CTX_ENTRIES(CTX_ENTRIES),
      .S1W_ENTRIES(S1W_ENTRIES),
      .S2_ENTRIES (S2_ENTRIES)
  ) u_wcache (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n),
      .lookup_valid_i(wc_lookup_valid),
      .lookup_i      (wc_lookup),
      .result_o      (wc_result),
      .fill_valid_i  (wc_fill_valid),
      .fill_i        (wc_fill),
      .epoch_i       (epoch_i),
      .inv_valid_i   (inv_valid_i),
      .inv_i         (inv)
  );

  // ==========================================================================
  // Broadcast and fill fields
  // ==========================================================================

  assign done_slot_o      = done.slot;
  assign done_write_o     = done.kind.write;
  assign done_priv_o      = done.kind.priv;
  assign done_ok_o        = done.ok;
  assign done_size_o      = done.size;
  assign done_ppn_o       = done.ppn;
  assign done_r_o         = done.perm.r;
  assign done_w_o         = done.perm.w;
  assign done_u_o         = done.perm.u;
  assign done_cause_o     = done.fault.cause;
  assign done_stage_o     = done.fault.stage;
  assign done_level_o     = done.fault.level;
  assign done_ipa_o       = done.fault.ipa;
  assign done_ipa_final_o = done.fault.ipa_final;
  assign done_suppress_o  = done.suppress;

  assign fill_epoch_o     = fill.epoch;
  assign fill_device_o    = fill.device;
  assign fill_vmid_o      = fill.vmid;
  assign fill_vpn_o       = fill.vpn;
  assign fill_size_o      = fill.size;
  assign fill_ppn_o       = fill.ppn;
  assign fill_r_o         = fill.perm.r;
  assign fill_w_o         = fill.perm.w;
  assign fill_u_o         = fill.perm.u;

endmodule
