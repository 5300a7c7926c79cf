// Throttle unit testbench

module tb_thr;

  `include "bk_defs.vh"

  localparam int SEED = 20261;
  localparam bit [127:0] ONE = 128'd1 << BK_TOKEN_FRAC_W;
  localparam bit [127:0] DT_MAX = (128'd1 << BK_DT_W) - 1;
  localparam bit [127:0] BILLION = 128'd1_000_000_000;
  localparam longint unsigned THOUSAND_S = 64'd1_000_000_000_000;
  localparam bit [33:0] RATE_MAX = {34{1'b1}};
  localparam int RING = 32;
  localparam int BOUND_SESSION = 63;
  localparam int ACK_BOUND = 2 + BK_THR_LATENCY;
  localparam int CAP_NS = 4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Device ports
  logic [63:0] time_base_ns;
  logic        thr_ing_slot;
  logic        ing_thr_start;
  logic [13:0] ing_thr_user;
  logic        ing_thr_chk_valid;
  logic        ing_thr_chk_ok;
  logic [ 5:0] ing_thr_chk_session;
  logic        thr_vrd_valid;
  logic        thr_vrd_admit;
  logic        thr_vrd_user_ok;
  logic        thr_vrd_venue_ok;
  logic [ 5:0] thr_vrd_session;
  logic [13:0] thr_vrd_user;
  logic        csr_bkt_req;
  logic        csr_bkt_we;
  logic        csr_bkt_venue;
  logic [13:0] csr_bkt_index;
  logic [33:0] csr_bkt_rate;
  logic [15:0] csr_bkt_burst;
  logic        thr_bkt_ack;
  logic [33:0] thr_bkt_rate;
  logic [15:0] thr_bkt_burst;
  logic [15:0] thr_bkt_tokens;

  bk_thr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .time_base_ns       (time_base_ns),
      .thr_ing_slot       (thr_ing_slot),
      .ing_thr_start      (ing_thr_start),
      .ing_thr_user       (ing_thr_user),
      .ing_thr_chk_valid  (ing_thr_chk_valid),
      .ing_thr_chk_ok     (ing_thr_chk_ok),
      .ing_thr_chk_session(ing_thr_chk_session),
      .thr_vrd_valid      (thr_vrd_valid),
      .thr_vrd_admit      (thr_vrd_admit),
      .thr_vrd_user_ok    (thr_vrd_user_ok),
      .thr_vrd_venue_ok   (thr_vrd_venue_ok),
      .thr_vrd_session    (thr_vrd_session),
      .thr_vrd_user       (thr_vrd_user),
      .csr_bkt_req        (csr_bkt_req),
      .csr_bkt_we         (csr_bkt_we),
      .csr_bkt_venue      (csr_bkt_venue),
      .csr_bkt_index      (csr_bkt_index),
      .csr_bkt_rate       (csr_bkt_rate),
      .csr_bkt_burst      (csr_bkt_burst),
      .thr_bkt_ack        (thr_bkt_ack),
      .thr_bkt_rate       (thr_bkt_rate),
      .thr_bkt_burst      (thr_bkt_burst),
      .thr_bkt_tokens     (thr_bkt_tokens)
  );

  // Final step on its own
  logic [55:0] fin_tokens;
  logic [80:0] fin_sum;
  logic [80:0] fin_carry;
  logic [55:0] fin_cap_x;
  logic [55:0] fin_cap_y;
  logic [15:0] fin_whole;
  logic [15:0] fin_whole_less;
  logic [39:0] fin_frac;
  logic        fin_ok;

  bk_thr_fin u_fin (
      .clk           (clk),
      .fin_tokens    (fin_tokens),
      .fin_sum       (fin_sum),
      .fin_carry     (fin_carry),
      .fin_cap_x     (fin_cap_x),
      .fin_cap_y     (fin_cap_y),
      .fin_whole     (fin_whole),
      .fin_whole_less(fin_whole_less),
      .fin_frac      (fin_frac),
      .fin_ok        (fin_ok)
  );

  // Reference model, exact integer arithmetic
  typedef struct {
    bit        known;
    bit [33:0] rate;
    bit [15:0] burst;
    bit [55:0] tokens;
    bit [63:0] last;
  } bucket_t;

  bucket_t user_bkt[BK_USERS];
  bucket_t venue_bkt[BK_SESSIONS];

  function automatic bit [55:0] refill(bucket_t b, bit [63:0] now);
    bit [127:0] dt;
    bit [127:0] sum;
    bit [127:0] cap;
    dt = (now > b.last) ? 128'(now - b.last) : 128'd0;
    if (dt > DT_MAX) dt = DT_MAX;
    sum = 128'(b.tokens) + 128'(b.rate) * dt;
    cap = (128'(b.burst) << BK_TOKEN_FRAC_W) + 128'(b.rate) * CAP_NS;
    return (sum > cap) ? cap[55:0] : sum[55:0];
  endfunction

  // Admission bound of one tracked user, counted from its bucket write
  typedef struct {
    bit                  greedy;
    int                  user;
    longint unsigned     rate_ops;
    bit [33:0]           rate;
    int                  burst;
    bit [63:0]           t0;
    longint              admitted;
    bit [63:0]           ideal_last;
    bit [127:0]          ideal_tokens;
    longint              ideal_admitted;
    logic signed [127:0] peak;
    logic signed [127:0] peak_ops;
    real                 worst_short;
    real                 worst_lag;
    longint              worst_owed;
    real                 worst_excess;
    real                 worst_window;
  } bound_t;

  bound_t bound;

  // Stimulus
  typedef struct {
    bit [13:0] user;
    bit [5:0]  session;
    bit        chk_ok;
    bit        at_valid;
    bit [63:0] at_time;
    bit        tracked;
  } order_t;

  typedef struct {
    bit        we;
    bit        venue;
    bit [13:0] index;
    bit [33:0] rate;
    bit [15:0] burst;
  } access_t;

  typedef struct {
    bit        valid;
    bit [13:0] user;
    bit [5:0]  session;
    bit        chk_ok;
    bit        tracked;
  } start_t;

  order_t order_q[$];
  access_t access_q[$];
  start_t start_ring[RING];
  bit [63:0] time_ring[RING];

  longint unsigned cycle = 0;
  int passed = 0;
  int failed = 0;
  int idle_pct = 0;
  int access_waits = 0;
  int worst_wait = 0;
  longint decisions = 0;
  longint admits = 0;
  bit [63:0] time_now = 64'd0;
  bit [31:0] time_frac = 32'd0;
  bit time_run = 1'b1;
  bit access_active = 1'b0;
  access_t access_cur;
  longint unsigned access_start = 0;
  bit access_done = 1'b0;
  bit reset_request = 1'b0;
  int reset_cycles = 3;
  bit in_reset = 1'b1;
  bit [13:0] hot_users[16];
  bit [13:0] known_users[$];
  bit in_set[BK_USERS];
  int recent_users[RING];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("thr: FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Apply one decision in slot order and compare the verdict
  task automatic model_decision(input start_t s, input bit [63:0] now);
    bit [55:0] user_tokens;
    bit [55:0] venue_tokens;
    bit user_ok;
    bit venue_ok;
    bit admit;
    user_tokens = refill(user_bkt[s.user], now);
    venue_tokens = refill(venue_bkt[s.session], now);
    user_ok = 128'(user_tokens) >= ONE;
    venue_ok = 128'(venue_tokens) >= ONE;
    admit = s.chk_ok && user_ok && venue_ok;
    if (admit) begin
      user_tokens = user_tokens - ONE[55:0];
      venue_tokens = venue_tokens - ONE[55:0];
    end
    user_bkt[s.user].tokens = user_tokens;
    user_bkt[s.user].last = now;
    venue_bkt[s.session].tokens = venue_tokens;
    venue_bkt[s.session].last = now;
    if (!user_bkt[s.user].known) begin
      $display("thr: FAIL cycle %0d: decision on unset user %0d", cycle, s.user);
      failed++;
      return;
    end
    check(thr_vrd_admit == admit && thr_vrd_user_ok == user_ok && thr_vrd_venue_ok == venue_ok
          && thr_vrd_user == s.user && thr_vrd_session == s.session,
          $sformatf("verdict user %0d session %0d: got admit %0b user %0b venue %0b, want %0b %0b %0b",
                    s.user, s.session, thr_vrd_admit, thr_vrd_user_ok, thr_vrd_venue_ok,
                    admit, user_ok, venue_ok));
    decisions++;
    if (admit) admits++;
    if (s.tracked) bound_update(now, admit, s.chk_ok && venue_ok, 128'(user_tokens) < ONE);
  endtask

  // Track the admission bound of one user. Rates in orders per second are exact in units of
  // 10^-9 orders; the rate register is exact in units of 2^-40 orders.
  task automatic bound_update(input bit [63:0] now, input bit admit, input bit gate,
                             input bit emptied);
    bit [127:0] elapsed;
    bit [127:0] dt;
    bit [127:0] ideal_cap;
    logic signed [127:0] rate_reg;
    logic signed [127:0] rate_ops;
    logic signed [127:0] point;
    logic signed [127:0] over;
    logic signed [127:0] lag;
    longint owed;
    real excess;
    real short_by;

    if (now < bound.t0) begin
      check(1'b0, "bound run moved the time base back past the bucket write");
      return;
    end
    elapsed = 128'(now - bound.t0);
    rate_reg = 128'(bound.rate);
    rate_ops = 128'(bound.rate_ops);
    if (admit) bound.admitted++;

    // Follow an exact-rate bucket under the same cap rule
    dt = (now > bound.ideal_last) ? 128'(now - bound.ideal_last) : 128'd0;
    bound.ideal_last = now;
    ideal_cap = 128'(bound.burst) * BILLION + 128'(bound.rate_ops) * CAP_NS;
    bound.ideal_tokens = bound.ideal_tokens + 128'(bound.rate_ops) * dt;
    if (bound.ideal_tokens > ideal_cap) bound.ideal_tokens = ideal_cap;
    if (gate && bound.ideal_tokens >= BILLION) begin
      bound.ideal_tokens = bound.ideal_tokens - BILLION;
      bound.ideal_admitted++;
    end
    check(bound.ideal_admitted - bound.admitted >= 0 && bound.ideal_admitted - bound.admitted <= 1,
          $sformatf("admitted %0d, exact-rate bucket %0d", bound.admitted, bound.ideal_admitted));

    // Never above burst + rate x t from the write
    check((128'(bound.admitted) << BK_TOKEN_FRAC_W)
              <= (128'(bound.burst) << BK_TOKEN_FRAC_W) + 128'(bound.rate) * elapsed,
          $sformatf("admitted %0d above burst + rate x t", bound.admitted));
    excess = real'(bound.admitted) - real'(bound.burst)
           - real'(bound.rate_ops) * real'(elapsed) / 1.0e9;
    if (excess > bound.worst_excess) bound.worst_excess = excess;

    // Never above burst + rate x (window + 4 ns) over any window, kept as the largest
    // rate x t(j) - j over earlier admissions j
    if (admit) begin
      point = rate_reg * 128'(now) - (128'(bound.admitted) << BK_TOKEN_FRAC_W);
      if (bound.admitted == 1 || point > bound.peak) bound.peak = point;
      over = (128'(bound.admitted + 1) << BK_TOKEN_FRAC_W) - rate_reg * 128'(now) + bound.peak
           - (128'(bound.burst) << BK_TOKEN_FRAC_W) - rate_reg * CAP_NS;
      check(over <= 0, $sformatf("%0d admitted at %0d above burst + rate x (window + %0d ns)",
                                 bound.admitted, now, CAP_NS));
      point = rate_ops * 128'(now) - 128'(bound.admitted) * BILLION;
      if (bound.admitted == 1 || point > bound.peak_ops) bound.peak_ops = point;
      over = 128'(bound.admitted + 1) * BILLION - rate_ops * 128'(now) + bound.peak_ops
           - 128'(bound.burst) * BILLION;
      if (real'(over) / 1.0e9 > bound.worst_window) bound.worst_window = real'(over) / 1.0e9;
    end

    // Shortfall while the user always has an order waiting and the bucket holds no token
    if (bound.greedy && gate && emptied) begin
      lag = (128'(bound.burst) << BK_TOKEN_FRAC_W) + rate_reg * 128'(elapsed)
          - (128'(bound.admitted) << BK_TOKEN_FRAC_W);
      check(lag < $signed(128'(ONE)), $sformatf("admitted %0d lag burst + rate x t by %0.6f orders",
                                       bound.admitted, real'(lag) / real'(ONE)));
      if (real'(lag) / real'(ONE) > bound.worst_lag) bound.worst_lag = real'(lag) / real'(ONE);
      owed = longint'((128'(bound.burst) * BILLION + 128'(bound.rate_ops) * elapsed) / BILLION)
           - bound.admitted;
      check(owed <= 1, $sformatf("admitted %0d, %0d whole orders under burst + rate x t",
                                 bound.admitted, owed));
      if (owed > bound.worst_owed) bound.worst_owed = owed;
      if (admit) begin
        short_by = real'(bound.burst) + real'(bound.rate_ops) * real'(elapsed) / 1.0e9
                 - real'(bound.admitted);
        if (short_by > bound.worst_short) bound.worst_short = short_by;
      end
    end
  endtask

  // Apply one table access in slot order and compare the read data
  task automatic model_access(input access_t a, input bit [63:0] now);
    bit [55:0] tokens;
    if (a.we) begin
      if (a.venue) begin
        venue_bkt[a.index[5:0]] = '{1'b1, a.rate, a.burst, 56'(128'(a.burst) << 40), now};
      end else begin
        user_bkt[a.index] = '{1'b1, a.rate, a.burst, 56'(128'(a.burst) << 40), now};
      end
      check(1'b1, "write");
    end else begin
      if (a.venue) tokens = refill(venue_bkt[a.index[5:0]], now);
      else tokens = refill(user_bkt[a.index], now);
      check(thr_bkt_rate == (a.venue ? venue_bkt[a.index[5:0]].rate : user_bkt[a.index].rate) &&
            thr_bkt_burst == (a.venue ? venue_bkt[a.index[5:0]].burst : user_bkt[a.index].burst) &&
            thr_bkt_tokens == tokens[55:40],
            $sformatf("read %s %0d: got rate %0d burst %0d tokens %0d, want tokens %0d",
                      a.venue ? "venue" : "user", a.index, thr_bkt_rate, thr_bkt_burst,
                      thr_bkt_tokens, tokens[55:40]));
    end
  endtask

  // Drive the ports cycle by cycle
  always @(posedge clk) begin
    start_t s;
    order_t o;
    #0.2;
    cycle++;

    if (!in_reset) begin
      // Advance the time base
      if (time_run) {time_now, time_frac} = {time_now, time_frac} + {32'd1, 32'hBD37_A6F5};

      // Verdicts and acknowledges belong to the slot ten cycles back
      s = start_ring[(cycle - BK_THR_LATENCY) % RING];
      if (thr_vrd_valid) begin
        if (!s.valid) begin
          check(1'b0, "verdict without a start");
        end else begin
          model_decision(s, time_ring[(cycle - BK_THR_LATENCY) % RING]);
        end
      end else if (s.valid) begin
        check(1'b0, "start without a verdict");
      end
      start_ring[(cycle - BK_THR_LATENCY) % RING].valid = 1'b0;
      if (access_done) begin
        access_done = 1'b0;
        access_active = 1'b0;
      end
      if (thr_bkt_ack) begin
        if (!access_active) begin
          check(1'b0, "acknowledge without a request");
        end else begin
          model_access(access_cur, time_ring[(cycle - BK_THR_LATENCY) % RING]);
          check(int'(cycle - access_start) <= ACK_BOUND,
                $sformatf("access waited %0d cycles", cycle - access_start));
          if (int'(cycle - access_start) > worst_wait) worst_wait = int'(cycle - access_start);
          access_waits++;
          access_done = 1'b1;
        end
      end

      // Check result for the start four cycles back
      s = start_ring[(cycle - BK_THR_CHK_DELAY) % RING];
      ing_thr_chk_valid   = s.valid;
      ing_thr_chk_ok      = s.valid ? s.chk_ok : 1'($urandom_range(0, 1));
      ing_thr_chk_session = s.valid ? s.session : 6'($urandom_range(0, 63));

      // Start an order in the slot
      ing_thr_start = 1'b0;
      ing_thr_user  = 14'($urandom_range(0, BK_USERS - 1));
      if (thr_ing_slot && order_q.size() > 0 && $urandom_range(0, 99) >= idle_pct) begin
        o = order_q.pop_front();
        if (o.at_valid) begin
          time_now  = o.at_time;
          time_frac = 32'd0;
        end
        ing_thr_start = 1'b1;
        ing_thr_user = o.user;
        start_ring[cycle % RING] = '{1'b1, o.user, o.session, o.chk_ok, o.tracked};
      end else begin
        start_ring[cycle % RING].valid = 1'b0;
      end
      time_base_ns = time_now;
      time_ring[cycle % RING] = time_now;

      // Present a register access, held until its acknowledge
      if (!access_active && !access_done && access_q.size() > 0 && $urandom_range(0, 3) == 0) begin
        access_cur = access_q.pop_front();
        access_active = 1'b1;
        access_start = cycle;
      end
      csr_bkt_req   = access_active && !access_done;
      csr_bkt_we    = access_cur.we;
      csr_bkt_venue = access_cur.venue;
      csr_bkt_index = access_cur.index;
      csr_bkt_rate  = access_cur.rate;
      csr_bkt_burst = access_cur.burst;
      if (access_done) csr_bkt_req = 1'b1;
    end
  end

  // Reset in mid-cycle, forgetting whatever was in flight
  task automatic do_reset(input bit quiet);
    int lost_users = 0;
    @(posedge clk);
    #0.7;
    rst_n = 1'b0;
    in_reset = 1'b1;
    for (int i = 0; i < RING; i++) start_ring[i].valid = 1'b0;
    // Decisions already answered may still be writing their user bucket
    for (int i = 0; i <= BK_THR_LATENCY + 2; i++) begin
      if (recent_users[(cycle - i) % RING] >= 0) begin
        if (user_bkt[recent_users[(cycle - i) % RING]].known) lost_users++;
        user_bkt[recent_users[(cycle - i) % RING]].known = 1'b0;
      end
    end
    if (access_active && access_cur.we && !access_cur.venue) begin
      user_bkt[access_cur.index].known = 1'b0;
    end
    access_active = 1'b0;
    access_done = 1'b0;
    for (int v = 0; v < BK_SESSIONS; v++) venue_bkt[v] = '{1'b1, 34'd0, 16'd0, 56'd0, 64'd0};
    ing_thr_start = 1'b0;
    ing_thr_chk_valid = 1'b0;
    csr_bkt_req = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    #0.7;
    time_now = 64'd0;
    time_frac = 32'd0;
    time_base_ns = 64'd0;
    // Present an access and an order in the first cycle after the reset
    if (!quiet) begin
      begin
        order_t keep[$];
        foreach (order_q[i]) if (user_bkt[order_q[i].user].known) keep.push_back(order_q[i]);
        order_q = keep;
      end
      access_cur = '{1'b1, 1'b0, hot_users[0], RATE_MAX, 16'd4};
      access_active = 1'b1;
      access_start = cycle;
      csr_bkt_req = 1'b1;
      csr_bkt_we = 1'b1;
      csr_bkt_venue = 1'b0;
      csr_bkt_index = hot_users[0];
      csr_bkt_rate = RATE_MAX;
      csr_bkt_burst = 16'd4;
      for (int i = 0, n = 0; i < known_users.size() && n < 4; i++) begin
        if (user_bkt[known_users[i]].known && known_users[i] != hot_users[0]) begin
          order_q.push_front('{known_users[i], 6'(n), 1'b1, 1'b0, 64'd0, 1'b0});
          n++;
        end
      end
    end
    rst_n = 1'b1;
    in_reset = 1'b0;
    if (!quiet) $display("thr: reset at cycle %0d, %0d user buckets to rewrite", cycle, lost_users);
  endtask

  // Remember which user each slot touched, for the reset bookkeeping
  always @(posedge clk) begin
    #0.3;
    recent_users[cycle % RING] = (ing_thr_start && thr_ing_slot) ? int'(ing_thr_user) : -1;
  end

  // Queue helpers
  task automatic write_user(input int user, input bit [33:0] rate, input bit [15:0] burst);
    access_q.push_back('{1'b1, 1'b0, 14'(user), rate, burst});
  endtask

  task automatic write_venue(input int session, input bit [33:0] rate, input bit [15:0] burst);
    access_q.push_back('{1'b1, 1'b1, 14'(session), rate, burst});
  endtask

  task automatic wait_idle();
    int quiet_cycles = 0;
    while (quiet_cycles < BK_THR_LATENCY + 4) begin
      @(posedge clk);
      if (order_q.size() == 0 && access_q.size() == 0 && !access_active) quiet_cycles++;
      else quiet_cycles = 0;
    end
  endtask

  task automatic push_order(input int user, input int session, input bit chk_ok);
    order_q.push_back('{14'(user), 6'(session), chk_ok, 1'b0, 64'd0, 1'b0});
  endtask

  function automatic bit [33:0] random_rate();
    int bits = $urandom_range(1, 34);
    bit [33:0] raw = {2'($urandom_range(0, 3)), 32'($urandom_range(0, 32'hFFFF_FFFF))};
    return (raw & 34'((35'd1 << bits) - 1)) | (34'd1 << (bits - 1));
  endfunction

  function automatic bit [15:0] random_burst();
    int bits = $urandom_range(0, 16);
    if (bits == 0) return 16'd0;
    return (16'($urandom_range(0, 65535)) & 16'((17'd1 << bits) - 1)) | 16'(17'd1 << (bits - 1));
  endfunction

  // Rate register for a whole number of orders per second
  function automatic bit [33:0] rate_of(longint unsigned per_second);
    return 34'((128'(per_second) << BK_TOKEN_FRAC_W) / BILLION);
  endfunction

  // Set up the admission bound run for one user, counted from the bucket write. The rate in
  // orders per second must not be below the rate register.
  task automatic bound_start(input int user, input longint unsigned per_second, input bit [33:0] rate,
                             input int burst);
    write_venue(BOUND_SESSION, RATE_MAX, 16'hFFFF);
    write_user(user, rate, 16'(burst));
    wait_idle();
    bound = '{1'b1, user, per_second, rate, burst, user_bkt[user].last, 0, user_bkt[user].last,
              128'(burst) * BILLION, 0, 0, 0, 0.0, 0.0, 0, -1.0e9, -1.0e9};
  endtask

  task automatic tracked_order(input bit at_valid, input bit [63:0] at_time);
    order_q.push_back('{14'(bound.user), 6'(BOUND_SESSION), 1'b1, at_valid, at_time, 1'b1});
  endtask

  // Take the first order once the bucket sits at its cap, then drain it at every slot
  task automatic bound_drain();
    tracked_order(1'b1, bound.t0 + 64'(CAP_NS));
    for (int i = 0; i < bound.burst + 4; i++) tracked_order(1'b0, 64'd0);
    wait_idle();
  endtask

  // Offer orders just before and exactly where the bucket next holds a whole token
  task automatic threshold_rounds(input longint unsigned horizon, input int max_rounds,
                                  output int rounds);
    bit [127:0] need;
    bit [63:0] target;
    bucket_t b;
    rounds = 0;
    while (user_bkt[bound.user].last - bound.t0 < horizon && rounds < max_rounds) begin
      b = user_bkt[bound.user];
      need = (128'(b.tokens) >= ONE) ? 128'd1 : (ONE - 128'(b.tokens) + 128'(b.rate) - 1) / 128'(b.rate);
      target = b.last + 64'(need);
      if ($urandom_range(0, 3) == 0 && need > 2) begin
        tracked_order(1'b1, target - 1 - (64'($urandom_range(1, 1_000_000)) % 64'(need - 2)) - 1);
      end
      if (need > 1) tracked_order(1'b1, target - 64'd1);
      tracked_order(1'b1, target);
      tracked_order(1'b0, 64'd0);
      wait_idle();
      rounds++;
      if (rounds % 250 == 0) $display("thr: %0d rounds, %0.3f s elapsed", rounds,
                                      real'(user_bkt[bound.user].last - bound.t0) / 1.0e9);
    end
  endtask

  // Slow rates across 1,000 s, drained first so the bucket starts empty
  task automatic bound_slow(input int user, input int burst);
    int rounds;
    bound_start(user, 1, rate_of(1), burst);
    bound_drain();
    threshold_rounds(THOUSAND_S, 1_000_000, rounds);
    bound_report($sformatf("1/s burst %0d, orders where tokens appear", burst), rounds);
    bound_summary($sformatf("1/s burst %0d", burst));
  endtask

  // Fast rates: orders where tokens appear, saturated demand, then forward jumps out to 1,000 s
  task automatic bound_fast(input int user, input int burst, input int saturated);
    bit [63:0] target;
    int rounds;
    longint admitted_before;
    bit [63:0] window_start;
    real grid_short;
    bound_start(user, 10_000_000, rate_of(10_000_000), burst);
    bound_drain();
    threshold_rounds(THOUSAND_S, 2000, rounds);
    bound_report($sformatf("10^7/s burst %0d, orders where tokens appear", burst), rounds);

    // Saturated demand, one order in every slot
    admitted_before = bound.admitted;
    window_start = user_bkt[user].last;
    for (int i = 0; i < saturated; i++) tracked_order(1'b0, 64'd0);
    wait_idle();
    grid_short = real'(user_bkt[user].last - window_start) / 100.0
               - real'(bound.admitted - admitted_before);
    $display("thr: 10^7/s burst %0d, %0d orders in every slot: %0d admitted over %0.3f us, %0.3f orders under rate x t",
             burst, saturated, bound.admitted - admitted_before,
             real'(user_bkt[user].last - window_start) / 1.0e3, grid_short);
    check(grid_short <= 1.0, "saturated window under rate x t by more than one order");
    bound_report($sformatf("10^7/s burst %0d, orders in every slot", burst), saturated);

    // Forward jumps, the bucket refilling to its cap each time
    bound.greedy = 1'b0;
    rounds = 0;
    while (user_bkt[user].last - bound.t0 < THOUSAND_S) begin
      target = user_bkt[user].last + 64'($urandom_range(1000, 2_000_000_000));
      tracked_order(1'b1, target);
      for (int i = 0; i < ((burst > 1) ? 40 : 2); i++) tracked_order(1'b0, 64'd0);
      wait_idle();
      rounds++;
    end
    bound_report($sformatf("10^7/s burst %0d, forward jumps", burst), rounds);
    bound_summary($sformatf("10^7/s burst %0d", burst));
  endtask

  string bound_lines[$];

  task automatic bound_report(input string name, input int rounds);
    real bound_orders;
    bound_orders = real'(bound.burst) + real'(bound.rate_ops)
                 * real'(user_bkt[bound.user].last - bound.t0) / 1.0e9;
    $display("thr: bound %s: %0d admitted over %0.3f s, burst + rate x t = %0.3f, exact-rate bucket %0d (%0d rounds)",
             name, bound.admitted, real'(user_bkt[bound.user].last - bound.t0) / 1.0e9,
             bound_orders, bound.ideal_admitted, rounds);
  endtask

  // Keep one line per corner of the rate and burst ranges for the end of the run
  task automatic bound_summary(input string name);
    string line;
    line = $sformatf("%-16s shortfall %8.6f at admissions, lag %14.12f, %0d whole order owed, excess %9.6f from the write, %9.6f over a window",
                     name, bound.worst_short, bound.worst_lag, bound.worst_owed, bound.worst_excess,
                     bound.worst_window);
    $display("thr: bound %s", line);
    bound_lines.push_back(line);
    check(bound.worst_short <= 1.0, $sformatf("worst shortfall %0.6f above one order", bound.worst_short));
  endtask

  // Orders from one user at a fixed spacing, other users filling the slots between
  task automatic spacing_run(input int spacing, input int user, input int session);
    int fill;
    write_user(user, RATE_MAX, 16'd2);
    write_venue(session, RATE_MAX >> $urandom_range(0, 2), 16'd3);
    wait_idle();
    for (int n = 0; n < 80; n++) begin
      push_order(user, session, 1'($urandom_range(0, 7) != 0));
      for (int f = 1; f < spacing / 2; f++) begin
        fill = known_users[$urandom_range(0, known_users.size() - 1)];
        if (fill == user) fill = hot_users[0];
        push_order(fill, ($urandom_range(0, 1) == 0) ? session : $urandom_range(0, 62), 1'b1);
      end
    end
    wait_idle();
  endtask

  // Saturated random traffic with table accesses, jumps and resets
  task automatic random_run(input int orders, input int access_pct, input int resets);
    int reset_at[$];
    int u;
    int s;
    for (int r = 0; r < resets; r++) reset_at.push_back($urandom_range(orders / 4, orders - 1));
    for (int n = 0; n < orders; n++) begin
      while (order_q.size() > 6) @(posedge clk);
      if (n % 5000 == 0) $display("thr: random traffic %0d of %0d orders", n, orders);
      do begin
        u = ($urandom_range(0, 9) < 6) ? hot_users[$urandom_range(0, 15)]
                                        : known_users[$urandom_range(0, known_users.size() - 1)];
      end while (!user_bkt[u].known);
      s = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(0, 62);
      order_q.push_back('{14'(u), 6'(s), 1'($urandom_range(0, 9) != 0), 1'b0, 64'd0, 1'b0});
      if ($urandom_range(0, 999) < 3) begin
        order_q[$].at_valid = 1'b1;
        case ($urandom_range(0, 3))
          0: order_q[$].at_time = time_now - 64'($urandom_range(1, 100_000));
          1: order_q[$].at_time = time_now + (64'd1 << $urandom_range(47, 50));
          default: order_q[$].at_time = time_now + 64'($urandom_range(1, 2_000_000_000));
        endcase
      end
      if (access_q.size() == 0 && $urandom_range(0, 99) < access_pct) begin
        if ($urandom_range(0, 1) == 0) begin
          u = ($urandom_range(0, 1) == 0) ? hot_users[$urandom_range(0, 15)]
                                          : known_users[$urandom_range(0, known_users.size() - 1)];
          access_q.push_back('{1'($urandom_range(0, 1)), 1'b0, 14'(u), random_rate(), random_burst()});
        end else begin
          access_q.push_back('{1'($urandom_range(0, 1)), 1'b1, 14'($urandom_range(0, 62)), random_rate(),
                               random_burst()});
        end
      end
      if (reset_at.size() > 0 && n == reset_at[0]) begin
        void'(reset_at.pop_front());
        reset_and_recover();
      end
    end
    wait_idle();
  endtask

  // Reset mid-traffic, touch the device in the first cycle after, then rewrite what was lost
  task automatic reset_and_recover();
    do_reset(1'b0);
    repeat (40) @(posedge clk);
    for (int v = 0; v < BK_SESSIONS - 1; v++) write_venue(v, random_rate(), random_burst());
    rewrite_lost();
  endtask

  task automatic rewrite_lost();
    for (int i = 0; i < BK_USERS; i++) begin
      if (!user_bkt[i].known && in_set[i]) write_user(i, random_rate(), random_burst());
    end
  endtask

  // Check the clamps on the time difference through register reads
  task automatic clamp_run(input int user);
    write_user(user, 34'd1, 16'hFFFF);
    wait_idle();
    repeat (100) push_order(user, BOUND_SESSION, 1'b1);
    wait_idle();
    order_q.push_back('{14'(user), 6'(BOUND_SESSION), 1'b0, 1'b1, time_now + (64'd1 << 50), 1'b0});
    wait_idle();
    access_q.push_back('{1'b0, 1'b0, 14'(user), 34'd0, 16'd0});
    wait_idle();
    order_q.push_back('{14'(user), 6'(BOUND_SESSION), 1'b1, 1'b1, time_now - 64'd5_000_000, 1'b0});
    repeat (3) push_order(user, BOUND_SESSION, 1'b1);
    wait_idle();
    access_q.push_back('{1'b0, 1'b0, 14'(user), 34'd0, 16'd0});
    access_q.push_back('{1'b0, 1'b1, 14'(BOUND_SESSION), 34'd0, 16'd0});
    wait_idle();
  endtask

  // Orders a few nanoseconds after a bucket write, where the refill meets the cap, then at the
  // next whole token. Rates stay above 2^20 so that a token takes at most a millisecond.
  task automatic cap_edge_run(input int user, input int random_rates);
    bit [33:0] rates[$];
    bit [15:0] bursts[4];
    bit [33:0] rate;
    bit [127:0] need;
    bucket_t b;
    rates = '{rate_of(10_000_000), RATE_MAX, 34'd1_234_567_891};
    for (int i = 0; i < random_rates; i++) begin
      rate = {2'($urandom_range(0, 3)), 32'($urandom_range(0, 32'hFFFF_FFFF))};
      rates.push_back((rate < 34'(1 << 20)) ? rate + 34'(1 << 20) : rate);
    end
    foreach (rates[r]) begin
      bursts = '{16'd1, 16'd2, 16'hFFFF, 16'($urandom_range(3, 65534))};
      foreach (bursts[n]) begin
        for (int k = 0; k <= CAP_NS + 2; k++) begin
          bound_start(user, longint'((128'(rates[r]) * BILLION + ONE - 1) / ONE), rates[r],
                      int'(bursts[n]));
          bound.greedy = 1'b0;
          tracked_order(1'b1, bound.t0 + 64'(k));
          access_q.push_back('{1'b0, 1'b0, 14'(user), 34'd0, 16'd0});
          wait_idle();
          b = user_bkt[user];
          need = (128'(b.tokens) >= ONE) ? 128'd1
                                         : (ONE - 128'(b.tokens) + 128'(b.rate) - 1) / 128'(b.rate);
          if (need > 1) tracked_order(1'b1, b.last + 64'(need - 1));
          tracked_order(1'b1, b.last + 64'(need));
          tracked_order(1'b0, 64'd0);
          wait_idle();
        end
      end
    end
  endtask

  function automatic bit [127:0] random_wide();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Drive the final step with tokens and a refill split into a random carry-save pair, half of
  // them within 2^36 of the cap, and compare with the exact sum capped
  task automatic fin_run(input int count);
    bit [127:0] tokens;
    bit [127:0] product;
    bit [127:0] cap;
    bit [127:0] total;
    bit [127:0] want;
    bit [127:0] split;
    bit [127:0] offset;
    for (int n = 0; n < count; n++) begin
      tokens = random_wide() & ((128'd1 << ($urandom_range(1, 56))) - 1);
      cap = (128'($urandom_range(0, 65535)) << BK_TOKEN_FRAC_W)
          + 128'(34'(random_wide())) * CAP_NS;
      if ($urandom_range(0, 1) == 0 && tokens <= cap + (128'd1 << 36)) begin
        offset = random_wide() & ((128'd1 << $urandom_range(0, 36)) - 1);
        product = (cap + offset > tokens) ? cap + offset - tokens : 128'd0;
        if ($urandom_range(0, 1) == 0 && product > 2 * offset) product = product - 2 * offset;
      end else begin
        product = random_wide() & ((128'd1 << ($urandom_range(0, 80))) - 1);
      end
      split = random_wide() & ((128'd1 << 81) - 1);
      @(posedge clk);
      #0.2;
      fin_tokens = tokens[55:0];
      fin_sum = split[80:0];
      fin_carry = 81'(product - split);
      fin_cap_x = cap[55:0];
      @(posedge clk);
      #0.2;
      fin_cap_y = cap[55:0];
      #0.1;
      total = tokens + product;
      want = (total >= cap) ? cap : total;
      check(fin_whole == want[55:40] && fin_frac == want[39:0] && fin_ok == (want[55:40] != 0)
            && fin_whole_less == want[55:40] - 16'd1,
            $sformatf("final step: tokens %0h refill %0h cap %0h, got %0h.%0h, want %0h.%0h",
                      tokens, product, cap, fin_whole, fin_frac, want[55:40], want[39:0]));
      if (n % 20000 == 0) $display("thr: final step %0d of %0d operand sets", n, count);
    end
  endtask

  // Test sequence
  initial begin
    void'($urandom(SEED));
    $display("thr: seed %0d", SEED);
    for (int i = 0; i < BK_USERS; i++) user_bkt[i].known = 1'b0;
    for (int i = 0; i < RING; i++) begin
      start_ring[i].valid = 1'b0;
      recent_users[i] = -1;
    end
    ing_thr_start = 1'b0;
    ing_thr_chk_valid = 1'b0;
    csr_bkt_req = 1'b0;
    time_base_ns = 64'd0;
    do_reset(1'b1);

    // Program the buckets
    $display("thr: writing bucket table");
    for (int i = 0; i < 16; i++) hot_users[i] = 14'($urandom_range(0, BK_USERS - 1));
    for (int i = 0; i < 1500; i++) known_users.push_back($urandom_range(0, BK_USERS - 1));
    known_users.push_back(0);
    known_users.push_back(BK_USERS - 1);
    foreach (hot_users[i]) in_set[hot_users[i]] = 1'b1;
    foreach (known_users[i]) in_set[known_users[i]] = 1'b1;
    for (int v = 0; v < BK_SESSIONS - 1; v++) write_venue(v, random_rate(), random_burst());
    foreach (hot_users[i]) write_user(hot_users[i], random_rate(), random_burst());
    foreach (known_users[i]) write_user(known_users[i], random_rate(), random_burst());
    write_user(hot_users[0], RATE_MAX, 16'd8);
    wait_idle();
    $display("thr: table written, %0d checks so far", passed);

    // Venue buckets cleared by reset admit nothing
    idle_pct = 0;
    do_reset(1'b0);
    for (int i = 0; i < 8; i++) push_order(known_users[8 + i], i, 1'b1);
    wait_idle();
    for (int v = 0; v < BK_SESSIONS - 1; v++) write_venue(v, random_rate(), random_burst());
    rewrite_lost();
    wait_idle();

    // Same user at every pipeline spacing, across refills
    for (int spacing = 2; spacing <= 12; spacing += 2) begin
      $display("thr: back-to-back orders %0d cycles apart", spacing);
      spacing_run(spacing, hot_users[1 + spacing / 2], spacing / 2);
    end

    // Clamps of the time difference
    $display("thr: time base jumps, forward past the clamp and backward");
    write_venue(BOUND_SESSION, RATE_MAX, 16'hFFFF);
    clamp_run(hot_users[10]);

    // Final step on its own
    $display("thr: final step on random and near-cap operands");
    fin_run(40000);

    // Refill reaching the cap just after a write
    $display("thr: orders where the refill meets the cap");
    cap_edge_run(hot_users[11], 12);

    // Admission bound at both ends of the rate and burst ranges
    $display("thr: admission bound at 1 order/s, burst 1");
    bound_slow(16000, 1);
    $display("thr: admission bound at 1 order/s, burst 65535");
    bound_slow(16001, 65535);
    $display("thr: admission bound at 10^7 orders/s, burst 1");
    bound_fast(16002, 1, 3000);
    $display("thr: admission bound at 10^7 orders/s, burst 65535");
    bound_fast(16003, 65535, 4000);
    foreach (bound_lines[i]) $display("thr: bound %s", bound_lines[i]);

    // Saturated random traffic, then with idle slots
    $display("thr: saturated random traffic with table accesses");
    idle_pct = 0;
    random_run(60000, 8, 2);
    $display("thr: random traffic with idle slots");
    idle_pct = 30;
    random_run(10000, 20, 1);

    $display("thr: %0d decisions, %0d admitted, %0d table accesses, longest access wait %0d cycles",
             decisions, admits, access_waits, worst_wait);
    check(worst_wait <= ACK_BOUND, "access wait bound");
    $display("thr: %0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
