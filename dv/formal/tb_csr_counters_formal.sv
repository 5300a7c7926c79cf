// Counter RAM proof wrapper, random run

`timescale 1ps / 1ps

module tb_csr_counters_formal;

  localparam [9:0] CHOSEN = 10'h2AD;
  localparam integer CYCLES = 12000;

  reg         clk = 1'b0;
  reg  [ 4:0] src_valid = 5'd0;
  reg  [29:0] src_session = 30'd0;
  reg  [19:0] src_id = 20'd0;
  reg  [69:0] src_amount = 70'd0;
  reg         clear_valid = 1'b0;
  reg  [ 5:0] clear_session = 6'd0;
  reg         rd_req = 1'b0;
  reg  [ 9:0] rd_index = 10'd0;
  integer     cycle;
  integer     hits = 0;
  integer     src;

  bk_csr_counters_formal u_dut (
      .clk          (clk),
      .src_valid    (src_valid),
      .src_session  (src_session),
      .src_id       (src_id),
      .src_amount   (src_amount),
      .clear_valid  (clear_valid),
      .clear_session(clear_session),
      .rd_req       (rd_req),
      .rd_index     (rd_index)
  );

  always #870 clk = !clk;

  // Pin the model RAM's chosen word and give every word a value
  initial begin
    u_dut.u_dut.u_counter_ram.chosen_addr = CHOSEN;
    u_dut.u_dut.u_counter_ram.chosen_word = 32'h5a5a_0001;
    force u_dut.u_dut.u_counter_ram.other_word = 32'h0000_1234;
  end

  // Aim most events at the chosen counter or its neighbours
  always @(negedge clk) begin
    for (src = 0; src < 5; src = src + 1) begin
      src_valid[src] <= ($urandom_range(0, 2) == 0);
      src_session[src*6+:6] <= $urandom_range(0, 1) ? CHOSEN[9:4] : 6'($urandom_range(0, 63));
      src_id[src*4+:4] <= $urandom_range(0, 1) ? CHOSEN[3:0] : 4'($urandom_range(0, 15));
      src_amount[src*14+:14] <= 14'($urandom_range(0, 16383));
    end
    clear_valid   <= ($urandom_range(0, 999) == 0);
    clear_session <= $urandom_range(0, 3) == 0 ? CHOSEN[9:4] : 6'($urandom_range(0, 63));
    if (!rd_req || $urandom_range(0, 1) == 0) begin
      rd_req   <= ($urandom_range(0, 7) == 0);
      rd_index <= $urandom_range(0, 1) ? CHOSEN : 10'($urandom_range(0, 1023));
    end
  end

  // Count operations on the chosen counter
  always @(posedge clk) begin
    if (u_dut.known_q && u_dut.hit_s1 && u_dut.op_s1 != 2'd0) begin
      hits = hits + 1;
    end
  end

  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      if (cycle % 3000 == 0) begin
        $display("csr counters: cycle %0d, %0d operations on the chosen counter, count %0d",
                 cycle, hits, u_dut.expect_q);
      end
    end
    if (hits == 0) begin
      $error("csr counters: the chosen counter saw no operation");
    end
    $display("csr counters: done, %0d operations on the chosen counter", hits);
    $finish;
  end

endmodule
