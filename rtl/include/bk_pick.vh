// Lowest-set-bit picks

// Included inside a module body after bk_defs.vh, which gives BK_SESSIONS

// Pick the lowest set bit of eight as a one-hot mask
function automatic [7:0] bk_first8;
  input [7:0] mask;
  integer b;
  begin
    for (b = 0; b < 8; b = b + 1) begin
      bk_first8[b] = mask[b] & !(|(mask & ~(8'hff << b)));
    end
  end
endfunction

// Encode a one-hot mask of eight
function automatic [2:0] bk_enc8;
  input [7:0] one_hot;
  integer b;
  begin
    bk_enc8 = 3'd0;
    for (b = 0; b < 8; b = b + 1) begin
      bk_enc8 = bk_enc8 | ({3{one_hot[b]}} & b[2:0]);
    end
  end
endfunction

// Index of the lowest set bit of eight, zero when none is set
function automatic [2:0] bk_low8;
  input [7:0] mask;
  begin
    bk_low8 = bk_enc8(bk_first8(mask));
  end
endfunction

// Lowest set bit of a session mask as a one-hot mask and its index
// Pick within groups of eight and then among the groups, since one 64-bit chain is too slow
function automatic [BK_SESSIONS+5:0] bk_lowest;
  input [BK_SESSIONS-1:0] mask;
  reg [BK_SESSIONS-1:0] low;
  reg [7:0] group_any;
  reg [7:0] group_low;
  reg [2:0] part_index;
  integer g;
  begin
    for (g = 0; g < 8; g = g + 1) begin
      group_any[g] = |mask[8*g+:8];
    end
    group_low  = bk_first8(group_any);
    part_index = 3'd0;
    for (g = 0; g < 8; g = g + 1) begin
      low[8*g+:8] = {8{group_low[g]}} & bk_first8(mask[8*g+:8]);
      part_index  = part_index | ({3{group_low[g]}} & bk_low8(mask[8*g+:8]));
    end
    bk_lowest = {low, bk_enc8(group_low), part_index};
  end
endfunction

// Lowest set bit of a session mask as a valid bit and its index
function automatic [6:0] bk_first_set;
  input [BK_SESSIONS-1:0] mask;
  // Only the index of the pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BK_SESSIONS+5:0] pick;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    pick         = bk_lowest(mask);
    bk_first_set = {|mask, pick[5:0]};
  end
endfunction
