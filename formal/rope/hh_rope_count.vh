// Set bits of a bitmap word, one at a time.
function automatic [6:0] count_of;
  input [63:0] bits;
  integer i;
  begin
    count_of = 7'd0;
    for (i = 0; i < 64; i = i + 1) count_of = count_of + {6'd0, bits[i]};
  end
endfunction
