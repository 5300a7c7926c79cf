// bk_rtx unit testbench

`timescale 1ns / 1ps

module tb_rtx;

  import "DPI-C" function int tb_rtx_errors();
  import "DPI-C" function void tb_rtx_exit(input int code);

  localparam int SESSIONS = 64;
  localparam int SUM_LATENCY = 8;
  localparam int MAX_SEG = 9000;
  localparam int CNT_RTO_EXPIRIES = 3;
  localparam longint unsigned CLOCK_G = 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic [63:0] time_clock_ns;
  logic [383:0] cfg_ses_part_base;
  logic [447:0] cfg_ses_part_size;
  logic [2047:0] cfg_ses_min_rto_ns;
  logic [2047:0] cfg_ses_max_rto_ns;
  logic [7:0] cfg_data_retries;
  logic [2047:0] trx_snd_wnd;
  logic ing_rtx_wr_valid;
  wire rtx_ing_wr_ready;
  logic [5:0] ing_rtx_wr_session;
  logic [12:0] ing_rtx_wr_row;
  logic [12:0] ing_rtx_wr_next_row;
  logic [1:0] ing_rtx_wr_lane;
  logic [2:0] ing_rtx_wr_words;
  logic [255:0] ing_rtx_wr_data;
  wire rtx_ing_free_valid;
  wire [5:0] rtx_ing_free_session;
  wire [31:0] rtx_ing_free_seq;
  logic tx_rtx_seg_valid;
  wire rtx_tx_seg_ready;
  logic [5:0] tx_rtx_seg_session;
  logic [31:0] tx_rtx_seg_seq;
  logic [13:0] tx_rtx_seg_len;
  logic tx_rtx_seg_cancel;
  wire rtx_tx_sum_valid;
  wire [15:0] rtx_tx_sum;
  wire rtx_tx_row_valid;
  logic tx_rtx_row_ready;
  wire [255:0] rtx_tx_row_data;
  wire [4:0] rtx_tx_row_skip;
  wire rtx_tx_row_last;
  logic sch_rtx_commit_valid;
  logic [5:0] sch_rtx_commit_session;
  logic [31:0] sch_rtx_commit_seq;
  logic [13:0] sch_rtx_commit_len;
  logic sch_rtx_commit_retx;
  logic sch_rtx_commit_fin;
  logic trx_rtx_ack_valid;
  logic [5:0] trx_rtx_ack_session;
  logic [31:0] trx_rtx_ack_seq;
  logic trx_rtx_zero_valid;
  wire rtx_sch_rewind_valid;
  wire [5:0] rtx_sch_rewind_session;
  wire [63:0] rtx_sch_probe;
  wire rtx_con_giveup_valid;
  wire [5:0] rtx_con_giveup_session;
  logic con_init_valid;
  logic [5:0] con_init_session;
  logic [31:0] con_init_iss1;
  logic con_clear_valid;
  logic [5:0] con_clear_session;
  wire rtx_cnt_valid;
  wire [5:0] rtx_cnt_session;
  wire [3:0] rtx_cnt_id;
  wire [13:0] rtx_cnt_amount;

  bk_rtx dut (.*);

  // Settings per session
  int part_base[SESSIONS];
  int part_size[SESSIONS];
  int unsigned min_rto[SESSIONS];
  int unsigned max_rto[SESSIONS];
  int unsigned snd_wnd[SESSIONS];

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      cfg_ses_part_base[6*s+:6] = part_base[s][5:0];
      cfg_ses_part_size[7*s+:7] = part_size[s][6:0];
      cfg_ses_min_rto_ns[32*s+:32] = min_rto[s];
      cfg_ses_max_rto_ns[32*s+:32] = max_rto[s];
      trx_snd_wnd[32*s+:32] = snd_wnd[s];
    end
  end

  // Results
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("  FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Stream model: every byte by stream offset
  bit open_m[SESSIONS];
  int unsigned iss1_m[SESSIONS];
  byte unsigned stream_m[SESSIONS][$];
  int unsigned wr_m[SESSIONS];
  int unsigned una_m[SESSIONS];
  int unsigned max_m[SESSIONS];
  int unsigned free_m[SESSIONS];

  function automatic int unsigned size_bytes(int s);
    return part_size[s] * 4096;
  endfunction

  function automatic int unsigned abs_of(int s, int unsigned offset);
    return part_base[s] * 4096 + (offset % size_bytes(s));
  endfunction

  function automatic int unsigned round_row(int unsigned offset);
    return offset & ~32'd31;
  endfunction

  // Ones'-complement sum of a stream range, first byte high
  function automatic bit [15:0] model_sum(int s, int unsigned first, int unsigned len);
    longint unsigned acc = 0;
    for (int unsigned i = 0; i < len; i++) begin
      if (i % 2 == 0) acc += longint'(stream_m[s][first+i]) << 8;
      else acc += longint'(stream_m[s][first+i]);
    end
    while (acc >> 16 != 0) acc = (acc & 64'hFFFF) + (acc >> 16);
    return acc[15:0];
  endfunction

  function automatic bit [15:0] zero_class(bit [15:0] value);
    return (value == 16'hFFFF) ? 16'h0000 : value;
  endfunction

  // Control of the random traffic
  bit rnd_write_en = 0;
  bit rnd_read_en = 0;
  bit rnd_commit_en = 0;
  bit rnd_ack_en = 0;
  int rnd_sessions[$];
  int row_ready_pct = 80;
  int cancel_per_mille = 5;
  int cancel_requests = 0;
  longint unsigned time_step = 2;

  // Directed requests
  typedef struct {
    int s;
    int unsigned offset;
    int unsigned len;
    bit retx;
  } span_t;

  int write_session = -1;
  int unsigned write_left = 0;
  span_t read_q[$];
  span_t commit_q[$];
  span_t ack_q[$];

  // Reads in flight
  typedef struct {
    int s;
    int unsigned first;
    int unsigned len;
    int unsigned accepted;
    int rows_seen;
    int nrows;
  } seg_t;

  seg_t sum_wait_q[$];
  seg_t row_wait_q[$];
  int unsigned sums_checked = 0;
  int unsigned rows_checked = 0;
  int unsigned cancels = 0;

  // Timer event log
  typedef struct {
    int s;
    int unsigned at;
    bit giveup;
  } tmr_evt_t;
  tmr_evt_t tmr_log[$];

  // Pending write
  int pend_s;
  int pend_words;
  byte unsigned pend_bytes[32];

  task automatic drive_idle();
    ing_rtx_wr_valid = 1'b0;
    tx_rtx_seg_valid = 1'b0;
    tx_rtx_seg_cancel = 1'b0;
    tx_rtx_row_ready = 1'b0;
    sch_rtx_commit_valid = 1'b0;
    trx_rtx_ack_valid = 1'b0;
    trx_rtx_zero_valid = 1'b0;
    con_init_valid = 1'b0;
    con_clear_valid = 1'b0;
    ing_rtx_wr_session = '0;
    ing_rtx_wr_row = '0;
    ing_rtx_wr_next_row = '0;
    ing_rtx_wr_lane = '0;
    ing_rtx_wr_words = 3'd1;
    ing_rtx_wr_data = '0;
    tx_rtx_seg_session = '0;
    tx_rtx_seg_seq = '0;
    tx_rtx_seg_len = 14'd1;
    sch_rtx_commit_session = '0;
    sch_rtx_commit_seq = '0;
    sch_rtx_commit_len = '0;
    sch_rtx_commit_retx = 1'b0;
    sch_rtx_commit_fin = 1'b0;
    trx_rtx_ack_session = '0;
    trx_rtx_ack_seq = '0;
    con_init_session = '0;
    con_init_iss1 = '0;
    con_clear_session = '0;
  endtask

  // Start a write of 1 to 4 words if the partition has room
  task automatic try_write(input int s, input int words);
    int unsigned offset;
    int unsigned abs0;
    int row;
    int lo_row;
    int hi_row;
    if (!open_m[s]) return;
    if (wr_m[s] + words * 8 - free_m[s] > size_bytes(s)) return;
    offset = wr_m[s];
    abs0 = abs_of(s, offset);
    row = abs0 >> 5;
    lo_row = part_base[s] * 128;
    hi_row = (part_base[s] + part_size[s]) * 128;
    pend_s = s;
    pend_words = words;
    ing_rtx_wr_data = '0;
    for (int i = 0; i < words * 8; i++) begin
      pend_bytes[i] = 8'($urandom);
      ing_rtx_wr_data[8*i+:8] = pend_bytes[i];
    end
    for (int i = words * 8; i < 32; i++) ing_rtx_wr_data[8*i+:8] = 8'($urandom);
    ing_rtx_wr_valid = 1'b1;
    ing_rtx_wr_session = 6'(s);
    ing_rtx_wr_row = 13'(row);
    ing_rtx_wr_next_row = 13'((row + 1 == hi_row) ? lo_row : row + 1);
    ing_rtx_wr_lane = 2'((abs0 >> 3) & 3);
    ing_rtx_wr_words = 3'(words);
  endtask

  // Handshakes are decided at the falling edge: what is driven now and ready now transfer at the next rising edge
  bit wr_fired = 0;
  bit seg_fired = 0;

  task automatic step_writer();
    int words;
    if (wr_fired) begin
      ing_rtx_wr_valid = 1'b0;
      wr_fired = 0;
    end
    if (!ing_rtx_wr_valid) begin
      if (write_session >= 0 && write_left > 0) begin
        words = 1 + $urandom % 4;
        if (words * 8 > write_left) words = write_left / 8;
        try_write(write_session, words);
      end else if (rnd_write_en && rnd_sessions.size() > 0 && $urandom % 4 != 0) begin
        try_write(rnd_sessions[$urandom%rnd_sessions.size()], 1 + $urandom % 4);
      end
    end
    if (ing_rtx_wr_valid && rtx_ing_wr_ready) begin
      for (int i = 0; i < pend_words * 8; i++) stream_m[pend_s].push_back(pend_bytes[i]);
      wr_m[pend_s] += pend_words * 8;
      if (pend_s == write_session) write_left -= pend_words * 8;
      wr_fired = 1;
    end
  endtask

  // Pick a random range inside [una, wr), biased to the awkward cases
  function automatic bit pick_range(input int s, output int unsigned first,
                                    output int unsigned len);
    int unsigned lo = una_m[s];
    int unsigned hi = wr_m[s];
    int unsigned last;
    if (!open_m[s] || hi <= lo) return 0;
    case ($urandom % 4)
      0: first = lo;
      1: first = lo + ($urandom % (hi - lo)) | 1;
      default: first = lo + $urandom % (hi - lo);
    endcase
    if (first >= hi) first = hi - 1;
    case ($urandom % 4)
      0: last = hi;
      1: begin
        last = round_row(first + 32 + $urandom % (hi - first));
        if (last > hi || last <= first) last = hi;
      end
      default: last = first + 1 + $urandom % (hi - first);
    endcase
    if (last - first > MAX_SEG) last = first + 1 + $urandom % MAX_SEG;
    len = last - first;
    return 1;
  endfunction

  task automatic step_reader();
    seg_t seg;
    int unsigned first;
    int unsigned len;
    int s;
    bit [15:0] expect_sum;
    // Sums in order
    if (rtx_tx_sum_valid) begin
      if (sum_wait_q.size() == 0) begin
        check(0, "sum with no read outstanding");
      end else begin
        seg = sum_wait_q.pop_front();
        check(cycle - seg.accepted <= SUM_LATENCY, $sformatf("sum latency %0d", cycle - seg.accepted
              ));
        expect_sum = model_sum(seg.s, seg.first, seg.len);
        check(zero_class(rtx_tx_sum) == zero_class(expect_sum), $sformatf(
              "sum s%0d [%0d,+%0d) got %04h want %04h",
              seg.s,
              seg.first,
              seg.len,
              rtx_tx_sum,
              expect_sum
              ));
        sums_checked++;
      end
    end
    // Cancel the oldest read now and then
    tx_rtx_seg_cancel = 1'b0;
    if (row_wait_q.size() > 0 && (cancel_requests > 0 || $urandom % 1000 < cancel_per_mille)) begin
      if (cancel_requests > 0) cancel_requests--;
      tx_rtx_seg_cancel = 1'b1;
      void'(row_wait_q.pop_front());
      cancels++;
    end
    tx_rtx_row_ready = !tx_rtx_seg_cancel && ($urandom % 100 < row_ready_pct);
    // Rows of the oldest read
    if (rtx_tx_row_valid && tx_rtx_row_ready) begin
      if (row_wait_q.size() == 0) begin
        check(0, "row with no read outstanding");
      end else begin
        bit row_ok;
        int unsigned skip;
        int unsigned base_off;
        seg = row_wait_q[0];
        skip = (seg.rows_seen == 0) ? seg.first % 32 : 0;
        base_off = round_row(seg.first) + 32 * seg.rows_seen;
        row_ok = (rtx_tx_row_skip == 5'(skip)) &&
            (rtx_tx_row_last == (seg.rows_seen == seg.nrows - 1));
        for (int b = skip; b < 32; b++) begin
          if (base_off + b < seg.first + seg.len) begin
            if (rtx_tx_row_data[8*b+:8] != stream_m[seg.s][base_off+b]) row_ok = 0;
          end
        end
        check(row_ok, $sformatf(
              "row %0d of s%0d [%0d,+%0d) skip %0d last %0d",
              seg.rows_seen,
              seg.s,
              seg.first,
              seg.len,
              rtx_tx_row_skip,
              rtx_tx_row_last
              ));
        rows_checked++;
        row_wait_q[0].rows_seen++;
        if (rtx_tx_row_last) void'(row_wait_q.pop_front());
      end
    end
    // Next request
    if (seg_fired) begin
      tx_rtx_seg_valid = 1'b0;
      seg_fired = 0;
    end
    if (!tx_rtx_seg_valid && row_wait_q.size() < 2) begin
      if (read_q.size() > 0) begin
        tx_rtx_seg_valid = 1'b1;
        tx_rtx_seg_session = 6'(read_q[0].s);
        tx_rtx_seg_seq = iss1_m[read_q[0].s] + read_q[0].offset;
        tx_rtx_seg_len = 14'(read_q[0].len);
        void'(read_q.pop_front());
      end else if (rnd_read_en && rnd_sessions.size() > 0 && $urandom % 8 == 0) begin
        s = rnd_sessions[$urandom%rnd_sessions.size()];
        if (pick_range(s, first, len)) begin
          tx_rtx_seg_valid = 1'b1;
          tx_rtx_seg_session = 6'(s);
          tx_rtx_seg_seq = iss1_m[s] + first;
          tx_rtx_seg_len = 14'(len);
        end
      end
    end
    // Segment handshake
    if (tx_rtx_seg_valid && rtx_tx_seg_ready) begin
      seg.s = tx_rtx_seg_session;
      seg.first = tx_rtx_seg_seq - iss1_m[seg.s];
      seg.len = tx_rtx_seg_len;
      seg.accepted = cycle;
      seg.rows_seen = 0;
      seg.nrows = (seg.first % 32 + seg.len + 31) / 32;
      sum_wait_q.push_back(seg);
      row_wait_q.push_back(seg);
      seg_fired = 1;
    end
  endtask

  task automatic send_commit(input int s, input int unsigned offset, input int unsigned len,
                             input bit retx);
    sch_rtx_commit_valid = 1'b1;
    sch_rtx_commit_session = 6'(s);
    sch_rtx_commit_seq = iss1_m[s] + offset;
    sch_rtx_commit_len = 14'(len);
    sch_rtx_commit_retx = retx;
    sch_rtx_commit_fin = 1'b0;
    if (offset + len > max_m[s]) max_m[s] = offset + len;
  endtask

  int unsigned last_ack_cycle[SESSIONS];

  task automatic send_ack(input int s, input int unsigned offset);
    last_ack_cycle[s] = cycle;
    trx_rtx_ack_valid = 1'b1;
    trx_rtx_ack_session = 6'(s);
    trx_rtx_ack_seq = iss1_m[s] + offset;
    if (offset > una_m[s]) una_m[s] = (offset > max_m[s]) ? max_m[s] : offset;
  endtask

  // An ACK covers only what was committed a few cycles ago, as a peer's would
  localparam int ACK_AGE = 4;
  int unsigned max_hist[ACK_AGE][SESSIONS];

  task automatic step_events();
    int s;
    int unsigned len;
    int unsigned offset;
    int unsigned ackable;
    for (int age = ACK_AGE - 1; age > 0; age--) max_hist[age] = max_hist[age-1];
    max_hist[0] = max_m;
    sch_rtx_commit_valid = 1'b0;
    sch_rtx_commit_fin = 1'b0;
    trx_rtx_ack_valid = 1'b0;
    trx_rtx_zero_valid = 1'b0;
    if (commit_q.size() > 0) begin
      send_commit(commit_q[0].s, commit_q[0].offset, commit_q[0].len, commit_q[0].retx);
      void'(commit_q.pop_front());
    end else if (rnd_commit_en && rnd_sessions.size() > 0 && $urandom % 6 == 0) begin
      s = rnd_sessions[$urandom%rnd_sessions.size()];
      if (open_m[s] && $urandom % 5 == 0 && max_m[s] > una_m[s]) begin
        offset = una_m[s] + $urandom % (max_m[s] - una_m[s]);
        len = 1 + $urandom % (max_m[s] - offset);
        send_commit(s, offset, len, 1'b1);
      end else if (open_m[s] && wr_m[s] > max_m[s]) begin
        len = 1 + $urandom % (wr_m[s] - max_m[s]);
        if (len > 1460) len = 1460;
        send_commit(s, max_m[s], len, 1'b0);
      end
    end
    if (ack_q.size() > 0) begin
      send_ack(ack_q[0].s, ack_q[0].offset);
      void'(ack_q.pop_front());
    end else if (rnd_ack_en && rnd_sessions.size() > 0 && $urandom % 7 == 0) begin
      s = rnd_sessions[$urandom%rnd_sessions.size()];
      ackable = max_hist[ACK_AGE-1][s];
      if (open_m[s] && ackable > una_m[s]) begin
        offset = una_m[s] + 1 + $urandom % (ackable - una_m[s]);
        if ($urandom % 50 == 0 && ackable == max_m[s]) offset = max_m[s] + 1 + $urandom % 40;
        send_ack(s, offset);
      end
    end
  endtask

  // Watch free-space and timer outputs
  task automatic step_monitor();
    int s;
    int unsigned offset;
    if (rtx_ing_free_valid) begin
      bit ok;
      s = rtx_ing_free_session;
      offset = rtx_ing_free_seq - iss1_m[s];
      ok = open_m[s] && offset % 32 == 0 && offset <= una_m[s] && offset >= free_m[s];
      foreach (row_wait_q[i]) if (row_wait_q[i].s == s && offset > row_wait_q[i].first) ok = 0;
      if (tx_rtx_seg_valid && tx_rtx_seg_session == 6'(s) && offset > tx_rtx_seg_seq - iss1_m[s])
        ok = 0;
      check(ok, $sformatf(
            "free base s%0d offset %0d una %0d last %0d", s, offset, una_m[s], free_m[s]));
      free_m[s] = offset;
    end
    if (rtx_cnt_valid) begin
      check(
          rtx_cnt_id == 4'(CNT_RTO_EXPIRIES) && rtx_cnt_amount == 14'd1 &&
                (rtx_sch_rewind_valid || rtx_con_giveup_valid),
          "expiry count event");
    end
    if (rtx_sch_rewind_valid) tmr_log.push_back('{rtx_sch_rewind_session, cycle, 1'b0});
    if (rtx_con_giveup_valid) tmr_log.push_back('{rtx_con_giveup_session, cycle, 1'b1});
  endtask

  // One testbench cycle, driven between clock edges
  bit engine_on = 0;
  always @(negedge clk) begin
    if (engine_on && rst_n) begin
      con_init_valid  = 1'b0;
      con_clear_valid = 1'b0;
      step_monitor();
      step_reader();
      step_writer();
      step_events();
      time_clock_ns = time_clock_ns + time_step;
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Session life
  task automatic open_session(input int s, input int base, input int size, input int unsigned iss1);
    @(negedge clk);
    #0.1;
    init_now(s, base, size, iss1);
  endtask

  task automatic init_now(input int s, input int base, input int size, input int unsigned iss1);
    part_base[s] = base;
    part_size[s] = size;
    open_m[s] = 1;
    iss1_m[s] = iss1;
    stream_m[s].delete();
    wr_m[s] = 0;
    una_m[s] = 0;
    max_m[s] = 0;
    free_m[s] = 0;
    con_init_valid = 1'b1;
    con_init_session = 6'(s);
    con_init_iss1 = iss1;
    @(negedge clk);
    #0.1;
    con_init_valid = 1'b0;
  endtask

  task automatic close_session(input int s);
    @(negedge clk);
    #0.1;
    open_m[s] = 0;
    con_clear_valid = 1'b1;
    con_clear_session = 6'(s);
    @(negedge clk);
    #0.1;
    con_clear_valid = 1'b0;
  endtask

  task automatic write_bytes(input int s, input int unsigned nbytes);
    if (nbytes % 8 != 0) $fatal(1, "rtx: writes are whole words");
    write_session = s;
    write_left = nbytes;
    while (write_left > 0) @(negedge clk);
    @(negedge clk);
    write_session = -1;
  endtask

  task automatic drain_reads();
    while (read_q.size() > 0 || tx_rtx_seg_valid || sum_wait_q.size() > 0 || row_wait_q.size() > 0) begin
      @(negedge clk);
    end
    wait_cycles(10);
  endtask

  task automatic read_range(input int s, input int unsigned first, input int unsigned len);
    read_q.push_back('{s, first, len, 1'b0});
  endtask

  task automatic commit_new(input int s, input int unsigned len);
    commit_q.push_back('{s, max_m[s], len, 1'b0});
    while (commit_q.size() > 0) @(negedge clk);
    wait_cycles(ACK_AGE);
  endtask

  task automatic ack_to(input int s, input int unsigned offset);
    ack_q.push_back('{s, offset, 0, 1'b0});
    while (ack_q.size() > 0) @(negedge clk);
  endtask

  // Commit and acknowledge everything written
  task automatic settle(input int s);
    while (max_m[s] < wr_m[s]) begin
      commit_new(s, (wr_m[s] - max_m[s] > 1460) ? 1460 : wr_m[s] - max_m[s]);
    end
    ack_to(s, max_m[s]);
    wait_cycles(12);
  endtask

  // Reset in the middle of whatever runs
  task automatic mid_reset();
    bit quiet = 1;
    engine_on = 0;
    #0.3;
    rst_n = 1'b0;
    drive_idle();
    repeat (4) begin
      @(posedge clk);
      #0.1;
      if (rtx_tx_sum_valid || rtx_tx_row_valid || rtx_ing_free_valid || rtx_sch_rewind_valid ||
          rtx_con_giveup_valid || rtx_sch_probe != 0)
        quiet = 0;
    end
    check(quiet, "outputs quiet in reset");
    for (int s = 0; s < SESSIONS; s++) begin
      open_m[s] = 0;
      stream_m[s].delete();
    end
    sum_wait_q.delete();
    row_wait_q.delete();
    read_q.delete();
    commit_q.delete();
    ack_q.delete();
    tmr_log.delete();
    write_session = -1;
    write_left = 0;
    wr_fired = 0;
    seg_fired = 0;
    @(negedge clk);
    rst_n = 1'b1;
    engine_on = 1;
    #0.1;
    init_now(3, 8, 1, $urandom);
  endtask

  // Timer model, RFC 6298 with integer shifts
  longint unsigned m_srtt;
  longint unsigned m_var;
  longint unsigned m_rto;
  bit m_measured;

  function automatic longint unsigned clamp_rto(input longint unsigned value, input int s);
    longint unsigned capped = (value > max_rto[s]) ? max_rto[s] : value;
    return (capped < min_rto[s]) ? min_rto[s] : capped;
  endfunction

  task automatic model_sample(input int s, input longint unsigned rtt);
    longint unsigned delta;
    if (!m_measured) begin
      m_srtt = rtt;
      m_var = rtt / 2;
      m_measured = 1;
    end else begin
      delta  = (m_srtt > rtt) ? m_srtt - rtt : rtt - m_srtt;
      m_var  = m_var - m_var / 4 + delta / 4;
      m_srtt = m_srtt - m_srtt / 8 + rtt / 8;
    end
    m_rto = clamp_rto(m_srtt + ((4 * m_var > CLOCK_G) ? 4 * m_var : CLOCK_G), s);
  endtask

  task automatic check_estimate(input int s, input string what);
    wait_cycles(12);
    check(
        dut.u_tmr.rtx_srtt_q[s] == 32'(m_srtt) && dut.u_tmr.rtx_rttvar_q[s] == 32'(m_var) &&
              dut.u_tmr.rtx_rto_q[s] == 32'(m_rto),
        $sformatf(
        "%s: srtt %0d/%0d rttvar %0d/%0d rto %0d/%0d",
        what,
        dut.u_tmr.rtx_srtt_q[s],
        m_srtt,
        dut.u_tmr.rtx_rttvar_q[s],
        m_var,
        dut.u_tmr.rtx_rto_q[s],
        m_rto
        ));
  endtask

  // Move the free-running clock with it held still between moves
  task automatic set_time(input longint unsigned value);
    @(negedge clk);
    #0.1;
    time_clock_ns = value;
  endtask

  // Expect an expiry exactly when the clock reaches the deadline
  task automatic expect_expiry(input int s, input longint unsigned deadline, input bit giveup,
                               input string what);
    int unsigned set_at;
    tmr_log.delete();
    set_time(deadline - 1);
    wait_cycles(20);
    check(tmr_log.size() == 0, {what, ": nothing before the deadline"});
    set_time(deadline);
    set_at = cycle;
    wait_cycles(12);
    check(
        tmr_log.size() == 1 && tmr_log[0].s == s && tmr_log[0].giveup == giveup &&
              tmr_log[0].at - set_at <= 8,
        $sformatf(
        "%s: one %s within 8 cycles (%0d events)",
        what,
        giveup ? "give-up" : "rewind",
        tmr_log.size()
        ));
    tmr_log.delete();
  endtask

  // Directed: ranges in one small partition, ISS just below the wrap
  task automatic test_basic();
    $display("rtx: basic reads, odd starts, sequence wrap");
    open_session(0, 0, 1, 32'hFFFF_FF9B);
    write_bytes(0, 200);
    read_range(0, 0, 200);
    read_range(0, 1, 199);
    read_range(0, 31, 2);
    read_range(0, 32, 32);
    read_range(0, 33, 1);
    read_range(0, 100, 100);
    read_range(0, 7, 150);
    drain_reads();

    // Cancel two reads in a row before their sums are out
    cancel_per_mille = 0;
    read_range(0, 3, 100);
    read_range(0, 40, 90);
    while (row_wait_q.size() < 2) @(negedge clk);
    cancel_requests = 2;
    while (cancel_requests > 0) @(negedge clk);
    check(sum_wait_q.size() == 2, "both cancelled reads still owe their sums");
    read_range(0, 1, 150);
    drain_reads();
    cancel_per_mille = 5;
  endtask

  // Rows must keep up with the transmitter, one row per four cycles at least
  task automatic test_row_rate();
    int unsigned started;
    int unsigned rows;
    $display("rtx: row rate with the transmitter always ready");
    row_ready_pct = 100;
    cancel_per_mille = 0;
    write_bytes(0, 3000);
    read_range(0, 205, 2900);
    while (row_wait_q.size() == 0 || row_wait_q[0].rows_seen == 0) @(negedge clk);
    started = cycle;
    rows = row_wait_q[0].nrows;
    while (row_wait_q.size() > 0) @(negedge clk);
    $display("rtx: %0d rows streamed in %0d cycles", rows, cycle - started);
    check(cycle - started <= 4 * rows, $sformatf("%0d rows took %0d cycles", rows, cycle - started
          ));
    drain_reads();
    row_ready_pct = 80;
    cancel_per_mille = 5;
    settle(0);
  endtask

  // DR-1: a resend ending at the written end on a row boundary, after the partition has wrapped
  task automatic test_dr1_row_end();
    $display("rtx: DR-1 resend ending on a row boundary at the written end");
    open_session(1, 1, 3, 32'h1234_5670);
    for (int lap = 0; lap < 4; lap++) begin
      write_bytes(1, 3000 + lap * 8);
      settle(1);
    end
    write_bytes(1, 64 - (wr_m[1] % 32) + 64);
    read_range(1, wr_m[1] - 64, 64);
    read_range(1, wr_m[1] - 63, 63);
    read_range(1, wr_m[1] - 96, 96);
    read_range(1, una_m[1], wr_m[1] - una_m[1]);
    drain_reads();
    settle(1);
  endtask

  // DR-1: resend from a mid-row una with the partition full
  task automatic test_dr1_full();
    int unsigned room;
    $display("rtx: DR-1 resend from mid-row una, partition full");
    write_bytes(1, 4000);
    commit_new(1, wr_m[1] - max_m[1]);
    ack_to(1, una_m[1] + 1237);
    wait_cycles(12);
    room = size_bytes(1) - (wr_m[1] - free_m[1]);
    check(free_m[1] == round_row(una_m[1]), $sformatf(
          "free base %0d at una's row, una %0d", free_m[1], una_m[1]));
    write_bytes(1, room & ~32'd7);
    check(wr_m[1] - free_m[1] == size_bytes(1), "partition full");
    read_range(1, una_m[1], MAX_SEG);
    read_range(1, una_m[1] + 1, 1460);
    read_range(1, wr_m[1] - MAX_SEG, MAX_SEG);
    read_range(1, una_m[1], 32 - una_m[1] % 32);
    drain_reads();
    commit_new(1, wr_m[1] - max_m[1]);
    read_range(1, wr_m[1] - 9000, 9000);
    drain_reads();
    settle(1);
  endtask

  // DR-6: an ACK mid-resend must not free the rows still being read
  task automatic test_dr6();
    int unsigned start;
    int unsigned freed;
    $display("rtx: DR-6 ACK during a resend, orders waiting");
    open_session(2, 4, 2, 32'h0000_0010);
    write_bytes(2, 8192 - 32);
    commit_new(2, 4000);
    commit_new(2, 4160);
    ack_to(2, 100);
    wait_cycles(12);
    start = una_m[2];
    row_ready_pct = 5;
    cancel_per_mille = 0;
    read_range(2, start, 4000);
    while (row_wait_q.size() == 0) @(negedge clk);
    wait_cycles(30);
    ack_to(2, 6000);
    wait_cycles(20);
    freed = free_m[2];
    check(freed <= round_row(start), $sformatf(
          "free base %0d held at the resend start %0d", freed, start));
    write_session = 2;
    write_left = 4000;
    wait_cycles(200);
    check(write_left > 0 && wr_m[2] - round_row(start) <= size_bytes(2),
          "writes stop short of the resend");
    row_ready_pct = 80;
    while (row_wait_q.size() > 0) @(negedge clk);
    while (write_left > 0) @(negedge clk);
    @(negedge clk);
    write_session = -1;
    check(free_m[2] == round_row(6000), "free base moves to una after the resend");
    cancel_per_mille = 5;
    settle(2);
    close_session(2);
  endtask

  // Random traffic on several partitions
  task automatic test_random(input int cycles, input bit with_reset);
    if (with_reset) $display("rtx: random traffic for %0d cycles with a reset", cycles);
    else $display("rtx: random traffic for %0d cycles", cycles);
    rnd_sessions.delete();
    open_session(3, 8, 1, $urandom);
    open_session(4, 9, 3, 32'hFFFF_F000 + ($urandom % 4096));
    open_session(5, 12, 2, $urandom);
    open_session(6, 14, 4, 32'hFFFF_FFF0);
    open_session(7, 18, 1, 32'h7FFF_FFF8);
    rnd_sessions = '{3, 4, 5, 6, 7};
    rnd_write_en = 1;
    rnd_read_en = 1;
    rnd_commit_en = 1;
    rnd_ack_en = 1;
    if (with_reset) begin
      wait_cycles(cycles / 2 + $urandom % 100);
      $display("rtx: reset in mid-traffic at cycle %0d", cycle);
      mid_reset();
      // Session 3 opened in the first cycle after reset, writes follow at once
      open_session(4, 9, 3, 32'hFFFF_FFF8);
      open_session(5, 12, 2, $urandom);
      open_session(6, 14, 4, $urandom);
      open_session(7, 18, 1, $urandom);
      wait_cycles(cycles / 2);
    end else begin
      wait_cycles(cycles);
    end
    rnd_write_en = 0;
    rnd_read_en  = 0;
    drain_reads();
    rnd_commit_en = 0;
    rnd_ack_en = 0;
    foreach (rnd_sessions[i]) settle(rnd_sessions[i]);
    foreach (rnd_sessions[i]) begin
      check(free_m[rnd_sessions[i]] == round_row(una_m[rnd_sessions[i]]),
            "free base settles at una's row");
      close_session(rnd_sessions[i]);
    end
    check(tmr_log.size() == 0 && rtx_sch_probe == 64'd0, "no expiry or probe in random traffic");
    rnd_sessions.delete();
  endtask

  // The whole buffer as one partition
  task automatic test_full_buffer();
    $display("rtx: 256 KiB partition, two laps");
    for (int s = 0; s < SESSIONS; s++) if (open_m[s]) close_session(s);
    open_session(9, 0, 64, 32'hFFFE_0000);
    rnd_sessions = '{9};
    rnd_read_en = 1;
    rnd_commit_en = 1;
    rnd_ack_en = 1;
    write_bytes(9, 300 * 1024);
    rnd_read_en = 0;
    drain_reads();
    rnd_commit_en = 0;
    rnd_ack_en = 0;
    settle(9);
    write_bytes(9, 262144 - 64);
    commit_new(9, 1000);
    ack_to(9, una_m[9] + 501);
    wait_cycles(12);
    write_bytes(9, (size_bytes(9) - (wr_m[9] - free_m[9])) & ~32'd7);
    read_range(9, una_m[9], MAX_SEG);
    read_range(9, wr_m[9] - 4097, 4097);
    drain_reads();
    settle(9);
    close_session(9);
    rnd_sessions.delete();
  endtask

  // RTO: initial value, expiry, backoff, Karn, samples, restart, give-up
  task automatic test_rto();
    int s = 10;
    longint unsigned now;
    longint unsigned sent;
    $display("rtx: RTO samples, backoff and give-up");
    time_step = 0;
    cfg_data_retries = 8'd3;
    min_rto[s] = 10_000;
    max_rto[s] = 2_000_000_000;
    snd_wnd[s] = 65535;
    open_session(s, 20, 1, 32'hFFFF_FFFF);
    m_measured = 0;
    m_srtt = 0;
    m_var = 0;
    m_rto = clamp_rto(1_000_000_000, s);
    check(dut.u_tmr.rtx_rto_q[s] == 32'(m_rto), "initial RTO is one second");
    write_bytes(s, 3000);

    // Initial RTO expires and doubles
    now = time_clock_ns + 1000;
    set_time(now);
    commit_new(s, 100);
    wait_cycles(10);
    expect_expiry(s, now + m_rto, 0, "first expiry");
    now   = now + m_rto;
    m_rto = clamp_rto(2 * m_rto, s);
    check(dut.u_tmr.rtx_rto_q[s] == 32'(m_rto), "RTO doubled after expiry");

    // A resend's commit restarts the timer and drops the timing (Karn), so its ACK gives no sample
    now += 500;
    set_time(now);
    commit_q.push_back('{s, 0, 100, 1'b1});
    wait_cycles(10);
    expect_expiry(s, now + m_rto, 0, "expiry restarted by a resend's commit");
    now   = now + m_rto;
    m_rto = clamp_rto(2 * m_rto, s);
    set_time(now + 5000);
    ack_to(s, 100);
    wait_cycles(12);
    check(!dut.u_tmr.rtx_measured_q[s] && dut.u_tmr.rtx_rto_q[s] == 32'(m_rto),
          "no sample from a resend");
    now += 5000;
    tmr_log.delete();
    set_time(now + 3 * m_rto);
    wait_cycles(20);
    check(tmr_log.size() == 0, "no expiry with nothing outstanding");
    now += 3 * m_rto;

    // First and later samples
    sent = now + 100;
    set_time(sent);
    commit_new(s, 200);
    wait_cycles(8);
    set_time(sent + 40_000);
    ack_to(s, 300);
    model_sample(s, 40_000);
    check_estimate(s, "first sample");
    now  = sent + 40_000;
    sent = now + 10;
    set_time(sent);
    commit_new(s, 300);
    wait_cycles(8);
    set_time(sent + 7_000);
    ack_to(s, 450);
    wait_cycles(8);
    set_time(sent + 25_000);
    ack_to(s, 600);
    model_sample(s, 25_000);
    check_estimate(s, "second sample");
    now = sent + 25_000;

    // Restart on a partial ACK, then expire from the restart
    max_rto[s] = 300_000;
    sent = now + 10;
    set_time(sent);
    commit_new(s, 100);
    wait_cycles(8);
    set_time(sent + 1000);
    ack_to(s, 650);
    wait_cycles(8);
    expect_expiry(s, sent + 1000 + m_rto, 0, "expiry after partial ACK");
    now   = sent + 1000 + m_rto;
    m_rto = clamp_rto(2 * m_rto, s);
    check(dut.u_tmr.rtx_rto_q[s] == 32'(m_rto), "second backoff");
    expect_expiry(s, now + m_rto, 0, "backed-off expiry");
    now   = now + m_rto;
    m_rto = clamp_rto(2 * m_rto, s);
    check(dut.u_tmr.rtx_rto_q[s] == 32'(m_rto) && m_rto == 300_000, "backoff capped at max RTO");
    expect_expiry(s, now + m_rto, 1, "give-up after the retry limit");
    now = now + m_rto;
    set_time(now + 10 * m_rto);
    wait_cycles(20);
    check(tmr_log.size() == 0, "silent after give-up");
    now = now + 10 * m_rto;
    close_session(s);

    // A tiny sample is clamped to the minimum RTO
    min_rto[s] = 10_000;
    max_rto[s] = 1_000_000_000;
    open_session(s, 20, 1, 32'h0000_0100);
    m_measured = 0;
    m_rto = clamp_rto(1_000_000_000, s);
    write_bytes(s, 64);
    sent = now + 10;
    set_time(sent);
    commit_new(s, 64);
    wait_cycles(8);
    set_time(sent + 100);
    ack_to(s, 64);
    model_sample(s, 100);
    check_estimate(s, "sample clamped to min RTO");
    check(m_rto == 10_000, "model floor");
    set_time(sent + 200);
    close_session(s);
    cfg_data_retries = 8'd8;
  endtask

  // Persist: zero window, nothing outstanding, data queued
  task automatic test_persist();
    int s = 11;
    longint unsigned now;
    int unsigned set_at;
    $display("rtx: persist timer and probes");
    time_step  = 0;
    min_rto[s] = 10_000;
    max_rto[s] = 1_000_000_000;
    snd_wnd[s] = 65535;
    open_session(s, 21, 1, 32'hABCD_0000);
    m_measured = 0;
    write_bytes(s, 504);
    now = time_clock_ns + 10;
    set_time(now);
    commit_new(s, 100);
    wait_cycles(8);
    snd_wnd[s] = 0;
    set_time(now + 10_000);
    ack_to(s, 100);
    model_sample(s, 10_000);
    check_estimate(s, "sample before persist");
    now = now + 10_000;
    set_time(now + m_rto - 1);
    wait_cycles(20);
    check(rtx_sch_probe[s] == 1'b0, "no probe before the persist timeout");
    set_time(now + m_rto);
    set_at = cycle;
    while (!rtx_sch_probe[s] && cycle - set_at < 20) @(negedge clk);
    check(rtx_sch_probe[s] && cycle - set_at <= 8, "probe raised at the persist timeout");
    now   = now + m_rto;
    m_rto = clamp_rto(2 * m_rto, s);
    check(dut.u_tmr.rtx_rto_q[s] == 32'(m_rto), "persist backoff");
    wait_cycles(10);
    check(rtx_sch_probe[s] == 1'b1, "probe held until it commits");
    commit_new(s, 1);
    wait_cycles(6);
    check(rtx_sch_probe[s] == 1'b0, "probe dropped on its commit");
    set_time(now + 3000);
    ack_to(s, 101);
    model_sample(s, 3000);
    check_estimate(s, "probe sample");
    now = now + 3000;
    set_time(now + m_rto);
    set_at = cycle;
    while (!rtx_sch_probe[s] && cycle - set_at < 20) @(negedge clk);
    check(rtx_sch_probe[s] && cycle - set_at <= 8, "second probe after the new RTO");
    snd_wnd[s] = 4096;
    wait_cycles(12);
    check(rtx_sch_probe[s] == 1'b0, "probe dropped when the window opens");

    // An armed persist timer is dropped when the window opens before it fires
    snd_wnd[s] = 0;
    now = now + m_rto + 10;
    set_time(now);
    wait_cycles(12);
    check(dut.u_tmr.rtx_mode_q[s] == 2'd2, "persist armed again");
    snd_wnd[s] = 100;
    wait_cycles(12);
    set_time(now + 4 * m_rto);
    wait_cycles(20);
    check(rtx_sch_probe[s] == 1'b0 && dut.u_tmr.rtx_mode_q[s] == 2'd0,
          "persist disarmed by an open window");
    close_session(s);
  endtask

  // Zero window with nothing queued: neither a persist timer nor a probe.
  // The ISS keeps twice the written end below 2^31, so that a queued-data
  // test that adds instead of subtracting would see data queued here.
  task automatic test_persist_idle();
    int s = 13;
    longint unsigned now;
    $display("rtx: zero window with nothing queued");
    time_step  = 0;
    min_rto[s] = 10_000;
    max_rto[s] = 1_000_000_000;
    snd_wnd[s] = 65535;
    open_session(s, 23, 1, 32'h1000_0000);
    write_bytes(s, 104);
    now = time_clock_ns + 10;
    set_time(now);
    commit_new(s, 104);
    wait_cycles(8);
    snd_wnd[s] = 0;
    set_time(now + 10_000);
    ack_to(s, 104);
    wait_cycles(20);
    check(dut.u_tmr.rtx_mode_q[s] != 2'd2, "no persist timer with nothing queued");
    set_time(now + 10_000 + 4_000_000);
    wait_cycles(40);
    check(rtx_sch_probe[s] == 1'b0, "no probe with nothing queued");
    snd_wnd[s] = 65535;
    close_session(s);
  endtask

  // An ACK of everything around the expiry: applied first, no rewind after it
  task automatic test_ack_at_rewind();
    int s = 12;
    longint unsigned sent;
    int unsigned ack_at;
    bit late;
    $display("rtx: ACK in the cycles around a rewind");
    time_step  = 0;
    min_rto[s] = 10_000;
    max_rto[s] = 10_000;
    snd_wnd[s] = 65535;
    for (int offset = -6; offset <= 6; offset++) begin
      open_session(s, 22, 1, $urandom);
      write_bytes(s, 256);
      sent = time_clock_ns + 10;
      set_time(sent);
      commit_new(s, 256);
      wait_cycles(10);
      tmr_log.delete();
      if (offset < 0) begin
        set_time(sent + 10_000);
        wait_cycles(-offset - 1);
        ack_q.push_back('{s, 256, 0, 1'b0});
      end else begin
        ack_q.push_back('{s, 256, 0, 1'b0});
        wait_cycles(offset);
        set_time(sent + 10_000);
      end
      while (ack_q.size() > 0) @(negedge clk);
      wait_cycles(30);
      ack_at = last_ack_cycle[s];
      late   = 0;
      foreach (tmr_log[i]) if (tmr_log[i].at > ack_at) late = 1;
      check(!late && tmr_log.size() <= 1 && dut.rtx_una_q[s] == iss1_m[s] + 256, $sformatf(
            "ACK at expiry offset %0d: %0d rewinds", offset, tmr_log.size()));
      close_session(s);
      set_time(sent + 20_000);
    end
  endtask

  // Commit our FIN at the end of the committed data
  task automatic commit_fin(input int s, input bit again);
    while (commit_q.size() > 0) @(negedge clk);
    @(negedge clk);
    #0.1;
    sch_rtx_commit_valid = 1'b1;
    sch_rtx_commit_session = 6'(s);
    sch_rtx_commit_seq = iss1_m[s] + max_m[s];
    sch_rtx_commit_len = 14'd0;
    sch_rtx_commit_retx = again;
    sch_rtx_commit_fin = 1'b1;
    @(negedge clk);
    #0.1;
    sch_rtx_commit_valid = 1'b0;
    sch_rtx_commit_fin = 1'b0;
    wait_cycles(ACK_AGE);
  endtask

  // FIN under the RTO: it holds the timer past the data's ACK, is sent again, and gives up
  task automatic test_fin();
    int s = 13;
    longint unsigned now;
    longint unsigned rto;
    $display("rtx: FIN held by the RTO across a sequence wrap");
    time_step = 0;
    cfg_data_retries = 8'd3;
    min_rto[s] = 20_000;
    max_rto[s] = 60_000;
    snd_wnd[s] = 65535;
    open_session(s, 23, 1, 32'hFFFF_FF40);
    write_bytes(s, 192);
    now = time_clock_ns + 10;
    set_time(now);
    commit_new(s, 192);
    commit_fin(s, 0);
    check(dut.rtx_fin_q[s] && dut.u_tmr.rtx_mode_q[s] == 2'd1, "FIN commit seen, timer running");

    // The data's ACK (wrapped to 0x00000000) moves una and leaves the timer running for the FIN
    now += 1000;
    set_time(now);
    ack_to(s, 192);
    wait_cycles(8);
    check(dut.rtx_una_q[s] == 32'h0000_0000 && dut.u_tmr.rtx_mode_q[s] == 2'd1,
          $sformatf("ACK of the data keeps the FIN timed (una %08x mode %0d)", dut.rtx_una_q[s],
                    dut.u_tmr.rtx_mode_q[s]));
    rto = 20_000;
    expect_expiry(s, now + rto, 0, "FIN expiry from the data's ACK");
    now += rto;
    rto = 40_000;
    check(dut.u_tmr.rtx_rto_q[s] == 32'(rto), "RTO doubled after the FIN expiry");

    // The FIN sent again restarts the timer, and its own ACK, one beyond the data, stops it
    now += 300;
    set_time(now);
    commit_fin(s, 1);
    expect_expiry(s, now + rto, 0, "expiry restarted by the FIN sent again");
    now += rto;
    rto = 60_000;
    check(dut.u_tmr.rtx_rto_q[s] == 32'(rto), "RTO capped after the second FIN expiry");
    now += 300;
    set_time(now);
    commit_fin(s, 1);
    set_time(now + 2000);
    ack_to(s, 193);
    wait_cycles(8);
    check(dut.rtx_una_q[s] == 32'h0000_0000 && dut.u_tmr.rtx_mode_q[s] == 2'd0 &&
              dut.u_tmr.rtx_retry_q[s] == 8'd0,
          "FIN's ACK stops the timer and leaves una at the end of the data");
    tmr_log.delete();
    set_time(now + 10 * rto);
    wait_cycles(20);
    check(tmr_log.size() == 0, "no expiry once the FIN is acknowledged");
    now += 10 * rto;
    close_session(s);

    // A FIN that is never acknowledged reaches the retry limit
    min_rto[s] = 20_000;
    max_rto[s] = 20_000;
    open_session(s, 23, 1, 32'h0000_1000);
    write_bytes(s, 64);
    set_time(now);
    commit_new(s, 64);
    ack_to(s, 64);
    wait_cycles(8);
    check(dut.u_tmr.rtx_mode_q[s] == 2'd0, "timer idle with everything acknowledged");
    now += 100;
    set_time(now);
    commit_fin(s, 0);
    expect_expiry(s, now + 20_000, 0, "first FIN expiry");
    now += 20_000;
    commit_fin(s, 1);
    expect_expiry(s, now + 20_000, 0, "second FIN expiry");
    now += 20_000;
    commit_fin(s, 1);
    expect_expiry(s, now + 20_000, 1, "give-up on the FIN at the retry limit");
    now += 20_000;
    set_time(now + 100);
    close_session(s);
    cfg_data_retries = 8'd8;
  endtask

  // Send a zero-window answer for one cycle, with ack = una
  task automatic send_zero(input int s);
    @(negedge clk);
    #0.1;
    trx_rtx_zero_valid = 1'b1;
    trx_rtx_ack_session = 6'(s);
  endtask

  // Send the probe byte at una again
  task automatic resend_probe(input int s);
    commit_q.push_back('{s, una_m[s], 1, 1'b1});
    while (commit_q.size() > 0) @(negedge clk);
    wait_cycles(ACK_AGE);
  endtask

  // Zero-window answers restart the retry count of the running timer and let its next expiry
  // pass uncounted, so a session whose probes are answered never gives up at any limit.
  // Unanswered probes, or duplicate ACKs in an open window, reach the limit.
  task automatic test_zero_answer(input int limit);
    int s = 15;
    longint unsigned now;
    longint unsigned rto;
    $display("rtx: zero-window answers at a retry limit of %0d", limit);
    time_step = 0;
    cfg_data_retries = 8'(limit);
    min_rto[s] = 20_000;
    max_rto[s] = 80_000;
    snd_wnd[s] = 65535;
    open_session(s, 24, 1, 32'h7000_0000);
    write_bytes(s, 64);

    // Take an RTT sample, so that the RTO starts at the floor and backs off from there
    now = time_clock_ns + 10;
    set_time(now);
    commit_new(s, 8);
    now += 1000;
    set_time(now);
    ack_to(s, 8);
    wait_cycles(20);
    now += 100;
    set_time(now);
    commit_new(s, 1);
    snd_wnd[s] = 0;
    rto = 20_000;
    check(dut.u_tmr.rtx_rto_q[s] == 32'(rto), "RTO at the floor before the probe");
    send_zero(s);
    wait_cycles(10);

    // Answer every probe for twice the limit of expiries, and more
    for (int i = 0; i < 2 * limit + 2; i++) begin
      expect_expiry(s, now + rto, 0, $sformatf("answered probe %0d", i));
      now += rto;
      rto = (2 * rto > 80_000) ? 80_000 : 2 * rto;
      check(dut.u_tmr.rtx_retry_q[s] == 8'd0 && !dut.u_tmr.rtx_answered_q[s], $sformatf(
            "expiry %0d after an answer is not counted (count %0d)", i, dut.u_tmr.rtx_retry_q[s]));
      now += 100;
      set_time(now);
      resend_probe(s);
      send_zero(s);
      wait_cycles(10);
      check(dut.u_tmr.rtx_retry_q[s] == 8'd0 && dut.u_tmr.rtx_answered_q[s] &&
                dut.u_tmr.rtx_rto_q[s] == 32'(rto) && dut.u_tmr.rtx_mode_q[s] == 2'd1,
            $sformatf("answer %0d restarts the count and keeps the backoff (count %0d, RTO %0d)", i,
                      dut.u_tmr.rtx_retry_q[s], dut.u_tmr.rtx_rto_q[s]));
    end

    // Duplicate ACKs at una in an open window leave the count, so after the expiry of the last
    // answered probe the limit of expiries gives up
    snd_wnd[s] = 65535;
    for (int i = 0; i <= limit; i++) begin
      expect_expiry(s, now + rto, i == limit, $sformatf("expiry %0d with duplicate ACKs only", i));
      now += rto;
      rto = (2 * rto > 80_000) ? 80_000 : 2 * rto;
      if (i < limit) begin
        check(dut.u_tmr.rtx_retry_q[s] == 8'(i), $sformatf(
              "count %0d after expiry %0d (count %0d)", i, i, dut.u_tmr.rtx_retry_q[s]));
        now += 100;
        set_time(now);
        resend_probe(s);
        ack_to(s, una_m[s]);
        wait_cycles(10);
        check(dut.u_tmr.rtx_retry_q[s] == 8'(i) && !dut.u_tmr.rtx_answered_q[s], $sformatf(
              "duplicate ACK leaves the count at %0d (count %0d)", i, dut.u_tmr.rtx_retry_q[s]));
      end
    end
    set_time(now + 100);
    close_session(s);
    cfg_data_retries = 8'd8;
    snd_wnd[s] = 65535;
  endtask

  // Move the answer across the expiry of a session whose count is 1. An answer applied first
  // lets the expiry pass uncounted, and one applied after it leaves the flag for the next.
  task automatic test_zero_answer_race();
    int s = 15;
    longint unsigned now;
    int first = 0;
    int second = 0;
    $display("rtx: zero-window answer in the cycles around an expiry");
    time_step = 0;
    cfg_data_retries = 8'd3;
    min_rto[s] = 20_000;
    max_rto[s] = 20_000;
    for (int offset = 0; offset < 14; offset++) begin
      snd_wnd[s] = 65535;
      open_session(s, 24, 1, $urandom);
      write_bytes(s, 64);
      now = time_clock_ns + 10;
      set_time(now);
      commit_new(s, 1);
      snd_wnd[s] = 0;
      expect_expiry(s, now + 20_000, 0, "unanswered expiry");
      now += 20_100;
      set_time(now);
      resend_probe(s);
      tmr_log.delete();
      set_time(now + 20_000);
      wait_cycles(offset);
      send_zero(s);
      wait_cycles(20);
      if (dut.u_tmr.rtx_answered_q[s]) second++;
      else first++;
      check(tmr_log.size() == 1 && !tmr_log[0].giveup && dut.u_tmr.rtx_retry_q[s] == 8'd0,
            $sformatf("answer %0d cycles after the deadline: %0d events, count %0d", offset,
                      tmr_log.size(), dut.u_tmr.rtx_retry_q[s]));
      now += 20_000;
      set_time(now + 100);
      close_session(s);
    end
    $display("rtx: %0d answers applied before the expiry, %0d after it", first, second);
    check(first > 0 && second > 0, "answers fall on both sides of the expiry");
    cfg_data_retries = 8'd8;
    snd_wnd[s] = 65535;
  endtask

  // A resend committed after the ACK that covers it leaves the timer stopped, so the next new
  // segment gets a full RTO from its own commit
  task automatic test_late_resend();
    int s = 15;
    longint unsigned now;
    $display("rtx: resend committed after its ACK");
    time_step = 0;
    min_rto[s] = 10_000;
    max_rto[s] = 10_000;
    snd_wnd[s] = 65535;
    open_session(s, 25, 1, 32'h3770_0000);
    write_bytes(s, 512);
    now = time_clock_ns + 10;
    set_time(now);
    commit_new(s, 256);
    now += 9_000;
    set_time(now);
    ack_to(s, 256);
    commit_q.push_back('{s, 0, 256, 1'b1});
    while (commit_q.size() > 0) @(negedge clk);
    wait_cycles(10);
    check(dut.u_tmr.rtx_mode_q[s] == 2'd0, $sformatf("timer stopped after the late resend (mode %0d)",
                                                      dut.u_tmr.rtx_mode_q[s]));
    now += 5_000;
    set_time(now);
    commit_new(s, 256);
    expect_expiry(s, now + 10_000, 0, "new segment gets a full RTO");
    now += 10_000;
    set_time(now + 50);
    ack_to(s, 512);
    close_session(s);

    // The same for a FIN sent again after the ACK of the FIN
    open_session(s, 25, 1, 32'h3770_8000);
    write_bytes(s, 64);
    now += 100;
    set_time(now);
    commit_new(s, 64);
    commit_fin(s, 0);
    set_time(now + 500);
    ack_to(s, 65);
    commit_fin(s, 1);
    wait_cycles(10);
    check(dut.u_tmr.rtx_mode_q[s] == 2'd0, "timer stopped after a FIN sent again past its ACK");
    tmr_log.delete();
    set_time(now + 50_000);
    wait_cycles(20);
    check(tmr_log.size() == 0, "no expiry for an acknowledged FIN");
    close_session(s);
  endtask

  // RTO floor at both ends of its range, 10 us and 1 s
  task automatic test_rto_floor();
    int s = 14;
    longint unsigned now;
    $display("rtx: RTO floor of 10 us and of 1 s");
    time_step = 0;
    min_rto[s] = 10_000;
    max_rto[s] = 10_000;
    snd_wnd[s] = 65535;
    // Settle the range for a cycle, because a setting changed after the falling edge is
    // sampled at the next one
    wait_cycles(1);
    open_session(s, 24, 1, 32'h1234_5678);
    check(dut.u_tmr.rtx_rto_q[s] == 32'd10_000, "initial RTO clamped to 10 us");
    write_bytes(s, 64);
    now = time_clock_ns + 10;
    set_time(now);
    commit_new(s, 64);
    expect_expiry(s, now + 10_000, 0, "expiry at 10 us");
    check(dut.u_tmr.rtx_rto_q[s] == 32'd10_000, "backoff held at a 10 us ceiling");
    now += 10_000;
    set_time(now + 50);
    ack_to(s, 64);
    now += 50;
    close_session(s);

    min_rto[s] = 1_000_000_000;
    max_rto[s] = 3_000_000_000;
    open_session(s, 24, 1, 32'h1234_5678);
    write_bytes(s, 128);
    now += 10;
    set_time(now);
    commit_new(s, 64);
    wait_cycles(8);
    set_time(now + 700);
    ack_to(s, 64);
    wait_cycles(12);
    check(dut.u_tmr.rtx_measured_q[s] && dut.u_tmr.rtx_rto_q[s] == 32'd1_000_000_000,
          $sformatf("700 ns sample raised to the 1 s floor (rto %0d)", dut.u_tmr.rtx_rto_q[s]));
    now += 800;
    set_time(now);
    commit_new(s, 64);
    expect_expiry(s, now + 1_000_000_000, 0, "expiry at 1 s");
    now += 1_000_000_000;
    check(dut.u_tmr.rtx_rto_q[s] == 32'd2_000_000_000, "backoff from the 1 s floor to 2 s");
    expect_expiry(s, now + 2_000_000_000, 0, "expiry at 2 s");
    now += 2_000_000_000;
    check(dut.u_tmr.rtx_rto_q[s] == 32'd3_000_000_000, "backoff capped at 3 s");
    set_time(now + 50);
    ack_to(s, 128);
    close_session(s);
  endtask

  // Count the cycles in which an ACK's lookup meets a commit that starts timing its session
  int timed_meet = 0;
  always @(posedge clk) begin
    if (rst_n && dut.rtx_ack_v_k1 && dut.u_tmr.rtx_timed_start &&
        dut.u_tmr.rtx_cmt_session_e == dut.rtx_ack_ses_k1) begin
      timed_meet++;
    end
  end

  // An ACK of old data two cycles behind a commit that starts timing new data, after Karn's rule
  // dropped the last timing, must not be taken as covering the new timed segment
  task automatic test_timed_commit_ack();
    int s = 16;
    longint unsigned now;
    int meet_before;
    $display("rtx: ACK of old data beside the commit that starts timing");
    time_step = 0;
    min_rto[s] = 10_000;
    max_rto[s] = 1_000_000_000;
    snd_wnd[s] = 65535;
    open_session(s, 28, 1, 32'h0000_1000);
    m_measured = 0;
    m_rto = clamp_rto(1_000_000_000, s);
    write_bytes(s, 1000);

    // Time bytes 0 to 200, then resend the start so that the timing is dropped
    now = time_clock_ns + 10;
    set_time(now);
    commit_new(s, 200);
    commit_q.push_back('{s, 0, 100, 1'b1});
    while (commit_q.size() > 0) @(negedge clk);
    wait_cycles(8);
    check(!dut.u_tmr.rtx_timed_q[s], "resend dropped the timing");

    // Commit bytes 200 to 500 and acknowledge up to 200 two cycles later
    now += 1000;
    set_time(now);
    meet_before = timed_meet;
    commit_q.push_back('{s, 200, 300, 1'b0});
    @(negedge clk);
    @(negedge clk);
    #0.1;
    ack_q.push_back('{s, 200, 0, 1'b0});
    while (ack_q.size() > 0) @(negedge clk);
    wait_cycles(12);
    check(timed_meet == meet_before + 1, "the ACK's lookup met the commit that starts timing");
    check(dut.u_tmr.rtx_timed_q[s] && !dut.u_tmr.rtx_measured_q[s],
          "no sample from an ACK short of the newly timed segment");

    // The ACK of the timed segment gives its own sample
    set_time(now + 30_000);
    ack_to(s, 500);
    model_sample(s, 30_000);
    check_estimate(s, "sample of the segment timed beside the ACK");
    set_time(now + 30_100);
    settle(s);
    close_session(s);
  endtask

  initial begin
    $display("rtx: start");
    drive_idle();
    time_clock_ns = 64'd1_000;
    cfg_data_retries = 8'd8;
    for (int s = 0; s < SESSIONS; s++) begin
      part_base[s] = 0;
      part_size[s] = 1;
      min_rto[s] = 1_000_000_000;
      max_rto[s] = 1_000_000_000;
      snd_wnd[s] = 65535;
      open_m[s] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    engine_on = 1;
    test_basic();
    test_row_rate();
    test_dr1_row_end();
    test_dr1_full();
    test_dr6();
    test_random(12000, 0);
    test_random(12000, 1);
    test_full_buffer();
    test_rto();
    test_persist();
    test_persist_idle();
    test_ack_at_rewind();
    test_fin();
    test_rto_floor();
    test_late_resend();
    test_timed_commit_ack();
    test_zero_answer(3);
    test_zero_answer(1);
    test_zero_answer_race();
    $display("rtx: %0d sums, %0d rows checked, %0d cancels", sums_checked, rows_checked, cancels);
    if (tb_rtx_errors() != 0) $display("rtx: %0d checker assertions failed", tb_rtx_errors());
    failed += tb_rtx_errors();
    $display("rtx: %0d passed, %0d failed", passed, failed);
    tb_rtx_exit(failed != 0 ? 1 : 0);
  end

  // Stop a hung run
  initial begin
    #(2 * 4_000_000);
    $display("rtx: timeout");
    $display("rtx: %0d passed, %0d failed", passed, failed + tb_rtx_errors() + 1);
    tb_rtx_exit(1);
  end

endmodule
