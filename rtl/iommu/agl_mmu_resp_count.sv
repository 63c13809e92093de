// ============================================================================
// agl_mmu_resp_count.sv : per-ID forwarded and drain counters
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_resp_count
  import agl_mmu_pkg::*;
#(
    parameter  int unsigned OUTSTANDING = 256,
    localparam int unsigned COUNT_WIDTH = $clog2(OUTSTANDING + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    fwd_i,
    input  axi_id_t fwd_id_i,
    input  logic    pending_i,
    output logic    room_o,

    input logic    done_i,
    input axi_id_t done_id_i,

    input  axi_id_t                   query_id_i,
    output logic    [COUNT_WIDTH-1:0] query_count_o,

    input  logic drain_load_i,
    output logic drain_nonzero_o
);

  localparam int unsigned IDS = 2 ** ID_WIDTH;
  localparam int unsigned ID_COUNT_WIDTH = $clog2(IDS + 1);

  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [ID_COUNT_WIDTH-1:0] id_count_t;
  typedef logic [IDS-1:0] id_vec_t;

  if (OUTSTANDING < 2) begin : g_outstanding_check
    $error("OUTSTANDING must be at least 2");
  end

  // ==========================================================================
  // Forwarded counters
  // ==========================================================================
  // A transaction counts from its downstream address handshake until its
  // response has had its upstream handshake.

  count_t  fwd_count_q[IDS];
  count_t  fwd_count_d[IDS];
  count_t  total_q;
  count_t  total_d;
  logic    room_one_q;
  logic    room_two_q;
  id_vec_t fwd_oh;
  id_vec_t done_oh;
  id_vec_t fwd_nonzero;
  count_t  fwd_at_fwd;
  count_t  fwd_at_done;

  assign fwd_oh  = fwd_i ? id_vec_t'(1) << fwd_id_i : '0;
  assign done_oh = done_i ? id_vec_t'(1) << done_id_i : '0;

  always_comb begin
    for (int unsigned i = 0; i < IDS; i++) begin
      if (fwd_oh[i] && !done_oh[i]) begin
        fwd_count_d[i] = fwd_count_q[i] + 1'b1;
      end else if (done_oh[i] && !fwd_oh[i]) begin
        fwd_count_d[i] = fwd_count_q[i] - 1'b1;
      end else begin
        fwd_count_d[i] = fwd_count_q[i];
      end
      fwd_nonzero[i] = (fwd_count_q[i] != '0);
    end
  end

  assign total_d = total_q + count_t'(fwd_i) - count_t'(done_i);

  // A transaction waiting in the queue's address register is not yet counted,
  // so the room for the next one takes it into account
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < IDS; i++) begin
        fwd_count_q[i] <= '0;
      end
      total_q    <= '0;
      room_one_q <= 1'b0;
      room_two_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < IDS; i++) begin
        fwd_count_q[i] <= fwd_count_d[i];
      end
      total_q    <= total_d;
      room_one_q <= (total_d < count_t'(OUTSTANDING));
      room_two_q <= (total_d < count_t'(OUTSTANDING - 1));
    end
  end

  assign room_o = pending_i ? room_two_q : room_one_q;

  // Count of the queried ID after this cycle
  assign query_count_o = fwd_count_q[query_id_i]
                       + count_t'(fwd_i && (fwd_id_i == query_id_i))
                       - count_t'(done_i && (done_id_i == query_id_i));

  // ==========================================================================
  // Nonzero counter tally
  // ==========================================================================
  // Kept one step at a time, so the drain load needs no population count
  // over every ID.

  id_count_t fwd_nonzero_q;
  id_count_t fwd_nonzero_d;
  logic      fwd_rise;
  logic      fwd_fall;

  assign fwd_at_fwd = fwd_count_q[fwd_id_i];
  assign fwd_at_done = fwd_count_q[done_id_i];
  assign fwd_rise = fwd_i && (fwd_at_fwd == '0);
  assign fwd_fall = done_i && (fwd_at_done == count_t'(1)) && !(fwd_i && (fwd_id_i == done_id_i));
  assign fwd_nonzero_d = fwd_nonzero_q + id_count_t'(fwd_rise) - id_count_t'(fwd_fall);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_nonzero_q <= '0;
    end else begin
      fwd_nonzero_q <= fwd_nonzero_d;
    end
  end

  // ==========================================================================
  // Drain counters
  // ==========================================================================
  // Loaded from the forwarded counters after this cycle's updates, so a
  // response delivered in the load cycle is not counted twice.

  count_t    drain_q         [IDS];
  count_t    drain_d         [IDS];
  id_count_t drain_nonzero_q;
  id_count_t drain_nonzero_d;
  count_t    drain_at_done;
  logic      drain_fall;
  id_vec_t   drain_nonzero;

  always_comb begin
    for (int unsigned i = 0; i < IDS; i++) begin
      if (drain_load_i) begin
        drain_d[i] = fwd_count_d[i];
      end else if (done_oh[i] && (drain_q[i] != '0)) begin
        drain_d[i] = drain_q[i] - 1'b1;
      end else begin
        drain_d[i] = drain_q[i];
      end
      drain_nonzero[i] = (drain_q[i] != '0);
    end
  end

  assign drain_at_done = drain_q[done_id_i];
  assign drain_fall = done_i && (drain_at_done == count_t'(1));
  assign drain_nonzero_d = drain_load_i ? fwd_nonzero_d : drain_nonzero_q - id_count_t'(drain_fall);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < IDS; i++) begin
        drain_q[i] <= '0;
      end
      drain_nonzero_q <= '0;
    end else begin
      for (int unsigned i = 0; i < IDS; i++) begin
        drain_q[i] <= drain_d[i];
      end
      drain_nonzero_q <= drain_nonzero_d;
    end
  end

  assign drain_nonzero_o = (drain_nonzero_d != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  function automatic logic drains_within_forwarded();
    for (int unsigned i = 0; i < IDS; i++) begin
      if (drain_q[i] > fwd_count_q[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `AGL_ASSERT(a_total_range, total_q <= count_t'(OUTSTANDING))
  `AGL_ASSERT(a_id_no_overflow, fwd_i |-> (fwd_at_fwd < count_t'(OUTSTANDING)))
  `AGL_ASSERT(a_drain_within, drains_within_forwarded())
  `AGL_ASSERT(a_no_fwd_overflow, fwd_i |-> (total_q < count_t'(OUTSTANDING)) || done_i)
  `AGL_ASSERT(a_no_fwd_underflow, done_i |-> (fwd_at_done != '0))
  `AGL_ASSERT(a_fwd_tally, int'(fwd_nonzero_q) == $countones(fwd_nonzero))
  `AGL_ASSERT(a_drain_tally, int'(drain_nonzero_q) == $countones(drain_nonzero))
  `AGL_ASSERT_KNOWN(a_fwd_known, fwd_i, fwd_id_i)
  `AGL_ASSERT_KNOWN(a_done_known, done_i, done_id_i)
  `AGL_COVER(c_room_closed, !room_o && fwd_i)
  `AGL_COVER(c_drain_load_busy, drain_load_i && (fwd_nonzero_d != '0))
  `AGL_COVER(c_load_with_done, drain_load_i && done_i)

endmodule
