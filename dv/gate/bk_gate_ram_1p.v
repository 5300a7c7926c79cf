// One-port memory macro model

`timescale 1ns / 1ps

module bk_gate_ram_1p #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  // Read the old word, then write
  // An enable or address that is not known can have written any word it
  // names, so those words become unknown. The read port is unknown whenever
  // ce_in is not high, as on the macro.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
      mem[addr_in] <= wd_in;
    end else begin
      rd_out <= {WIDTH{1'bx}};
      if (ce_in !== 1'b0 && we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (word = 0; word < DEPTH; word = word + 1) begin
            mem[word] <= {WIDTH{1'bx}};
          end
        end else begin
          mem[addr_in] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule
