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
    input  logic [WIDTH-1:0] data_i,
    output logic             valid_o,
    input  logic             ready_i,
    output logic [WIDTH-1:0] data_o
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_fire;
  logic             out_fire;

  assign in_fire  = valid_i && ready_o;
  assign out_fire = valid_o && ready_i;

  // Ready is the registered emptiness of the skid entry
  assign ready_o  = !skid_valid_q;
  assign valid_o  = main_valid_q;
  assign data_o   = main_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_fire || !main_valid_q) begin
        main_valid_q <= skid_valid_q || in_fire;
        skid_valid_q <= 1'b0;
      end else if (in_fire) begin
        skid_valid_q <= 1'b1;
      end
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

endmodule
