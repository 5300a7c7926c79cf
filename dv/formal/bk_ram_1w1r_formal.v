// One-address RAM model for proofs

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

  // Keep only the chosen word. Its address has no reset and never changes,
  // so the solver picks it, and every other word reads as a free value.
  reg  [ADDR_W-1:0] chosen_addr;
  reg  [ WIDTH-1:0] chosen_word;
  wire [ WIDTH-1:0] other_word;

  always @(posedge clk) begin
    chosen_addr <= chosen_addr;
    if (ram_wr_en && ram_wr_addr == chosen_addr) begin
      chosen_word <= ram_wr_data;
    end
    if (ram_rd_en) begin
      ram_rd_data <= (ram_rd_addr == chosen_addr) ? chosen_word : other_word;
    end
  end

endmodule
