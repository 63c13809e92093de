// ============================================================================
// agl_mmu_txq.sv : address translation queue of one AXI channel
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_txq
  import agl_mmu_pkg::*;
  import agl_mmu_txq_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter bit IS_WRITE = 1'b1,
    localparam int unsigned INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     up_valid_i,
    input  up_addr_t up_addr_i,
    output logic     up_ready_o,

    input logic ctrl_enable_i,
    input logic ctrl_bypass_i,
    input logic epoch_i,

    output logic        tlb_lookup_valid_o,
    output tlb_lookup_t tlb_lookup_o,
    input  tlb_result_t tlb_result_i,

    output logic                             walk_req_valid_o,
    output walk_req_t                        walk_req_o,
    output logic         [  INDEX_WIDTH-1:0] walk_req_index_o,
    output logic                             walk_req_older_o,
    input  logic         [  INDEX_WIDTH-1:0] peer_walk_index_i,
    input  logic                             walk_grant_i,
    input  logic         [WALK_ID_WIDTH-1:0] walk_grant_slot_i,
    input  logic                             walk_done_valid_i,
    input  walk_result_t                     walk_done_i,

    output logic [DEPTH-1:0] entry_valid_o,
    output logic [DEPTH-1:0] entry_strict_o,
    output logic [DEPTH-1:0] entry_alloc_o,
    output logic [DEPTH-1:0] entry_free_o,
    input  logic [DEPTH-1:0] peer_valid_i,
    input  logic [DEPTH-1:0] peer_strict_i,
    input  logic [DEPTH-1:0] peer_alloc_i,
    input  logic [DEPTH-1:0] peer_free_i,

    output logic                      contain_valid_o,
    output device_t                   contain_device_o,
    output logic    [INDEX_WIDTH-1:0] contain_index_o,
    input  logic                      peer_contain_valid_i,
    input  device_t                   peer_contain_device_i,
    input  logic    [INDEX_WIDTH-1:0] peer_contain_index_i,
    output device_t                   contain_query_device_o,
    input  logic                      contain_query_hit_i,
    input  logic                      contain_fallback_i,

    output logic        fault_valid_o,
    output fault_push_t fault_o,

    output logic       local_valid_o,
    output local_rsp_t local_o,
    input  logic       local_ready_i,

    output logic    route_valid_o,
    output wroute_t route_o,
    input  logic    route_ready_i,

    input logic fwd_room_i,

    output logic     dn_valid_o,
    output dn_addr_t dn_addr_o,
    input  logic     dn_ready_i,

    output logic old_epoch_pending_o,

    output logic evt_lookup_o,
    output logic evt_miss_o,
    output logic evt_contained_o
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  // INCR bursts, and the offset bits that AxLEN and AxSIZE can reach
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned SPAN_WIDTH = PAGE_OFFSET_WIDTH + 4;
  localparam int unsigned PAGE_BYTES = 1 << PAGE_OFFSET_WIDTH;

  typedef logic [DEPTH-1:0] entry_vec_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  function automatic index_t next_index(index_t index);
    return (index == INDEX_WIDTH'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic entry_vec_t onehot(index_t index);
    return entry_vec_t'(1) << index;
  endfunction

  // ==========================================================================
  // Entry storage
  // ==========================================================================

  entry_vec_t                        valid_q;
  entry_vec_t                        contained_q;
  entry_vec_t                        epoch_q;
  entry_vec_t                        no_join_q;
  entry_state_e                      state_q      [DEPTH];
  logic          [WALK_ID_WIDTH-1:0] slot_q       [DEPTH];
  up_addr_t                          info_q       [DEPTH];
  entry_result_t                     result_q     [DEPTH];

  entry_vec_t                        state_walk;
  entry_vec_t                        state_follow;

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      state_walk[entry]   = valid_q[entry] && (state_q[entry] == ENTRY_WALK);
      state_follow[entry] = valid_q[entry] && (state_q[entry] == ENTRY_FOLLOW);
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  logic                     up_ready_q;
  logic                     accept;
  index_t                   tail_q;
  logic   [COUNT_WIDTH-1:0] count_q;
  logic   [COUNT_WIDTH-1:0] count_d;
  logic                     leave;
  index_t                   head_index;

  assign accept     = up_valid_i && up_ready_q;
  assign up_ready_o = up_ready_q;
  assign count_d    = count_q + COUNT_WIDTH'(accept) - COUNT_WIDTH'(leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_ready_q <= 1'b0;
      tail_q     <= '0;
      count_q    <= '0;
    end else begin
      up_ready_q <= (count_d != COUNT_WIDTH'(DEPTH));
      count_q    <= count_d;
      if (accept) begin
        tail_q <= next_index(tail_q);
      end
    end
  end

  assign entry_alloc_o = accept ? onehot(tail_q) : '0;
  assign entry_free_o  = leave ? onehot(head_index) : '0;

  // ==========================================================================
  // Decide stage
  // ==========================================================================
  // The cycle after acceptance sees the control bits and the containment
  // table as they stand after the acceptance edge, so the mode, the crossing
  // check and the mark are all taken here. The IOTLB compare runs in the
  // same cycle.

  logic                           decide_valid_q;
  index_t                         decide_index_q;
  pa_t                            decide_iova_q;
  axi_len_t                       decide_len_q;
  logic          [           2:0] decide_size_q;
  logic          [           1:0] decide_burst_q;
  device_t                        decide_device_q;
  logic                           decide_priv_q;
  logic                           decide_high_q;
  logic          [SPAN_WIDTH-1:0] burst_end;
  logic                           crosses;
  logic                           high_bits;
  logic                           decide_lookup;
  entry_state_e                   decide_state;
  entry_result_t                  decide_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_valid_q <= 1'b0;
      decide_index_q <= '0;
    end else begin
      decide_valid_q <= accept;
      decide_index_q <= tail_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      decide_iova_q   <= up_addr_i.addr[PA_WIDTH-1:0];
      decide_len_q    <= up_addr_i.len;
      decide_size_q   <= up_addr_i.size;
      decide_burst_q  <= up_addr_i.burst;
      decide_device_q <= up_addr_i.device;
      decide_priv_q   <= up_addr_i.prot[0];
      decide_high_q   <= (up_addr_i.addr[IOVA_WIDTH-1:PA_WIDTH] != '0);
    end
  end

  // Offset of the last byte, counted from the start of the start page
  always_comb begin
    logic [SPAN_WIDTH-1:0] aligned;
    logic [SPAN_WIDTH-1:0] span;
    aligned = SPAN_WIDTH'(decide_iova_q[PAGE_OFFSET_WIDTH-1:0]);
    aligned = (aligned >> decide_size_q) << decide_size_q;
    span = (SPAN_WIDTH'(decide_len_q) + SPAN_WIDTH'(1)) << decide_size_q;
    burst_end = aligned + span - SPAN_WIDTH'(1);
  end

  assign crosses   = (decide_burst_q == BURST_INCR) && (burst_end >= SPAN_WIDTH'(PAGE_BYTES));
  assign high_bits = decide_high_q;

  always_comb begin
    decide_result      = '0;
    decide_result.size = PAGE_4K;
    decide_state       = ENTRY_LOOKUP;
    decide_lookup      = 1'b0;
    if (crosses) begin
      decide_state        = ENTRY_FAULT;
      decide_result.cause = CAUSE_CROSS_4K;
    end else if (ctrl_enable_i) begin
      decide_lookup = 1'b1;
    end else if (!ctrl_bypass_i) begin
      decide_state        = ENTRY_FAULT;
      decide_result.cause = CAUSE_DISABLED;
    end else if (high_bits) begin
      decide_state        = ENTRY_FAULT;
      decide_result.cause = CAUSE_ADDRESS_SIZE;
    end else begin
      decide_state       = ENTRY_READY;
      decide_result.page = decide_iova_q[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
    end
  end

  // The lookup is sent from flops, so a crossing burst looks up too and its
  // result is dropped. One with IOVA bits above 47 set is not sent and misses.
  assign tlb_lookup_valid_o     = decide_valid_q && ctrl_enable_i && !high_bits;
  assign tlb_lookup_o.device    = decide_device_q;
  assign tlb_lookup_o.vpn       = decide_iova_q[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
  assign contain_query_device_o = decide_device_q;
  assign evt_lookup_o           = decide_valid_q && decide_lookup;

  // ==========================================================================
  // Lookup result stages
  // ==========================================================================

  logic        lookup_valid_q;
  index_t      lookup_index_q;
  logic        lookup_priv_q;
  logic        check_valid_q;
  index_t      check_index_q;
  logic        check_priv_q;
  tlb_result_t check_result_q;
  logic        check_live;
  logic        check_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      check_valid_q  <= 1'b0;
    end else begin
      lookup_valid_q <= decide_valid_q && decide_lookup;
      check_valid_q  <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_index_q <= decide_index_q;
    lookup_priv_q  <= decide_priv_q;
    check_index_q  <= lookup_index_q;
    check_priv_q   <= lookup_priv_q;
    check_result_q <= tlb_result_i;
  end

  // An entry terminated by containment may have left before its check
  assign check_live = check_valid_q && valid_q[check_index_q];
  assign check_pass = check_result_q.hit && permitted(IS_WRITE, check_priv_q, check_result_q.perm);
  assign evt_miss_o = check_live && !check_pass;

  // ==========================================================================
  // Walk request
  // ==========================================================================

  index_t req_index;
  logic   grant_apply;

  agl_mmu_txq_walk #(
      .DEPTH   (DEPTH),
      .IS_WRITE(IS_WRITE)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .waiting_i    (state_walk & ~contained_q),
      .head_index_i (head_index),
      .free_i       (entry_free_o),
      .info_i       (info_q),
      .no_join_i    (no_join_q),
      .req_valid_o  (walk_req_valid_o),
      .req_o        (walk_req_o),
      .req_index_o  (req_index),
      .grant_i      (walk_grant_i),
      .grant_apply_o(grant_apply)
  );

  assign walk_req_index_o = req_index;

  // ==========================================================================
  // Walk result broadcast
  // ==========================================================================
  // A follower of another access kind takes an ok result only if its own
  // permission check passes, and otherwise walks again on a slot of its own.

  access_kind_t own_kind       [DEPTH];
  entry_vec_t   done_hit;
  entry_vec_t   done_same;
  entry_vec_t   done_permitted;
  pa_t          done_ipa       [DEPTH];

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      own_kind[entry].write = IS_WRITE;
      own_kind[entry].priv = info_q[entry].prot[0];
      done_hit[entry]        = walk_done_valid_i && state_follow[entry] &&
          (slot_q[entry] == walk_done_i.slot);
      done_same[entry] = (walk_done_i.kind == own_kind[entry]);
      done_permitted[entry] = walk_done_i.ok &&
          permitted(IS_WRITE, own_kind[entry].priv, walk_done_i.perm);
      done_ipa[entry] = walk_done_i.fault.ipa;
      if (walk_done_i.fault.ipa_final && (walk_done_i.fault.stage == STAGE_2)) begin
        done_ipa[entry][PAGE_OFFSET_WIDTH-1:0] = info_q[entry].addr[PAGE_OFFSET_WIDTH-1:0];
      end
    end
  end

  // ==========================================================================
  // Containment marks
  // ==========================================================================

  logic       mark_valid;
  device_t    mark_device;
  entry_vec_t mark_age;
  entry_vec_t mark_vec;

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      mark_vec[entry] = mark_valid && valid_q[entry] && mark_age[entry] &&
          ((info_q[entry].device == mark_device) || contain_fallback_i);
    end
  end

  // ==========================================================================
  // Entry update
  // ==========================================================================

  entry_vec_t grant_vec;

  assign grant_vec = grant_apply ? onehot(req_index) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      contained_q <= '0;
      epoch_q     <= '0;
      no_join_q   <= '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        state_q[entry] <= ENTRY_DECIDE;
        slot_q[entry]  <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (entry_alloc_o[entry]) begin
          valid_q[entry]     <= 1'b1;
          contained_q[entry] <= 1'b0;
          epoch_q[entry]     <= epoch_i;
          no_join_q[entry]   <= 1'b0;
          state_q[entry]     <= ENTRY_DECIDE;
        end else if (entry_free_o[entry]) begin
          valid_q[entry] <= 1'b0;
        end else if (valid_q[entry]) begin
          if (mark_vec[entry]) begin
            contained_q[entry] <= 1'b1;
          end

          // Mode, crossing and containment of a new entry
          if (decide_valid_q && (32'(decide_index_q) == entry)) begin
            state_q[entry] <= decide_state;
            epoch_q[entry] <= epoch_i;
            if (contain_query_hit_i) begin
              contained_q[entry] <= 1'b1;
            end
          end

          // IOTLB hit with its permission check, otherwise a walk
          if (check_valid_q && (32'(check_index_q) == entry)) begin
            state_q[entry] <= check_pass ? ENTRY_READY : ENTRY_WALK;
          end

          // Grant of the walk request
          if (grant_vec[entry]) begin
            state_q[entry] <= ENTRY_FOLLOW;
            slot_q[entry]  <= walk_grant_slot_i;
            epoch_q[entry] <= epoch_i;
          end

          // Walk result
          if (done_hit[entry]) begin
            if (done_same[entry]) begin
              state_q[entry] <= walk_done_i.ok ? ENTRY_READY : ENTRY_FAULT;
            end else if (done_permitted[entry]) begin
              state_q[entry] <= ENTRY_READY;
            end else begin
              state_q[entry]   <= ENTRY_WALK;
              no_join_q[entry] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Results hold data only, so they need no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (entry_alloc_o[entry]) begin
        info_q[entry] <= up_addr_i;
      end
      if (decide_valid_q && (32'(decide_index_q) == entry)) begin
        result_q[entry] <= decide_result;
      end
      if (check_valid_q && (32'(check_index_q) == entry)) begin
        result_q[entry].size <= check_result_q.size;
        result_q[entry].page <= check_result_q.ppn;
      end
      if (done_hit[entry]) begin
        result_q[entry].size <= walk_done_i.size;
        result_q[entry].page       <= walk_done_i.ok ? walk_done_i.ppn :
            done_ipa[entry][PA_WIDTH-1:PAGE_OFFSET_WIDTH];
        result_q[entry].ipa_offset <= done_ipa[entry][PAGE_OFFSET_WIDTH-1:0];
        result_q[entry].cause <= walk_done_i.fault.cause;
        result_q[entry].stage <= walk_done_i.fault.stage;
        result_q[entry].level <= walk_done_i.fault.level;
        result_q[entry].suppress <= walk_done_i.suppress;
      end
    end
  end

  // A relaxed write holds reads until it is translated or contained. A read
  // presented downstream cannot be withdrawn, and a write that faults later
  // would have to contain it.
  entry_vec_t relaxed;
  entry_vec_t settled;

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      relaxed[entry] = info_q[entry].relaxed;
      settled[entry] = (state_q[entry] == ENTRY_READY) || contained_q[entry];
    end
  end

  assign entry_valid_o = valid_q;
  assign entry_strict_o = valid_q & ~(relaxed & settled);

  // Every queued entry counts, whatever its state
  assign old_epoch_pending_o = (valid_q & (epoch_q ^ {DEPTH{epoch_i}})) != '0;

  // ==========================================================================
  // Issue
  // ==========================================================================

  index_t       issue_index;
  issue_entry_t issue_entry;
  logic         gate_hold;
  logic         terminate_fault;
  logic         terminate_contained;
  device_t      terminate_device;

  assign issue_entry.info      = info_q[issue_index];
  assign issue_entry.state     = state_q[issue_index];
  assign issue_entry.contained = contained_q[issue_index];
  assign issue_entry.result    = result_q[issue_index];

  agl_mmu_txq_issue #(
      .DEPTH   (DEPTH),
      .IS_WRITE(IS_WRITE)
  ) u_issue (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .head_index_o         (head_index),
      .issue_index_o        (issue_index),
      .issue_valid_i        (valid_q[issue_index]),
      .issue_entry_i        (issue_entry),
      .gate_hold_i          (gate_hold),
      .leave_o              (leave),
      .fwd_room_i           (fwd_room_i),
      .dn_valid_o           (dn_valid_o),
      .dn_addr_o            (dn_addr_o),
      .dn_ready_i           (dn_ready_i),
      .local_valid_o        (local_valid_o),
      .local_o              (local_o),
      .local_ready_i        (local_ready_i),
      .fault_valid_o        (fault_valid_o),
      .fault_o              (fault_o),
      .route_valid_o        (route_valid_o),
      .route_o              (route_o),
      .route_ready_i        (route_ready_i),
      .terminate_fault_o    (terminate_fault),
      .terminate_contained_o(terminate_contained),
      .terminate_device_o   (terminate_device)
  );

  assign evt_contained_o = terminate_contained;

  // ==========================================================================
  // Channel roles
  // ==========================================================================
  // The write queue raises the containment event and marks its own younger
  // entries. The read queue holds the read gate, orders walk requests
  // against the write queue and marks the reads that the event covers.

  if (IS_WRITE) begin : g_write
    logic unused_peer;

    assign gate_hold = 1'b0;
    assign walk_req_older_o = 1'b0;
    assign contain_valid_o = terminate_fault;
    assign contain_device_o = terminate_device;
    assign contain_index_o = head_index;
    assign mark_valid = terminate_fault;
    assign mark_device = terminate_device;
    assign mark_age = '1;
    assign unused_peer = ^{peer_valid_i, peer_strict_i, peer_alloc_i, peer_free_i,
                           peer_walk_index_i, peer_contain_valid_i, peer_contain_device_i,
                           peer_contain_index_i};
  end else begin : g_read
    logic unused_terminate_fault;

    agl_mmu_txq_age #(
        .DEPTH(DEPTH)
    ) u_age (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .alloc_i             (entry_alloc_o),
        .peer_valid_i        (peer_valid_i),
        .peer_strict_i       (peer_strict_i),
        .peer_alloc_i        (peer_alloc_i),
        .peer_free_i         (peer_free_i),
        .issue_index_i       (issue_index),
        .gate_hold_o         (gate_hold),
        .req_index_i         (req_index),
        .peer_req_index_i    (peer_walk_index_i),
        .req_older_o         (walk_req_older_o),
        .peer_contain_index_i(peer_contain_index_i),
        .older_than_contain_o(mark_age)
    );

    assign contain_valid_o        = 1'b0;
    assign contain_device_o       = '0;
    assign contain_index_o        = '0;
    assign mark_valid             = peer_contain_valid_i;
    assign mark_device            = peer_contain_device_i;
    assign unused_terminate_fault = ^{terminate_fault, terminate_device};
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_up, up_valid_i, up_ready_o, up_addr_i)
  `AGL_ASSERT(a_no_overflow, accept |-> !valid_q[tail_q])
  `AGL_ASSERT(a_count, count_q == COUNT_WIDTH'($countones(valid_q)))
  `AGL_ASSERT(a_free_is_head, leave |-> valid_q[head_index])
  `AGL_ASSERT(a_alloc_free_apart, (entry_alloc_o & entry_free_o) == '0)
  `AGL_ASSERT(a_grant_waits, grant_apply |-> state_walk[req_index])
  `AGL_ASSERT_KNOWN(a_done_known, walk_done_valid_i, walk_done_i)
  `AGL_ASSERT_KNOWN(a_result_known, check_valid_q, check_result_q.hit)
  `AGL_ASSERT_KNOWN(a_up_known, up_valid_i, up_addr_i)
  `AGL_COVER(c_full, count_q == COUNT_WIDTH'(DEPTH))
  `AGL_COVER(c_follower_walks_again, (done_hit & ~done_same & ~done_permitted) != '0)
  `AGL_COVER(c_contained_mark, mark_vec != '0)

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT

  // Acceptance numbers give the order check its own view of the queue
  logic [31:0] accept_number_q;
  logic [31:0] leave_number_q;
  logic [31:0] entry_number_q  [DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_number_q <= '0;
      leave_number_q  <= '0;
    end else begin
      if (accept) begin
        entry_number_q[tail_q] <= accept_number_q;
        accept_number_q        <= accept_number_q + 1;
      end
      if (leave) begin
        leave_number_q <= leave_number_q + 1;
      end
    end
  end

  `AGL_ASSERT(a_leave_in_order, leave |-> entry_number_q[head_index] == leave_number_q)
  `AGL_ASSERT(a_leave_once, leave_number_q <= accept_number_q)

  // Read gate worked out from write numbers alone: a read may be presented
  // or terminated only when no write that holds reads and is numbered below
  // its stamp is still queued
  if (!IS_WRITE) begin : g_gate_check
    logic   [31:0] peer_number_q;
    logic   [31:0] peer_entry_number_q [DEPTH];
    logic   [31:0] stamp_q             [DEPTH];
    logic   [31:0] peer_number_next;
    index_t        peer_alloc_index;
    logic          older_strict_queued;

    assign peer_number_next = peer_number_q + 32'(peer_alloc_i != '0);

    always_comb begin
      peer_alloc_index = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (peer_alloc_i[entry]) begin
          peer_alloc_index = index_t'(entry);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        peer_number_q <= '0;
      end else begin
        peer_number_q <= peer_number_next;
        if (peer_alloc_i != '0) begin
          peer_entry_number_q[peer_alloc_index] <= peer_number_q;
        end
        if (accept) begin
          stamp_q[tail_q] <= peer_number_next;
        end
      end
    end

    always_comb begin
      older_strict_queued = 1'b0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (peer_strict_i[entry] && (peer_entry_number_q[entry] < stamp_q[issue_index])) begin
          older_strict_queued = 1'b1;
        end
      end
    end

    `AGL_ASSERT(a_gate_by_number, (u_issue.load || local_valid_o) |-> !older_strict_queued)

    // The write that marks a read still holds it at the gate in that cycle
    `AGL_ASSERT(a_marked_read_held, mark_vec[issue_index] |-> !(u_issue.load || local_valid_o))
  end

`endif
`endif

endmodule
