// ============================================================================
// agl_rd_arq.sv : AR acceptance, AR queue and ordering gate
// ============================================================================

`include "agl_assert.svh"

module agl_rd_arq
  import agl_pkg::*;
#(
    parameter int unsigned AR_QUEUE = 128,
    localparam int unsigned RAM_ADDR_WIDTH = $clog2(MAX_AR_QUEUE)
) (
    input logic clk_i,
    input logic rst_ni,

    input  axi_id_t         s_axi_arid_i,
    input  axi_addr_t       s_axi_araddr_i,
    input  logic      [7:0] s_axi_arlen_i,
    input  logic      [2:0] s_axi_arsize_i,
    input  logic      [1:0] s_axi_arburst_i,
    input  logic            s_axi_arvalid_i,
    output logic            s_axi_arready_o,

    input logic         ar_block_next_i,
    input order_stamp_t order_stamp_i,
    input seq_t         commit_seq_i,
    input contain_t     contain_i,

    output logic                      arq_we_o,
    output logic [RAM_ADDR_WIDTH-1:0] arq_waddr_o,
    output logic [ARQ_WORD_WIDTH-1:0] arq_wdata_o,
    output logic                      arq_re_o,
    output logic [RAM_ADDR_WIDTH-1:0] arq_raddr_o,
    input  logic [ARQ_WORD_WIDTH-1:0] arq_rdata_i,

    output logic            gate_valid_o,
    input  logic            gate_ready_i,
    output axi_id_t         gate_id_o,
    output axi_addr_t       gate_addr_o,
    output logic      [7:0] gate_len_o,
    output logic      [2:0] gate_size_o,
    output logic      [1:0] gate_burst_o,
    output age_t            gate_age_o,
    output logic            gate_contained_o,

    output logic seq_hold_o,
    output logic seq_hold_edge_o,

    output logic [1:0] age_phase_o,
    output logic       empty_o
);

  // ==========================================================================
  // Entry formats
  // ==========================================================================

  typedef struct packed {
    logic       epoch;
    age_t       age;
    seq_t       seq;
    logic [1:0] burst;
    logic [2:0] size;
    logic [7:0] len;
    axi_addr_t  addr;
    axi_id_t    id;
  } ar_entry_t;

  typedef struct packed {
    logic       contained;
    seq_t       seq;
    age_t       age;
    logic [1:0] burst;
    logic [2:0] size;
    logic [7:0] len;
    axi_addr_t  addr;
    axi_id_t    id;
  } ar_pass_t;

  localparam int unsigned ENTRY_WIDTH = $bits(ar_entry_t);
  localparam int unsigned PASS_WIDTH = $bits(ar_pass_t);
  localparam int unsigned PTR_WIDTH = (AR_QUEUE > 1) ? $clog2(AR_QUEUE) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(AR_QUEUE + 1);
  localparam int unsigned PF_DEPTH = 3;
  localparam int unsigned PF_COUNT_WIDTH = $clog2(PF_DEPTH + 1);

  // ==========================================================================
  // AR acceptance
  // ==========================================================================
  // The stamp is taken with the request in its acceptance cycle, so an AW
  // accepted in the same cycle is already counted by order_stamp_i.

  ar_entry_t accept_entry;
  logic      in_valid;
  logic      in_ready;
  ar_entry_t in_entry;
  logic      read_epoch_q;
  logic      clear_hold;
  logic      skid_in_valid;
  logic      advance;
  logic      clear_pending_d;
  logic      accept_en;

  always_comb begin
    accept_entry       = '0;
    accept_entry.id    = s_axi_arid_i;
    accept_entry.addr  = s_axi_araddr_i;
    accept_entry.len   = s_axi_arlen_i;
    accept_entry.size  = s_axi_arsize_i;
    accept_entry.burst = s_axi_arburst_i;
    accept_entry.seq   = order_stamp_i.strict_seq;
    accept_entry.age   = order_stamp_i.age;
    accept_entry.epoch = read_epoch_q;
  end

  // A clear that closes a window is taken in the cycle of its APB write, so
  // the top passes it in with ar_block_next_i, and ARREADY is low in the
  // cycle after. The hold then lasts while older reads still wait.
  assign skid_in_valid = s_axi_arvalid_i && s_axi_arready_o;
  assign accept_en     = !ar_block_next_i && !clear_pending_d;

  agl_skid #(
      .WIDTH(ENTRY_WIDTH)
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s_axi_arvalid_i),
      .ready_o    (s_axi_arready_o),
      .accept_en_i(accept_en),
      .data_i     (accept_entry),
      .valid_o    (in_valid),
      .ready_i    (in_ready),
      .data_o     (in_entry)
  );

  // ==========================================================================
  // Queue RAM pointers
  // ==========================================================================

  logic [     PTR_WIDTH-1:0] wr_ptr_q;
  logic [     PTR_WIDTH-1:0] rd_ptr_q;
  logic [   COUNT_WIDTH-1:0] ram_count_q;
  logic                      ram_empty;
  logic                      ram_full;
  logic                      read_pending_q;
  logic [PF_COUNT_WIDTH-1:0] pf_count;
  logic                      pf_space;
  logic                      push;
  logic                      bypass;
  logic                      ram_write;
  logic                      ram_read;

  function automatic logic [PTR_WIDTH-1:0] next_ptr(logic [PTR_WIDTH-1:0] ptr);
    return (ptr == PTR_WIDTH'(AR_QUEUE - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign ram_empty = (ram_count_q == '0);
  assign ram_full = (ram_count_q == COUNT_WIDTH'(AR_QUEUE));
  assign in_ready = !ram_full;
  assign push = in_valid && in_ready;

  // Prefetch room counts the read in flight and ignores this cycle's pop
  assign pf_space  = ({1'b0, pf_count} + (PF_COUNT_WIDTH + 1)'(read_pending_q))
                     < (PF_COUNT_WIDTH + 1)'(PF_DEPTH);

  // An AR that finds the RAM empty goes straight into the prefetch stage.
  // The RAM never reads the word being written, because a read needs an
  // entry that was written in an earlier cycle.
  assign bypass = push && ram_empty && !read_pending_q && pf_space;
  assign ram_write = push && !bypass;
  assign ram_read = !ram_empty && pf_space;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q    <= ram_count_q + COUNT_WIDTH'(ram_write) - COUNT_WIDTH'(ram_read);
      read_pending_q <= ram_read;
    end
  end

  assign arq_we_o    = ram_write;
  assign arq_waddr_o = RAM_ADDR_WIDTH'(wr_ptr_q);
  assign arq_wdata_o = ARQ_WORD_WIDTH'(in_entry);
  assign arq_re_o    = ram_read;
  assign arq_raddr_o = RAM_ADDR_WIDTH'(rd_ptr_q);

  // ==========================================================================
  // Head prefetch
  // ==========================================================================

  logic      pf_push;
  ar_entry_t pf_push_entry;
  logic      pf_pop;
  logic      pf_empty;
  logic      pf_full;
  ar_entry_t head;

  assign pf_push       = bypass || read_pending_q;
  assign pf_push_entry = read_pending_q ? ar_entry_t'(arq_rdata_i[ENTRY_WIDTH-1:0]) : in_entry;

  agl_fifo #(
      .WIDTH(ENTRY_WIDTH),
      .DEPTH(PF_DEPTH)
  ) u_prefetch (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pf_push),
      .data_i (pf_push_entry),
      .full_o (pf_full),
      .pop_i  (pf_pop),
      .data_o (head),
      .empty_o(pf_empty),
      .count_o(pf_count)
  );

  // ==========================================================================
  // Read epochs
  // ==========================================================================
  // Each AR is tagged with the read epoch, which advances at a clear. Reads
  // of the previous epoch are judged by the first number of the window that
  // closed it, and a window never starts below an earlier one, so that one
  // number covers every later window too. Reads of the current epoch are
  // judged by the live window, or by the saved first number while a clear
  // waits to advance the epoch. A clear that finds previous-epoch reads
  // still waiting holds AR acceptance until they have passed the gate, so
  // no more than two epochs are ever waiting.

  localparam int unsigned WAIT_WIDTH = $clog2(AR_QUEUE + PF_DEPTH + 4);

  typedef logic [WAIT_WIDTH-1:0] wait_count_t;

  logic        contain_epoch_q;
  logic        clear_seen;
  logic        clear_pending_q;
  seq_t        current_first_q;
  seq_t        current_first;
  logic        current_window;
  seq_t        previous_first_q;
  wait_count_t wait_count_q    [2];

  assign clear_seen     = (contain_i.epoch != contain_epoch_q);
  assign clear_hold     = clear_seen || clear_pending_q;
  assign advance        = clear_hold && (wait_count_q[!read_epoch_q] == '0);
  assign clear_pending_d = clear_hold && !advance;
  assign current_first  = clear_pending_q ? current_first_q : contain_i.first_seq;
  assign current_window = clear_hold || contain_i.open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_epoch_q  <= 1'b0;
      clear_pending_q  <= 1'b0;
      read_epoch_q     <= 1'b0;
      current_first_q  <= '0;
      previous_first_q <= '0;
    end else begin
      contain_epoch_q <= contain_i.epoch;
      clear_pending_q <= clear_pending_d;
      if (!clear_pending_q) begin
        current_first_q <= contain_i.first_seq;
      end
      if (advance) begin
        read_epoch_q     <= !read_epoch_q;
        previous_first_q <= current_first;
      end
    end
  end

  // Waiting reads per epoch tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q[0] <= '0;
      wait_count_q[1] <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        wait_count_q[e] <= wait_count_q[e]
                           + wait_count_t'(skid_in_valid && (read_epoch_q == 1'(e)))
                           - wait_count_t'(pf_pop && (head.epoch == 1'(e)));
      end
    end
  end

  // ==========================================================================
  // Ordering gate
  // ==========================================================================

  logic     head_ordered;
  logic     head_current;
  logic     head_current_window;
  logic     head_previous_window;
  logic     head_contained;
  logic     pass_ready;
  ar_pass_t pass_entry;

  assign head_ordered         = seq_ge(commit_seq_i, head.seq);
  assign head_current         = (head.epoch == read_epoch_q);
  assign head_current_window  = current_window && seq_ge(head.seq, current_first);
  assign head_previous_window = seq_ge(head.seq, previous_first_q);
  assign head_contained       = head_current ? head_current_window : head_previous_window;

  // A contained read is answered without data, so it need not wait
  assign pf_pop = !pf_empty && (head_ordered || head_contained) && pass_ready;

  always_comb begin
    pass_entry           = '0;
    pass_entry.id        = head.id;
    pass_entry.addr      = head.addr;
    pass_entry.len       = head.len;
    pass_entry.size      = head.size;
    pass_entry.burst     = head.burst;
    pass_entry.seq       = head.seq;
    pass_entry.age       = head.age;
    pass_entry.contained = head_contained;
  end

  logic     gate_valid;
  ar_pass_t gate_entry;

  agl_skid #(
      .WIDTH(PASS_WIDTH)
  ) u_pass_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (pf_pop),
      .ready_o    (pass_ready),
      .accept_en_i(1'b1),
      .data_i     (pass_entry),
      .valid_o    (gate_valid),
      .ready_i    (gate_ready_i),
      .data_o     (gate_entry)
  );

  assign gate_valid_o     = gate_valid;
  assign gate_id_o        = gate_entry.id;
  assign gate_addr_o      = gate_entry.addr;
  assign gate_len_o       = gate_entry.len;
  assign gate_size_o      = gate_entry.size;
  assign gate_burst_o     = gate_entry.burst;
  assign gate_age_o       = gate_entry.age;
  assign gate_contained_o = gate_entry.contained;

  assign empty_o          = !in_valid && ram_empty && !read_pending_q && pf_empty && !gate_valid;

  // ==========================================================================
  // Sequence hold
  // ==========================================================================
  // Stamps and window numbers are compared modulo 2^16, so AW acceptance
  // stops while the accepted strict sequence is HOLD_DISTANCE or more ahead
  // of the oldest queued stamp or of an open window's first number minus
  // one. The references reach the compare two cycles late, which is safe
  // because the oldest stamp never moves back and a new window starts within
  // B_SLOTS of the accepted sequence.

  localparam seq_t HOLD_DISTANCE = seq_t'(1) << (SEQ_WIDTH - 2);

  logic queued;
  seq_t oldest_stamp;
  seq_t oldest_q;
  seq_t oldest_d;
  seq_t accepted_q;
  logic window_open_q;
  seq_t window_base_q;
  logic strict_accept;
  seq_t read_distance;
  seq_t window_distance;
  logic seq_hold_q;
  logic seq_hold_edge_q;
  logic seq_hold_d;
  logic seq_hold_edge_d;

  function automatic logic distance_far(seq_t distance, logic step);
    return (distance >= HOLD_DISTANCE) || (step && (distance == HOLD_DISTANCE - seq_t'(1)));
  endfunction

  function automatic logic distance_edge(seq_t distance, logic step);
    return distance == (HOLD_DISTANCE - seq_t'(1) - seq_t'(step));
  endfunction

  // Oldest queued read, which is never hidden in the RAM alone
  assign queued = gate_valid || !pf_empty || read_pending_q || in_valid;
  assign oldest_stamp = gate_valid ? gate_entry.seq :
                        !pf_empty ? head.seq :
                        read_pending_q ? pf_push_entry.seq : in_entry.seq;
  assign oldest_d = queued ? oldest_stamp : order_stamp_i.strict_seq;

  // The accepted sequence steps by at most one, so bit 0 shows a strict AW
  assign strict_accept   = order_stamp_i.strict_seq[0] ^ accepted_q[0];
  assign read_distance   = accepted_q - oldest_q;
  assign window_distance = accepted_q - window_base_q;

  assign seq_hold_d      = distance_far(read_distance, strict_accept) ||
                           (window_open_q && distance_far(window_distance, strict_accept));
  assign seq_hold_edge_d = distance_edge(read_distance, strict_accept) ||
                           (window_open_q && distance_edge(window_distance, strict_accept));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q        <= '0;
      accepted_q      <= '0;
      window_open_q   <= 1'b0;
      window_base_q   <= '0;
      seq_hold_q      <= 1'b0;
      seq_hold_edge_q <= 1'b0;
    end else begin
      oldest_q        <= oldest_d;
      accepted_q      <= order_stamp_i.strict_seq;
      window_open_q   <= contain_i.open;
      window_base_q   <= contain_i.first_seq - seq_t'(1);
      seq_hold_q      <= seq_hold_d;
      seq_hold_edge_q <= seq_hold_edge_d;
    end
  end

  assign seq_hold_o      = seq_hold_q;
  assign seq_hold_edge_o = seq_hold_edge_q;

  // ==========================================================================
  // Age phases
  // ==========================================================================
  // Reads are counted by age bit 14 from the AR handshake until they leave
  // the gate, so an entry in the RAM needs no read port of its own.

  localparam int unsigned PHASE_BIT = AGE_WIDTH - 2;
  localparam int unsigned HELD_WIDTH = $clog2(AR_QUEUE + PF_DEPTH + 6);

  typedef logic [HELD_WIDTH-1:0] held_count_t;

  held_count_t held_count_q[2];
  logic        gate_leave;

  assign gate_leave = gate_valid && gate_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q[0] <= '0;
      held_count_q[1] <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        held_count_q[p] <= held_count_q[p]
            + held_count_t'(skid_in_valid && (order_stamp_i.age[PHASE_BIT] == 1'(p)))
            - held_count_t'(gate_leave && (gate_entry.age[PHASE_BIT] == 1'(p)));
      end
    end
  end

  assign age_phase_o = {held_count_q[1] != '0, held_count_q[0] != '0};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic unused_pf_full;
  logic unused_rdata_pad;
  logic unused_closed_window;

  assign unused_pf_full       = pf_full;
  assign unused_rdata_pad     = ^arq_rdata_i;
  assign unused_closed_window = contain_i.closed ^ (^contain_i.last_seq);

`ifndef SYNTHESIS
  seq_t last_seq_q;
  logic last_seq_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seq_valid_q <= 1'b0;
      last_seq_q       <= '0;
    end else if (push) begin
      last_seq_valid_q <= 1'b1;
      last_seq_q       <= in_entry.seq;
    end
  end

  `AGL_ASSERT(a_queue_no_overflow, ram_write |-> !ram_full)
  `AGL_ASSERT(a_prefetch_no_overflow, pf_push |-> !pf_full)
  // The last pushed stamp is still queued only while the queue behind the
  // skid holds an entry, and only then does the order of the two compare.
  logic behind_queued;

  assign behind_queued = !ram_empty || read_pending_q || !pf_empty || gate_valid;

  `AGL_ASSERT(a_stamp_monotonic, push && last_seq_valid_q && behind_queued |-> seq_ge(
                                 in_entry.seq, last_seq_q))
  `AGL_ASSERT(a_gate_ordered, gate_valid && gate_ready_i && !gate_entry.contained |-> seq_ge(
                              commit_seq_i, gate_entry.seq))
  `AGL_ASSERT(a_no_read_of_write, !(arq_we_o && arq_re_o && (arq_waddr_o == arq_raddr_o)))
  `AGL_ASSERT_KNOWN(a_head_known, !pf_empty, head)
  `AGL_COVER(c_gate_blocked, !pf_empty && !head_ordered && !head_contained)
  `AGL_COVER(c_queue_full, ram_full)
  `AGL_COVER(c_contained, pf_pop && head_contained)

  // Containment rule worked out from the window events alone. Each AR
  // records how many windows had closed when it was accepted, and at the
  // gate it must fail exactly when a window not yet closed then starts at or
  // below its stamp.
  seq_t        ref_first_q   [$];
  int unsigned ref_closed_q;
  int unsigned ref_closed_now;
  int unsigned ref_accept_q  [$];
  logic        ref_open_q;
  logic        ref_contained;

  assign ref_closed_now = ref_closed_q + 32'(clear_seen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_first_q.delete();
      ref_accept_q.delete();
      ref_closed_q <= 0;
      ref_open_q   <= 1'b0;
    end else begin
      ref_open_q <= contain_i.open;
      if (contain_i.open && !ref_open_q) begin
        ref_first_q.push_back(contain_i.first_seq);
      end
      ref_closed_q <= ref_closed_now;
      if (pf_pop) begin
        void'(ref_accept_q.pop_front());
      end
      if (skid_in_valid) begin
        ref_accept_q.push_back(ref_closed_now);
      end
    end
  end

  always_comb begin
    ref_contained = 1'b0;
    if (ref_accept_q.size() != 0) begin
      for (int unsigned k = ref_accept_q[0]; k < ref_first_q.size(); k++) begin
        ref_contained |= seq_ge(head.seq, ref_first_q[k]);
      end
      if (contain_i.open && !ref_open_q) begin
        ref_contained |= seq_ge(head.seq, contain_i.first_seq);
      end
    end
  end

  logic waiting;

  assign waiting = in_valid || !ram_empty || read_pending_q || !pf_empty;

  `AGL_ASSERT(a_gate_matches_rule, pf_pop |-> head_contained == ref_contained)
  `AGL_ASSERT(a_window_counts, ref_closed_q <= ref_first_q.size())
  `AGL_ASSERT(a_hold_blocks_ar, clear_hold |-> !s_axi_arready_o)
  `AGL_ASSERT(a_wait_count_no_underflow, pf_pop |-> wait_count_q[head.epoch] != '0)
  `AGL_ASSERT(a_wait_count_empty, !waiting |-> wait_count_q[0] == '0 && wait_count_q[1] == '0)
  // Measured back from the accepted sequence, because the two first numbers
  // can lie 2^15 apart while reads of the previous epoch wait.
  seq_t accepted_next;

  assign accepted_next = order_stamp_i.strict_seq + seq_t'(1);

  `AGL_ASSERT(a_first_order, wait_count_q[!read_epoch_q] != '0 |->
                             seq_t'(accepted_next - previous_first_q) >=
                             seq_t'(accepted_next - current_first))

  // Sequence hold bounds
  `AGL_ASSERT(a_head_visible, !ram_empty |-> !pf_empty || read_pending_q)
  `AGL_ASSERT(a_stamp_distance, queued |-> seq_t'(order_stamp_i.strict_seq - oldest_stamp) <=
                                HOLD_DISTANCE)
  `AGL_ASSERT(a_window_distance, contain_i.open |-> seq_t'(accepted_next - contain_i.first_seq) <=
                                 HOLD_DISTANCE)
  `AGL_ASSERT(a_commit_distance, seq_t'(order_stamp_i.strict_seq - commit_seq_i) < HOLD_DISTANCE)
  `AGL_ASSERT(a_commit_stamp_distance, queued |->
                                       seq_t'(commit_seq_i - oldest_stamp) <= HOLD_DISTANCE ||
                                       seq_t'(oldest_stamp - commit_seq_i) <= HOLD_DISTANCE)
  `AGL_ASSERT(a_oldest_reference, queued |-> seq_t'(oldest_stamp - oldest_q) <= HOLD_DISTANCE)
  `AGL_ASSERT(a_held_count_empty, empty_o |-> (held_count_q[0] == '0) && (held_count_q[1] == '0))
  `AGL_COVER(c_seq_hold, seq_hold_q)
  `AGL_COVER(c_previous_contained, pf_pop && !head_current && head_contained)
  `AGL_COVER(c_previous_ordered, pf_pop && !head_current && !head_contained)
  `AGL_COVER(c_clear_held, clear_pending_q && !advance)
  `AGL_COVER(c_clear_during_hold, clear_pending_q && clear_seen)
`endif

endmodule
