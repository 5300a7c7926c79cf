// One PDK one-port macro

module bk_ram_macro_1p_cell #(
    parameter integer MACRO_DEPTH = 256,
    parameter integer MACRO_WIDTH = 64
) (
    input  wire                           clk,
    input  wire                           cell_ce,
    input  wire                           cell_we,
    input  wire [$clog2(MACRO_DEPTH)-1:0] cell_addr,
    input  wire [        MACRO_WIDTH-1:0] cell_wdata,
    output wire [        MACRO_WIDTH-1:0] cell_rdata
);

  // Macro by size
  generate
    if (MACRO_DEPTH == 64 && MACRO_WIDTH == 21) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 25) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_32x46
      fakeram_32x46 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 20) begin : g_64x20
      fakeram_64x20 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 22) begin : g_64x22
      fakeram_64x22 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 128) begin : g_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
      fakeram_512x8 u_macro (
          .clk    (clk),
          .ce_in  (cell_ce),
          .we_in  (cell_we),
          .addr_in(cell_addr),
          .wd_in  (cell_wdata),
          .rd_out (cell_rdata)
      );
    end else begin : g_unknown
      // Fail elaboration on a size that the macro table lacks
      bk_ram_macro_size_unknown u_missing ();
    end
  endgenerate

endmodule
