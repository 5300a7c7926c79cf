// Per-user token-bucket throttle

module bk_thr (
    input wire        clk,
    input wire        rst_n,
    input wire [63:0] time_base_ns,

    // Decisions from bk_ing
    output reg         thr_ing_slot,
    input  wire        ing_thr_start,
    input  wire [13:0] ing_thr_user,
    input  wire        ing_thr_chk_valid,
    input  wire        ing_thr_chk_ok,
    input  wire [ 5:0] ing_thr_chk_session,

    // Verdicts
    output reg        thr_vrd_valid,
    output reg        thr_vrd_admit,
    output reg        thr_vrd_user_ok,
    output reg        thr_vrd_venue_ok,
    output reg [ 5:0] thr_vrd_session,
    output reg [13:0] thr_vrd_user,

    // Bucket table
    input  wire        csr_bkt_req,
    input  wire        csr_bkt_we,
    input  wire        csr_bkt_venue,
    input  wire [13:0] csr_bkt_index,
    input  wire [33:0] csr_bkt_rate,
    input  wire [15:0] csr_bkt_burst,
    output reg         thr_bkt_ack,
    output reg  [33:0] thr_bkt_rate,
    output reg  [15:0] thr_bkt_burst,
    output reg  [15:0] thr_bkt_tokens
);

  // Shared constants, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_thr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAST = BK_THR_STAGES;
  localparam integer VENUE = BK_THR_CHK_DELAY;
  localparam integer USER_MUL = 5;  // odd stage, the venue multiply takes the even one after
  localparam integer FINAL = BK_THR_LATENCY - 2;
  localparam integer USER_HOPS = LAST / 2;  // older decisions whose user write may still be pending
  localparam integer VENUE_HOPS = (BK_THR_LATENCY - VENUE) / 2;
  localparam [BK_TOKEN_FRAC_W-1:0] FRAC_ZERO = {BK_TOKEN_FRAC_W{1'b0}};

  integer i;
  integer k;

  // Operation classes
  function user_writer;
    input [BK_THR_OP_W-1:0] op;
    user_writer = (op == BK_THR_OP_DECIDE) || (op == BK_THR_OP_USER_WR);
  endfunction

  function venue_writer;
    input [BK_THR_OP_W-1:0] op;
    venue_writer = (op == BK_THR_OP_DECIDE) || (op == BK_THR_OP_VENUE_WR);
  endfunction

  function venue_access;
    input [BK_THR_OP_W-1:0] op;
    venue_access = (op == BK_THR_OP_VENUE_WR) || (op == BK_THR_OP_VENUE_RD);
  endfunction

  function table_write;
    input [BK_THR_OP_W-1:0] op;
    table_write = (op == BK_THR_OP_USER_WR) || (op == BK_THR_OP_VENUE_WR);
  endfunction

  function table_access;
    input [BK_THR_OP_W-1:0] op;
    table_access = (op != BK_THR_OP_NONE) && (op != BK_THR_OP_DECIDE);
  endfunction

  // Token cap, burst plus 4R. 4R stays below 2^36, so it never carries into the whole tokens
  // and the cap is wiring from the stage's rate and burst.
  function [BK_TOKEN_W-1:0] bucket_cap;
    input [BK_RATE_W-1:0] rate;
    input [BK_BURST_W-1:0] burst;
    bucket_cap = {burst, {BK_THR_CAP_PAD_W{1'b0}}, rate, {BK_THR_CAP_SHIFT{1'b0}}};
  endfunction

  // Slot and register access control
  reg                        thr_phase_q;
  reg                        thr_csr_go_q;
  reg                        thr_csr_busy_q;
  wire                       thr_csr_take;

  // Stage 0
  reg  [    BK_THR_OP_W-1:0] thr_op_s0;
  wire [      BK_USER_W-1:0] thr_user_s0;
  wire                       thr_ram_read_s0;
  reg  [        USER_HOPS:1] thr_umatch_s0;
  reg  [      BK_TIME_W-1:0] thr_fwd_last_s0;
  reg  [      BK_RATE_W-1:0] thr_fwd_rate_s0;
  reg  [     BK_BURST_W-1:0] thr_fwd_burst_s0;

  // Carried with every operation
  reg  [    BK_THR_OP_W-1:0] thr_op_p            [         1:LAST];
  reg  [      BK_USER_W-1:0] thr_user_p          [         1:LAST];
  reg  [      BK_TIME_W-1:0] thr_now_p           [         1:LAST];
  reg  [      BK_RATE_W-1:0] thr_rate_p          [         2:LAST];
  reg  [     BK_BURST_W-1:0] thr_burst_p         [         2:LAST];
  reg  [      USER_HOPS-1:1] thr_umatch_p        [        1:FINAL];
  reg  [   BK_SESSION_W-1:0] thr_session_p       [ VENUE+1:LAST-1];
  reg  [      BK_RATE_W-1:0] thr_vrate_p         [ VENUE+1:LAST-1];
  reg  [     BK_BURST_W-1:0] thr_vburst_p        [ VENUE+1:LAST-1];
  reg                        thr_chk_ok_p        [VENUE+1:FINAL+1];
  reg  [     VENUE_HOPS-1:1] thr_vmatch_p        [  VENUE+1:FINAL];

  // User bucket path
  reg                        thr_fwd_hit_s1;
  reg  [      BK_TIME_W-1:0] thr_fwd_last_s1;
  reg  [      BK_RATE_W-1:0] thr_fwd_rate_s1;
  reg  [     BK_BURST_W-1:0] thr_fwd_burst_s1;
  reg                        thr_fwd_tok_hit_s1;
  reg  [     BK_TOKEN_W-1:0] thr_fwd_tok_s1;
  reg  [      BK_RATE_W-1:0] thr_csr_rate_s1;
  reg  [     BK_BURST_W-1:0] thr_csr_burst_s1;
  wire [ BK_THR_ENTRY_W-1:0] thr_ram_rdata_s1;
  reg  [      BK_TIME_W-1:0] thr_last_s1;
  reg  [      BK_RATE_W-1:0] thr_rate_s1;
  reg  [     BK_BURST_W-1:0] thr_burst_s1;
  reg  [     BK_TOKEN_W-1:0] thr_tok_s1;
  wire [        BK_DT_W-1:0] thr_dt_s2;
  reg  [        BK_DT_W-1:0] thr_dt_s3;
  reg  [        BK_DT_W-1:0] thr_dt_s4;
  reg  [     BK_TOKEN_W-1:0] thr_tok_s2;
  reg  [     BK_TOKEN_W-1:0] thr_tok_s3;
  reg  [     BK_TOKEN_W-1:0] thr_tok_s4;
  reg  [     BK_TOKEN_W-1:0] thr_tok_s5;
  reg  [     BK_TOKEN_W-1:0] thr_tok_s6;
  reg  [     BK_TOKEN_W-1:0] thr_tok_s7;
  reg  [     BK_TOKEN_W-1:0] thr_tok_s8;
  wire [     BK_TOKEN_W-1:0] thr_tok_x_s8;
  wire [     BK_TOKEN_W-1:0] thr_ucap_s8;
  wire [     BK_TOKEN_W-1:0] thr_ucap_s9;
  reg  [   BK_THR_SUM_W-1:0] thr_refill_sum_s8;
  reg  [   BK_THR_SUM_W-1:0] thr_refill_carry_s8;

  // Venue bucket path
  reg  [      BK_RATE_W-1:0] thr_vb_rate_q       [0:BK_SESSIONS-1];
  reg  [     BK_BURST_W-1:0] thr_vb_burst_q      [0:BK_SESSIONS-1];
  reg  [     BK_TOKEN_W-1:0] thr_vb_tokens_q     [0:BK_SESSIONS-1];
  reg  [      BK_TIME_W-1:0] thr_vb_last_q       [0:BK_SESSIONS-1];
  reg  [   BK_SESSION_W-1:0] thr_session_s4;
  reg  [       VENUE_HOPS:1] thr_vmatch_s4;
  reg  [      BK_TIME_W-1:0] thr_vlast_s4;
  reg  [      BK_RATE_W-1:0] thr_vrate_s4;
  reg  [     BK_BURST_W-1:0] thr_vburst_s4;
  reg  [     BK_TOKEN_W-1:0] thr_vtok_s4;
  reg  [      BK_TIME_W-1:0] thr_vlast_s5;
  reg  [     BK_TOKEN_W-1:0] thr_vtok_s5;
  wire [        BK_DT_W-1:0] thr_vdt_s5;
  reg  [     BK_TOKEN_W-1:0] thr_vtok_s6;
  reg  [     BK_TOKEN_W-1:0] thr_vtok_s7;
  reg  [     BK_TOKEN_W-1:0] thr_vtok_s8;
  wire [     BK_TOKEN_W-1:0] thr_vtok_x_s8;
  wire [     BK_TOKEN_W-1:0] thr_vcap_s8;
  wire [     BK_TOKEN_W-1:0] thr_vcap_s9;

  // Shared multiplier
  reg  [      BK_RATE_W-1:0] thr_mul_rate;
  reg  [        BK_DT_W-1:0] thr_mul_dt;
  wire [   BK_THR_SUM_W-1:0] thr_mul_sum;
  wire [   BK_THR_SUM_W-1:0] thr_mul_carry;

  // Final step and results
  wire [   BK_THR_INT_W-1:0] thr_uwhole_s9;
  wire [   BK_THR_INT_W-1:0] thr_uwhole_less_s9;
  wire [BK_TOKEN_FRAC_W-1:0] thr_ufrac_s9;
  wire                       thr_uok_s9;
  wire [   BK_THR_INT_W-1:0] thr_vwhole_s9;
  wire [   BK_THR_INT_W-1:0] thr_vwhole_less_s9;
  wire [BK_TOKEN_FRAC_W-1:0] thr_vfrac_s9;
  wire                       thr_vok_s9;
  wire [    BK_THR_OP_W-1:0] thr_op_s9;
  wire                       thr_admit_s9;
  reg  [     BK_TOKEN_W-1:0] thr_res_utok_s10;
  reg  [     BK_TOKEN_W-1:0] thr_res_vtok_s10;
  reg  [     BK_TOKEN_W-1:0] thr_wb_tokens_s11;
  wire                       thr_wb_valid_s11;
  wire                       thr_vwr_valid_s10;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [      BK_RATE_W-1:0] thr_wb_rate_s11;
  wire [     BK_BURST_W-1:0] thr_wb_burst_s11;
  wire [      BK_RATE_W-1:0] thr_vwr_rate_s10;
  wire [     BK_BURST_W-1:0] thr_vwr_burst_s10;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bucket RAM port
  wire                       thr_ram_en;
  wire                       thr_ram_we;
  wire [      BK_USER_W-1:0] thr_ram_addr;
  wire [ BK_THR_ENTRY_W-1:0] thr_ram_wdata;

  // Give a pending register access the next slot
  assign thr_csr_take = thr_phase_q & csr_bkt_req & ~thr_csr_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_phase_q    <= 1'b0;
      thr_ing_slot   <= 1'b0;
      thr_csr_go_q   <= 1'b0;
      thr_csr_busy_q <= 1'b0;
    end else begin
      thr_phase_q  <= ~thr_phase_q;
      thr_ing_slot <= thr_phase_q & ~thr_csr_take;
      thr_csr_go_q <= thr_csr_take;
      if (thr_csr_take) begin
        thr_csr_busy_q <= 1'b1;
      end else if (thr_bkt_ack) begin
        thr_csr_busy_q <= 1'b0;
      end
    end
  end

  // Decode the slot
  always @(*) begin
    if (thr_csr_go_q) begin
      if (csr_bkt_venue) begin
        thr_op_s0 = csr_bkt_we ? BK_THR_OP_VENUE_WR : BK_THR_OP_VENUE_RD;
      end else begin
        thr_op_s0 = csr_bkt_we ? BK_THR_OP_USER_WR : BK_THR_OP_USER_RD;
      end
    end else if (ing_thr_start && thr_ing_slot) begin
      thr_op_s0 = BK_THR_OP_DECIDE;
    end else begin
      thr_op_s0 = BK_THR_OP_NONE;
    end
  end

  assign thr_user_s0 = thr_csr_go_q ? csr_bkt_index : ing_thr_user;
  assign thr_ram_read_s0 = (thr_op_s0 == BK_THR_OP_DECIDE) || (thr_op_s0 == BK_THR_OP_USER_RD);

  // Match older user writes still in flight, newest last so it wins
  always @(*) begin
    for (k = 1; k <= USER_HOPS; k = k + 1) begin
      thr_umatch_s0[k] = user_writer(thr_op_p[2*k]) && (thr_user_p[2*k] == thr_user_s0);
    end
    thr_fwd_last_s0  = thr_now_p[2*USER_HOPS];
    thr_fwd_rate_s0  = thr_rate_p[2*USER_HOPS];
    thr_fwd_burst_s0 = thr_burst_p[2*USER_HOPS];
    for (k = USER_HOPS; k >= 1; k = k - 1) begin
      if (thr_umatch_s0[k]) begin
        thr_fwd_last_s0  = thr_now_p[2*k];
        thr_fwd_rate_s0  = thr_rate_p[2*k];
        thr_fwd_burst_s0 = thr_burst_p[2*k];
      end
    end
  end

  // Operation pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= LAST; i = i + 1) begin
        thr_op_p[i] <= BK_THR_OP_NONE;
      end
    end else begin
      thr_op_p[1] <= thr_op_s0;
      for (i = 2; i <= LAST; i = i + 1) begin
        thr_op_p[i] <= thr_op_p[i-1];
      end
    end
  end

  always @(posedge clk) begin
    thr_user_p[1] <= thr_user_s0;
    thr_now_p[1]  <= time_base_ns;
    for (i = 2; i <= LAST; i = i + 1) begin
      thr_user_p[i] <= thr_user_p[i-1];
      thr_now_p[i]  <= thr_now_p[i-1];
    end
    thr_rate_p[2]  <= thr_rate_s1;
    thr_burst_p[2] <= thr_burst_s1;
    for (i = 3; i <= LAST; i = i + 1) begin
      thr_rate_p[i]  <= thr_rate_p[i-1];
      thr_burst_p[i] <= thr_burst_p[i-1];
    end
    thr_umatch_p[1] <= thr_umatch_s0[USER_HOPS-1:1];
    for (i = 2; i <= FINAL; i = i + 1) begin
      thr_umatch_p[i] <= thr_umatch_p[i-1];
    end
  end

  // Capture forwarded state
  always @(posedge clk) begin
    thr_fwd_hit_s1     <= |thr_umatch_s0;
    thr_fwd_last_s1    <= thr_fwd_last_s0;
    thr_fwd_rate_s1    <= thr_fwd_rate_s0;
    thr_fwd_burst_s1   <= thr_fwd_burst_s0;
    thr_fwd_tok_hit_s1 <= thr_umatch_s0[USER_HOPS];
    thr_fwd_tok_s1     <= thr_res_utok_s10;
    thr_csr_rate_s1    <= csr_bkt_rate;
    thr_csr_burst_s1   <= csr_bkt_burst;
  end

  // User bucket RAM, reads in the slot and writes in the other cycle of the pair
  assign thr_wb_valid_s11 = user_writer(thr_op_p[LAST]);
  assign thr_ram_en = thr_ram_read_s0 | thr_wb_valid_s11;
  assign thr_ram_we = thr_wb_valid_s11;
  assign thr_ram_addr = thr_wb_valid_s11 ? thr_user_p[LAST] : thr_user_s0;
  assign thr_wb_rate_s11 = thr_rate_p[LAST];
  assign thr_wb_burst_s11 = thr_burst_p[LAST];
  assign thr_ram_wdata = {thr_now_p[LAST], thr_wb_tokens_s11, thr_burst_p[LAST], thr_rate_p[LAST]};

  bk_ram_1p #(
      .WIDTH (BK_THR_ENTRY_W),
      .DEPTH (BK_USERS),
      .ADDR_W(BK_USER_W)
  ) u_bucket_ram (
      .clk      (clk),
      .ram_en   (thr_ram_en),
      .ram_we   (thr_ram_we),
      .ram_addr (thr_ram_addr),
      .ram_wdata(thr_ram_wdata),
      .ram_rdata(thr_ram_rdata_s1)
  );

  // Pick the entry from the RAM or a write still in flight
  always @(*) begin
    thr_last_s1 = thr_fwd_hit_s1 ? thr_fwd_last_s1 : thr_ram_rdata_s1[BK_THR_LAST_LSB+:BK_TIME_W];
    if (table_write(thr_op_p[1])) begin
      thr_rate_s1  = thr_csr_rate_s1;
      thr_burst_s1 = thr_csr_burst_s1;
    end else if (thr_fwd_hit_s1) begin
      thr_rate_s1  = thr_fwd_rate_s1;
      thr_burst_s1 = thr_fwd_burst_s1;
    end else begin
      thr_rate_s1  = thr_ram_rdata_s1[BK_THR_RATE_LSB+:BK_RATE_W];
      thr_burst_s1 = thr_ram_rdata_s1[BK_THR_BURST_LSB+:BK_BURST_W];
    end
    thr_tok_s1 = thr_fwd_tok_hit_s1 ? thr_fwd_tok_s1
                                    : thr_ram_rdata_s1[BK_THR_TOKENS_LSB+:BK_TOKEN_W];
  end

  // Time since the user bucket was last touched
  bk_thr_dt #(
      .SPLIT(1)
  ) u_user_dt (
      .clk     (clk),
      .dt_now  (thr_now_p[1]),
      .dt_last (thr_last_s1),
      .dt_value(thr_dt_s2)
  );

  // Carry the user tokens, taking each older result as it completes
  always @(posedge clk) begin
    thr_dt_s3  <= thr_dt_s2;
    thr_dt_s4  <= thr_dt_s3;
    thr_tok_s2 <= thr_tok_s1;
    thr_tok_s3 <= thr_umatch_p[2][4] ? thr_res_utok_s10 : thr_tok_s2;
    thr_tok_s4 <= thr_tok_s3;
    thr_tok_s5 <= thr_umatch_p[4][3] ? thr_res_utok_s10 : thr_tok_s4;
    thr_tok_s6 <= thr_tok_s5;
    thr_tok_s7 <= thr_umatch_p[6][2] ? thr_res_utok_s10 : thr_tok_s6;
    thr_tok_s8 <= thr_tok_s7;
  end

  assign thr_tok_x_s8 = thr_umatch_p[FINAL][1] ? thr_res_utok_s10 : thr_tok_s8;

  // Venue bucket read once the session is known
  always @(*) begin
    thr_session_s4 = venue_access(thr_op_p[VENUE]) ? thr_user_p[VENUE][BK_SESSION_W-1:0] :
        ing_thr_chk_session;
    for (k = 1; k <= VENUE_HOPS; k = k + 1) begin
      thr_vmatch_s4[k] = venue_writer(thr_op_p[VENUE+2*k]) &&
          (thr_session_p[VENUE+2*k] == thr_session_s4);
    end
    thr_vlast_s4  = thr_vb_last_q[thr_session_s4];
    thr_vrate_s4  = thr_vb_rate_q[thr_session_s4];
    thr_vburst_s4 = thr_vb_burst_q[thr_session_s4];
    thr_vtok_s4   = thr_vb_tokens_q[thr_session_s4];
    for (k = VENUE_HOPS; k >= 1; k = k - 1) begin
      if (thr_vmatch_s4[k]) begin
        thr_vlast_s4  = thr_now_p[VENUE+2*k];
        thr_vrate_s4  = thr_vrate_p[VENUE+2*k];
        thr_vburst_s4 = thr_vburst_p[VENUE+2*k];
      end
    end
    if (thr_vmatch_s4[VENUE_HOPS]) begin
      thr_vtok_s4 = thr_res_vtok_s10;
    end
    if (table_write(thr_op_p[VENUE])) begin
      thr_vrate_s4  = thr_rate_p[VENUE];
      thr_vburst_s4 = thr_burst_p[VENUE];
    end
  end

  always @(posedge clk) begin
    thr_session_p[VENUE+1] <= thr_session_s4;
    thr_vrate_p[VENUE+1]   <= thr_vrate_s4;
    thr_vburst_p[VENUE+1]  <= thr_vburst_s4;
    thr_chk_ok_p[VENUE+1]  <= ing_thr_chk_valid & ing_thr_chk_ok;
    thr_vmatch_p[VENUE+1]  <= thr_vmatch_s4[VENUE_HOPS-1:1];
    for (i = VENUE + 2; i <= LAST - 1; i = i + 1) begin
      thr_session_p[i] <= thr_session_p[i-1];
      thr_vrate_p[i]   <= thr_vrate_p[i-1];
      thr_vburst_p[i]  <= thr_vburst_p[i-1];
    end
    for (i = VENUE + 2; i <= FINAL + 1; i = i + 1) begin
      thr_chk_ok_p[i] <= thr_chk_ok_p[i-1];
    end
    for (i = VENUE + 2; i <= FINAL; i = i + 1) begin
      thr_vmatch_p[i] <= thr_vmatch_p[i-1];
    end
    thr_vlast_s5 <= thr_vlast_s4;
    thr_vtok_s5  <= thr_vtok_s4;
  end

  // Time since the venue bucket was last touched, in one stage
  bk_thr_dt #(
      .SPLIT(0)
  ) u_venue_dt (
      .clk     (clk),
      .dt_now  (thr_now_p[VENUE+1]),
      .dt_last (thr_vlast_s5),
      .dt_value(thr_vdt_s5)
  );

  always @(posedge clk) begin
    thr_vtok_s6 <= thr_vtok_s5;
    thr_vtok_s7 <= thr_vmatch_p[6][2] ? thr_res_vtok_s10 : thr_vtok_s6;
    thr_vtok_s8 <= thr_vtok_s7;
  end

  assign thr_vtok_x_s8 = thr_vmatch_p[FINAL][1] ? thr_res_vtok_s10 : thr_vtok_s8;

  // Share the multiplier, user refills in odd cycles and venue refills in even ones. The
  // operands are picked a cycle ahead, and the multiplier registers them.
  always @(*) begin
    if (thr_op_p[USER_MUL-1] != BK_THR_OP_NONE) begin
      thr_mul_rate = thr_rate_p[USER_MUL-1];
      thr_mul_dt   = thr_dt_s4;
    end else begin
      thr_mul_rate = thr_vrate_p[USER_MUL];
      thr_mul_dt   = thr_vdt_s5;
    end
  end

  bk_thr_mul u_mul (
      .clk      (clk),
      .mul_rate (thr_mul_rate),
      .mul_dt   (thr_mul_dt),
      .mul_sum  (thr_mul_sum),
      .mul_carry(thr_mul_carry)
  );

  // Hold the user refill one cycle to meet the venue refill
  always @(posedge clk) begin
    thr_refill_sum_s8   <= thr_mul_sum;
    thr_refill_carry_s8 <= thr_mul_carry;
  end

  // Add, cap and compare both buckets
  assign thr_ucap_s8 = bucket_cap(thr_rate_p[FINAL], thr_burst_p[FINAL]);
  assign thr_ucap_s9 = bucket_cap(thr_rate_p[FINAL+1], thr_burst_p[FINAL+1]);
  assign thr_vcap_s8 = bucket_cap(thr_vrate_p[FINAL], thr_vburst_p[FINAL]);
  assign thr_vcap_s9 = bucket_cap(thr_vrate_p[FINAL+1], thr_vburst_p[FINAL+1]);

  bk_thr_fin u_user_fin (
      .clk           (clk),
      .fin_tokens    (thr_tok_x_s8),
      .fin_sum       (thr_refill_sum_s8),
      .fin_carry     (thr_refill_carry_s8),
      .fin_cap_x     (thr_ucap_s8),
      .fin_cap_y     (thr_ucap_s9),
      .fin_whole     (thr_uwhole_s9),
      .fin_whole_less(thr_uwhole_less_s9),
      .fin_frac      (thr_ufrac_s9),
      .fin_ok        (thr_uok_s9)
  );

  bk_thr_fin u_venue_fin (
      .clk           (clk),
      .fin_tokens    (thr_vtok_x_s8),
      .fin_sum       (thr_mul_sum),
      .fin_carry     (thr_mul_carry),
      .fin_cap_x     (thr_vcap_s8),
      .fin_cap_y     (thr_vcap_s9),
      .fin_whole     (thr_vwhole_s9),
      .fin_whole_less(thr_vwhole_less_s9),
      .fin_frac      (thr_vfrac_s9),
      .fin_ok        (thr_vok_s9)
  );

  // Admit and charge both buckets
  assign thr_op_s9 = thr_op_p[FINAL+1];
  assign thr_admit_s9 = (thr_op_s9 == BK_THR_OP_DECIDE) & thr_chk_ok_p[FINAL+1] &
                        thr_uok_s9 & thr_vok_s9;

  always @(posedge clk) begin
    if (thr_op_s9 == BK_THR_OP_USER_WR) begin
      thr_res_utok_s10 <= {thr_burst_p[FINAL+1], FRAC_ZERO};
    end else begin
      thr_res_utok_s10 <= {(thr_admit_s9 ? thr_uwhole_less_s9 : thr_uwhole_s9), thr_ufrac_s9};
    end
    if (thr_op_s9 == BK_THR_OP_VENUE_WR) begin
      thr_res_vtok_s10 <= {thr_vburst_p[FINAL+1], FRAC_ZERO};
    end else begin
      thr_res_vtok_s10 <= {(thr_admit_s9 ? thr_vwhole_less_s9 : thr_vwhole_s9), thr_vfrac_s9};
    end
    thr_wb_tokens_s11 <= thr_res_utok_s10;
  end

  // Verdict and register read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_vrd_valid    <= 1'b0;
      thr_vrd_admit    <= 1'b0;
      thr_vrd_user_ok  <= 1'b0;
      thr_vrd_venue_ok <= 1'b0;
      thr_bkt_ack      <= 1'b0;
    end else begin
      thr_vrd_valid    <= thr_op_s9 == BK_THR_OP_DECIDE;
      thr_vrd_admit    <= thr_admit_s9;
      thr_vrd_user_ok  <= thr_uok_s9;
      thr_vrd_venue_ok <= thr_vok_s9;
      thr_bkt_ack      <= table_access(thr_op_s9);
    end
  end

  always @(posedge clk) begin
    thr_vrd_session <= thr_session_p[FINAL+1];
    thr_vrd_user    <= thr_user_p[FINAL+1];
    if (venue_access(thr_op_s9)) begin
      thr_bkt_rate   <= thr_vrate_p[FINAL+1];
      thr_bkt_burst  <= thr_vburst_p[FINAL+1];
      thr_bkt_tokens <= table_write(thr_op_s9) ? thr_vburst_p[FINAL+1] : thr_vwhole_s9;
    end else begin
      thr_bkt_rate   <= thr_rate_p[FINAL+1];
      thr_bkt_burst  <= thr_burst_p[FINAL+1];
      thr_bkt_tokens <= table_write(thr_op_s9) ? thr_burst_p[FINAL+1] : thr_uwhole_s9;
    end
  end

  // Store the venue bucket, cleared by reset so an unset session admits nothing
  assign thr_vwr_valid_s10 = venue_writer(thr_op_p[LAST-1]);
  assign thr_vwr_rate_s10  = thr_vrate_p[LAST-1];
  assign thr_vwr_burst_s10 = thr_vburst_p[LAST-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        thr_vb_rate_q[i]   <= {BK_RATE_W{1'b0}};
        thr_vb_burst_q[i]  <= {BK_BURST_W{1'b0}};
        thr_vb_tokens_q[i] <= {BK_TOKEN_W{1'b0}};
        thr_vb_last_q[i]   <= {BK_TIME_W{1'b0}};
      end
    end else if (thr_vwr_valid_s10) begin
      thr_vb_rate_q[thr_session_p[LAST-1]]   <= thr_vrate_p[LAST-1];
      thr_vb_burst_q[thr_session_p[LAST-1]]  <= thr_vburst_p[LAST-1];
      thr_vb_tokens_q[thr_session_p[LAST-1]] <= thr_res_vtok_s10;
      thr_vb_last_q[thr_session_p[LAST-1]]   <= thr_now_p[LAST-1];
    end
  end

endmodule
