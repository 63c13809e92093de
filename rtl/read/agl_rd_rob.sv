// ============================================================================
// agl_rd_rob.sv : per-ID read reorder buffer and R beat generator
// ============================================================================

`include "agl_assert.svh"

module agl_rd_rob
  import agl_pkg::*;
#(
    parameter  int unsigned RD_TRACKERS = 128,
    parameter  int unsigned ID_LISTS    = 2 ** ID_WIDTH,
    localparam int unsigned IDX_WIDTH   = $clog2(RD_TRACKERS),
    localparam int unsigned LIST_WIDTH  = (ID_LISTS > 1) ? $clog2(ID_LISTS) : 1,
    localparam int unsigned BEAT_WIDTH  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     append_valid_i,
    input rd_trk_t                  append_trk_i,
    input axi_id_t                  append_id_i,
    input logic    [BEAT_WIDTH-1:0] append_beats_i,
    input logic                     append_last_i,
    input logic                     append_first_i,
    input logic                     append_phase_i,

    input logic [RD_TRACKERS-1:0] arrive_i,
    input logic [RD_TRACKERS-1:0] arrive_err_i,
    input logic [RD_TRACKERS-1:0] arrive_zero_i,

    output logic    done_valid_o,
    output rd_trk_t done_trk_o,

    output logic       rbuf_re_o,
    output rd_trk_t    rbuf_raddr_o,
    input  line_data_t rbuf_rdata_i,

    output axi_id_t          s_axi_rid_o,
    output line_data_t       s_axi_rdata_o,
    output logic       [1:0] s_axi_rresp_o,
    output logic             s_axi_rlast_o,
    output logic             s_axi_rvalid_o,
    input  logic             s_axi_rready_i,

    output logic [1:0] beat_phase_o,
    output logic       idle_o
);

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam int unsigned LINES_WIDTH = $clog2(RD_TRACKERS + 1);

  typedef logic [IDX_WIDTH-1:0] idx_t;
  typedef logic [LIST_WIDTH-1:0] list_t;
  typedef logic [BEAT_WIDTH-1:0] beat_t;
  typedef logic [RD_TRACKERS-1:0] trk_vec_t;

  if ((ID_LISTS & (ID_LISTS - 1)) != 0) begin : g_lists_check
    $error("ID_LISTS must be a power of two");
  end

  typedef enum logic [1:0] {
    STEP_HOLD,
    STEP_NEXT,
    STEP_SWITCH,
    STEP_STOP
  } step_e;

  typedef struct packed {
    logic       phase;
    axi_id_t    id;
    logic [1:0] resp;
    logic       last;
    line_data_t data;
  } r_beat_t;

  // ==========================================================================
  // Line table and ID lists
  // ==========================================================================
  // Each ID keeps a singly linked list of its lines in AR order. A line is
  // marked as the head of its list, so ready heads can be picked directly
  // from the tracker vectors. With fewer lists than IDs (a power of two),
  // IDs that share low bits share a list, which orders them together and
  // is still legal AXI.

  idx_t     next_q      [RD_TRACKERS];
  trk_vec_t link_q;
  trk_vec_t head_q;
  trk_vec_t arrived_q;
  trk_vec_t err_q;
  trk_vec_t zero_q;
  trk_vec_t last_q;
  trk_vec_t phase_q;
  beat_t    beats_q     [RD_TRACKERS];
  axi_id_t  id_q        [RD_TRACKERS];

  idx_t     tail_q      [   ID_LISTS];
  logic     tail_valid_q[   ID_LISTS];

  trk_vec_t arrived_now;

  assign arrived_now = arrived_q | arrive_i;

  // ==========================================================================
  // Stream window
  // ==========================================================================
  // The current list's head line and the two lines behind it are held here
  // with their arrival bits, so a burst continues without the tables.

  logic                    cur_valid_q;
  idx_t                    cur_q;
  axi_id_t                 cur_id_q;
  beat_t                   cur_beats_q;
  beat_t                   cur_count_q;
  logic                    cur_last_q;
  logic                    cur_err_q;
  logic                    cur_zero_q;
  logic                    next1_valid_q;
  idx_t                    next1_q;
  logic                    next1_arrived_q;
  logic                    next2_valid_q;
  idx_t                    next2_q;
  logic                    next2_arrived_q;
  logic                    cand_valid_q;
  idx_t                    cand_q;
  logic    [OUT_WIDTH-1:0] out_count_q;

  // Table lookups, all indexed by flops
  logic                    cur_link;
  idx_t                    cur_next;
  logic                    next1_link;
  idx_t                    next1_next;
  logic                    next2_link;
  idx_t                    next2_next;
  logic                    cand_link;
  idx_t                    cand_next;

  assign cur_link   = link_q[cur_q];
  assign cur_next   = next_q[cur_q];
  assign next1_link = link_q[next1_q];
  assign next1_next = next_q[next1_q];
  assign next2_link = link_q[next2_q];
  assign next2_next = next_q[next2_q];
  assign cand_link  = link_q[cand_q];
  assign cand_next  = next_q[cand_q];

  // ==========================================================================
  // Beat issue and stream step
  // ==========================================================================

  logic  issue;
  logic  beat_end;
  logic  line_end;
  logic  continue_ok;
  step_e step;

  assign issue       = cur_valid_q && (out_count_q < OUT_WIDTH'(OUT_DEPTH));
  assign beat_end    = (cur_count_q == cur_beats_q);
  assign line_end    = issue && beat_end;
  assign continue_ok = next1_valid_q && next1_arrived_q;

  // A burst stays on its ID while its next line is in. At a burst end a
  // waiting candidate of another ID goes first, for fairness.
  always_comb begin
    if (!cur_valid_q) begin
      step = cand_valid_q ? STEP_SWITCH : STEP_STOP;
    end else if (!line_end) begin
      step = STEP_HOLD;
    end else if (continue_ok && !(cur_last_q && cand_valid_q)) begin
      step = STEP_NEXT;
    end else if (cand_valid_q) begin
      step = STEP_SWITCH;
    end else begin
      step = STEP_STOP;
    end
  end

  // ==========================================================================
  // Candidate pick
  // ==========================================================================
  // The round robin looks at ready heads other than the current line and
  // the held candidate, so its pick is still good after a switch.

  trk_vec_t cur_vec;
  trk_vec_t cand_vec;
  trk_vec_t ready_vec;
  trk_vec_t pick_grant;
  idx_t     pick_idx;
  logic     pick_valid;
  logic     cand_load;

  assign cur_vec   = cur_valid_q ? (trk_vec_t'(1) << cur_q) : '0;
  assign cand_vec  = cand_valid_q ? (trk_vec_t'(1) << cand_q) : '0;
  assign ready_vec = head_q & arrived_q & ~cur_vec & ~cand_vec;
  assign cand_load = pick_valid && (!cand_valid_q || (step == STEP_SWITCH));

  agl_rr_arb #(
      .N(RD_TRACKERS)
  ) u_pick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready_vec),
      .advance_i  (cand_load),
      .gnt_o      (pick_grant),
      .gnt_idx_o  (pick_idx),
      .gnt_valid_o(pick_valid)
  );

  // ==========================================================================
  // Window update
  // ==========================================================================

  logic  cur_valid_d;
  idx_t  cur_d;
  beat_t cur_count_d;
  logic  load_attr;
  idx_t  load_idx;
  logic  next1_valid_d;
  idx_t  next1_d;
  logic  next1_arrived_d;
  logic  next2_valid_d;
  idx_t  next2_d;
  logic  next2_arrived_d;

  always_comb begin
    cur_valid_d     = cur_valid_q;
    cur_d           = cur_q;
    cur_count_d     = issue ? cur_count_q + 1'b1 : cur_count_q;
    load_attr       = 1'b0;
    load_idx        = cand_q;
    next1_valid_d   = next1_valid_q;
    next1_d         = next1_q;
    next1_arrived_d = next1_arrived_q || arrive_i[next1_q];
    next2_valid_d   = next2_valid_q;
    next2_d         = next2_q;
    next2_arrived_d = next2_arrived_q || arrive_i[next2_q];

    unique case (step)
      STEP_HOLD: begin
        if (!next1_valid_q && cur_link) begin
          next1_valid_d   = 1'b1;
          next1_d         = cur_next;
          next1_arrived_d = arrived_now[cur_next];
        end
        if (next1_valid_q && !next2_valid_q && next1_link) begin
          next2_valid_d   = 1'b1;
          next2_d         = next1_next;
          next2_arrived_d = arrived_now[next1_next];
        end
      end
      STEP_NEXT: begin
        cur_d         = next1_q;
        cur_count_d   = '0;
        load_attr     = 1'b1;
        load_idx      = next1_q;
        next2_valid_d = 1'b0;
        if (next2_valid_q) begin
          next1_valid_d   = 1'b1;
          next1_d         = next2_q;
          next1_arrived_d = next2_arrived_q || arrive_i[next2_q];
          if (next2_link) begin
            next2_valid_d   = 1'b1;
            next2_d         = next2_next;
            next2_arrived_d = arrived_now[next2_next];
          end
        end else if (next1_link) begin
          next1_d         = next1_next;
          next1_arrived_d = arrived_now[next1_next];
        end else begin
          next1_valid_d = 1'b0;
        end
      end
      STEP_SWITCH: begin
        cur_valid_d   = 1'b1;
        cur_d         = cand_q;
        cur_count_d   = '0;
        load_attr     = 1'b1;
        load_idx      = cand_q;
        next1_valid_d = cand_link;
        next2_valid_d = 1'b0;
        if (cand_link) begin
          next1_d         = cand_next;
          next1_arrived_d = arrived_now[cand_next];
        end
      end
      default: begin
        cur_valid_d   = 1'b0;
        next1_valid_d = 1'b0;
        next2_valid_d = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q     <= 1'b0;
      cur_q           <= '0;
      cur_count_q     <= '0;
      cur_id_q        <= '0;
      cur_beats_q     <= '0;
      cur_last_q      <= 1'b0;
      cur_err_q       <= 1'b0;
      cur_zero_q      <= 1'b0;
      next1_valid_q   <= 1'b0;
      next1_q         <= '0;
      next1_arrived_q <= 1'b0;
      next2_valid_q   <= 1'b0;
      next2_q         <= '0;
      next2_arrived_q <= 1'b0;
      cand_valid_q    <= 1'b0;
      cand_q          <= '0;
    end else begin
      cur_valid_q     <= cur_valid_d;
      cur_q           <= cur_d;
      cur_count_q     <= cur_count_d;
      next1_valid_q   <= next1_valid_d;
      next1_q         <= next1_d;
      next1_arrived_q <= next1_arrived_d;
      next2_valid_q   <= next2_valid_d;
      next2_q         <= next2_d;
      next2_arrived_q <= next2_arrived_d;
      if (load_attr) begin
        cur_id_q    <= id_q[load_idx];
        cur_beats_q <= beats_q[load_idx];
        cur_last_q  <= last_q[load_idx];
        cur_err_q   <= err_q[load_idx];
        cur_zero_q  <= zero_q[load_idx];
      end
      if (cand_load) begin
        cand_valid_q <= 1'b1;
        cand_q       <= pick_idx;
      end else if (step == STEP_SWITCH) begin
        cand_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // List update
  // ==========================================================================
  // A line leaving a one-line list in the same cycle as an append to that
  // ID hands the head straight to the new line, and the tail stays valid.

  idx_t     append_idx;
  list_t    append_list;
  list_t    cur_list;
  idx_t     append_tail;
  logic     append_tail_valid;
  logic     tail_leaves;
  logic     append_link;
  logic     append_head;
  trk_vec_t append_vec;
  trk_vec_t done_vec;
  trk_vec_t promote_vec;

  assign append_idx = append_trk_i[IDX_WIDTH-1:0];
  assign append_list = append_id_i[LIST_WIDTH-1:0];
  assign cur_list = cur_id_q[LIST_WIDTH-1:0];
  assign append_tail = tail_q[append_list];
  assign append_tail_valid = tail_valid_q[append_list];
  assign tail_leaves = line_end && !cur_link;
  assign append_link       = append_valid_i && append_tail_valid &&
                             !(tail_leaves && (cur_list == append_list));
  assign append_head = append_valid_i && !append_link;

  assign append_vec = append_valid_i ? (trk_vec_t'(1) << append_idx) : '0;
  assign done_vec = line_end ? (trk_vec_t'(1) << cur_q) : '0;
  assign promote_vec = (line_end && cur_link) ? (trk_vec_t'(1) << cur_next) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q    <= '0;
      head_q    <= '0;
      arrived_q <= '0;
      for (int unsigned i = 0; i < ID_LISTS; i++) begin
        tail_valid_q[i] <= 1'b0;
      end
    end else begin
      arrived_q <= arrive_i | (arrived_q & ~done_vec & ~append_vec);
      head_q    <= (head_q & ~done_vec) | promote_vec | (append_head ? append_vec : '0);

      link_q    <= link_q & ~append_vec;
      if (append_link) begin
        link_q[append_tail] <= 1'b1;
      end

      if (tail_leaves && !(append_valid_i && (cur_list == append_list))) begin
        tail_valid_q[cur_list] <= 1'b0;
      end
      if (append_valid_i) begin
        tail_valid_q[append_list] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_link) begin
      next_q[append_tail] <= append_idx;
    end
    if (append_valid_i) begin
      tail_q[append_list] <= append_idx;
      beats_q[append_idx] <= append_beats_i;
      id_q[append_idx]    <= append_id_i;
      last_q[append_idx]  <= append_last_i;
      phase_q[append_idx] <= append_phase_i;
    end
    for (int unsigned i = 0; i < RD_TRACKERS; i++) begin
      if (arrive_i[i]) begin
        err_q[i]  <= arrive_err_i[i];
        zero_q[i] <= arrive_zero_i[i];
      end
    end
  end

  assign done_valid_o = line_end;
  assign done_trk_o   = rd_trk_t'(cur_q);

  // ==========================================================================
  // Read buffer access
  // ==========================================================================

  logic          read_valid_q;
  axi_id_t       read_id_q;
  logic    [1:0] read_resp_q;
  logic          read_last_q;
  logic          read_zero_q;
  logic          read_phase_q;
  r_beat_t       read_beat;

  assign rbuf_re_o    = issue && !cur_zero_q;
  assign rbuf_raddr_o = rd_trk_t'(cur_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_id_q    <= cur_id_q;
      read_resp_q  <= cur_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      read_last_q  <= beat_end && cur_last_q;
      read_zero_q  <= cur_zero_q;
      read_phase_q <= phase_q[cur_q];
    end
  end

  always_comb begin
    read_beat.phase = read_phase_q;
    read_beat.id    = read_id_q;
    read_beat.resp  = read_resp_q;
    read_beat.last  = read_last_q;
    read_beat.data  = read_zero_q ? '0 : rbuf_rdata_i;
  end

  // ==========================================================================
  // R output
  // ==========================================================================
  // Beats are issued against a count of three places (the read in flight,
  // the output register and a two-entry FIFO), so rready never reaches the
  // issue logic.

  logic    r_valid_q;
  r_beat_t r_beat_q;
  logic    r_pop;
  logic    main_free;
  logic    fifo_push;
  logic    fifo_pop;
  logic    fifo_full;
  logic    fifo_empty;
  r_beat_t fifo_beat;
  logic [1:0] fifo_count;

  assign r_pop     = r_valid_q && s_axi_rready_i;
  assign main_free = !r_valid_q || r_pop;
  assign fifo_pop  = main_free && !fifo_empty;
  assign fifo_push = read_valid_q && !(main_free && fifo_empty);

  agl_fifo #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(2)
  ) u_r_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push),
      .data_i (read_beat),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_beat),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q   <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (main_free) begin
        r_valid_q <= !fifo_empty || read_valid_q;
      end
      out_count_q <= out_count_q + OUT_WIDTH'(issue) - OUT_WIDTH'(r_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_free) begin
      r_beat_q <= fifo_empty ? read_beat : fifo_beat;
    end
  end

  assign s_axi_rvalid_o = r_valid_q;
  assign s_axi_rid_o    = r_beat_q.id;
  assign s_axi_rdata_o  = r_beat_q.data;
  assign s_axi_rresp_o  = r_beat_q.resp;
  assign s_axi_rlast_o  = r_beat_q.last;

  // ==========================================================================
  // Idle
  // ==========================================================================

  logic [LINES_WIDTH-1:0] lines_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_q <= '0;
    end else begin
      lines_q <= lines_q + LINES_WIDTH'(append_valid_i) - LINES_WIDTH'(line_end);
    end
  end

  assign idle_o = (lines_q == '0) && (out_count_q == '0);

  // ==========================================================================
  // Age phases
  // ==========================================================================
  // Each beat carries the age bit 14 of its line from issue until it is
  // taken. Bit p is set while an issued beat of phase p waits.

  logic [OUT_WIDTH-1:0] phase_count_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_count_q[0] <= '0;
      phase_count_q[1] <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        phase_count_q[p] <= phase_count_q[p]
                            + OUT_WIDTH'(issue && (phase_q[cur_q] == 1'(p)))
                            - OUT_WIDTH'(r_pop && (r_beat_q.phase == 1'(p)));
      end
    end
  end

  assign beat_phase_o = {phase_count_q[1] != '0, phase_count_q[0] != '0};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic unused_fifo;
  logic unused_pick_grant;

  assign unused_fifo       = fifo_full ^ (^fifo_count);
  assign unused_pick_grant = ^pick_grant;

`ifndef SYNTHESIS
  trk_vec_t listed_q;
  trk_vec_t first_q;
  logic     open_q     [ID_LISTS];
  logic     line_start;

  assign line_start = issue && (cur_count_q == '0);

  // Delivery shadow. Each line takes a tag from its ID's append count, and
  // a line may only be delivered, meaning its last beat issued, when its tag
  // matches the ID's delivery count. An arrived line at the head of its ID
  // is delivered within HEAD_BOUND cycles in which RREADY is high. Every
  // ready head is picked within RD_TRACKERS round-robin turns, and each turn
  // runs one burst of at most 256 beats with a few cycles of switching.
  localparam int unsigned TAG_WIDTH = LINES_WIDTH + 1;
  localparam int unsigned BURST_BEATS = 256;
  localparam int unsigned HEAD_BOUND = RD_TRACKERS * (BURST_BEATS + 4) + 8;

  typedef logic [TAG_WIDTH-1:0] tag_t;

  tag_t        tag_q         [RD_TRACKERS];
  list_t       owner_q       [RD_TRACKERS];
  tag_t        appended_q    [   ID_LISTS];
  tag_t        delivered_q   [   ID_LISTS];
  trk_vec_t    came_q;
  trk_vec_t    waiting_head;
  int unsigned head_wait_q   [RD_TRACKERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      first_q  <= '0;
      for (int unsigned i = 0; i < ID_LISTS; i++) begin
        open_q[i] <= 1'b0;
      end
    end else begin
      listed_q <= (listed_q & ~done_vec) | append_vec;
      if (append_valid_i) begin
        first_q[append_idx] <= append_first_i;
      end
      if (line_end) begin
        open_q[cur_list] <= !cur_last_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      came_q <= '0;
      for (int unsigned i = 0; i < ID_LISTS; i++) begin
        appended_q[i]  <= '0;
        delivered_q[i] <= '0;
      end
      for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
        tag_q[t]       <= '0;
        owner_q[t]     <= '0;
        head_wait_q[t] <= 0;
      end
    end else begin
      came_q <= (came_q & ~done_vec & ~append_vec) | arrive_i;
      if (append_valid_i) begin
        tag_q[append_idx]       <= appended_q[append_list];
        owner_q[append_idx]     <= append_list;
        appended_q[append_list] <= appended_q[append_list] + 1'b1;
      end
      if (line_end) begin
        delivered_q[owner_q[cur_q]] <= delivered_q[owner_q[cur_q]] + 1'b1;
      end
      for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
        if (!waiting_head[t] || done_vec[t]) begin
          head_wait_q[t] <= 0;
        end else if (s_axi_rready_i) begin
          head_wait_q[t] <= head_wait_q[t] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
      waiting_head[t] = listed_q[t] && came_q[t] && (tag_q[t] == delivered_q[owner_q[t]]);
    end
  end

  `AGL_ASSERT_HANDSHAKE(a_r, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rid_o, s_axi_rdata_o,
                                                              s_axi_rresp_o, s_axi_rlast_o})
  `AGL_ASSERT(a_append_free, append_valid_i |-> !listed_q[append_idx])
  `AGL_ASSERT(a_cur_ready, cur_valid_q |-> listed_q[cur_q] && head_q[cur_q] && arrived_q[cur_q])
  `AGL_ASSERT(
      a_cand_ready,
      cand_valid_q |-> head_q[cand_q] && arrived_q[cand_q] && !(cur_valid_q && (cur_q == cand_q)))
  `AGL_ASSERT(a_next1_linked,
              cur_valid_q && next1_valid_q |-> link_q[cur_q] && (next_q[cur_q] == next1_q))
  `AGL_ASSERT(a_next2_linked,
              next1_valid_q && next2_valid_q |-> link_q[next1_q] && (next_q[next1_q] == next2_q))
  `AGL_ASSERT(a_tail_match, tail_leaves |-> tail_valid_q[cur_list] && (tail_q[cur_list] == cur_q))
  `AGL_ASSERT(a_no_interleave, line_start |-> (first_q[cur_q] == !open_q[cur_list]))
  `AGL_ASSERT(a_deliver_once, line_end |-> listed_q[cur_q] && came_q[cur_q])
  `AGL_ASSERT(a_deliver_in_order, line_end |-> tag_q[cur_q] == delivered_q[owner_q[cur_q]])

  for (genvar t = 0; t < RD_TRACKERS; t++) begin : g_head_bound
    `AGL_ASSERT(a_head_bound, head_wait_q[t] < HEAD_BOUND)
  end
  `AGL_COVER(c_switch_at_burst_end, line_end && cur_last_q && (step == STEP_SWITCH))
  `AGL_COVER(c_continue, step == STEP_NEXT)
  `AGL_COVER(c_append_race, append_valid_i && tail_leaves && (cur_list == append_list))
  `AGL_COVER(c_r_stall, s_axi_rvalid_o && !s_axi_rready_i && (out_count_q == OUT_WIDTH'(OUT_DEPTH)))
`endif

endmodule
