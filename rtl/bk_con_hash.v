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

  localparam integer STAGES = 6;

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

  reg [STAGES-1:0] valid_q;
  reg [5:0] session_q[0:STAGES-1];
  reg [31:0] tick_q[0:STAGES-1];
  reg [31:0] x_q[0:STAGES-1];
  reg [31:0] y_q[0:STAGES-1];

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= {STAGES{1'b0}};
      hash_done <= 1'b0;
    end else begin
      valid_q   <= {valid_q[STAGES-2:0], hash_start};
      hash_done <= valid_q[STAGES-1];
    end
  end

  always @(posedge clk) begin
    // Mix the tuple
    x_q[0] <= (hash_remote_ip ^ key1) + (hash_local_ip ^ key2);
    y_q[0] <= {hash_local_port, hash_remote_port} ^ key3;
    x_q[1] <= x_q[0];
    y_q[1] <= y_q[0] + rotl(x_q[0], 13);
    x_q[2] <= x_q[1] + rotl(y_q[1] ^ key1, 7);
    y_q[2] <= y_q[1];
    x_q[3] <= x_q[2];
    y_q[3] <= y_q[2] + rotl(x_q[2] ^ key2, 17);
    x_q[4] <= x_q[3] + rotl(y_q[3] ^ key3, 9);
    y_q[4] <= y_q[3];

    // Whiten with key word 0, then add the clock tick
    x_q[5] <= (x_q[4] ^ rotl(y_q[4], 11)) + key0;
    y_q[5] <= y_q[4];
    hash_iss <= x_q[5] + tick_q[5];
    hash_done_session <= session_q[5];

    session_q[0] <= hash_session;
    tick_q[0] <= hash_tick;
    for (i = 1; i < STAGES; i = i + 1) begin
      session_q[i] <= session_q[i-1];
      tick_q[i] <= tick_q[i-1];
    end
  end

endmodule
