// ============================================================================
// agl_skid.sv : two-entry skid buffer with a registered ready
// ============================================================================

`include "agl_assert.svh"

module agl_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    output logic             ready_o,
    input  logic             accept_en_i,
    input  logic [WIDTH-1:0] data_i,
    output logic             valid_o,
    input  logic             ready_i,
    output logic [WIDTH-1:0] data_o
);

  logic             main_valid_q;
  logic             main_valid_d;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [WIDTH-1:0] skid_data_q;
  logic             ready_q;
  logic             in_fire;
  logic             out_fire;

  assign in_fire  = valid_i && ready_o;
  assign out_fire = valid_o && ready_i;

  // Ready is a flop, set from next-cycle room in the skid entry and from
  // accept_en_i, which the caller forms from its own next-cycle state. It is
  // low in reset and rises one cycle after reset ends.
  assign ready_o  = ready_q;
  assign valid_o  = main_valid_q;
  assign data_o   = main_data_q;

  always_comb begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (out_fire || !main_valid_q) begin
      main_valid_d = skid_valid_q || in_fire;
      skid_valid_d = 1'b0;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d && accept_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_fire || !main_valid_q) begin
      main_data_q <= skid_valid_q ? skid_data_q : data_i;
    end
    if (in_fire && main_valid_q && !out_fire) begin
      skid_data_q <= data_i;
    end
  end

  `AGL_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, data_o)
  `AGL_ASSERT(a_no_overrun, in_fire |-> !skid_valid_q)

endmodule
