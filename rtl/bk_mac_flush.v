// Flush handshake between the core and MAC domains

module bk_mac_flush (
    input  wire clk,
    input  wire rst_n,
    input  wire mac_clk,
    input  wire mac_rst_n,
    output wire core_run,
    output wire mac_run
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_mac_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Restart both sides on a reset of either. The handshake registers and
  // their synchronizers of both domains clear together, so neither side can
  // act on a state that the other held before its reset.
  wire both_rst_n = rst_n & mac_rst_n;
  wire core_link_rst_n;
  wire mac_link_rst_n;

  bk_rst_sync u_core_link_rst (
      .clk      (clk),
      .rst_in_n (both_rst_n),
      .rst_out_n(core_link_rst_n)
  );

  bk_rst_sync u_mac_link_rst (
      .clk      (mac_clk),
      .rst_in_n (both_rst_n),
      .rst_out_n(mac_link_rst_n)
  );

  // Core side
  reg  [1:0] mac_link_q;
  reg  [1:0] core_state_q;
  reg  [1:0] core_state_next;
  reg        core_req_q;
  wire [1:0] link_seen;

  bk_sync2 #(
      .WIDTH(2)
  ) u_link_sync (
      .clk     (clk),
      .rst_n   (core_link_rst_n),
      .sync_in (mac_link_q),
      .sync_out(link_seen)
  );

  always @* begin
    core_state_next = core_state_q;
    case (core_state_q)
      BK_MAC_CORE_IDLE: begin
        // Request as soon as the core ends of both FIFOs are flushed. Waiting
        // for the MAC side to show ready would cost a crossing each way.
        if (!core_run && link_seen != BK_MAC_LINK_RUN) begin
          core_state_next = BK_MAC_CORE_REQ;
        end
      end
      BK_MAC_CORE_REQ: begin
        if (link_seen == BK_MAC_LINK_RUN) begin
          core_state_next = BK_MAC_CORE_RUN;
        end
      end
      default: begin
        if (link_seen != BK_MAC_LINK_RUN) begin
          core_state_next = BK_MAC_CORE_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge core_link_rst_n) begin
    if (!core_link_rst_n) begin
      core_state_q <= BK_MAC_CORE_IDLE;
      core_req_q   <= 1'b0;
    end else begin
      core_state_q <= core_state_next;
      core_req_q   <= (core_state_next != BK_MAC_CORE_IDLE);
    end
  end

  // Register the run flag twice, because the handshake registers clear
  // asynchronously on a reset of the other domain
  wire      core_run_raw = (core_state_q == BK_MAC_CORE_RUN) && (link_seen == BK_MAC_LINK_RUN);
  reg [1:0] core_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_run_q <= 2'b00;
    end else begin
      core_run_q <= {core_run_q[0], core_run_raw};
    end
  end

  assign core_run = core_run_q[1];

  // MAC side
  wire req_seen;

  bk_sync2 #(
      .WIDTH(1)
  ) u_req_sync (
      .clk     (mac_clk),
      .rst_n   (mac_link_rst_n),
      .sync_in (core_req_q),
      .sync_out(req_seen)
  );

  always @(posedge mac_clk or negedge mac_link_rst_n) begin
    if (!mac_link_rst_n) begin
      mac_link_q <= BK_MAC_LINK_IDLE;
    end else begin
      case (mac_link_q)
        BK_MAC_LINK_IDLE: begin
          if (!req_seen) begin
            mac_link_q <= BK_MAC_LINK_READY;
          end
        end
        BK_MAC_LINK_READY: begin
          if (req_seen) begin
            mac_link_q <= BK_MAC_LINK_RUN;
          end
        end
        default: begin
          if (!req_seen) begin
            mac_link_q <= BK_MAC_LINK_READY;
          end
        end
      endcase
    end
  end

  // Start running in the cycle the request is seen from READY, one cycle
  // before the state shows RUN, because the request already proves that
  // the core ends are flushed
  wire      mac_run_raw = mac_link_q[1] && req_seen;
  reg [1:0] mac_run_q;

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      mac_run_q <= 2'b00;
    end else begin
      mac_run_q <= {mac_run_q[0], mac_run_raw};
    end
  end

  assign mac_run = mac_run_q[1];

endmodule
