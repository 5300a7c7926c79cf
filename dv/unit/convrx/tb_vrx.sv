// Venue framing unit testbench

`timescale 1ns / 1ps

module tb_vrx;

  localparam int SESSIONS = 64;
  localparam int RING = 32768;
  localparam int CYCLE_BYTES_MIN_X100 = 544;  // 25 Gb/s at 575 MHz is 5.44 bytes a cycle

  class Msg;
    byte unsigned b[];
    int len;
    int user;
    int dest;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bit   running = 1'b1;

  // Stop the clock at the end, so that the simulation ends with the tally
  initial while (running) #1 clk = ~clk;

  logic trx_vrx_valid;
  logic vrx_trx_ready;
  logic [5:0] trx_vrx_session;
  logic [14:0] trx_vrx_ptr;
  logic [13:0] trx_vrx_len;
  logic [14:0] trx_vrx_end;
  logic vrx_rxp_rd_valid;
  logic [11:0] vrx_rxp_rd_addr;
  logic [63:0] rxp_vrx_rd_data;
  logic vrx_rxp_free_valid;
  logic [14:0] vrx_rxp_free_ptr;
  logic ing_vrx_rej_valid;
  logic vrx_ing_rej_ready;
  logic [13:0] ing_vrx_rej_user;
  logic [63:0] ing_vrx_rej_coid;
  logic [3:0] ing_vrx_rej_reason;
  logic [5:0] ing_vrx_rej_session;
  logic [7:0] ing_vrx_rej_type;
  logic ing_vrx_rej_session_msg;
  logic con_vrx_evt_valid;
  logic vrx_con_evt_ready;
  logic [5:0] con_vrx_evt_session;
  logic [3:0] con_vrx_evt_state;
  logic [3:0] con_vrx_evt_cause;
  logic vrx_con_bad_valid;
  logic [5:0] vrx_con_bad_session;
  logic con_init_valid;
  logic [5:0] con_init_session;
  logic con_clear_valid;
  logic [5:0] con_clear_session;
  logic [3071:0] cfg_profile_len;
  logic [255:0] cfg_ses_profile;
  logic [255:0] m_rsp_tdata;
  logic [31:0] m_rsp_tkeep;
  logic m_rsp_tlast;
  logic m_rsp_tvalid;
  logic m_rsp_tready;
  logic [1:0] m_rsp_tuser;
  logic [13:0] m_rsp_tdest;
  logic vrx_cnt_valid;
  logic [5:0] vrx_cnt_session;
  logic [3:0] vrx_cnt_id;
  logic [13:0] vrx_cnt_amount;
  logic vrx_err_rsp_bad_length;

  bk_vrx dut (.*);

  // Scoreboard state
  int passed = 0;
  int failed = 0;
  byte unsigned ring[RING];
  byte unsigned strm[SESSIONS][$];
  Msg exp_q[SESSIONS][$];
  Msg rej_q[$];
  Msg evt_q[$];
  int free_end_q[$];
  int free_ses_q[$];
  int outstanding[SESSIONS];
  int msg_count[SESSIONS];
  bit bad_pending[SESSIONS];
  bit bad_seen[SESSIONS];
  bit frozen[SESSIONS];
  int wr_ptr = 0;
  int free_ptr = 0;
  int cnt_messages = 0;
  int delivered = 0;

  // Stimulus knobs
  int mode_split = 0;  // 1: segment lengths step through every value
  int split_len = 1;
  int split_trim = 0;
  int focus_session = -1;
  int max_seg = 1460;
  int rej_rate = 0;
  int evt_rate = 0;
  int ready_mode = 0;  // 0 always, 1 random, 2 long stalls, 3 held low
  int drop_rate = 5;
  bit traffic_on = 1'b0;
  int ses_span = SESSIONS;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Profiles: venue types 16..31 get lengths, a few are forbidden
  function automatic int plen(int p, int t);
    return cfg_profile_len[(32*p+t)*6+:6];
  endfunction

  function automatic int ses_prof(int s);
    return cfg_ses_profile[s*4+:4];
  endfunction

  task automatic setup_profiles();
    for (int p = 0; p < 16; p++) begin
      for (int t = 0; t < 32; t++) begin
        int u;
        if (t < 16) u = 4 + $urandom_range(0, 28);
        else if (t == 16 + (p % 16)) u = 0;
        else if (t == 17) u = 32;
        else if (t == 25) u = 4;
        else u = 4 + $urandom_range(0, 28);
        cfg_profile_len[(32*p+t)*6+:6] = u[5:0];
      end
    end
    for (int s = 0; s < SESSIONS; s++) cfg_ses_profile[s*4+:4] = 4'(s * 7);
  endtask

  // Append one venue message to a session's stream
  task automatic gen_msg(int s);
    Msg m = new;
    int t;
    int u;
    longint unsigned coid;
    do begin
      t = 16 + $urandom_range(0, 15);
      u = plen(ses_prof(s), t);
    end while (u == 0);
    m.len = u * 8;
    m.b   = new[m.len];
    coid  = {$urandom, $urandom};
    foreach (m.b[i]) m.b[i] = 8'($urandom);
    m.b[0] = 8'(m.len);
    m.b[1] = 8'(m.len >> 8);
    m.b[2] = 8'(t);
    for (int i = 0; i < 8; i++) m.b[8+i] = 8'(coid >> (8 * i));
    m.b[16] = 8'(s);
    m.b[17] = 8'(msg_count[s]);
    m.b[18] = 8'(msg_count[s] >> 8);
    msg_count[s]++;
    m.user = (t < 24) ? 0 : 2;
    m.dest = (t < 24) ? int'(coid[13:0]) : s;
    foreach (m.b[i]) strm[s].push_back(m.b[i]);
    exp_q[s].push_back(m);
  endtask

  // Append a header the profile forbids
  task automatic gen_bad(int s);
    int t;
    int u;
    t = 16 + (ses_prof(s) % 16);
    u = plen(ses_prof(s), t);
    if (u == 0 && $urandom_range(0, 1) == 1) begin
      strm[s].push_back(8'd64);
      strm[s].push_back(8'd0);
      strm[s].push_back(8'(t));
    end else begin
      // wrong length for an allowed type
      t = 17;
      strm[s].push_back(8'd40);
      strm[s].push_back(8'd0);
      strm[s].push_back(8'(t));
    end
    repeat (61) strm[s].push_back(8'($urandom));
    bad_pending[s] = 1'b1;
  endtask

  function automatic int ring_used();
    return (wr_ptr - free_ptr + RING) % RING;
  endfunction

  // Ring read port, two cycles
  logic [63:0] ring_stage;
  always @(posedge clk) begin
    if (vrx_rxp_rd_valid) begin
      for (int i = 0; i < 8; i++) ring_stage[i*8+:8] <= ring[vrx_rxp_rd_addr*8+i];
    end
    rxp_vrx_rd_data <= ring_stage;
  end

  // Hold a request until its ready is seen in the second half of a cycle
  task automatic wait_ready(int port);
    bit seen;
    forever begin
      #0.5;
      case (port)
        0: seen = vrx_trx_ready;
        1: seen = vrx_ing_rej_ready;
        default: seen = vrx_con_evt_ready;
      endcase
      seen = seen && rst_n;
      @(posedge clk);
      if (seen || !traffic_on) break;
      @(negedge clk);
    end
  endtask

  // Segment driver
  task automatic send_segment();
    int s;
    int len;
    int trim;
    int base;
    int need;
    bit drop;
    if (focus_session >= 0) s = focus_session;
    else s = $urandom_range(0, ses_span - 1);
    if (frozen[s]) return;
    drop = ($urandom_range(0, 99) < drop_rate) && (mode_split == 0);
    if (mode_split) begin
      len = split_len;
      trim = split_trim;
      split_len = (split_len % 41) + 1;
      split_trim = (split_trim + 3) % 8;
    end else begin
      len  = $urandom_range(1, 4) == 1 ? $urandom_range(1, 16) : $urandom_range(1, max_seg);
      trim = $urandom_range(0, 3) == 0 ? $urandom_range(0, 7) : 0;
    end
    if (drop) len = 0;
    need = ((trim + (drop ? 24 : len) + 7) / 8) * 8;
    while (ring_used() + need > RING - 64) @(negedge clk);
    if (!traffic_on) return;
    base = wr_ptr;
    for (int i = 0; i < need; i++) ring[(base+i)%RING] = 8'($urandom);
    if (!drop) begin
      while (strm[s].size() < len) begin
        if (bad_pending[s]) strm[s].push_back(8'($urandom));
        else gen_msg(s);
      end
      for (int i = 0; i < len; i++) ring[(base+trim+i)%RING] = strm[s].pop_front();
    end
    wr_ptr          = (base + need) % RING;
    trx_vrx_valid   = 1'b1;
    trx_vrx_session = 6'(s);
    trx_vrx_ptr     = 15'((base + trim) % RING);
    trx_vrx_len     = 14'(len);
    trx_vrx_end     = 15'((base + trim + (drop ? 24 : len)) % RING);
    free_end_q.push_back((base + trim + (drop ? 24 : len)) % RING);
    free_ses_q.push_back(s);
    outstanding[s]++;
    wait_ready(0);
    @(negedge clk);
    trx_vrx_valid = 1'b0;
  endtask

  // Free pointer and poison of freed space
  always @(posedge clk) begin
    if (rst_n && vrx_rxp_free_valid) begin
      if (free_end_q.size() == 0) check(0, "free with no segment");
      else begin
        int e;
        int s;
        e = free_end_q.pop_front();
        s = free_ses_q.pop_front();
        check(int'(vrx_rxp_free_ptr) == e, $sformatf(
              "free ptr %0d expected %0d", vrx_rxp_free_ptr, e));
        outstanding[s]--;
        for (int p = free_ptr; p != e; p = (p + 1) % RING) ring[p] = 8'hEE;
        free_ptr = e;
      end
    end
  end

  // Reject and event drivers
  task automatic send_reject();
    Msg m = new;
    logic [13:0] user = 14'($urandom);
    logic [63:0] coid = {$urandom, $urandom};
    logic [3:0] reason = 4'($urandom_range(1, 7));
    logic [5:0] ses = 6'($urandom);
    logic [7:0] typ = 8'($urandom_range(0, 15));
    logic session_msg = ($urandom_range(0, 3) == 0);
    m.len = 32;
    m.b   = new[32];
    foreach (m.b[i]) m.b[i] = 0;
    m.b[0] = 32;
    m.b[2] = 8'h20;
    m.b[4] = 8'(reason);
    for (int i = 0; i < 8; i++) m.b[8+i] = coid[i*8+:8];
    m.b[16] = 8'(ses);
    m.b[17] = typ;
    m.user  = session_msg ? 2 : 1;
    m.dest  = session_msg ? int'(ses) : int'(user);
    rej_q.push_back(m);
    ing_vrx_rej_valid = 1'b1;
    ing_vrx_rej_user = user;
    ing_vrx_rej_coid = coid;
    ing_vrx_rej_reason = reason;
    ing_vrx_rej_session = ses;
    ing_vrx_rej_type = typ;
    ing_vrx_rej_session_msg = session_msg;
    wait_ready(1);
    @(negedge clk);
    ing_vrx_rej_valid = 1'b0;
  endtask

  task automatic send_event();
    Msg m = new;
    logic [5:0] ses = 6'($urandom);
    logic [3:0] st = 4'($urandom_range(0, 11));
    logic [3:0] cause = 4'($urandom_range(0, 9));
    m.len = 32;
    m.b   = new[32];
    foreach (m.b[i]) m.b[i] = 0;
    m.b[0]  = 32;
    m.b[2]  = 8'h21;
    m.b[4]  = 8'(st);
    m.b[16] = 8'(ses);
    m.b[17] = 8'(st);
    m.b[18] = 8'(cause);
    m.user  = 3;
    m.dest  = int'(ses);
    evt_q.push_back(m);
    con_vrx_evt_valid   = 1'b1;
    con_vrx_evt_session = ses;
    con_vrx_evt_state   = st;
    con_vrx_evt_cause   = cause;
    wait_ready(2);
    @(negedge clk);
    con_vrx_evt_valid = 1'b0;
  endtask

  // Response sink
  byte unsigned rx_bytes[$];
  int rx_user;
  int rx_dest;
  bit rx_open = 0;
  int stall_left = 0;

  always @(negedge clk) begin
    case (ready_mode)
      0: m_rsp_tready <= 1'b1;
      1: m_rsp_tready <= ($urandom_range(0, 99) < 60);
      3: m_rsp_tready <= 1'b0;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          m_rsp_tready <= 1'b0;
        end else begin
          m_rsp_tready <= 1'b1;
          if ($urandom_range(0, 199) == 0) stall_left = $urandom_range(500, 3000);
        end
      end
    endcase
  end

  task automatic finish_message();
    Msg m;
    int s;
    // A session message's reject leaves as a session-level message of type 0x20
    if (rx_user == 1 || (rx_user == 2 && rx_bytes.size() >= 3 && rx_bytes[2] == 8'h20)) begin
      if (rej_q.size() == 0) begin
        check(0, "reject with none expected");
        return;
      end
      m = rej_q.pop_front();
    end else if (rx_user == 3) begin
      if (evt_q.size() == 0) begin
        check(0, "event with none expected");
        return;
      end
      m = evt_q.pop_front();
    end else begin
      if (rx_bytes.size() < 32) begin
        check(0, "short venue message");
        return;
      end
      s = rx_bytes[16];
      if (s >= SESSIONS || exp_q[s].size() == 0) begin
        check(0, $sformatf("venue message for session %0d not expected", s));
        return;
      end
      m = exp_q[s].pop_front();
      delivered++;
    end
    if (rx_bytes.size() != m.len) begin
      check(0, $sformatf("length %0d expected %0d (user %0d)", rx_bytes.size(), m.len, rx_user));
      return;
    end
    for (int i = 0; i < m.len; i++) begin
      if (rx_bytes[i] != m.b[i]) begin
        check(0, $sformatf(
              "byte %0d of a kind %0d message of %0d bytes (session %0d, number %0d): %02x expected %02x",
              i,
              rx_user,
              m.len,
              m.b[16],
              {
                m.b[18], m.b[17]
              },
              rx_bytes[i],
              m.b[i]
              ));
        return;
      end
    end
    check(rx_user == m.user && rx_dest == m.dest, $sformatf(
          "tuser/tdest %0d/%0d expected %0d/%0d", rx_user, rx_dest, m.user, m.dest));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_open = 0;
      rx_bytes.delete();
    end else if (m_rsp_tvalid && m_rsp_tready) begin
      int n;
      n = 0;
      while (n < 32 && m_rsp_tkeep[n]) n++;
      for (int i = n; i < 32; i++) if (m_rsp_tkeep[i]) check(0, "tkeep not contiguous");
      if (!m_rsp_tlast && n != 32) check(0, "short beat before the last");
      if (!rx_open) begin
        rx_user = m_rsp_tuser;
        rx_dest = m_rsp_tdest;
        rx_open = 1;
      end else if (rx_user != m_rsp_tuser || rx_dest != m_rsp_tdest) begin
        check(0, "tuser or tdest changed inside a message");
      end
      for (int i = 0; i < n; i++) rx_bytes.push_back(m_rsp_tdata[i*8+:8]);
      if (m_rsp_tlast) begin
        finish_message();
        rx_bytes.delete();
        rx_open = 0;
      end
    end
  end

  // Bad length reports and counters
  always @(posedge clk) begin
    if (rst_n && vrx_con_bad_valid) begin
      int s;
      s = vrx_con_bad_session;
      check(bad_pending[s] && !bad_seen[s], $sformatf("bad length on session %0d", s));
      check(vrx_err_rsp_bad_length, "error pulse with the bad report");
      bad_seen[s] = 1'b1;
    end
    if (rst_n && vrx_cnt_valid) begin
      check(vrx_cnt_id == 4'd15 && vrx_cnt_amount == 14'd1, "RX_MESSAGES count event");
      cnt_messages++;
    end
  end

  // Ready outputs stay low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (vrx_trx_ready || vrx_ing_rej_ready || vrx_con_evt_ready || m_rsp_tvalid)
        check(0, "port active in reset");
    end
  end

  task automatic clear_session(int s);
    int remaining = strm[s].size();
    if (!bad_pending[s]) begin
      while (remaining > 0 && exp_q[s].size() > 0) begin
        Msg m = exp_q[s].pop_back();
        remaining -= m.len;
      end
    end
    strm[s].delete();
    bad_pending[s] = 1'b0;
    bad_seen[s] = 1'b0;
    @(negedge clk);
    con_clear_valid   = 1'b1;
    con_clear_session = 6'(s);
    @(negedge clk);
    con_clear_valid = 1'b0;
  endtask

  // Forget the messages whose bytes were not all sent
  task automatic drop_tail(int s);
    int remaining = strm[s].size();
    while (remaining > 0 && exp_q[s].size() > 0) begin
      Msg m = exp_q[s].pop_back();
      remaining -= m.len;
    end
    strm[s].delete();
  endtask

  // The init of a new connection ends the old one as its clear does
  task automatic init_session(int s);
    drop_tail(s);
    con_init_valid   = 1'b1;
    con_init_session = 6'(s);
    @(negedge clk);
    con_init_valid = 1'b0;
  endtask

  // Offer one segment of a session's stream at the port, fixed length
  task automatic offer_segment(int s, int len);
    int base;
    base = wr_ptr;
    while (strm[s].size() < len) gen_msg(s);
    for (int i = 0; i < len; i++) ring[(base+i)%RING] = strm[s].pop_front();
    wr_ptr = (base + ((len + 7) / 8) * 8) % RING;
    trx_vrx_valid = 1'b1;
    trx_vrx_session = 6'(s);
    trx_vrx_ptr = 15'(base);
    trx_vrx_len = 14'(len);
    trx_vrx_end = 15'((base + len) % RING);
    free_end_q.push_back((base + len) % RING);
    free_ses_q.push_back(s);
    outstanding[s]++;
  endtask

  task automatic take_segment();
    wait_ready(0);
    @(negedge clk);
    trx_vrx_valid = 1'b0;
  endtask

  task automatic reset_models();
    for (int s = 0; s < SESSIONS; s++) begin
      strm[s].delete();
      exp_q[s].delete();
      outstanding[s] = 0;
      bad_pending[s] = 0;
      bad_seen[s] = 0;
      frozen[s] = 0;
    end
    rej_q.delete();
    evt_q.delete();
    free_end_q.delete();
    free_ses_q.delete();
    wr_ptr   = 0;
    free_ptr = 0;
  endtask

  // Traffic threads
  task automatic seg_thread(int count);
    for (int n = 0; n < count && traffic_on; n++) begin
      send_segment();
      if ($urandom_range(0, 3) == 0) @(negedge clk);
    end
  endtask

  task automatic side_thread(int cycles);
    for (int n = 0; n < cycles && traffic_on; n++) begin
      if ($urandom_range(0, 99) < rej_rate) send_reject();
      if ($urandom_range(0, 99) < evt_rate) send_event();
      @(negedge clk);
    end
  endtask

  task automatic wait_drained(int limit);
    int n = 0;
    bit busy;
    ready_mode = 0;
    do begin
      @(negedge clk);
      busy = (free_end_q.size() != 0) || (rej_q.size() != 0) || (evt_q.size() != 0);
      for (int s = 0; s < SESSIONS; s++) begin
        int pend = strm[s].size();
        if (!bad_pending[s] && exp_q[s].size() > 0) begin
          // messages whose bytes were all sent must come out
          int tail = 0;
          int k = exp_q[s].size() - 1;
          int whole = exp_q[s].size();
          while (k >= 0 && tail < pend) begin
            tail += exp_q[s][k].len;
            whole--;
            k--;
          end
          if (whole > 0) busy = 1;
        end
      end
      n++;
    end while (busy && n < limit);
    check(!busy, "everything delivered after drain");
  endtask

  int t0;
  int bytes0;

  initial begin
    trx_vrx_valid = 0;
    ing_vrx_rej_valid = 0;
    con_vrx_evt_valid = 0;
    con_clear_valid = 0;
    con_init_valid = 0;
    trx_vrx_session = 0;
    trx_vrx_ptr = 0;
    trx_vrx_len = 0;
    trx_vrx_end = 0;
    m_rsp_tready = 1;
    // Assert reset with an edge so that the flops see it
    #0.1 rst_n = 0;
    setup_profiles();
    reset_models();
    repeat (5) @(negedge clk);
    rst_n = 1;
    traffic_on = 1;

    $display("vrx: split at every byte, one session");
    mode_split = 1;
    focus_session = 5;
    seg_thread(500);
    wait_drained(20000);
    $display("vrx: %0d messages so far, %0d checks passed", delivered, passed);

    $display("vrx: many sessions interleaved, random backpressure");
    mode_split = 0;
    focus_session = -1;
    ready_mode = 1;
    rej_rate = 10;
    evt_rate = 10;
    fork
      seg_thread(1500);
      side_thread(20000);
    join
    wait_drained(50000);
    $display("vrx: %0d messages so far, %0d checks passed", delivered, passed);

    $display("vrx: rejects and events under long stalls");
    ready_mode = 2;
    rej_rate = 40;
    evt_rate = 40;
    max_seg = 300;
    fork
      seg_thread(1500);
      side_thread(30000);
    join
    wait_drained(100000);
    $display("vrx: %0d messages so far, %0d checks passed", delivered, passed);

    $display("vrx: bad lengths and clears");
    ready_mode = 1;
    rej_rate = 5;
    evt_rate = 5;
    max_seg = 200;
    ses_span = 8;
    for (int r = 0; r < 6; r++) begin
      int bs;
      bs = $urandom_range(0, 7);
      gen_bad(bs);
      fork
        seg_thread(150);
        side_thread(2000);
      join
      frozen[bs] = 1'b1;
      wait_drained(50000);
      check(bad_seen[bs], $sformatf("bad length reported on session %0d", bs));
      clear_session(bs);
      frozen[bs] = 1'b0;
      // abort a healthy session with a partial message
      begin
        clear_session((bs + 1) % 8);
      end
    end
    wait_drained(50000);
    ses_span = SESSIONS;
    $display("vrx: %0d messages so far, %0d checks passed", delivered, passed);

    $display("vrx: reset in mid-traffic");
    ready_mode = 1;
    rej_rate   = 20;
    evt_rate   = 20;
    fork
      seg_thread(100000);
      side_thread(100000);
      begin
        repeat (3000) @(negedge clk);
        traffic_on = 0;
        rst_n = 0;
      end
    join
    trx_vrx_valid = 0;
    ing_vrx_rej_valid = 0;
    con_vrx_evt_valid = 0;
    reset_models();
    repeat (3) @(negedge clk);
    // first access right at the reset release
    traffic_on = 1;
    rst_n = 1;
    fork
      seg_thread(400);
      side_thread(4000);
    join
    wait_drained(50000);
    $display("vrx: %0d messages so far, %0d checks passed", delivered, passed);

    // A segment of an ended connection, held at the port or loading as the
    // connection ends, must not reach the next connection of its session
    $display("vrx: connection ends with its segment at the port");
    rej_rate = 0;
    evt_rate = 0;
    for (int r = 0; r < 8; r++) begin
      int a;
      int x;
      a = 20 + r;
      x = 40 + r;
      clear_session(x);
      ready_mode = 3;
      repeat (2) @(negedge clk);
      offer_segment(a, 1460);
      take_segment();
      gen_msg(x);
      offer_segment(x, strm[x].size() - 8);
      repeat (20) @(negedge clk);
      check(trx_vrx_valid && !vrx_trx_ready, "segment held at the port behind a stalled stream");
      if (r < 4) begin
        // end the connection while the segment waits
        if (r % 2 == 0) clear_session(x);
        else begin
          @(negedge clk);
          init_session(x);
        end
        ready_mode = 0;
      end else begin
        // end the connection in the cycle the segment loads
        ready_mode = 0;
        do @(negedge clk); while (!vrx_trx_ready);
        if (r % 2 == 0) begin
          con_clear_valid = 1'b1;
          con_clear_session = 6'(x);
        end else begin
          con_init_valid = 1'b1;
          con_init_session = 6'(x);
        end
        drop_tail(x);
      end
      take_segment();
      con_clear_valid = 1'b0;
      con_init_valid = 1'b0;
      repeat (3) begin
        offer_segment(x, 97);
        take_segment();
      end
      offer_segment(x, strm[x].size());
      take_segment();
      wait_drained(50000);
      check(exp_q[x].size() == 0, $sformatf("every message of the new connection of session %0d", x));
    end
    $display("vrx: %0d messages so far, %0d checks passed", delivered, passed);

    $display("vrx: throughput, 1460-byte segments of 64-byte messages");
    ready_mode = 0;
    rej_rate = 0;
    evt_rate = 0;
    focus_session = 9;
    clear_session(9);
    for (int t = 16; t < 32; t++) cfg_profile_len[(32*ses_prof(9)+t)*6+:6] = 6'd8;
    drop_rate = 0;
    max_seg   = 1460;
    begin
      int segs;
      segs = 0;
      t0 = $time;
      bytes0 = 0;
      while (segs < 200) begin
        int s;
        int base;
        s = 9;
        base = wr_ptr;
        while (ring_used() + 1472 > RING - 64) @(negedge clk);
        while (strm[s].size() < 1460) gen_msg(s);
        for (int i = 0; i < 1460; i++) ring[(base+i)%RING] = strm[s].pop_front();
        wr_ptr = (base + 1464) % RING;
        trx_vrx_valid = 1'b1;
        trx_vrx_session = 6'(s);
        trx_vrx_ptr = 15'(base);
        trx_vrx_len = 14'd1460;
        trx_vrx_end = 15'((base + 1460) % RING);
        free_end_q.push_back((base + 1460) % RING);
        free_ses_q.push_back(s);
        wait_ready(0);
        @(negedge clk);
        trx_vrx_valid = 1'b0;
        segs++;
        bytes0 += 1460;
      end
      while (free_end_q.size() != 0) @(negedge clk);
      begin
        int cycles;
        int rate_x100;
        cycles = ($time - t0) / 2;
        rate_x100 = bytes0 * 100 / cycles;
        $display("vrx: %0d bytes in %0d cycles, %0d.%02d bytes a cycle", bytes0, cycles,
                 rate_x100 / 100, rate_x100 % 100);
        check(rate_x100 >= CYCLE_BYTES_MIN_X100, "venue data at 25 Gb/s or more");
      end
    end
    wait_drained(50000);

    check(cnt_messages >= delivered, "RX_MESSAGES counted for every message");
    $display("vrx: %0d venue messages delivered", delivered);

    // Engine messages first after a reset, with no venue data behind them.
    // No message is open after a reset, so the arbiter must not wait for a
    // venue message's last beat before it sends a reject or an event.
    $display("vrx: reject and event first after a reset");
    traffic_on = 0;
    rst_n = 0;
    reset_models();
    repeat (3) @(negedge clk);
    rst_n = 1;
    traffic_on = 1;
    ready_mode = 0;
    send_reject();
    send_event();
    begin
      int waited;
      waited = 0;
      while ((rej_q.size() != 0 || evt_q.size() != 0) && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      check(rej_q.size() == 0 && evt_q.size() == 0,
            $sformatf("reject and event out within 100 cycles of the reset, %0d cycles waited", waited));
      $display("vrx: reject and event out %0d cycles after they were taken", waited);
    end

    $display("vrx: %0d passed, %0d failed", passed, failed);
    running = 1'b0;
  end

  // Watchdog
  initial begin
    int waited;
    waited = 0;
    while (running && waited < 40000) begin
      #1000;
      waited++;
    end
    if (running) begin
      $display("vrx: timeout");
      $display("vrx: %0d passed, %0d failed", passed, failed + 1);
      running = 1'b0;
    end
  end

endmodule
