`include "hdfe_defs.vh"

module hdfe_ne_fp32 (
    input  wire                             clk,
    input  wire signed [`HDFE_NE_ACC_W-1:0] value,
    input  wire signed [`HDFE_NE_EXP_W-1:0] exponent,
    output wire        [    `HDFE_FP_W-1:0] result
);

  localparam integer ACC_W = `HDFE_NE_ACC_W;
  localparam integer EXP_W = `HDFE_NE_EXP_W;
  localparam integer LZ_W = 6;
  localparam integer MANT_W = 24;
  localparam integer BIASED_W = EXP_W + 1;
  localparam integer TOP = 127 + ACC_W - 1;
  localparam signed [BIASED_W-1:0] TOP_BIAS = TOP[BIASED_W-1:0];

  `include "hdfe_leading_zeros.vh"

  // sign and magnitude
  reg sign_1_reg;
  reg [ACC_W-1:0] mag_1_reg;
  reg signed [EXP_W-1:0] exp_1_reg;

  always @(posedge clk) begin
    sign_1_reg <= value[ACC_W-1];
    mag_1_reg  <= value[ACC_W-1] ? (~value + 1'b1) : value;
    exp_1_reg  <= exponent;
  end

  // leading one
  reg sign_2_reg;
  reg zero_2_reg;
  reg [ACC_W-1:0] mag_2_reg;
  reg [LZ_W-1:0] lz_2_reg;
  reg signed [EXP_W-1:0] exp_2_reg;

  always @(posedge clk) begin
    sign_2_reg <= sign_1_reg;
    zero_2_reg <= (mag_1_reg == {ACC_W{1'b0}});
    mag_2_reg  <= mag_1_reg;
    lz_2_reg   <= leading_zeros(mag_1_reg);
    exp_2_reg  <= exp_1_reg;
  end

  // normalize
  reg sign_3_reg;
  reg zero_3_reg;
  reg [ACC_W-1:0] norm_3_reg;
  reg signed [BIASED_W-1:0] biased_3_reg;

  wire signed [BIASED_W-1:0] lz_wide = {{(BIASED_W - LZ_W) {1'b0}}, lz_2_reg};
  wire signed [BIASED_W-1:0] exp_wide = {exp_2_reg[EXP_W-1], exp_2_reg};

  always @(posedge clk) begin
    sign_3_reg   <= sign_2_reg;
    zero_3_reg   <= zero_2_reg;
    norm_3_reg   <= mag_2_reg << lz_2_reg;
    biased_3_reg <= TOP_BIAS - lz_wide + exp_wide;
  end

  // round to nearest even
  wire keep_odd = norm_3_reg[ACC_W-MANT_W];
  wire guard = norm_3_reg[ACC_W-MANT_W-1];
  wire sticky = |norm_3_reg[ACC_W-MANT_W-2:0];
  wire round_up = guard && (sticky || keep_odd);

  reg sign_4_reg;
  reg zero_4_reg;
  reg [MANT_W:0] mant_4_reg;
  reg signed [BIASED_W-1:0] biased_4_reg;

  always @(posedge clk) begin
    sign_4_reg   <= sign_3_reg;
    zero_4_reg   <= zero_3_reg;
    mant_4_reg   <= {1'b0, norm_3_reg[ACC_W-1-:MANT_W]} + {{MANT_W{1'b0}}, round_up};
    biased_4_reg <= biased_3_reg;
  end

  // carry, range and packing
  wire carry = mant_4_reg[MANT_W];
  wire signed [BIASED_W-1:0] biased = biased_4_reg + {{(BIASED_W - 1) {1'b0}}, carry};
  wire [MANT_W-2:0] fraction = carry ? mant_4_reg[MANT_W-1:1] : mant_4_reg[MANT_W-2:0];

  reg [`HDFE_FP_W-1:0] result_reg;

  always @(posedge clk) begin
    if (zero_4_reg) result_reg <= {`HDFE_FP_W{1'b0}};
    else if (biased <= 0) result_reg <= {sign_4_reg, {(`HDFE_FP_W - 1) {1'b0}}};
    else if (biased >= 255) result_reg <= {sign_4_reg, 8'hff, {(MANT_W - 1) {1'b0}}};
    else result_reg <= {sign_4_reg, biased[7:0], fraction};
  end

  assign result = result_reg;

endmodule
