// ISS generator for bk_con

module bk_con_hash (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         hash_start,
    input  wire [  5:0] hash_session,
    input  wire [ 31:0] hash_remote_ip,
    input  wire [ 31:0] hash_local_ip,
    input  wire [ 15:0] hash_local_port,
    input  wire [ 15:0] hash_remote_port,
    input  wire [127:0] hash_key,
    input  wire [ 31:0] hash_tick,
    output reg          hash_done,
    output reg  [  5:0] hash_done_session,
    output reg  [ 31:0] hash_iss
);

  // The mixing below is an add-rotate-xor keyed permutation that spreads the
  // 4-tuple over all 32 bits. It is not a cryptographic hash. Key word 0 is
  // added last, so that a test can place the ISS anywhere by choosing it.

  // Seven adds, each over two cycles: the low half and its carry, then the
  // high half. Only an open waits on the result, so latency costs nothing.
  localparam integer ADDS = 7;
  localparam integer STAGES = 2 * ADDS - 1;

  function [31:0] rotl;
    input [31:0] value;
    input integer amount;
    begin
      rotl = (value << amount) | (value >> (32 - amount));
    end
  endfunction

  // Keep a local copy of the key, because it comes from the register block
  // across the die and enters an add in every stage. A write takes effect a
  // cycle later.
  reg  [127:0] key_q;

  always @(posedge clk) begin
    key_q <= hash_key;
  end

  wire [31:0] key0 = key_q[31:0];
  wire [31:0] key1 = key_q[63:32];
  wire [31:0] key2 = key_q[95:64];
  wire [31:0] key3 = key_q[127:96];

  // Register the tuple first, because it is picked from 64 sessions' settings
  reg in_valid_q;
  reg [5:0] in_session_q;
  reg [31:0] in_remote_ip_q;
  reg [31:0] in_local_ip_q;
  reg [31:0] in_ports_q;
  reg [31:0] in_tick_q;

  reg [STAGES-1:0] valid_q;
  reg [5:0] session_q[0:STAGES-1];
  reg [31:0] tick_q[0:STAGES-2];

  // First half of each add, and the word that passes it by
  reg [16:0] low_q[0:ADDS-1];
  reg [15:0] high_a_q[0:ADDS-1];
  reg [15:0] high_b_q[0:ADDS-1];
  reg [31:0] keep_q[0:ADDS-3];

  // Words after each add
  reg [31:0] x_q[0:ADDS-2];
  reg [31:0] y_q[0:ADDS-3];

  wire [31:0] sum[0:ADDS-1];

  genvar g;
  generate
    for (g = 0; g < ADDS; g = g + 1) begin : g_sum
      assign sum[g] = {high_a_q[g] + high_b_q[g] + {15'd0, low_q[g][16]}, low_q[g][15:0]};
    end
  endgenerate

  // Operands of each add
  reg [31:0] operand_a[0:ADDS-1];
  reg [31:0] operand_b[0:ADDS-1];

  always @(*) begin
    operand_a[0] = in_remote_ip_q ^ key1;
    operand_b[0] = in_local_ip_q ^ key2;
    operand_a[1] = y_q[0];
    operand_b[1] = rotl(x_q[0], 13);
    operand_a[2] = x_q[1];
    operand_b[2] = rotl(y_q[1] ^ key1, 7);
    operand_a[3] = y_q[2];
    operand_b[3] = rotl(x_q[2] ^ key2, 17);
    operand_a[4] = x_q[3];
    operand_b[4] = rotl(y_q[3] ^ key3, 9);
    operand_a[5] = x_q[4] ^ rotl(y_q[4], 11);
    operand_b[5] = key0;
    operand_a[6] = x_q[5];
    operand_b[6] = tick_q[STAGES-2];
  end

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      valid_q <= {STAGES{1'b0}};
      hash_done <= 1'b0;
    end else begin
      in_valid_q <= hash_start;
      valid_q <= {valid_q[STAGES-2:0], in_valid_q};
      hash_done <= valid_q[STAGES-1];
    end
  end

  always @(posedge clk) begin
    in_session_q <= hash_session;
    in_remote_ip_q <= hash_remote_ip;
    in_local_ip_q <= hash_local_ip;
    in_ports_q <= {hash_local_port, hash_remote_port};
    in_tick_q <= hash_tick;

    // Low halves
    for (i = 0; i < ADDS; i = i + 1) begin
      low_q[i] <= {1'b0, operand_a[i][15:0]} + {1'b0, operand_b[i][15:0]};
      high_a_q[i] <= operand_a[i][31:16];
      high_b_q[i] <= operand_b[i][31:16];
    end

    // Mix the tuple, x and y in turn
    keep_q[0] <= in_ports_q ^ key3;
    x_q[0] <= sum[0];
    y_q[0] <= keep_q[0];
    keep_q[1] <= x_q[0];
    y_q[1] <= sum[1];
    x_q[1] <= keep_q[1];
    keep_q[2] <= y_q[1];
    x_q[2] <= sum[2];
    y_q[2] <= keep_q[2];
    keep_q[3] <= x_q[2];
    y_q[3] <= sum[3];
    x_q[3] <= keep_q[3];
    keep_q[4] <= y_q[3];
    x_q[4] <= sum[4];
    y_q[4] <= keep_q[4];

    // Whiten with key word 0, then add the clock tick
    x_q[5] <= sum[5];
    hash_iss <= sum[6];
    hash_done_session <= session_q[STAGES-1];

    session_q[0] <= in_session_q;
    tick_q[0] <= in_tick_q;
    for (i = 1; i < STAGES; i = i + 1) begin
      session_q[i] <= session_q[i-1];
    end
    for (i = 1; i < STAGES - 1; i = i + 1) begin
      tick_q[i] <= tick_q[i-1];
    end
  end

endmodule
