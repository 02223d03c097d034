// leading zeros of an accumulator magnitude
function automatic [$clog2(`HDFE_NE_ACC_W+1)-1:0] leading_zeros;
  input [`HDFE_NE_ACC_W-1:0] bits;
  integer position;
  reg found;
  begin
    leading_zeros = {$clog2(`HDFE_NE_ACC_W + 1) {1'b0}};
    found = 1'b0;
    for (position = `HDFE_NE_ACC_W - 1; position >= 0; position = position - 1) begin
      if (bits[position]) found = 1'b1;
      else if (!found) leading_zeros = leading_zeros + 1'b1;
    end
  end
endfunction
