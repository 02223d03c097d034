module hdfe_ne_mul #(
    parameter integer A_W    = 18,
    parameter integer B_W    = 18,
    parameter integer B_LO_W = 9
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output wire signed [A_W+B_W-1:0] p
);

  localparam integer B_HI_W = B_W - B_LO_W;
  localparam integer LO_W = A_W + B_LO_W + 1;
  localparam integer HI_W = A_W + B_HI_W;
  localparam integer P_W = A_W + B_W;

  // two partial products, each within one narrow multiplier
  wire signed [B_LO_W:0] b_lo = {1'b0, b[B_LO_W-1:0]};
  wire signed [B_HI_W-1:0] b_hi = b[B_W-1:B_LO_W];

  reg signed [LO_W-1:0] part_lo_reg;
  reg signed [HI_W-1:0] part_hi_reg;
  reg signed [P_W-1:0] product_reg;

  always @(posedge clk) begin
    part_lo_reg <= a * b_lo;
    part_hi_reg <= a * b_hi;
  end

  // recombine
  wire signed [P_W-1:0] lo_wide = {{(P_W - LO_W) {part_lo_reg[LO_W-1]}}, part_lo_reg};
  wire signed [P_W-1:0] hi_wide = {part_hi_reg, {B_LO_W{1'b0}}};

  always @(posedge clk) begin
    product_reg <= hi_wide + lo_wide;
  end

  assign p = product_reg;

endmodule
