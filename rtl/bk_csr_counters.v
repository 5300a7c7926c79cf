// Per-session counter RAM

module bk_csr_counters (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 4:0] src_valid,
    input  wire [29:0] src_session,
    input  wire [19:0] src_id,
    input  wire [69:0] src_amount,
    input  wire        clear_valid,
    input  wire [ 5:0] clear_session,
    input  wire        rd_req,
    input  wire [ 9:0] rd_index,
    output reg         rd_ack,
    output reg  [31:0] rd_data,
    output wire        cnt_overflow
);

  `include "bk_defs.vh"

  localparam integer SOURCES = 5;
  localparam integer FIFO_DEPTH = 8;
  localparam integer FIFO_PTR_W = 3;
  localparam integer EVT_W = BK_SESSION_W + BK_CNT_W + BK_CNT_AMOUNT_W;
  localparam integer INDEX_W = BK_SESSION_W + BK_CNT_W;

  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_UPDATE = 2'd1;
  localparam [1:0] OP_CLEAR = 2'd2;
  localparam [1:0] OP_READ = 2'd3;

  // Event FIFOs, one per source
  wire [SOURCES*EVT_W-1:0] fifo_head;
  reg  [     FIFO_PTR_W:0] fifo_wr_q                             [        0:SOURCES-1];
  reg  [     FIFO_PTR_W:0] fifo_rd_q                             [        0:SOURCES-1];
  wire [      SOURCES-1:0] fifo_empty;
  wire [      SOURCES-1:0] fifo_full;
  wire [      SOURCES-1:0] fifo_pop;
  reg  [      SOURCES-1:0] overflow_q;

  genvar src;
  generate
    for (src = 0; src < SOURCES; src = src + 1) begin : g_fifo
      wire [EVT_W-1:0] fifo_evt;
      assign fifo_evt = {
        src_session[src*BK_SESSION_W+:BK_SESSION_W],
        src_id[src*BK_CNT_W+:BK_CNT_W],
        src_amount[src*BK_CNT_AMOUNT_W+:BK_CNT_AMOUNT_W]
      };
      assign fifo_empty[src] = (fifo_wr_q[src] == fifo_rd_q[src]);
      assign fifo_full[src]  = (fifo_wr_q[src][FIFO_PTR_W-1:0] == fifo_rd_q[src][FIFO_PTR_W-1:0])
                             && (fifo_wr_q[src][FIFO_PTR_W] != fifo_rd_q[src][FIFO_PTR_W]);

      reg [EVT_W-1:0] fifo_q[0:FIFO_DEPTH-1];

      always @(posedge clk) begin
        if (src_valid[src] && !fifo_full[src]) begin
          fifo_q[fifo_wr_q[src][FIFO_PTR_W-1:0]] <= fifo_evt;
        end
      end

      assign fifo_head[src*EVT_W+:EVT_W] = fifo_q[fifo_rd_q[src][FIFO_PTR_W-1:0]];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_wr_q[src]  <= {(FIFO_PTR_W + 1) {1'b0}};
          fifo_rd_q[src]  <= {(FIFO_PTR_W + 1) {1'b0}};
          overflow_q[src] <= 1'b0;
        end else begin
          if (src_valid[src] && !fifo_full[src]) begin
            fifo_wr_q[src] <= fifo_wr_q[src] + 1'b1;
          end
          if (fifo_pop[src]) begin
            fifo_rd_q[src] <= fifo_rd_q[src] + 1'b1;
          end
          overflow_q[src] <= src_valid[src] && fifo_full[src];
        end
      end
    end
  endgenerate

  assign cnt_overflow = |overflow_q;

  // Round-robin pick among sources, padded to a power of two
  wire [7:0] fifo_empty_pad = {{(8 - SOURCES) {1'b1}}, fifo_empty};
  wire [8*EVT_W-1:0] fifo_head_pad = {{((8 - SOURCES) * EVT_W) {1'b0}}, fifo_head};
  reg  [2:0] rr_last_q;
  reg  [2:0] pick;
  reg        pick_valid;
  integer    step;
  reg  [3:0] cand_sum;
  reg  [2:0] cand;

  always @(*) begin
    pick       = 3'd0;
    pick_valid = 1'b0;
    for (step = 1; step <= SOURCES; step = step + 1) begin
      cand_sum = {1'b0, rr_last_q} + step[3:0];
      cand = (cand_sum >= 4'd5) ? cand_sum[2:0] - 3'd5 : cand_sum[2:0];
      if (!pick_valid && !fifo_empty_pad[cand]) begin
        pick       = cand;
        pick_valid = 1'b1;
      end
    end
  end

  // Clear sequencer for a newly opened session
  reg                clear_busy_q;
  reg  [BK_SESSION_W-1:0] clear_session_q;
  reg  [BK_CNT_W-1:0] clear_id_q;

  // Choose the RAM operation: clear, then register read, then an event
  reg  [1:0] op_s0;
  reg  [INDEX_W-1:0] index_s0;
  reg  [BK_CNT_AMOUNT_W-1:0] amount_s0;
  wire [EVT_W-1:0] pick_evt;

  assign pick_evt = fifo_head_pad[pick*EVT_W+:EVT_W];

  reg rd_pending_q;

  always @(*) begin
    op_s0     = OP_NONE;
    index_s0  = {INDEX_W{1'b0}};
    amount_s0 = {BK_CNT_AMOUNT_W{1'b0}};
    if (clear_busy_q) begin
      op_s0    = OP_CLEAR;
      index_s0 = {clear_session_q, clear_id_q};
    end else if (rd_req && !rd_pending_q) begin
      op_s0    = OP_READ;
      index_s0 = rd_index;
    end else if (pick_valid) begin
      op_s0     = OP_UPDATE;
      index_s0  = pick_evt[EVT_W-1:BK_CNT_AMOUNT_W];
      amount_s0 = pick_evt[BK_CNT_AMOUNT_W-1:0];
    end
  end

  genvar pop_src;
  generate
    for (pop_src = 0; pop_src < SOURCES; pop_src = pop_src + 1) begin : g_pop
      assign fifo_pop[pop_src] = (op_s0 == OP_UPDATE) && (pick == pop_src);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last_q       <= 3'd0;
      clear_busy_q    <= 1'b0;
      clear_session_q <= {BK_SESSION_W{1'b0}};
      clear_id_q      <= {BK_CNT_W{1'b0}};
      rd_pending_q    <= 1'b0;
    end else begin
      if (op_s0 == OP_UPDATE) begin
        rr_last_q <= pick;
      end
      if (clear_valid) begin
        clear_busy_q    <= 1'b1;
        clear_session_q <= clear_session;
        clear_id_q      <= {BK_CNT_W{1'b0}};
      end else if (clear_busy_q) begin
        clear_id_q <= clear_id_q + 1'b1;
        if (&clear_id_q) begin
          clear_busy_q <= 1'b0;
        end
      end
      if (op_s0 == OP_READ) begin
        rd_pending_q <= 1'b1;
      end else if (!rd_req) begin
        rd_pending_q <= 1'b0;
      end
    end
  end

  // Read, add and write back, forwarding the previous write
  reg  [1:0] op_s1;
  reg  [INDEX_W-1:0] index_s1;
  reg  [BK_CNT_AMOUNT_W-1:0] amount_s1;
  wire [31:0] ram_rd_data;
  reg  [INDEX_W-1:0] last_wr_index_q;
  reg  [31:0] last_wr_data_q;
  reg         last_wr_valid_q;
  wire [31:0] old_s1;
  wire [31:0] increment_s1;
  wire        wr_en_s1;
  wire [31:0] wr_data_s1;
  wire        seg_counter_s1;

  assign old_s1 = (last_wr_valid_q && (last_wr_index_q == index_s1)) ? last_wr_data_q : ram_rd_data;
  assign seg_counter_s1 = (index_s1[BK_CNT_W-1:0] == BK_CNT_TX_SEGMENTS) ||
                          (index_s1[BK_CNT_W-1:0] == BK_CNT_RX_SEGMENTS);
  assign increment_s1 = seg_counter_s1 ? 32'd1 : {{(32 - BK_CNT_AMOUNT_W) {1'b0}}, amount_s1};
  assign wr_en_s1 = (op_s1 == OP_UPDATE) || (op_s1 == OP_CLEAR);
  assign wr_data_s1 = (op_s1 == OP_CLEAR) ? 32'd0 : old_s1 + increment_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1           <= OP_NONE;
      index_s1        <= {INDEX_W{1'b0}};
      amount_s1       <= {BK_CNT_AMOUNT_W{1'b0}};
      last_wr_index_q <= {INDEX_W{1'b0}};
      last_wr_data_q  <= 32'd0;
      last_wr_valid_q <= 1'b0;
      rd_ack          <= 1'b0;
      rd_data         <= 32'd0;
    end else begin
      op_s1           <= op_s0;
      index_s1        <= index_s0;
      amount_s1       <= amount_s0;
      last_wr_valid_q <= wr_en_s1;
      if (wr_en_s1) begin
        last_wr_index_q <= index_s1;
        last_wr_data_q  <= wr_data_s1;
      end
      rd_ack <= (op_s1 == OP_READ);
      if (op_s1 == OP_READ) begin
        rd_data <= old_s1;
      end
    end
  end

  bk_ram_1w1r #(
      .WIDTH (32),
      .DEPTH (BK_SESSIONS * 16),
      .ADDR_W(INDEX_W)
  ) u_counter_ram (
      .clk        (clk),
      .ram_wr_en  (wr_en_s1),
      .ram_wr_addr(index_s1),
      .ram_wr_data(wr_data_s1),
      .ram_rd_en  (op_s0 != OP_NONE),
      .ram_rd_addr(index_s0),
      .ram_rd_data(ram_rd_data)
  );

endmodule
