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

  // Each of the seven adds takes two stages, the low half and its carry in
  // the first and the high half in the second, so that no stage holds more
  // than a 16-bit carry chain. The ISS is ready 15 cycles after the start,
  // and bk_con waits for the done pulse.
  localparam integer ADDS = 7;
  localparam integer STAGES = 2 * ADDS;
  localparam integer HALF = 16;
  localparam [ADDS-1:0] TO_X = 7'b1110101;  // adds whose sum replaces x, the others replace y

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
  reg [127:0] key_q;

  always @(posedge clk) begin
    key_q <= hash_key;
  end

  wire [31:0] key0 = key_q[31:0];
  wire [31:0] key1 = key_q[63:32];
  wire [31:0] key2 = key_q[95:64];
  wire [31:0] key3 = key_q[127:96];

  reg [STAGES-1:0] valid_q;
  reg [5:0] session_q[0:STAGES-1];
  reg [31:0] tick_q[0:STAGES-2];

  // Values ahead of each add, and the local port term of the first add
  reg [31:0] x_q[0:ADDS-1];
  reg [31:0] y_q[0:ADDS-1];
  reg [31:0] local_q;

  // Between the halves of each add
  reg [HALF:0] lo_q[0:ADDS-1];
  reg [HALF-1:0] a_hi_q[0:ADDS-1];
  reg [HALF-1:0] b_hi_q[0:ADDS-1];
  reg [31:0] x_mid_q[0:ADDS-1];
  reg [31:0] y_mid_q[0:ADDS-1];

  reg [31:0] add_a[0:ADDS-1];
  reg [31:0] add_b[0:ADDS-1];
  reg [31:0] add_sum[0:ADDS-1];

  integer i;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= {STAGES{1'b0}};
      hash_done <= 1'b0;
    end else begin
      valid_q   <= {valid_q[STAGES-2:0], hash_start};
      hash_done <= valid_q[STAGES-1];
    end
  end

  // Pick the operands of each add
  always @(*) begin
    add_a[0] = x_q[0];
    add_b[0] = local_q;
    add_a[1] = y_q[1];
    add_b[1] = rotl(x_q[1], 13);
    add_a[2] = x_q[2];
    add_b[2] = rotl(y_q[2] ^ key1, 7);
    add_a[3] = y_q[3];
    add_b[3] = rotl(x_q[3] ^ key2, 17);
    add_a[4] = x_q[4];
    add_b[4] = rotl(y_q[4] ^ key3, 9);
    add_a[5] = x_q[5] ^ rotl(y_q[5], 11);
    add_b[5] = key0;
    add_a[6] = x_q[6];
    add_b[6] = tick_q[STAGES-2];
    for (k = 0; k < ADDS; k = k + 1) begin
      add_sum[k] = {
        a_hi_q[k] + b_hi_q[k] + {{(HALF - 1) {1'b0}}, lo_q[k][HALF]}, lo_q[k][HALF-1:0]
      };
    end
  end

  always @(posedge clk) begin
    // Mix the tuple
    x_q[0]  <= hash_remote_ip ^ key1;
    local_q <= hash_local_ip ^ key2;
    y_q[0]  <= {hash_local_port, hash_remote_port} ^ key3;

    // Add the low halves, carry the rest
    for (k = 0; k < ADDS; k = k + 1) begin
      lo_q[k] <= {1'b0, add_a[k][HALF-1:0]} + {1'b0, add_b[k][HALF-1:0]};
      a_hi_q[k] <= add_a[k][31:HALF];
      b_hi_q[k] <= add_b[k][31:HALF];
      x_mid_q[k] <= x_q[k];
      y_mid_q[k] <= y_q[k];
    end

    // Add the high halves into x or y of the next add
    for (k = 1; k < ADDS; k = k + 1) begin
      x_q[k] <= TO_X[k-1] ? add_sum[k-1] : x_mid_q[k-1];
      y_q[k] <= TO_X[k-1] ? y_mid_q[k-1] : add_sum[k-1];
    end

    // Whitened with key word 0 in add 5, plus the clock tick in add 6
    hash_iss <= add_sum[ADDS-1];
    hash_done_session <= session_q[STAGES-1];

    session_q[0] <= hash_session;
    tick_q[0] <= hash_tick;
    for (i = 1; i < STAGES; i = i + 1) begin
      session_q[i] <= session_q[i-1];
    end
    for (i = 1; i < STAGES - 1; i = i + 1) begin
      tick_q[i] <= tick_q[i-1];
    end
  end

endmodule
