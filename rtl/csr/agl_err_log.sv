// ============================================================================
// agl_err_log.sv : eight-entry error log with overflow
// ============================================================================

`include "agl_assert.svh"

module agl_err_log
  import agl_pkg::*;
  import agl_csr_pkg::*;
#(
    localparam int unsigned COUNT_WIDTH = $clog2(ERR_LOG_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       event_valid_i[ERR_SOURCES],
    input err_event_t event_i      [ERR_SOURCES],
    input logic       pop_i,

    output logic       [COUNT_WIDTH-1:0] count_o,
    output err_event_t                   head_o,
    output logic                         overflow_o
);

  localparam int unsigned PTR_WIDTH = $clog2(ERR_LOG_DEPTH);
  localparam int unsigned FREE_WIDTH = COUNT_WIDTH + 1;

  err_event_t                   entry_q    [ERR_LOG_DEPTH];
  logic       [  PTR_WIDTH-1:0] rd_ptr_q;
  logic       [  PTR_WIDTH-1:0] wr_ptr_q;
  logic       [COUNT_WIDTH-1:0] count_q;

  logic                         pop;
  logic       [ FREE_WIDTH-1:0] free;
  logic       [ FREE_WIDTH-1:0] stored;
  logic                         store_valid[  ERR_SOURCES];
  logic       [  PTR_WIDTH-1:0] store_slot [  ERR_SOURCES];
  logic                         dropped;

  // ==========================================================================
  // Push and pop
  // ==========================================================================
  // Every source can push in the same cycle. Lower source numbers take the
  // earlier slots, and an event that finds no slot is counted as overflow.

  assign pop  = pop_i && (count_q != '0);
  assign free = FREE_WIDTH'(ERR_LOG_DEPTH) - FREE_WIDTH'(count_q) + FREE_WIDTH'(pop);

  always_comb begin
    stored  = '0;
    dropped = 1'b0;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      store_valid[s] = event_valid_i[s] && (stored < free);
      store_slot[s]  = wr_ptr_q + PTR_WIDTH'(stored);
      stored         = stored + FREE_WIDTH'(store_valid[s]);
      dropped        = dropped || (event_valid_i[s] && !store_valid[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_q + PTR_WIDTH'(pop);
      wr_ptr_q <= wr_ptr_q + PTR_WIDTH'(stored);
      count_q  <= count_q + COUNT_WIDTH'(stored) - COUNT_WIDTH'(pop);
    end
  end

  // Entries hold data only
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ERR_SOURCES; s++) begin
      if (store_valid[s]) begin
        entry_q[store_slot[s]] <= event_i[s];
      end
    end
  end

  // Empty log reads as zero
  assign head_o     = (count_q != '0) ? entry_q[rd_ptr_q] : '0;
  assign count_o    = count_q;
  assign overflow_o = dropped;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_count_range, count_q <= COUNT_WIDTH'(ERR_LOG_DEPTH))
  `AGL_ASSERT(a_pointers_agree, (wr_ptr_q - rd_ptr_q) == PTR_WIDTH'(count_q))
  `AGL_ASSERT(a_full_drops,
              (count_q == COUNT_WIDTH'(ERR_LOG_DEPTH)) && !pop_i && event_valid_i[0] |-> overflow_o)
  `AGL_ASSERT_KNOWN(a_head_known, count_q != '0, head_o)

  `AGL_COVER(c_two_pushes, event_valid_i[0] && event_valid_i[1] && !overflow_o)
  `AGL_COVER(c_push_pop_full, (count_q == COUNT_WIDTH'(ERR_LOG_DEPTH)) && pop_i && event_valid_i[0])

endmodule
