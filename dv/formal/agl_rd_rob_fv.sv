// ============================================================================
// agl_rd_rob_fv.sv : formal harness for the read reorder buffer
// ============================================================================

module agl_rd_rob_fv
  import agl_pkg::*;
#(
    parameter int unsigned RD_TRACKERS = 4,
    parameter int unsigned IDS         = 2,
    parameter int unsigned LINE_BEATS  = 2,
    parameter int unsigned BURST_LINES = 2,
    parameter int unsigned HEAD_BOUND  = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   append_valid_i,
    input rd_trk_t                append_trk_i,
    input axi_id_t                append_id_i,
    input logic       [      7:0] append_beats_i,
    input logic                   append_last_i,
    input logic                   append_first_i,
    input logic [RD_TRACKERS-1:0] arrive_i,
    input logic [RD_TRACKERS-1:0] arrive_err_i,
    input logic [RD_TRACKERS-1:0] arrive_zero_i,
    input line_data_t             rbuf_rdata_i,
    input logic                   s_axi_rready_i
);

  localparam int unsigned IDX_WIDTH = $clog2(RD_TRACKERS);
  localparam int unsigned OWNER_WIDTH = (IDS > 1) ? $clog2(IDS) : 1;
  localparam int unsigned WAIT_WIDTH = $clog2(HEAD_BOUND + 1) + 1;
  localparam int unsigned RUN_WIDTH = $clog2(BURST_LINES + 1);

  typedef logic [IDX_WIDTH-1:0] idx_t;
  typedef logic [OWNER_WIDTH-1:0] owner_t;
  typedef logic [RD_TRACKERS-1:0] trk_vec_t;

  // ==========================================================================
  // Buffer under proof
  // ==========================================================================

  logic       done_valid;
  rd_trk_t    done_trk;
  logic       rbuf_re;
  rd_trk_t    rbuf_raddr;
  axi_id_t    r_id;
  line_data_t r_data;
  logic [1:0] r_resp;
  logic       r_last;
  logic       r_valid;
  logic       idle;

  agl_rd_rob #(
      .RD_TRACKERS(RD_TRACKERS),
      .ID_LISTS   (IDS)
  ) u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_trk_i  (append_trk_i),
      .append_id_i   (append_id_i),
      .append_beats_i(append_beats_i),
      .append_last_i (append_last_i),
      .append_first_i(append_first_i),
      .append_phase_i(1'b0),
      .arrive_i      (arrive_i),
      .arrive_err_i  (arrive_err_i),
      .arrive_zero_i (arrive_zero_i),
      .done_valid_o  (done_valid),
      .done_trk_o    (done_trk),
      .rbuf_re_o     (rbuf_re),
      .rbuf_raddr_o  (rbuf_raddr),
      .rbuf_rdata_i  (rbuf_rdata_i),
      .s_axi_rid_o   (r_id),
      .s_axi_rdata_o (r_data),
      .s_axi_rresp_o (r_resp),
      .s_axi_rlast_o (r_last),
      .s_axi_rvalid_o(r_valid),
      .s_axi_rready_i(s_axi_rready_i),
      .beat_phase_o  (),
      .idle_o        (idle)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is held in the first cycle and never again.

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ==========================================================================
  // Shadow of the lines
  // ==========================================================================
  // Kept from the inputs and the done output alone. older_q[t][u] is set
  // when line u of the same ID list was listed as line t was appended, so a
  // line is its list's head once no older line is still listed.

  idx_t     append_idx;
  owner_t   append_owner;
  idx_t     done_idx;
  trk_vec_t append_vec;
  trk_vec_t done_vec;

  assign append_idx   = append_trk_i[IDX_WIDTH-1:0];
  assign append_owner = append_id_i[OWNER_WIDTH-1:0];
  assign done_idx     = done_trk[IDX_WIDTH-1:0];
  assign append_vec   = append_valid_i ? (trk_vec_t'(1) << append_idx) : '0;
  assign done_vec     = done_valid ? (trk_vec_t'(1) << done_idx) : '0;

  trk_vec_t                 listed_q;
  trk_vec_t                 came_q;
  owner_t                   owner_q    [RD_TRACKERS];
  trk_vec_t                 older_q    [RD_TRACKERS];
  logic                     burst_open_q;
  owner_t                   burst_owner_q;
  logic     [RUN_WIDTH-1:0] burst_run_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      listed_q      <= '0;
      came_q        <= '0;
      burst_open_q  <= 1'b0;
      burst_owner_q <= '0;
      burst_run_q   <= '0;
      for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
        owner_q[t] <= '0;
        older_q[t] <= '0;
      end
    end else begin
      listed_q <= (listed_q & ~done_vec) | append_vec;
      came_q   <= (came_q & ~done_vec & ~append_vec) | arrive_i;
      if (append_valid_i) begin
        owner_q[append_idx] <= append_owner;
        for (int unsigned u = 0; u < RD_TRACKERS; u++) begin
          older_q[append_idx][u] <= listed_q[u] && !done_vec[u] && (owner_q[u] == append_owner);
          older_q[u][append_idx] <= 1'b0;
        end
        burst_open_q  <= !append_last_i;
        burst_owner_q <= append_owner;
        burst_run_q   <= append_last_i ? '0 : burst_run_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Interface assumptions
  // ==========================================================================
  // These restate what the read engine promises. A line is appended to a
  // free tracker, the lines of one burst are appended back to back, and a
  // line arrives once, from its append cycle on. IDs, data, error and zero
  // bits and RREADY are left free, and IDs share the IDS lists by their low
  // bits.

  always_comb begin
    if (!init_q) begin
      if (append_valid_i) begin
        assume (append_trk_i < RD_TRACKERS);
        assume (!listed_q[append_idx]);
        assume (append_beats_i < LINE_BEATS);
        assume (append_first_i == !burst_open_q);
        if (burst_open_q) begin
          assume (append_owner == burst_owner_q);
        end
        if (burst_run_q == RUN_WIDTH'(BURST_LINES - 1)) begin
          assume (append_last_i);
        end
      end
      assume ((arrive_i & ~(listed_q | append_vec)) == '0);
      assume ((arrive_i & came_q) == '0);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // delivered once, after arrival, in the order of its ID
`ifndef ROB_FV_BOUND_ONLY
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && done_valid) begin
      assert (done_trk < RD_TRACKERS);
      assert (listed_q[done_idx] && came_q[done_idx]);
      assert ((older_q[done_idx] & listed_q) == '0);
    end
  end
`endif

  // Lemmas. They tie the buffer's lists and stream window to the shadow,
  // and hold the shadow's age order together, so that the properties above
  // become inductive at four trackers.
  trk_vec_t shadow_head;
  trk_vec_t shadow_tail;
  idx_t     shadow_next [RD_TRACKERS];
  trk_vec_t has_next;

  always_comb begin
    for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
      shadow_head[t] = listed_q[t] && ((older_q[t] & listed_q) == '0);
      shadow_tail[t] = listed_q[t];
      has_next[t]    = 1'b0;
      shadow_next[t] = '0;
      for (int unsigned u = 0; u < RD_TRACKERS; u++) begin
        if (listed_q[u] && older_q[u][t]) begin
          shadow_tail[t] = 1'b0;
        end
        // the next line is the younger one whose older set is t's plus t
        if (listed_q[t] && listed_q[u] && older_q[u][t] &&
            ((older_q[u] & listed_q) == ((older_q[t] & listed_q) | (trk_vec_t'(1) << t)))) begin
          has_next[t]    = 1'b1;
          shadow_next[t] = idx_t'(u);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (u_rob.arrived_q == came_q);
      assert (u_rob.head_q == shadow_head);
      for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
        for (int unsigned u = 0; u < RD_TRACKERS; u++) begin
          if (listed_q[t] && listed_q[u] && (t != u)) begin
            assert ((owner_q[t] == owner_q[u]) == (older_q[t][u] || older_q[u][t]));
            assert (!(older_q[t][u] && older_q[u][t]));
          end
          if (listed_q[t] && listed_q[u] && older_q[t][u]) begin
            assert ((older_q[u] & listed_q & ~older_q[t]) == '0);
          end
        end
        if (listed_q[t]) begin
          assert (!older_q[t][t]);
          assert (u_rob.link_q[t] == has_next[t]);
          if (has_next[t]) begin
            assert (u_rob.next_q[t] == shadow_next[t]);
          end
          assert (u_rob.tail_valid_q[owner_q[t]]);
          if (shadow_tail[t]) begin
            assert (u_rob.tail_q[owner_q[t]] == idx_t'(t));
          end
          assert (u_rob.id_q[t][OWNER_WIDTH-1:0] == owner_q[t]);
        end
      end
      for (int unsigned i = 0; i < IDS; i++) begin
        if (u_rob.tail_valid_q[i]) begin
          assert (listed_q[u_rob.tail_q[i]] && (owner_q[u_rob.tail_q[i]] == owner_t'(i)));
        end
      end
      if (u_rob.cur_valid_q) begin
        assert (shadow_head[u_rob.cur_q] && came_q[u_rob.cur_q]);
        assert (u_rob.cur_id_q[OWNER_WIDTH-1:0] == owner_q[u_rob.cur_q]);
      end
      if (u_rob.cand_valid_q) begin
        assert (shadow_head[u_rob.cand_q] && came_q[u_rob.cand_q]);
        assert (!(u_rob.cur_valid_q && (u_rob.cur_q == u_rob.cand_q)));
      end
      if (u_rob.cur_valid_q && u_rob.next1_valid_q) begin
        assert (has_next[u_rob.cur_q] && (shadow_next[u_rob.cur_q] == u_rob.next1_q));
        assert (u_rob.next1_arrived_q == came_q[u_rob.next1_q]);
      end
      if (u_rob.cur_valid_q && u_rob.next1_valid_q && u_rob.next2_valid_q) begin
        assert (has_next[u_rob.next1_q] && (shadow_next[u_rob.next1_q] == u_rob.next2_q));
        assert (u_rob.next2_arrived_q == came_q[u_rob.next2_q]);
      end
    end
  end

  // bounded delivery: an arrived line at the head of its ID is delivered
  // within HEAD_BOUND cycles in which RREADY is high
  trk_vec_t                  waiting_head;
  logic     [WAIT_WIDTH-1:0] head_wait_q [RD_TRACKERS];

  always_comb begin
    for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
      waiting_head[t] = listed_q[t] && came_q[t] && ((older_q[t] & listed_q) == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
      if (!rst_ni || !waiting_head[t] || done_vec[t]) begin
        head_wait_q[t] <= '0;
      end else if (s_axi_rready_i) begin
        head_wait_q[t] <= head_wait_q[t] + 1'b1;
      end
    end
  end

`ifndef ROB_FV_ORDER_ONLY
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
        assert (head_wait_q[t] < WAIT_WIDTH'(HEAD_BOUND));
      end
    end
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic unused_outputs;

  assign unused_outputs = rbuf_re ^ (^rbuf_raddr) ^ (^r_id) ^ (^r_data) ^ (^r_resp) ^ r_last ^
                          r_valid ^ idle;

  logic other_listed;

  always_comb begin
    other_listed = 1'b0;
    for (int unsigned t = 0; t < RD_TRACKERS; t++) begin
      if (listed_q[t] && done_valid && (owner_q[t] != owner_q[done_idx])) begin
        other_listed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (done_valid && (older_q[done_idx] != '0));
      cover (done_valid && (listed_q == '1));
      cover (done_valid && other_listed);
      cover (u_rob.next2_valid_q);
      cover (head_wait_q[0] == WAIT_WIDTH'(3));
    end
  end

endmodule
