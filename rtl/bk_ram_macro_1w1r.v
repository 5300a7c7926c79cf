// One-write one-read RAM from PDK register files

module bk_ram_macro_1w1r #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

  // Register file table
  localparam integer MacroKinds = 3;

  function integer macro_depth(input integer kind);
    case (kind)
      0: macro_depth = 32;
      1: macro_depth = 64;
      default: macro_depth = 128;
    endcase
  endfunction

  function integer macro_width(input integer kind);
    case (kind)
      0: macro_width = 46;
      default: macro_width = 64;
    endcase
  endfunction

  // Footprint in um2 including the 2 um placement halo on each side
  function integer macro_footprint(input integer kind);
    case (kind)
      0: macro_footprint = 210;
      1: macro_footprint = 396;
      default: macro_footprint = 465;
    endcase
  endfunction

  // Pick the register file whose tiling covers the array in the least area
  function integer best_macro(input integer depth, input integer width);
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_macro = 0;
      best_cost  = 0;
      for (kind = 0; kind < MacroKinds; kind = kind + 1) begin
        cost = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((width + macro_width(kind) - 1) / macro_width(kind)) * macro_footprint(kind);
        if (best_cost == 0 || cost < best_cost) begin
          best_macro = kind;
          best_cost  = cost;
        end
      end
    end
  endfunction

  localparam integer Kind = best_macro(DEPTH, WIDTH);
  localparam integer MacroDepth = macro_depth(Kind);
  localparam integer MacroWidth = macro_width(Kind);
  localparam integer MacroAddrW = $clog2(MacroDepth);
  localparam integer Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam integer Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam integer RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam integer WordW = Columns * MacroWidth;

  // Write buffer
  // Writes reach the register files one clock late. A read of the address
  // that the macros take in the same clock returns the committed word from a
  // register instead, so the read data of a collision is never used. The
  // address compare runs after the clock, beside the macro access, to keep
  // it off the read address path.
  reg              write_q;
  reg [ADDR_W-1:0] write_addr_q;
  reg [ WIDTH-1:0] write_data_q;
  reg              commit_q;
  reg [ADDR_W-1:0] commit_addr_q;
  reg [ WIDTH-1:0] commit_data_q;

  always @(posedge clk) begin
    write_q <= ram_wr_en;
    if (ram_wr_en) begin
      write_addr_q <= ram_wr_addr;
      write_data_q <= ram_wr_data;
    end
  end

  always @(posedge clk) begin
    commit_q <= write_q;
    if (write_q) begin
      commit_addr_q <= write_addr_q;
      commit_data_q <= write_data_q;
    end
  end

  // Address split
  wire [ADDR_W+MacroAddrW+RowW-1:0] wr_addr_wide = {{(MacroAddrW + RowW) {1'b0}}, write_addr_q};
  wire [ADDR_W+MacroAddrW+RowW-1:0] rd_addr_wide = {{(MacroAddrW + RowW) {1'b0}}, ram_rd_addr};
  wire [MacroAddrW-1:0] wr_macro_addr = wr_addr_wide[MacroAddrW-1:0];
  wire [MacroAddrW-1:0] rd_macro_addr = rd_addr_wide[MacroAddrW-1:0];
  wire [RowW-1:0] wr_row = (Rows > 1) ? wr_addr_wide[MacroAddrW+:RowW] : {RowW{1'b0}};
  wire [RowW-1:0] rd_row = (Rows > 1) ? rd_addr_wide[MacroAddrW+:RowW] : {RowW{1'b0}};
  wire [WordW+WIDTH-1:0] wr_data_wide = {{WordW{1'b0}}, write_data_q};
  wire [WordW+WIDTH-1:0] wr_mask_wide = {{WordW{1'b0}}, {WIDTH{1'b1}}};


  // Register file tiles
  // Pad to a power of two rows with zeros, so that any read row is in range
  wire [(1<<RowW)*WordW-1:0] tile_rdata;

  genvar r;
  genvar c;
  generate
    if ((1 << RowW) > Rows) begin : g_spare_rows
      assign tile_rdata[(1<<RowW)*WordW-1:Rows*WordW] = {((1 << RowW) - Rows) * WordW{1'b0}};
    end

    for (r = 0; r < Rows; r = r + 1) begin : g_row
      for (c = 0; c < Columns; c = c + 1) begin : g_column
        wire tile_wen = write_q && wr_row == r;
        wire tile_ren = ram_rd_en && rd_row == r;

        if (MacroDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask_wide[c*MacroWidth+:MacroWidth]),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(tile_rdata[r*WordW+c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask_wide[c*MacroWidth+:MacroWidth]),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(tile_rdata[r*WordW+c*MacroWidth+:MacroWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask_wide[c*MacroWidth+:MacroWidth]),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(tile_rdata[r*WordW+c*MacroWidth+:MacroWidth])
          );
        end
      end
    end
  endgenerate

  // Read row, forward and hold
  // read_q, write_q and commit_q have no reset because the wrapper has none.
  // They are known one clock after the enables are.
  reg              read_q;
  reg [  RowW-1:0] read_row_q;
  reg [ADDR_W-1:0] read_addr_q;
  reg [ WIDTH-1:0] hold_q;

  wire forward = commit_q && commit_addr_q == read_addr_q;
  wire [WordW-1:0] read_word = tile_rdata[read_row_q*WordW+:WordW];
  wire [WIDTH-1:0] read_data = forward ? commit_data_q : read_word[WIDTH-1:0];

  always @(posedge clk) begin
    read_q <= ram_rd_en;
    if (ram_rd_en) begin
      read_row_q  <= rd_row;
      read_addr_q <= ram_rd_addr;
    end
  end

  always @(posedge clk) begin
    if (read_q) begin
      hold_q <= read_data;
    end
  end

  assign ram_rd_data = read_q ? read_data : hold_q;

endmodule
