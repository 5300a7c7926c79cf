// Counter RAM proof properties, bound checker

module bk_csr_counters_formal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        known_q,
    input logic        hit_s1,
    input logic [ 1:0] op_s1,
    input logic        hit_s2,
    input logic [ 1:0] op_s2,
    input logic [31:0] expect_q,
    input logic [31:0] step_s2,
    input logic [31:0] old_s2,
    input logic [31:0] write_s2,
    input logic        write_en_s2,
    input logic [31:0] stored,
    input logic [31:0] ram_read,
    input logic        last_hit,
    input logic [31:0] last_data
);

  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_UPDATE = 2'd1;
  localparam [1:0] OP_CLEAR = 2'd2;
  localparam [1:0] OP_READ = 2'd3;

  // Chosen counter through the forwarding paths
  a_old_is_count :
  assert property (@(posedge clk) rst_n && known_q && hit_s2 && (op_s2 == OP_UPDATE || op_s2 == OP_READ)
                   |-> old_s2 == expect_q);

  a_update_adds_step :
  assert property (@(posedge clk) rst_n && known_q && hit_s2 && op_s2 == OP_UPDATE
                   |-> write_en_s2 && write_s2 == expect_q + step_s2);

  a_clear_writes_zero :
  assert property (@(posedge clk) rst_n && hit_s2 && op_s2 == OP_CLEAR |-> write_en_s2 && write_s2 == 32'd0);

  // Stored, last written and read words
  a_stored_is_count :
  assert property (@(posedge clk) known_q |-> stored == expect_q);

  a_forward_is_stored :
  assert property (@(posedge clk) last_hit |-> last_data == stored);

  a_read_is_stored :
  assert property (@(posedge clk) rst_n && hit_s1 && op_s1 != OP_NONE && !last_hit |-> ram_read == stored);

endmodule

bind bk_csr_counters_formal bk_csr_counters_formal_sva u_bk_csr_counters_formal_sva (.*);
