// ============================================================================
// agl_line_cam.sv : banked line address CAM, two-cycle lookup
// ============================================================================

`include "agl_assert.svh"

module agl_line_cam
  import agl_pkg::*;
#(
    parameter  int unsigned ENTRIES      = 256,
    parameter  int unsigned BANKS        = 4,
    localparam int unsigned IDX_BITS     = $clog2(ENTRIES),
    localparam int unsigned BANK_ENTRIES = ENTRIES / BANKS,
    localparam int unsigned BANK_BITS    = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned ENTRY_BITS   = $clog2(BANK_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      write_i,
    input logic       [IDX_BITS-1:0] write_idx_i,
    input line_addr_t                write_addr_i,

    input logic       lookup_i,
    input line_addr_t lookup_addr_i,

    input  logic [ ENTRIES-1:0] qualify_i,
    output logic                hit_o,
    output logic [IDX_BITS-1:0] hit_idx_o,
    output logic [ ENTRIES-1:0] hit_vec_o,
    output logic [ ENTRIES-1:0] match_vec_o,

    input  logic       [ ENTRIES-1:0] read_a_onehot_i,
    output line_addr_t                read_a_addr_o,
    input  logic       [IDX_BITS-1:0] read_b_idx_i,
    output line_addr_t                read_b_addr_o
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  line_addr_t addr_q[ENTRIES];

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      addr_q[write_idx_i] <= write_addr_i;
    end
  end

  // Port A is read by a one-hot select straight from a round-robin pick, as
  // one OR reduction per address bit.
  for (genvar b = 0; b < LINE_ADDR_WIDTH; b++) begin : g_read_a
    logic [ENTRIES-1:0] column;

    always_comb begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        column[e] = addr_q[e][b];
      end
    end

    assign read_a_addr_o[b] = |(column & read_a_onehot_i);
  end
  assign read_b_addr_o = addr_q[read_b_idx_i];

  // ==========================================================================
  // Cycle 1: per-bank compare
  // ==========================================================================
  // The compare sees every entry written up to the previous cycle. An entry
  // written in the lookup cycle is the lookup's own record.

  logic [BANK_ENTRIES-1:0] match_d[BANKS];
  logic [BANK_ENTRIES-1:0] match_q[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    always_comb begin
      for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
        match_d[b][e] = (addr_q[b*BANK_ENTRIES+e] == lookup_addr_i);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        match_q[b] <= '0;
      end else if (lookup_i) begin
        match_q[b] <= match_d[b];
      end
    end
  end

  // ==========================================================================
  // Cycle 2: qualify and encode
  // ==========================================================================

  function automatic logic [BANK_ENTRIES-1:0] entry_mask(int unsigned position);
    logic [BANK_ENTRIES-1:0] mask;
    for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
      mask[e] = ((e >> position) & 1) == 1;
    end
    return mask;
  endfunction

  function automatic logic [BANKS-1:0] bank_mask(int unsigned position);
    logic [BANKS-1:0] mask;
    for (int unsigned b = 0; b < BANKS; b++) begin
      mask[b] = ((b >> position) & 1) == 1;
    end
    return mask;
  endfunction

  logic [   BANKS-1:0] bank_hit;
  logic [ENTRY_BITS-1:0] bank_idx[BANKS];
  logic [BANK_BITS-1:0] hit_bank;
  logic [ENTRY_BITS-1:0] hit_entry;

  for (genvar b = 0; b < BANKS; b++) begin : g_encode
    logic [BANK_ENTRIES-1:0] qualified;

    assign qualified = match_q[b] & qualify_i[b*BANK_ENTRIES+:BANK_ENTRIES];
    assign bank_hit[b] = |qualified;
    assign hit_vec_o[b*BANK_ENTRIES+:BANK_ENTRIES] = qualified;
    assign match_vec_o[b*BANK_ENTRIES+:BANK_ENTRIES] = match_q[b];

    // OR encoder, exact while at most one entry qualifies
    for (genvar position = 0; position < ENTRY_BITS; position++) begin : g_bit
      localparam logic [BANK_ENTRIES-1:0] MASK = entry_mask(position);
      assign bank_idx[b][position] = |(qualified & MASK);
    end
  end

  // An empty bank encodes to zero, so the banks are merged by OR as well
  always_comb begin
    hit_entry = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      hit_entry = hit_entry | bank_idx[b];
    end
  end

  for (genvar position = 0; position < BANK_BITS; position++) begin : g_bank_bit
    localparam logic [BANKS-1:0] MASK = bank_mask(position);
    assign hit_bank[position] = |(bank_hit & MASK);
  end

  assign hit_o = |bank_hit;

  if (BANKS > 1) begin : g_multi_bank
    assign hit_idx_o = {hit_bank, hit_entry};
  end else begin : g_one_bank
    logic unused_bank;
    assign unused_bank = hit_bank[0];
    assign hit_idx_o   = hit_entry;
  end

endmodule
