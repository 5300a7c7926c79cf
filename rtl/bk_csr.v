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
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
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

    // Session settings events
    output wire        csr_set_valid,
    output wire [ 5:0] csr_set_session,
    output wire [ 3:0] csr_set_word,
    output wire [31:0] csr_set_data,

    // Session commands
    output wire       csr_cmd_valid,
    output wire [5:0] csr_cmd_session,
    output wire [2:0] csr_cmd_code,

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

  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_SELECT = 2'd1;
  localparam [1:0] RD_COUNTER = 2'd2;
  localparam [1:0] RD_RESPOND = 2'd3;

  // Ports open once the counters are cleared after reset
  reg  csr_up_q;
  wire csr_cnt_ready;
  wire csr_ses_ready;
  wire csr_ses_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_up_q <= 1'b0;
    end else begin
      csr_up_q <= csr_cnt_ready && csr_ses_ready;
    end
  end

  // Global registers
  reg [           31:0] csr_ip_config_q;
  reg [           31:0] csr_mac_lo_q;
  reg [           15:0] csr_mac_hi_q;
  reg [           31:0] csr_ip_addr_q;
  reg [           31:0] csr_time_inc_frac_q;
  reg [           31:0] csr_time_inc_int_q;
  reg [           31:0] csr_timebase_stage_q;
  reg [           31:0] csr_timebase_hi_latch_q;
  reg [           31:0] csr_clock_hi_latch_q;
  reg [BK_IRQ_BITS-1:0] csr_irq_enable_q;
  reg [           31:0] csr_iss_key_q           [                         0:3];
  reg [           31:0] csr_syn_rto_q;
  reg [           31:0] csr_retries_q;
  reg [           31:0] csr_time_wait_q;
  reg [           31:0] csr_arp_timeout_q;
  reg [           13:0] csr_user_index_q;
  reg [           16:0] csr_user_data_q;
  reg [           16:0] csr_bkt_index_q;
  reg [           33:0] csr_bkt_rate_q;
  reg [           15:0] csr_bkt_burst_q;
  reg [           15:0] csr_bkt_tokens_q;
  reg [            5:0] csr_profile_len_q       [0:BK_PROFILES*BK_MSG_TYPES-1];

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

  assign csr_ut_index  = csr_user_index_q;
  assign csr_ut_wdata  = {csr_user_data_q[16], csr_user_data_q[11:8], csr_user_data_q[5:0]};
  assign csr_bkt_venue = csr_bkt_index_q[16];
  assign csr_bkt_index = csr_bkt_index_q[13:0];
  assign csr_bkt_rate  = csr_bkt_rate_q;
  assign csr_bkt_burst = csr_bkt_burst_q;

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
  wire        csr_bkt_busy = csr_bkt_req || csr_bkt_done_q;

  // Register write decode
  wire        csr_wr_do;
  wire [15:0] csr_wr_addr;
  wire [31:0] csr_wd;
  wire        csr_wr_in_global;
  wire        csr_wr_in_tables;
  wire        csr_wr_in_profile;
  wire        csr_wr_in_session;
  wire        csr_wr_session_closed;
  wire [ 5:0] csr_wr_session = csr_wr_addr[11:6];
  wire [ 5:0] csr_wr_ses_reg = csr_wr_addr[5:0];

  bk_csr_wr u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .wr_open          (csr_up_q),
      .wr_hold          (csr_ses_busy),
      .wr_ut_busy       (csr_ut_req),
      .wr_bkt_busy      (csr_bkt_busy),
      .con_state        (con_state),
      .wr_do            (csr_wr_do),
      .wr_addr          (csr_wr_addr),
      .wr_data          (csr_wd),
      .wr_in_global     (csr_wr_in_global),
      .wr_in_tables     (csr_wr_in_tables),
      .wr_in_profile    (csr_wr_in_profile),
      .wr_in_session    (csr_wr_in_session),
      .wr_session_closed(csr_wr_session_closed)
  );

  wire csr_bkt_read_done = csr_bkt_done_q;

  // Apply writes
  integer idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
      for (idx = 0; idx < 4; idx = idx + 1) begin
        csr_iss_key_q[idx] <= 32'd0;
      end
      for (idx = 0; idx < BK_PROFILES * BK_MSG_TYPES; idx = idx + 1) begin
        csr_profile_len_q[idx] <= 6'd0;
      end
    end else begin
      csr_tb_load <= 1'b0;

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
  wire [BK_IRQ_BITS-1:0] csr_irq_status_view;
  wire [           63:0] csr_session_evt;
  wire [           31:0] csr_err_count;
  wire [           31:0] csr_arp_drops;

  // Counter RAM
  wire csr_cnt_rd_req;
  wire [9:0] csr_cnt_rd_index;
  wire csr_cnt_rd_ack;
  wire [31:0] csr_cnt_rd_data;
  wire        csr_open_cmd = csr_wr_do && csr_wr_in_session && (csr_wr_ses_reg == BK_SES_CMD) &&
                         (csr_wd[2:0] == BK_CMD_OPEN) && csr_wr_session_closed;

  // Register the counter events where they enter, so that the wires from
  // the other units end at a flop and not at the session select below.
  reg [4:0] csr_cnt_valid_q;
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
      csr_cnt_valid_q <= {
        vrx_cnt_valid, trx_cnt_valid, rtx_cnt_valid, sch_cnt_valid, ing_cnt_valid
      };
      csr_cnt_session_q <= {
        vrx_cnt_session, trx_cnt_session, rtx_cnt_session, sch_cnt_session, ing_cnt_session
      };
      csr_cnt_id_q <= {vrx_cnt_id, trx_cnt_id, rtx_cnt_id, sch_cnt_id, ing_cnt_id};
      csr_cnt_amount_q <= {
        vrx_cnt_amount, trx_cnt_amount, rtx_cnt_amount, sch_cnt_amount, ing_cnt_amount
      };
    end
  end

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

  // Read channel
  reg [ 1:0] csr_rd_state_q;
  reg [15:0] csr_rd_addr_q;
  reg [31:0] csr_rd_global_q;
  reg        csr_rd_global_ok_q;
  reg [31:0] csr_rd_status_q;
  reg [31:0] csr_rd_bytes_q;

  assign s_axil_arready = csr_up_q && (csr_rd_state_q == RD_IDLE) && !s_axil_rvalid;

  wire [5:0] csr_rd_session = csr_rd_addr_q[11:6];

  // A read of a byte counter takes in its carry
  wire [32:0] csr_rd_bytes_split;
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
      csr_global_value = csr_err_count;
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
        BK_REG_SESSION_EVT_LO: csr_global_value = csr_session_evt[31:0];
        BK_REG_SESSION_EVT_HI: csr_global_value = csr_session_evt[63:32];
        BK_REG_ISS_KEY0: csr_global_value = csr_iss_key_q[0];
        BK_REG_ISS_KEY1: csr_global_value = csr_iss_key_q[1];
        BK_REG_ISS_KEY2: csr_global_value = csr_iss_key_q[2];
        BK_REG_ISS_KEY3: csr_global_value = csr_iss_key_q[3];
        BK_REG_SYN_RTO: csr_global_value = csr_syn_rto_q;
        BK_REG_RETRIES: csr_global_value = csr_retries_q;
        BK_REG_TIME_WAIT: csr_global_value = csr_time_wait_q;
        BK_REG_ARP_TIMEOUT: csr_global_value = csr_arp_timeout_q;
        BK_REG_STATUS: csr_global_value = {31'd0, mac_up};
        BK_REG_ARP_DROPS: csr_global_value = csr_arp_drops;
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

  wire [31:0] csr_session_value;

  bk_csr_irq u_irq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .err_pulse           (err_pulse),
      .con_irq_valid       (con_irq_valid),
      .con_irq_session     (con_irq_session),
      .con_arp_drop        (con_arp_drop),
      .irq_status_clear    (csr_wr_do && (csr_wr_addr == BK_REG_IRQ_STATUS)),
      .session_evt_lo_clear(csr_wr_do && (csr_wr_addr == BK_REG_SESSION_EVT_LO)),
      .session_evt_hi_clear(csr_wr_do && (csr_wr_addr == BK_REG_SESSION_EVT_HI)),
      .irq_clear_data      (csr_wd),
      .irq_enable          (csr_irq_enable_q),
      .err_rd_index        (csr_rd_addr_q[5:2]),
      .err_rd_data         (csr_err_count),
      .irq_status_view     (csr_irq_status_view),
      .session_evt         (csr_session_evt),
      .arp_drops           (csr_arp_drops),
      .irq                 (irq)
  );

  bk_csr_bytes u_bytes (
      .clk                (clk),
      .rst_n              (rst_n),
      .bytes_tx_valid     (csr_cnt_valid_q[1]),
      .bytes_tx_session   (csr_cnt_session_q[11:6]),
      .bytes_tx_id        (csr_cnt_id_q[7:4]),
      .bytes_tx_amount    (csr_cnt_amount_q[27:14]),
      .bytes_rx_valid     (csr_cnt_valid_q[3]),
      .bytes_rx_session   (csr_cnt_session_q[23:18]),
      .bytes_rx_id        (csr_cnt_id_q[15:12]),
      .bytes_rx_amount    (csr_cnt_amount_q[55:42]),
      .bytes_clear_valid  (csr_open_cmd),
      .bytes_clear_session(csr_wr_session),
      .bytes_rd_session   (csr_rd_session),
      .bytes_rd_tx        (csr_rd_addr_q[5:2] == BK_CNT_TX_BYTES),
      .bytes_rd_split     (csr_rd_bytes_split)
  );

  // Session settings and commands
  wire csr_ses_wr = csr_wr_do && csr_wr_in_session;
  wire csr_ses_cmd_known = (csr_wd[2:0] != BK_CMD_NONE) && (csr_wd[2:0] <= BK_CMD_FLUSH);

  bk_csr_ses u_ses (
      .clk            (clk),
      .rst_n          (rst_n),
      .ses_wr_valid   (csr_ses_wr && (csr_wr_ses_reg != BK_SES_CMD)),
      .ses_wr_session (csr_wr_session),
      .ses_wr_word    (csr_wr_ses_reg[5:2]),
      .ses_wr_data    (csr_wd),
      .ses_cmd_valid  (csr_ses_wr && (csr_wr_ses_reg == BK_SES_CMD) && csr_ses_cmd_known),
      .ses_cmd_session(csr_wr_session),
      .ses_cmd_code   (csr_wd[2:0]),
      .ses_rd_valid   ((csr_rd_state_q == RD_SELECT) && csr_rd_in_session),
      .ses_rd_session (csr_rd_session),
      .ses_rd_word    (csr_rd_addr_q[5:2]),
      .ses_rd_data    (csr_session_value),
      .ses_busy       (csr_ses_busy),
      .ses_ready      (csr_ses_ready),
      .csr_set_valid  (csr_set_valid),
      .csr_set_session(csr_set_session),
      .csr_set_word   (csr_set_word),
      .csr_set_data   (csr_set_data),
      .csr_cmd_valid  (csr_cmd_valid),
      .csr_cmd_session(csr_cmd_session),
      .csr_cmd_code   (csr_cmd_code)
  );

  // Read state machine: select, then respond
  wire csr_session_ok = (csr_rd_addr_q[1:0] == 2'b00);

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
          csr_rd_bytes_q <= {
            csr_rd_bytes_split[31:16] + {15'd0, csr_rd_bytes_split[32]}, csr_rd_bytes_split[15:0]
          };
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
