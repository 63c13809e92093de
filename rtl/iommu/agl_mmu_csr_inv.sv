// ============================================================================
// agl_mmu_csr_inv.sv : invalidation command sequencer
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_csr_inv
  import agl_mmu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     start_i,
    input  inv_cmd_t command_i,
    output logic     busy_o,
    output logic     complete_o,

    output logic     inv_valid_o,
    output inv_cmd_t inv_o,
    output logic     epoch_o,

    input  logic old_epoch_pending_i[2],
    output logic drain_load_o,
    input  logic drain_busy_i
);

  typedef enum logic [2:0] {
    INV_IDLE,
    INV_ISSUE,
    INV_SETTLE,
    INV_QUEUES,
    INV_LOAD,
    INV_DRAIN
  } inv_state_e;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // The command runs in the cycle after the INV_CMD write and the epoch flips
  // at its end. The queues are first looked at one cycle later, so that a
  // registered pending flag has compared against the new epoch. The drain
  // status is registered and shows the load from the cycle after the pulse.

  inv_state_e state_q;
  inv_state_e state_d;
  logic       inv_valid_q;
  inv_cmd_t   inv_q;
  logic       epoch_q;
  logic       drain_load_q;
  logic       complete;
  logic       queues_pending;

  assign queues_pending = old_epoch_pending_i[0] || old_epoch_pending_i[1];

  always_comb begin
    state_d  = state_q;
    complete = 1'b0;
    unique case (state_q)
      INV_IDLE: begin
        if (start_i) begin
          state_d = INV_ISSUE;
        end
      end
      INV_ISSUE: begin
        state_d = INV_SETTLE;
      end
      INV_SETTLE: begin
        state_d = INV_QUEUES;
      end
      INV_QUEUES: begin
        if (!queues_pending) begin
          state_d = INV_LOAD;
        end
      end
      INV_LOAD: begin
        state_d = INV_DRAIN;
      end
      INV_DRAIN: begin
        if (!drain_busy_i) begin
          state_d  = INV_IDLE;
          complete = 1'b1;
        end
      end
      default: begin
        state_d = INV_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= INV_IDLE;
      inv_valid_q  <= 1'b0;
      inv_q        <= '0;
      epoch_q      <= 1'b0;
      drain_load_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      inv_valid_q  <= (state_d == INV_ISSUE);
      drain_load_q <= (state_d == INV_LOAD);
      if (state_q == INV_ISSUE) begin
        epoch_q <= !epoch_q;
      end
      if (start_i && (state_q == INV_IDLE)) begin
        inv_q <= command_i;
      end
    end
  end

  assign busy_o       = (state_q != INV_IDLE);
  assign complete_o   = complete;
  assign inv_valid_o  = inv_valid_q;
  assign inv_o        = inv_q;
  assign epoch_o      = epoch_q;
  assign drain_load_o = drain_load_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_one_command, start_i |-> !busy_o)
  `AGL_ASSERT(a_command_pulse, inv_valid_o |=> !inv_valid_o)
  `AGL_ASSERT(a_command_after_start, inv_valid_o |-> $past(start_i))
  `AGL_ASSERT(a_epoch_flip, (epoch_o != $past(epoch_o)) |-> $past(inv_valid_o))
  `AGL_ASSERT(a_load_pulse, drain_load_o |=> !drain_load_o)
  `AGL_ASSERT(a_load_after_queues, drain_load_o |-> !$past(queues_pending))
  `AGL_ASSERT(a_complete_after_drain, complete_o |-> !drain_busy_i && !drain_load_o)
  `AGL_ASSERT(a_known_command, inv_valid_o |-> (inv_o.kind != INV_NONE) && (inv_o.kind <= INV_SYNC))
  `AGL_COVER(c_queue_wait, (state_q == INV_QUEUES) && queues_pending)
  `AGL_COVER(c_drain_wait, (state_q == INV_DRAIN) && drain_busy_i)

endmodule
