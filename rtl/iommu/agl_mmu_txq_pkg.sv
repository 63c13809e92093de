// ============================================================================
// agl_mmu_txq_pkg.sv : translation queue entry states and records
// ============================================================================

package agl_mmu_txq_pkg;

  import agl_mmu_pkg::*;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  typedef enum logic [2:0] {
    ENTRY_DECIDE = 3'd0,
    ENTRY_LOOKUP = 3'd1,
    ENTRY_WALK   = 3'd2,
    ENTRY_FOLLOW = 3'd3,
    ENTRY_READY  = 3'd4,
    ENTRY_FAULT  = 3'd5
  } entry_state_e;

  // ==========================================================================
  // Records
  // ==========================================================================

  // page is the PA page when ready and the IPA page when faulted
  typedef struct packed {
    page_size_e                   size;
    ppn_t                         page;
    logic [PAGE_OFFSET_WIDTH-1:0] ipa_offset;
    fault_cause_e                 cause;
    fault_stage_e                 stage;
    level_t                       level;
    logic                         suppress;
  } entry_result_t;

  // The entry offered to the issue stage
  typedef struct packed {
    up_addr_t      info;
    entry_state_e  state;
    logic          contained;
    entry_result_t result;
  } issue_entry_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Read needs R, write needs W, unprivileged needs U
  function automatic logic permitted(logic write, logic priv, perm_t perm);
    return (write ? perm.w : perm.r) && (priv || perm.u);
  endfunction

endpackage
