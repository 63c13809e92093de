// ============================================================================
// agl_mmu_walker.sv : nested two-stage table walker
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_walker
  import agl_mmu_pkg::*;
  import agl_mmu_walk_pkg::*;
#(
    parameter int unsigned WALKS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input ppn_t       dct_base_i,
    input dct_limit_t dct_limit_i,
    input logic       epoch_i,

    input  logic                          req_valid_i [2],
    input  walk_req_t                     req_i       [2],
    input  logic                          ar_first_i,
    output logic                          grant_o     [2],
    output logic      [WALK_ID_WIDTH-1:0] grant_slot_o,

    output logic         done_valid_o,
    output walk_result_t done_o,

    output logic      tlb_fill_valid_o,
    output tlb_fill_t tlb_fill_o,
    input  logic      tlb_fill_ready_i,

    output logic           wc_lookup_valid_o,
    output wcache_lookup_t wc_lookup_o,
    input  wcache_result_t wc_result_i,
    output logic           wc_fill_valid_o,
    output wcache_fill_t   wc_fill_o,

    output logic       [WALK_ID_WIDTH-1:0] arid_o,
    output pa_t                            araddr_o,
    output logic                           arvalid_o,
    input  logic                           arready_i,
    input  logic       [WALK_ID_WIDTH-1:0] rid_i,
    input  line_data_t                     rdata_i,
    input  logic       [              1:0] rresp_i,
    input  logic                           rlast_i,
    input  logic                           rvalid_i,
    output logic                           rready_o,

    output logic evt_walk_read_o
);

  localparam int unsigned SLOT_WIDTH = (WALKS > 1) ? $clog2(WALKS) : 1;

  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic [WALKS-1:0] slot_vec_t;

  // ==========================================================================
  // Slot state
  // ==========================================================================
  // busy      allocated, until the end of its broadcast cycle
  // stale     the epoch flipped since allocation, so no fills and no joins
  // in_pipe   a pass of the slot is in the step pipeline
  // pass      the next step needs only a walk cache lookup
  // ar_wait   its walk read waits for the AR channel
  // r_wait    its walk read is issued and unanswered
  // data      its returned line waits in the data buffer
  // finished  its result waits for the broadcast

  slot_vec_t    busy_q;
  slot_vec_t    stale_q;
  slot_vec_t    epoch_q;
  slot_vec_t    in_pipe_q;
  slot_vec_t    pass_q;
  slot_vec_t    ar_wait_q;
  slot_vec_t    r_wait_q;
  slot_vec_t    data_q;
  slot_vec_t    finished_q;
  slot_vec_t    live;
  walk_state_t  state_q    [WALKS];
  walk_result_t result_q   [WALKS];
  walk_data_t   line_q     [WALKS];
  device_t      slot_device[WALKS];
  iova_t        slot_iova  [WALKS];

  for (genvar slot = 0; slot < WALKS; slot++) begin : g_key
    assign slot_device[slot] = state_q[slot].device;
    assign slot_iova[slot]   = state_q[slot].iova;
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  logic      broadcast_q;
  slot_t     broadcast_slot_q;
  logic      alloc;
  slot_vec_t alloc_vec;
  logic      alloc_channel;

  for (genvar slot = 0; slot < WALKS; slot++) begin : g_live
    assign live[slot] = busy_q[slot] && !stale_q[slot] && (epoch_q[slot] == epoch_i) &&
        !(broadcast_q && (broadcast_slot_q == slot_t'(slot)));
  end

  agl_mmu_walk_grant #(
      .WALKS(WALKS)
  ) u_grant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .ar_first_i     (ar_first_i),
      .busy_i         (busy_q),
      .live_i         (live),
      .slot_device_i  (slot_device),
      .slot_iova_i    (slot_iova),
      .grant_o        (grant_o),
      .grant_slot_o   (grant_slot_o),
      .alloc_o        (alloc),
      .alloc_vec_o    (alloc_vec),
      .alloc_channel_o(alloc_channel)
  );

  // ==========================================================================
  // Step pipeline
  // ==========================================================================
  // Pick a slot, look up its walk cache entry, evaluate the step. A slot has
  // at most one pass in flight, and a slot waiting for memory is not picked.

  slot_vec_t      pick_request;
  slot_vec_t      pick_onehot;
  slot_t          pick_slot;
  logic           pick_valid;
  logic           key_valid_q;
  slot_t          key_slot_q;
  logic           eval_valid_q;
  slot_t          eval_slot_q;
  logic           eval_looked_up_q;
  pa_t            eval_ctx_addr_q;
  logic           key_lookup_valid;
  wcache_lookup_t key_lookup;
  walk_state_t    eval_next;
  logic           eval_pass;
  logic           eval_read;
  logic           eval_done;
  walk_result_t   eval_result;
  logic           eval_fill_valid;
  wcache_fill_t   eval_fill;
  logic           eval_fill_allowed;
  logic           wc_fill_valid_q;
  wcache_fill_t   wc_fill_q;

  for (genvar slot = 0; slot < WALKS; slot++) begin : g_pick
    assign pick_request[slot] = busy_q[slot] && !in_pipe_q[slot] && !finished_q[slot] &&
        (pass_q[slot] || (data_q[slot] && (state_q[slot].step inside {STEP_CTX_DATA,
                                                                       STEP_S1_DATA,
                                                                       STEP_S2_DATA})));
  end

  agl_rr_arb #(
      .N(WALKS)
  ) u_pick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pick_request),
      .advance_i  (1'b1),
      .gnt_o      (pick_onehot),
      .gnt_idx_o  (pick_slot),
      .gnt_valid_o(pick_valid)
  );

  assign eval_fill_allowed = !stale_q[eval_slot_q] && (epoch_q[eval_slot_q] == epoch_i);

  agl_mmu_walk_step u_step (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .key_valid_i   (key_valid_q),
      .key_state_i   (state_q[key_slot_q]),
      .key_data_i    (line_q[key_slot_q]),
      .lookup_valid_o(key_lookup_valid),
      .lookup_o      (key_lookup),
      .eval_valid_i  (eval_valid_q),
      .state_i       (state_q[eval_slot_q]),
      .data_i        (line_q[eval_slot_q]),
      .looked_up_i   (eval_looked_up_q),
      .result_i      (wc_result_i),
      .ctx_addr_i    (eval_ctx_addr_q),
      .dct_limit_i   (dct_limit_i),
      .fill_allowed_i(eval_fill_allowed),
      .epoch_i       (epoch_q[eval_slot_q]),
      .next_o        (eval_next),
      .pass_o        (eval_pass),
      .read_o        (eval_read),
      .done_o        (eval_done),
      .result_o      (eval_result),
      .fill_valid_o  (eval_fill_valid),
      .fill_o        (eval_fill)
  );

  assign wc_lookup_valid_o = key_lookup_valid;
  assign wc_lookup_o       = key_lookup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q      <= 1'b0;
      key_slot_q       <= '0;
      eval_valid_q     <= 1'b0;
      eval_slot_q      <= '0;
      eval_looked_up_q <= 1'b0;
      eval_ctx_addr_q  <= '0;
      wc_fill_valid_q  <= 1'b0;
      wc_fill_q        <= '0;
    end else begin
      key_valid_q <= pick_valid;
      key_slot_q <= pick_slot;
      eval_valid_q <= key_valid_q;
      eval_slot_q <= key_slot_q;
      eval_looked_up_q <= key_lookup_valid;
      eval_ctx_addr_q  <= {dct_base_i, PAGE_OFFSET_WIDTH'(0)} +
          PA_WIDTH'({state_q[key_slot_q].device, LINE_OFFSET'(0)});
      wc_fill_valid_q <= eval_valid_q && eval_fill_valid;
      if (eval_valid_q && eval_fill_valid) begin
        wc_fill_q <= eval_fill;
      end
    end
  end

  assign wc_fill_valid_o = wc_fill_valid_q;
  assign wc_fill_o       = wc_fill_q;

  // ==========================================================================
  // Walk-port AR
  // ==========================================================================

  slot_vec_t ar_onehot;
  slot_t     ar_slot;
  logic      ar_any;
  logic      ar_free;
  logic      ar_take;
  logic      arvalid_q;
  slot_t     arid_q;
  pa_t       araddr_q;

  assign ar_free = !arvalid_q || arready_i;
  assign ar_take = ar_any && ar_free;

  agl_rr_arb #(
      .N(WALKS)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ar_wait_q),
      .advance_i  (ar_free),
      .gnt_o      (ar_onehot),
      .gnt_idx_o  (ar_slot),
      .gnt_valid_o(ar_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
      arid_q    <= '0;
      araddr_q  <= '0;
    end else if (ar_free) begin
      arvalid_q <= ar_any;
      if (ar_any) begin
        arid_q   <= ar_slot;
        araddr_q <= {state_q[ar_slot].read_addr[PA_WIDTH-1:LINE_OFFSET], LINE_OFFSET'(0)};
      end
    end
  end

  assign arvalid_o       = arvalid_q;
  assign arid_o          = WALK_ID_WIDTH'(arid_q);
  assign araddr_o        = araddr_q;
  assign evt_walk_read_o = arvalid_q && arready_i;

  // ==========================================================================
  // Walk-port R
  // ==========================================================================
  // Every slot owns a line buffer and has at most one read out, so R is
  // always accepted

  logic                         rready_q;
  logic                         r_take;
  slot_t                        r_slot;
  walk_data_t                   r_line;
  logic       [WORD_SELECT-1:0] r_word;

  assign r_take = rvalid_i && rready_q;
  assign r_slot = slot_t'(rid_i);
  assign r_word = state_q[r_slot].read_addr[LINE_OFFSET-1:PTE_OFFSET];

  // A context line is aligned, so its word 0 is also the picked word
  always_comb begin
    r_line                = '0;
    r_line.error          = rresp_i != RESP_OKAY;
    r_line.reserved_words = rdata_i[DATA_WIDTH-1:CTX_WORDS*WORD_WIDTH] != '0;
    r_line.words          = rdata_i[CTX_WORDS*WORD_WIDTH-1:0];
    r_line.words[0]       = rdata_i[r_word*WORD_WIDTH+:WORD_WIDTH];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign rready_o = rready_q;

  // Line buffers hold data only
  always_ff @(posedge clk_i) begin
    if (r_take) begin
      line_q[r_slot] <= r_line;
    end
  end

  // ==========================================================================
  // Broadcast and IOTLB fill
  // ==========================================================================

  slot_vec_t    needs_fill;
  slot_vec_t    may_finish;
  slot_vec_t    finish_onehot;
  slot_t        finish_slot;
  logic         finish_any;
  logic         fill_push;
  logic         fill_room;
  tlb_fill_t    fill_next;
  walk_result_t done_q;

  // The IOTLB ready comes late in the cycle, so fills leave through a skid
  // buffer whose registered room is all that the broadcast pick sees
  for (genvar slot = 0; slot < WALKS; slot++) begin : g_finish
    assign needs_fill[slot] = result_q[slot].ok && !stale_q[slot] && (epoch_q[slot] == epoch_i);
    assign may_finish[slot] = finished_q[slot] && (!needs_fill[slot] || fill_room);
  end

  agl_rr_arb #(
      .N(WALKS)
  ) u_finish_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (may_finish),
      .advance_i  (1'b1),
      .gnt_o      (finish_onehot),
      .gnt_idx_o  (finish_slot),
      .gnt_valid_o(finish_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broadcast_q      <= 1'b0;
      broadcast_slot_q <= '0;
      done_q           <= '0;
    end else begin
      broadcast_q <= finish_any;
      if (finish_any) begin
        broadcast_slot_q <= finish_slot;
        done_q           <= result_q[finish_slot];
        done_q.slot      <= WALK_ID_WIDTH'(finish_slot);
      end
    end
  end

  assign fill_push        = finish_any && needs_fill[finish_slot];
  assign fill_next.epoch  = epoch_q[finish_slot];
  assign fill_next.device = state_q[finish_slot].device;
  assign fill_next.vmid   = state_q[finish_slot].ctx.vmid;
  assign fill_next.vpn    = state_q[finish_slot].iova[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
  assign fill_next.size   = result_q[finish_slot].size;
  assign fill_next.ppn    = result_q[finish_slot].ppn;
  assign fill_next.perm   = result_q[finish_slot].perm;

  agl_skid #(
      .WIDTH($bits(tlb_fill_t))
  ) u_fill_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (fill_push),
      .ready_o    (fill_room),
      .accept_en_i(1'b1),
      .data_i     (fill_next),
      .valid_o    (tlb_fill_valid_o),
      .ready_i    (tlb_fill_ready_i),
      .data_o     (tlb_fill_o)
  );

  assign done_valid_o = broadcast_q;
  assign done_o       = done_q;

  // ==========================================================================
  // Slot update
  // ==========================================================================

  slot_vec_t eval_vec;
  slot_vec_t r_vec;
  slot_vec_t ar_vec;
  slot_vec_t finish_vec;
  slot_vec_t broadcast_vec;

  always_comb begin
    eval_vec                        = '0;
    r_vec                           = '0;
    ar_vec                          = '0;
    finish_vec                      = '0;
    broadcast_vec                   = '0;
    eval_vec[eval_slot_q]           = eval_valid_q;
    r_vec[r_slot]                   = r_take;
    ar_vec                          = ar_take ? ar_onehot : '0;
    finish_vec                      = finish_any ? finish_onehot : '0;
    broadcast_vec[broadcast_slot_q] = broadcast_q;
  end

  for (genvar slot = 0; slot < WALKS; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[slot]     <= 1'b0;
        stale_q[slot]    <= 1'b0;
        epoch_q[slot]    <= 1'b0;
        in_pipe_q[slot]  <= 1'b0;
        pass_q[slot]     <= 1'b0;
        ar_wait_q[slot]  <= 1'b0;
        r_wait_q[slot]   <= 1'b0;
        data_q[slot]     <= 1'b0;
        finished_q[slot] <= 1'b0;
        state_q[slot]    <= '0;
        result_q[slot]   <= '0;
      end else begin
        if (alloc_vec[slot]) begin
          busy_q[slot]         <= 1'b1;
          stale_q[slot]        <= 1'b0;
          epoch_q[slot]        <= epoch_i;
          pass_q[slot]         <= 1'b1;
          state_q[slot]        <= '0;
          state_q[slot].device <= req_i[alloc_channel].device;
          state_q[slot].iova   <= req_i[alloc_channel].iova;
          state_q[slot].kind   <= req_i[alloc_channel].kind;
          state_q[slot].step   <= STEP_CONTEXT;
        end else if (busy_q[slot] && (epoch_q[slot] != epoch_i)) begin
          stale_q[slot] <= 1'b1;
        end

        if (pick_valid && pick_onehot[slot]) begin
          in_pipe_q[slot] <= 1'b1;
          pass_q[slot]    <= 1'b0;
          if (state_q[slot].step inside {STEP_CTX_DATA, STEP_S1_DATA, STEP_S2_DATA}) begin
            data_q[slot] <= 1'b0;
          end
        end

        if (eval_vec[slot]) begin
          in_pipe_q[slot]  <= 1'b0;
          state_q[slot]    <= eval_next;
          pass_q[slot]     <= eval_pass;
          finished_q[slot] <= eval_done;
          if (eval_done) begin
            result_q[slot] <= eval_result;
          end
        end

        if ((eval_vec[slot] && eval_read) || ar_vec[slot]) begin
          ar_wait_q[slot] <= eval_vec[slot] && eval_read;
        end
        if (ar_vec[slot] || r_vec[slot]) begin
          r_wait_q[slot] <= ar_vec[slot];
        end
        if (r_vec[slot]) begin
          data_q[slot] <= 1'b1;
        end

        if (finish_vec[slot]) begin
          finished_q[slot] <= 1'b0;
        end
        if (broadcast_vec[slot]) begin
          busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_walk_ar, arvalid_o, arready_i, {arid_o, araddr_o})
  `AGL_ASSERT(a_ar_aligned, arvalid_o |-> (araddr_o[LINE_OFFSET-1:0] == '0))
  `AGL_ASSERT(a_ar_slot_busy, arvalid_o |-> busy_q[arid_q])
  `AGL_ASSERT(a_one_read_per_slot, ar_take |-> !r_wait_q[ar_slot] && !data_q[ar_slot])
  `AGL_ASSERT(a_r_expected, r_take |-> r_wait_q[r_slot] && !ar_wait_q[r_slot])
  `AGL_ASSERT(a_r_slot_range, rvalid_i |-> (32'(rid_i) < WALKS))
  `AGL_ASSERT(a_r_last, rvalid_i |-> rlast_i)
  `AGL_ASSERT(a_broadcast_busy, done_valid_o |-> busy_q[broadcast_slot_q])
  `AGL_ASSERT(a_alloc_granted, alloc == (alloc_vec != '0))
  `AGL_ASSERT(a_eval_in_pipe, eval_valid_q |-> in_pipe_q[eval_slot_q] && busy_q[eval_slot_q])
  `AGL_ASSERT(a_pick_idle, pick_valid |-> !in_pipe_q[pick_slot])
  `AGL_ASSERT(a_wc_fill_epoch,
              wc_fill_valid_o |-> (wc_fill_o.epoch == epoch_i) || (epoch_i != $past(epoch_i)))
  `AGL_ASSERT(a_tlb_fill_new, $rose(tlb_fill_valid_o)
                              |-> (tlb_fill_o.epoch == epoch_i) || (epoch_i != $past(epoch_i)))
  `AGL_ASSERT_HANDSHAKE(a_tlb_fill, tlb_fill_valid_o, tlb_fill_ready_i, tlb_fill_o)
  `AGL_ASSERT(a_fill_room, fill_push |-> fill_room)
  `AGL_ASSERT(
      a_progress,
      eval_valid_q |-> eval_pass || eval_read || eval_done || (eval_next.step == STEP_CTX_DATA))
  `AGL_ASSERT(a_stale_no_fill, eval_valid_q && stale_q[eval_slot_q] |-> !eval_fill_allowed)
  `AGL_ASSERT(a_finish_once, finish_any |-> !broadcast_vec[finish_slot])

endmodule
