// ============================================================================
// agl_mmu_walk_step.sv : walk cache key and step evaluation
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_walk_step
  import agl_mmu_pkg::*;
  import agl_mmu_walk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup stage
    input  logic           key_valid_i,
    input  walk_state_t    key_state_i,
    input  walk_data_t     key_data_i,
    output logic           lookup_valid_o,
    output wcache_lookup_t lookup_o,

    // Evaluation stage
    input logic           eval_valid_i,
    input walk_state_t    state_i,
    input walk_data_t     data_i,
    input logic           looked_up_i,
    input wcache_result_t result_i,
    input pa_t            ctx_addr_i,
    input dct_limit_t     dct_limit_i,
    input logic           fill_allowed_i,
    input logic           epoch_i,

    output walk_state_t  next_o,
    output logic         pass_o,
    output logic         read_o,
    output logic         done_o,
    output walk_result_t result_o,
    output logic         fill_valid_o,
    output wcache_fill_t fill_o
);

  // ==========================================================================
  // Lookup key
  // ==========================================================================
  // The data steps look up the stage-2 TLB ahead of their checks, for the
  // page that the returned PTE or context leads to. The evaluation uses the
  // result only where that page is the one it translates.

  context_raw_t key_raw;
  pte_t         key_pte;
  logic         key_s1_on;

  assign key_raw   = context_raw_t'(key_data_i.words);
  assign key_pte   = pte_t'(key_data_i.words[0]);
  assign key_s1_on = key_raw.s1_mode != MODE_OFF;

  always_comb begin
    lookup_valid_o  = 1'b0;
    lookup_o        = '0;
    lookup_o.device = key_state_i.device;
    lookup_o.vmid   = key_state_i.ctx.vmid;
    lookup_o.vpn    = key_state_i.iova[PA_WIDTH-1:PAGE_OFFSET_WIDTH];

    unique case (key_state_i.step)
      STEP_CONTEXT: begin
        lookup_valid_o = 1'b1;
        lookup_o.kind  = WC_CONTEXT;
      end

      STEP_S1_CACHE: begin
        lookup_valid_o = 1'b1;
        lookup_o.kind  = WC_STAGE1;
      end

      STEP_S2_CACHE: begin
        lookup_valid_o = 1'b1;
        lookup_o.kind  = WC_STAGE2;
        lookup_o.vpn   = key_state_i.ipa[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
      end

      STEP_CTX_DATA: begin
        lookup_valid_o = (key_raw.s2_mode != MODE_OFF) && !(key_s1_on && key_state_i.early_hit);
        lookup_o.kind  = WC_STAGE2;
        lookup_o.vmid  = key_raw.vmid;
        if (key_s1_on) begin
          lookup_o.vpn = key_raw.s1_root;
        end
      end

      STEP_S1_DATA: begin
        lookup_valid_o = key_state_i.ctx.s2_mode != MODE_OFF;
        lookup_o.kind  = WC_STAGE2;
        if (is_pointer(key_pte.r, key_pte.w)) begin
          lookup_o.vpn = key_pte.ppn;
        end else begin
          lookup_o.vpn = leaf_page(
            key_pte.ppn,
            key_state_i.iova[LOW_PAGE_MSB:PAGE_OFFSET_WIDTH],
            leaf_size(
              key_state_i.s1_level)
          );
        end
      end

      default: begin
        lookup_valid_o = 1'b0;
      end
    endcase

    if (!key_valid_i) begin
      lookup_valid_o = 1'b0;
    end
  end

  // ==========================================================================
  // Evaluation
  // ==========================================================================

  context_raw_t raw;
  context_t     raw_ctx;
  logic         raw_reserved;
  logic         raw_bad;
  pte_t         pte;
  vpn_t         iova_page;
  logic         iova_high;
  level_t       next_level;
  fault_cause_e cause;

  assign raw = context_raw_t'(data_i.words);
  assign pte = pte_t'(data_i.words[0]);
  assign iova_page = state_i.iova[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
  assign iova_high = state_i.iova[IOVA_WIDTH-1:PA_WIDTH] != '0;

  // Context checks and decode
  assign raw_reserved = (raw.word0_reserved_low != '0) || (raw.word0_reserved_high != '0) ||
      (raw.s1_root_reserved_low != '0) || (raw.s1_root_reserved_high != '0) ||
      (raw.s2_root_reserved_low != '0) || (raw.s2_root_reserved_high != '0) ||
      data_i.reserved_words;
  assign raw_bad = !raw.v || raw_reserved || (raw.s1_mode == MODE_RESERVED) ||
      (raw.s2_mode == MODE_RESERVED);

  assign raw_ctx.s1_mode = raw.s1_mode;
  assign raw_ctx.s2_mode = raw.s2_mode;
  assign raw_ctx.fsup = raw.fsup;
  assign raw_ctx.vmid = raw.vmid;
  assign raw_ctx.s1_root = raw.s1_root;
  assign raw_ctx.s2_root = raw.s2_root;

  // Requests to the shared tail of the step
  logic        s1_begin;
  logic        s1_hit;
  level_t      s1_hit_level;
  ppn_t        s1_hit_table;
  logic        s2_request;
  logic        s2_request_final;
  logic        s2_request_high;
  pa_t         s2_request_ipa;
  logic        s2_leaf;
  page_size_e  s2_leaf_size;
  ppn_t        s2_leaf_ppn;
  logic        s2_leaf_r;
  logic        s2_leaf_w;
  logic        s1_only_done;
  logic        fault_valid;
  walk_fault_t fault;
  logic        ok_valid;
  page_size_e  ok_size;
  ppn_t        ok_ppn;
  perm_t       ok_perm;

  // Stage-2 TLB hit usable for this translation. The stage-2 cache step and
  // the data steps look it up in their own pass, the others take one more.
  logic        s2_looked_up;
  logic        s2_hit;
  logic        s2_hit_allowed;
  ppn_t        leaf_pa_page;

  always_comb begin
    next_o = state_i;
    pass_o = 1'b0;
    read_o = 1'b0;
    fill_valid_o = 1'b0;
    fill_o = '0;
    fill_o.epoch = epoch_i;
    fill_o.device = state_i.device;
    fill_o.vmid = state_i.ctx.vmid;

    s1_begin = 1'b0;
    s1_hit = 1'b0;
    s1_hit_level = '0;
    s1_hit_table = '0;
    s2_request = 1'b0;
    s2_request_final = 1'b0;
    s2_request_high = 1'b0;
    s2_request_ipa = '0;
    s2_leaf = 1'b0;
    s2_leaf_size = PAGE_4K;
    s2_leaf_ppn = '0;
    s2_leaf_r = 1'b0;
    s2_leaf_w = 1'b0;
    s1_only_done = 1'b0;
    fault_valid = 1'b0;
    fault = '0;
    ok_valid = 1'b0;
    ok_size = PAGE_4K;
    ok_ppn = '0;
    ok_perm = '0;
    s2_hit = 1'b0;
    s2_hit_allowed = 1'b0;
    leaf_pa_page = '0;
    next_level = state_i.s1_level + 1'b1;
    cause = CAUSE_NONE;
    s2_looked_up = (state_i.step == STEP_S2_CACHE) || (state_i.step == STEP_CTX_DATA) ||
        (state_i.step == STEP_S1_DATA);

    unique case (state_i.step)

      // Device range and context cache
      STEP_CONTEXT: begin
        if (dct_limit_t'(state_i.device) >= dct_limit_i) begin
          fault_valid = 1'b1;
          fault.cause = CAUSE_DEVICE_RANGE;
        end else if (looked_up_i && result_i.hit) begin
          next_o.ctx      = result_i.ctx;
          next_o.ctx_good = 1'b1;
          if (result_i.ctx.s1_mode != MODE_OFF) begin
            next_o.step = STEP_S1_CACHE;
            pass_o      = 1'b1;
          end else begin
            s1_only_done = 1'b1;
          end
        end else begin
          // The stage-1 walk cache is looked up while the context is read
          next_o.read_addr = ctx_addr_i;
          next_o.step      = STEP_S1_CACHE;
          read_o           = 1'b1;
          pass_o           = 1'b1;
        end
      end

      // Stage-1 walk cache, early while the context is read or after it
      STEP_S1_CACHE: begin
        if (!state_i.ctx_good) begin
          next_o.early_hit   = looked_up_i && result_i.hit;
          next_o.early_level = result_i.s1_level;
          next_o.early_table = result_i.s1_table;
          next_o.step        = STEP_CTX_DATA;
        end else begin
          s1_begin     = 1'b1;
          s1_hit       = looked_up_i && result_i.hit;
          s1_hit_level = result_i.s1_level;
          s1_hit_table = result_i.s1_table;
        end
      end

      // Stage-2 TLB for a table address or the final IPA
      STEP_S2_CACHE: begin
        s2_request       = 1'b1;
        s2_request_final = state_i.s2_final;
        s2_request_high  = state_i.ipa_high;
        s2_request_ipa   = state_i.ipa;
      end

      // Context read returned
      STEP_CTX_DATA: begin
        if (data_i.error) begin
          fault_valid = 1'b1;
          fault.cause = CAUSE_WALK_ERROR;
        end else if (raw_bad) begin
          fault_valid = 1'b1;
          fault.cause = CAUSE_CONTEXT;
        end else begin
          next_o.ctx      = raw_ctx;
          next_o.ctx_good = 1'b1;
          fill_valid_o    = fill_allowed_i;
          fill_o.kind     = WC_CONTEXT;
          fill_o.vmid     = raw_ctx.vmid;
          fill_o.ctx      = raw_ctx;
          if (raw_ctx.s1_mode != MODE_OFF) begin
            s1_begin     = 1'b1;
            s1_hit       = state_i.early_hit;
            s1_hit_level = state_i.early_level;
            s1_hit_table = state_i.early_table;
          end else begin
            s1_only_done = 1'b1;
          end
        end
      end

      // Stage-1 PTE returned
      STEP_S1_DATA: begin
        // The table of this read came through a pointer, so cache it
        if (state_i.s1_fill) begin
          fill_valid_o    = fill_allowed_i;
          fill_o.kind     = WC_STAGE1;
          fill_o.vpn      = iova_page;
          fill_o.s1_level = state_i.s1_level;
          fill_o.s1_table = state_i.read_addr[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
        end

        cause = pte_cause(pte, state_i.s1_level, 1'b0, 1'b0, state_i.kind);
        if (data_i.error) begin
          fault_valid = 1'b1;
          fault.cause = CAUSE_WALK_ERROR;
          fault.stage = STAGE_1;
          fault.level = state_i.s1_level;
        end else if (cause != CAUSE_NONE) begin
          fault_valid = 1'b1;
          fault.cause = cause;
          fault.stage = STAGE_1;
          fault.level = state_i.s1_level;
        end else if (is_pointer(pte.r, pte.w)) begin
          next_o.s1_level = next_level;
          next_o.s1_fill  = 1'b1;
          if (state_i.ctx.s2_mode != MODE_OFF) begin
            s2_request     = 1'b1;
            s2_request_ipa = pte_address(pte.ppn, iova_page, next_level);
          end else begin
            next_o.read_addr = pte_address(pte.ppn, iova_page, next_level);
            next_o.step      = STEP_S1_DATA;
            read_o           = 1'b1;
          end
        end else begin
          next_o.s1_size = leaf_size(state_i.s1_level);
          next_o.s1_perm = '{r: pte.r, w: pte.w && pte.d, u: pte.u};
          if (state_i.ctx.s2_mode != MODE_OFF) begin
            s2_request = 1'b1;
            s2_request_final = 1'b1;
            s2_request_ipa = {
              leaf_page(pte.ppn, iova_page[LOW_PAGE_WIDTH-1:0], next_o.s1_size),
              state_i.iova[PAGE_OFFSET_WIDTH-1:0]
            };
          end else begin
            ok_valid = 1'b1;
            ok_size  = next_o.s1_size;
            ok_ppn   = leaf_page(pte.ppn, iova_page[LOW_PAGE_WIDTH-1:0], next_o.s1_size);
            ok_perm  = next_o.s1_perm;
          end
        end
      end

      // Stage-2 PTE returned
      STEP_S2_DATA: begin
        cause = pte_cause(pte, state_i.s2_level, 1'b1, !state_i.s2_final, state_i.kind);

        // A leaf past the format and A checks is cached even when this
        // access lacks its permission, because a hit is checked again
        if (!data_i.error && pte.a && !is_pointer(
                pte.r, pte.w
            ) && (cause inside {CAUSE_NONE, CAUSE_PERMISSION, CAUSE_ACCESS})) begin
          fill_valid_o   = fill_allowed_i;
          fill_o.kind    = WC_STAGE2;
          fill_o.vpn     = state_i.ipa[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
          fill_o.s2_size = leaf_size(state_i.s2_level);
          fill_o.s2_ppn  = pte.ppn;
          fill_o.s2_perm = '{r: pte.r, w: pte.w && pte.d, u: 1'b0};
        end

        if (data_i.error) begin
          fault_valid     = 1'b1;
          fault.cause     = CAUSE_WALK_ERROR;
          fault.stage     = STAGE_2;
          fault.level     = state_i.s2_level;
          fault.ipa       = state_i.ipa;
          fault.ipa_final = state_i.s2_final;
        end else if (cause != CAUSE_NONE) begin
          fault_valid     = 1'b1;
          fault.cause     = cause;
          fault.stage     = STAGE_2;
          fault.level     = state_i.s2_level;
          fault.ipa       = state_i.ipa;
          fault.ipa_final = state_i.s2_final;
        end else if (is_pointer(pte.r, pte.w)) begin
          next_o.s2_level = state_i.s2_level + 1'b1;
          next_o.read_addr =
              pte_address(pte.ppn, state_i.ipa[PA_WIDTH-1:PAGE_OFFSET_WIDTH], next_o.s2_level);
          next_o.step = STEP_S2_DATA;
          read_o = 1'b1;
        end else begin
          s2_leaf      = 1'b1;
          s2_leaf_size = leaf_size(state_i.s2_level);
          s2_leaf_ppn  = pte.ppn;
          s2_leaf_r    = pte.r;
          s2_leaf_w    = pte.w && pte.d;
        end
      end

      default: begin
        next_o = state_i;
      end
    endcase

    // ========================================================================
    // Stage-1 walk start
    // ========================================================================

    if (s1_begin) begin
      if (too_wide(
              next_o.ctx.s1_mode, iova_high, state_i.iova[PA_WIDTH-1:INPUT_WIDTH_3LEVEL]
          )) begin
        fault_valid = 1'b1;
        fault.cause = CAUSE_ADDRESS_SIZE;
        fault.stage = STAGE_1;
        fault.level = start_level(next_o.ctx.s1_mode);
      end else if (s1_hit) begin
        next_o.s1_level  = s1_hit_level;
        next_o.s1_fill   = 1'b0;
        next_o.read_addr = pte_address(s1_hit_table, iova_page, s1_hit_level);
        next_o.step      = STEP_S1_DATA;
        read_o           = 1'b1;
      end else begin
        next_o.s1_level = start_level(next_o.ctx.s1_mode);
        next_o.s1_fill  = 1'b0;
        if (next_o.ctx.s2_mode != MODE_OFF) begin
          s2_request     = 1'b1;
          s2_request_ipa = pte_address(next_o.ctx.s1_root, iova_page, next_o.s1_level);
        end else begin
          next_o.read_addr = pte_address(next_o.ctx.s1_root, iova_page, next_o.s1_level);
          next_o.step      = STEP_S1_DATA;
          read_o           = 1'b1;
        end
      end
    end

    // ========================================================================
    // Stage 1 off
    // ========================================================================
    // The IOVA is the IPA, and with stage 2 off too the PA

    if (s1_only_done) begin
      next_o.s1_size = PAGE_1G;
      next_o.s1_perm = '{r: 1'b1, w: 1'b1, u: 1'b1};
      if (next_o.ctx.s2_mode != MODE_OFF) begin
        s2_request       = 1'b1;
        s2_request_final = 1'b1;
        s2_request_high  = iova_high;
        s2_request_ipa   = state_i.iova[PA_WIDTH-1:0];
      end else if (iova_high) begin
        fault_valid = 1'b1;
        fault.cause = CAUSE_ADDRESS_SIZE;
      end else begin
        ok_valid = 1'b1;
        ok_size  = PAGE_1G;
        ok_ppn   = iova_page;
        ok_perm  = next_o.s1_perm;
      end
    end

    // ========================================================================
    // Stage-2 translation
    // ========================================================================
    // From a usable stage-2 TLB hit of this pass, else a walk from the root

    if (s2_request && !s2_looked_up) begin
      next_o.ipa      = s2_request_ipa;
      next_o.ipa_high = s2_request_high;
      next_o.s2_final = s2_request_final;
      next_o.step     = STEP_S2_CACHE;
      pass_o          = 1'b1;
    end

    if (s2_request && s2_looked_up) begin
      next_o.ipa = s2_request_ipa;
      next_o.ipa_high = s2_request_high;
      next_o.s2_final = s2_request_final;

      s2_hit_allowed  = s2_request_final ? (state_i.kind.write ? result_i.s2_perm.w
                                                                : result_i.s2_perm.r)
                                         : result_i.s2_perm.r;
      s2_hit = looked_up_i && result_i.hit && s2_hit_allowed;

      if (too_wide(
              next_o.ctx.s2_mode, s2_request_high, s2_request_ipa[PA_WIDTH-1:INPUT_WIDTH_3LEVEL]
          )) begin
        fault_valid     = 1'b1;
        fault.cause     = CAUSE_ADDRESS_SIZE;
        fault.stage     = STAGE_2;
        fault.level     = start_level(next_o.ctx.s2_mode);
        fault.ipa       = s2_request_ipa;
        fault.ipa_final = s2_request_final;
      end else if (s2_hit) begin
        s2_leaf      = 1'b1;
        s2_leaf_size = result_i.s2_size;
        s2_leaf_ppn  = result_i.s2_ppn;
        s2_leaf_r    = result_i.s2_perm.r;
        s2_leaf_w    = result_i.s2_perm.w;
      end else begin
        next_o.s2_level = start_level(next_o.ctx.s2_mode);
        next_o.read_addr = pte_address(
            next_o.ctx.s2_root, s2_request_ipa[PA_WIDTH-1:PAGE_OFFSET_WIDTH], next_o.s2_level);
        next_o.step = STEP_S2_DATA;
        read_o = 1'b1;
      end
    end

    // Stage-2 leaf: read the stage-1 PTE, or finish
    if (s2_leaf) begin
      leaf_pa_page =
          leaf_page(s2_leaf_ppn, next_o.ipa[LOW_PAGE_MSB:PAGE_OFFSET_WIDTH], s2_leaf_size);
      if (!next_o.s2_final) begin
        next_o.read_addr = {leaf_pa_page, next_o.ipa[PAGE_OFFSET_WIDTH-1:0]};
        next_o.step      = STEP_S1_DATA;
        read_o           = 1'b1;
      end else begin
        ok_valid = 1'b1;
        ok_size = smaller_size(next_o.s1_size, s2_leaf_size);
        ok_ppn = leaf_pa_page;
        ok_perm = '{
            r: next_o.s1_perm.r && s2_leaf_r,
            w: next_o.s1_perm.w && s2_leaf_w,
            u: next_o.s1_perm.u
        };
      end
    end

    // ========================================================================
    // Result
    // ========================================================================

    if (fault_valid) begin
      read_o = 1'b0;
      pass_o = 1'b0;
    end

    done_o        = fault_valid || ok_valid;
    result_o      = '0;
    result_o.kind = state_i.kind;
    result_o.ok   = ok_valid && !fault_valid;
    result_o.size = ok_size;
    result_o.ppn  = ok_ppn;
    result_o.perm = ok_perm;
    if (fault_valid) begin
      result_o.size     = PAGE_4K;
      result_o.ppn      = '0;
      result_o.perm     = '0;
      result_o.fault    = fault;
      result_o.suppress = next_o.ctx_good && next_o.ctx.fsup;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_one_action, eval_valid_i |-> $onehot0({read_o, done_o, pass_o && !read_o}))
  `AGL_ASSERT(a_fill_allowed, eval_valid_i && fill_valid_o |-> fill_allowed_i)
  `AGL_ASSERT(a_result_known, eval_valid_i && done_o |-> !$isunknown(result_o))

endmodule
