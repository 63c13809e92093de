// ============================================================================
// agl_age_phase.sv : registered presence of pending ages per phase
// ============================================================================

`include "agl_assert.svh"

module agl_age_phase #(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned GROUP   = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [ENTRIES-1:0] pending_i,
    input  logic [ENTRIES-1:0] phase_i,
    output logic [        1:0] phase_o
);

  localparam int unsigned GROUPS = (ENTRIES + GROUP - 1) / GROUP;

  logic [GROUPS-1:0] group_d[2];
  logic [GROUPS-1:0] group_q[2];
  logic [       1:0] phase_q;

  // Group OR
  always_comb begin
    group_d[0] = '0;
    group_d[1] = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (pending_i[entry]) begin
        group_d[phase_i[entry]][entry/GROUP] = 1'b1;
      end
    end
  end

  // Two register stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q[0] <= '0;
      group_q[1] <= '0;
      phase_q    <= '0;
    end else begin
      group_q <= group_d;
      phase_q <= {|group_q[1], |group_q[0]};
    end
  end

  assign phase_o = phase_q;

  `AGL_ASSERT_KNOWN(a_pending_known, 1'b1, pending_i)
  `AGL_ASSERT_KNOWN(a_phase_known, 1'b1, phase_i & pending_i)

endmodule
