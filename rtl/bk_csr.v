// Register block

module bk_csr (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output reg  [ 1:0] s_axil_bresp,
    output reg         s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output reg  [31:0] s_axil_rdata,
    output reg  [ 1:0] s_axil_rresp,
    output reg         s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq,

    // Time
    input  wire [63:0] time_base_ns,
    input  wire [63:0] time_clock_ns,
    output wire [31:0] csr_time_inc_frac,
    output wire [31:0] csr_time_inc_int,
    output reg         csr_tb_load,
    output reg  [63:0] csr_tb_load_value,

    // Global settings
    output wire [47:0] cfg_mac_addr,
    output wire [31:0] cfg_ip_addr,
    output wire [7:0] cfg_ip_tos,
    output wire [7:0] cfg_ip_ttl,
    output wire [3071:0] cfg_profile_len,
    output wire [127:0] cfg_iss_key,
    output wire [31:0] cfg_syn_rto_ns,
    output wire [3:0] cfg_syn_retries,
    output wire [3:0] cfg_arp_retries,
    output wire [7:0] cfg_data_retries,
    output wire [31:0] cfg_time_wait_ns,
    output wire [31:0] cfg_arp_timeout_ns,

    // Session settings
    output wire [  63:0] cfg_ses_cc_en,
    output wire [  63:0] cfg_ses_spec_en,
    output wire [  63:0] cfg_ses_ka_en,
    output wire [2047:0] cfg_ses_remote_ip,
    output wire [1023:0] cfg_ses_local_port,
    output wire [1023:0] cfg_ses_remote_port,
    output wire [3071:0] cfg_ses_nexthop_mac,
    output wire [  63:0] cfg_ses_nexthop_static,
    output wire [ 895:0] cfg_ses_mss_cap,
    output wire [ 255:0] cfg_ses_rcv_wscale,
    output wire [ 255:0] cfg_ses_profile,
    output wire [2047:0] cfg_ses_rcv_wnd,
    output wire [1279:0] cfg_ses_cutoff_ns,
    output wire [1023:0] cfg_ses_order_limit,
    output wire [1215:0] cfg_ses_queue_limit,
    output wire [ 383:0] cfg_ses_part_base,
    output wire [ 447:0] cfg_ses_part_size,
    output wire [2047:0] cfg_ses_min_rto_ns,
    output wire [2047:0] cfg_ses_max_rto_ns,
    output wire [1535:0] cfg_ses_delack_ns,
    output wire [1791:0] cfg_ses_ka_idle_us,
    output wire [ 255:0] cfg_ses_ka_count,

    // Session commands
    output reg       csr_cmd_valid,
    output reg [5:0] csr_cmd_session,
    output reg [2:0] csr_cmd_code,
    input  wire      con_cmd_ready,

    // User table
    output reg         csr_ut_req,
    output reg         csr_ut_we,
    output wire [13:0] csr_ut_index,
    output wire [10:0] csr_ut_wdata,
    input  wire        ing_ut_ack,
    input  wire [10:0] ing_ut_rdata,

    // Bucket table
    output reg         csr_bkt_req,
    output reg         csr_bkt_we,
    output wire        csr_bkt_venue,
    output wire [13:0] csr_bkt_index,
    output wire [33:0] csr_bkt_rate,
    output wire [15:0] csr_bkt_burst,
    input  wire        thr_bkt_ack,
    input  wire [33:0] thr_bkt_rate,
    input  wire [15:0] thr_bkt_burst,
    input  wire [15:0] thr_bkt_tokens,

    // Counters
    input  wire        ing_cnt_valid,
    input  wire [ 5:0] ing_cnt_session,
    input  wire [ 3:0] ing_cnt_id,
    input  wire [13:0] ing_cnt_amount,
    input  wire        sch_cnt_valid,
    input  wire [ 5:0] sch_cnt_session,
    input  wire [ 3:0] sch_cnt_id,
    input  wire [13:0] sch_cnt_amount,
    input  wire        rtx_cnt_valid,
    input  wire [ 5:0] rtx_cnt_session,
    input  wire [ 3:0] rtx_cnt_id,
    input  wire [13:0] rtx_cnt_amount,
    input  wire        trx_cnt_valid,
    input  wire [ 5:0] trx_cnt_session,
    input  wire [ 3:0] trx_cnt_id,
    input  wire [13:0] trx_cnt_amount,
    input  wire        vrx_cnt_valid,
    input  wire [ 5:0] vrx_cnt_session,
    input  wire [ 3:0] vrx_cnt_id,
    input  wire [13:0] vrx_cnt_amount,
    input  wire [15:0] err_pulse,
    output wire        csr_cnt_overflow,

    // Status
    input wire [255:0] con_state,
    input wire [ 63:0] con_gen,
    input wire         con_irq_valid,
    input wire [  5:0] con_irq_session,
    input wire         con_arp_drop,
    input wire         mac_up
);

  `include "bk_defs.vh"
  `include "bk_regs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer S = BK_SESSIONS;

  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_SELECT = 2'd1;
  localparam [1:0] RD_COUNTER = 2'd2;
  localparam [1:0] RD_RESPOND = 2'd3;

  // Ports open once the counters are cleared after reset
  reg  csr_up_q;
  wire csr_cnt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_up_q <= 1'b0;
    end else begin
      csr_up_q <= csr_cnt_ready;
    end
  end

  // Global registers
  reg [31:0] csr_ip_config_q;
  reg [31:0] csr_mac_lo_q;
  reg [15:0] csr_mac_hi_q;
  reg [31:0] csr_ip_addr_q;
  reg [31:0] csr_time_inc_frac_q;
  reg [31:0] csr_time_inc_int_q;
  reg [31:0] csr_timebase_stage_q;
  reg [31:0] csr_timebase_hi_latch_q;
  reg [31:0] csr_clock_hi_latch_q;
  reg [BK_IRQ_BITS-1:1] csr_irq_status_q;
  reg [BK_IRQ_BITS-1:0] csr_irq_enable_q;
  reg [63:0] csr_session_evt_q;
  reg [31:0] csr_iss_key_q[0:3];
  reg [31:0] csr_syn_rto_q;
  reg [31:0] csr_retries_q;
  reg [31:0] csr_time_wait_q;
  reg [31:0] csr_arp_timeout_q;
  reg        csr_arp_drop_q;
  reg [31:0] csr_arp_drops_q;
  reg [31:0] csr_err_count_q[0:BK_ERR_COUNT-1];
  reg [13:0] csr_user_index_q;
  reg [16:0] csr_user_data_q;
  reg [16:0] csr_bkt_index_q;
  reg [33:0] csr_bkt_rate_q;
  reg [15:0] csr_bkt_burst_q;
  reg [15:0] csr_bkt_tokens_q;
  reg [5:0] csr_profile_len_q[0:BK_PROFILES*BK_MSG_TYPES-1];

  // Session settings
  reg [2:0] csr_ses_ctrl_q[0:S-1];
  reg [31:0] csr_ses_remote_ip_q[0:S-1];
  reg [31:0] csr_ses_ports_q[0:S-1];
  reg [31:0] csr_ses_nexthop_lo_q[0:S-1];
  reg [16:0] csr_ses_nexthop_hi_q[0:S-1];
  reg [13:0] csr_ses_mss_cap_q[0:S-1];
  reg [3:0] csr_ses_rcv_wscale_q[0:S-1];
  reg [3:0] csr_ses_profile_q[0:S-1];
  reg [31:0] csr_ses_rcv_wnd_q[0:S-1];
  reg [19:0] csr_ses_cutoff_q[0:S-1];
  reg [15:0] csr_ses_order_limit_q[0:S-1];
  reg [18:0] csr_ses_queue_limit_q[0:S-1];
  reg [5:0] csr_ses_part_base_q[0:S-1];
  reg [6:0] csr_ses_part_size_q[0:S-1];
  reg [31:0] csr_ses_min_rto_q[0:S-1];
  reg [31:0] csr_ses_max_rto_q[0:S-1];
  reg [23:0] csr_ses_delack_q[0:S-1];
  reg [31:0] csr_ses_keepalive_q[0:S-1];

  // Publish settings as flat vectors
  assign cfg_mac_addr = {csr_mac_hi_q, csr_mac_lo_q};
  assign cfg_ip_addr = csr_ip_addr_q;
  assign cfg_ip_ttl = csr_ip_config_q[7:0];
  assign cfg_ip_tos = csr_ip_config_q[15:8];
  assign cfg_iss_key = {csr_iss_key_q[3], csr_iss_key_q[2], csr_iss_key_q[1], csr_iss_key_q[0]};
  assign cfg_syn_rto_ns = csr_syn_rto_q;
  assign cfg_syn_retries = csr_retries_q[3:0];
  assign cfg_arp_retries = csr_retries_q[7:4];
  assign cfg_data_retries = csr_retries_q[15:8];
  assign cfg_time_wait_ns = csr_time_wait_q;
  assign cfg_arp_timeout_ns = csr_arp_timeout_q;
  assign csr_time_inc_frac = csr_time_inc_frac_q;
  assign csr_time_inc_int = csr_time_inc_int_q;

  genvar prof;
  generate
    for (prof = 0; prof < BK_PROFILES * BK_MSG_TYPES; prof = prof + 1) begin : g_profile
      assign cfg_profile_len[prof*6+:6] = csr_profile_len_q[prof];
    end
  endgenerate

  genvar ses;
  generate
    for (ses = 0; ses < S; ses = ses + 1) begin : g_session
      assign cfg_ses_cc_en[ses] = csr_ses_ctrl_q[ses][0];
      assign cfg_ses_spec_en[ses] = csr_ses_ctrl_q[ses][1];
      assign cfg_ses_ka_en[ses] = csr_ses_ctrl_q[ses][2];
      assign cfg_ses_remote_ip[ses*32+:32] = csr_ses_remote_ip_q[ses];
      assign cfg_ses_local_port[ses*16+:16] = csr_ses_ports_q[ses][15:0];
      assign cfg_ses_remote_port[ses*16+:16] = csr_ses_ports_q[ses][31:16];
      assign cfg_ses_nexthop_mac[ses*48+:48] = {
        csr_ses_nexthop_hi_q[ses][15:0], csr_ses_nexthop_lo_q[ses]
      };
      assign cfg_ses_nexthop_static[ses] = csr_ses_nexthop_hi_q[ses][16];
      assign cfg_ses_mss_cap[ses*14+:14] = csr_ses_mss_cap_q[ses];
      assign cfg_ses_rcv_wscale[ses*4+:4] = csr_ses_rcv_wscale_q[ses];
      assign cfg_ses_profile[ses*4+:4] = csr_ses_profile_q[ses];
      assign cfg_ses_rcv_wnd[ses*32+:32] = csr_ses_rcv_wnd_q[ses];
      assign cfg_ses_cutoff_ns[ses*20+:20] = csr_ses_cutoff_q[ses];
      assign cfg_ses_order_limit[ses*16+:16] = csr_ses_order_limit_q[ses];
      assign cfg_ses_queue_limit[ses*19+:19] = csr_ses_queue_limit_q[ses];
      assign cfg_ses_part_base[ses*6+:6] = csr_ses_part_base_q[ses];
      assign cfg_ses_part_size[ses*7+:7] = csr_ses_part_size_q[ses];
      assign cfg_ses_min_rto_ns[ses*32+:32] = csr_ses_min_rto_q[ses];
      assign cfg_ses_max_rto_ns[ses*32+:32] = csr_ses_max_rto_q[ses];
      assign cfg_ses_delack_ns[ses*24+:24] = csr_ses_delack_q[ses];
      assign cfg_ses_ka_idle_us[ses*28+:28] = csr_ses_keepalive_q[ses][27:0];
      assign cfg_ses_ka_count[ses*4+:4] = csr_ses_keepalive_q[ses][31:28];
    end
  endgenerate

  assign csr_ut_index  = csr_user_index_q;
  assign csr_ut_wdata  = {csr_user_data_q[16], csr_user_data_q[11:8], csr_user_data_q[5:0]};
  assign csr_bkt_venue = csr_bkt_index_q[16];
  assign csr_bkt_index = csr_bkt_index_q[13:0];
  assign csr_bkt_rate  = csr_bkt_rate_q;
  assign csr_bkt_burst = csr_bkt_burst_q;

  // Closed flags of the sessions, registered where con_state enters, for the lock check of
  // the session registers
  reg [S-1:0] csr_closed_q;
  integer closed_ses;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_closed_q <= {S{1'b1}};
    end else begin
      for (closed_ses = 0; closed_ses < S; closed_ses = closed_ses + 1) begin
        csr_closed_q[closed_ses] <= (con_state[closed_ses*BK_STATE_W+:BK_STATE_W] == BK_ST_CLOSED);
      end
    end
  end

  // Bucket read results, registered where they enter
  reg        csr_bkt_done_q;
  reg [33:0] csr_bkt_rate_in_q;
  reg [15:0] csr_bkt_burst_in_q;
  reg [15:0] csr_bkt_tokens_in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_bkt_done_q <= 1'b0;
      csr_bkt_rate_in_q <= 34'd0;
      csr_bkt_burst_in_q <= 16'd0;
      csr_bkt_tokens_in_q <= 16'd0;
    end else begin
      csr_bkt_done_q <= thr_bkt_ack && csr_bkt_req && !csr_bkt_we;
      csr_bkt_rate_in_q <= thr_bkt_rate;
      csr_bkt_burst_in_q <= thr_bkt_burst;
      csr_bkt_tokens_in_q <= thr_bkt_tokens;
    end
  end

  // A command stays busy until its read results have landed
  wire csr_bkt_busy = csr_bkt_req || csr_bkt_done_q;

  // Write channel capture
  reg        csr_aw_held_q;
  reg [15:0] csr_aw_addr_q;
  reg        csr_w_held_q;
  reg [31:0] csr_w_data_q;
  reg [ 3:0] csr_w_strb_q;

  assign s_axil_awready = csr_up_q && !csr_aw_held_q;
  assign s_axil_wready  = csr_up_q && !csr_w_held_q;

  // Decode the write address
  wire [15:0] csr_wr_addr = csr_aw_addr_q;
  wire [5:0] csr_wr_session = csr_wr_addr[11:6];
  wire [5:0] csr_wr_ses_reg = csr_wr_addr[5:0];
  wire csr_wr_in_global = (csr_wr_addr[15:8] == 8'h00);
  wire csr_wr_in_tables = (csr_wr_addr[15:8] == 8'h01);
  wire csr_wr_in_profile = (csr_wr_addr[15:9] == 7'b0000_001);
  wire csr_wr_in_session = (csr_wr_addr[15:12] == 4'h1);

  // Hold a command write and its response until bk_con has room. The ready
  // does not count the command that bk_csr presents in the same cycle, so a
  // write also waits while one is out.
  wire csr_wr_cmd = csr_wr_in_session && (csr_wr_ses_reg == BK_SES_CMD);
  wire csr_cmd_room = con_cmd_ready && !csr_cmd_valid;
  wire csr_wr_fire = csr_aw_held_q && csr_w_held_q && !s_axil_bvalid && (!csr_wr_cmd || csr_cmd_room);

  // Check the write
  wire csr_wr_session_closed = csr_closed_q[csr_wr_session];
  wire csr_wr_ses_locked = (csr_wr_ses_reg == BK_SES_REMOTE_IP) || (csr_wr_ses_reg == BK_SES_PORTS) ||
                       (csr_wr_ses_reg == BK_SES_NEXTHOP_LO) || (csr_wr_ses_reg == BK_SES_NEXTHOP_HI) ||
                       (csr_wr_ses_reg == BK_SES_TCP) || (csr_wr_ses_reg == BK_SES_RCV_WND) ||
                       (csr_wr_ses_reg == BK_SES_PARTITION);
  wire csr_wr_ses_known = (csr_wr_ses_reg[1:0] == 2'b00);
  wire csr_wr_strb_ok = (csr_w_strb_q == 4'hF);

  reg csr_wr_ok;

  always @(*) begin
    csr_wr_ok = 1'b0;
    if (csr_wr_in_global) begin
      case (csr_wr_addr)
        BK_REG_IP_CONFIG, BK_REG_MAC_LO, BK_REG_MAC_HI, BK_REG_IP_ADDR,
        BK_REG_TIME_INC_FRAC, BK_REG_TIME_INC_INT, BK_REG_TIMEBASE_LO, BK_REG_TIMEBASE_HI,
        BK_REG_IRQ_STATUS, BK_REG_IRQ_ENABLE, BK_REG_SESSION_EVT_LO, BK_REG_SESSION_EVT_HI,
        BK_REG_ISS_KEY0, BK_REG_ISS_KEY1, BK_REG_ISS_KEY2, BK_REG_ISS_KEY3,
        BK_REG_SYN_RTO, BK_REG_RETRIES, BK_REG_TIME_WAIT, BK_REG_ARP_TIMEOUT:
        csr_wr_ok = 1'b1;
        default: csr_wr_ok = 1'b0;
      endcase
    end else if (csr_wr_in_tables) begin
      case (csr_wr_addr)
        BK_REG_USER_INDEX, BK_REG_USER_DATA, BK_REG_BKT_INDEX, BK_REG_BKT_RATE_LO,
        BK_REG_BKT_RATE_HI, BK_REG_BKT_BURST:
        csr_wr_ok = 1'b1;
        BK_REG_USER_CMD: csr_wr_ok = !csr_ut_req;
        BK_REG_BKT_CMD: csr_wr_ok = !csr_bkt_busy;
        default: csr_wr_ok = 1'b0;
      endcase
    end else if (csr_wr_in_profile) begin
      csr_wr_ok = (csr_wr_addr[1:0] == 2'b00);
    end else if (csr_wr_in_session) begin
      csr_wr_ok = csr_wr_ses_known && !(csr_wr_ses_locked && !csr_wr_session_closed);
    end
    csr_wr_ok = csr_wr_ok && csr_wr_strb_ok;
  end

  wire csr_wr_do = csr_wr_fire && csr_wr_ok;
  wire csr_bkt_read_done = csr_bkt_done_q;
  wire [31:0] csr_wd = csr_w_data_q;

  // Apply writes
  integer idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_aw_held_q        <= 1'b0;
      csr_aw_addr_q        <= 16'd0;
      csr_w_held_q         <= 1'b0;
      csr_w_data_q         <= 32'd0;
      csr_w_strb_q         <= 4'd0;
      s_axil_bvalid        <= 1'b0;
      s_axil_bresp         <= RESP_OKAY;
      csr_ip_config_q      <= BK_IP_CONFIG_RST;
      csr_mac_lo_q         <= 32'd0;
      csr_mac_hi_q         <= 16'd0;
      csr_ip_addr_q        <= 32'd0;
      csr_time_inc_frac_q  <= BK_TIME_INC_FRAC_RST;
      csr_time_inc_int_q   <= BK_TIME_INC_INT_RST;
      csr_timebase_stage_q <= 32'd0;
      csr_tb_load          <= 1'b0;
      csr_tb_load_value    <= 64'd0;
      csr_irq_enable_q     <= {BK_IRQ_BITS{1'b0}};
      csr_syn_rto_q        <= BK_SYN_RTO_RST;
      csr_retries_q        <= BK_RETRIES_RST;
      csr_time_wait_q      <= BK_TIME_WAIT_RST;
      csr_arp_timeout_q    <= BK_ARP_TIMEOUT_RST;
      csr_user_index_q     <= 14'd0;
      csr_bkt_index_q      <= 17'd0;
      csr_bkt_rate_q       <= 34'd0;
      csr_bkt_burst_q      <= 16'd0;
      csr_cmd_valid        <= 1'b0;
      csr_cmd_session      <= 6'd0;
      csr_cmd_code         <= BK_CMD_NONE;
      for (idx = 0; idx < 4; idx = idx + 1) begin
        csr_iss_key_q[idx] <= 32'd0;
      end
      for (idx = 0; idx < BK_PROFILES * BK_MSG_TYPES; idx = idx + 1) begin
        csr_profile_len_q[idx] <= 6'd0;
      end
      for (idx = 0; idx < S; idx = idx + 1) begin
        csr_ses_ctrl_q[idx]        <= 3'd0;
        csr_ses_remote_ip_q[idx]   <= 32'd0;
        csr_ses_ports_q[idx]       <= 32'd0;
        csr_ses_nexthop_lo_q[idx]  <= 32'd0;
        csr_ses_nexthop_hi_q[idx]  <= 17'd0;
        csr_ses_mss_cap_q[idx]     <= 14'd0;
        csr_ses_rcv_wscale_q[idx]  <= 4'd0;
        csr_ses_profile_q[idx]     <= 4'd0;
        csr_ses_rcv_wnd_q[idx]     <= 32'd0;
        csr_ses_cutoff_q[idx]      <= 20'd0;
        csr_ses_order_limit_q[idx] <= 16'd0;
        csr_ses_queue_limit_q[idx] <= 19'd0;
        csr_ses_part_base_q[idx]   <= 6'd0;
        csr_ses_part_size_q[idx]   <= 7'd0;
        csr_ses_min_rto_q[idx]     <= 32'd0;
        csr_ses_max_rto_q[idx]     <= 32'd0;
        csr_ses_delack_q[idx]      <= 24'd0;
        csr_ses_keepalive_q[idx]   <= 32'd0;
      end
    end else begin
      csr_tb_load   <= 1'b0;
      csr_cmd_valid <= 1'b0;

      // Capture address and data independently
      if (s_axil_awvalid && s_axil_awready) begin
        csr_aw_held_q <= 1'b1;
        csr_aw_addr_q <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        csr_w_held_q <= 1'b1;
        csr_w_data_q <= s_axil_wdata;
        csr_w_strb_q <= s_axil_wstrb;
      end

      // Respond
      if (csr_wr_fire) begin
        csr_aw_held_q <= 1'b0;
        csr_w_held_q  <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= csr_wr_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end

      // Global and table registers
      if (csr_wr_do && (csr_wr_in_global || csr_wr_in_tables)) begin
        case (csr_wr_addr)
          BK_REG_IP_CONFIG:     csr_ip_config_q <= {16'd0, csr_wd[15:0]};
          BK_REG_MAC_LO:        csr_mac_lo_q <= csr_wd;
          BK_REG_MAC_HI:        csr_mac_hi_q <= csr_wd[15:0];
          BK_REG_IP_ADDR:       csr_ip_addr_q <= csr_wd;
          BK_REG_TIME_INC_FRAC: csr_time_inc_frac_q <= csr_wd;
          BK_REG_TIME_INC_INT:  csr_time_inc_int_q <= csr_wd;
          BK_REG_TIMEBASE_LO:   csr_timebase_stage_q <= csr_wd;
          BK_REG_TIMEBASE_HI: begin
            csr_tb_load       <= 1'b1;
            csr_tb_load_value <= {csr_wd, csr_timebase_stage_q};
          end
          BK_REG_IRQ_ENABLE:    csr_irq_enable_q <= csr_wd[BK_IRQ_BITS-1:0];
          BK_REG_ISS_KEY0:      csr_iss_key_q[0] <= csr_wd;
          BK_REG_ISS_KEY1:      csr_iss_key_q[1] <= csr_wd;
          BK_REG_ISS_KEY2:      csr_iss_key_q[2] <= csr_wd;
          BK_REG_ISS_KEY3:      csr_iss_key_q[3] <= csr_wd;
          BK_REG_SYN_RTO:       csr_syn_rto_q <= csr_wd;
          BK_REG_RETRIES:       csr_retries_q <= {16'd0, csr_wd[15:0]};
          BK_REG_TIME_WAIT:     csr_time_wait_q <= csr_wd;
          BK_REG_ARP_TIMEOUT:   csr_arp_timeout_q <= csr_wd;
          BK_REG_USER_INDEX:    csr_user_index_q <= csr_wd[13:0];
          BK_REG_BKT_INDEX:     csr_bkt_index_q <= {csr_wd[16], 2'd0, csr_wd[13:0]};
          BK_REG_BKT_RATE_LO:   csr_bkt_rate_q[31:0] <= csr_wd;
          BK_REG_BKT_RATE_HI:   csr_bkt_rate_q[33:32] <= csr_wd[1:0];
          BK_REG_BKT_BURST:     csr_bkt_burst_q <= csr_wd[15:0];
          default:              ;
        endcase
      end

      // Bucket read data lands in the rate and burst registers
      if (csr_bkt_read_done) begin
        csr_bkt_rate_q  <= csr_bkt_rate_in_q;
        csr_bkt_burst_q <= csr_bkt_burst_in_q;
      end

      // Profiles: four type lengths per register
      if (csr_wr_do && csr_wr_in_profile) begin
        csr_profile_len_q[{csr_wr_addr[8:5], csr_wr_addr[4:2], 2'd0}] <= csr_wd[5:0];
        csr_profile_len_q[{csr_wr_addr[8:5], csr_wr_addr[4:2], 2'd1}] <= csr_wd[13:8];
        csr_profile_len_q[{csr_wr_addr[8:5], csr_wr_addr[4:2], 2'd2}] <= csr_wd[21:16];
        csr_profile_len_q[{csr_wr_addr[8:5], csr_wr_addr[4:2], 2'd3}] <= csr_wd[29:24];
      end

      // Session settings and commands
      if (csr_wr_do && csr_wr_in_session) begin
        case (csr_wr_ses_reg)
          BK_SES_CTRL:        csr_ses_ctrl_q[csr_wr_session] <= csr_wd[2:0];
          BK_SES_REMOTE_IP:   csr_ses_remote_ip_q[csr_wr_session] <= csr_wd;
          BK_SES_PORTS:       csr_ses_ports_q[csr_wr_session] <= csr_wd;
          BK_SES_NEXTHOP_LO:  csr_ses_nexthop_lo_q[csr_wr_session] <= csr_wd;
          BK_SES_NEXTHOP_HI:  csr_ses_nexthop_hi_q[csr_wr_session] <= csr_wd[16:0];
          BK_SES_TCP: begin
            csr_ses_mss_cap_q[csr_wr_session]    <= csr_wd[13:0];
            csr_ses_rcv_wscale_q[csr_wr_session] <= csr_wd[19:16];
            csr_ses_profile_q[csr_wr_session]    <= csr_wd[27:24];
          end
          BK_SES_RCV_WND:     csr_ses_rcv_wnd_q[csr_wr_session] <= csr_wd;
          BK_SES_CUTOFF:      csr_ses_cutoff_q[csr_wr_session] <= csr_wd[19:0];
          BK_SES_ORDER_LIMIT: csr_ses_order_limit_q[csr_wr_session] <= csr_wd[15:0];
          BK_SES_QUEUE_LIMIT: csr_ses_queue_limit_q[csr_wr_session] <= csr_wd[18:0];
          BK_SES_PARTITION: begin
            csr_ses_part_base_q[csr_wr_session] <= csr_wd[5:0];
            csr_ses_part_size_q[csr_wr_session] <= csr_wd[14:8];
          end
          BK_SES_MIN_RTO:     csr_ses_min_rto_q[csr_wr_session] <= csr_wd;
          BK_SES_MAX_RTO:     csr_ses_max_rto_q[csr_wr_session] <= csr_wd;
          BK_SES_DELACK:      csr_ses_delack_q[csr_wr_session] <= csr_wd[23:0];
          BK_SES_KEEPALIVE:   csr_ses_keepalive_q[csr_wr_session] <= csr_wd;
          BK_SES_CMD: begin
            csr_cmd_valid   <= (csr_wd[2:0] != BK_CMD_NONE) && (csr_wd[2:0] <= BK_CMD_FLUSH);
            csr_cmd_session <= csr_wr_session;
            csr_cmd_code    <= csr_wd[2:0];
          end
          default:            ;
        endcase
      end
    end
  end

  // Indirect table commands
  wire csr_user_cmd_wr = csr_wr_do && (csr_wr_addr == BK_REG_USER_CMD);
  wire csr_bkt_cmd_wr = csr_wr_do && (csr_wr_addr == BK_REG_BKT_CMD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ut_req   <= 1'b0;
      csr_ut_we    <= 1'b0;
      csr_user_data_q  <= 17'd0;
      csr_bkt_req  <= 1'b0;
      csr_bkt_we   <= 1'b0;
      csr_bkt_tokens_q <= 16'd0;
    end else begin
      if (csr_user_cmd_wr && (csr_wd[1:0] != 2'b00) && (csr_wd[1:0] != 2'b11)) begin
        csr_ut_req <= 1'b1;
        csr_ut_we  <= csr_wd[1];
      end else if (ing_ut_ack) begin
        csr_ut_req <= 1'b0;
      end
      if (csr_wr_do && (csr_wr_addr == BK_REG_USER_DATA)) begin
        csr_user_data_q <= {csr_wd[16], 4'd0, csr_wd[11:8], 2'd0, csr_wd[5:0]};
      end else if (ing_ut_ack && csr_ut_req && !csr_ut_we) begin
        csr_user_data_q <= {ing_ut_rdata[10], 4'd0, ing_ut_rdata[9:6], 2'd0, ing_ut_rdata[5:0]};
      end

      if (csr_bkt_cmd_wr && (csr_wd[1:0] != 2'b00) && (csr_wd[1:0] != 2'b11)) begin
        csr_bkt_req <= 1'b1;
        csr_bkt_we  <= csr_wd[1];
      end else if (thr_bkt_ack) begin
        csr_bkt_req <= 1'b0;
      end
      if (csr_bkt_read_done) begin
        csr_bkt_tokens_q <= csr_bkt_tokens_in_q;
      end
    end
  end

  // Interrupts and error counters
  // Register the error pulses where they enter, as the counter events are.
  reg [15:0] csr_err_pulse_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_pulse_q <= 16'd0;
    end else begin
      csr_err_pulse_q <= err_pulse;
    end
  end

  wire csr_rx_error_pulse = |{csr_err_pulse_q[BK_ERR_RX_RING_FULL:BK_ERR_RX_IP_CHECKSUM],
                          csr_err_pulse_q[BK_ERR_MAC_RX_OVERFLOW:BK_ERR_MAC_RX_FCS]};
  wire csr_tx_error_pulse = csr_err_pulse_q[BK_ERR_MAC_TX_UNDERRUN];
  wire csr_in_error_pulse = |csr_err_pulse_q[BK_ERR_RSP_BAD_LENGTH:BK_ERR_IN_MALFORMED];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_irq_status_q  <= {(BK_IRQ_BITS - 1) {1'b0}};
      csr_session_evt_q <= 64'd0;
      for (idx = 0; idx < BK_ERR_COUNT; idx = idx + 1) begin
        csr_err_count_q[idx] <= 32'd0;
      end
    end else begin
      for (idx = 0; idx < BK_ERR_COUNT; idx = idx + 1) begin
        if (csr_err_pulse_q[idx]) begin
          csr_err_count_q[idx] <= csr_err_count_q[idx] + 32'd1;
        end
      end

      // Clear by software first, so a new event in the same cycle survives
      if (csr_wr_do && (csr_wr_addr == BK_REG_IRQ_STATUS)) begin
        csr_irq_status_q <= csr_irq_status_q & ~csr_wd[BK_IRQ_BITS-1:1];
      end
      if (csr_rx_error_pulse) csr_irq_status_q[BK_IRQ_RX_ERROR] <= 1'b1;
      if (csr_tx_error_pulse) csr_irq_status_q[BK_IRQ_TX_UNDERRUN] <= 1'b1;
      if (csr_in_error_pulse) csr_irq_status_q[BK_IRQ_IN_ERROR] <= 1'b1;

      if (csr_wr_do && (csr_wr_addr == BK_REG_SESSION_EVT_LO)) begin
        csr_session_evt_q[31:0] <= csr_session_evt_q[31:0] & ~csr_wd;
      end
      if (csr_wr_do && (csr_wr_addr == BK_REG_SESSION_EVT_HI)) begin
        csr_session_evt_q[63:32] <= csr_session_evt_q[63:32] & ~csr_wd;
      end
      if (con_irq_valid) begin
        csr_session_evt_q[con_irq_session] <= 1'b1;
      end
    end
  end

  // Count ARP requests dropped by bk_con
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_arp_drop_q  <= 1'b0;
      csr_arp_drops_q <= 32'd0;
    end else begin
      csr_arp_drop_q <= con_arp_drop;
      if (csr_arp_drop_q) begin
        csr_arp_drops_q <= csr_arp_drops_q + 32'd1;
      end
    end
  end

  wire [BK_IRQ_BITS-1:0] csr_irq_status_view = {csr_irq_status_q, |csr_session_evt_q};
  assign irq = |(csr_irq_status_view & csr_irq_enable_q);

  // Counter RAM
  wire csr_cnt_rd_req;
  wire [9:0] csr_cnt_rd_index;
  wire csr_cnt_rd_ack;
  wire [31:0] csr_cnt_rd_data;
  wire        csr_open_cmd = csr_wr_do && csr_wr_in_session && (csr_wr_ses_reg == BK_SES_CMD) &&
                         (csr_wd[2:0] == BK_CMD_OPEN) && csr_wr_session_closed;

  // Register the counter events where they enter, so that the wires from
  // the other units end at a flop and not at the session select below.
  reg [ 4:0] csr_cnt_valid_q;
  reg [29:0] csr_cnt_session_q;
  reg [19:0] csr_cnt_id_q;
  reg [69:0] csr_cnt_amount_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_cnt_valid_q   <= 5'd0;
      csr_cnt_session_q <= 30'd0;
      csr_cnt_id_q      <= 20'd0;
      csr_cnt_amount_q  <= 70'd0;
    end else begin
      csr_cnt_valid_q   <= {vrx_cnt_valid, trx_cnt_valid, rtx_cnt_valid, sch_cnt_valid, ing_cnt_valid};
      csr_cnt_session_q <= {vrx_cnt_session, trx_cnt_session, rtx_cnt_session, sch_cnt_session, ing_cnt_session};
      csr_cnt_id_q      <= {vrx_cnt_id, trx_cnt_id, rtx_cnt_id, sch_cnt_id, ing_cnt_id};
      csr_cnt_amount_q  <= {vrx_cnt_amount, trx_cnt_amount, rtx_cnt_amount, sch_cnt_amount, ing_cnt_amount};
    end
  end

  wire        csr_sch_cnt_valid = csr_cnt_valid_q[1];
  wire [ 5:0] csr_sch_cnt_session = csr_cnt_session_q[11:6];
  wire [ 3:0] csr_sch_cnt_id = csr_cnt_id_q[7:4];
  wire [13:0] csr_sch_cnt_amount = csr_cnt_amount_q[27:14];
  wire        csr_trx_cnt_valid = csr_cnt_valid_q[3];
  wire [ 5:0] csr_trx_cnt_session = csr_cnt_session_q[23:18];
  wire [ 3:0] csr_trx_cnt_id = csr_cnt_id_q[15:12];
  wire [13:0] csr_trx_cnt_amount = csr_cnt_amount_q[55:42];

  bk_csr_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid(csr_cnt_valid_q),
      .src_session(csr_cnt_session_q),
      .src_id(csr_cnt_id_q),
      .src_amount(csr_cnt_amount_q),
      .clear_valid(csr_open_cmd),
      .clear_session(csr_wr_session),
      .rd_req(csr_cnt_rd_req),
      .rd_index(csr_cnt_rd_index),
      .rd_ack(csr_cnt_rd_ack),
      .rd_data(csr_cnt_rd_data),
      .cnt_overflow(csr_cnt_overflow),
      .cnt_ready(csr_cnt_ready)
  );

  // Byte counters travel with the segment counters. Each is kept as two
  // 16-bit halves and a carry of the lower half that the upper half has not
  // taken yet, so that an add is 16 bits long and the upper half takes the
  // carry of the add before it beside it. A read adds the carry in.
  reg [31:0] csr_tx_bytes_q[0:S-1];
  reg [31:0] csr_rx_bytes_q[0:S-1];
  reg [S-1:0] csr_tx_bytes_carry_q;
  reg [S-1:0] csr_rx_bytes_carry_q;

  // Split count: {carry, upper half, lower half}
  function automatic [32:0] csr_bytes_add;
    input [32:0] count;
    input [13:0] amount;
    reg [16:0] low;
    begin
      low = {1'b0, count[15:0]} + {3'd0, amount};
      csr_bytes_add = {low[16], count[31:16] + {15'd0, count[32]}, low[15:0]};
    end
  endfunction

  // Read the old count one cycle ahead of the add, so that the select among
  // the sessions and the add are in different cycles. A count being written
  // for the same session is forwarded, and one cleared by an open reads 0.
  wire        csr_tx_evt = csr_sch_cnt_valid && (csr_sch_cnt_id == BK_CNT_TX_SEGMENTS);
  wire        csr_rx_evt = csr_trx_cnt_valid && (csr_trx_cnt_id == BK_CNT_RX_SEGMENTS);
  reg         csr_tx_add_q;
  reg  [ 5:0] csr_tx_add_session_q;
  reg  [13:0] csr_tx_add_amount_q;
  reg  [32:0] csr_tx_add_old_q;
  reg         csr_rx_add_q;
  reg  [ 5:0] csr_rx_add_session_q;
  reg  [13:0] csr_rx_add_amount_q;
  reg  [32:0] csr_rx_add_old_q;
  wire [32:0] csr_tx_add_sum = csr_bytes_add(csr_tx_add_old_q, csr_tx_add_amount_q);
  wire [32:0] csr_rx_add_sum = csr_bytes_add(csr_rx_add_old_q, csr_rx_add_amount_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tx_add_q         <= 1'b0;
      csr_tx_add_session_q <= 6'd0;
      csr_tx_add_amount_q  <= 14'd0;
      csr_tx_add_old_q     <= 33'd0;
      csr_rx_add_q         <= 1'b0;
      csr_rx_add_session_q <= 6'd0;
      csr_rx_add_amount_q  <= 14'd0;
      csr_rx_add_old_q     <= 33'd0;
    end else begin
      csr_tx_add_q         <= csr_tx_evt;
      csr_tx_add_session_q <= csr_sch_cnt_session;
      csr_tx_add_amount_q  <= csr_sch_cnt_amount;
      if (csr_open_cmd && (csr_wr_session == csr_sch_cnt_session)) begin
        csr_tx_add_old_q <= 33'd0;
      end else if (csr_tx_add_q && (csr_tx_add_session_q == csr_sch_cnt_session)) begin
        csr_tx_add_old_q <= csr_tx_add_sum;
      end else begin
        csr_tx_add_old_q <= {csr_tx_bytes_carry_q[csr_sch_cnt_session], csr_tx_bytes_q[csr_sch_cnt_session]};
      end
      csr_rx_add_q         <= csr_rx_evt;
      csr_rx_add_session_q <= csr_trx_cnt_session;
      csr_rx_add_amount_q  <= csr_trx_cnt_amount;
      if (csr_open_cmd && (csr_wr_session == csr_trx_cnt_session)) begin
        csr_rx_add_old_q <= 33'd0;
      end else if (csr_rx_add_q && (csr_rx_add_session_q == csr_trx_cnt_session)) begin
        csr_rx_add_old_q <= csr_rx_add_sum;
      end else begin
        csr_rx_add_old_q <= {csr_rx_bytes_carry_q[csr_trx_cnt_session], csr_rx_bytes_q[csr_trx_cnt_session]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tx_bytes_carry_q <= {S{1'b0}};
      csr_rx_bytes_carry_q <= {S{1'b0}};
      for (idx = 0; idx < S; idx = idx + 1) begin
        csr_tx_bytes_q[idx] <= 32'd0;
        csr_rx_bytes_q[idx] <= 32'd0;
      end
    end else begin
      if (csr_open_cmd) begin
        csr_tx_bytes_q[csr_wr_session]       <= 32'd0;
        csr_rx_bytes_q[csr_wr_session]       <= 32'd0;
        csr_tx_bytes_carry_q[csr_wr_session] <= 1'b0;
        csr_rx_bytes_carry_q[csr_wr_session] <= 1'b0;
      end
      if (csr_tx_add_q) begin
        csr_tx_bytes_q[csr_tx_add_session_q]       <= csr_tx_add_sum[31:0];
        csr_tx_bytes_carry_q[csr_tx_add_session_q] <= csr_tx_add_sum[32];
      end
      if (csr_rx_add_q) begin
        csr_rx_bytes_q[csr_rx_add_session_q]       <= csr_rx_add_sum[31:0];
        csr_rx_bytes_carry_q[csr_rx_add_session_q] <= csr_rx_add_sum[32];
      end
    end
  end

  // Read channel
  reg [ 1:0] csr_rd_state_q;
  reg [15:0] csr_rd_addr_q;
  reg [31:0] csr_rd_global_q;
  reg        csr_rd_global_ok_q;
  reg [31:0] csr_rd_session_q   [0:15];
  reg [31:0] csr_rd_status_q;
  reg [31:0] csr_rd_bytes_q;

  assign s_axil_arready = csr_up_q && (csr_rd_state_q == RD_IDLE) && !s_axil_rvalid;

  wire [5:0] csr_rd_session = csr_rd_addr_q[11:6];

  // A read of a byte counter takes in its carry
  wire [32:0] csr_rd_bytes_split = (csr_rd_addr_q[5:2] == BK_CNT_TX_BYTES) ?
      {csr_tx_bytes_carry_q[csr_rd_session], csr_tx_bytes_q[csr_rd_session]} :
      {csr_rx_bytes_carry_q[csr_rd_session], csr_rx_bytes_q[csr_rd_session]};
  wire csr_rd_in_global = (csr_rd_addr_q[15:8] == 8'h00);
  wire csr_rd_in_tables = (csr_rd_addr_q[15:8] == 8'h01);
  wire csr_rd_in_profile = (csr_rd_addr_q[15:9] == 7'b0000_001);
  wire csr_rd_in_session = (csr_rd_addr_q[15:12] == 4'h1);
  wire csr_rd_in_counter = (csr_rd_addr_q[15:12] == 4'h2);
  wire csr_rd_in_status = (csr_rd_addr_q[15:8] == 8'h30);
  wire csr_rd_byte_counter = (csr_rd_addr_q[5:2] == BK_CNT_TX_BYTES) || (csr_rd_addr_q[5:2] == BK_CNT_RX_BYTES);

  assign csr_cnt_rd_req   = (csr_rd_state_q == RD_COUNTER);
  assign csr_cnt_rd_index = {csr_rd_addr_q[11:6], csr_rd_addr_q[5:2]};

  // Select the global or table register
  reg [31:0] csr_global_value;
  reg        csr_global_ok;

  always @(*) begin
    csr_global_value = 32'd0;
    csr_global_ok    = 1'b1;
    if (csr_rd_addr_q[1:0] != 2'b00) begin
      csr_global_ok = 1'b0;
    end else if (csr_rd_addr_q >= BK_REG_ERR_BASE && csr_rd_addr_q < BK_REG_ERR_BASE + 16'd64) begin
      csr_global_value = csr_err_count_q[csr_rd_addr_q[5:2]];
    end else begin
      case (csr_rd_addr_q)
        BK_REG_ID: csr_global_value = BK_ID_VALUE;
        BK_REG_IP_CONFIG: csr_global_value = csr_ip_config_q;
        BK_REG_MAC_LO: csr_global_value = csr_mac_lo_q;
        BK_REG_MAC_HI: csr_global_value = {16'd0, csr_mac_hi_q};
        BK_REG_IP_ADDR: csr_global_value = csr_ip_addr_q;
        BK_REG_TIME_INC_FRAC: csr_global_value = csr_time_inc_frac_q;
        BK_REG_TIME_INC_INT: csr_global_value = csr_time_inc_int_q;
        BK_REG_TIMEBASE_LO: csr_global_value = time_base_ns[31:0];
        BK_REG_TIMEBASE_HI: csr_global_value = csr_timebase_hi_latch_q;
        BK_REG_CLOCK_LO: csr_global_value = time_clock_ns[31:0];
        BK_REG_CLOCK_HI: csr_global_value = csr_clock_hi_latch_q;
        BK_REG_IRQ_STATUS: csr_global_value = {{(32 - BK_IRQ_BITS) {1'b0}}, csr_irq_status_view};
        BK_REG_IRQ_ENABLE: csr_global_value = {{(32 - BK_IRQ_BITS) {1'b0}}, csr_irq_enable_q};
        BK_REG_SESSION_EVT_LO: csr_global_value = csr_session_evt_q[31:0];
        BK_REG_SESSION_EVT_HI: csr_global_value = csr_session_evt_q[63:32];
        BK_REG_ISS_KEY0: csr_global_value = csr_iss_key_q[0];
        BK_REG_ISS_KEY1: csr_global_value = csr_iss_key_q[1];
        BK_REG_ISS_KEY2: csr_global_value = csr_iss_key_q[2];
        BK_REG_ISS_KEY3: csr_global_value = csr_iss_key_q[3];
        BK_REG_SYN_RTO: csr_global_value = csr_syn_rto_q;
        BK_REG_RETRIES: csr_global_value = csr_retries_q;
        BK_REG_TIME_WAIT: csr_global_value = csr_time_wait_q;
        BK_REG_ARP_TIMEOUT: csr_global_value = csr_arp_timeout_q;
        BK_REG_STATUS: csr_global_value = {31'd0, mac_up};
        BK_REG_ARP_DROPS: csr_global_value = csr_arp_drops_q;
        BK_REG_USER_INDEX: csr_global_value = {18'd0, csr_user_index_q};
        BK_REG_USER_DATA: csr_global_value = {15'd0, csr_user_data_q};
        BK_REG_USER_CMD: csr_global_value = {csr_ut_req, 31'd0};
        BK_REG_BKT_INDEX: csr_global_value = {15'd0, csr_bkt_index_q};
        BK_REG_BKT_RATE_LO: csr_global_value = csr_bkt_rate_q[31:0];
        BK_REG_BKT_RATE_HI: csr_global_value = {30'd0, csr_bkt_rate_q[33:32]};
        BK_REG_BKT_BURST: csr_global_value = {16'd0, csr_bkt_burst_q};
        BK_REG_BKT_TOKENS: csr_global_value = {16'd0, csr_bkt_tokens_q};
        BK_REG_BKT_CMD: csr_global_value = {csr_bkt_busy, 31'd0};
        default: begin
          if (csr_rd_in_profile) begin
            csr_global_value = {
              2'd0,
              csr_profile_len_q[{csr_rd_addr_q[8:5], csr_rd_addr_q[4:2], 2'd3}],
              2'd0,
              csr_profile_len_q[{csr_rd_addr_q[8:5], csr_rd_addr_q[4:2], 2'd2}],
              2'd0,
              csr_profile_len_q[{csr_rd_addr_q[8:5], csr_rd_addr_q[4:2], 2'd1}],
              2'd0,
              csr_profile_len_q[{csr_rd_addr_q[8:5], csr_rd_addr_q[4:2], 2'd0}]
            };
          end else begin
            csr_global_ok = 1'b0;
          end
        end
      endcase
    end
  end

  // Read state machine: select, then respond
  wire [31:0] csr_session_value = csr_rd_session_q[csr_rd_addr_q[5:2]];
  wire        csr_session_ok = (csr_rd_addr_q[1:0] == 2'b00);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rd_state_q          <= RD_IDLE;
      csr_rd_addr_q           <= 16'd0;
      csr_rd_global_q         <= 32'd0;
      csr_rd_global_ok_q      <= 1'b0;
      csr_rd_status_q         <= 32'd0;
      csr_rd_bytes_q          <= 32'd0;
      s_axil_rvalid           <= 1'b0;
      s_axil_rdata            <= 32'd0;
      s_axil_rresp            <= RESP_OKAY;
      csr_timebase_hi_latch_q <= 32'd0;
      csr_clock_hi_latch_q    <= 32'd0;
      for (idx = 0; idx < 16; idx = idx + 1) begin
        csr_rd_session_q[idx] <= 32'd0;
      end
    end else begin
      case (csr_rd_state_q)
        RD_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            csr_rd_addr_q  <= s_axil_araddr;
            csr_rd_state_q <= RD_SELECT;
          end
        end
        RD_SELECT: begin
          csr_rd_global_q <= csr_global_value;
          csr_rd_global_ok_q <= csr_global_ok;
          csr_rd_status_q <= {
            27'd0, con_gen[csr_rd_addr_q[7:2]], con_state[csr_rd_addr_q[7:2]*BK_STATE_W+:BK_STATE_W]
          };
          csr_rd_bytes_q     <= {csr_rd_bytes_split[31:16] + {15'd0, csr_rd_bytes_split[32]},
                                 csr_rd_bytes_split[15:0]};
          csr_rd_session_q[0] <= {29'd0, csr_ses_ctrl_q[csr_rd_session]};
          csr_rd_session_q[1] <= csr_ses_remote_ip_q[csr_rd_session];
          csr_rd_session_q[2] <= csr_ses_ports_q[csr_rd_session];
          csr_rd_session_q[3] <= csr_ses_nexthop_lo_q[csr_rd_session];
          csr_rd_session_q[4] <= {15'd0, csr_ses_nexthop_hi_q[csr_rd_session]};
          csr_rd_session_q[5] <= {
            4'd0,
            csr_ses_profile_q[csr_rd_session],
            4'd0,
            csr_ses_rcv_wscale_q[csr_rd_session],
            2'd0,
            csr_ses_mss_cap_q[csr_rd_session]
          };
          csr_rd_session_q[6] <= csr_ses_rcv_wnd_q[csr_rd_session];
          csr_rd_session_q[7] <= {12'd0, csr_ses_cutoff_q[csr_rd_session]};
          csr_rd_session_q[8] <= {16'd0, csr_ses_order_limit_q[csr_rd_session]};
          csr_rd_session_q[9] <= {13'd0, csr_ses_queue_limit_q[csr_rd_session]};
          csr_rd_session_q[10] <= {
            17'd0, csr_ses_part_size_q[csr_rd_session], 2'd0, csr_ses_part_base_q[csr_rd_session]
          };
          csr_rd_session_q[11] <= csr_ses_min_rto_q[csr_rd_session];
          csr_rd_session_q[12] <= csr_ses_max_rto_q[csr_rd_session];
          csr_rd_session_q[13] <= {8'd0, csr_ses_delack_q[csr_rd_session]};
          csr_rd_session_q[14] <= csr_ses_keepalive_q[csr_rd_session];
          csr_rd_session_q[15] <= 32'd0;
          if (csr_rd_addr_q == BK_REG_TIMEBASE_LO) begin
            csr_timebase_hi_latch_q <= time_base_ns[63:32];
          end
          if (csr_rd_addr_q == BK_REG_CLOCK_LO) begin
            csr_clock_hi_latch_q <= time_clock_ns[63:32];
          end
          if (csr_rd_in_counter && (csr_rd_addr_q[1:0] == 2'b00) && !csr_rd_byte_counter) begin
            csr_rd_state_q <= RD_COUNTER;
          end else begin
            csr_rd_state_q <= RD_RESPOND;
          end
        end
        RD_COUNTER: begin
          if (csr_cnt_rd_ack) begin
            s_axil_rvalid  <= 1'b1;
            s_axil_rdata   <= csr_cnt_rd_data;
            s_axil_rresp   <= RESP_OKAY;
            csr_rd_state_q <= RD_IDLE;
          end
        end
        default: begin
          s_axil_rvalid  <= 1'b1;
          csr_rd_state_q <= RD_IDLE;
          if (csr_rd_in_global || csr_rd_in_tables || csr_rd_in_profile) begin
            s_axil_rdata <= csr_rd_global_ok_q ? csr_rd_global_q : 32'd0;
            s_axil_rresp <= csr_rd_global_ok_q ? RESP_OKAY : RESP_SLVERR;
          end else if (csr_rd_in_session) begin
            s_axil_rdata <= csr_session_ok ? csr_session_value : 32'd0;
            s_axil_rresp <= csr_session_ok ? RESP_OKAY : RESP_SLVERR;
          end else if (csr_rd_in_counter && (csr_rd_addr_q[1:0] == 2'b00)) begin
            s_axil_rdata <= csr_rd_bytes_q;
            s_axil_rresp <= RESP_OKAY;
          end else if (csr_rd_in_status && (csr_rd_addr_q[1:0] == 2'b00)) begin
            s_axil_rdata <= csr_rd_status_q;
            s_axil_rresp <= RESP_OKAY;
          end else begin
            s_axil_rdata <= 32'd0;
            s_axil_rresp <= RESP_SLVERR;
          end
        end
      endcase
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
