// One-write one-read RAM wrapper

module bk_ram_1w1r #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output reg  [ WIDTH-1:0] ram_rd_data
);

`ifdef SYNTHESIS
  // Arrays over 4,096 bits go to register files, smaller ones to flip-flops
  generate
    if (WIDTH * DEPTH > 4096) begin : g_macro
      wire [WIDTH-1:0] macro_rd_data;

      bk_ram_macro_1w1r #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk        (clk),
          .ram_wr_en  (ram_wr_en),
          .ram_wr_addr(ram_wr_addr),
          .ram_wr_data(ram_wr_data),
          .ram_rd_en  (ram_rd_en),
          .ram_rd_addr(ram_rd_addr),
          .ram_rd_data(macro_rd_data)
      );

      always @* begin
        ram_rd_data = macro_rd_data;
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];

      always @(posedge clk) begin
        if (ram_wr_en) begin
          mem_q[ram_wr_addr] <= ram_wr_data;
        end
      end

      always @(posedge clk) begin
        if (ram_rd_en) begin
          ram_rd_data <= mem_q[ram_rd_addr];
        end
      end
    end
  endgenerate
`else
  // Behavioral model; a read of the address being written returns the old word
  reg [WIDTH-1:0] mem_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_wr_en) begin
      mem_q[ram_wr_addr] <= ram_wr_data;
    end
  end

  always @(posedge clk) begin
    if (ram_rd_en) begin
      ram_rd_data <= mem_q[ram_rd_addr];
    end
  end

`endif

endmodule
