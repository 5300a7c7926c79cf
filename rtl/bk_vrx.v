// Venue message framing and response stream

module bk_vrx (
    input  wire          clk,
    input  wire          rst_n,
    // segments from bk_trx
    input  wire          trx_vrx_valid,
    output wire          vrx_trx_ready,
    input  wire [   5:0] trx_vrx_session,
    input  wire [  14:0] trx_vrx_ptr,
    input  wire [  13:0] trx_vrx_len,
    input  wire [  14:0] trx_vrx_end,
    // receive ring
    output reg           vrx_rxp_rd_valid,
    output reg  [  11:0] vrx_rxp_rd_addr,
    input  wire [  63:0] rxp_vrx_rd_data,
    output reg           vrx_rxp_free_valid,
    output reg  [  14:0] vrx_rxp_free_ptr,
    // local rejects from bk_ing
    input  wire          ing_vrx_rej_valid,
    output wire          vrx_ing_rej_ready,
    input  wire [  13:0] ing_vrx_rej_user,
    input  wire [  63:0] ing_vrx_rej_coid,
    input  wire [   3:0] ing_vrx_rej_reason,
    input  wire [   5:0] ing_vrx_rej_session,
    input  wire [   7:0] ing_vrx_rej_type,
    input  wire          ing_vrx_rej_session_msg,
    // session events from bk_con
    input  wire          con_vrx_evt_valid,
    output wire          vrx_con_evt_ready,
    input  wire [   5:0] con_vrx_evt_session,
    input  wire [   3:0] con_vrx_evt_state,
    input  wire [   3:0] con_vrx_evt_cause,
    output reg           vrx_con_bad_valid,
    output reg  [   5:0] vrx_con_bad_session,
    input  wire          con_init_valid,
    input  wire [   5:0] con_init_session,
    input  wire          con_clear_valid,
    input  wire [   5:0] con_clear_session,
    // settings
    input  wire [3071:0] cfg_profile_len,
    input  wire [ 255:0] cfg_ses_profile,
    // response stream
    output wire [ 255:0] m_rsp_tdata,
    output wire [  31:0] m_rsp_tkeep,
    output wire          m_rsp_tlast,
    output wire          m_rsp_tvalid,
    input  wire          m_rsp_tready,
    output wire [   1:0] m_rsp_tuser,
    output wire [  13:0] m_rsp_tdest,
    // counters and errors
    output reg           vrx_cnt_valid,
    output reg  [   5:0] vrx_cnt_session,
    output reg  [   3:0] vrx_cnt_id,
    output reg  [  13:0] vrx_cnt_amount,
    output reg           vrx_err_rsp_bad_length
);

  `include "bk_defs.vh"
  `include "bk_msg.vh"
  `include "bk_vrx_defs.vh"

  integer j;
  integer k;

  // Run enable, low in reset so that no port accepts a transfer
  reg vrx_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrx_run_q <= 1'b0;
    end else begin
      vrx_run_q <= 1'b1;
    end
  end

  // End of a connection: its clear, or the init of the next one. Both come
  // from bk_con's write-back of one session, so at most one session a cycle.
  wire ses_end_valid = con_clear_valid || con_init_valid;
  wire [5:0] ses_end_session = con_clear_valid ? con_clear_session : con_init_session;

  // Segment control

  reg [VRX_CTL_W-1:0] ctl_state_q;
  reg [5:0] seg_session_q;
  reg [14:0] seg_end_q;
  reg seg_drop_q;

  // Per-session partial fill and bad flag
  reg [7:0] ses_fill_q[0:BK_SESSIONS-1];
  reg [BK_SESSIONS-1:0] ses_bad_q;

  // Buffered session context
  reg buf_valid_q;
  reg [5:0] buf_session_q;
  reg [4:0] ctx_widx_q;
  reg [2:0] ctx_hc_q;
  reg [63:0] ctx_hold_q;
  reg [3:0] ctx_dirty_q;
  reg [255:0] msg_buf_q[0:VRX_ROWS-1];

  // Row transfer between msg_buf and the partial RAM
  reg [2:0] xfer_row_q;
  reg [2:0] xfer_last_q;
  reg reload_d1_q;
  reg [2:0] reload_row_d1_q;
  reg reload_hold_d1_q;
  reg [1:0] reload_hold_word_q;

  wire ctl_idle = (ctl_state_q == VRX_CTL_IDLE);
  wire ctl_run = (ctl_state_q == VRX_CTL_RUN);

  // Copy engine state, used by the control to hold off a reload
  reg copy_active_q;

  // Descriptor register. The port reaches only flops, and the control takes
  // the descriptor in the next cycle, with the session lookups behind the
  // register. The ring read starts from the port as before and is cancelled
  // if the descriptor turns out to be skipped. While the port is ready, the
  // registers follow it, so that the valid flag reaches only two flops.
  reg desc_valid_q;
  reg [5:0] desc_session_q;
  reg [14:0] desc_end_q;
  reg desc_empty_q;
  reg desc_stale_q;
  reg port_stale_q;
  reg [BK_SESSIONS-1:0] ses_bad_d1_q;

  assign vrx_trx_ready = vrx_run_q && ctl_idle && !desc_valid_q;
  wire desc_load = trx_vrx_valid && vrx_trx_ready;
  wire load_empty = (trx_vrx_len == 14'd0);

  // Mark a descriptor whose connection ends while it waits at the port or
  // loads. Its bytes belong to the old connection and must not be framed.
  wire port_end = ses_end_valid && trx_vrx_valid && (ses_end_session == trx_vrx_session);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= 1'b0;
      desc_session_q <= 6'd0;
      desc_end_q <= 15'd0;
      desc_empty_q <= 1'b0;
      desc_stale_q <= 1'b0;
      port_stale_q <= 1'b0;
      ses_bad_d1_q <= {BK_SESSIONS{1'b0}};
    end else begin
      desc_valid_q <= desc_load;
      if (vrx_trx_ready) begin
        desc_session_q <= trx_vrx_session;
        desc_end_q <= trx_vrx_end;
        desc_empty_q <= load_empty;
        desc_stale_q <= port_stale_q || port_end;
      end
      port_stale_q <= (port_stale_q || port_end) && !desc_load;
      ses_bad_d1_q <= ses_bad_q;
    end
  end

  // Descriptor accept. The bad flags are taken as they stood in the load
  // cycle, so that a clear in that cycle does not revive the segment.
  wire seg_accept = desc_valid_q && ctl_idle;
  wire desc_skip = desc_empty_q || desc_stale_q || ses_bad_d1_q[desc_session_q];
  wire rd_cancel = seg_accept && desc_skip;

  // A clear in the accept cycle rules out the buffered context
  wire clear_desc = ses_end_valid && (ses_end_session == desc_session_q);
  wire clear_buf = ses_end_valid && (ses_end_session == buf_session_q);
  wire desc_hit = buf_valid_q && (buf_session_q == desc_session_q) && !clear_desc;

  // Profile of the segment, and its row of type lengths a cycle later
  reg [BK_PROFILE_W-1:0] seg_profile_q;
  reg [VRX_PROF_ROW_W-1:0] seg_prof_row_q;
  reg prof_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_profile_q <= {BK_PROFILE_W{1'b0}};
      prof_load_q <= 1'b0;
      seg_prof_row_q <= {VRX_PROF_ROW_W{1'b0}};
    end else begin
      prof_load_q <= seg_accept;
      if (seg_accept) begin
        seg_profile_q <= cfg_ses_profile[desc_session_q*BK_PROFILE_W+:BK_PROFILE_W];
      end
      if (prof_load_q) begin
        seg_prof_row_q <= cfg_profile_len[seg_profile_q*VRX_PROF_ROW_W+:VRX_PROF_ROW_W];
      end
    end
  end

  // Fill of the new session, and the rows that hold it
  wire [7:0] new_fill = ses_fill_q[seg_session_q];
  wire [2:0] new_last_row = new_fill[7:5] - {2'd0, (new_fill[4:0] == 5'd0)};
  wire [7:0] buf_fill = {ctx_widx_q, ctx_hc_q};
  wire [2:0] buf_last_row = buf_fill[7:5] - {2'd0, (buf_fill[4:0] == 5'd0)};
  wire [3:0] wb_first = (ctx_dirty_q < {1'b0, buf_last_row}) ? ctx_dirty_q : {1'b0, buf_last_row};

  // Segment end and drop, from the aligner
  wire seg_last_pop;
  wire seg_dropping;

  // Partial RAM port
  reg ram_en;
  reg ram_we;
  reg [8:0] ram_addr;
  reg [255:0] ram_wdata;
  wire [255:0] ram_rdata;

  bk_ram_1p #(
      .WIDTH (256),
      .DEPTH (512),
      .ADDR_W(9)
  ) u_partial_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // Merge the hold word into the row being written back
  reg [255:0] wb_row_data;

  always @(*) begin
    wb_row_data = msg_buf_q[xfer_row_q];
    if ((xfer_row_q == ctx_widx_q[4:2]) && (ctx_hc_q != 3'd0)) begin
      wb_row_data[ctx_widx_q[1:0]*64+:64] = ctx_hold_q;
    end
  end

  always @(*) begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {buf_session_q, xfer_row_q};
    ram_wdata = wb_row_data;
    if (ctl_state_q == VRX_CTL_WRITEBACK) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if ((ctl_state_q == VRX_CTL_RELOAD) && !copy_active_q) begin
      ram_en   = 1'b1;
      ram_addr = {seg_session_q, xfer_row_q};
    end
  end

  // Control sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_state_q <= VRX_CTL_IDLE;
      seg_session_q <= 6'd0;
      seg_end_q <= 15'd0;
      seg_drop_q <= 1'b0;
      buf_valid_q <= 1'b0;
      buf_session_q <= 6'd0;
      xfer_row_q <= 3'd0;
      xfer_last_q <= 3'd0;
      reload_d1_q <= 1'b0;
      reload_row_d1_q <= 3'd0;
      reload_hold_d1_q <= 1'b0;
      reload_hold_word_q <= 2'd0;
      vrx_rxp_free_valid <= 1'b0;
      vrx_rxp_free_ptr <= 15'd0;
    end else begin
      vrx_rxp_free_valid <= 1'b0;
      reload_d1_q <= 1'b0;
      reload_hold_d1_q <= 1'b0;
      case (ctl_state_q)
        VRX_CTL_IDLE: begin
          if (seg_accept) begin
            seg_session_q <= desc_session_q;
            seg_end_q <= desc_end_q;
            seg_drop_q <= 1'b0;
            if (desc_skip) begin
              // Free at once: empty segment, a session that waits for its clear,
              // or a segment of a connection that has ended
              vrx_rxp_free_valid <= 1'b1;
              vrx_rxp_free_ptr   <= desc_end_q;
            end else if (desc_hit) begin
              ctl_state_q <= VRX_CTL_RUN;
            end else if (buf_valid_q && !clear_buf && (buf_fill != 8'd0) &&
                         (wb_first <= {1'b0, buf_last_row})) begin
              ctl_state_q <= VRX_CTL_WRITEBACK;
              xfer_row_q  <= wb_first[2:0];
              xfer_last_q <= buf_last_row;
            end else begin
              ctl_state_q <= VRX_CTL_SWITCH;
            end
          end
        end
        VRX_CTL_WRITEBACK: begin
          xfer_row_q <= xfer_row_q + 3'd1;
          if (xfer_row_q == xfer_last_q) begin
            ctl_state_q <= VRX_CTL_SWITCH;
          end
        end
        VRX_CTL_SWITCH: begin
          // Hand the buffer to the new session
          buf_valid_q   <= 1'b1;
          buf_session_q <= seg_session_q;
          xfer_row_q    <= 3'd0;
          xfer_last_q   <= new_last_row;
          if (new_fill == 8'd0) begin
            ctl_state_q <= VRX_CTL_RUN;
          end else begin
            ctl_state_q <= VRX_CTL_RELOAD;
          end
        end
        VRX_CTL_RELOAD: begin
          if (!copy_active_q) begin
            reload_d1_q <= 1'b1;
            reload_row_d1_q <= xfer_row_q;
            reload_hold_d1_q <= (xfer_row_q == xfer_last_q) && (new_fill[2:0] != 3'd0);
            reload_hold_word_q <= new_fill[4:3];
            xfer_row_q <= xfer_row_q + 3'd1;
            if (xfer_row_q == xfer_last_q) begin
              ctl_state_q <= VRX_CTL_RELOAD_END;
            end
          end
        end
        VRX_CTL_RELOAD_END: begin
          ctl_state_q <= VRX_CTL_RUN;
        end
        VRX_CTL_RUN: begin
          if (seg_last_pop) begin
            ctl_state_q <= VRX_CTL_IDLE;
            vrx_rxp_free_valid <= 1'b1;
            vrx_rxp_free_ptr <= seg_end_q;
            if (seg_dropping) begin
              buf_valid_q <= 1'b0;
            end
          end
        end
        default: ctl_state_q <= VRX_CTL_IDLE;
      endcase

      // Drop the session's partial message on a clear or init. The ring read
      // of a descriptor in the register has started, so the end of its
      // connection drops it as it would a segment under way.
      if (ses_end_valid) begin
        if (!ctl_idle && (ses_end_session == seg_session_q)) begin
          seg_drop_q <= 1'b1;
        end
        if (seg_accept && clear_desc) begin
          seg_drop_q <= 1'b1;
        end
        if (clear_buf && (ctl_state_q != VRX_CTL_SWITCH)) begin
          buf_valid_q <= 1'b0;
        end
      end
    end
  end

  // Ring reader

  reg rd_active_q;
  reg rd_first_q;
  reg [11:0] rd_word_q;
  reg [2:0] rd_lo_q;
  reg [13:0] rd_left_q;

  // Tags of reads in flight, lined up with the ring latency
  reg tag0_valid_q, tag1_valid_q, tag2_valid_q;
  reg [2:0] tag0_lo_q, tag1_lo_q, tag2_lo_q;
  reg [3:0] tag0_n_q, tag1_n_q, tag2_n_q;
  reg tag0_last_q, tag1_last_q, tag2_last_q;

  // Skid FIFO of ring words
  reg [VRX_SKID_ENTRY_W-1:0] skid_mem_q[0:VRX_SKID_DEPTH-1];
  reg [VRX_SKID_PTR_W:0] skid_wr_q;
  reg [VRX_SKID_PTR_W:0] skid_rd_q;
  wire [VRX_SKID_PTR_W:0] skid_count = skid_wr_q - skid_rd_q;
  wire skid_empty = (skid_count == 0);
  wire [2:0] inflight = {2'd0, tag0_valid_q} + {2'd0, tag1_valid_q} + {2'd0, tag2_valid_q};
  wire [VRX_SKID_PTR_W+1:0] skid_claim = {1'b0, skid_count} + {{(VRX_SKID_PTR_W - 1) {1'b0}}, inflight};
  wire rd_credit = skid_claim < VRX_SKID_CREDIT;
  wire rd_issue = rd_active_q && rd_credit;

  // Bytes of the word at the read pointer
  wire [3:0] rd_room = rd_first_q ? (4'd8 - {1'b0, rd_lo_q}) : 4'd8;
  wire [3:0] rd_n = (rd_left_q < {10'd0, rd_room}) ? rd_left_q[3:0] : rd_room;
  wire rd_last = (rd_left_q == {10'd0, rd_n});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_first_q <= 1'b0;
      rd_word_q <= 12'd0;
      rd_lo_q <= 3'd0;
      rd_left_q <= 14'd0;
      vrx_rxp_rd_valid <= 1'b0;
      vrx_rxp_rd_addr <= 12'd0;
      tag0_valid_q <= 1'b0;
      tag1_valid_q <= 1'b0;
      tag2_valid_q <= 1'b0;
      tag0_lo_q <= 3'd0;
      tag1_lo_q <= 3'd0;
      tag2_lo_q <= 3'd0;
      tag0_n_q <= 4'd0;
      tag1_n_q <= 4'd0;
      tag2_n_q <= 4'd0;
      tag0_last_q <= 1'b0;
      tag1_last_q <= 1'b0;
      tag2_last_q <= 1'b0;
    end else begin
      // Start a segment, or stop the read of one that is skipped
      if (rd_cancel) begin
        rd_active_q <= 1'b0;
      end else if (vrx_trx_ready) begin
        rd_active_q <= desc_load && !load_empty;
        rd_first_q <= 1'b1;
        rd_word_q <= trx_vrx_ptr[14:3];
        rd_lo_q <= trx_vrx_ptr[2:0];
        rd_left_q <= trx_vrx_len;
      end else if (rd_issue) begin
        rd_first_q <= 1'b0;
        rd_lo_q <= 3'd0;
        rd_word_q <= rd_word_q + 12'd1;
        rd_left_q <= rd_left_q - {10'd0, rd_n};
        if (rd_last) begin
          rd_active_q <= 1'b0;
        end
      end

      // Issue a read
      vrx_rxp_rd_valid <= rd_issue;
      if (rd_issue) begin
        vrx_rxp_rd_addr <= rd_word_q;
      end
      tag0_valid_q <= rd_issue && !rd_cancel;
      tag0_lo_q <= rd_lo_q;
      tag0_n_q <= rd_n;
      tag0_last_q <= rd_last;
      tag1_valid_q <= tag0_valid_q;
      tag1_lo_q <= tag0_lo_q;
      tag1_n_q <= tag0_n_q;
      tag1_last_q <= tag0_last_q;
      tag2_valid_q <= tag1_valid_q;
      tag2_lo_q <= tag1_lo_q;
      tag2_n_q <= tag1_n_q;
      tag2_last_q <= tag1_last_q;
    end
  end

  // Ring data arrives with tag2
  wire skid_push = tag2_valid_q;
  wire skid_pop;
  wire [VRX_SKID_ENTRY_W-1:0] skid_push_entry = {tag2_last_q, tag2_n_q, tag2_lo_q, rxp_vrx_rd_data};

  always @(posedge clk) begin
    if (skid_push) begin
      skid_mem_q[skid_wr_q[VRX_SKID_PTR_W-1:0]] <= skid_push_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_wr_q <= {(VRX_SKID_PTR_W + 1) {1'b0}};
      skid_rd_q <= {(VRX_SKID_PTR_W + 1) {1'b0}};
    end else begin
      if (skid_push) begin
        skid_wr_q <= skid_wr_q + 1'b1;
      end
      if (skid_pop) begin
        skid_rd_q <= skid_rd_q + 1'b1;
      end
    end
  end

  // Keep the head entry in a register, bypassing a push into its slot. The
  // aligner and the per-session fill update then start from a flop.
  wire [VRX_SKID_PTR_W-1:0] skid_rd_idx = skid_rd_q[VRX_SKID_PTR_W-1:0];
  wire [VRX_SKID_PTR_W-1:0] skid_adv_idx = skid_rd_idx + 1'b1;
  wire [VRX_SKID_PTR_W-1:0] skid_wr_idx = skid_wr_q[VRX_SKID_PTR_W-1:0];
  wire [VRX_SKID_ENTRY_W-1:0] skid_stay_entry = (skid_push && skid_wr_idx == skid_rd_idx) ?
      skid_push_entry : skid_mem_q[skid_rd_idx];
  wire [VRX_SKID_ENTRY_W-1:0] skid_adv_entry = (skid_push && skid_wr_idx == skid_adv_idx) ?
      skid_push_entry : skid_mem_q[skid_adv_idx];
  reg [VRX_SKID_ENTRY_W-1:0] skid_head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_head_q <= {VRX_SKID_ENTRY_W{1'b0}};
    end else begin
      skid_head_q <= skid_pop ? skid_adv_entry : skid_stay_entry;
    end
  end

  wire [63:0] in_data = skid_head_q[63:0];
  wire [2:0] in_lo = skid_head_q[66:64];
  wire [3:0] in_n = skid_head_q[70:67];
  wire in_last = skid_head_q[71];

  // Aligner: ring bytes to message words

  // Rotate so that ring byte lo lands after the hold bytes
  wire [2:0] in_rot = in_lo - ctx_hc_q;
  wire [63:0] in_rotated;
  wire [63:0] in_merged;
  wire [7:0] hold_lanes = (8'd1 << ctx_hc_q) - 8'd1;

  genvar b;
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_lane
      localparam [2:0] LANE = b;
      wire [2:0] src_lane = LANE + in_rot;
      assign in_rotated[b*8+:8] = in_data[src_lane*8+:8];
      assign in_merged[b*8+:8]  = hold_lanes[b] ? ctx_hold_q[b*8+:8] : in_rotated[b*8+:8];
    end
  endgenerate

  wire [4:0] in_total = {2'd0, ctx_hc_q} + {1'b0, in_n};
  wire in_full = in_total[3] || in_total[4];

  // Header check on word 0
  wire [15:0] hdr_len = in_merged[BK_MSG_LEN_LSB+:16];
  wire [7:0] hdr_type = in_merged[BK_MSG_TYPE_LSB+:8];
  wire [5:0] hdr_units = seg_prof_row_q[hdr_type[4:0]*VRX_PLEN_W+:VRX_PLEN_W];
  wire hdr_units_ok = (hdr_units >= VRX_MIN_UNITS) && (hdr_units <= VRX_MAX_UNITS);
  wire hdr_ok = (hdr_type[7:5] == 3'd0) && (hdr_type[4:0] >= BK_MT_VENUE_FIRST) &&
      hdr_units_ok && (hdr_len == {7'd0, hdr_units, 3'd0});

  // Message end from the length in word 0
  // Length 256 wraps to 0 here, which the word and row counts expect
  wire [7:0] msg_len = msg_buf_q[0][7:0];
  wire [4:0] msg_last_widx = msg_len[7:3] - 5'd1;
  wire in_word0 = (ctx_widx_q == 5'd0);
  wire in_complete = in_full && !in_word0 && (ctx_widx_q == msg_last_widx);
  wire in_bad = in_full && in_word0 && !hdr_ok;

  // Room for a whole message in the beat FIFO
  wire out_room;
  wire copy_free;

  assign seg_dropping = seg_drop_q || ses_bad_q[seg_session_q];
  wire aln_go = ctl_run && !skid_empty;
  wire aln_stall = in_complete && !seg_dropping && !(out_room && copy_free);
  assign skid_pop = aln_go && !aln_stall;
  assign seg_last_pop = skid_pop && in_last;
  wire aln_use = skid_pop && !seg_dropping;

  // Completion hands the message to the copy engine
  wire msg_done = aln_use && in_complete;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_widx_q <= 5'd0;
      ctx_hc_q <= 3'd0;
      ctx_hold_q <= 64'd0;
      ctx_dirty_q <= VRX_CLEAN;
      ses_bad_q <= {BK_SESSIONS{1'b0}};
      vrx_con_bad_valid <= 1'b0;
      vrx_con_bad_session <= 6'd0;
      vrx_err_rsp_bad_length <= 1'b0;
      for (k = 0; k < BK_SESSIONS; k = k + 1) begin
        ses_fill_q[k] <= 8'd0;
      end
    end else begin
      vrx_con_bad_valid <= 1'b0;
      vrx_err_rsp_bad_length <= 1'b0;

      // Reload of a partial message
      if (ctl_state_q == VRX_CTL_SWITCH) begin
        ctx_widx_q  <= new_fill[7:3];
        ctx_hc_q    <= new_fill[2:0];
        ctx_dirty_q <= VRX_CLEAN;
      end
      if (reload_hold_d1_q) begin
        ctx_hold_q <= ram_rdata[reload_hold_word_q*64+:64];
      end
      if (ctl_state_q == VRX_CTL_WRITEBACK) begin
        ctx_dirty_q <= VRX_CLEAN;
      end

      // Take one ring word
      if (aln_use) begin
        if (in_bad) begin
          // Mark the session bad and drop the rest of its data
          ses_bad_q[seg_session_q] <= 1'b1;
          vrx_con_bad_valid <= 1'b1;
          vrx_con_bad_session <= seg_session_q;
          vrx_err_rsp_bad_length <= 1'b1;
        end else if (in_full) begin
          ctx_hold_q <= in_rotated;
          ctx_hc_q   <= in_total[2:0];
          ctx_widx_q <= in_complete ? 5'd0 : ctx_widx_q + 5'd1;
          if ({1'b0, ctx_widx_q[4:2]} < ctx_dirty_q) begin
            ctx_dirty_q <= {1'b0, ctx_widx_q[4:2]};
          end
        end else begin
          ctx_hold_q <= in_merged;
          ctx_hc_q   <= in_total[2:0];
        end
      end

      // Save the fill at the end of the segment
      if (seg_last_pop && aln_use && !in_bad) begin
        if (in_full) begin
          ses_fill_q[seg_session_q] <= {(in_complete ? 5'd0 : ctx_widx_q + 5'd1), in_total[2:0]};
        end else begin
          ses_fill_q[seg_session_q] <= {ctx_widx_q, in_total[2:0]};
        end
      end

      if (ses_end_valid) begin
        ses_fill_q[ses_end_session] <= 8'd0;
        ses_bad_q[ses_end_session]  <= 1'b0;
      end
    end
  end

  // Message words and reloaded rows
  always @(posedge clk) begin
    if (reload_d1_q) begin
      msg_buf_q[reload_row_d1_q] <= ram_rdata;
    end else if (aln_use && in_full && !in_bad) begin
      msg_buf_q[ctx_widx_q[4:2]][ctx_widx_q[1:0]*64+:64] <= in_merged;
    end
  end

  // Copy engine: whole messages into the beat FIFO

  reg [2:0] copy_row_q;
  reg [2:0] copy_last_row_q;
  reg [31:0] copy_last_keep_q;
  reg [1:0] copy_user_q;
  reg [13:0] copy_dest_q;

  wire copy_last = copy_active_q && (copy_row_q == copy_last_row_q);
  assign copy_free = !copy_active_q || copy_last;

  // Beat count and kind of the finishing message, from word 0 and word 1
  wire [7:0] done_len_m1 = msg_len - 8'd1;
  wire [4:0] done_type = msg_buf_q[0][BK_MSG_TYPE_LSB+:5];
  wire done_session_msg = (done_type >= BK_MT_VENUE_SESSION_FIRST);
  reg [31:0] done_keep;

  always @(*) begin
    for (j = 0; j < 32; j = j + 1) begin
      done_keep[j] = (j <= done_len_m1[4:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_row_q <= 3'd0;
      copy_last_row_q <= 3'd0;
      copy_last_keep_q <= 32'd0;
      copy_user_q <= 2'd0;
      copy_dest_q <= 14'd0;
      vrx_cnt_valid <= 1'b0;
      vrx_cnt_session <= 6'd0;
      vrx_cnt_id <= BK_CNT_RX_MESSAGES;
      vrx_cnt_amount <= 14'd0;
    end else begin
      vrx_cnt_valid <= 1'b0;
      if (copy_active_q) begin
        copy_row_q <= copy_row_q + 3'd1;
        if (copy_last) begin
          copy_active_q <= 1'b0;
        end
      end
      if (msg_done) begin
        copy_active_q <= 1'b1;
        copy_row_q <= 3'd0;
        copy_last_row_q <= done_len_m1[7:5];
        copy_last_keep_q <= done_keep;
        copy_user_q <= done_session_msg ? BK_OUT_SESSION_MSG : BK_OUT_VENUE;
        copy_dest_q <= done_session_msg ? {8'd0, seg_session_q} :
            msg_buf_q[0][BK_MSG_USER_LSB+:BK_USER_W];
        vrx_cnt_valid <= 1'b1;
        vrx_cnt_session <= seg_session_q;
        vrx_cnt_id <= BK_CNT_RX_MESSAGES;
        vrx_cnt_amount <= 14'd1;
      end
    end
  end

  // Beat FIFO

  reg [VRX_BEAT_PTR_W:0] beat_wr_q;
  reg [VRX_BEAT_PTR_W:0] beat_rd_q;
  reg head_valid_q;
  reg [VRX_BEAT_PTR_W:0] msgs_ready_q;
  wire [VRX_BEAT_ENTRY_W-1:0] beat_rd_data;

  wire beat_push = copy_active_q;
  wire [VRX_BEAT_ENTRY_W-1:0] beat_wr_data = {
    copy_user_q,
    copy_dest_q,
    copy_last,
    copy_last ? copy_last_keep_q : 32'hFFFF_FFFF,
    msg_buf_q[copy_row_q]
  };
  wire [VRX_BEAT_PTR_W:0] beat_ram_count = beat_wr_q - beat_rd_q;
  wire [VRX_BEAT_PTR_W+1:0] beat_count = {1'b0, beat_ram_count} + {{VRX_BEAT_PTR_W{1'b0}}, head_valid_q} +
      {{VRX_BEAT_PTR_W{1'b0}}, copy_active_q};
  assign out_room = beat_count <= VRX_BEAT_ROOM;

  wire head_take;
  wire beat_pop = (beat_ram_count != 0) && (!head_valid_q || head_take);

  bk_ram_1w1r #(
      .WIDTH (VRX_BEAT_ENTRY_W),
      .DEPTH (VRX_BEAT_DEPTH),
      .ADDR_W(VRX_BEAT_PTR_W)
  ) u_beat_ram (
      .clk        (clk),
      .ram_wr_en  (beat_push),
      .ram_wr_addr(beat_wr_q[VRX_BEAT_PTR_W-1:0]),
      .ram_wr_data(beat_wr_data),
      .ram_rd_en  (beat_pop),
      .ram_rd_addr(beat_rd_q[VRX_BEAT_PTR_W-1:0]),
      .ram_rd_data(beat_rd_data)
  );

  wire head_last = beat_rd_data[VRX_BEAT_LAST_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_wr_q <= {(VRX_BEAT_PTR_W + 1) {1'b0}};
      beat_rd_q <= {(VRX_BEAT_PTR_W + 1) {1'b0}};
      head_valid_q <= 1'b0;
      msgs_ready_q <= {(VRX_BEAT_PTR_W + 1) {1'b0}};
    end else begin
      if (beat_push) begin
        beat_wr_q <= beat_wr_q + 1'b1;
      end
      if (beat_pop) begin
        beat_rd_q <= beat_rd_q + 1'b1;
        head_valid_q <= 1'b1;
      end else if (head_take) begin
        head_valid_q <= 1'b0;
      end
      case ({
        beat_push && copy_last, head_take && head_last
      })
        2'b10:   msgs_ready_q <= msgs_ready_q + 1'b1;
        2'b01:   msgs_ready_q <= msgs_ready_q - 1'b1;
        default: msgs_ready_q <= msgs_ready_q;
      endcase
    end
  end

  // Reject and event buffers

  reg rej_valid_q;
  reg [BK_STREAM_W-1:0] rej_data_q;
  reg [13:0] rej_dest_q;
  reg [1:0] rej_kind_q;
  reg rej_spare_valid_q;
  reg [BK_STREAM_W-1:0] rej_spare_data_q;
  reg [13:0] rej_spare_dest_q;
  reg [1:0] rej_spare_kind_q;
  reg evt_valid_q;
  reg [BK_STREAM_W-1:0] evt_data_q;
  reg [13:0] evt_dest_q;
  reg evt_spare_valid_q;
  reg [BK_STREAM_W-1:0] evt_spare_data_q;
  reg [13:0] evt_spare_dest_q;
  wire rej_take;
  wire evt_take;

  // Each buffer has a spare entry, so that its ready comes from a flop and
  // never from m_rsp_tready, and still takes one message a cycle
  assign vrx_ing_rej_ready = vrx_run_q && !rej_spare_valid_q;
  assign vrx_con_evt_ready = vrx_run_q && !evt_spare_valid_q;

  // Engine messages as one 32-byte beat
  reg [BK_STREAM_W-1:0] rej_beat;
  reg [BK_STREAM_W-1:0] evt_beat;

  always @(*) begin
    rej_beat = {BK_STREAM_W{1'b0}};
    rej_beat[BK_MSG_LEN_LSB+:16] = VRX_ENGINE_LEN;
    rej_beat[BK_MSG_TYPE_LSB+:8] = BK_MT_LOCAL_REJECT;
    rej_beat[BK_MSG_AUX_LSB+:4] = ing_vrx_rej_reason;
    rej_beat[BK_MSG_COID_LSB+:64] = ing_vrx_rej_coid;
    rej_beat[BK_MSG_REJ_SESSION_LSB+:6] = ing_vrx_rej_session;
    rej_beat[BK_MSG_REJ_TYPE_LSB+:8] = ing_vrx_rej_type;
    evt_beat = {BK_STREAM_W{1'b0}};
    evt_beat[BK_MSG_LEN_LSB+:16] = VRX_ENGINE_LEN;
    evt_beat[BK_MSG_TYPE_LSB+:8] = BK_MT_SESSION_EVENT;
    evt_beat[BK_MSG_AUX_LSB+:4] = con_vrx_evt_state;
    evt_beat[BK_MSG_EVT_SESSION_LSB+:6] = con_vrx_evt_session;
    evt_beat[BK_MSG_EVT_STATE_LSB+:4] = con_vrx_evt_state;
    evt_beat[BK_MSG_EVT_CAUSE_LSB+:4] = con_vrx_evt_cause;
  end

  wire rej_push = ing_vrx_rej_valid && vrx_ing_rej_ready;
  wire evt_push = con_vrx_evt_valid && vrx_con_evt_ready;

  // Route a session message's reject to its session
  wire [13:0] rej_dest = ing_vrx_rej_session_msg ? {8'd0, ing_vrx_rej_session} : ing_vrx_rej_user;
  wire [1:0] rej_kind = ing_vrx_rej_session_msg ? BK_OUT_SESSION_MSG : BK_OUT_REJECT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_valid_q <= 1'b0;
      rej_data_q <= {BK_STREAM_W{1'b0}};
      rej_dest_q <= 14'd0;
      rej_kind_q <= BK_OUT_REJECT;
      rej_spare_valid_q <= 1'b0;
      rej_spare_data_q <= {BK_STREAM_W{1'b0}};
      rej_spare_dest_q <= 14'd0;
      rej_spare_kind_q <= BK_OUT_REJECT;
    end else begin
      if (rej_take && rej_spare_valid_q) begin
        rej_data_q <= rej_spare_data_q;
        rej_dest_q <= rej_spare_dest_q;
        rej_kind_q <= rej_spare_kind_q;
        rej_spare_valid_q <= 1'b0;
      end else if (rej_push && (!rej_valid_q || rej_take)) begin
        rej_valid_q <= 1'b1;
        rej_data_q  <= rej_beat;
        rej_dest_q  <= rej_dest;
        rej_kind_q  <= rej_kind;
      end else if (rej_push) begin
        rej_spare_valid_q <= 1'b1;
        rej_spare_data_q  <= rej_beat;
        rej_spare_dest_q  <= rej_dest;
        rej_spare_kind_q  <= rej_kind;
      end else if (rej_take) begin
        rej_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
      evt_data_q <= {BK_STREAM_W{1'b0}};
      evt_dest_q <= 14'd0;
      evt_spare_valid_q <= 1'b0;
      evt_spare_data_q <= {BK_STREAM_W{1'b0}};
      evt_spare_dest_q <= 14'd0;
    end else begin
      if (evt_take && evt_spare_valid_q) begin
        evt_data_q <= evt_spare_data_q;
        evt_dest_q <= evt_spare_dest_q;
        evt_spare_valid_q <= 1'b0;
      end else if (evt_push && (!evt_valid_q || evt_take)) begin
        evt_valid_q <= 1'b1;
        evt_data_q  <= evt_beat;
        evt_dest_q  <= {8'd0, con_vrx_evt_session};
      end else if (evt_push) begin
        evt_spare_valid_q <= 1'b1;
        evt_spare_data_q  <= evt_beat;
        evt_spare_dest_q  <= {8'd0, con_vrx_evt_session};
      end else if (evt_take) begin
        evt_valid_q <= 1'b0;
      end
    end
  end

  // Output arbiter, one whole message at a time

  reg in_venue_q;
  reg [1:0] arb_next_q;
  reg [1:0] out_valid_q;
  reg out_rd_q;
  reg out_wr_q;
  // The arbiter fills the output entry that is free at the start of the cycle
  wire out_load = !out_valid_q[out_wr_q];
  wire venue_ok = head_valid_q && (in_venue_q || (msgs_ready_q != 0));

  // Round robin from arb_next_q over venue, reject, event
  reg [1:0] arb_pick;
  reg arb_any;

  always @(*) begin
    arb_any  = 1'b1;
    arb_pick = VRX_SRC_VENUE;
    if (in_venue_q) begin
      arb_any = venue_ok;
    end else begin
      case (arb_next_q)
        VRX_SRC_REJECT:
        if (rej_valid_q) arb_pick = VRX_SRC_REJECT;
        else if (evt_valid_q) arb_pick = VRX_SRC_EVENT;
        else if (venue_ok) arb_pick = VRX_SRC_VENUE;
        else arb_any = 1'b0;
        VRX_SRC_EVENT:
        if (evt_valid_q) arb_pick = VRX_SRC_EVENT;
        else if (venue_ok) arb_pick = VRX_SRC_VENUE;
        else if (rej_valid_q) arb_pick = VRX_SRC_REJECT;
        else arb_any = 1'b0;
        default:
        if (venue_ok) arb_pick = VRX_SRC_VENUE;
        else if (rej_valid_q) arb_pick = VRX_SRC_REJECT;
        else if (evt_valid_q) arb_pick = VRX_SRC_EVENT;
        else arb_any = 1'b0;
      endcase
    end
  end

  wire out_fire = out_load && arb_any;
  assign head_take = out_fire && (arb_pick == VRX_SRC_VENUE);
  assign rej_take  = out_fire && (arb_pick == VRX_SRC_REJECT);
  assign evt_take  = out_fire && (arb_pick == VRX_SRC_EVENT);

  // Select the beat of the source picked
  reg [BK_STREAM_W-1:0] arb_tdata;
  reg [BK_STREAM_KEEP_W-1:0] arb_tkeep;
  reg arb_tlast;
  reg [1:0] arb_tuser;
  reg [13:0] arb_tdest;

  always @(*) begin
    arb_tdata = rej_data_q;
    arb_tkeep = {BK_STREAM_KEEP_W{1'b1}};
    arb_tlast = 1'b1;
    arb_tuser = rej_kind_q;
    arb_tdest = rej_dest_q;
    if (arb_pick == VRX_SRC_VENUE) begin
      arb_tdata = beat_rd_data[VRX_BEAT_DATA_LSB+:BK_STREAM_W];
      arb_tkeep = beat_rd_data[VRX_BEAT_KEEP_LSB+:BK_STREAM_KEEP_W];
      arb_tlast = head_last;
      arb_tuser = beat_rd_data[VRX_BEAT_USER_LSB+:2];
      arb_tdest = beat_rd_data[VRX_BEAT_DEST_LSB+:14];
    end else if (arb_pick == VRX_SRC_EVENT) begin
      arb_tdata = evt_data_q;
      arb_tuser = BK_OUT_EVENT;
      arb_tdest = evt_dest_q;
    end
  end

  // Track the message in progress and the next source
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_venue_q   <= 1'b0;
      arb_next_q   <= VRX_SRC_VENUE;
    end else if (head_take) begin
      in_venue_q  <= !head_last;
      if (head_last) begin
        arb_next_q <= VRX_SRC_REJECT;
      end
    end else if (rej_take) begin
      arb_next_q <= VRX_SRC_EVENT;
    end else if (evt_take) begin
      arb_next_q <= VRX_SRC_VENUE;
    end
  end

  // Two-entry output buffer. The arbiter writes the entry at out_wr_q and the
  // port shows the entry at out_rd_q, so m_rsp_tready reaches only the valid
  // flags and the read select, and one beat still leaves every cycle.
  // A free entry loads every cycle, also when no source is picked and the
  // beat RAM's read data is still unknown after reset. Its last flag is
  // cleared then, so that m_rsp_tlast is known while m_rsp_tvalid is low.
  reg [VRX_BEAT_ENTRY_W-1:0] out_entry_q[0:1];
  wire arb_entry_last = arb_any && arb_tlast;
  wire [VRX_BEAT_ENTRY_W-1:0] arb_entry = {arb_tuser, arb_tdest, arb_entry_last, arb_tkeep, arb_tdata};
  wire out_take = m_rsp_tvalid && m_rsp_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 2'b00;
      out_rd_q <= 1'b0;
      out_wr_q <= 1'b0;
    end else begin
      if (out_fire) begin
        out_valid_q[out_wr_q] <= 1'b1;
        out_wr_q <= !out_wr_q;
      end
      if (out_take) begin
        out_valid_q[out_rd_q] <= 1'b0;
        out_rd_q <= !out_rd_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_entry_q[0] <= {VRX_BEAT_ENTRY_W{1'b0}};
      out_entry_q[1] <= {VRX_BEAT_ENTRY_W{1'b0}};
    end else if (out_load) begin
      out_entry_q[out_wr_q] <= arb_entry;
    end
  end

  wire [VRX_BEAT_ENTRY_W-1:0] out_head = out_entry_q[out_rd_q];

  assign m_rsp_tvalid = out_valid_q[out_rd_q];
  assign m_rsp_tdata  = out_head[VRX_BEAT_DATA_LSB+:BK_STREAM_W];
  assign m_rsp_tkeep  = out_head[VRX_BEAT_KEEP_LSB+:BK_STREAM_KEEP_W];
  assign m_rsp_tlast  = out_head[VRX_BEAT_LAST_BIT];
  assign m_rsp_tuser  = out_head[VRX_BEAT_USER_LSB+:2];
  assign m_rsp_tdest  = out_head[VRX_BEAT_DEST_LSB+:14];

endmodule
