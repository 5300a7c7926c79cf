// Venue framing checker

module bk_vrx_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         trx_vrx_valid,
    input logic         vrx_trx_ready,
    input logic [ 14:0] trx_vrx_end,
    input logic         vrx_rxp_free_valid,
    input logic [ 14:0] vrx_rxp_free_ptr,
    input logic         ing_vrx_rej_valid,
    input logic         vrx_ing_rej_ready,
    input logic         con_vrx_evt_valid,
    input logic         vrx_con_evt_ready,
    input logic [255:0] m_rsp_tdata,
    input logic [ 31:0] m_rsp_tkeep,
    input logic         m_rsp_tlast,
    input logic         m_rsp_tvalid,
    input logic         m_rsp_tready,
    input logic [  1:0] m_rsp_tuser,
    input logic [ 13:0] m_rsp_tdest,
    input logic [  3:0] skid_wr_q,
    input logic [  3:0] skid_rd_q,
    input logic [  4:0] beat_wr_q,
    input logic [  4:0] beat_rd_q,
    input logic         copy_active_q,
    input logic         rd_active_q
);

  // Stream handshake
  property p_stream_stable;
    @(posedge clk) disable iff (!rst_n) m_rsp_tvalid && !m_rsp_tready |=> m_rsp_tvalid && $stable(
        {m_rsp_tdata, m_rsp_tkeep, m_rsp_tlast, m_rsp_tuser, m_rsp_tdest}
    );
  endproperty
  a_stream_stable :
  assert property (p_stream_stable);

  // Byte enables run from bit 0, full on every beat but the last
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_tvalid |-> (m_rsp_tkeep != 0) && ((m_rsp_tkeep & (m_rsp_tkeep + 32'd1)) == 0));
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_tvalid && !m_rsp_tlast |-> &m_rsp_tkeep);

  // Engine messages are one beat
  a_engine_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_tvalid && (m_rsp_tuser == 2'd1 || m_rsp_tuser == 2'd3) |-> m_rsp_tlast);

  // No interleaving inside a message
  logic in_msg_q;
  logic [15:0] msg_route_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_msg_q <= 1'b0;
      msg_route_q <= 16'd0;
    end else if (m_rsp_tvalid && m_rsp_tready) begin
      in_msg_q <= !m_rsp_tlast;
      msg_route_q <= {m_rsp_tuser, m_rsp_tdest};
    end
  end

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_tvalid && in_msg_q |-> {m_rsp_tuser, m_rsp_tdest} == msg_route_q);

  // Ring space comes back in order, at the end of the accepted segment
  logic [14:0] last_end_q;
  logic [ 1:0] seg_open_q;
  logic [14:0] last_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_end_q  <= 15'd0;
      seg_open_q  <= 2'd0;
      last_free_q <= 15'd0;
    end else begin
      if (trx_vrx_valid && vrx_trx_ready) last_end_q <= trx_vrx_end;
      case ({
        trx_vrx_valid && vrx_trx_ready, vrx_rxp_free_valid
      })
        2'b10:   seg_open_q <= seg_open_q + 2'd1;
        2'b01:   seg_open_q <= seg_open_q - 2'd1;
        default: ;
      endcase
      if (vrx_rxp_free_valid) last_free_q <= vrx_rxp_free_ptr;
    end
  end

  a_one_segment :
  assert property (@(posedge clk) disable iff (!rst_n) seg_open_q <= 2'd1);
  a_free_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      vrx_rxp_free_valid |-> seg_open_q == 2'd1 && vrx_rxp_free_ptr == last_end_q);
  a_free_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      vrx_rxp_free_valid |-> 15'(vrx_rxp_free_ptr - last_free_q) < 15'd9216)
  else $error("free pointer %0d after %0d", vrx_rxp_free_ptr, last_free_q);

  // Every accepted reject and event leaves exactly once
  int   rej_open_q;
  int   evt_open_q;
  logic rsp_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_first_q <= 1'b1;
    end else if (m_rsp_tvalid && m_rsp_tready) begin
      rsp_first_q <= m_rsp_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_open_q <= 0;
      evt_open_q <= 0;
    end else begin
      rej_open_q <= rej_open_q + int'(ing_vrx_rej_valid && vrx_ing_rej_ready) -
          int'(m_rsp_tvalid && m_rsp_tready && (m_rsp_tuser == 2'd1 ||
                                                  (m_rsp_tuser == 2'd2 && rsp_first_q &&
                                                   m_rsp_tdata[23:16] == 8'h20)));
      evt_open_q <= evt_open_q + int'(con_vrx_evt_valid && vrx_con_evt_ready) -
          int'(m_rsp_tvalid && m_rsp_tready && m_rsp_tuser == 2'd3);
    end
  end

  // Buffer, spare, skid and output register hold at most four
  a_reject_once :
  assert property (@(posedge clk) disable iff (!rst_n) rej_open_q >= 0 && rej_open_q <= 4);
  a_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) evt_open_q >= 0 && evt_open_q <= 4);

  // FIFOs stay within their depth
  a_skid_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(skid_wr_q - skid_rd_q) <= 4'd8);
  a_beat_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(beat_wr_q - beat_rd_q) <= 5'd16);

  // The ring reader is idle whenever a descriptor can be taken, because it loads from the port
  a_reader_idle_at_ready :
  assert property (@(posedge clk) disable iff (!rst_n) vrx_trx_ready |-> !rd_active_q);

  // Nothing accepted in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !vrx_trx_ready && !vrx_ing_rej_ready &&
      !vrx_con_evt_ready && !m_rsp_tvalid);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_rsp_tvalid && !m_rsp_tready && in_msg_q);

endmodule

bind bk_vrx bk_vrx_sva u_bk_vrx_sva (.*);
