// Receive 4-tuple match

module bk_rxp_match (
    input wire clk,
    input wire rst_n,

    // Session settings and states
    input wire [64*32-1:0] cfg_ses_remote_ip,
    input wire [64*16-1:0] cfg_ses_local_port,
    input wire [64*16-1:0] cfg_ses_remote_port,
    input wire [ 64*4-1:0] con_state,

    // TCP header's first beat and the source address
    input wire        rxp_tcp_hdr0_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    // The sequence number in the upper half is not matched
    input wire [63:0] rxp_tcp_view_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] rxp_src_ip_q,

    // Match
    output reg       rxp_match_hit_q,
    output reg [5:0] rxp_match_session_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Ports from the header's first beat, source port first
  wire    [           15:0] rxp_sport_s1 = {rxp_tcp_view_s1[7:0], rxp_tcp_view_s1[15:8]};
  wire    [           15:0] rxp_dport_s1 = {rxp_tcp_view_s1[23:16], rxp_tcp_view_s1[31:24]};

  // Compare the 4-tuple with every session on the header's first beat
  reg     [BK_SESSIONS-1:0] rxp_tuple_hit_q;
  reg     [BK_SESSIONS-1:0] rxp_open_q;
  integer                   s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_tuple_hit_q <= {BK_SESSIONS{1'b0}};
      rxp_open_q <= {BK_SESSIONS{1'b0}};
    end else begin
      for (s = 0; s < BK_SESSIONS; s = s + 1) begin
        if (rxp_tcp_hdr0_s1) begin
          rxp_tuple_hit_q[s] <= cfg_ses_remote_ip[s*32+:32] == rxp_src_ip_q &&
              cfg_ses_remote_port[s*16+:16] == rxp_sport_s1 &&
              cfg_ses_local_port[s*16+:16] == rxp_dport_s1;
        end
        rxp_open_q[s] <= con_state[s*BK_STATE_W+:BK_STATE_W] != BK_ST_CLOSED;
      end
    end
  end

  // Keep the lowest open session that matches, every cycle
  wire [BK_SESSIONS-1:0] rxp_hits = rxp_tuple_hit_q & rxp_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_match_hit_q <= 1'b0;
      rxp_match_session_q <= 6'd0;
    end else begin
      rxp_match_hit_q <= |rxp_hits;
      rxp_match_session_q <= 6'd0;
      for (s = BK_SESSIONS - 1; s >= 0; s = s - 1) begin
        if (rxp_hits[s]) begin
          rxp_match_session_q <= s[5:0];
        end
      end
    end
  end

endmodule
