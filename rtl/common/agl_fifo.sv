// ============================================================================
// agl_fifo.sv : flop-based synchronous FIFO
// ============================================================================

`include "agl_assert.svh"

module agl_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_i,
    input  logic [      WIDTH-1:0] data_i,
    output logic                   full_o,
    input  logic                   pop_i,
    output logic [      WIDTH-1:0] data_o,
    output logic                   empty_o,
    output logic [COUNT_WIDTH-1:0] count_o
);

  localparam int unsigned PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [      WIDTH-1:0] mem_q    [DEPTH];
  logic [  PTR_WIDTH-1:0] rd_ptr_q;
  logic [  PTR_WIDTH-1:0] wr_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;

  function automatic logic [PTR_WIDTH-1:0] next_ptr(logic [PTR_WIDTH-1:0] ptr);
    return (ptr == PTR_WIDTH'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + COUNT_WIDTH'(push_i) - COUNT_WIDTH'(pop_i);
    end
  end

  // Storage holds data only, so it needs no reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_WIDTH'(DEPTH));
  assign count_o = count_q;

  `AGL_ASSERT(a_no_overflow, push_i |-> (!full_o || pop_i))
  `AGL_ASSERT(a_no_underflow, pop_i |-> !empty_o)

endmodule
