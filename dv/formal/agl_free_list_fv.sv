// ============================================================================
// agl_free_list_fv.sv : formal harness for the index pool
// ============================================================================

module agl_free_list_fv #(
    parameter int unsigned ENTRIES = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       pop_i,
    input logic                       push_i,
    input logic [$clog2(ENTRIES)-1:0] push_idx_i
);

  localparam int unsigned IDX_WIDTH = $clog2(ENTRIES);
  localparam int unsigned COUNT_WIDTH = IDX_WIDTH + 1;

  typedef logic [IDX_WIDTH-1:0] idx_t;
  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // ==========================================================================
  // Pool under proof
  // ==========================================================================

  logic avail;
  idx_t idx;
  logic empty;
  logic full;

  agl_free_list #(
      .ENTRIES  (ENTRIES),
      .IDX_WIDTH(IDX_WIDTH)
  ) u_list (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .avail_o   (avail),
      .idx_o     (idx),
      .pop_i     (pop_i),
      .push_i    (push_i),
      .push_idx_i(push_idx_i),
      .empty_o   (empty),
      .full_o    (full)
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
  // Allocations seen at the ports
  // ==========================================================================

  entry_vec_t taken_q;
  count_t     taken_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      taken_count_q <= '0;
    end else begin
      if (push_i) begin
        taken_q[push_idx_i] <= 1'b0;
      end
      if (pop_i) begin
        taken_q[idx] <= 1'b1;
      end
      taken_count_q <= taken_count_q + count_t'(pop_i) - count_t'(push_i);
    end
  end

  // ==========================================================================
  // User contract
  // ==========================================================================
  // A pop only while an index is offered, and a push only of an index that
  // is allocated. Nothing else limits the inputs, so pops and pushes may
  // meet in any cycle.

  always_comb begin
    if (!init_q) begin
      if (pop_i) begin
        assume (avail);
      end
      if (push_i) begin
        assume (push_idx_i < ENTRIES);
        assume (taken_q[push_idx_i]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  function automatic count_t ones(input entry_vec_t vec);
    count_t total;
    total = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      total = total + count_t'(vec[i]);
    end
    return total;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // never handed out twice without a push in between
      assert (!pop_i || !taken_q[idx]);
      assert (!avail || !taken_q[idx]);

      // the pool's own record matches the allocations, so its check on a
      // push fires exactly for an index that was not allocated
      assert (u_list.free_q == ~taken_q);

      // free plus allocated is constant
      assert ((ones(u_list.free_q) + taken_count_q) == count_t'(ENTRIES));
      assert (ones(taken_q) == taken_count_q);

      // a pop always succeeds while any index is free
      assert (avail == (taken_q != '1));
      assert (empty == (taken_q == '1));
      assert (full == (taken_q == '0));
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic drained_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else if (empty) begin
      drained_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (empty && push_i);
      cover (pop_i && push_i && (taken_count_q == count_t'(ENTRIES - 1)));
      cover (full && drained_q);
    end
  end

endmodule
