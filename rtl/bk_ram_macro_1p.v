// One-port RAM from PDK macros

module bk_ram_macro_1p #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10,
    parameter integer MACRO_DEPTH = 0
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // Macro table
  localparam integer MacroKinds = 15;

  function integer macro_depth(input integer kind);
    case (kind)
      0, 1, 2, 3, 10, 11: macro_depth = 64;
      4: macro_depth = 128;
      5, 6, 7, 12, 13: macro_depth = 256;
      8: macro_depth = 2048;
      9: macro_depth = 32;
      default: macro_depth = 512;
    endcase
  endfunction

  function integer macro_width(input integer kind);
    case (kind)
      0: macro_width = 21;
      1: macro_width = 25;
      2: macro_width = 28;
      3, 7: macro_width = 256;
      4, 12: macro_width = 64;
      5: macro_width = 32;
      6: macro_width = 34;
      8: macro_width = 39;
      9: macro_width = 46;
      10: macro_width = 20;
      11: macro_width = 22;
      13: macro_width = 128;
      default: macro_width = 8;
    endcase
  endfunction

  // Footprint in um2 including the 2 um placement halo on each side, so that
  // a tiling of many small macros pays for the space between them.
  function integer macro_footprint(input integer kind);
    case (kind)
      0: macro_footprint = 145;
      1: macro_footprint = 171;
      2: macro_footprint = 186;
      3: macro_footprint = 1892;
      4: macro_footprint = 530;
      5: macro_footprint = 569;
      6: macro_footprint = 595;
      7: macro_footprint = 3278;
      8: macro_footprint = 4151;
      9: macro_footprint = 153;
      10: macro_footprint = 142;
      11: macro_footprint = 150;
      12: macro_footprint = 953;
      13: macro_footprint = 1823;
      default: macro_footprint = 376;
    endcase
  endfunction

  // Pick the macro whose tiling covers the array in the least area, among
  // those of the depth asked for if there is one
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
        if (MACRO_DEPTH != 0 && macro_depth(kind) != MACRO_DEPTH) begin
          cost = 0;
        end
        if (cost != 0 && (best_cost == 0 || cost < best_cost)) begin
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

  // Address split
  wire [ADDR_W+MacroAddrW+RowW-1:0] addr_wide = {{(MacroAddrW + RowW) {1'b0}}, ram_addr};
  wire [MacroAddrW-1:0] macro_addr = addr_wide[MacroAddrW-1:0];
  wire [RowW-1:0] row = (Rows > 1) ? addr_wide[MacroAddrW+:RowW] : {RowW{1'b0}};
  wire [WordW+WIDTH-1:0] wdata_wide = {{WordW{1'b0}}, ram_wdata};

  // Macro tiles
  // Pad to a power of two rows with zeros, so that any read row is in range
  wire [(1<<RowW)*WordW-1:0] tile_rdata;

  genvar r;
  genvar c;
  generate
    if (MACRO_DEPTH != 0 && MacroDepth != MACRO_DEPTH) begin : g_no_depth
      // Fail elaboration on a depth that the macro table lacks
      bk_ram_macro_depth_unknown u_missing ();
    end

    if ((1 << RowW) > Rows) begin : g_spare_rows
      assign tile_rdata[(1<<RowW)*WordW-1:Rows*WordW] = {((1 << RowW) - Rows) * WordW{1'b0}};
    end

    for (r = 0; r < Rows; r = r + 1) begin : g_row
      for (c = 0; c < Columns; c = c + 1) begin : g_column
        bk_ram_macro_1p_cell #(
            .MACRO_DEPTH(MacroDepth),
            .MACRO_WIDTH(MacroWidth)
        ) u_cell (
            .clk       (clk),
            .cell_ce   (ram_en && row == r),
            .cell_we   (ram_we),
            .cell_addr (macro_addr),
            .cell_wdata(wdata_wide[c*MacroWidth+:MacroWidth]),
            .cell_rdata(tile_rdata[r*WordW+c*MacroWidth+:MacroWidth])
        );
      end
    end
  endgenerate

  // Read row and hold
  // The macros drive their output on writes and leave it unknown while
  // disabled, so a register holds the last word read. read_q has no reset
  // because the wrapper has none, and it is known one clock after ram_en is.
  reg            read_q;
  reg [RowW-1:0] read_row_q;
  reg [WIDTH-1:0] hold_q;

  wire [WordW-1:0] read_word = tile_rdata[read_row_q*WordW+:WordW];

  always @(posedge clk) begin
    read_q <= ram_en && !ram_we;
    if (ram_en && !ram_we) begin
      read_row_q <= row;
    end
  end

  always @(posedge clk) begin
    if (read_q) begin
      hold_q <= read_word[WIDTH-1:0];
    end
  end

  assign ram_rdata = read_q ? read_word[WIDTH-1:0] : hold_q;

endmodule
