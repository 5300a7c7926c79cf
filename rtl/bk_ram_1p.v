// One-port RAM wrapper

module bk_ram_1p #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10,
    // Depth of the macros to tile with, 0 to pick the tiling of least area.
    // Only synthesis reads it.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer MACRO_DEPTH = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output reg  [ WIDTH-1:0] ram_rdata
);

`ifdef SYNTHESIS
  // Arrays over 4,096 bits go to macros, smaller ones to flip-flops
  generate
    if (WIDTH * DEPTH > 4096) begin : g_macro
      wire [WIDTH-1:0] macro_rdata;

      bk_ram_macro_1p #(
          .WIDTH      (WIDTH),
          .DEPTH      (DEPTH),
          .ADDR_W     (ADDR_W),
          .MACRO_DEPTH(MACRO_DEPTH)
      ) u_macro (
          .clk      (clk),
          .ram_en   (ram_en),
          .ram_we   (ram_we),
          .ram_addr (ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(macro_rdata)
      );

      always @* begin
        ram_rdata = macro_rdata;
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            mem_q[ram_addr] <= ram_wdata;
          end else begin
            ram_rdata <= mem_q[ram_addr];
          end
        end
      end
    end
  endgenerate
`else
  // Behavioral model, replaced by a macro or flops in synthesis
  reg [WIDTH-1:0] mem_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem_q[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem_q[ram_addr];
      end
    end
  end

`endif

endmodule
