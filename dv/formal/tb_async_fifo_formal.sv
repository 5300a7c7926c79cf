// Async FIFO proof wrapper, random run

`timescale 1ps / 1ps

module tb_async_fifo_formal;

  localparam [1:0] MARK_FIRST = 2'b01;
  localparam [1:0] MARK_SECOND = 2'b10;
  localparam integer WRITE_CYCLES = 20000;

  reg       wr_clk = 1'b0;
  reg       rd_clk = 1'b0;
  reg       wr_reset_in = 1'b0;
  reg       rd_reset_in = 1'b0;
  reg       wr_want_in = 1'b0;
  reg [1:0] wr_data_in = 2'b00;
  reg       rd_want_in = 1'b0;
  integer   writes = 0;
  integer   reads = 0;
  integer   cycle;

  bk_async_fifo_formal u_dut (
      .wr_clk     (wr_clk),
      .rd_clk     (rd_clk),
      .wr_reset_in(wr_reset_in),
      .rd_reset_in(rd_reset_in),
      .wr_want_in (wr_want_in),
      .wr_data_in (wr_data_in),
      .rd_want_in (rd_want_in)
  );

  // Run the core and MAC clocks with some jitter
  always begin
    #(800 + $urandom_range(0, 140));
    wr_clk = !wr_clk;
  end

  always begin
    #(1200 + $urandom_range(0, 160));
    rd_clk = !rd_clk;
  end

  // Drive the writer, placing each mark once and in order
  always @(negedge wr_clk) begin
    wr_want_in  <= ($urandom_range(0, 3) != 0);
    wr_reset_in <= ($urandom_range(0, 2999) == 0);
    if (!u_dut.first_written_q && u_dut.wr_data_q != MARK_FIRST && $urandom_range(0, 199) == 0) begin
      wr_data_in <= MARK_FIRST;
    end else if (u_dut.first_written_q && !u_dut.second_written_q && u_dut.wr_data_q != MARK_SECOND &&
                 $urandom_range(0, 19) == 0) begin
      wr_data_in <= MARK_SECOND;
    end else begin
      wr_data_in <= $urandom_range(0, 1) ? 2'b11 : 2'b00;
    end
  end

  // Drive the reader
  always @(negedge rd_clk) begin
    rd_want_in  <= ($urandom_range(0, 4) != 0);
    rd_reset_in <= ($urandom_range(0, 2999) == 0);
  end

  // Count traffic
  always @(posedge wr_clk) begin
    if (u_dut.wr_en) begin
      writes = writes + 1;
    end
  end

  always @(posedge rd_clk) begin
    if (u_dut.rd_en) begin
      reads = reads + 1;
    end
  end

  // Run, then report what the marks saw
  initial begin
    for (cycle = 0; cycle < WRITE_CYCLES; cycle = cycle + 1) begin
      @(posedge wr_clk);
      if (cycle % 5000 == 0) begin
        $display("async fifo: cycle %0d, %0d writes, %0d reads", cycle, writes, reads);
      end
    end
    $display("async fifo: first mark written %0b read %0b, second written %0b read %0b",
             u_dut.first_written_q, u_dut.first_read_q, u_dut.second_written_q, u_dut.second_read_q);
    if (writes == 0 || reads == 0) begin
      $error("async fifo: no traffic");
    end
    $display("async fifo: done");
    $finish;
  end

endmodule
