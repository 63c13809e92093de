// ============================================================================
// agl_mmu_csr_contain.sv : device containment table and fallback
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_csr_contain
  import agl_mmu_pkg::*;
#(
    parameter int unsigned CONTAIN_ENTRIES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    add_valid_i,
    input device_t add_device_i,

    input logic    clear_i,
    input device_t clear_device_i,
    input logic    clear_all_i,

    input  device_t query_device_i[2],
    output logic    query_hit_o   [2],

    output logic    [CONTAIN_ENTRIES-1:0] valid_o,
    output device_t                       device_o[CONTAIN_ENTRIES],
    output logic                          all_o,
    output logic                          add_fallback_o
);

  localparam int unsigned INDEX_WIDTH = (CONTAIN_ENTRIES > 1) ? $clog2(CONTAIN_ENTRIES) : 1;

  typedef logic [CONTAIN_ENTRIES-1:0] entry_vec_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  // ==========================================================================
  // Clear
  // ==========================================================================
  // A clear sees the table as it stood at the start of its cycle, and a
  // containment of the same edge is added after it, so the device stays
  // contained.

  entry_vec_t valid_q;
  entry_vec_t valid_d;
  device_t    device_q   [CONTAIN_ENTRIES];
  logic       all_q;
  logic       all_d;
  entry_vec_t clear_vec;
  entry_vec_t kept;
  entry_vec_t add_match;
  entry_vec_t free_oh;
  index_t     free_index;
  logic       free_any;
  logic       add_new;

  always_comb begin
    for (int unsigned i = 0; i < CONTAIN_ENTRIES; i++) begin
      clear_vec[i] = clear_all_i || (clear_i && (device_q[i] == clear_device_i));
      add_match[i] = (device_q[i] == add_device_i);
    end
  end

  assign kept = valid_q & ~clear_vec;

  // ==========================================================================
  // Add
  // ==========================================================================

  agl_pick_lowest #(
      .N(CONTAIN_ENTRIES)
  ) u_pick_free (
      .vec_i   (~kept),
      .onehot_o(free_oh),
      .idx_o   (free_index),
      .any_o   (free_any)
  );

  assign add_new = add_valid_i && ((kept & add_match) == '0);
  assign valid_d = kept | ((add_new && free_any) ? free_oh : '0);
  assign all_d   = (all_q && !clear_all_i) || (add_new && !free_any);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      all_q   <= 1'b0;
      for (int unsigned i = 0; i < CONTAIN_ENTRIES; i++) begin
        device_q[i] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      all_q   <= all_d;
      for (int unsigned i = 0; i < CONTAIN_ENTRIES; i++) begin
        if (add_new && free_any && free_oh[i]) begin
          device_q[i] <= add_device_i;
        end else if (!kept[i]) begin
          device_q[i] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Query
  // ==========================================================================
  // Combinational from the registered table. A queue queries in the cycle
  // after an acceptance, so a transaction accepted at the clear's edge already
  // sees the cleared table and one accepted before it is still contained.

  for (genvar port = 0; port < 2; port++) begin : g_query
    entry_vec_t query_match;

    for (genvar i = 0; i < CONTAIN_ENTRIES; i++) begin : g_entry
      assign query_match[i] = (device_q[i] == query_device_i[port]);
    end

    assign query_hit_o[port] = ((valid_q & query_match) != '0) || all_q;
  end

  assign valid_o        = valid_q;
  assign all_o          = all_q;
  assign add_fallback_o = add_new && !free_any;

  for (genvar i = 0; i < CONTAIN_ENTRIES; i++) begin : g_device
    assign device_o[i] = device_q[i];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  function automatic logic table_holds(device_t device);
    for (int unsigned i = 0; i < CONTAIN_ENTRIES; i++) begin
      if (valid_q[i] && (device_q[i] == device)) begin
        return 1'b1;
      end
    end
    return all_q;
  endfunction

  // A device holds at most one entry
  for (genvar i = 0; i < CONTAIN_ENTRIES; i++) begin : g_unique
    for (genvar j = i + 1; j < CONTAIN_ENTRIES; j++) begin : g_pair
      `AGL_ASSERT(a_unique_device, !(valid_q[i] && valid_q[j] && (device_q[i] == device_q[j])))
    end
  end

  `AGL_ASSERT(a_free_index, free_any |-> (free_oh == (entry_vec_t'(1) << free_index)))
  `AGL_ASSERT(a_fallback_only_full, $rose(all_q) |-> $past(kept == '1))
  `AGL_ASSERT(a_add_contained, add_valid_i |=> table_holds($past(add_device_i)))
  `AGL_ASSERT_KNOWN(a_add_known, add_valid_i, add_device_i)
  `AGL_COVER(c_fallback, add_new && !free_any)
  `AGL_COVER(c_clear_meets_add, add_valid_i && clear_i && (clear_device_i == add_device_i))
  `AGL_COVER(c_clear_all_meets_add, add_valid_i && clear_all_i)

endmodule
