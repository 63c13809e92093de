// ============================================================================
// agl_wr_contain.sv : strict-sequence containment window
// ============================================================================

`include "agl_assert.svh"

module agl_wr_contain
  import agl_pkg::*;
#(
    parameter  int unsigned CHECKS      = 2,
    localparam int unsigned CHECK_WIDTH = (CHECKS > 1) ? $clog2(CHECKS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   head_strict_i,
    input  logic [CHECK_WIDTH-1:0] head_check_i,
    output logic                   head_contained_o,

    input logic select_last_i,
    input logic fail_strict_i,
    input logic fail_relaxed_i,

    input logic clear_i,
    input seq_t clear_seq_i,

    input seq_t check_seq_i[CHECKS],

    output contain_t contain_o
);

  // seq_ge written as a compare tree. It gives the same result with a
  // shorter path than the subtract, which synthesis keeps as a carry chain.
  function automatic logic seq_at_or_after(input seq_t a, input seq_t b);
    logic [SEQ_WIDTH-1:0] less;
    logic [SEQ_WIDTH-1:0] equal;
    less = ~a & b;
    equal = ~(a ^ b);
    less[SEQ_WIDTH-1] = 1'b0;
    equal[SEQ_WIDTH-1] = 1'b1;
    for (int unsigned width = SEQ_WIDTH >> 1; width >= 1; width = width >> 1) begin
      for (int unsigned k = 0; k < width; k++) begin
        less[k]  = less[2*k+1] | (equal[2*k+1] & less[2*k]);
        equal[k] = equal[2*k+1] & equal[2*k];
      end
    end
    return ~(a[SEQ_WIDTH-1] ^ b[SEQ_WIDTH-1] ^ less[0]);
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  contain_t window_q;
  contain_t window_d;
  logic     drain_q;
  logic     drain_d;
  seq_t     select_seq_q;
  seq_t     select_seq_d;
  seq_t     head_seq;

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

  assign select_seq_d = select_last_i ? head_seq : select_seq_q;

  // ==========================================================================
  // Open, close and drain
  // ==========================================================================

  // Every compare against the head's number is made for each candidate,
  // and head_check_i picks the results late.
  seq_t relaxed_open_seq;
  logic clear_after_held;
  logic clear_after_check [CHECKS];
  logic drained_check     [CHECKS];
  logic contained_check   [CHECKS];
  logic clear_after_select;
  logic drained;

  assign relaxed_open_seq = select_seq_q + seq_t'(1);

  always_comb begin
    for (int unsigned c = 0; c < CHECKS; c++) begin
      clear_after_check[c] = seq_at_or_after(check_seq_i[c], clear_seq_i);
      drained_check[c] = seq_at_or_after(check_seq_i[c], window_q.last_seq);
    end
  end

  assign clear_after_held = seq_at_or_after(select_seq_q, clear_seq_i);

  assign head_seq = check_seq_i[head_check_i];
  assign clear_after_select = clear_after_check[head_check_i];
  assign drained = drained_check[head_check_i];
  assign head_contained_o = head_strict_i && contained_check[head_check_i];

  // Next window for each event, picked by the late select flags
  contain_t window_clear;
  contain_t window_fail_strict;
  contain_t window_fail_relaxed;
  logic     drain_idle;
  logic     drain_last;

  always_comb begin
    window_clear                  = window_q;
    window_clear.open             = 1'b0;
    window_clear.closed           = 1'b1;
    window_clear.epoch            = ~window_q.epoch;
    window_clear.last_seq         = clear_seq_i;

    window_fail_strict            = window_q;
    window_fail_strict.open       = 1'b1;
    window_fail_strict.closed     = 1'b0;
    window_fail_strict.first_seq  = head_seq;

    // A failed relaxed line is selected only as the head, so every older
    // strict line has been selected and the window starts at the next one.
    // It may start inside a closed window that is still draining, and then
    // covers the rest of it.
    window_fail_relaxed           = window_q;
    window_fail_relaxed.open      = 1'b1;
    window_fail_relaxed.closed    = 1'b0;
    window_fail_relaxed.first_seq = relaxed_open_seq;
  end

  // Drain with and without a strict last line selected this cycle
  always_comb begin
    if (window_q.open) begin
      drain_idle = clear_i ? !clear_after_held : drain_q;
      drain_last = clear_i ? !clear_after_select : drain_q;
    end else begin
      drain_idle = drain_q;
      drain_last = drain_q && !drained;
    end
  end

  assign window_d = window_q.open ? (clear_i ? window_clear : window_q) :
                    fail_strict_i ? window_fail_strict :
                    fail_relaxed_i ? window_fail_relaxed : window_q;
  assign drain_d  = !window_q.open && (fail_strict_i || fail_relaxed_i) ? 1'b0 :
                    select_last_i ? drain_last : drain_idle;

  assign contain_o = window_q;

  // ==========================================================================
  // Window check
  // ==========================================================================
  // drain_q limits the closed window to lines not yet selected, so a
  // sequence number that wraps round into it much later is not failed.

  always_comb begin
    for (int unsigned c = 0; c < CHECKS; c++) begin
      contained_check[c] = seq_at_or_after(check_seq_i[c], window_q.first_seq) &&
          (window_q.open || (drain_q && seq_at_or_after(window_q.last_seq, check_seq_i[c])));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_open_closed_exclusive, !(window_q.open && window_q.closed))
  `AGL_ASSERT(a_one_fail_kind, !(fail_strict_i && fail_relaxed_i))
  `AGL_ASSERT(a_select_seq_monotonic, seq_ge(select_seq_d, select_seq_q))
  `AGL_ASSERT(a_drain_only_closed, drain_q |-> window_q.closed)
  `AGL_ASSERT(a_compare_tree, seq_at_or_after(head_seq, window_q.first_seq) == seq_ge(
              head_seq, window_q.first_seq))

  // A clear sees the window of the start of its cycle, so a window opening
  // in the same cycle survives it.
  `AGL_ASSERT(a_open_survives_clear, !window_q.open && clear_i && (fail_strict_i || fail_relaxed_i)
              |=> window_q.open)
  `AGL_COVER(c_open_meets_clear, !window_q.open && clear_i && (fail_strict_i || fail_relaxed_i))

  // A window opens just above every selected strict line, so first numbers
  // never decrease, which the read gate relies on.
  `AGL_ASSERT(a_open_above_selected, !window_q.open && window_d.open |->
              window_d.first_seq == select_seq_q + seq_t'(1))

endmodule
