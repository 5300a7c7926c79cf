// Segment payload stage

module bk_tx_pay (
    input  wire         clk,
    input  wire         rst_n,
    // grant being taken
    input  wire         tx_grant,
    input  wire         tx_grant_spec,
    input  wire [  2:0] sch_tx_kind,
    input  wire [  5:0] sch_tx_session,
    input  wire [ 31:0] sch_tx_seq,
    input  wire [ 13:0] sch_tx_len,
    input  wire [ 13:0] sch_tx_lat_len,
    input  wire         tx_lat_set,
    input  wire         tx_abort_req,
    // header slot
    input  wire [  1:0] tx_next_id,
    input  wire         tx_head_valid,
    input  wire [  1:0] tx_head_id,
    input  wire         tx_head_abort,
    input  wire         tx_head_abort_now,
    input  wire         tx_head_spec,
    input  wire         tx_head_early,
    input  wire         tx_head_lat_q,
    input  wire         tx_head_handover,
    // header fields of the frame handed over
    input  wire [  2:0] tx_hdr_kind,
    input  wire [  2:0] tx_hdr_ctrl,
    input  wire [  5:0] tx_hdr_session,
    input  wire [ 31:0] tx_hdr_seq,
    input  wire [ 13:0] tx_hdr_len,
    input  wire [ 31:0] tx_hdr_ack,
    input  wire [ 31:0] tx_hdr_stamp,
    input  wire         tx_hdr_has_pay,
    input  wire         tx_hdr_abortable,
    input  wire [ 10:0] tx_hdr_last_beat,
    input  wire [  3:0] tx_hdr_last_bytes,
    input  wire [ 47:0] tx_hdr_pay_lead,
    output wire         tx_hdr_psum_valid,
    output wire [ 15:0] tx_hdr_psum,
    output wire         tx_head_read_accept,
    // segment reads from bk_rtx
    output reg          tx_rtx_seg_valid,
    input  wire         rtx_tx_seg_ready,
    output reg  [  5:0] tx_rtx_seg_session,
    output reg  [ 31:0] tx_rtx_seg_seq,
    output reg  [ 13:0] tx_rtx_seg_len,
    output wire         tx_rtx_seg_cancel,
    input  wire         rtx_tx_sum_valid,
    input  wire [ 15:0] rtx_tx_sum,
    input  wire         rtx_tx_row_valid,
    output wire         tx_rtx_row_ready,
    input  wire [255:0] rtx_tx_row_data,
    input  wire [  4:0] rtx_tx_row_skip,
    input  wire         rtx_tx_row_last,
    // staging frames from bk_ing
    input  wire         ing_tx_row_valid,
    output wire         tx_ing_row_ready,
    input  wire [255:0] ing_tx_row_data,
    input  wire         ing_tx_row_last,
    input  wire         ing_tx_sum_valid,
    input  wire [ 15:0] ing_tx_sum,
    input  wire         ing_tx_vrd_valid,
    input  wire         ing_tx_vrd_admit,
    output reg          tx_vrd_wait_q,
    output reg  [  5:0] tx_stg_session_q,
    // beats toward the output stage
    input  wire         tx_out_free,
    output reg          tx_pay_valid,
    output wire         tx_emit_pay,
    output wire         tx_pay_hold,
    output wire         tx_pay_end,
    output reg          tx_pay_poison,
    output reg  [ 63:0] tx_pay_data,
    output wire         tx_pay_idle,
    // frame description of the payload slot
    output reg  [  2:0] tx_pay_kind,
    output reg  [  2:0] tx_pay_ctrl,
    output reg  [  5:0] tx_pay_session,
    output reg  [ 31:0] tx_pay_seq,
    output reg  [ 13:0] tx_pay_len,
    output reg  [ 31:0] tx_pay_ack,
    output reg  [ 31:0] tx_pay_stamp,
    output reg  [  3:0] tx_pay_last_bytes
);

  `include "bk_defs.vh"
  `include "bk_tx_defs.vh"

  localparam [BK_TX_BEAT_IDX_W-1:0] PAY_BEAT = BK_TX_PAY_BEAT[BK_TX_BEAT_IDX_W-1:0];
  localparam integer ROW_BYTES = 32;
  localparam integer WIN_BYTES = 40;
  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_REQ = 2'd1;
  localparam [1:0] RD_ACTIVE = 2'd2;
  localparam [1:0] RD_CANCEL = 2'd3;

  // Payload slot
  reg [BK_TX_ID_W-1:0] tx_pay_id;
  reg tx_pay_abort;
  reg tx_pay_abortable;
  reg [BK_TX_BEAT_IDX_W-1:0] tx_pay_beat;
  reg [BK_TX_BEAT_IDX_W-1:0] tx_pay_last_beat;
  reg [47:0] tx_pay_lead;

  // Rotated row waiting for the emitter
  reg tx_row_valid;
  reg [8*WIN_BYTES-1:0] tx_row_data;
  reg [2:0] tx_row_drop;
  reg tx_row_last;
  reg [2:0] tx_row_rot;
  reg [BK_TX_ID_W-1:0] tx_row_id;

  // Emitter row
  reg tx_emit_valid;
  reg [8*WIN_BYTES-1:0] tx_emit_data;
  reg [2:0] tx_emit_ptr;
  reg tx_emit_last;
  reg [2:0] tx_emit_rot;

  // Segment read
  reg [1:0] tx_read_state;
  reg [BK_TX_ID_W-1:0] tx_read_id;
  reg tx_read_first;
  reg [2:0] tx_read_rot;
  reg tx_read_sum_seen;
  reg [1:0] tx_sum_skip;
  reg tx_read_stg;
  reg tx_stg_drain_q;

  // A staging frame waits for its verdict before its last beat, and a reject poisons it
  wire tx_vrd_kill = ing_tx_vrd_valid && !ing_tx_vrd_admit;

  // Ownership of the read and of the waiting row
  wire tx_head_live = tx_head_valid && !tx_head_abort;
  wire tx_pay_live = tx_pay_valid && !tx_pay_abort;
  wire tx_read_live = (tx_head_live && (tx_head_id == tx_read_id)) || (tx_pay_live
      && (tx_pay_id == tx_read_id));
  wire tx_row_for_pay = tx_row_valid && tx_pay_live && (tx_row_id == tx_pay_id);
  wire tx_row_orphan = tx_row_valid && !tx_row_for_pay && !(tx_head_live
      && (tx_row_id == tx_head_id));

  // Emit from the payload slot
  reg tx_pay_ok;
  reg tx_pay_merge;
  integer k;
  wire tx_pay_abort_now = tx_pay_abort || (tx_abort_req && tx_pay_abortable);
  always @(*) begin
    tx_pay_ok = 1'b0;
    tx_pay_data = 64'd0;
    tx_pay_merge = 1'b0;
    tx_pay_poison = 1'b0;
    if (tx_pay_valid) begin
      if (tx_pay_abort_now) begin
        tx_pay_ok = 1'b1;
        tx_pay_poison = 1'b1;
      end else if (tx_emit_valid) begin
        if (tx_emit_ptr != 3'd4) begin
          tx_pay_ok   = 1'b1;
          tx_pay_data = tx_emit_data[64*tx_emit_ptr[1:0]+:64];
        end else if (tx_emit_last) begin
          tx_pay_ok   = 1'b1;
          tx_pay_data = tx_emit_data[256+:64];
        end else if (tx_row_for_pay) begin
          tx_pay_ok = 1'b1;
          tx_pay_merge = 1'b1;
          for (k = 0; k < 8; k = k + 1) begin
            tx_pay_data[8*k+:8] = (k < tx_emit_rot) ? tx_emit_data[256+8*k+:8]
                : tx_row_data[8*k+:8];
          end
        end
      end
    end
  end
  wire tx_pay_at_last = tx_pay_beat == tx_pay_last_beat;
  assign tx_pay_hold = tx_pay_valid && !tx_pay_abort_now && (tx_pay_kind == BK_FR_SPEC) &&
      tx_pay_at_last && tx_vrd_wait_q;
  assign tx_pay_end = tx_pay_poison || tx_pay_at_last;
  assign tx_emit_pay = tx_out_free && tx_pay_ok && !tx_pay_hold;
  wire tx_pay_retire = tx_emit_pay && tx_pay_end;
  wire tx_pay_first_load = tx_pay_live && !tx_emit_valid && tx_row_for_pay;

  // Payload slot control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_pay_valid <= 1'b0;
      tx_pay_id <= {BK_TX_ID_W{1'b0}};
      tx_pay_abort <= 1'b0;
      tx_pay_abortable <= 1'b0;
      tx_pay_kind <= BK_FR_DATA;
      tx_pay_ctrl <= BK_CTRL_SYN;
      tx_pay_session <= {BK_SESSION_W{1'b0}};
      tx_pay_seq <= 32'd0;
      tx_pay_len <= {BK_LEN_W{1'b0}};
      tx_pay_ack <= 32'd0;
      tx_pay_stamp <= 32'd0;
      tx_pay_beat <= {BK_TX_BEAT_IDX_W{1'b0}};
      tx_pay_last_beat <= {BK_TX_BEAT_IDX_W{1'b0}};
      tx_pay_last_bytes <= 4'd8;
      tx_pay_lead <= 48'd0;
    end else if (tx_head_handover) begin
      tx_pay_valid <= 1'b1;
      tx_pay_id <= tx_head_id;
      tx_pay_abort <= (tx_abort_req && tx_hdr_abortable) || (tx_vrd_kill && tx_head_spec);
      tx_pay_abortable <= tx_hdr_abortable;
      tx_pay_kind <= tx_hdr_kind;
      tx_pay_ctrl <= tx_hdr_ctrl;
      tx_pay_session <= tx_hdr_session;
      tx_pay_seq <= tx_hdr_seq;
      tx_pay_len <= tx_hdr_len;
      tx_pay_ack <= tx_hdr_ack;
      tx_pay_stamp <= tx_hdr_stamp;
      tx_pay_beat <= PAY_BEAT;
      tx_pay_last_beat <= tx_hdr_last_beat;
      tx_pay_last_bytes <= tx_hdr_last_bytes;
      tx_pay_lead <= tx_hdr_pay_lead;
    end else if (tx_pay_retire) begin
      tx_pay_valid <= 1'b0;
      tx_pay_abort <= 1'b0;
    end else begin
      if (tx_emit_pay) begin
        tx_pay_beat <= tx_pay_beat + 1'b1;
      end
      if ((tx_abort_req && tx_pay_valid && tx_pay_abortable) ||
          (tx_vrd_kill && tx_pay_valid && (tx_pay_kind == BK_FR_SPEC))) begin
        tx_pay_abort <= 1'b1;
      end
    end
  end

  // Take rows from bk_rtx, or from the staging buffer for a staging frame
  wire [4:0] tx_in_skip = tx_read_stg ? 5'd0 : rtx_tx_row_skip;
  wire [255:0] tx_in_data = tx_read_stg ? ing_tx_row_data : rtx_tx_row_data;
  wire tx_in_last = tx_read_stg ? ing_tx_row_last : rtx_tx_row_last;
  wire tx_in_fire = tx_read_stg ? (ing_tx_row_valid && tx_ing_row_ready && !tx_stg_drain_q) :
      (rtx_tx_row_valid && tx_rtx_row_ready);
  wire tx_in_take = tx_in_fire && (!tx_read_stg || tx_read_live);

  // Rotate an incoming row so that payload byte 0 lands on lane 6
  wire [2:0] tx_in_rot = tx_read_first ? (3'd6 - tx_in_skip[2:0]) : tx_read_rot;
  wire [2:0] tx_in_drop = {1'b0, tx_in_skip[4:3]} + {2'b00, (tx_in_skip[2:0] == 3'd7)};
  reg [8*WIN_BYTES-1:0] tx_in_wide;
  always @(*) begin
    tx_in_wide = {{(8 * (WIN_BYTES - ROW_BYTES)) {1'b0}}, tx_in_data} << (8 * tx_in_rot);
  end

  // Waiting row
  wire tx_row_use = tx_pay_first_load || (tx_emit_pay && tx_pay_merge);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_row_valid <= 1'b0;
      tx_row_data <= {(8 * WIN_BYTES) {1'b0}};
      tx_row_drop <= 3'd0;
      tx_row_last <= 1'b0;
      tx_row_rot <= 3'd0;
      tx_row_id <= {BK_TX_ID_W{1'b0}};
    end else if (tx_in_take) begin
      tx_row_valid <= 1'b1;
      tx_row_data <= tx_in_wide;
      tx_row_drop <= tx_read_first ? tx_in_drop : 3'd0;
      tx_row_last <= tx_in_last;
      tx_row_rot <= tx_in_rot;
      tx_row_id <= tx_read_id;
    end else if (tx_row_use || tx_row_orphan) begin
      tx_row_valid <= 1'b0;
    end
  end

  // Put header bytes 48 to 53 in front of payload byte 0
  reg [8*WIN_BYTES-1:0] tx_first_row;
  integer m;
  always @(*) begin
    tx_first_row = tx_row_data;
    for (m = 0; m < 6; m = m + 1) begin
      tx_first_row[64*tx_row_drop+8*m+:8] = tx_pay_lead[8*m+:8];
    end
  end

  // Emitter row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_emit_valid <= 1'b0;
      tx_emit_data  <= {(8 * WIN_BYTES) {1'b0}};
      tx_emit_ptr   <= 3'd0;
      tx_emit_last  <= 1'b0;
      tx_emit_rot   <= 3'd0;
    end else if (tx_pay_retire || !tx_pay_valid) begin
      tx_emit_valid <= 1'b0;
    end else if (tx_pay_first_load) begin
      tx_emit_valid <= 1'b1;
      tx_emit_data  <= tx_first_row;
      tx_emit_ptr   <= tx_row_drop;
      tx_emit_last  <= tx_row_last;
      tx_emit_rot   <= tx_row_rot;
    end else if (tx_emit_pay && tx_pay_merge) begin
      tx_emit_data <= tx_row_data;
      tx_emit_ptr  <= 3'd1;
      tx_emit_last <= tx_row_last;
      tx_emit_rot  <= tx_row_rot;
    end else if (tx_emit_pay) begin
      tx_emit_ptr <= tx_emit_ptr + 3'd1;
    end
  end

  // Segment read: one outstanding at a time, cancelled when its frame is aborted
  wire tx_grant_pay = (sch_tx_kind == BK_FR_DATA || sch_tx_kind == BK_FR_RETX ||
                    sch_tx_kind == BK_FR_PROBE) && (sch_tx_len != {BK_LEN_W{1'b0}});
  reg tx_head_read_issued;
  wire tx_read_from_grant = tx_grant && tx_grant_pay && (tx_read_state == RD_IDLE);
  wire tx_read_from_head = !tx_grant && (tx_read_state == RD_IDLE) && tx_head_live
      && !tx_head_abort_now && tx_hdr_has_pay && !tx_head_read_issued && !tx_head_spec &&
      (!tx_head_early || tx_head_lat_q);
  wire tx_read_from_lat = tx_lat_set && (tx_read_state == RD_IDLE) && !tx_head_read_issued;
  wire tx_in_end = tx_in_fire && tx_in_last;

  assign tx_rtx_seg_cancel = (tx_read_state == RD_CANCEL);
  assign tx_rtx_row_ready = (tx_read_state == RD_ACTIVE) && !tx_read_stg && !tx_row_valid;
  assign tx_ing_row_ready = ((tx_read_state == RD_ACTIVE) && tx_read_stg &&
      (!tx_row_valid || !tx_read_live)) || tx_stg_drain_q;
  assign tx_hdr_psum = tx_head_spec ? ing_tx_sum : rtx_tx_sum;
  assign tx_hdr_psum_valid = tx_head_spec ? (ing_tx_sum_valid && tx_head_live) :
      (rtx_tx_sum_valid && (tx_sum_skip == 2'd0) && tx_head_live && !tx_read_stg &&
       (tx_head_id == tx_read_id) && (tx_read_state == RD_ACTIVE));

  // Start the wait for beat 1 when bk_rtx accepts the header frame's read
  assign tx_head_read_accept = (tx_read_state == RD_REQ) && rtx_tx_seg_ready && tx_head_valid &&
      (tx_read_id == tx_head_id);

  // A cancelled read still returns its sum if it was not out yet, so drop that many sums. Two
  // reads can be cancelled before the first of their sums is back.
  wire tx_skip_add = (tx_read_state == RD_CANCEL) && !tx_read_sum_seen &&
      !(rtx_tx_sum_valid && (tx_sum_skip == 2'd0));
  wire tx_skip_drop = rtx_tx_sum_valid && (tx_sum_skip != 2'd0);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_read_sum_seen <= 1'b0;
      tx_sum_skip <= 2'd0;
    end else begin
      if ((tx_read_state == RD_REQ) && rtx_tx_seg_ready) begin
        tx_read_sum_seen <= 1'b0;
      end else if (rtx_tx_sum_valid && (tx_sum_skip == 2'd0)) begin
        tx_read_sum_seen <= 1'b1;
      end

      tx_sum_skip <= tx_sum_skip + {1'b0, tx_skip_add} - {1'b0, tx_skip_drop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_read_state <= RD_IDLE;
      tx_read_stg <= 1'b0;
      tx_stg_drain_q <= 1'b0;
      tx_stg_session_q <= {BK_SESSION_W{1'b0}};
      tx_vrd_wait_q <= 1'b0;
      tx_read_id <= {BK_TX_ID_W{1'b0}};
      tx_read_first <= 1'b0;
      tx_read_rot <= 3'd0;
      tx_head_read_issued <= 1'b0;
      tx_rtx_seg_valid <= 1'b0;
      tx_rtx_seg_session <= {BK_SESSION_W{1'b0}};
      tx_rtx_seg_seq <= 32'd0;
      tx_rtx_seg_len <= {BK_LEN_W{1'b0}};
    end else begin
      if (tx_grant) begin
        tx_head_read_issued <= tx_read_from_grant;
      end else if (tx_read_from_head || tx_read_from_lat) begin
        tx_head_read_issued <= 1'b1;
      end

      if (tx_in_take && tx_read_first) begin
        tx_read_rot <= tx_in_rot;
      end
      if (tx_in_take) begin
        tx_read_first <= 1'b0;
      end

      // Wait for the verdict of a staging frame
      if (tx_grant_spec) begin
        tx_vrd_wait_q <= 1'b1;
        tx_stg_session_q <= sch_tx_session;
      end else if (ing_tx_vrd_valid) begin
        tx_vrd_wait_q <= 1'b0;
      end

      // Take the rest of an aborted staging frame's rows beside the read port
      if (ing_tx_row_valid && ing_tx_row_last && tx_stg_drain_q) begin
        tx_stg_drain_q <= 1'b0;
      end else if ((tx_read_state == RD_ACTIVE) && tx_read_stg && !tx_read_live && !tx_in_end) begin
        tx_stg_drain_q <= 1'b1;
      end

      case (tx_read_state)
        RD_IDLE: begin
          if (tx_grant_spec) begin
            tx_read_state <= RD_ACTIVE;
            tx_read_stg <= 1'b1;
            tx_read_id <= tx_next_id;
            tx_read_first <= 1'b1;
          end else if (tx_read_from_grant || tx_read_from_head || tx_read_from_lat) begin
            tx_read_state <= RD_REQ;
            tx_read_id <= tx_read_from_grant ? tx_next_id : tx_head_id;
            tx_rtx_seg_valid <= 1'b1;
            tx_rtx_seg_session <= tx_read_from_grant ? sch_tx_session : tx_hdr_session;
            tx_rtx_seg_seq <= tx_read_from_grant ? sch_tx_seq : tx_hdr_seq;
            tx_rtx_seg_len <= tx_read_from_grant ? sch_tx_len : (tx_read_from_lat ? sch_tx_lat_len :
                tx_hdr_len);
          end
        end
        RD_REQ: begin
          if (rtx_tx_seg_ready) begin
            tx_rtx_seg_valid <= 1'b0;
            tx_read_first <= 1'b1;
            tx_read_state <= tx_read_live ? RD_ACTIVE : RD_CANCEL;
          end
        end
        RD_ACTIVE: begin
          // A dead staging frame's rows go on to the drain, so the next read can start
          if (tx_in_end || (!tx_read_live && tx_read_stg)) begin
            tx_read_state <= RD_IDLE;
            tx_read_stg   <= 1'b0;
          end else if (!tx_read_live) begin
            tx_read_state <= RD_CANCEL;
          end
        end
        default: begin
          tx_read_state <= RD_IDLE;
        end
      endcase
    end
  end

  assign tx_pay_idle = !tx_pay_valid && (tx_read_state == RD_IDLE) && !tx_row_valid &&
      !tx_vrd_wait_q && !tx_stg_drain_q;

endmodule
