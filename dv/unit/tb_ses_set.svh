// Session settings events for unit testbenches
//
// The testbench keeps its session settings in its own flat vectors, as the
// register table would hold them, and defines tb_ses_word(s, w) to build
// register word w of session s from them. Every word that differs from the
// one last sent goes out as an event, one a cycle, with one session checked
// a cycle. Call ses_sync() after a change that must be in force before the
// next step.

logic        csr_set_valid;
logic [ 5:0] csr_set_session;
logic [ 3:0] csr_set_word;
logic [31:0] csr_set_data;
logic [31:0] ses_sent      [64][15];
int          ses_scan;

// Find the first word of a session that is not sent yet
function automatic int ses_stale_word(int s);
  for (int w = 0; w < 15; w++) begin
    if (tb_ses_word(s, w) != ses_sent[s][w]) return w;
  end
  return -1;
endfunction

function automatic bit ses_all_sent();
  for (int s = 0; s < 64; s++) begin
    if (ses_stale_word(s) >= 0) return 1'b0;
  end
  return 1'b1;
endfunction

// Send one stale word a cycle
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    csr_set_valid   <= 1'b0;
    csr_set_session <= 6'd0;
    csr_set_word    <= 4'd0;
    csr_set_data    <= 32'd0;
    ses_scan        <= 0;
    for (int s = 0; s < 64; s++) begin
      for (int w = 0; w < 15; w++) ses_sent[s][w] <= 32'd0;
    end
  end else begin
    int w;
    w = ses_stale_word(ses_scan);
    csr_set_valid <= 1'b0;
    if (w >= 0) begin
      csr_set_valid             <= 1'b1;
      csr_set_session           <= 6'(ses_scan);
      csr_set_word              <= 4'(w);
      csr_set_data              <= tb_ses_word(ses_scan, w);
      ses_sent[ses_scan][w] <= tb_ses_word(ses_scan, w);
    end else begin
      ses_scan <= (ses_scan + 1) % 64;
    end
  end
end

// Wait until the unit's copies hold every setting, and return in the middle
// of a cycle, where the testbenches drive their inputs
task automatic ses_sync();
  do @(posedge clk); while (!rst_n || !ses_all_sent() || csr_set_valid);
  @(posedge clk);
  @(negedge clk);
endtask
