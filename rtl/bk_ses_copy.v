// Per-session copy of a value owned by another unit

module bk_ses_copy #(
    parameter integer WIDTH = 32,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                copy_wr_valid,
    input  wire [         5:0] copy_wr_session,
    input  wire [   WIDTH-1:0] copy_wr_data,
    input  wire [         5:0] copy_rd_session,
    output wire [   WIDTH-1:0] copy_rd_data,
    output wire [64*WIDTH-1:0] copy_all
);

  reg [WIDTH-1:0] copy_q[0:63];

  // Write the owner's event
  genvar s;
  generate
    for (s = 0; s < 64; s = s + 1) begin : g_entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          copy_q[s] <= RESET_VALUE;
        end else if (copy_wr_valid && (copy_wr_session == s)) begin
          copy_q[s] <= copy_wr_data;
        end
      end

      assign copy_all[s*WIDTH+:WIDTH] = copy_q[s];
    end
  endgenerate

  assign copy_rd_data = copy_q[copy_rd_session];

endmodule
