// Batch assembly

module bk_bat (
    input  wire          clk,
    input  wire          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Deadlines are 24-bit offsets of the clock
    input  wire [  63:0] time_clock_ns,
    // verilator lint_on UNUSEDSIGNAL
    input  wire          ing_bat_valid,
    input  wire [   5:0] ing_bat_session,
    input  wire          ing_bat_flush,
    input  wire [   8:0] ing_bat_len,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  63:0] ing_bat_arrival_ns,
    // verilator lint_on UNUSEDSIGNAL
    input  wire          csr_cmd_valid,
    input  wire [   5:0] csr_cmd_session,
    input  wire [   2:0] csr_cmd_code,
    input  wire [1279:0] cfg_ses_cutoff_ns,
    input  wire [1023:0] cfg_ses_order_limit,
    input  wire [ 895:0] con_mss,
    input  wire          con_init_valid,
    input  wire [   5:0] con_init_session,
    input  wire [  31:0] con_init_iss1,
    input  wire          con_clear_valid,
    input  wire [   5:0] con_clear_session,
    output reg           bat_sch_valid,
    output reg  [   5:0] bat_sch_session,
    output reg  [  31:0] bat_sch_closed_seq,
    output wire [  63:0] bat_con_empty,
    // early header emission
    output reg           bat_sch_erl_valid,
    output reg  [   5:0] bat_sch_erl_session,
    input  wire          sch_bat_erl_grant,
    output reg           bat_sch_lat_valid,
    output reg  [   5:0] bat_sch_lat_session,
    output reg  [  13:0] bat_sch_lat_len
);

  // verilator lint_off UNUSEDPARAM
  // Shared include files hold more names than one unit uses
  `include "bk_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "bk_pick.vh"

  localparam integer DL_W = 24;
  // Widen the early window by 1 ns, because the candidates are registered before the pick
  localparam [DL_W-1:0] EARLY_NS = BK_BAT_EARLY_NS[DL_W-1:0] + 1'b1;
  localparam [DL_W-1:0] EARLY_SINCE = {DL_W{1'b0}} - EARLY_NS;
  localparam integer STEP_W = 16;

  integer i;

  // Advance a registered difference by the clock's step
  // Select the incremented upper bits by the carry of the low add, to keep the step off a long carry
  function automatic [DL_W-1:0] bat_advance;
    input [DL_W-1:0] base;
    input [STEP_W-1:0] step;
    reg [STEP_W:0] low;
    reg [DL_W-STEP_W-1:0] high_inc;
    begin
      low = {1'b0, base[STEP_W-1:0]} + {1'b0, step};
      high_inc = base[DL_W-1:STEP_W] + 1'b1;
      bat_advance[STEP_W-1:0] = low[STEP_W-1:0];
      bat_advance[DL_W-1:STEP_W] = low[STEP_W] ? high_inc : base[DL_W-1:STEP_W];
    end
  endfunction

  // Keep the open batch of each session
  reg bat_open_q[0:BK_SESSIONS-1];
  reg [BK_MSS_W-1:0] bat_bytes_q[0:BK_SESSIONS-1];
  reg [BK_OLIMIT_W-1:0] bat_orders_q[0:BK_SESSIONS-1];
  reg [DL_W-1:0] bat_dl_q[0:BK_SESSIONS-1];
  reg [BK_SEQ_W-1:0] bat_end_q[0:BK_SESSIONS-1];
  reg [BK_SEQ_W-1:0] bat_closed_q[0:BK_SESSIONS-1];
  reg [BK_SESSIONS-1:0] bat_pend_q;

  // Take the event and its session settings
  // bk_ing registers the event at its output, so it is used here as it arrives
  // and the session settings are selected in the same cycle.
  wire bat_v_e1 = ing_bat_valid;
  wire bat_flush_e1 = ing_bat_flush;
  wire [5:0] bat_ses_e1 = ing_bat_session;
  wire [BK_SESSIONS-1:0] bat_sel_e1 = {{(BK_SESSIONS - 1) {1'b0}}, ing_bat_valid} << ing_bat_session;
  wire [8:0] bat_len_e1 = ing_bat_len;
  wire [DL_W-1:0] bat_arr_e1 = ing_bat_arrival_ns[DL_W-1:0];
  wire [BK_CUTOFF_W-1:0] bat_cut_e1 = cfg_ses_cutoff_ns[ing_bat_session*BK_CUTOFF_W+:BK_CUTOFF_W];
  wire [BK_MSS_W-1:0] bat_mss_e1 = con_mss[ing_bat_session*BK_MSS_W+:BK_MSS_W];
  wire [BK_OLIMIT_W-1:0] bat_limit_e1 =
      cfg_ses_order_limit[ing_bat_session*BK_OLIMIT_W+:BK_OLIMIT_W];

  // Split an order at whole multiples of the MSS
  wire [BK_MSS_W+1:0] bat_len_x = {7'd0, bat_len_e1};
  wire [BK_MSS_W+1:0] bat_mss1_x = {2'b00, bat_mss_e1};
  wire [BK_MSS_W+1:0] bat_mss2_x = {1'b0, bat_mss_e1, 1'b0};
  wire bat_one_e1 = bat_len_x < bat_mss1_x;
  wire bat_two_e1 = bat_len_x < bat_mss2_x;

  // Take the whole part and the remainder
  wire [8:0] bat_mss1_e1 = bat_mss_e1[8:0];
  wire [8:0] bat_mss2_e1 = {bat_mss_e1[7:0], 1'b0};
  wire [8:0] bat_fullm_e1 = bat_one_e1 ? 9'd0 : bat_two_e1 ? bat_mss1_e1 : bat_mss2_e1;
  wire [8:0] bat_rem_e1 = bat_one_e1 ? bat_len_e1 :
      bat_two_e1 ? bat_len_e1 - bat_mss1_e1 : bat_len_e1 - bat_mss2_e1;

  // Add the cutoff
  wire [DL_W-1:0] bat_dl_e1 = bat_arr_e1 + {4'd0, bat_cut_e1};

  // Keep each deadline's distance from the clock of the cycle before
  wire [DL_W-1:0] bat_now = time_clock_ns[DL_W-1:0];
  reg [DL_W-1:0] bat_now_q;
  reg [DL_W-1:0] bat_since_q[0:BK_SESSIONS-1];

  // Take the clock's step from the low bits alone, which holds for an increment below 65,536 ns
  wire [STEP_W-1:0] bat_step = bat_now[STEP_W-1:0] - bat_now_q[STEP_W-1:0];

  // Compare every deadline with the clock
  reg [BK_SESSIONS-1:0] bat_tmr;
  reg [BK_SESSIONS-1:0] bat_near;
  reg [BK_SESSIONS-1:0] bat_cmd_flush;
  reg [DL_W-1:0] bat_since;
  reg [DL_W-1:0] bat_adv[0:BK_SESSIONS-1];

  always @(*) begin
    for (i = 0; i < BK_SESSIONS; i = i + 1) begin
      bat_since = bat_advance(bat_since_q[i], bat_step);
      bat_adv[i] = bat_since;
      bat_tmr[i] = bat_open_q[i] & !bat_since[DL_W-1];
      bat_near[i] = bat_since[DL_W-1] & (bat_since >= EARLY_SINCE);
      bat_cmd_flush[i] = csr_cmd_valid & (csr_cmd_code == BK_CMD_FLUSH) & (csr_cmd_session == i[5:0]);
    end
  end

  // Place the event in its session's batch
  wire bat_open_e2 = bat_open_q[bat_ses_e1];
  wire [BK_MSS_W-1:0] bat_bytes_e2 = bat_bytes_q[bat_ses_e1];
  wire [BK_OLIMIT_W-1:0] bat_orders_e2 = bat_orders_q[bat_ses_e1];
  wire [BK_SEQ_W-1:0] bat_end_e2 = bat_end_q[bat_ses_e1];
  wire bat_stop_e2 = bat_tmr[bat_ses_e1] | bat_cmd_flush[bat_ses_e1];
  wire [BK_MSS_W-1:0] bat_sum_e2 = bat_bytes_e2 + {5'd0, bat_len_e1};

  // Take the room the order leaves in the batch in one three-way difference,
  // whose sign tells the fit. A negative room fits no batch.
  wire [BK_MSS_W+1:0] bat_left_e2 = {2'b00, bat_mss_e1} - {2'b00, bat_bytes_e2} - {7'd0, bat_len_e1};
  wire bat_fits_e2 = !bat_left_e2[BK_MSS_W+1];
  wire bat_fills_e2 = bat_left_e2 == {(BK_MSS_W + 2) {1'b0}};

  // Compare each session's order count with its limit before the session select
  reg [BK_SESSIONS-1:0] bat_limit_hit;

  always @(*) begin
    for (i = 0; i < BK_SESSIONS; i = i + 1) begin
      bat_limit_hit[i] = (cfg_ses_order_limit[i*BK_OLIMIT_W+:BK_OLIMIT_W] != {BK_OLIMIT_W{1'b0}}) &
          ((bat_orders_q[i] + 1'b1) == cfg_ses_order_limit[i*BK_OLIMIT_W+:BK_OLIMIT_W]);
    end
  end
  wire bat_join_e2 = bat_open_e2 & bat_fits_e2;
  wire [BK_OLIMIT_W-1:0] bat_orders1_e2 = bat_orders_e2 + 1'b1;
  wire [BK_SEQ_W-1:0] bat_endl_e2 = bat_end_e2 + {23'd0, bat_len_e1};
  wire [BK_SEQ_W-1:0] bat_endf_e2 = bat_end_e2 + {23'd0, bat_fullm_e1};
  // Subtract the arrival ahead of the session's cutoff, so that the session
  // select meets one subtract and the step's add
  wire [DL_W-1:0] bat_aged_e1 = bat_now_q - bat_arr_e1;
  wire [DL_W-1:0] bat_base_e2 = bat_aged_e1 - {4'd0, bat_cut_e1};
  wire [DL_W-1:0] bat_since_e2 = bat_advance(bat_base_e2, bat_step);
  wire bat_limit1_e2 = bat_limit_e1 == {{(BK_OLIMIT_W - 1) {1'b0}}, 1'b1};

  // Close a joined batch that fills the MSS exactly, since no order can follow it
  // into that segment, or on the order limit, the deadline or a command
  wire bat_jclose_e2 = bat_fills_e2 | bat_limit_hit[bat_ses_e1] | bat_stop_e2;
  // A new batch holds the remainder, closed at once by its own deadline or the limit
  wire bat_nopen_e2 = bat_rem_e1 != 9'd0;
  wire bat_nclose_e2 = !bat_since_e2[DL_W-1] | bat_limit1_e2 | bat_cmd_flush[bat_ses_e1];

  reg bat_close_e2;
  reg [BK_SEQ_W-1:0] bat_bound_e2;
  reg bat_nxopen_e2;
  reg [BK_MSS_W-1:0] bat_nxbytes_e2;
  reg [BK_OLIMIT_W-1:0] bat_nxorders_e2;
  reg [DL_W-1:0] bat_nxdl_e2;

  always @(*) begin
    bat_close_e2    = 1'b0;
    bat_bound_e2    = bat_end_e2;
    bat_nxopen_e2   = bat_open_e2;
    bat_nxbytes_e2  = bat_bytes_e2;
    bat_nxorders_e2 = bat_orders_e2;
    bat_nxdl_e2     = bat_dl_q[bat_ses_e1];
    if (bat_flush_e1) begin
      bat_close_e2  = bat_open_e2;
      bat_nxopen_e2 = 1'b0;
    end else if (bat_join_e2) begin
      bat_close_e2    = bat_jclose_e2;
      bat_bound_e2    = bat_endl_e2;
      bat_nxopen_e2   = !bat_jclose_e2;
      bat_nxbytes_e2  = bat_sum_e2;
      bat_nxorders_e2 = bat_orders1_e2;
    end else begin
      bat_nxbytes_e2  = {5'd0, bat_rem_e1};
      bat_nxorders_e2 = {{(BK_OLIMIT_W - 1) {1'b0}}, 1'b1};
      bat_nxdl_e2     = bat_dl_e1;
      if (!bat_nopen_e2 | bat_nclose_e2) begin
        bat_close_e2  = 1'b1;
        bat_bound_e2  = bat_endl_e2;
        bat_nxopen_e2 = 1'b0;
      end else begin
        bat_close_e2  = bat_open_e2 | (bat_fullm_e1 != 9'd0);
        bat_bound_e2  = bat_endf_e2;
        bat_nxopen_e2 = 1'b1;
      end
    end
  end

  // Find batches whose deadline is close enough for an early start
  reg [BK_SESSIONS-1:0] bat_asked_q;
  reg bat_erl_on_q;
  reg [BK_SESSIONS-1:0] bat_erl_cand;
  reg [BK_SESSIONS-1:0] bat_erl_cand_q;
  reg [BK_SESSIONS-1:0] bat_erl_avail;
  reg [BK_SESSIONS-1:0] bat_erl_drop;
  wire bat_erl_busy = bat_erl_on_q || bat_sch_erl_valid || sch_bat_erl_grant;

  always @(*) begin
    for (i = 0; i < BK_SESSIONS; i = i + 1) begin
      bat_erl_cand[i] = bat_open_q[i] && !bat_pend_q[i] && !bat_asked_q[i] && !bat_tmr[i] &&
          bat_near[i] && !bat_cmd_flush[i] && !bat_sel_e1[i] &&
          !(con_clear_valid && (con_clear_session == i[5:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bat_erl_cand_q <= {BK_SESSIONS{1'b0}};
    end else begin
      bat_erl_cand_q <= bat_erl_cand;
    end
  end

  // Check the registered candidates again with everything but the clock
  always @(*) begin
    for (i = 0; i < BK_SESSIONS; i = i + 1) begin
      bat_erl_avail[i] = bat_erl_cand_q[i] && bat_open_q[i] && !bat_pend_q[i] &&
          !bat_asked_q[i] && !bat_sel_e1[i];
      bat_erl_drop[i] = bat_tmr[i] || bat_cmd_flush[i] ||
          (con_clear_valid && (con_clear_session == i[5:0]));
    end
  end

  wire [BK_SESSIONS-1:0] bat_erl_pick;
  wire [5:0] bat_erl_pick_ses;

  assign {bat_erl_pick, bat_erl_pick_ses} = bk_lowest(bat_erl_avail);

  // Drop a pick whose batch closes or is cleared in this cycle. A flush
  // command and a clear are checked after the pick, to keep these ports off
  // it, so another candidate waits for the next cycle.
  wire bat_erl_req = !bat_erl_busy && (|bat_erl_avail) && !(|(bat_erl_pick & bat_erl_drop));

  // Latch the requested batch at its first close, whatever closes it
  wire [5:0] bat_erl_ses = bat_sch_erl_session;
  wire bat_erl_live = bat_sch_erl_valid || (sch_bat_erl_grant && !bat_sch_lat_valid) || bat_erl_on_q;
  wire bat_erl_ev = bat_v_e1 && (bat_ses_e1 == bat_erl_ses);
  wire bat_erl_gone = (con_clear_valid && (con_clear_session == bat_erl_ses)) ||
      (con_init_valid && (con_init_session == bat_erl_ses));

  // Place the event again from the requested session's own batch, so that
  // the event's session enters the latch through one compare only. The room
  // and the limit are taken for the requested session, which is the event's
  // wherever they count.
  wire bat_erl_open = bat_open_q[bat_erl_ses];
  wire [BK_MSS_W-1:0] bat_erl_bytes = bat_bytes_q[bat_erl_ses];
  wire [BK_MSS_W-1:0] bat_erl_sum = bat_erl_bytes + {5'd0, bat_len_e1};
  wire [BK_MSS_W:0] bat_erl_room = {1'b0, con_mss[bat_erl_ses*BK_MSS_W+:BK_MSS_W]} - {1'b0, bat_erl_bytes};
  wire bat_erl_join = bat_erl_open & !bat_erl_room[BK_MSS_W] &
      (bat_erl_room[BK_MSS_W-1:0] >= {5'd0, bat_len_e1});
  wire bat_erl_stop = bat_tmr[bat_erl_ses] | bat_cmd_flush[bat_erl_ses];
  wire bat_erl_jclose = (!bat_erl_room[BK_MSS_W] & (bat_erl_room[BK_MSS_W-1:0] == {5'd0, bat_len_e1})) |
      bat_limit_hit[bat_erl_ses] | bat_erl_stop;
  wire bat_erl_close_ev = bat_erl_open && (bat_flush_e1 || !bat_erl_join || bat_erl_jclose);
  wire bat_erl_close_tmr = bat_erl_open && bat_erl_stop;
  wire bat_erl_close = bat_erl_ev ? bat_erl_close_ev : bat_erl_close_tmr;
  wire [BK_MSS_W-1:0] bat_erl_len = (bat_erl_ev && bat_erl_join && !bat_flush_e1) ?
      bat_erl_sum : bat_erl_bytes;
  wire bat_erl_latch = bat_erl_live && bat_erl_close && !bat_erl_gone;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bat_erl_on_q        <= 1'b0;
      bat_sch_erl_valid   <= 1'b0;
      bat_sch_erl_session <= 6'd0;
      bat_sch_lat_valid   <= 1'b0;
      bat_sch_lat_session <= 6'd0;
      bat_sch_lat_len     <= 14'd0;
    end else begin
      bat_sch_erl_valid <= bat_erl_req;
      if (bat_erl_req) begin
        bat_sch_erl_session <= bat_erl_pick_ses;
      end
      bat_erl_on_q        <= bat_erl_live && !bat_sch_erl_valid && !bat_erl_close && !bat_erl_gone;
      bat_sch_lat_valid   <= bat_erl_latch;
      bat_sch_lat_session <= bat_erl_ses;
      bat_sch_lat_len     <= bat_erl_len;
    end
  end

  // Advance the distances, the event's new deadline forwarded
  // A closed session's distance is not kept exact, because every batch opens with the forward
  wire bat_newdl_e2 = bat_v_e1 && !bat_flush_e1 && !bat_join_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bat_now_q <= {DL_W{1'b0}};
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        bat_since_q[i] <= {DL_W{1'b0}};
      end
    end else begin
      bat_now_q <= bat_now;
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        if (bat_newdl_e2 && (bat_ses_e1 == i[5:0])) begin
          bat_since_q[i] <= bat_since_e2;
        end else begin
          bat_since_q[i] <= bat_adv[i];
        end
      end
    end
  end

  // Pick one closed session to announce
  wire [BK_SESSIONS-1:0] bat_pick;
  wire [5:0] bat_pick_ses;

  assign {bat_pick, bat_pick_ses} = bk_lowest(bat_pend_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        bat_open_q[i]   <= 1'b0;
        bat_bytes_q[i]  <= {BK_MSS_W{1'b0}};
        bat_orders_q[i] <= {BK_OLIMIT_W{1'b0}};
        bat_dl_q[i]     <= {DL_W{1'b0}};
        bat_end_q[i]    <= {BK_SEQ_W{1'b0}};
        bat_closed_q[i] <= {BK_SEQ_W{1'b0}};
      end
      bat_pend_q         <= {BK_SESSIONS{1'b0}};
      bat_asked_q        <= {BK_SESSIONS{1'b0}};
      bat_sch_valid      <= 1'b0;
      bat_sch_session    <= 6'd0;
      bat_sch_closed_seq <= {BK_SEQ_W{1'b0}};
    end else begin
      // Announce one closed boundary a cycle
      bat_sch_valid      <= |bat_pend_q;
      bat_sch_session    <= bat_pick_ses;
      bat_sch_closed_seq <= bat_closed_q[bat_pick_ses];
      bat_pend_q         <= bat_pend_q & ~bat_pick;

      // Close on deadlines and flush commands
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        if (bat_open_q[i] & (bat_tmr[i] | bat_cmd_flush[i])) begin
          bat_open_q[i]   <= 1'b0;
          bat_closed_q[i] <= bat_end_q[i];
          bat_pend_q[i]   <= 1'b1;
          bat_asked_q[i]  <= 1'b0;
        end
      end

      // Ask once per batch
      if (bat_erl_req) begin
        bat_asked_q[bat_erl_pick_ses] <= 1'b1;
      end

      // Let the event's session override
      if (bat_v_e1) begin
        bat_open_q[bat_ses_e1]   <= bat_nxopen_e2;
        bat_bytes_q[bat_ses_e1]  <= bat_nxbytes_e2;
        bat_orders_q[bat_ses_e1] <= bat_nxorders_e2;
        bat_dl_q[bat_ses_e1]     <= bat_nxdl_e2;
        if (!bat_flush_e1) begin
          bat_end_q[bat_ses_e1] <= bat_endl_e2;
        end
        if (bat_close_e2) begin
          bat_closed_q[bat_ses_e1] <= bat_bound_e2;
          bat_pend_q[bat_ses_e1]   <= 1'b1;
          bat_asked_q[bat_ses_e1]  <= 1'b0;
        end
      end

      // Let open and clear win
      if (con_clear_valid) begin
        bat_open_q[con_clear_session]  <= 1'b0;
        bat_pend_q[con_clear_session]  <= 1'b0;
        bat_asked_q[con_clear_session] <= 1'b0;
      end
      if (con_init_valid) begin
        bat_open_q[con_init_session]   <= 1'b0;
        bat_bytes_q[con_init_session]  <= {BK_MSS_W{1'b0}};
        bat_orders_q[con_init_session] <= {BK_OLIMIT_W{1'b0}};
        bat_end_q[con_init_session]    <= con_init_iss1;
        bat_closed_q[con_init_session] <= con_init_iss1;
        bat_pend_q[con_init_session]   <= 1'b0;
        bat_asked_q[con_init_session]  <= 1'b0;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < BK_SESSIONS; g = g + 1) begin : g_empty
      assign bat_con_empty[g] = !bat_open_q[g] & !bat_pend_q[g];
    end
  endgenerate

endmodule
