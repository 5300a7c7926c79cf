// Scheduler done stage bound checker

module bk_sch_done_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       sch_cq_push,
    input wire [2:0] sch_cq_count_q,
    input wire       sch_done_valid_d1,
    input wire       sch_done_commit_d1,
    input wire       sch_done_reply,
    input wire       sch_done_arp,
    input wire       sch_cnt_valid,
    input wire [3:0] sch_cnt_id
);

  `include "bk_defs.vh"


  // The queue of counts of one never overflows
  a_count_queue :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cq_push |-> sch_cq_count_q < 3'd4);


  // Every committed segment of a session counts in TX_SEGMENTS, open or not
  a_segment_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_done_valid_d1 && sch_done_commit_d1 && !sch_done_reply && !sch_done_arp |=>
        sch_cnt_valid && (sch_cnt_id == BK_CNT_TX_SEGMENTS));

endmodule

bind bk_sch_done bk_sch_done_sva u_bk_sch_done_sva (.*);
