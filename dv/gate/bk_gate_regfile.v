// One-write one-read register file macro model

`timescale 1ns / 1ps

module bk_gate_regfile #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  // Write the bits under the mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          mem[word] <= {WIDTH{1'bx}};
        end
      end else begin
        mem[waddr_in] <= {WIDTH{1'bx}};
      end
    end
  end

  // Read the word
  // A read of the word that the same clock edge writes is unknown, because
  // the macro gives no value for it. The check assumes that both ports share
  // one clock, as every instance in the design does.
  always @(posedge rclk) begin
    if (ren_in !== 1'b1 || ^raddr_in === 1'bx) begin
      rdata_out <= {WIDTH{1'bx}};
    end else if (wen_in !== 1'b0 && (^waddr_in === 1'bx || waddr_in == raddr_in)) begin
      rdata_out <= {WIDTH{1'bx}};
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
