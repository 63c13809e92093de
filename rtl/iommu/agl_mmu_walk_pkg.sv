// ============================================================================
// agl_mmu_walk_pkg.sv : table walker slot state and PTE rules
// ============================================================================

package agl_mmu_walk_pkg;

  import agl_mmu_pkg::*;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  // Next pass of a slot through the step pipeline. The cache steps need only
  // a lookup, the data steps wait for the slot's walk read.
  typedef enum logic [2:0] {
    STEP_CONTEXT  = 3'd0,
    STEP_S1_CACHE = 3'd1,
    STEP_S2_CACHE = 3'd2,
    STEP_CTX_DATA = 3'd3,
    STEP_S1_DATA  = 3'd4,
    STEP_S2_DATA  = 3'd5
  } walk_step_e;

  // ipa holds the IPA under stage-2 translation, either the stage-1 PTE
  // address or the final IPA, and ipa_high flags its bits 63:48 nonzero
  typedef struct packed {
    device_t      device;
    iova_t        iova;
    access_kind_t kind;
    walk_step_e   step;
    logic         ctx_good;
    context_t     ctx;
    logic         early_hit;
    level_t       early_level;
    ppn_t         early_table;
    level_t       s1_level;
    logic         s1_fill;
    page_size_e   s1_size;
    perm_t        s1_perm;
    level_t       s2_level;
    logic         s2_final;
    logic         ipa_high;
    pa_t          ipa;
    pa_t          read_addr;
  } walk_state_t;

  localparam int unsigned WORD_WIDTH = 64;
  localparam int unsigned LINE_WORDS = DATA_WIDTH / WORD_WIDTH;
  localparam int unsigned WORD_SELECT = $clog2(LINE_WORDS);
  localparam int unsigned CTX_WORDS = 3;
  localparam int unsigned LINE_OFFSET = $clog2(CONTEXT_BYTES);
  localparam int unsigned PTE_OFFSET = $clog2(PTE_BYTES);

  // Returned line: the PTE in word 0, or context words 0 to 2 and a flag
  // for any bit set in the reserved words 3 to 7
  typedef struct packed {
    logic                                 error;
    logic                                 reserved_words;
    logic [CTX_WORDS-1:0][WORD_WIDTH-1:0] words;
  } walk_data_t;

  // ==========================================================================
  // Table geometry
  // ==========================================================================

  localparam level_t LEVEL_LAST = 2'd3;

  // Page number bits under a 1 GiB leaf
  localparam int unsigned LOW_PAGE_WIDTH = 2 * INDEX_BITS;
  localparam int unsigned LOW_PAGE_MSB = PAGE_OFFSET_WIDTH + LOW_PAGE_WIDTH - 1;

  function automatic level_t start_level(stage_mode_e mode);
    return (mode == MODE_4LEVEL) ? 2'd0 : 2'd1;
  endfunction

  // Input bits above the mode's input width, given as bits 63:48 nonzero
  // and bits 47:39
  function automatic logic too_wide(stage_mode_e mode, logic high,
                                    logic [PA_WIDTH-1:INPUT_WIDTH_3LEVEL] middle);
    if (mode == MODE_3LEVEL) begin
      return high || (middle != '0);
    end
    return high;
  endfunction

  function automatic logic [INDEX_BITS-1:0] table_index(vpn_t vpn, level_t level);
    unique case (level)
      2'd0:    return vpn[4*INDEX_BITS-1:3*INDEX_BITS];
      2'd1:    return vpn[3*INDEX_BITS-1:2*INDEX_BITS];
      2'd2:    return vpn[2*INDEX_BITS-1:INDEX_BITS];
      default: return vpn[INDEX_BITS-1:0];
    endcase
  endfunction

  function automatic pa_t pte_address(ppn_t table_ppn, vpn_t vpn, level_t level);
    return {table_ppn, table_index(vpn, level), PTE_OFFSET'(0)};
  endfunction

  function automatic page_size_e leaf_size(level_t level);
    unique case (level)
      2'd1:    return PAGE_1G;
      2'd2:    return PAGE_2M;
      default: return PAGE_4K;
    endcase
  endfunction

  // Output page of a leaf for one input page, the low page bits from the input
  function automatic ppn_t leaf_page(ppn_t ppn, logic [LOW_PAGE_WIDTH-1:0] low, page_size_e size);
    unique case (size)
      PAGE_1G: return {ppn[PPN_WIDTH-1:2*INDEX_BITS], low};
      PAGE_2M: return {ppn[PPN_WIDTH-1:INDEX_BITS], low[INDEX_BITS-1:0]};
      default: return ppn;
    endcase
  endfunction

  function automatic page_size_e smaller_size(page_size_e first, page_size_e second);
    return (first < second) ? first : second;
  endfunction

  // ==========================================================================
  // PTE checks
  // ==========================================================================

  function automatic logic is_pointer(logic r, logic w);
    return !r && !w;
  endfunction

  // Checks in order, the first failing one decides. A table read needs R at
  // stage 2 only, and stage 2 ignores U.
  function automatic fault_cause_e pte_cause(pte_t pte, level_t level, logic stage2,
                                             logic table_read, access_kind_t kind);
    logic pointer;
    logic write;
    logic allowed;

    pointer = is_pointer(pte.r, pte.w);
    write   = kind.write && !table_read;
    allowed = write ? pte.w : pte.r;
    if (!stage2 && !kind.priv && !pte.u) begin
      allowed = 1'b0;
    end

    if (!pte.v) begin
      return CAUSE_TRANSLATION;
    end
    if ((pte.reserved_high != '0) || (pte.reserved_low != '0)) begin
      return CAUSE_TRANSLATION;
    end
    if (pte.w && !pte.r) begin
      return CAUSE_TRANSLATION;
    end
    if (pointer) begin
      return (level == LEVEL_LAST) ? CAUSE_TRANSLATION : CAUSE_NONE;
    end
    if (level == 2'd0) begin
      return CAUSE_TRANSLATION;
    end
    if ((level == 2'd1) && (pte.ppn[2*INDEX_BITS-1:0] != '0)) begin
      return CAUSE_TRANSLATION;
    end
    if ((level == 2'd2) && (pte.ppn[INDEX_BITS-1:0] != '0)) begin
      return CAUSE_TRANSLATION;
    end
    if (!pte.a) begin
      return CAUSE_ACCESS;
    end
    if (!allowed) begin
      return CAUSE_PERMISSION;
    end
    if (write && !pte.d) begin
      return CAUSE_ACCESS;
    end
    return CAUSE_NONE;
  endfunction

  // ==========================================================================
  // Walk cache entries
  // ==========================================================================

  typedef struct packed {
    device_t  device;
    context_t ctx;
  } ctx_entry_t;

  // level is the level of the table that table_ppn holds
  typedef struct packed {
    device_t device;
    vmid_t   vmid;
    level_t  level;
    vpn_t    vpn;
    ppn_t    table_ppn;
  } s1w_entry_t;

  typedef struct packed {
    vmid_t      vmid;
    page_size_e size;
    vpn_t       vpn;
    ppn_t       ppn;
    perm_t      perm;
  } s2_entry_t;

  // IOVA page bits that select a table of this level
  function automatic vpn_t table_key_mask(level_t level);
    unique case (level)
      2'd1:    return {{INDEX_BITS{1'b1}}, {(VPN_WIDTH - INDEX_BITS) {1'b0}}};
      2'd2:    return {{(2 * INDEX_BITS) {1'b1}}, {(VPN_WIDTH - 2 * INDEX_BITS) {1'b0}}};
      2'd3:    return {{(3 * INDEX_BITS) {1'b1}}, {(VPN_WIDTH - 3 * INDEX_BITS) {1'b0}}};
      default: return '0;
    endcase
  endfunction

  // Input page bits that a leaf of this size compares
  function automatic vpn_t page_mask(page_size_e size);
    unique case (size)
      PAGE_1G: return {{(VPN_WIDTH - 2 * INDEX_BITS) {1'b1}}, {(2 * INDEX_BITS) {1'b0}}};
      PAGE_2M: return {{(VPN_WIDTH - INDEX_BITS) {1'b1}}, {INDEX_BITS{1'b0}}};
      default: return '1;
    endcase
  endfunction

endpackage
