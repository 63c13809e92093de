// ============================================================================
// agl_mmu_wcache.sv : context cache, stage-1 walk cache, stage-2 TLB
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_wcache
  import agl_mmu_pkg::*;
  import agl_mmu_walk_pkg::*;
#(
    parameter int unsigned CTX_ENTRIES = 16,
    parameter int unsigned S1W_ENTRIES = 16,
    parameter int unsigned S2_ENTRIES  = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           lookup_valid_i,
    input  wcache_lookup_t lookup_i,
    output wcache_result_t result_o,

    input logic         fill_valid_i,
    input wcache_fill_t fill_i,

    input logic     epoch_i,
    input logic     inv_valid_i,
    input inv_cmd_t inv_i
);

  typedef logic [CTX_ENTRIES-1:0] ctx_vec_t;
  typedef logic [S1W_ENTRIES-1:0] s1w_vec_t;
  typedef logic [S2_ENTRIES-1:0] s2_vec_t;

  // ==========================================================================
  // Entries
  // ==========================================================================

  ctx_vec_t   ctx_valid_q;
  s1w_vec_t   s1w_valid_q;
  s2_vec_t    s2_valid_q;
  ctx_entry_t ctx_q       [CTX_ENTRIES];
  s1w_entry_t s1w_q       [S1W_ENTRIES];
  s2_entry_t  s2_q        [ S2_ENTRIES];

  // A fill is written only in its own epoch and never in a command cycle
  logic       fill_write;
  vpn_t       inv_page;

  assign fill_write = fill_valid_i && (fill_i.epoch == epoch_i) && !inv_valid_i;
  assign inv_page   = inv_i.addr[PA_WIDTH-1:PAGE_OFFSET_WIDTH];

  // ==========================================================================
  // Context cache
  // ==========================================================================

  ctx_vec_t                           ctx_match;
  ctx_vec_t                           ctx_same;
  ctx_vec_t                           ctx_inv;
  ctx_vec_t                           ctx_victim;
  ctx_vec_t                           ctx_target;
  ctx_vec_t                           ctx_same_first;
  ctx_vec_t                           ctx_hit_q;
  ctx_vec_t                           ctx_written_q;
  ctx_vec_t                           ctx_hit;
  logic                               ctx_fill;
  logic                               ctx_same_any;
  logic     [$clog2(CTX_ENTRIES)-1:0] ctx_same_index;

  assign ctx_fill = fill_write && (fill_i.kind == WC_CONTEXT);

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_match
    assign ctx_match[entry] = ctx_valid_q[entry] && lookup_valid_i &&
        (lookup_i.kind == WC_CONTEXT) && (ctx_q[entry].device == lookup_i.device);
    assign ctx_same[entry] = ctx_valid_q[entry] && (ctx_q[entry].device == fill_i.device);
    assign ctx_inv[entry] = ctx_valid_q[entry] && inv_valid_i &&
        ((inv_i.kind == INV_ALL) ||
         ((inv_i.kind == INV_DEVICE) && (ctx_q[entry].device == inv_i.device)));
  end

  agl_pick_lowest #(
      .N(CTX_ENTRIES)
  ) u_ctx_same_pick (
      .vec_i   (ctx_same),
      .onehot_o(ctx_same_first),
      .idx_o   (ctx_same_index),
      .any_o   (ctx_same_any)
  );

  agl_mmu_walk_nru #(
      .ENTRIES(CTX_ENTRIES)
  ) u_ctx_nru (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (ctx_valid_q),
      .touch_i (ctx_hit | ctx_target),
      .victim_o(ctx_victim)
  );

  assign ctx_target = !ctx_fill ? '0 : ctx_same_any ? ctx_same_first : ctx_victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q   <= '0;
      ctx_hit_q     <= '0;
      ctx_written_q <= '0;
    end else begin
      ctx_valid_q   <= (ctx_valid_q & ~ctx_inv & ~(ctx_fill ? ctx_same : '0)) | ctx_target;
      ctx_hit_q     <= ctx_match;
      ctx_written_q <= ctx_target;
    end
  end

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_write
    always_ff @(posedge clk_i) begin
      if (ctx_target[entry]) begin
        ctx_q[entry].device <= fill_i.device;
        ctx_q[entry].ctx    <= fill_i.ctx;
      end
    end
  end

  // An entry rewritten since its compare no longer holds the looked-up key
  assign ctx_hit = ctx_hit_q & ~ctx_written_q;

  // ==========================================================================
  // Stage-1 walk cache
  // ==========================================================================
  // A lookup takes the deepest table among the device's entries covering
  // the IOVA. Keys of one level never overlap, so the pick is one-hot.

  s1w_vec_t                           s1w_match;
  s1w_vec_t                           s1w_deepest;
  s1w_vec_t                           s1w_same;
  s1w_vec_t                           s1w_inv;
  s1w_vec_t                           s1w_victim;
  s1w_vec_t                           s1w_target;
  s1w_vec_t                           s1w_same_first;
  s1w_vec_t                           s1w_hit_q;
  s1w_vec_t                           s1w_written_q;
  s1w_vec_t                           s1w_hit;
  s1w_vec_t                           s1w_at_level   [4];
  logic                               s1w_fill;
  logic                               s1w_same_any;
  logic     [$clog2(S1W_ENTRIES)-1:0] s1w_same_index;
  level_t                             s1w_level;

  assign s1w_fill = fill_write && (fill_i.kind == WC_STAGE1);

  for (genvar entry = 0; entry < S1W_ENTRIES; entry++) begin : g_s1w_match
    vpn_t mask;
    logic inv_hit;

    assign mask = table_key_mask(s1w_q[entry].level);

    assign s1w_match[entry] = s1w_valid_q[entry] && lookup_valid_i &&
        (lookup_i.kind == WC_STAGE1) && (s1w_q[entry].device == lookup_i.device) &&
        (((s1w_q[entry].vpn ^ lookup_i.vpn) & mask) == '0);

    assign s1w_same[entry] = s1w_valid_q[entry] && (s1w_q[entry].device == fill_i.device) &&
        (s1w_q[entry].level == fill_i.s1_level) &&
        (((s1w_q[entry].vpn ^ fill_i.vpn) & mask) == '0);

    always_comb begin
      unique case (inv_i.kind)
        INV_ALL: inv_hit = 1'b1;
        INV_VMID: inv_hit = s1w_q[entry].vmid == inv_i.vmid;
        INV_DEVICE: inv_hit = s1w_q[entry].device == inv_i.device;
        INV_DEVICE_IOVA:
        inv_hit = (s1w_q[entry].device == inv_i.device) &&
                                   (((s1w_q[entry].vpn ^ inv_page) & mask) == '0);
        INV_VMID_IPA: inv_hit = s1w_q[entry].vmid == inv_i.vmid;
        default: inv_hit = 1'b0;
      endcase
    end

    assign s1w_inv[entry] = s1w_valid_q[entry] && inv_valid_i && inv_hit;

    for (genvar level = 0; level < 4; level++) begin : g_level
      assign s1w_at_level[level][entry] = s1w_match[entry] &&
          (s1w_q[entry].level == level_t'(level));
    end
  end

  always_comb begin
    s1w_level = 2'd1;
    if (s1w_at_level[3] != '0) begin
      s1w_level = 2'd3;
    end else if (s1w_at_level[2] != '0) begin
      s1w_level = 2'd2;
    end
    s1w_deepest = s1w_at_level[s1w_level];
  end

  agl_pick_lowest #(
      .N(S1W_ENTRIES)
  ) u_s1w_same_pick (
      .vec_i   (s1w_same),
      .onehot_o(s1w_same_first),
      .idx_o   (s1w_same_index),
      .any_o   (s1w_same_any)
  );

  agl_mmu_walk_nru #(
      .ENTRIES(S1W_ENTRIES)
  ) u_s1w_nru (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (s1w_valid_q),
      .touch_i (s1w_hit | s1w_target),
      .victim_o(s1w_victim)
  );

  assign s1w_target = !s1w_fill ? '0 : s1w_same_any ? s1w_same_first : s1w_victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1w_valid_q   <= '0;
      s1w_hit_q     <= '0;
      s1w_written_q <= '0;
    end else begin
      s1w_valid_q   <= (s1w_valid_q & ~s1w_inv & ~(s1w_fill ? s1w_same : '0)) | s1w_target;
      s1w_hit_q     <= s1w_deepest;
      s1w_written_q <= s1w_target;
    end
  end

  for (genvar entry = 0; entry < S1W_ENTRIES; entry++) begin : g_s1w_write
    always_ff @(posedge clk_i) begin
      if (s1w_target[entry]) begin
        s1w_q[entry].device    <= fill_i.device;
        s1w_q[entry].vmid      <= fill_i.vmid;
        s1w_q[entry].level     <= fill_i.s1_level;
        s1w_q[entry].vpn       <= fill_i.vpn & table_key_mask(fill_i.s1_level);
        s1w_q[entry].table_ppn <= fill_i.s1_table;
      end
    end
  end

  assign s1w_hit = s1w_hit_q & ~s1w_written_q;

  // ==========================================================================
  // Stage-2 TLB
  // ==========================================================================
  // A fill removes every entry of its VMID that overlaps the new page, so
  // one IPA never hits twice

  s2_vec_t s2_match;
  s2_vec_t s2_overlap;
  s2_vec_t s2_inv;
  s2_vec_t s2_victim;
  s2_vec_t s2_target;
  s2_vec_t s2_overlap_first;
  s2_vec_t s2_hit_q;
  s2_vec_t s2_written_q;
  s2_vec_t s2_hit;
  logic    s2_fill;
  logic    s2_overlap_any;
  logic [$clog2(S2_ENTRIES)-1:0] s2_overlap_index;
  vpn_t    s2_fill_mask;

  assign s2_fill      = fill_write && (fill_i.kind == WC_STAGE2);
  assign s2_fill_mask = page_mask(fill_i.s2_size);

  for (genvar entry = 0; entry < S2_ENTRIES; entry++) begin : g_s2_match
    vpn_t mask;
    logic inv_hit;

    assign mask = page_mask(s2_q[entry].size);

    assign s2_match[entry] = s2_valid_q[entry] && lookup_valid_i &&
        (lookup_i.kind == WC_STAGE2) && (s2_q[entry].vmid == lookup_i.vmid) &&
        (((s2_q[entry].vpn ^ lookup_i.vpn) & mask) == '0);

    assign s2_overlap[entry] = s2_valid_q[entry] && (s2_q[entry].vmid == fill_i.vmid) &&
        (((s2_q[entry].vpn ^ fill_i.vpn) & mask & s2_fill_mask) == '0);

    always_comb begin
      unique case (inv_i.kind)
        INV_ALL: inv_hit = 1'b1;
        INV_VMID: inv_hit = s2_q[entry].vmid == inv_i.vmid;
        INV_VMID_IPA:
        inv_hit = (s2_q[entry].vmid == inv_i.vmid) && (((s2_q[entry].vpn ^ inv_page) & mask) == '0);
        default: inv_hit = 1'b0;
      endcase
    end

    assign s2_inv[entry] = s2_valid_q[entry] && inv_valid_i && inv_hit;
  end

  agl_pick_lowest #(
      .N(S2_ENTRIES)
  ) u_s2_overlap_pick (
      .vec_i   (s2_overlap),
      .onehot_o(s2_overlap_first),
      .idx_o   (s2_overlap_index),
      .any_o   (s2_overlap_any)
  );

  agl_mmu_walk_nru #(
      .ENTRIES(S2_ENTRIES)
  ) u_s2_nru (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (s2_valid_q),
      .touch_i (s2_hit | s2_target),
      .victim_o(s2_victim)
  );

  assign s2_target = !s2_fill ? '0 : s2_overlap_any ? s2_overlap_first : s2_victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= '0;
      s2_hit_q     <= '0;
      s2_written_q <= '0;
    end else begin
      s2_valid_q   <= (s2_valid_q & ~s2_inv & ~(s2_fill ? s2_overlap : '0)) | s2_target;
      s2_hit_q     <= s2_match;
      s2_written_q <= s2_target;
    end
  end

  for (genvar entry = 0; entry < S2_ENTRIES; entry++) begin : g_s2_write
    always_ff @(posedge clk_i) begin
      if (s2_target[entry]) begin
        s2_q[entry].vmid <= fill_i.vmid;
        s2_q[entry].size <= fill_i.s2_size;
        s2_q[entry].vpn  <= fill_i.vpn & s2_fill_mask;
        s2_q[entry].ppn  <= fill_i.s2_ppn;
        s2_q[entry].perm <= fill_i.s2_perm;
      end
    end
  end

  assign s2_hit = s2_hit_q & ~s2_written_q;

  // ==========================================================================
  // Result
  // ==========================================================================

  wcache_kind_e kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= WC_CONTEXT;
    end else if (lookup_valid_i) begin
      kind_q <= lookup_i.kind;
    end
  end

  always_comb begin
    result_o = '0;
    for (int unsigned entry = 0; entry < CTX_ENTRIES; entry++) begin
      if (ctx_hit[entry]) begin
        result_o.ctx = result_o.ctx | ctx_q[entry].ctx;
      end
    end
    for (int unsigned entry = 0; entry < S1W_ENTRIES; entry++) begin
      if (s1w_hit[entry]) begin
        result_o.s1_level = result_o.s1_level | s1w_q[entry].level;
        result_o.s1_table = result_o.s1_table | s1w_q[entry].table_ppn;
      end
    end
    for (int unsigned entry = 0; entry < S2_ENTRIES; entry++) begin
      if (s2_hit[entry]) begin
        result_o.s2_size = page_size_e'(result_o.s2_size | s2_q[entry].size);
        result_o.s2_ppn  = result_o.s2_ppn | s2_q[entry].ppn;
        result_o.s2_perm = result_o.s2_perm | s2_q[entry].perm;
      end
    end

    unique case (kind_q)
      WC_CONTEXT: result_o.hit = ctx_hit != '0;
      WC_STAGE1:  result_o.hit = s1w_hit != '0;
      WC_STAGE2:  result_o.hit = s2_hit != '0;
      default:    result_o.hit = 1'b0;
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_ctx_one_hit, $onehot0(ctx_match))
  `AGL_ASSERT(a_s1w_one_hit, $onehot0(s1w_deepest))
  `AGL_ASSERT(a_s2_one_hit, $onehot0(s2_match))
  `AGL_ASSERT(a_ctx_unique, ctx_fill |-> $onehot0(ctx_same))
  `AGL_ASSERT(a_s1w_unique, s1w_fill |-> $onehot0(s1w_same))
  `AGL_ASSERT(a_fill_kind, fill_valid_i |-> fill_i.kind inside {WC_CONTEXT, WC_STAGE1, WC_STAGE2})
  `AGL_ASSERT(a_lookup_kind,
              lookup_valid_i |-> lookup_i.kind inside {WC_CONTEXT, WC_STAGE1, WC_STAGE2})
  `AGL_ASSERT(
      a_no_fill_in_command,
      inv_valid_i |=> (ctx_written_q == '0) && (s1w_written_q == '0) && (s2_written_q == '0))
  `AGL_ASSERT(a_ctx_same_pick, ctx_same_any |-> ctx_same[ctx_same_index])
  `AGL_ASSERT(a_s1w_same_pick, s1w_same_any |-> s1w_same[s1w_same_index])
  `AGL_ASSERT(a_s2_overlap_pick, s2_overlap_any |-> s2_overlap[s2_overlap_index])
  `AGL_ASSERT(a_s1w_level, (s1w_fill |-> fill_i.s1_level != 2'd0))
  `AGL_ASSERT_KNOWN(a_result_known, $past(lookup_valid_i), result_o.hit)

endmodule
