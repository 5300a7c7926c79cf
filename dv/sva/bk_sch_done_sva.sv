// Scheduler done stage bound checker

module bk_sch_done_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       sch_cq_push,
    input wire [2:0] sch_cq_count_q
);

  // The queue of counts of one never overflows
  a_count_queue :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cq_push |-> sch_cq_count_q < 3'd4);

endmodule

bind bk_sch_done bk_sch_done_sva u_bk_sch_done_sva (.*);
