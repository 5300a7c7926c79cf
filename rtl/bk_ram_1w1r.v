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

endmodule
