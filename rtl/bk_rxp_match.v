// Receive 4-tuple match

module bk_rxp_match (
    input wire clk,
    input wire rst_n,

    // Session settings and states
    input wire [64*32-1:0] cfg_ses_remote_ip,
    input wire [64*16-1:0] cfg_ses_local_port,
    input wire [64*16-1:0] cfg_ses_remote_port,
    input wire [ 64*4-1:0] con_state,

    // TCP header's first beat and the 4-tuple
    input wire        rxp_tcp_hdr0_s1,
    input wire [31:0] rxp_src_ip_q,
    input wire [15:0] rxp_sport_q,
    input wire [15:0] rxp_dport_q,

    // Match, for the verdict cycle
    output wire       rxp_match_hit,
    output reg  [5:0] rxp_match_session
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Compare the source address with every session once it has landed, and the
  // ports in the cycle after the header's first beat, from registers
  reg     [BK_SESSIONS-1:0] rxp_ip_hit_q;
  reg     [BK_SESSIONS-1:0] rxp_tuple_hit_q;
  reg     [BK_SESSIONS-1:0] rxp_open_q;
  reg                       rxp_hdr0_q;
  integer                   s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_hdr0_q <= 1'b0;
      rxp_ip_hit_q <= {BK_SESSIONS{1'b0}};
      rxp_tuple_hit_q <= {BK_SESSIONS{1'b0}};
      rxp_open_q <= {BK_SESSIONS{1'b0}};
    end else begin
      rxp_hdr0_q <= rxp_tcp_hdr0_s1;
      for (s = 0; s < BK_SESSIONS; s = s + 1) begin
        rxp_ip_hit_q[s] <= cfg_ses_remote_ip[s*32+:32] == rxp_src_ip_q;
        if (rxp_hdr0_q) begin
          rxp_tuple_hit_q[s] <= rxp_ip_hit_q[s] && cfg_ses_remote_port[s*16+:16] == rxp_sport_q &&
              cfg_ses_local_port[s*16+:16] == rxp_dport_q;
        end
        rxp_open_q[s] <= con_state[s*BK_STATE_W+:BK_STATE_W] != BK_ST_CLOSED;
      end
    end
  end

  // Take the lowest open session that matches
  wire [BK_SESSIONS-1:0] rxp_hits = rxp_tuple_hit_q & rxp_open_q;

  assign rxp_match_hit = |rxp_hits;

  always @* begin
    rxp_match_session = 6'd0;
    for (s = BK_SESSIONS - 1; s >= 0; s = s - 1) begin
      if (rxp_hits[s]) begin
        rxp_match_session = s[5:0];
      end
    end
  end

endmodule
