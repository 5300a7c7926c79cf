// Ones'-complement word sums

// Sum a 64-bit group as four 16-bit words, first byte high, counting only bytes whose keep bit is set
function automatic [17:0] bk_group_sum;
  input [63:0] data;
  input [7:0] keep;
  integer w;
  reg [15:0] word;
  begin
    bk_group_sum = 18'd0;
    for (w = 0; w < 4; w = w + 1) begin
      word = {keep[2*w] ? data[16*w+:8] : 8'd0, keep[2*w+1] ? data[16*w+8+:8] : 8'd0};
      bk_group_sum = bk_group_sum + {2'b00, word};
    end
  end
endfunction
