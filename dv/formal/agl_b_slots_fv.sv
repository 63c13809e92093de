// ============================================================================
// agl_b_slots_fv.sv : formal harness for the B-slot pool
// ============================================================================

module agl_b_slots_fv
  import agl_pkg::*;
#(
    parameter int unsigned B_SLOTS = 4
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    accept_i,
    input logic    alloc_i,
    input axi_id_t alloc_id_i,
    input logic    line_valid_i,
    input bslot_t  line_slot_i,
    input logic    line_last_i,
    input logic    line_error_i,
    input logic    bdone_ord_valid_i,
    input bdone_t  bdone_ord_i,
    input logic    bdone_rec_valid_i,
    input bdone_t  bdone_rec_i,
    input logic    s_axi_bready_i
);

  localparam int unsigned SLOT_WIDTH = $clog2(B_SLOTS);
  localparam int unsigned COUNT_WIDTH = SLOT_WIDTH + 1;

  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic [B_SLOTS-1:0] slot_vec_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // ==========================================================================
  // Slots under proof
  // ==========================================================================

  logic          accept_ok;
  logic          alloc_avail;
  bslot_t        alloc_slot;
  axi_id_t       bid;
  logic    [1:0] bresp;
  logic          bvalid;
  logic          idle;

  agl_b_slots #(
      .B_SLOTS(B_SLOTS)
  ) u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accept_i         (accept_i),
      .accept_ok_next_o (accept_ok),
      .alloc_i          (alloc_i),
      .alloc_id_i       (alloc_id_i),
      .alloc_avail_o    (alloc_avail),
      .alloc_slot_o     (alloc_slot),
      .line_valid_i     (line_valid_i),
      .line_slot_i      (line_slot_i),
      .line_last_i      (line_last_i),
      .line_error_i     (line_error_i),
      .bdone_ord_valid_i(bdone_ord_valid_i),
      .bdone_ord_i      (bdone_ord_i),
      .bdone_rec_valid_i(bdone_rec_valid_i),
      .bdone_rec_i      (bdone_rec_i),
      .s_axi_bid_o      (bid),
      .s_axi_bresp_o    (bresp),
      .s_axi_bvalid_o   (bvalid),
      .s_axi_bready_i   (s_axi_bready_i),
      .idle_o           (idle)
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
  // Slots taken and returned
  // ==========================================================================
  // A slot is taken at the allocation port and returned when its B is
  // buffered, which is an internal event of the pool.

  logic  send_fire;
  slot_t send_idx;
  slot_t alloc_idx;

  assign send_fire = u_slots.send_fire;
  assign send_idx  = u_slots.send_idx;
  assign alloc_idx = alloc_slot[SLOT_WIDTH-1:0];

  slot_vec_t taken_q;
  count_t    taken_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      taken_count_q <= '0;
    end else begin
      if (send_fire) begin
        taken_q[send_idx] <= 1'b0;
      end
      if (alloc_i) begin
        taken_q[alloc_idx] <= 1'b1;
      end
      taken_count_q <= taken_count_q + count_t'(alloc_i) - count_t'(send_fire);
    end
  end

  // ==========================================================================
  // Front-end contract
  // ==========================================================================
  // The front end allocates only while a slot is offered and names only
  // open slots in line and done events. Every other input is free.

  always_comb begin
    if (!init_q) begin
      if (alloc_i) begin
        assume (alloc_avail);
      end
      if (line_valid_i) begin
        assume (line_slot_i < B_SLOTS);
        assume (taken_q[line_slot_i[SLOT_WIDTH-1:0]]);
      end
      if (bdone_ord_valid_i) begin
        assume (bdone_ord_i.bslot < B_SLOTS);
        assume (taken_q[bdone_ord_i.bslot[SLOT_WIDTH-1:0]]);
      end
      if (bdone_rec_valid_i) begin
        assume (bdone_rec_i.bslot < B_SLOTS);
        assume (taken_q[bdone_rec_i.bslot[SLOT_WIDTH-1:0]]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  function automatic count_t ones(input slot_vec_t vec);
    count_t total;
    total = '0;
    for (int unsigned i = 0; i < B_SLOTS; i++) begin
      total = total + count_t'(vec[i]);
    end
    return total;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // never handed out twice without a return in between
      assert (!alloc_i || !taken_q[alloc_idx]);
      assert (alloc_slot < B_SLOTS);

      // a returned slot was taken
      assert (!send_fire || taken_q[send_idx]);

      // free plus taken is constant
      assert ((u_slots.free_count_q + taken_count_q) == count_t'(B_SLOTS));
      assert (ones(taken_q) == taken_count_q);

      // an allocation always succeeds while a slot is free
      assert (alloc_avail == (taken_q != '1));
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (!alloc_avail);
      cover (alloc_i && send_fire);
    end
  end

endmodule
