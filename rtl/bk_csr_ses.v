// Session settings table and events

module bk_csr_ses (
    input wire clk,
    input wire rst_n,

    // Register writes
    input wire        ses_wr_valid,
    input wire [ 5:0] ses_wr_session,
    input wire [ 3:0] ses_wr_word,
    input wire [31:0] ses_wr_data,
    input wire        ses_cmd_valid,
    input wire [ 5:0] ses_cmd_session,
    input wire [ 2:0] ses_cmd_code,

    // Register reads, answered in the next cycle
    input  wire        ses_rd_valid,
    input  wire [ 5:0] ses_rd_session,
    input  wire [ 3:0] ses_rd_word,
    output wire [31:0] ses_rd_data,

    output wire ses_busy,
    output wire ses_ready,

    // Settings events
    output reg        csr_set_valid,
    output reg [ 5:0] csr_set_session,
    output reg [ 3:0] csr_set_word,
    output reg [31:0] csr_set_data,

    // Session commands
    output reg       csr_cmd_valid,
    output reg [5:0] csr_cmd_session,
    output reg [2:0] csr_cmd_code
);

  `include "bk_defs.vh"
  `include "bk_regs.vh"

  localparam integer WordW = BK_SET_WORD_W;
  localparam integer IndexW = BK_SESSION_W + WordW;
  localparam [WordW-1:0] LastRowWord = BK_SES_KEEPALIVE[5:2];

  // Bits a register of the session block stores
  function automatic [31:0] ses_word_mask;
    input [WordW-1:0] word;
    begin
      case (word)
        BK_SES_CTRL[5:2]:        ses_word_mask = 32'h0000_0007;
        BK_SES_NEXTHOP_HI[5:2]:  ses_word_mask = 32'h0001_FFFF;
        BK_SES_TCP[5:2]:         ses_word_mask = 32'h0F0F_3FFF;
        BK_SES_CUTOFF[5:2]:      ses_word_mask = 32'h000F_FFFF;
        BK_SES_ORDER_LIMIT[5:2]: ses_word_mask = 32'h0000_FFFF;
        BK_SES_QUEUE_LIMIT[5:2]: ses_word_mask = 32'h0007_FFFF;
        BK_SES_PARTITION[5:2]:   ses_word_mask = 32'h0000_7F3F;
        BK_SES_DELACK[5:2]:      ses_word_mask = 32'h00FF_FFFF;
        BK_SES_CMD[5:2]:         ses_word_mask = 32'h0000_0000;
        default:                 ses_word_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  // Clear every word after reset
  reg              ses_clear_q;
  reg [IndexW-1:0] ses_clear_index_q;

  assign ses_ready = !ses_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ses_clear_q       <= 1'b1;
      ses_clear_index_q <= {IndexW{1'b0}};
    end else if (ses_clear_q) begin
      ses_clear_index_q <= ses_clear_index_q + 1'b1;
      if (&ses_clear_index_q) begin
        ses_clear_q <= 1'b0;
      end
    end
  end

  // Row sent ahead of an open
  reg                    ses_row_busy_q;
  reg                    ses_row_issue_q;
  reg [BK_SESSION_W-1:0] ses_row_session_q;
  reg [       WordW-1:0] ses_row_word_q;
  reg                    ses_row_rd_q;
  reg [       WordW-1:0] ses_row_rd_word_q;
  reg [             1:0] ses_row_tail_q;

  assign ses_busy = ses_row_busy_q;

  // Give the read port to register reads first
  wire ses_row_rd = ses_row_issue_q && !ses_rd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ses_row_busy_q    <= 1'b0;
      ses_row_issue_q   <= 1'b0;
      ses_row_session_q <= {BK_SESSION_W{1'b0}};
      ses_row_word_q    <= {WordW{1'b0}};
      ses_row_rd_q      <= 1'b0;
      ses_row_rd_word_q <= {WordW{1'b0}};
      ses_row_tail_q    <= 2'd0;
    end else begin
      ses_row_rd_q      <= ses_row_rd;
      ses_row_rd_word_q <= ses_row_word_q;
      ses_row_tail_q    <= {ses_row_tail_q[0], ses_row_rd_q && (ses_row_rd_word_q == LastRowWord)};

      if (ses_cmd_valid && (ses_cmd_code == BK_CMD_OPEN)) begin
        ses_row_busy_q    <= 1'b1;
        ses_row_issue_q   <= 1'b1;
        ses_row_session_q <= ses_cmd_session;
        ses_row_word_q    <= {WordW{1'b0}};
      end

      if (ses_row_rd) begin
        ses_row_word_q <= ses_row_word_q + 1'b1;
        if (ses_row_word_q == LastRowWord) begin
          ses_row_issue_q <= 1'b0;
        end
      end

      if (ses_row_tail_q[1]) begin
        ses_row_busy_q <= 1'b0;
      end
    end
  end

  // Settings RAM
  wire [31:0] ses_ram_rd_data;

  bk_ram_1w1r #(
      .WIDTH (32),
      .DEPTH (BK_SESSIONS * 16),
      .ADDR_W(IndexW)
  ) u_table (
      .clk(clk),
      .ram_wr_en(ses_clear_q || ses_wr_valid),
      .ram_wr_addr(ses_clear_q ? ses_clear_index_q : {ses_wr_session, ses_wr_word}),
      .ram_wr_data(ses_clear_q ? 32'd0 : (ses_wr_data & ses_word_mask(ses_wr_word))),
      .ram_rd_en(ses_rd_valid || ses_row_rd),
      .ram_rd_addr(ses_rd_valid ? {ses_rd_session, ses_rd_word} : {ses_row_session_q, ses_row_word_q}),
      .ram_rd_data(ses_ram_rd_data)
  );

  assign ses_rd_data = ses_ram_rd_data;

  // Send writes and the row as events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_set_valid   <= 1'b0;
      csr_set_session <= {BK_SESSION_W{1'b0}};
      csr_set_word    <= {WordW{1'b0}};
      csr_set_data    <= 32'd0;
    end else begin
      csr_set_valid <= ses_wr_valid || ses_row_rd_q;
      if (ses_row_rd_q) begin
        csr_set_session <= ses_row_session_q;
        csr_set_word    <= ses_row_rd_word_q;
        csr_set_data    <= ses_ram_rd_data;
      end else if (ses_wr_valid) begin
        csr_set_session <= ses_wr_session;
        csr_set_word    <= ses_wr_word;
        csr_set_data    <= ses_wr_data & ses_word_mask(ses_wr_word);
      end
    end
  end

  // Commands: an open follows its row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_cmd_valid   <= 1'b0;
      csr_cmd_session <= {BK_SESSION_W{1'b0}};
      csr_cmd_code    <= BK_CMD_NONE;
    end else begin
      csr_cmd_valid <= 1'b0;
      if (ses_row_tail_q[1]) begin
        csr_cmd_valid   <= 1'b1;
        csr_cmd_session <= ses_row_session_q;
        csr_cmd_code    <= BK_CMD_OPEN;
      end else if (ses_cmd_valid && (ses_cmd_code != BK_CMD_OPEN)) begin
        csr_cmd_valid   <= 1'b1;
        csr_cmd_session <= ses_cmd_session;
        csr_cmd_code    <= ses_cmd_code;
      end
    end
  end

endmodule
