// Ingress and batch unit testbench

class Msg;
  int id;
  int kind;
  int ses;
  int user;
  int len;
  int typ;
  int corrupt;
  bit hdr;
  bit has_ses;
  bit thr;
  bit [63:0] coid;
  bit [7:0] bytes[$];
  bit [255:0] data[$];
  bit [31:0] keep[$];
  bit last[$];
  bit [7:0] allowed;
  longint arrival;
  int acc_cycle;
  int vrd_cycle;
  int start_cycle;
  bit gen_test;
  bit done_bat;
  bit done_rej;
endclass

module tb_ingbat;

  `include "bk_defs.vh"
  `include "bk_msg.vh"
  `include "bk_regs.vh"

  localparam int NSES = 8;
  localparam int NUSERS = 512;

  // Clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] time_clock_ns = 64'd0;
  logic [31:0] time_frac = 32'd0;
  int cycle = 0;

  always #870 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    {time_clock_ns, time_frac} <= {time_clock_ns, time_frac} + {32'd1, BK_TIME_INC_FRAC_RST};
  end

  // Ports
  logic [255:0] s_ord_tdata;
  logic [ 31:0] s_ord_tkeep;
  logic s_ord_tlast, s_ord_tvalid, s_ord_tready;
  logic [1:0] s_ord_tuser;
  logic [5:0] s_ord_tdest;
  logic csr_ut_req, csr_ut_we, ing_ut_ack;
  logic [13:0] csr_ut_index;
  logic [10:0] csr_ut_wdata, ing_ut_rdata;
  logic thr_ing_slot, ing_thr_start, ing_thr_chk_valid, ing_thr_chk_ok;
  logic [13:0] ing_thr_user;
  logic [ 5:0] ing_thr_chk_session;
  logic thr_vrd_valid, thr_vrd_admit, thr_vrd_user_ok, thr_vrd_venue_ok;
  logic [ 5:0] thr_vrd_session;
  logic [13:0] thr_vrd_user;
  logic ing_rtx_wr_valid, rtx_ing_wr_ready;
  logic [5:0] ing_rtx_wr_session;
  logic [12:0] ing_rtx_wr_row, ing_rtx_wr_next_row;
  logic [1:0] ing_rtx_wr_lane;
  logic [2:0] ing_rtx_wr_words;
  logic [255:0] ing_rtx_wr_data;
  logic rtx_ing_free_valid;
  logic [5:0] rtx_ing_free_session;
  logic [31:0] rtx_ing_free_seq;
  logic ing_bat_valid, ing_bat_flush;
  logic [ 5:0] ing_bat_session;
  logic [ 8:0] ing_bat_len;
  logic [63:0] ing_bat_arrival_ns;
  logic ing_vrx_rej_valid, vrx_ing_rej_ready, ing_vrx_rej_session_msg;
  logic [13:0] ing_vrx_rej_user;
  logic [63:0] ing_vrx_rej_coid;
  logic [ 3:0] ing_vrx_rej_reason;
  logic [ 5:0] ing_vrx_rej_session;
  logic [ 7:0] ing_vrx_rej_type;
  logic [63:0] ing_con_idle, con_ing_accept, con_gen;
  logic con_init_valid, con_clear_valid;
  logic [5:0] con_init_session, con_clear_session;
  logic [31:0] con_init_iss1;
  logic [3071:0] cfg_profile_len;
  logic [255:0] cfg_ses_profile;
  logic [383:0] cfg_ses_part_base;
  logic [447:0] cfg_ses_part_size;
  logic [1215:0] cfg_ses_queue_limit;
  logic [1279:0] cfg_ses_cutoff_ns;
  logic [1023:0] cfg_ses_order_limit;
  logic [895:0] con_mss;
  logic ing_cnt_valid;
  logic [5:0] ing_cnt_session;
  logic [3:0] ing_cnt_id;
  logic [13:0] ing_cnt_amount;
  logic ing_err_in_malformed, ing_err_in_user_disabled, ing_err_in_session_down;
  logic [63:0] cfg_ses_spec_en;
  logic ing_sch_stg_valid, ing_sch_stg_spec, sch_ing_stg_grant;
  logic [5:0] ing_sch_stg_session;
  logic [8:0] ing_sch_stg_len;
  logic ing_tx_row_valid, tx_ing_row_ready, ing_tx_row_last;
  logic [255:0] ing_tx_row_data;
  logic ing_tx_sum_valid, ing_tx_vrd_valid, ing_tx_vrd_admit;
  logic [15:0] ing_tx_sum;
  logic csr_cmd_valid;
  logic [5:0] csr_cmd_session;
  logic [2:0] csr_cmd_code;
  logic bat_sch_valid;
  logic [5:0] bat_sch_session;
  logic [31:0] bat_sch_closed_seq;
  logic [63:0] bat_con_empty;
  logic bat_sch_erl_valid, sch_bat_erl_grant, bat_sch_lat_valid;
  logic [5:0] bat_sch_erl_session, bat_sch_lat_session;
  logic [13:0] bat_sch_lat_len;

  // Batch events come from bk_ing, or from the testbench in the direct phase
  logic direct = 1'b0;
  logic d_valid, d_flush;
  logic [5:0] d_session;
  logic [8:0] d_len;
  logic [63:0] d_arrival;
  wire b_valid = direct ? d_valid : ing_bat_valid;
  wire b_flush = direct ? d_flush : ing_bat_flush;
  wire [5:0] b_session = direct ? d_session : ing_bat_session;
  wire [8:0] b_len = direct ? d_len : ing_bat_len;
  wire [63:0] b_arrival = direct ? d_arrival : ing_bat_arrival_ns;

  bk_ing u_ing (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .time_clock_ns           (time_clock_ns),
      .s_ord_tdata             (s_ord_tdata),
      .s_ord_tkeep             (s_ord_tkeep),
      .s_ord_tlast             (s_ord_tlast),
      .s_ord_tvalid            (s_ord_tvalid),
      .s_ord_tready            (s_ord_tready),
      .s_ord_tuser             (s_ord_tuser),
      .s_ord_tdest             (s_ord_tdest),
      .csr_ut_req              (csr_ut_req),
      .csr_ut_we               (csr_ut_we),
      .csr_ut_index            (csr_ut_index),
      .csr_ut_wdata            (csr_ut_wdata),
      .ing_ut_ack              (ing_ut_ack),
      .ing_ut_rdata            (ing_ut_rdata),
      .thr_ing_slot            (thr_ing_slot),
      .ing_thr_start           (ing_thr_start),
      .ing_thr_user            (ing_thr_user),
      .ing_thr_chk_valid       (ing_thr_chk_valid),
      .ing_thr_chk_ok          (ing_thr_chk_ok),
      .ing_thr_chk_session     (ing_thr_chk_session),
      .thr_vrd_valid           (thr_vrd_valid),
      .thr_vrd_admit           (thr_vrd_admit),
      .thr_vrd_user_ok         (thr_vrd_user_ok),
      .thr_vrd_venue_ok        (thr_vrd_venue_ok),
      .thr_vrd_session         (thr_vrd_session),
      .thr_vrd_user            (thr_vrd_user),
      .ing_rtx_wr_valid        (ing_rtx_wr_valid),
      .rtx_ing_wr_ready        (rtx_ing_wr_ready),
      .ing_rtx_wr_session      (ing_rtx_wr_session),
      .ing_rtx_wr_row          (ing_rtx_wr_row),
      .ing_rtx_wr_next_row     (ing_rtx_wr_next_row),
      .ing_rtx_wr_lane         (ing_rtx_wr_lane),
      .ing_rtx_wr_words        (ing_rtx_wr_words),
      .ing_rtx_wr_data         (ing_rtx_wr_data),
      .rtx_ing_free_valid      (rtx_ing_free_valid),
      .rtx_ing_free_session    (rtx_ing_free_session),
      .rtx_ing_free_seq        (rtx_ing_free_seq),
      .ing_bat_valid           (ing_bat_valid),
      .ing_bat_session         (ing_bat_session),
      .ing_bat_flush           (ing_bat_flush),
      .ing_bat_len             (ing_bat_len),
      .ing_bat_arrival_ns      (ing_bat_arrival_ns),
      .ing_vrx_rej_valid       (ing_vrx_rej_valid),
      .vrx_ing_rej_ready       (vrx_ing_rej_ready),
      .ing_vrx_rej_user        (ing_vrx_rej_user),
      .ing_vrx_rej_coid        (ing_vrx_rej_coid),
      .ing_vrx_rej_reason      (ing_vrx_rej_reason),
      .ing_vrx_rej_session     (ing_vrx_rej_session),
      .ing_vrx_rej_type        (ing_vrx_rej_type),
      .ing_vrx_rej_session_msg (ing_vrx_rej_session_msg),
      .ing_con_idle            (ing_con_idle),
      .con_ing_accept          (con_ing_accept),
      .con_gen                 (con_gen),
      .con_init_valid          (con_init_valid),
      .con_init_session        (con_init_session),
      .con_init_iss1           (con_init_iss1),
      .con_clear_valid         (con_clear_valid),
      .con_clear_session       (con_clear_session),
      .cfg_profile_len         (cfg_profile_len),
      .cfg_ses_profile         (cfg_ses_profile),
      .cfg_ses_part_base       (cfg_ses_part_base),
      .cfg_ses_part_size       (cfg_ses_part_size),
      .cfg_ses_queue_limit     (cfg_ses_queue_limit),
      .ing_cnt_valid           (ing_cnt_valid),
      .ing_cnt_session         (ing_cnt_session),
      .ing_cnt_id              (ing_cnt_id),
      .ing_cnt_amount          (ing_cnt_amount),
      .ing_err_in_malformed    (ing_err_in_malformed),
      .ing_err_in_user_disabled(ing_err_in_user_disabled),
      .ing_err_in_session_down (ing_err_in_session_down),
      .cfg_ses_spec_en         (cfg_ses_spec_en),
      .ing_sch_stg_valid       (ing_sch_stg_valid),
      .ing_sch_stg_spec        (ing_sch_stg_spec),
      .ing_sch_stg_session     (ing_sch_stg_session),
      .ing_sch_stg_len         (ing_sch_stg_len),
      .sch_ing_stg_grant       (sch_ing_stg_grant),
      .ing_tx_row_valid        (ing_tx_row_valid),
      .tx_ing_row_ready        (tx_ing_row_ready),
      .ing_tx_row_data         (ing_tx_row_data),
      .ing_tx_row_last         (ing_tx_row_last),
      .ing_tx_sum_valid        (ing_tx_sum_valid),
      .ing_tx_sum              (ing_tx_sum),
      .ing_tx_vrd_valid        (ing_tx_vrd_valid),
      .ing_tx_vrd_admit        (ing_tx_vrd_admit)
  );

  bk_bat u_bat (
      .clk                (clk),
      .rst_n              (rst_n),
      .time_clock_ns      (time_clock_ns),
      .ing_bat_valid      (b_valid),
      .ing_bat_session    (b_session),
      .ing_bat_flush      (b_flush),
      .ing_bat_len        (b_len),
      .ing_bat_arrival_ns (b_arrival),
      .csr_cmd_valid      (csr_cmd_valid),
      .csr_cmd_session    (csr_cmd_session),
      .csr_cmd_code       (csr_cmd_code),
      .cfg_ses_cutoff_ns  (cfg_ses_cutoff_ns),
      .cfg_ses_order_limit(cfg_ses_order_limit),
      .con_mss            (con_mss),
      .con_init_valid     (con_init_valid),
      .con_init_session   (con_init_session),
      .con_init_iss1      (con_init_iss1),
      .con_clear_valid    (con_clear_valid),
      .con_clear_session  (con_clear_session),
      .bat_sch_valid      (bat_sch_valid),
      .bat_sch_session    (bat_sch_session),
      .bat_sch_closed_seq (bat_sch_closed_seq),
      .bat_con_empty      (bat_con_empty),
      .bat_sch_erl_valid  (bat_sch_erl_valid),
      .bat_sch_erl_session(bat_sch_erl_session),
      .sch_bat_erl_grant  (sch_bat_erl_grant),
      .bat_sch_lat_valid  (bat_sch_lat_valid),
      .bat_sch_lat_session(bat_sch_lat_session),
      .bat_sch_lat_len    (bat_sch_lat_len)
  );

  // Grant early starts at random, one cycle after the request as bk_sch does
  int erl_grant_pct = 0;
  always @(posedge clk) begin
    if (!rst_n) sch_bat_erl_grant <= 1'b0;
    else sch_bat_erl_grant <= bat_sch_erl_valid && (($urandom % 100) < erl_grant_pct);
  end

  // Results
  int n_pass = 0;
  int n_fail = 0;

  function automatic void check(bit ok, string what);
    if (ok) n_pass++;
    else begin
      n_fail++;
      if (n_fail <= 30) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // Settings, a model of the user table and of the sessions
  int prof_units[16][32];
  bit [10:0] ut_model[NUSERS];
  bit user_bad[NUSERS];
  bit venue_bad[64];
  int part_base[64], part_size[64], qlimit[64], cutoff[64], olimit[64], mss[64];
  bit [31:0] iss1[64];
  int held[64];
  int woff[64];
  longint written[64];

  function automatic void apply_cfg();
    for (int p = 0; p < 16; p++)
    for (int t = 0; t < 32; t++) cfg_profile_len[(32*p+t)*6+:6] = 6'(prof_units[p][t]);
    for (int s = 0; s < 64; s++) begin
      cfg_ses_profile[s*4+:4] = 4'(s % 16);
      cfg_ses_part_base[s*6+:6] = 6'(part_base[s]);
      cfg_ses_part_size[s*7+:7] = 7'(part_size[s]);
      cfg_ses_queue_limit[s*19+:19] = 19'(qlimit[s]);
      cfg_ses_cutoff_ns[s*20+:20] = 20'(cutoff[s]);
      cfg_ses_order_limit[s*16+:16] = 16'(olimit[s]);
      con_mss[s*14+:14] = 14'(mss[s]);
    end
  endfunction

  function automatic int eff_limit(int s);
    int size = part_size[s] * 4096;
    return (qlimit[s] == 0 || qlimit[s] > size) ? size : qlimit[s];
  endfunction

  // Expected outcomes in arrival order, one queue per port
  Msg exp_bat[$];
  Msg exp_rej[$];
  Msg all_msgs[$];
  Msg send_q[$];
  Msg lat_q[$];
  int next_id = 1;
  int exp_cnt[64][16];
  int got_cnt[64][16];
  int exp_err[4];
  int got_err[4];
  int seen_reason[8];

  // Build a message; corrupt selects a malformation, 0 for none
  function automatic Msg make_msg(int kind, int user, int ses, int typ, int len, int corrupt);
    Msg m = new();
    int nb, hdr_len;
    bit [10:0] ut;
    m.id = next_id++;
    m.kind = kind;
    m.user = user;
    m.typ = typ;
    m.len = len;
    m.corrupt = corrupt;
    m.coid = {32'(m.id), 18'($urandom), 14'(kind == 0 ? user : $urandom)};
    hdr_len = (corrupt == 5) ? len + 4 : len;
    for (int i = 0; i < len; i++) m.bytes.push_back(8'($urandom));
    m.bytes[0] = 8'(hdr_len);
    m.bytes[1] = 8'(hdr_len >> 8);
    m.bytes[2] = 8'(typ);
    for (int i = 0; i < 8; i++) m.bytes[8+i] = m.coid[8*i+:8];
    nb = (len + 31) / 32;
    for (int b = 0; b < nb; b++) begin
      bit [255:0] d = '0;
      int n = (b == nb - 1) ? len - 32 * b : 32;
      for (int i = 0; i < n; i++) d[8*i+:8] = m.bytes[32*b+i];
      m.data.push_back(d);
      m.keep.push_back(n == 32 ? 32'hFFFF_FFFF : (32'h1 << n) - 1);
      m.last.push_back(b == nb - 1);
    end
    // Malformations
    case (corrupt)
      1: m.keep[nb-1][3] = 1'b0;
      2: begin
        m.last[0] = 1'b1;
        while (m.data.size() > 1) begin
          void'(m.data.pop_back());
          void'(m.keep.pop_back());
          void'(m.last.pop_back());
        end
      end
      3: begin
        m.last[nb-1] = 1'b0;
        m.keep[nb-1] = 32'hFFFF_FFFF;
        m.data.push_back(256'($urandom));
        m.keep.push_back(32'h0000_00FF);
        m.last.push_back(1'b1);
      end
      7: begin
        m.keep[0] = 32'h0000_00FF;
        m.last[0] = 1'b1;
        while (m.data.size() > 1) begin
          void'(m.data.pop_back());
          void'(m.keep.pop_back());
          void'(m.last.pop_back());
        end
      end
      default: ;
    endcase
    m.hdr = &m.keep[0][15:0];
    // Session and expected outcome
    ut = ut_model[user];
    if (kind == 0) begin
      m.ses = ut[5:0];
      m.has_ses = m.hdr && ut[10];
    end else begin
      m.ses = ses;
      m.has_ses = (kind != 3);
    end
    m.thr = (kind == 0) && (corrupt == 0 || corrupt == 4) && typ < 16;
    m.allowed = 8'(1) << expect_outcome(m, corrupt, ut);
    return m;
  endfunction

  function automatic int expect_outcome(Msg m, int corrupt, bit [10:0] ut);
    int words;
    if (m.kind == 2) return (m.data.size() != 1) ? 1 : 0;
    if (m.kind == 3 || corrupt != 0 || m.typ >= 16) return 1;
    words = prof_units[(m.kind==0)?int'(ut[9:6]) : m.ses%16][m.typ];
    if (words < 4 || words > 32 || words * 8 != m.len) return 1;
    if (m.kind == 0 && !ut[10]) return 2;
    if (!con_ing_accept[m.ses]) return 3;
    if (held[m.ses] + m.len > eff_limit(m.ses)) return 4;
    held[m.ses] += m.len;
    if (m.kind == 1) return 0;
    if (user_bad[m.user]) begin
      held[m.ses] -= m.len;
      return 5;
    end
    if (venue_bad[m.ses]) begin
      held[m.ses] -= m.len;
      return 6;
    end
    return 0;
  endfunction

  task automatic send(Msg m);
    if (m.allowed[0]) exp_bat.push_back(m);
    if (m.allowed[7:1] != 0) exp_rej.push_back(m);
    all_msgs.push_back(m);
    send_q.push_back(m);
    while (send_q.size() > 4) @(posedge clk);
  endtask

  // Stream driver with random gaps
  Msg cur;
  int beat;
  int gap_pct = 20;
  bit sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_ord_tvalid <= 1'b0;
      cur = null;
    end else begin
      if (s_ord_tvalid && s_ord_tready) begin
        if (cur.last[beat]) begin
          cur.arrival   = time_clock_ns;
          cur.acc_cycle = cycle;
          if (cur.thr) lat_q.push_back(cur);
          cur = null;
        end else beat++;
      end
      if (!(s_ord_tvalid && !s_ord_tready)) begin
        if (cur == null && send_q.size() > 0 && $urandom_range(99) >= gap_pct) begin
          cur  = send_q.pop_front();
          beat = 0;
        end
        if (cur != null && (beat == 0 || $urandom_range(99) >= gap_pct)) begin
          s_ord_tvalid <= 1'b1;
          s_ord_tdata  <= cur.data[beat];
          s_ord_tkeep  <= cur.keep[beat];
          s_ord_tlast  <= cur.last[beat];
          s_ord_tuser  <= 2'(cur.kind);
          s_ord_tdest  <= 6'(cur.ses);
        end else begin
          s_ord_tvalid <= 1'b0;
          s_ord_tdata  <= 256'($urandom);
        end
      end
    end
  end

  // Decision latency from the last beat
  int lat_min = 1000, lat_max = 0, lat_sum = 0, lat_n = 0;
  int wlat_min = 1000;

  always @(posedge clk) begin
    if (rst_n && ing_thr_start && thr_ing_slot) begin
      if (lat_q.size() == 0) check(0, "decision start with no order");
      else begin
        automatic Msg m = lat_q.pop_front();
        automatic int l = cycle - m.acc_cycle;
        check(ing_thr_user == m.coid[13:0], "decision user");
        m.vrd_cycle = cycle + BK_THR_LATENCY;
        m.start_cycle = cycle;
        lat_min = (l < lat_min) ? l : lat_min;
        lat_max = (l > lat_max) ? l : lat_max;
        lat_sum += l;
        lat_n++;
      end
    end
  end

  // Throttle model with the fixed latency
  int thr_start_q[$];
  bit [13:0] thr_user_q[$];
  bit thr_ok_q[$];
  bit [5:0] thr_ses_q[$];
  int slot_pct = 10;

  always @(posedge clk) begin
    if (!rst_n) begin
      thr_ing_slot  <= 1'b0;
      thr_vrd_valid <= 1'b0;
      thr_start_q.delete();
      thr_user_q.delete();
      thr_ok_q.delete();
      thr_ses_q.delete();
    end else begin
      thr_ing_slot <= !thr_ing_slot && ($urandom_range(99) >= slot_pct);
      if (ing_thr_start && thr_ing_slot) begin
        thr_start_q.push_back(cycle);
        thr_user_q.push_back(ing_thr_user);
      end
      if (ing_thr_chk_valid) begin
        thr_ok_q.push_back(ing_thr_chk_ok);
        thr_ses_q.push_back(ing_thr_chk_session);
      end
      thr_vrd_valid <= 1'b0;
      if (thr_start_q.size() > 0 && thr_start_q[0] + BK_THR_LATENCY == cycle + 1) begin
        automatic bit [13:0] u = thr_user_q.pop_front();
        automatic bit ok = thr_ok_q.pop_front();
        automatic bit [5:0] s = thr_ses_q.pop_front();
        automatic bit uok = !user_bad[u%NUSERS];
        automatic bit vok = !venue_bad[s];
        void'(thr_start_q.pop_front());
        thr_vrd_valid    <= 1'b1;
        thr_vrd_admit    <= ok && uok && vok;
        thr_vrd_user_ok  <= uok;
        thr_vrd_venue_ok <= vok;
        thr_vrd_session  <= s;
        thr_vrd_user     <= u;
      end
    end
  end

  // Staging frames: grant requests at random, take the rows and check them against the message
  int stg_grant_pct = 0;
  int stg_row_pct = 70;
  int n_stg_req = 0, n_stg_spec = 0, n_stg_late = 0, n_stg_grant = 0, n_stg_rows = 0;
  int n_stg_rej = 0;
  Msg stg_msg;
  Msg stg_pend;
  bit stg_pend_spec;
  int stg_row;
  bit stg_open = 0;
  bit stg_sum_seen;
  bit stg_vrd_seen;

  function automatic bit [15:0] msg_sum(Msg m);
    bit [31:0] acc = 0;
    for (int j = 0; j < m.len; j++) acc += (j % 2 == 0) ? {16'd0, m.bytes[j], 8'd0} : {24'd0, m.bytes[j]};
    while (acc[31:16] != 0) acc = {16'd0, acc[15:0]} + {16'd0, acc[31:16]};
    return acc[15:0];
  endfunction

  // Match a request to its message: two cycles after its decision start when speculative,
  // one cycle after its verdict otherwise
  function automatic Msg stg_match(bit spec, int ses, int len);
    foreach (all_msgs[i]) begin
      Msg m = all_msgs[i];
      if (m.ses != ses || m.len != len) continue;
      if (spec && m.thr && m.start_cycle == cycle - 2) return m;
      if (!spec && m.thr && m.vrd_cycle == cycle - 1) return m;
    end
    if (!spec)
      foreach (all_msgs[i]) begin
        Msg m = all_msgs[i];
        if (!m.thr && m.kind == 1 && m.ses == ses && m.len == len && !m.done_bat && !m.done_rej &&
            m.acc_cycle < cycle)
          return m;
      end
    return null;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sch_ing_stg_grant <= 1'b0;
      tx_ing_row_ready <= 1'b0;
      stg_open = 0;
      stg_pend = null;
    end else begin
      sch_ing_stg_grant <= 1'b0;
      tx_ing_row_ready <= ($urandom_range(99) < stg_row_pct);
      if (ing_sch_stg_valid) begin
        automatic Msg m = stg_match(ing_sch_stg_spec, ing_sch_stg_session, ing_sch_stg_len);
        n_stg_req++;
        if (ing_sch_stg_spec) n_stg_spec++;
        else n_stg_late++;
        check(m != null, $sformatf("staging request (spec %0d, session %0d, %0d bytes) matches a message",
                                   ing_sch_stg_spec, ing_sch_stg_session, ing_sch_stg_len));
        check(!stg_open, "one staging frame at a time");
        if (ing_sch_stg_spec) begin
          automatic int ahead = 0;
          check(cfg_ses_spec_en[ing_sch_stg_session], "speculation only where enabled");
          foreach (thr_start_q[k]) if (m != null && thr_start_q[k] < m.start_cycle) ahead++;
          check(ahead == 0, "speculation only with no decision ahead in the throttle");
        end else if (m != null) begin
          check(m.allowed[0], "a late request only for an admitted message");
        end
        if (m != null && !stg_open && $urandom_range(99) < stg_grant_pct) begin
          sch_ing_stg_grant <= 1'b1;
          stg_pend = m;
          stg_pend_spec = ing_sch_stg_spec;
        end
      end
      if (sch_ing_stg_grant) begin
        stg_msg = stg_pend;
        stg_open = 1;
        stg_row = 0;
        stg_sum_seen = 0;
        stg_vrd_seen = 0;
        n_stg_grant++;
      end
      if (ing_tx_sum_valid) begin
        check(stg_open && !stg_sum_seen, "one payload sum per staging frame");
        if (stg_open) check(ing_tx_sum == msg_sum(stg_msg), "payload sum of the staging frame");
        stg_sum_seen = 1;
      end
      if (ing_tx_vrd_valid) begin
        check(stg_open && !stg_vrd_seen, "one verdict per staging frame");
        if (stg_open) begin
          check(ing_tx_vrd_admit ? stg_msg.allowed[0] : (stg_msg.allowed[7:1] != 0),
                "staging frame verdict matches the message's outcome");
          if (!ing_tx_vrd_admit) n_stg_rej++;
        end
        stg_vrd_seen = 1;
      end
      if (ing_tx_row_valid && tx_ing_row_ready) begin
        check(stg_open, "staging rows only for a granted frame");
        if (stg_open) begin
          automatic int bad = 0;
          for (int j = 0; j < 32 && 32 * stg_row + j < stg_msg.len; j++)
            if (ing_tx_row_data[8*j+:8] != stg_msg.bytes[32*stg_row+j]) bad++;
          check(bad == 0, $sformatf("staging row %0d of message %0d", stg_row, stg_msg.id));
          check(ing_tx_row_last == (stg_row == (stg_msg.len + 31) / 32 - 1), "last staging row");
          stg_row++;
          n_stg_rows++;
        end
      end
      if (stg_open && stg_sum_seen && stg_vrd_seen && stg_row == (stg_msg.len + 31) / 32) stg_open = 0;
    end
  end

  // Retransmission buffer model with random ready
  bit [63:0] rtx_mem[8192][4];
  int rtx_ready_pct = 70;
  int vrx_ready_pct = 70;
  bit [63:0] dead_ses = '0;

  always @(posedge clk) begin
    rtx_ing_wr_ready  <= rst_n && ($urandom_range(99) < rtx_ready_pct);
    vrx_ing_rej_ready <= rst_n && ($urandom_range(99) < vrx_ready_pct);
  end

  // Apply a write, in the same block that checks written orders
  task automatic rtx_write();
    if (rst_n && ing_rtx_wr_valid && rtx_ing_wr_ready) begin
      automatic int s = ing_rtx_wr_session;
      automatic int lo = part_base[s] * 128;
      automatic int hi = lo + part_size[s] * 128;
      check(
          ing_rtx_wr_row >= lo && ing_rtx_wr_row < hi && ing_rtx_wr_next_row >= lo &&
            ing_rtx_wr_next_row < hi,
          $sformatf("write row %0d outside partition %0d", ing_rtx_wr_row, s));
      check(!dead_ses[s], $sformatf("write for closed session %0d", s));
      for (int k = 0; k < ing_rtx_wr_words; k++) begin
        automatic int lane = (ing_rtx_wr_lane + k) % 4;
        automatic int row = (lane >= ing_rtx_wr_lane) ? ing_rtx_wr_row : ing_rtx_wr_next_row;
        rtx_mem[row][lane] = ing_rtx_wr_data[64*k+:64];
      end
    end
  endtask

  function automatic bit [7:0] part_byte(int s, int off);
    int o = off % (part_size[s] * 4096);
    int row = part_base[s] * 128 + o / 32;
    return rtx_mem[row][(o%32)/8][8*(o%8)+:8];
  endfunction

  // Outcome of an order of the closing session, from its decision start and the close
  int gen_cycle = -1000;
  int n_gen_window = 0;

  function automatic bit gen_ok(Msg m, int outcome);
    if (!m.gen_test || m.start_cycle == 0) return 1;
    if (gen_cycle >= 0 && gen_cycle <= m.start_cycle + 1) return outcome == 3;
    if (gen_cycle >= 0 && gen_cycle <= m.start_cycle + BK_THR_LATENCY) begin
      if (user_bad[m.user]) n_gen_window++;
      return outcome == 7;
    end
    return user_bad[m.user] ? outcome == 5 : (outcome == 0 || outcome == 7);
  endfunction

  // Written orders and flushes, in arrival order
  always @(posedge clk) begin
    rtx_write();
    if (rst_n && ing_bat_valid && !direct) begin
      automatic bit matched = 0;
      while (exp_bat.size() > 0 && exp_bat[0].done_rej) void'(exp_bat.pop_front());
      while (!matched && exp_bat.size() > 0) begin
        automatic Msg m = exp_bat[0];
        automatic bit ok = (ing_bat_session == m.ses) && (ing_bat_flush == (m.kind == 2));
        if (ok && m.kind != 2) begin
          ok = (ing_bat_len == m.len);
          for (int i = 0; ok && i < m.len; i++)
          ok = (part_byte(m.ses, woff[m.ses] + i) == m.bytes[i]);
        end
        void'(exp_bat.pop_front());
        if (ok) begin
          matched = 1;
          m.done_bat = 1;
          check(gen_ok(m, 0), $sformatf("message %0d of the closing session written", m.id));
          check(ing_bat_arrival_ns == m.arrival, $sformatf("arrival of message %0d", m.id));
          if (m.vrd_cycle != 0) begin
            automatic int l = cycle - m.vrd_cycle;
            wlat_min = (l < wlat_min) ? l : wlat_min;
          end
          if (m.kind != 2) begin
            woff[m.ses] += m.len;
            written[m.ses] += m.len;
            exp_cnt[m.ses][BK_CNT_ADMITTED]++;
          end
        end else if (m.allowed[7:1] == 0) begin
          check(0, $sformatf(
                "written message %0d: session %0d len %0d flush %0d, bytes differ",
                m.id,
                ing_bat_session,
                ing_bat_len,
                ing_bat_flush
                ));
          matched = 1;
        end
      end
      if (!matched) check(0, "written message not expected");
      else n_pass++;
    end
  end

  // Local rejects, in arrival order
  always @(posedge clk) begin
    if (rst_n && ing_vrx_rej_valid && vrx_ing_rej_ready) begin
      automatic bit matched = 0;
      while (exp_rej.size() > 0 && exp_rej[0].done_bat) void'(exp_rej.pop_front());
      while (!matched && exp_rej.size() > 0) begin
        automatic Msg m = exp_rej[0];
        automatic bit [63:0] coid = m.hdr ? m.coid : 64'd0;
        void'(exp_rej.pop_front());
        if (ing_vrx_rej_coid == coid && m.allowed[ing_vrx_rej_reason]) begin
          automatic bit smsg = (m.kind == 1 || m.kind == 2);
          matched = 1;
          m.done_rej = 1;
          check(gen_ok(m, ing_vrx_rej_reason), $sformatf(
                "message %0d of the closing session: reason %0d", m.id, ing_vrx_rej_reason));
          check(
              ing_vrx_rej_session == ((m.has_ses && !(m.kind == 0 && ing_vrx_rej_reason == 2)) ? m.ses : 0),
              $sformatf("reject session of %0d", m.id));
          check(ing_vrx_rej_user == ((smsg || !m.hdr) ? 0 : m.coid[13:0]), "reject user");
          check(ing_vrx_rej_type == (m.hdr ? m.typ : 0), "reject type");
          check(ing_vrx_rej_session_msg == smsg, "reject routing");
          seen_reason[ing_vrx_rej_reason]++;
          if (ing_vrx_rej_reason <= 3) exp_err[ing_vrx_rej_reason]++;
          else exp_cnt[m.ses][ing_vrx_rej_reason+3]++;
        end else if (!m.allowed[0]) begin
          check(0, $sformatf(
                "reject of message %0d: got coid %h reason %0d, allowed %b",
                m.id,
                ing_vrx_rej_coid,
                ing_vrx_rej_reason,
                m.allowed
                ));
          matched = 1;
        end
      end
      if (!matched) check(0, "reject not expected");
    end
  end

  // Counters and errors seen
  always @(posedge clk) begin
    if (rst_n) begin
      if (ing_cnt_valid) got_cnt[ing_cnt_session][ing_cnt_id] += ing_cnt_amount;
      if (ing_err_in_malformed) begin
        got_err[1]++;
      end
      if (ing_err_in_user_disabled) got_err[2]++;
      if (ing_err_in_session_down) got_err[3]++;
    end
  end

  // Batch model, acting on the event in its own cycle as the unit does
  typedef struct {
    bit open;
    int bytes;
    int orders;
    longint dl;
    bit [31:0] endq;
    bit [31:0] closed;
  } batch_t;
  batch_t bm[64];
  bit [31:0] bm_hist[4][64];
  bit [31:0] ann[64];
  bit e_valid, e_flush;
  int e_ses, e_len;
  longint e_arr;
  int n_closes = 0, n_tmr_mss = 0, n_splits = 0, n_limit = 0, n_flush_close = 0, n_timer = 0;

  // Early start model: the first close of a requested batch is its latch
  bit erl_on_m = 0;
  bit erl_live_m = 0;
  int erl_ses_m = -1;
  bit exp_lat = 0;
  int exp_lat_len = 0;
  int exp_lat_ses = 0;
  int n_latch = 0, n_latch_early = 0, n_erl_req = 0;
  int last_lat_cycle = -1, last_lat_len = -1;
  int last_req_cycle = -1;
  longint prev_time = 0;

  function automatic void bm_close(int s, bit [31:0] bound);
    if (erl_live_m && s == erl_ses_m && !exp_lat) begin
      exp_lat = 1;
      exp_lat_len = int'(bound - bm[s].closed);
      exp_lat_ses = s;
    end
    bm[s].open   = 0;
    bm[s].closed = bound;
    n_closes++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 64; s++) begin
        bm[s].open   = 0;
        bm[s].endq   = 0;
        bm[s].closed = 0;
      end
      e_valid = 0;
    end else begin
      automatic int diff = 0;
      automatic
      bit [63:0]
      cmdf = (csr_cmd_valid && csr_cmd_code == BK_CMD_FLUSH) ? (64'd1 << csr_cmd_session) : 0;
      // Latches one cycle after the model's close, requests within 4 ns of the deadline
      check(bat_sch_lat_valid == exp_lat, $sformatf("latch expected %0d, seen %0d", exp_lat,
                                                    bat_sch_lat_valid));
      if (bat_sch_lat_valid && exp_lat) begin
        check(bat_sch_lat_len == 14'(exp_lat_len) && bat_sch_lat_session == 6'(exp_lat_ses),
              $sformatf("latch of session %0d: %0d bytes, model %0d", bat_sch_lat_session,
                        bat_sch_lat_len, exp_lat_len));
        n_latch++;
        last_lat_cycle = cycle;
        last_lat_len = int'(bat_sch_lat_len);
      end
      if (bat_sch_erl_valid) begin
        automatic longint ahead = bm[bat_sch_erl_session].dl - prev_time;
        check(bm[bat_sch_erl_session].open && ahead > 0 && ahead <= BK_BAT_EARLY_NS,
              $sformatf("early request %0d ns before the deadline", ahead));
        n_erl_req++;
        last_req_cycle = cycle;
        erl_ses_m = bat_sch_erl_session;
      end
      exp_lat = 0;
      erl_live_m = bat_sch_erl_valid || (sch_bat_erl_grant && !bat_sch_lat_valid) || erl_on_m;
      prev_time = longint'(time_clock_ns);
      // Every batch opens and closes in the model's cycle
      for (int s = 0; s < 64; s++)
      if (bm[s].open != u_bat.bat_open_q[s] || bm[s].closed != u_bat.bat_closed_q[s] ||
            (bm[s].open && (bm[s].bytes != int'(u_bat.bat_bytes_q[s]) ||
                            bm[s].orders != int'(u_bat.bat_orders_q[s]))))
        diff = s + 1;
      check(diff == 0, $sformatf("batch state of session %0d", diff - 1));
      e_valid = b_valid;
      e_flush = b_flush;
      e_ses   = b_session;
      e_len   = b_len;
      e_arr   = b_arrival;
      for (int s = 0; s < 64; s++) begin
        automatic bit due = bm[s].open && longint'(time_clock_ns) >= bm[s].dl;
        if (e_valid && e_ses == s) begin
          if (e_flush) begin
            if (bm[s].open) begin
              bm_close(s, bm[s].endq);
              n_flush_close++;
            end
          end else begin
            if (bm[s].open && bm[s].bytes + e_len > mss[s]) begin
              if (due) n_tmr_mss++;
              bm_close(s, bm[s].endq);
            end
            if (!bm[s].open) begin
              bm[s].open = 1;
              bm[s].bytes = 0;
              bm[s].orders = 0;
              bm[s].dl = e_arr + cutoff[s];
            end
            bm[s].endq += e_len;
            bm[s].bytes += e_len;
            bm[s].orders++;
            while (bm[s].open && bm[s].bytes >= mss[s]) begin
              automatic bit [31:0] b = bm[s].endq - (bm[s].bytes - mss[s]);
              bm[s].bytes -= mss[s];
              if (bm[s].bytes > 0) n_splits++;
              bm_close(s, b);
              if (bm[s].bytes > 0) begin
                bm[s].open   = 1;
                bm[s].orders = 1;
              end
            end
            if (bm[s].open && olimit[s] != 0 && bm[s].orders == olimit[s]) begin
              n_limit++;
              bm_close(s, bm[s].endq);
            end
            if (bm[s].open && longint'(time_clock_ns) >= bm[s].dl) begin
              n_timer++;
              bm_close(s, bm[s].endq);
            end
            if (bm[s].open && cmdf[s]) bm_close(s, bm[s].endq);
          end
        end else if (due) begin
          n_timer++;
          bm_close(s, bm[s].endq);
        end else if (bm[s].open && cmdf[s]) begin
          n_flush_close++;
          bm_close(s, bm[s].endq);
        end
      end
      if (con_clear_valid) bm[con_clear_session].open = 0;
      if (con_init_valid) begin
        bm[con_init_session].open = 0;
        bm[con_init_session].endq = con_init_iss1;
        bm[con_init_session].closed = con_init_iss1;
        ann[con_init_session] = con_init_iss1;
      end
      if ((con_clear_valid && con_clear_session == erl_ses_m) ||
          (con_init_valid && con_init_session == erl_ses_m)) begin
        exp_lat = 0;
        erl_live_m = 0;
      end
      erl_on_m = erl_live_m && !bat_sch_erl_valid && !exp_lat;
      for (int s = 0; s < 64; s++) bm_hist[cycle%4][s] = bm[s].closed;
    end
  end

  // Closed boundaries as announced, compared with the model two cycles back
  always @(posedge clk) begin
    if (rst_n && bat_sch_valid) begin
      check(bat_sch_closed_seq == bm_hist[(cycle+2)%4][bat_sch_session], $sformatf(
            "closed boundary of session %0d: %h, model %h",
            bat_sch_session,
            bat_sch_closed_seq,
            bm_hist[(cycle+2)%4][bat_sch_session]
            ));
      ann[bat_sch_session] = bat_sch_closed_seq;
    end
  end

  // Testbench drivers for the side ports
  task automatic clk_n(int n);
    repeat (n) @(posedge clk);
  endtask

  // Side-port stimulus changes at the falling edge
  task automatic ut_access(bit we, int idx, bit [10:0] wdata, output bit [10:0] rdata);
    @(negedge clk);
    csr_ut_req   = 1'b1;
    csr_ut_we    = we;
    csr_ut_index = 14'(idx);
    csr_ut_wdata = wdata;
    do @(negedge clk); while (!ing_ut_ack);
    rdata = ing_ut_rdata;
    csr_ut_req = 1'b0;
    if (we && idx < NUSERS) ut_model[idx] = wdata;
  endtask

  task automatic con_init(int s, bit [31:0] seq);
    @(negedge clk);
    con_init_valid   = 1'b1;
    con_init_session = 6'(s);
    con_init_iss1    = seq;
    iss1[s] = seq;
    held[s] = 0;
    woff[s] = 0;
    @(negedge clk);
    con_init_valid = 1'b0;
  endtask

  task automatic free_all(int s);
    @(negedge clk);
    rtx_ing_free_valid   = 1'b1;
    rtx_ing_free_session = 6'(s);
    rtx_ing_free_seq     = iss1[s] + 32'(written[s]);
    held[s]              = 0;
    @(negedge clk);
    rtx_ing_free_valid = 1'b0;
  endtask

  task automatic flush_cmd(int s);
    @(negedge clk);
    csr_cmd_valid   = 1'b1;
    csr_cmd_session = 6'(s);
    csr_cmd_code    = BK_CMD_FLUSH;
    @(negedge clk);
    csr_cmd_valid = 1'b0;
  endtask

  task automatic bat_event(int s, bit flush, int len, longint arrival);
    @(negedge clk);
    d_valid   = 1'b1;
    d_flush   = flush;
    d_session = 6'(s);
    d_len     = 9'(len);
    d_arrival = arrival;
    @(negedge clk);
    d_valid = 1'b0;
  endtask

  // Cycles from now until the first one whose clock is at or past a deadline
  function automatic int cycles_to(longint dl);
    automatic bit [95:0] t = {time_clock_ns, time_frac};
    automatic int j = 0;
    while (longint'(t[95:32]) < dl) begin
      t = t + {32'd0, 32'd1, BK_TIME_INC_FRAC_RST};
      j++;
    end
    return j;
  endfunction

  // The deadline cycle D of a batch, taken while the deadline is ahead
  task automatic deadline_cycle(longint dl, output int d);
    @(negedge clk);
    d = cycle + cycles_to(dl);
  endtask

  // Write an order in the cycle k after the deadline cycle D of a batch
  // Drive the event in the cycle after the write, where bk_ing's registered event lands.
  task automatic event_at(int s, int len, int d, int k);
    automatic longint arr;
    @(negedge clk);
    while (cycle < d + k) @(negedge clk);
    arr = longint'(time_clock_ns);
    @(negedge clk);
    d_valid   = 1'b1;
    d_flush   = 1'b0;
    d_session = 6'(s);
    d_len     = 9'(len);
    d_arrival = arr;
    @(negedge clk);
    d_valid = 1'b0;
  endtask

  // Wait for the next latch and return its cycle relative to D and its length
  task automatic wait_latch(int d, output int rel, output int len);
    automatic int n = 0;
    @(negedge clk);
    while (!(bat_sch_lat_valid) && n < 2000) begin
      @(negedge clk);
      n++;
    end
    rel = cycle - d;
    len = bat_sch_lat_valid ? int'(bat_sch_lat_len) : -1;
  endtask

  // Wait until every message sent has its outcome
  task automatic drain(int limit, string what);
    int t = 0;
    while (t < limit) begin
      @(posedge clk);
      t++;
      while (exp_bat.size() > 0 && exp_bat[0].done_rej) void'(exp_bat.pop_front());
      while (exp_rej.size() > 0 && exp_rej[0].done_bat) void'(exp_rej.pop_front());
      // Wait also for the staging buffer to empty, as a reject leaves before its last row
      if (send_q.size() == 0 && cur == null && exp_bat.size() == 0 && exp_rej.size() == 0 &&
          ing_con_idle == '1 && u_ing.ing_rp == u_ing.ing_wp_q && !u_ing.u_drain.ing_v_p3)
        break;
    end
    check(t < limit, {"drain after ", what});
    clk_n(4);
  endtask

  // Check each message got exactly one outcome and the counters agree
  task automatic settle(string what);
    int bad = 0;
    foreach (all_msgs[i]) begin
      Msg m = all_msgs[i];
      if ((m.done_bat + m.done_rej) != 1) begin
        bad++;
        if (bad < 12)
          $display(
              "  message %0d: written %0d rejected %0d, kind %0d len %0d type %0d malformation %0d beats %0d",
              m.id,
              m.done_bat,
              m.done_rej,
              m.kind,
              m.len,
              m.typ,
              m.corrupt,
              m.data.size()
          );
      end
    end
    check(bad == 0, {"one outcome per message in ", what});
    all_msgs.delete();
    for (int s = 0; s < 64; s++)
      for (int k = 6; k <= 10; k++)
        check(exp_cnt[s][k] == got_cnt[s][k], $sformatf(
              "counter %0d of session %0d: %0d, expected %0d", k, s, got_cnt[s][k], exp_cnt[s][k]));
    for (int r = 1; r <= 3; r++)
      check(exp_err[r] == got_err[r], $sformatf(
            "error %0d: %0d, expected %0d", r, got_err[r], exp_err[r]));
    // Give pending close notices time to go out
    for (int k = 0; k < 100; k++) begin
      automatic bit same = 1;
      for (int s = 0; s < 64; s++) same &= (ann[s] == bm[s].closed);
      if (same) break;
      @(posedge clk);
    end
    for (int s = 0; s < 64; s++) begin
      check(ann[s] == bm[s].closed, $sformatf("last announced boundary of session %0d", s));
    end
    $display("[%0d] %s settled: %0d passed, %0d failed so far", cycle, what, n_pass, n_fail);
  endtask

  // Pick a user of a session whose profile has a type of the given length
  function automatic bit find_user(int s, int words, output int user, output int typ);
    for (int k = 0; k < 200; k++) begin
      int u = $urandom_range(NUSERS - 1);
      if (ut_model[u][5:0] != s || !ut_model[u][10] || user_bad[u]) continue;
      for (int t = 0; t < 16; t++)
      if (prof_units[ut_model[u][9:6]][t] == words) begin
        user = u;
        typ  = t;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int ses_type(int s, int words);
    for (int t = 0; t < 16; t++) if (prof_units[s%16][t] == words) return t;
    return -1;
  endfunction

  // A well-formed order or session message of a random allowed length
  task automatic send_good(int s, bit sesmsg);
    int u, t, words;
    for (int k = 0; k < 50; k++) begin
      words = $urandom_range(32, 4);
      if (sesmsg) begin
        t = ses_type(s, words);
        if (t >= 0) begin
          send(make_msg(1, 0, s, t, words * 8, 0));
          return;
        end
      end else if (find_user(s, words, u, t)) begin
        send(make_msg(0, u, s, t, words * 8, 0));
        return;
      end
    end
  endtask

  // Random mix of kinds, sessions and malformations
  task automatic send_random();
    int r = $urandom_range(99);
    int s = $urandom_range(NSES - 1);
    if (r < 60) begin
      int u = $urandom_range(NUSERS - 1);
      int t = $urandom_range(15);
      int words = prof_units[ut_model[u][9:6]][t];
      if (words < 4 || words > 32) words = 8;
      send(make_msg(0, u, 0, t, words * 8, 0));
    end else if (r < 75) send_good(s, 1);
    else if (r < 80) send(make_msg(2, 0, s, 0, 32, 0));
    else if (r < 97) begin
      int c = $urandom_range(7, 1);
      int u = $urandom_range(NUSERS - 1);
      int t = $urandom_range(15);
      int words = (c == 2) ? $urandom_range(32, 8) : $urandom_range(32, 4);
      if (c == 6) send(make_msg(3, u, s, t, words * 8, 0));
      else if (c == 4) send(make_msg(0, u, 0, t, (words == 32 ? 31 : words + 1) * 8, 0));
      else send(make_msg($urandom_range(1) ? 0 : 1, u, s, t, words * 8, c));
    end else if (r < 99) begin
      int u = $urandom_range(NUSERS - 1);
      send(make_msg(0, u, 0, 16 + $urandom_range(15), 64, 0));
    end else send(make_msg(2, 0, s, 0, 64, 2 + $urandom_range(1)));
  endtask

  // Reset with traffic in flight, then forget everything in flight
  task automatic reset_now();
    @(negedge clk);
    rst_n = 1'b0;
    clk_n(3);
    send_q.delete();
    exp_bat.delete();
    exp_rej.delete();
    all_msgs.delete();
    lat_q.delete();
    for (int s = 0; s < 64; s++) begin
      exp_cnt[s] = '{default: 0};
      got_cnt[s] = '{default: 0};
    end
    exp_err = '{default: 0};
    got_err = '{default: 0};
    @(negedge clk);
    rst_n = 1'b1;
    clk_n(3);
    for (int s = 0; s < 64; s++) con_init(s, iss1[s] + 32'h1000_0000);
  endtask

  initial begin
    bit [10:0] rd;
    int u, t;
    s_ord_tvalid = 0;
    csr_ut_req = 0;
    csr_ut_we = 0;
    csr_ut_index = 0;
    csr_ut_wdata = 0;
    rtx_ing_free_valid = 0;
    rtx_ing_free_session = 0;
    rtx_ing_free_seq = 0;
    con_init_valid = 0;
    con_init_session = 0;
    con_init_iss1 = 0;
    con_clear_valid = 0;
    con_clear_session = 0;
    csr_cmd_valid = 0;
    csr_cmd_session = 0;
    csr_cmd_code = 0;
    d_valid = 0;
    d_flush = 0;
    d_session = 0;
    d_len = 0;
    d_arrival = 0;
    thr_vrd_admit = 0;
    thr_vrd_user_ok = 0;
    thr_vrd_venue_ok = 0;
    thr_vrd_session = 0;
    thr_vrd_user = 0;
    cfg_ses_spec_en = '0;

    // Profiles cover every length from 32 to 256, odd profiles forbid type 15
    for (int p = 0; p < 16; p++)
    for (int t = 0; t < 32; t++)
    prof_units[p][t] = (t >= 16 || (t == 15 && p % 2 == 1)) ? 0 : 4 + (p * 16 + t) % 29;
    for (int s = 0; s < 64; s++) begin
      part_base[s] = (s < NSES) ? s * 8 : 0;
      part_size[s] = (s < NSES) ? 8 : 1;
      qlimit[s] = 0;
      cutoff[s] = 0;
      olimit[s] = 0;
      mss[s] = 1460;
      iss1[s] = $urandom;
    end
    part_base[5] = 40;
    part_size[5] = 1;
    iss1[1] = 32'hFFFF_FF00;
    cutoff[1] = 500;
    cutoff[2] = 2000;
    cutoff[3] = 100;
    cutoff[5] = 300;
    cutoff[6] = 1000;
    olimit[1] = 3;
    mss[2] = 9000;
    mss[3] = 200;
    mss[5] = 88;
    mss[6] = 536;
    apply_cfg();
    con_ing_accept = '1;
    con_ing_accept[7] = 1'b0;
    con_gen = '0;

    clk_n(5);
    @(negedge clk);
    rst_n = 1'b1;
    clk_n(5);
    $display("[%0d] reset released, loading the user table", cycle);
    for (int s = 0; s < 64; s++) con_init(s, iss1[s]);
    for (int i = 0; i < NUSERS; i++) begin
      automatic bit [10:0] e = {1'(i % 61 != 5), 4'((i / 8) % 16), 6'(i % 8)};
      user_bad[i] = (i % 37 == 3) && (i % 8 != 5);
      ut_access(1, i, e, rd);
      if (i % 128 == 0) $display("[%0d] user %0d written", cycle, i);
    end
    for (int i = 0; i < NUSERS; i += 37) begin
      ut_access(0, i, 0, rd);
      check(rd == ut_model[i], $sformatf("user table read of %0d", i));
    end

    // Every length, one order each on sessions 0 to 6
    $display("[%0d] every length from 32 to 256", cycle);
    for (int words = 4; words <= 32; words++)
    for (int s = 0; s < 7; s++)
    if (find_user(s, words, u, t)) send(make_msg(0, u, s, t, words * 8, 0));
    for (int words = 4; words <= 32; words++) begin
      t = ses_type(3, words);
      if (t >= 0) send(make_msg(1, 0, 3, t, words * 8, 0));
    end
    drain(20000, "every length");
    for (int s = 0; s < NSES; s++) free_all(s);
    settle("every length");

    // Random mix with backpressure, table writes and rate rejects
    $display("[%0d] random mix", cycle);
    venue_bad[6] = 1'b1;
    for (int i = 0; i < 1500; i++) begin
      send_random();
      if (i % 100 == 50) begin
        ut_access(1, 1000 + i, 11'($urandom), rd);
        ut_access(0, 1000 + i, 0, rd);
      end
      if (i % 300 == 299) begin
        drain(20000, "random block");
        for (int s = 0; s < NSES; s++) free_all(s);
      end
    end
    drain(20000, "random mix");
    for (int s = 0; s < NSES; s++) free_all(s);
    venue_bad[6] = 1'b0;
    settle("random mix");

    // A user table write meets the user's orders
    $display("[%0d] table write during traffic", cycle);
    begin
      automatic int w = 17;
      automatic bit [10:0] old_e = ut_model[w];
      automatic bit [10:0] new_e = {1'b0, old_e[9:0]};
      Msg pre[$];
      for (int i = 0; i < 6; i++) begin
        automatic int words = prof_units[old_e[9:6]][2];
        automatic Msg m = make_msg(0, w, 0, 2, words * 8, 0);
        m.allowed = 8'b0000_0101;
        send(m);
        pre.push_back(m);
        if (i == 3) begin
          fork
            begin
              bit [10:0] ignored;
              ut_access(1, w, new_e, ignored);
            end
          join_none
        end
      end
      drain(5000, "table write");
      ut_access(1, w, old_e, rd);
      for (int s = 0; s < NSES; s++) free_all(s);
    end
    settle("table write");

    // Queue full on session 3 while the others flow
    $display("[%0d] queue full on one session", cycle);
    qlimit[3] = 1024;
    @(negedge clk);
    apply_cfg();
    for (int i = 0; i < 24; i++) begin
      if (find_user(3, 16, u, t)) send(make_msg(0, u, 3, t, 128, 0));
      send_good(i % 3, 0);
    end
    drain(20000, "queue full");
    check(seen_reason[4] >= 10, "queue full rejects seen");
    free_all(3);
    for (int i = 0; i < 6; i++) if (find_user(3, 16, u, t)) send(make_msg(0, u, 3, t, 128, 0));
    drain(20000, "queue refill");
    free_all(3);
    gap_pct = 0;
    if (find_user(3, 4, u, t)) for (int i = 0; i < 40; i++) send(make_msg(0, u, 3, t, 32, 0));
    drain(20000, "queue burst");
    gap_pct   = 20;
    qlimit[3] = 0;
    @(negedge clk);
    apply_cfg();
    for (int s = 0; s < NSES; s++) free_all(s);
    settle("queue full");

    // Write port stalled: staging fills, a cutoff-0 session keeps its order
    $display("[%0d] write port stalled with a cutoff-0 session", cycle);
    rtx_ready_pct = 0;
    gap_pct = 0;
    begin
      automatic int stalled = 0;
      sent = 0;
      fork
        begin
          for (int i = 0; i < 140; i++) begin
            if (i % 10 == 0) send_good(4, 0);
            else send_good(i % 4, 1);
          end
          sent = 1;
        end
      join_none
      for (int i = 0; i < 300; i++) begin
        @(posedge clk);
        if (!s_ord_tready && s_ord_tvalid) stalled++;
      end
      check(stalled > 100, $sformatf("ingress held by a full staging buffer (%0d cycles)", stalled
            ));
      rtx_ready_pct = 50;
      while (!sent) @(posedge clk);
    end
    rtx_ready_pct = 50;
    gap_pct = 20;
    drain(40000, "stalled write port");
    for (int s = 0; s < NSES; s++) free_all(s);
    settle("stalled write port");

    // Session 2 closes with orders in the throttle and the staging buffer
    $display("[%0d] generation change with orders in flight", cycle);
    rtx_ready_pct = 30;
    begin
      int bad2;
      bad2 = 0;
      for (int i = 0; i < NUSERS; i++)
      if (user_bad[i] && ut_model[i][10] && ut_model[i][5:0] == 2 &&
            prof_units[ut_model[i][9:6]][0] >= 4)
        bad2 = i;
      check(bad2 != 0, "a rate-limited user on session 2");
      // Stall the writes so admitted orders wait in staging, then close while
      // a rate-limited order is in the throttle
      rtx_ready_pct = 5;
      for (int i = 0; i < 30; i++) begin
        automatic Msg m;
        if (i >= 6 && i <= 16) begin
          u = bad2;
          t = 0;
        end else void'(find_user(2, $urandom_range(12, 4), u, t));
        m = make_msg(0, u, 2, t, prof_units[ut_model[u][9:6]][t] * 8, 0);
        m.allowed = 8'b1010_1001;
        m.gen_test = 1;
        send(m);
        if (i == 9) begin
          automatic int waited = 0;
          while (m.start_cycle == 0 && waited < 2000) begin
            @(posedge clk);
            waited++;
          end
          clk_n(4);
          @(negedge clk);
          gen_cycle = cycle;
          con_gen[2] = !con_gen[2];
          con_ing_accept[2] = 1'b0;
          rtx_ready_pct = 30;
          fork
            begin
              clk_n(200);
              dead_ses[2] = 1'b1;
            end
          join_none
        end
        send_good(1, 0);
      end
      drain(20000, "generation change");
      check(ing_con_idle[2], "session 2 idle after the close");
      check(seen_reason[7] > 0, "session closed rejects seen");
      check(n_gen_window > 0, $sformatf(
            "rate-limited orders in the throttle at the close (%0d)", n_gen_window));
      @(negedge clk);
      con_clear_valid   = 1'b1;
      con_clear_session = 6'd2;
      @(negedge clk);
      con_clear_valid = 1'b0;
      dead_ses[2] = 1'b0;
      con_init(2, iss1[2] + 32'h0100_0000);
      written[2] = 0;
      con_ing_accept[2] = 1'b1;
      for (int i = 0; i < 20; i++) send_good(2, i % 2);
      drain(20000, "after reopen");
    end
    rtx_ready_pct = 70;
    for (int s = 0; s < NSES; s++) free_all(s);
    settle("generation change");

    // Batch closes driven directly: timer, MSS, split, limit, flushes
    $display("[%0d] batch close causes", cycle);
    direct = 1'b1;
    begin
      automatic int tm0 = n_tmr_mss;
      // Timer and MSS in one cycle on session 3 (MSS 200, cutoff 100 ns)
      for (int k = 0; k < 12; k++) begin
        automatic longint arr = longint'(time_clock_ns);
        automatic longint dl = arr + cutoff[3];
        bat_event(3, 0, 120, arr);
        // Drive the event a cycle after its write cycle, as bk_ing registers it
        while (longint'(time_clock_ns) + 1 + (k % 4) - 1 < dl) @(negedge clk);
        @(negedge clk);
        d_valid   = 1'b1;
        d_flush   = 1'b0;
        d_session = 6'd3;
        d_len     = 9'd120;
        d_arrival = time_clock_ns;
        @(negedge clk);
        d_valid = 1'b0;
        clk_n(80);
      end
      check(n_tmr_mss > tm0, $sformatf("timer and MSS in one cycle (%0d)", n_tmr_mss - tm0));
      // Split on session 5 (MSS 88), limit on session 1, flushes on session 2
      for (int k = 0; k < 20; k++) begin
        bat_event(k % 2 ? 5 : 1, 0, 8 * $urandom_range(32, 4), time_clock_ns);
        bat_event(2, 0, 64, time_clock_ns);
        bat_event(2, k % 3 == 0, 64, time_clock_ns);
        if (k % 4 == 1) flush_cmd(2);
        if (k % 5 == 2) flush_cmd(5);
        clk_n($urandom_range(30));
      end
      // Several sessions reach their deadlines together
      for (int s = 8; s < 16; s++) begin
        cutoff[s] = 700;
        mss[s] = 1460;
      end
      @(negedge clk);
      apply_cfg();
      @(negedge clk);
      for (int s = 8; s < 16; s++) begin
        d_valid   = 1'b1;
        d_flush   = 1'b0;
        d_session = 6'(s);
        d_len     = 9'd64;
        d_arrival = 64'd1000 * (time_clock_ns / 1000);
        @(negedge clk);
      end
      d_valid = 1'b0;
      clk_n(1500);
      check(n_splits > 0 && n_limit > 0 && n_flush_close > 0 && n_timer > 0, $sformatf(
            "close causes: timer %0d split %0d limit %0d flush %0d",
            n_timer,
            n_splits,
            n_limit,
            n_flush_close
            ));
    end
    direct = 1'b0;
    settle("batch close causes");

    // Early start and latch, driven directly
    $display("[%0d] early header emission", cycle);
    direct = 1'b1;
    erl_grant_pct = 100;
    for (int s = 16; s < 24; s++) begin
      cutoff[s] = 300;
      mss[s] = 1460;
      olimit[s] = 0;
    end
    mss[17] = 200;
    mss[18] = 128;
    olimit[19] = 3;
    @(negedge clk);
    apply_cfg();
    for (int s = 16; s < 24; s++) con_init(s, 32'h4000_0000 * (s % 4) + 32'(s));
    begin
      automatic int rel, len, req0, lat0, tm0, d;
      automatic longint arr, dl;
      // An order written at D-2, D-1, D and D+1: in the batch before D, in the next one after
      for (int k = -2; k <= 1; k++) begin
        arr = longint'(time_clock_ns);
        dl = arr + cutoff[16];
        req0 = n_erl_req;
        bat_event(16, 0, 64, arr);
        deadline_cycle(dl, d);
        fork
          event_at(16, 32, d, k);
          wait_latch(d, rel, len);
        join
        $display("early: order written at D%0s%0d, latch at D+%0d with %0d bytes", k < 0 ? "" : "+", k,
                 rel, len);
        check(n_erl_req == req0 + 1 && last_req_cycle - d >= -3 && last_req_cycle - d <= -2,
              $sformatf("one early request for the batch, at D%0d", last_req_cycle - d));
        check(rel == 1 && len == (k < 0 ? 96 : 64), $sformatf(
              "order at D%0d: latch at D+1 with %0d bytes (D+%0d, %0d)", k, k < 0 ? 96 : 64, rel, len));
        clk_n(400);
      end

      // Timer and MSS in one cycle make one latch, and the order opens the next batch
      tm0 = n_tmr_mss;
      arr = longint'(time_clock_ns);
      dl = arr + cutoff[17];
      lat0 = n_latch;
      bat_event(17, 0, 120, arr);
      deadline_cycle(dl, d);
      fork
        event_at(17, 120, d, -1);
        wait_latch(d, rel, len);
      join
      check(rel == 1 && len == 120 && n_tmr_mss == tm0 + 1,
            $sformatf("timer and MSS in one cycle: one latch at D+1 of 120 bytes (D+%0d, %0d)", rel, len));
      clk_n(400);
      check(n_latch == lat0 + 2 && last_lat_len == 120,
            "the order past the MSS is latched with the next batch at its own deadline");

      // The MSS and the order limit close the batch before its deadline
      arr = longint'(time_clock_ns);
      dl = arr + cutoff[18];
      bat_event(18, 0, 64, arr);
      deadline_cycle(dl, d);
      fork
        event_at(18, 64, d, -2);
        wait_latch(d, rel, len);
      join
      check(rel == 0 && len == 128, $sformatf("MSS close at D-1 latched at D (D+%0d, %0d)", rel, len));
      clk_n(400);
      arr = longint'(time_clock_ns);
      dl = arr + cutoff[19];
      bat_event(19, 0, 32, arr);
      bat_event(19, 0, 32, arr);
      deadline_cycle(dl, d);
      fork
        event_at(19, 32, d, -3);
        wait_latch(d, rel, len);
      join
      check(rel == -1 && len == 96, $sformatf("order limit at D-2 latched at D-1 (D+%0d, %0d)", rel, len));
      clk_n(400);

      // A flush command at every cycle from D-4 to D+1 merges into the latch
      for (int k = -4; k <= 1; k++) begin
        automatic int target;
        arr = longint'(time_clock_ns);
        dl = arr + cutoff[20];
        req0 = n_erl_req;
        lat0 = n_latch;
        bat_event(20, 0, 64, arr);
        deadline_cycle(dl, d);
        fork
          begin
            @(negedge clk);
            target = d + k;
            while (cycle < target) @(negedge clk);
            csr_cmd_valid   = 1'b1;
            csr_cmd_session = 6'd20;
            csr_cmd_code    = BK_CMD_FLUSH;
            @(negedge clk);
            csr_cmd_valid = 1'b0;
          end
          wait_latch(d, rel, len);
        join
        // Before the request the flush is a normal close, and in the request cycle it may be either
        if (k == -4) check(len == -1, $sformatf("flush at D-4 comes before the request (D+%0d, %0d)", rel, len));
        else if (k == -3) check(len == -1 || (rel == -2 && len == 64), $sformatf(
              "flush at D-3: no latch or a latch at D-2 (D+%0d, %0d)", rel, len));
        else check(rel == (k < 0 ? k + 1 : 1) && len == 64, $sformatf(
              "flush at D%0d: latch at D+%0d of 64 bytes (D+%0d, %0d)", k, k < 0 ? k + 1 : 1, rel, len));
        clk_n(400);
        check(n_latch <= lat0 + 1, "at most one latch for the flushed batch");
      end

      // A flush message just after the request
      arr = longint'(time_clock_ns);
      dl = arr + cutoff[21];
      bat_event(21, 0, 64, arr);
      deadline_cycle(dl, d);
      fork
        begin
          @(negedge clk);
          while (!bat_sch_erl_valid) @(negedge clk);
          d_valid   = 1'b1;
          d_flush   = 1'b1;
          d_session = 6'd21;
          d_len     = 9'd0;
          @(negedge clk);
          d_valid = 1'b0;
        end
        wait_latch(d, rel, len);
      join
      check(len == 64 && rel < 1, $sformatf("flush message latches the batch early (D+%0d, %0d)", rel,
                                            len));
      clk_n(400);

      // A deadline that passed before the first order was written: no request
      cutoff[22] = 1;
      @(negedge clk);
      apply_cfg();
      req0 = n_erl_req;
      for (int k = 0; k < 8; k++) begin
        bat_event(22, 0, 64, longint'(time_clock_ns) - 2 * k);
        clk_n(20);
      end
      check(n_erl_req == req0, "no early request with a cutoff of 1 ns");

      // Requests that are never granted leave the normal close
      erl_grant_pct = 0;
      lat0 = n_latch;
      arr = longint'(time_clock_ns);
      bat_event(23, 0, 64, arr);
      clk_n(400);
      check(n_latch == lat0, "no latch without a grant");
      $display("early: %0d requests, %0d latches", n_erl_req, n_latch);
      check(n_latch >= 13, "early latches seen");
    end
    direct = 1'b0;
    settle("early header emission");

    // Staging frames with and without speculation, granted at random
    $display("[%0d] staging frames", cycle);
    stg_grant_pct = 60;
    cfg_ses_spec_en = 64'h0000_0000_0000_00F5;
    venue_bad[6] = 1'b1;
    for (int i = 0; i < 400; i++) begin
      send_random();
      if ($urandom_range(1) == 0) clk_n($urandom_range(24, 10));
      if (i % 100 == 99) begin
        drain(20000, "staging block");
        for (int s = 0; s < NSES; s++) free_all(s);
      end
    end
    drain(20000, "staging frames");
    for (int s = 0; s < NSES; s++) free_all(s);
    venue_bad[6] = 1'b0;
    settle("staging frames");
    $display("staging requests %0d (speculative %0d, after the verdict %0d), granted %0d, rows %0d, rejected %0d",
             n_stg_req, n_stg_spec, n_stg_late, n_stg_grant, n_stg_rows, n_stg_rej);
    check(n_stg_spec > 10 && n_stg_late > 10 && n_stg_grant > 10 && n_stg_rej > 0,
          "staging frames of both kinds granted, and some rejected");
    check(!stg_open, "every granted staging frame completed");
    stg_grant_pct = 0;
    cfg_ses_spec_en = '0;

    // Reset in mid-traffic, then traffic again
    $display("[%0d] reset in mid-traffic", cycle);
    for (int i = 0; i < 60; i++) send_random();
    clk_n(7);
    reset_now();
    for (int s = 0; s < NSES; s++) written[s] = 0;
    for (int i = 0; i < 300; i++) send_random();
    drain(20000, "after reset");
    settle("after reset");

    $display(
        "decision start after the last beat: min %0d, max %0d, mean %0.2f cycles over %0d orders",
        lat_min, lat_max, real'(lat_sum) / (lat_n > 0 ? lat_n : 1), lat_n);
    check(lat_min == 2, "two cycles from the last beat at the port to the decision start");
    $display("written order seen by the batch unit %0d cycles after its verdict at best", wlat_min);
    check(wlat_min <= 4, "written within four cycles of the verdict");
    $display("batch closes %0d: timer %0d, timer with MSS %0d, split %0d, limit %0d, flush %0d",
             n_closes, n_timer, n_tmr_mss, n_splits, n_limit, n_flush_close);
    if (n_fail != 0) begin
      $display("ingbat: %0d passed, %0d failed", n_pass, n_fail);
      $fatal(1, "ingbat: checks failed");
    end
    $finish;
  end

  // The summary comes last, after the simulator's own finish notice
  final if (n_fail == 0) $display("ingbat: %0d passed, %0d failed", n_pass, n_fail);

  initial begin
    #5ms;
    $display("ingbat: %0d passed, %0d failed", n_pass, n_fail + 1);
    $fatal(1, "timeout");
  end

endmodule
