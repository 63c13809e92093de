// ============================================================================
// agl_burst_split.sv : AXI burst walker, one beat or line per step
// ============================================================================

`include "agl_assert.svh"

module agl_burst_split
  import agl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            load_i,
    input axi_addr_t       addr_i,
    input logic      [7:0] len_i,
    input logic      [2:0] size_i,
    input logic      [1:0] burst_i,

    input logic beat_step_i,
    input logic line_step_i,

    output logic             valid_o,
    output axi_addr_t        beat_addr_o,
    output line_addr_t       line_addr_o,
    output line_mask_t       lane_mask_o,
    output logic             burst_first_o,
    output logic             burst_last_o,
    output logic             line_first_o,
    output logic             line_last_o,
    output logic       [8:0] line_beats_o,
    output logic             illegal_o,
    output logic             page_cross_o
);

  // ==========================================================================
  // Local widths
  // ==========================================================================

  localparam int unsigned BEATS_WIDTH = 9;
  localparam int unsigned WRAP_WIDTH = 10;
  localparam int unsigned PAGE_WIDTH = 12;
  localparam int unsigned MAX_SIZE = LINE_OFFSET_WIDTH;

  typedef logic [BEATS_WIDTH-1:0] beats_t;
  typedef logic [WRAP_WIDTH-1:0] wrap_mask_t;
  typedef logic [LINE_OFFSET_WIDTH-1:0] offset_t;

  // ==========================================================================
  // Burst state
  // ==========================================================================

  logic             valid_q;
  logic             valid_d;
  axi_addr_t        addr_q;
  axi_addr_t        addr_d;
  beats_t           beats_q;
  beats_t           beats_d;
  logic       [2:0] size_q;
  logic       [2:0] size_d;
  logic             wrap_q;
  logic             wrap_d;
  logic             one_line_q;
  logic             one_line_d;
  wrap_mask_t       wrap_mask_q;
  wrap_mask_t       wrap_mask_d;
  logic             illegal_q;
  logic             illegal_d;
  logic             burst_first_q;
  logic             burst_first_d;
  logic             line_first_q;
  logic             line_first_d;
  logic             page_cross_q;
  logic             page_cross_d;

  // ==========================================================================
  // Load decode
  // ==========================================================================

  logic             load_size_bad;
  logic             load_len_wrap_ok;
  logic             load_aligned;
  logic             load_illegal;
  logic             load_wrap;
  offset_t          load_size_mask;
  wrap_mask_t       load_wrap_mask;

  assign load_size_bad = size_i > 3'(MAX_SIZE);
  assign load_size_mask = offset_t'((7'd1 << size_i) - 7'd1);
  assign load_aligned = (addr_i[LINE_OFFSET_WIDTH-1:0] & load_size_mask) == '0;
  assign load_len_wrap_ok = (len_i == 8'd1) || (len_i == 8'd3) || (len_i == 8'd7) || (len_i == 8'd15);
  assign load_wrap = burst_i == AXI_BURST_WRAP;

  always_comb begin
    load_illegal = load_size_bad;
    unique case (burst_i)
      AXI_BURST_INCR: load_illegal = load_size_bad;
      AXI_BURST_WRAP: load_illegal = load_size_bad || !load_len_wrap_ok || !load_aligned;
      default:        load_illegal = 1'b1;
    endcase
  end

  // The wrap container is (len + 1) << size bytes. With len + 1 a power of
  // two, its mask is len << size with the size bits filled in.
  assign load_wrap_mask = wrap_mask_t'({len_i[3:0], 6'h3f} >> (3'(MAX_SIZE) - size_i));

  // ==========================================================================
  // Current beat
  // ==========================================================================

  offset_t          size_mask;
  offset_t          step_mask;
  offset_t          aligned_offset;
  offset_t          start_lanes;
  logic       [7:0] beat_bytes;
  line_mask_t       block_lanes;
  line_mask_t       from_lanes;
  offset_t          line_tail;
  beats_t           line_rest;
  logic             boundary;

  assign size_mask      = offset_t'((7'd1 << size_q) - 7'd1);
  assign aligned_offset = addr_q[LINE_OFFSET_WIDTH-1:0] & ~size_mask;
  assign start_lanes    = addr_q[LINE_OFFSET_WIDTH-1:0];
  assign beat_bytes     = 8'd1 << size_q;

  // Byte lanes of the beat, from its address up to the end of its size block
  assign block_lanes    = line_mask_t'((65'd1 << beat_bytes) - 65'd1) << aligned_offset;
  assign from_lanes     = ~line_mask_t'((65'd1 << start_lanes) - 65'd1);
  assign lane_mask_o    = block_lanes & from_lanes;

  // Beats left in this line, the current one included
  assign line_tail      = (~aligned_offset) >> size_q;
  assign line_rest      = beats_t'(line_tail) + beats_t'(1);

  // A wrap that fits in one line never leaves it, and a rejected burst is
  // walked at a fixed address so that it makes exactly one line.
  assign boundary       = !one_line_q && ((addr_q[LINE_OFFSET_WIDTH-1:0] | size_mask) == '1);

  assign valid_o        = valid_q;
  assign beat_addr_o    = addr_q;
  assign line_addr_o    = addr_q[ADDR_WIDTH-1:LINE_OFFSET_WIDTH];
  assign burst_first_o  = burst_first_q;
  assign burst_last_o   = beats_q == beats_t'(1);
  assign line_first_o   = line_first_q;
  assign line_last_o    = burst_last_o || boundary;
  assign illegal_o      = illegal_q;
  assign page_cross_o   = page_cross_q;

  always_comb begin
    if (one_line_q || (beats_q < line_rest)) begin
      line_beats_o = beats_q;
    end else begin
      line_beats_o = line_rest;
    end
  end

  // ==========================================================================
  // Next address
  // ==========================================================================
  // Both steps are an increment of the address with its low bits filled,
  // by the beat size for a beat step and by the line for a line step.

  logic                                any_step;
  logic                                step_done;
  logic      [           PAGE_WIDTH:0] low_sum;
  logic      [ADDR_WIDTH-1:PAGE_WIDTH] high_sum;
  axi_addr_t                           filled_addr;
  axi_addr_t                           inc_addr;
  axi_addr_t                           next_addr;
  beats_t                              step_beats;

  assign any_step = beat_step_i || line_step_i;
  assign step_mask = line_step_i ? '1 : size_mask;
  assign step_beats = line_step_i ? line_beats_o : beats_t'(1);
  assign step_done = line_step_i ? one_line_q || (beats_q <= line_rest) : burst_last_o;

  assign filled_addr = {
    addr_q[ADDR_WIDTH-1:LINE_OFFSET_WIDTH], addr_q[LINE_OFFSET_WIDTH-1:0] | step_mask
  };
  assign low_sum = {1'b0, filled_addr[PAGE_WIDTH-1:0]} + (PAGE_WIDTH + 1)'(1);
  assign high_sum    = filled_addr[ADDR_WIDTH-1:PAGE_WIDTH] + (ADDR_WIDTH - PAGE_WIDTH)'(low_sum[PAGE_WIDTH]);
  assign inc_addr = {high_sum, low_sum[PAGE_WIDTH-1:0]};

  always_comb begin
    next_addr = inc_addr;
    if (illegal_q) begin
      next_addr = addr_q;
    end else if (wrap_q) begin
      next_addr = addr_q;
      next_addr[WRAP_WIDTH-1:0] = (addr_q[WRAP_WIDTH-1:0] & ~wrap_mask_q) |
                                  (inc_addr[WRAP_WIDTH-1:0] & wrap_mask_q);
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  always_comb begin
    valid_d       = valid_q;
    addr_d        = addr_q;
    beats_d       = beats_q;
    size_d        = size_q;
    wrap_d        = wrap_q;
    one_line_d    = one_line_q;
    wrap_mask_d   = wrap_mask_q;
    illegal_d     = illegal_q;
    burst_first_d = burst_first_q;
    line_first_d  = line_first_q;
    page_cross_d  = page_cross_q;

    if (any_step) begin
      valid_d       = !step_done;
      addr_d        = next_addr;
      beats_d       = beats_q - step_beats;
      burst_first_d = 1'b0;
      line_first_d  = line_step_i || line_last_o;
      if (!wrap_q && !illegal_q && !step_done && low_sum[PAGE_WIDTH]) begin
        page_cross_d = 1'b1;
      end
    end

    if (load_i) begin
      valid_d = 1'b1;
      addr_d = addr_i;
      beats_d = beats_t'(len_i) + beats_t'(1);
      size_d = load_size_bad ? 3'(MAX_SIZE) : size_i;
      wrap_d = load_wrap;
      wrap_mask_d = load_wrap_mask;
      illegal_d = load_illegal;
      one_line_d    = load_illegal || (load_wrap && (load_wrap_mask[WRAP_WIDTH-1:LINE_OFFSET_WIDTH] == '0));
      burst_first_d = 1'b1;
      line_first_d = 1'b1;
      page_cross_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      beats_q       <= '0;
      size_q        <= '0;
      wrap_q        <= 1'b0;
      one_line_q    <= 1'b0;
      wrap_mask_q   <= '0;
      illegal_q     <= 1'b0;
      burst_first_q <= 1'b0;
      line_first_q  <= 1'b0;
      page_cross_q  <= 1'b0;
    end else begin
      valid_q       <= valid_d;
      beats_q       <= beats_d;
      size_q        <= size_d;
      wrap_q        <= wrap_d;
      one_line_q    <= one_line_d;
      wrap_mask_q   <= wrap_mask_d;
      illegal_q     <= illegal_d;
      burst_first_q <= burst_first_d;
      line_first_q  <= line_first_d;
      page_cross_q  <= page_cross_d;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_q <= addr_d;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_step_valid, any_step |-> valid_q)
  `AGL_ASSERT(a_step_one_kind, !(beat_step_i && line_step_i))
  `AGL_ASSERT(a_load_free, load_i |-> !valid_q || (any_step && step_done))
  `AGL_ASSERT(a_beats_nonzero, valid_q |-> beats_q != '0)
  `AGL_ASSERT_KNOWN(a_addr_known, valid_q, addr_q)

endmodule
