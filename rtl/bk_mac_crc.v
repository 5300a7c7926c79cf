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

  localparam integer TERMS = 96;

  // Find, for each CRC bit after a number of bytes, which state and data bits
  // it is the XOR of. The rows are written out as constants so that every
  // formula is a flat XOR of masked bits, which synthesis builds as a balanced
  // tree rather than as the bit-serial chain of the recurrence.
  function [32*TERMS-1:0] crc_matrix;
    input integer bytes;
    integer bit_index;
    integer row;
    reg [32*TERMS-1:0] rows;
    reg [32*TERMS-1:0] next;
    reg [TERMS-1:0] feedback;
    begin
      for (row = 0; row < 32; row = row + 1) begin
        rows[TERMS*row+:TERMS] = {{(TERMS - 1) {1'b0}}, 1'b1} << row;
      end
      for (bit_index = 0; bit_index < 8 * bytes; bit_index = bit_index + 1) begin
        feedback = rows[0+:TERMS] ^ ({{(TERMS - 1) {1'b0}}, 1'b1} << (32 + bit_index));
        for (row = 0; row < 32; row = row + 1) begin
          next[TERMS*row+:TERMS] = ((row < 31) ? rows[TERMS*(row+1)+:TERMS] : {TERMS{1'b0}}) ^
              (BK_MAC_CRC_POLY[row] ? feedback : {TERMS{1'b0}});
        end
        rows = next;
      end
      crc_matrix = rows;
    end
  endfunction

  // Build the h and g formula sets
  wire [31:0] data_term [0:8];
  wire [31:0] state_term[0:8];
  wire [31:0] state_in;

  assign data_term[0]  = 32'd0;
  assign state_term[0] = state_in;

  genvar count;
  genvar out_bit;
  generate
    for (count = 1; count <= 8; count = count + 1) begin : g_formula
      localparam [32*TERMS-1:0] MATRIX = crc_matrix(count);
      for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin : g_bit
        assign state_term[count][out_bit] = ^(state_in & MATRIX[TERMS*out_bit+:32]);
        assign data_term[count][out_bit]  = ^(crc_data & MATRIX[TERMS*out_bit+32+:64]);
      end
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
