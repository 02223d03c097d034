// register write with byte strobes, keeping only the implemented bits
function automatic [`HDFE_APB_DATA_W-1:0] merge;
  input [`HDFE_APB_DATA_W-1:0] old;
  input [`HDFE_APB_DATA_W-1:0] data;
  input [`HDFE_APB_DATA_W-1:0] mask;
  input [`HDFE_APB_DATA_W-1:0] keep;
  merge = ((old & ~mask) | (data & mask)) & keep;
endfunction
