`include "hdfe_defs.vh"

module hdfe_ne_mat_word (
    input  wire                                clk,
    input  wire signed [   `HDFE_NE_ACC_W-1:0] value_re,
    input  wire signed [   `HDFE_NE_ACC_W-1:0] value_im,
    input  wire signed [   `HDFE_NE_EXP_W-1:0] exponent,
    output wire        [`HDFE_MAT_ENTRY_W-1:0] word
);

  localparam integer ACC_W = `HDFE_NE_ACC_W;
  localparam integer EXP_W = `HDFE_NE_EXP_W;
  localparam integer MANT_W = `HDFE_MAT_MANT_W;
  localparam integer WORD_W = `HDFE_MAT_ENTRY_W;
  localparam integer FRAME_W = ACC_W + 1;
  localparam integer DROP = FRAME_W - MANT_W;
  localparam integer LZ_W = 6;
  localparam integer BIASED_W = EXP_W + 1;
  localparam integer TOP = 127 + ACC_W - 1;
  localparam signed [BIASED_W-1:0] TOP_BIAS = TOP[BIASED_W-1:0];
  localparam signed [MANT_W:0] MANT_MAX = (1 <<< (MANT_W - 1)) - 1;

  `include "hdfe_leading_zeros.vh"

  // the larger part sets the leading one, and the bitwise or of both
  // magnitudes has it in the same place
  wire [ACC_W-1:0] mag_re = value_re[ACC_W-1] ? (~value_re + 1'b1) : value_re;
  wire [ACC_W-1:0] mag_im = value_im[ACC_W-1] ? (~value_im + 1'b1) : value_im;

  reg signed [ACC_W-1:0] re_1_reg;
  reg signed [ACC_W-1:0] im_1_reg;
  reg [ACC_W-1:0] span_1_reg;
  reg signed [EXP_W-1:0] exp_1_reg;

  always @(posedge clk) begin
    re_1_reg   <= value_re;
    im_1_reg   <= value_im;
    span_1_reg <= mag_re | mag_im;
    exp_1_reg  <= exponent;
  end

  // leading one
  reg signed [ACC_W-1:0] re_2_reg;
  reg signed [ACC_W-1:0] im_2_reg;
  reg zero_2_reg;
  reg [LZ_W-1:0] lz_2_reg;
  reg signed [EXP_W-1:0] exp_2_reg;

  always @(posedge clk) begin
    re_2_reg   <= re_1_reg;
    im_2_reg   <= im_1_reg;
    zero_2_reg <= (span_1_reg == {ACC_W{1'b0}});
    lz_2_reg   <= leading_zeros(span_1_reg);
    exp_2_reg  <= exp_1_reg;
  end

  // normalize both parts by the shared shift
  reg signed [FRAME_W-1:0] norm_re_3_reg;
  reg signed [FRAME_W-1:0] norm_im_3_reg;
  reg zero_3_reg;
  reg signed [BIASED_W-1:0] biased_3_reg;

  wire signed [FRAME_W-1:0] frame_re = {re_2_reg[ACC_W-1], re_2_reg};
  wire signed [FRAME_W-1:0] frame_im = {im_2_reg[ACC_W-1], im_2_reg};
  wire signed [BIASED_W-1:0] lz_wide = {{(BIASED_W - LZ_W) {1'b0}}, lz_2_reg};
  wire signed [BIASED_W-1:0] exp_wide = {exp_2_reg[EXP_W-1], exp_2_reg};

  always @(posedge clk) begin
    norm_re_3_reg <= frame_re <<< lz_2_reg;
    norm_im_3_reg <= frame_im <<< lz_2_reg;
    zero_3_reg    <= zero_2_reg;
    biased_3_reg  <= TOP_BIAS - lz_wide + exp_wide;
  end

  // round each part to nearest even
  wire [MANT_W-1:0] kept_re = norm_re_3_reg[FRAME_W-1-:MANT_W];
  wire [MANT_W-1:0] kept_im = norm_im_3_reg[FRAME_W-1-:MANT_W];
  wire up_re = norm_re_3_reg[DROP-1] && ((|norm_re_3_reg[DROP-2:0]) || kept_re[0]);
  wire up_im = norm_im_3_reg[DROP-1] && ((|norm_im_3_reg[DROP-2:0]) || kept_im[0]);

  reg signed [MANT_W:0] mant_re_4_reg;
  reg signed [MANT_W:0] mant_im_4_reg;
  reg flush_4_reg;
  reg [7:0] biased_4_reg;

  always @(posedge clk) begin
    mant_re_4_reg <= $signed({kept_re[MANT_W-1], kept_re}) + $signed({{MANT_W{1'b0}}, up_re});
    mant_im_4_reg <= $signed({kept_im[MANT_W-1], kept_im}) + $signed({{MANT_W{1'b0}}, up_im});
    flush_4_reg   <= zero_3_reg || (biased_3_reg <= 0);
    biased_4_reg  <= biased_3_reg[7:0];
  end

  // a positive part that rounded up to 2^27 is clamped
  wire [MANT_W-1:0] part_re = (mant_re_4_reg > MANT_MAX) ? MANT_MAX[MANT_W-1:0] : mant_re_4_reg[MANT_W-1:0];
  wire [MANT_W-1:0] part_im = (mant_im_4_reg > MANT_MAX) ? MANT_MAX[MANT_W-1:0] : mant_im_4_reg[MANT_W-1:0];

  reg [WORD_W-1:0] word_reg;

  always @(posedge clk) begin
    if (flush_4_reg) word_reg <= {WORD_W{1'b0}};
    else word_reg <= {biased_4_reg, part_im, part_re};
  end

  assign word = word_reg;

endmodule
