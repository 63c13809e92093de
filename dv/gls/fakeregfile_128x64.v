// ============================================================================
// fakeregfile_128x64.v : simulation model of the ASAP7 register file
// ============================================================================

// Pin names follow the macro's LEF and Liberty views. The read port has one
// cycle of latency and holds its output while ren_in is low. A read of the
// word written in the same cycle returns X, as in the RTL wrapper's model.

`timescale 1ns / 1ps

module fakeregfile_128x64 (
  input  wire        rclk,
  input  wire        ren_in,
  input  wire [6:0]  raddr_in,
  output reg  [63:0] rdata_out,
  input  wire        wclk,
  input  wire        wen_in,
  input  wire [6:0]  waddr_in,
  input  wire [63:0] wdata_in,
  input  wire [63:0] wmask_in
);

  localparam integer WORDS = 128;

  reg [63:0] mem [0:WORDS-1];

  integer word;

  // ==========================================================================
  // Write port
  // ==========================================================================
  // An unknown enable or address may have written any word, so every word
  // becomes unknown.

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= 64'bx;
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (^raddr_in === 1'bx) begin
        rdata_out <= 64'bx;
      end else if (wen_in !== 1'b0 && (^waddr_in === 1'bx || waddr_in == raddr_in)) begin
        rdata_out <= 64'bx;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 64'bx;
    end
  end

endmodule
