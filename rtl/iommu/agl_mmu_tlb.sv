// ============================================================================
// agl_mmu_tlb.sv : fully associative IOTLB with two lookup ports
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_tlb
  import agl_mmu_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        lookup_valid_i[2],
    input  tlb_lookup_t lookup_i      [2],
    output tlb_result_t result_o      [2],

    input  logic      fill_valid_i,
    input  tlb_fill_t fill_i,
    output logic      fill_ready_o,

    input logic     epoch_i,
    input logic     inv_valid_i,
    input inv_cmd_t inv_i
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned INDEX_WIDTH = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  // Page number fields that a larger page ignores
  localparam int unsigned LEVEL_BITS = 9;
  localparam int unsigned VPN_2M_LOW = LEVEL_BITS;
  localparam int unsigned VPN_1G_LOW = 2 * LEVEL_BITS;

  typedef logic [ENTRIES-1:0] entry_vec_t;

  // ==========================================================================
  // Page compare helpers
  // ==========================================================================

  // Page of entry_vpn covers the 4 KiB page probe_vpn
  function automatic logic covers(vpn_t entry_vpn, page_size_e size, vpn_t probe_vpn);
    logic upper;
    logic middle;
    logic lower;
    upper  = entry_vpn[VPN_WIDTH-1:VPN_1G_LOW] == probe_vpn[VPN_WIDTH-1:VPN_1G_LOW];
    middle = entry_vpn[VPN_1G_LOW-1:VPN_2M_LOW] == probe_vpn[VPN_1G_LOW-1:VPN_2M_LOW];
    lower  = entry_vpn[VPN_2M_LOW-1:0] == probe_vpn[VPN_2M_LOW-1:0];
    return upper && (middle || (size == PAGE_1G)) && (lower || (size != PAGE_4K));
  endfunction

  // Two pages overlap when they agree above the larger page's offset
  function automatic logic overlaps(vpn_t vpn_a, page_size_e size_a, vpn_t vpn_b,
                                    page_size_e size_b);
    logic upper;
    logic middle;
    logic lower;
    upper  = vpn_a[VPN_WIDTH-1:VPN_1G_LOW] == vpn_b[VPN_WIDTH-1:VPN_1G_LOW];
    middle = vpn_a[VPN_1G_LOW-1:VPN_2M_LOW] == vpn_b[VPN_1G_LOW-1:VPN_2M_LOW];
    lower  = vpn_a[VPN_2M_LOW-1:0] == vpn_b[VPN_2M_LOW-1:0];
    return upper && (middle || (size_a == PAGE_1G) || (size_b == PAGE_1G)) &&
        (lower || (size_a != PAGE_4K) || (size_b != PAGE_4K));
  endfunction

  // ==========================================================================
  // Entry state
  // ==========================================================================

  entry_vec_t valid_q;
  entry_vec_t valid_d;
  entry_vec_t used_q;
  entry_vec_t used_d;
  device_t    device_q[ENTRIES];
  vmid_t      vmid_q  [ENTRIES];
  vpn_t       vpn_q   [ENTRIES];
  page_size_e size_q  [ENTRIES];
  ppn_t       ppn_q   [ENTRIES];
  perm_t      perm_q  [ENTRIES];

  // ==========================================================================
  // Lookup compare
  // ==========================================================================

  entry_vec_t hit_d   [  PORTS];
  entry_vec_t hit_q   [  PORTS];
  entry_vec_t busy;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        hit_d[port][entry] = lookup_valid_i[port] && valid_q[entry] &&
            (device_q[entry] == lookup_i[port].device) &&
            covers(vpn_q[entry], size_q[entry], lookup_i[port].vpn);
      end
    end
  end

  assign busy = hit_d[0] | hit_d[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q[0] <= '0;
      hit_q[1] <= '0;
    end else begin
      hit_q <= hit_d;
    end
  end

  // ==========================================================================
  // Result select
  // ==========================================================================
  // The payload is read a cycle after the compare, so a fill never writes an
  // entry set in the hit vector of that compare. An entry cleared by a fill or
  // a command meanwhile still returns its payload to the lookup.

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      result_o[port] = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (hit_q[port][entry]) begin
          result_o[port].hit  = 1'b1;
          result_o[port].size = page_size_e'(result_o[port].size | size_q[entry]);
          result_o[port].ppn  = result_o[port].ppn | ppn_q[entry];
          result_o[port].perm = result_o[port].perm | perm_q[entry];
        end
      end
    end
  end

  // ==========================================================================
  // Fill
  // ==========================================================================
  // Fills are staged in a skid buffer, so the ready seen by the walker is a
  // flop and does not depend on this cycle's compare. The staged fill goes
  // into an overlapping entry, an invalid entry, a not-recently-used entry
  // or any entry, in that order. A fill that would write or remove an entry
  // hit in this cycle waits. A staged fill of another epoch, or one that
  // meets a command, is dropped, so no fill outlives a command.

  logic      stage_valid;
  tlb_fill_t stage_fill;
  logic      stage_drop;
  logic      stage_take;

  agl_skid #(
      .WIDTH($bits(tlb_fill_t))
  ) u_fill_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (fill_valid_i),
      .ready_o    (fill_ready_o),
      .accept_en_i(1'b1),
      .data_i     (fill_i),
      .valid_o    (stage_valid),
      .ready_i    (stage_take),
      .data_o     (stage_fill)
  );

  entry_vec_t                   overlap;
  entry_vec_t                   target_invalid;
  entry_vec_t                   target_unused;
  entry_vec_t                   target_any;
  entry_vec_t                   target_vec;
  entry_vec_t                   write_onehot;
  logic       [INDEX_WIDTH-1:0] write_index;
  logic                         target_found;
  entry_vec_t                   overlap_free;
  logic                         fill_fire;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      overlap[entry] = valid_q[entry] && (device_q[entry] == stage_fill.device) &&
          overlaps(vpn_q[entry], size_q[entry], stage_fill.vpn, stage_fill.size);
    end
  end

  // An overlapped entry that a lookup has just matched loses its valid bit but
  // keeps its payload for the select of the next cycle, so the fill never
  // waits on a stream of hits to one page
  assign overlap_free   = overlap & ~busy;
  assign target_invalid = ~valid_q;
  assign target_unused  = valid_q & ~used_q & ~busy;
  assign target_any     = ~busy;

  always_comb begin
    if (overlap_free != '0) begin
      target_vec = overlap_free;
    end else if (target_invalid != '0) begin
      target_vec = target_invalid;
    end else if (target_unused != '0) begin
      target_vec = target_unused;
    end else begin
      target_vec = target_any;
    end
  end

  agl_pick_lowest #(
      .N(ENTRIES)
  ) u_pick_target (
      .vec_i   (target_vec),
      .onehot_o(write_onehot),
      .idx_o   (write_index),
      .any_o   (target_found)
  );

  assign stage_drop = (stage_fill.epoch != epoch_i) || inv_valid_i;
  assign fill_fire  = stage_valid && !stage_drop && target_found;
  assign stage_take = stage_valid && (stage_drop || fill_fire);

  // ==========================================================================
  // Invalidation match
  // ==========================================================================

  entry_vec_t inv_match;


  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      case (inv_i.kind)
        INV_ALL: inv_match[entry] = 1'b1;
        INV_VMID, INV_VMID_IPA: inv_match[entry] = (vmid_q[entry] == inv_i.vmid);
        INV_DEVICE: inv_match[entry] = (device_q[entry] == inv_i.device);
        INV_DEVICE_IOVA: begin
          inv_match[entry] = (device_q[entry] == inv_i.device) &&
              covers(vpn_q[entry], size_q[entry], inv_i.addr[PA_WIDTH-1:PAGE_OFFSET_WIDTH]);
        end
        default: inv_match[entry] = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // Valid and recently-used bits
  // ==========================================================================

  entry_vec_t touched;

  always_comb begin
    valid_d = valid_q;
    if (inv_valid_i) begin
      valid_d = valid_q & ~inv_match;
    end else if (fill_fire) begin
      valid_d = (valid_q & ~overlap) | write_onehot;
    end
  end

  // Used bits restart from this cycle's hits once every valid entry is used
  assign touched = busy | (fill_fire ? write_onehot : '0);

  always_comb begin
    used_d = used_q | touched;
    if ((used_d | ~valid_d) == '1) begin
      used_d = touched;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      used_q  <= '0;
    end else begin
      valid_q <= valid_d;
      used_q  <= used_d;
    end
  end

  // Tags and payloads hold data only, so they need no reset
  always_ff @(posedge clk_i) begin
    if (fill_fire) begin
      device_q[write_index] <= stage_fill.device;
      vmid_q[write_index]   <= stage_fill.vmid;
      vpn_q[write_index]    <= stage_fill.vpn;
      size_q[write_index]   <= stage_fill.size;
      ppn_q[write_index]    <= stage_fill.ppn;
      perm_q[write_index]   <= stage_fill.perm;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_hit_onehot_aw, $onehot0(hit_q[0]))
  `AGL_ASSERT(a_hit_onehot_ar, $onehot0(hit_q[1]))
  `AGL_ASSERT(a_no_fill_in_command, inv_valid_i |=> (valid_q & ~$past(valid_q)) == '0)
  `AGL_ASSERT(a_fill_avoids_hits, fill_fire |-> (write_onehot & busy) == '0)
  `AGL_ASSERT(a_fill_target_onehot, fill_fire |-> $onehot(write_onehot))
  `AGL_ASSERT_KNOWN(a_fill_known, fill_valid_i, fill_i)
  `AGL_ASSERT_KNOWN(a_lookup_aw_known, lookup_valid_i[0], lookup_i[0])
  `AGL_ASSERT_KNOWN(a_lookup_ar_known, lookup_valid_i[1], lookup_i[1])
  `AGL_ASSERT_KNOWN(a_inv_known, inv_valid_i, inv_i)
  `AGL_COVER(c_fill_waits, fill_valid_i && !fill_ready_o)
  `AGL_COVER(c_fill_dropped, stage_valid && stage_drop)
  `AGL_COVER(c_fill_replaces, fill_fire && (overlap != '0))
  `AGL_COVER(c_fill_over_hit, fill_fire && ((overlap & busy) != '0))
  `AGL_COVER(c_both_hit, (hit_q[0] != '0) && (hit_q[1] != '0))

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT

  // Each selected entry still carries the tag that its lookup compared
  tlb_lookup_t                   lookup_q        [PORTS];
  logic                          tag_matches     [PORTS];
  logic                          written_q;
  logic        [INDEX_WIDTH-1:0] written_index_q;
  logic                          written_overlap;

  always_ff @(posedge clk_i) begin
    lookup_q <= lookup_i;
  end

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      tag_matches[port] = 1'b1;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (hit_q[port][entry]) begin
          tag_matches[port] = (device_q[entry] == lookup_q[port].device) &&
              covers(vpn_q[entry], size_q[entry], lookup_q[port].vpn);
        end
      end
    end
  end

  `AGL_ASSERT(a_selected_tag_aw, tag_matches[0])
  `AGL_ASSERT(a_selected_tag_ar, tag_matches[1])

  // A new entry overlaps no other valid entry of its device
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q       <= 1'b0;
      written_index_q <= '0;
    end else begin
      written_q       <= fill_fire;
      written_index_q <= write_index;
    end
  end

  always_comb begin
    written_overlap = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (valid_q[entry] && (entry != 32'(written_index_q)) &&
          (device_q[entry] == device_q[written_index_q]) &&
          overlaps(
              vpn_q[entry], size_q[entry], vpn_q[written_index_q], size_q[written_index_q]
          )) begin
        written_overlap = 1'b1;
      end
    end
  end

  `AGL_ASSERT(a_no_overlap, written_q && valid_q[written_index_q] |-> !written_overlap)

`endif
`endif

endmodule
