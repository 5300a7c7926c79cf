// Reset sequence and checks shared by the reset testbenches

  logic [Outputs-1:0] seen_unknown = '0;
  int                 first_cycle  [Outputs];
  int                 checks = 0;
  int                 cycle = 0;
  bit                 checking = 1'b0;

  // Note each output that is unknown, once
  task automatic note_unknown(input logic [Outputs-1:0] unknown);
    for (int output_index = 0; output_index < Outputs; output_index++) begin
      if (unknown[output_index] && !seen_unknown[output_index]) begin
        seen_unknown[output_index] = 1'b1;
        first_cycle[output_index]  = cycle;
        $error("%s is unknown %0d core cycles after reset", names[output_index], cycle);
      end
    end
    checks++;
  endtask

  // Check each output half a cycle after the rising edge of its own clock
  always @(negedge clk) begin
    if (checking) begin
      note_unknown(unknown_outputs() & ~MacOutputs);
      cycle++;
    end
  end

  always @(negedge mac_clk) begin
    if (checking) begin
      note_unknown(unknown_outputs() & MacOutputs);
    end
  end

  // Hold reset, release it between edges, then watch
  initial begin
    if ($value$plusargs("cycles=%d", check_cycles)) begin
      $display("reset-check: %0d cycles after reset from the command line", check_cycles);
    end
    // Leave the resets high from the start with +no_reset, to show that the check fails
    if ($test$plusargs("no_reset")) begin
      $display("reset-check: resets never asserted, every check below should fail");
      rst_n = 1'b1;
      mac_rst_n = 1'b1;
    end else begin
      $display("reset-check: holding rst_n and mac_rst_n low for %0d core cycles", ResetCycles);
      rst_n = 1'b0;
      mac_rst_n = 1'b0;
    end
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge mac_clk);
    mac_rst_n = 1'b1;
    $display("reset-check: both resets released at %0t, checking %0d outputs", $time, Outputs);
    checking = 1'b1;
    for (int step = 0; step < check_cycles; step += 100) begin
      repeat (100) @(posedge clk);
      $display("reset-check: %0d core cycles after reset, %0d outputs unknown so far", step + 100,
               $countones(seen_unknown));
    end
    checking = 1'b0;
    if (checks == 0) begin
      $error("no check ran");
    end
    for (int output_index = 0; output_index < Outputs; output_index++) begin
      $display("reset-check: %s %s", names[output_index],
               seen_unknown[output_index] ? $sformatf("unknown from cycle %0d", first_cycle[output_index]) : "known");
    end
    if (seen_unknown != '0) begin
      $error("reset-check: %0d of %0d control outputs unknown after reset", $countones(seen_unknown), Outputs);
    end else begin
      $display("reset-check: passed, %0d control outputs known for %0d core cycles after reset (%0d checks)",
               Outputs, cycle, checks);
    end
    $finish;
  end
