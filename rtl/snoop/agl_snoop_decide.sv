// ============================================================================
// agl_snoop_decide.sv : snoop decision, retire wait and response
// ============================================================================

`include "agl_assert.svh"

module agl_snoop_decide
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter  int unsigned SLOTS       = RX_CREDITS,
    // Retire wait past which the unit's answer bound stops counting. A lone
    // forced commit retires four cycles after its decision. Older forced
    // commits, a head turn or a missing DAT.O credit can add more.
    parameter  int unsigned RETIRE_WAIT = 8,
    localparam int unsigned SLOT_BITS   = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Decision stage
    input  logic     decide_valid_i,
    input  snp_tag_t decide_stag_i,
    input  wr_trk_t  decide_trk_i,
    input  logic     owner_granted_i,
    input  logic     owner_retired_i,
    input  logic     owner_retire_failed_i,
    input  logic     owner_cancel_queued_i,
    input  logic     query_eligible_i,
    input  logic     query_busy_i,
    output logic     force_o,
    output logic     drop_o,
    output logic     requeue_o,
    output logic     replace_o,

    // Retire events from the ordering engine
    input  logic    retire_valid_i,
    input  wr_trk_t retire_trk_i,
    input  logic    retire_failed_i,
    output logic    retire_absorb_o,

    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output snp_rsp_msg_t rsp_o
);

  function automatic logic [SLOT_BITS-1:0] next_slot(logic [SLOT_BITS-1:0] slot);
    return (slot == SLOT_BITS'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  typedef enum logic [1:0] {
    SLOT_EMPTY  = 2'd0,
    SLOT_RETIRE = 2'd1,
    SLOT_DONE   = 2'd2
  } slot_state_e;

  slot_state_e                  slot_state_q [SLOTS];
  slot_state_e                  slot_state_d [SLOTS];
  snp_status_e                  slot_status_q[SLOTS];
  snp_status_e                  slot_status_d[SLOTS];
  snp_tag_t                     slot_stag_q  [SLOTS];
  wr_trk_t                      slot_trk_q   [SLOTS];

  logic         [    SLOTS-1:0] slot_empty;
  logic         [    SLOTS-1:0] slot_done;
  logic         [SLOT_BITS-1:0] alloc_idx;
  logic         [SLOT_BITS-1:0] send_idx;
  logic                         send_valid;
  logic                         rsp_load;

  logic                         park;
  logic                         answer_now;
  snp_status_e                  answer_status;

  logic                         rsp_valid_q;
  snp_rsp_msg_t                 rsp_q;

  // ==========================================================================
  // Decision
  // ==========================================================================
  // An owner whose tracker retired in the previous cycle is not queried. A
  // failed retire there has queued a CANCEL, which the snoop replaces.

  always_comb begin
    force_o       = 1'b0;
    drop_o        = 1'b0;
    requeue_o     = 1'b0;
    replace_o     = 1'b0;
    park          = 1'b0;
    answer_now    = 1'b0;
    answer_status = SNP_RSP_RELEASED;

    if (decide_valid_i) begin
      if (owner_retired_i) begin
        replace_o     = owner_retire_failed_i;
        answer_now    = 1'b1;
        answer_status = owner_retire_failed_i ? SNP_RSP_CANCELLED : SNP_RSP_RELEASED;
      end else if (owner_granted_i) begin
        if (query_busy_i) begin
          park = 1'b1;
        end else if (query_eligible_i) begin
          force_o = 1'b1;
          park    = 1'b1;
        end else begin
          drop_o        = 1'b1;
          requeue_o     = 1'b1;
          answer_now    = 1'b1;
          answer_status = SNP_RSP_CANCELLED;
        end
      end else if (owner_cancel_queued_i) begin
        replace_o     = 1'b1;
        answer_now    = 1'b1;
        answer_status = SNP_RSP_CANCELLED;
      end else begin
        answer_now = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================
  // Slots form a ring in decision order, and responses leave from its head.
  // Answers therefore leave in arrival order, and an answer waits only for
  // older ones, each of which has its own bound. The ring has no admission
  // check. A SNP credit returns only with an answer, so the snoops in lookup,
  // in slots and in the response register never outnumber SLOTS.

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_empty[s] = (slot_state_q[s] == SLOT_EMPTY);
      slot_done[s]  = (slot_state_q[s] == SLOT_DONE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_idx <= '0;
      send_idx  <= '0;
    end else begin
      if (park || answer_now) begin
        alloc_idx <= next_slot(alloc_idx);
      end
      if (rsp_load) begin
        send_idx <= next_slot(send_idx);
      end
    end
  end

  assign send_valid = slot_done[send_idx];
  assign rsp_load   = send_valid && (!rsp_valid_q || rsp_ready_i);

  always_comb begin
    retire_absorb_o = 1'b0;
    slot_state_d    = slot_state_q;
    slot_status_d = slot_status_q;

    for (int unsigned s = 0; s < SLOTS; s++) begin
      if ((slot_state_q[s] == SLOT_RETIRE) && retire_valid_i &&
          (slot_trk_q[s] == retire_trk_i)) begin
        slot_state_d[s]  = SLOT_DONE;
        slot_status_d[s] = retire_failed_i ? SNP_RSP_CANCELLED : SNP_RSP_RELEASED;
        if (retire_failed_i) begin
          retire_absorb_o = 1'b1;
        end
      end
    end

    if (rsp_load) begin
      slot_state_d[send_idx] = SLOT_EMPTY;
    end

    if (park) begin
      slot_state_d[alloc_idx] = SLOT_RETIRE;
    end else if (answer_now) begin
      slot_state_d[alloc_idx]  = SLOT_DONE;
      slot_status_d[alloc_idx] = answer_status;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        slot_state_q[s]  <= SLOT_EMPTY;
        slot_status_q[s] <= SNP_RSP_RELEASED;
      end
    end else begin
      slot_state_q  <= slot_state_d;
      slot_status_q <= slot_status_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park || answer_now) begin
      slot_stag_q[alloc_idx] <= decide_stag_i;
      slot_trk_q[alloc_idx]  <= decide_trk_i;
    end
  end

  // ==========================================================================
  // Response register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (!rsp_valid_q || rsp_ready_i) begin
      rsp_valid_q <= send_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_q.status <= slot_status_q[send_idx];
      rsp_q.src    <= '0;
      rsp_q.stag   <= slot_stag_q[send_idx];
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_slot_free, (park || answer_now) |-> slot_empty[alloc_idx])
  `AGL_ASSERT(a_one_outcome, decide_valid_i |-> (park ^ answer_now))
  `AGL_ASSERT(a_force_drop_excl, !(force_o && drop_o))
  `AGL_ASSERT_HANDSHAKE(a_rsp, rsp_valid_o, rsp_ready_i, rsp_o)

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT
  // Retire wait of each parked slot. The answer bound of the unit pauses
  // while a retire is owed past RETIRE_WAIT, because this unit cannot see
  // the DAT.O credits. The bound with those credits is checked exactly at the
  // fabric ports of the top (a_snoop_port_bound).
  localparam int unsigned WAIT_BITS = $clog2(RETIRE_WAIT + 1);

  logic [WAIT_BITS-1:0] park_wait_q[SLOTS];
  logic [    SLOTS-1:0] park_late;
  logic                 retire_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        park_wait_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (slot_state_q[s] != SLOT_RETIRE) begin
          park_wait_q[s] <= '0;
        end else if (!park_late[s]) begin
          park_wait_q[s] <= park_wait_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      park_late[s] = (slot_state_q[s] == SLOT_RETIRE) && (park_wait_q[s] == WAIT_BITS'(RETIRE_WAIT));
    end
  end

  assign retire_late = |park_late;
`endif
`endif

endmodule
