// Ethernet FCS over 64-bit beats

module bk_mac_crc (
    input  wire        mac_clk,
    input  wire        mac_rst_n,
    input  wire        crc_load,
    input  wire        crc_init,
    input  wire        crc_zero,
    input  wire [ 3:0] crc_bytes,
    input  wire [63:0] crc_data,
    output wire [31:0] crc_next
);

  // Shared constants, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bk_mac_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The CRC follows the HyperTransport 3 Core paper, section 4.4: one formula
  // set per count of valid bytes (1 to 8) on one shared 32-bit register, each
  // split into a data term h and a recursive term g. The h terms are
  // registered a stage ahead, so the register loop holds only g, the XOR with
  // h and the select by count.

  // Advance the reflected CRC-32 state over a number of bytes, LSB first
  function [31:0] crc_advance;
    input [31:0] state;
    input [63:0] data;
    input integer bytes;
    integer bit_index;
    reg [31:0] next;
    begin
      next = state;
      for (bit_index = 0; bit_index < 8 * bytes; bit_index = bit_index + 1) begin
        next = {1'b0, next[31:1]} ^ ({32{next[0] ^ data[bit_index]}} & BK_MAC_CRC_POLY);
      end
      crc_advance = next;
    end
  endfunction

  // Build the h and g formula sets
  wire [31:0] data_term [0:8];
  wire [31:0] state_term[0:8];
  wire [31:0] state_in;

  assign data_term[0]  = 32'd0;
  assign state_term[0] = state_in;

  genvar count;
  generate
    for (count = 1; count <= 8; count = count + 1) begin : g_formula
      assign data_term[count]  = crc_advance(32'd0, crc_data, count);
      assign state_term[count] = crc_advance(state_in, 64'd0, count);
    end
  endgenerate

  // Register the data term
  reg [31:0] h_s1_q;
  reg [ 3:0] bytes_s1_q;
  reg        init_s1_q;
  reg        load_s1_q;

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      load_s1_q  <= 1'b0;
      init_s1_q  <= 1'b0;
      bytes_s1_q <= 4'd0;
      h_s1_q     <= 32'd0;
    end else begin
      load_s1_q  <= crc_load;
      init_s1_q  <= crc_init;
      bytes_s1_q <= crc_bytes;
      h_s1_q     <= (crc_zero || crc_bytes > 4'd8) ? 32'd0 : data_term[crc_bytes];
    end
  end

  // Apply the recursive term to the shared register
  reg [31:0] crc_q;

  assign state_in = init_s1_q ? BK_MAC_CRC_INIT : crc_q;
  assign crc_next = ((bytes_s1_q > 4'd8) ? state_in : state_term[bytes_s1_q]) ^ h_s1_q;

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      crc_q <= BK_MAC_CRC_INIT;
    end else if (load_s1_q) begin
      crc_q <= crc_next;
    end
  end

endmodule
