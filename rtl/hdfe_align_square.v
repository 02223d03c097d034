`include "hdfe_defs.vh"

module hdfe_align_square (
    input  wire               clk,
    input  wire               rst_n,
    input  wire signed [18:0] value,
    output wire        [37:0] square
);

  localparam integer HIGH_W = 9;
  localparam integer LOW_W = 10;

  reg  [            18:0] magnitude_reg;
  reg  [    2*HIGH_W-1:0] high_reg;
  reg  [HIGH_W+LOW_W-1:0] cross_reg;
  reg  [     2*LOW_W-1:0] low_reg;
  reg  [            37:0] square_reg;

  wire [      HIGH_W-1:0] high = magnitude_reg[18:LOW_W];
  wire [       LOW_W-1:0] low = magnitude_reg[LOW_W-1:0];

  // split into two narrow products so no stage holds a wide multiplier
  always @(posedge clk) begin
    if (!rst_n) begin
      magnitude_reg <= 19'd0;
      high_reg      <= {(2 * HIGH_W) {1'b0}};
      cross_reg     <= {(HIGH_W + LOW_W) {1'b0}};
      low_reg       <= {(2 * LOW_W) {1'b0}};
      square_reg    <= 38'd0;
    end else begin
      magnitude_reg <= value[18] ? -value : value;
      high_reg      <= high * high;
      cross_reg     <= high * low;
      low_reg       <= low * low;
      square_reg    <= {high_reg, low_reg} + {8'd0, cross_reg, 11'd0};
    end
  end

  assign square = square_reg;

endmodule
