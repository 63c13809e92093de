// ============================================================================
// agl_wr_contain.sv : strict-sequence containment window
// ============================================================================

`include "agl_assert.svh"

module agl_wr_contain
  import agl_pkg::*;
#(
    parameter int unsigned CHECKS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic select_last_i,
    input seq_t select_seq_i,

    input logic fail_strict_i,
    input seq_t fail_seq_i,
    input logic fail_relaxed_i,

    input logic clear_i,
    input seq_t clear_seq_i,

    input  seq_t check_seq_i[CHECKS],
    output logic contained_o[CHECKS],

    output contain_t contain_o
);

  // ==========================================================================
  // Registers
  // ==========================================================================

  contain_t window_q;
  contain_t window_d;
  logic     drain_q;
  logic     drain_d;
  seq_t     select_seq_q;
  seq_t     select_seq_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q     <= '0;
      drain_q      <= 1'b0;
      select_seq_q <= '0;
    end else begin
      window_q     <= window_d;
      drain_q      <= drain_d;
      select_seq_q <= select_seq_d;
    end
  end

  // ==========================================================================
  // Selected strict sequence
  // ==========================================================================
  // Tracks commit_seq at select time. The pipeline behind select is in
  // order, so this is the value commit_seq will hold when a line selected now
  // retires.

  assign select_seq_d = select_last_i ? select_seq_i : select_seq_q;

  // ==========================================================================
  // Open, close and drain
  // ==========================================================================

  always_comb begin
    logic open_request;
    seq_t open_seq;
    logic extend;

    window_d = window_q;
    drain_d = drain_q;

    // A failed relaxed line is selected only as the head, so every older
    // strict line has been selected and the window starts at the next one.
    open_request = fail_strict_i || fail_relaxed_i;
    open_seq = fail_strict_i ? fail_seq_i : select_seq_q + seq_t'(1);

    // A new window that starts inside or right after the closed one keeps
    // the old first number, so reads stamped in the old window still fail.
    extend = window_q.closed && seq_ge(open_seq, window_q.first_seq) &&
        seq_ge(window_q.last_seq + seq_t'(1), open_seq);

    if (window_q.open) begin
      if (clear_i) begin
        window_d.open     = 1'b0;
        window_d.closed   = 1'b1;
        window_d.epoch    = ~window_q.epoch;
        window_d.last_seq = clear_seq_i;
        drain_d           = !seq_ge(select_seq_d, clear_seq_i);
      end
    end else if (open_request) begin
      window_d.open      = 1'b1;
      window_d.closed    = 1'b0;
      window_d.first_seq = extend ? window_q.first_seq : open_seq;
      drain_d            = 1'b0;
    end else if (drain_q && select_last_i && seq_ge(select_seq_i, window_q.last_seq)) begin
      drain_d = 1'b0;
    end
  end

  assign contain_o = window_q;

  // ==========================================================================
  // Window check
  // ==========================================================================
  // drain_q limits the closed window to lines not yet selected, so a
  // sequence number that wraps round into it much later is not failed.

  always_comb begin
    for (int unsigned c = 0; c < CHECKS; c++) begin
      contained_o[c] = seq_ge(check_seq_i[c], window_q.first_seq) &&
          (window_q.open || (drain_q && seq_ge(window_q.last_seq, check_seq_i[c])));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_open_closed_exclusive, !(window_q.open && window_q.closed))
  `AGL_ASSERT(a_one_fail_kind, !(fail_strict_i && fail_relaxed_i))
  `AGL_ASSERT(a_select_seq_monotonic, seq_ge(select_seq_d, select_seq_q))
  `AGL_ASSERT(a_drain_only_closed, drain_q |-> window_q.closed)

endmodule
