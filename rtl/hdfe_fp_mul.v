`include "hdfe_defs.vh"

module hdfe_fp_mul (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire [`HDFE_FP_W-1:0] a,
    input  wire [`HDFE_FP_W-1:0] b,
    output wire                  out_valid,
    output wire [`HDFE_FP_W-1:0] product
);

  localparam EXP_W = 8;
  localparam MAN_W = 23;
  localparam SIG_W = 24;
  localparam HALF_W = 12;
  localparam PROD_W = 48;
  localparam EXP_MAX = 8'hff;
  localparam BIAS = 10'sd127;
  localparam [`HDFE_FP_W-1:0] QNAN = 32'h7fc00000;

  // operand fields
  wire       [EXP_W-1:0] a_exp = a[30:23];
  wire       [EXP_W-1:0] b_exp = b[30:23];
  wire                   a_zero = (a_exp == {EXP_W{1'b0}});
  wire                   b_zero = (b_exp == {EXP_W{1'b0}});
  wire                   a_max = (a_exp == EXP_MAX);
  wire                   b_max = (b_exp == EXP_MAX);
  wire                   a_nan = a_max & (a[MAN_W-1:0] != {MAN_W{1'b0}});
  wire                   b_nan = b_max & (b[MAN_W-1:0] != {MAN_W{1'b0}});
  wire                   a_inf = a_max & ~a_nan;
  wire                   b_inf = b_max & ~b_nan;
  wire       [SIG_W-1:0] a_sig = {~a_zero, a[MAN_W-1:0]};
  wire       [SIG_W-1:0] b_sig = {~b_zero, b[MAN_W-1:0]};

  // stage 1: partial products and exponent sum
  reg                    s1_valid_reg;
  reg                    s1_sign_reg;
  reg                    s1_nan_reg;
  reg                    s1_inf_reg;
  reg                    s1_zero_reg;
  reg signed [      9:0] s1_exp_reg;
  reg        [     23:0] s1_ll_reg;
  reg        [     23:0] s1_lh_reg;
  reg        [     23:0] s1_hl_reg;
  reg        [     23:0] s1_hh_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s1_sign_reg <= a[31] ^ b[31];
    s1_nan_reg  <= a_nan | b_nan | (a_inf & b_zero) | (a_zero & b_inf);
    s1_inf_reg  <= a_inf | b_inf;
    s1_zero_reg <= a_zero | b_zero;
    s1_exp_reg  <= $signed({2'b00, a_exp}) + $signed({2'b00, b_exp}) - BIAS;
    s1_ll_reg   <= a_sig[HALF_W-1:0] * b_sig[HALF_W-1:0];
    s1_lh_reg   <= a_sig[HALF_W-1:0] * b_sig[SIG_W-1:HALF_W];
    s1_hl_reg   <= a_sig[SIG_W-1:HALF_W] * b_sig[HALF_W-1:0];
    s1_hh_reg   <= a_sig[SIG_W-1:HALF_W] * b_sig[SIG_W-1:HALF_W];
  end

  // stage 2: middle terms
  reg                     s2_valid_reg;
  reg                     s2_sign_reg;
  reg                     s2_nan_reg;
  reg                     s2_inf_reg;
  reg                     s2_zero_reg;
  reg signed [       9:0] s2_exp_reg;
  reg        [PROD_W-1:0] s2_outer_reg;
  reg        [      24:0] s2_mid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_sign_reg  <= s1_sign_reg;
    s2_nan_reg   <= s1_nan_reg;
    s2_inf_reg   <= s1_inf_reg;
    s2_zero_reg  <= s1_zero_reg;
    s2_exp_reg   <= s1_exp_reg;
    s2_outer_reg <= {s1_hh_reg, s1_ll_reg};
    s2_mid_reg   <= {1'b0, s1_lh_reg} + {1'b0, s1_hl_reg};
  end

  // stage 3: full product
  reg                     s3_valid_reg;
  reg                     s3_sign_reg;
  reg                     s3_nan_reg;
  reg                     s3_inf_reg;
  reg                     s3_zero_reg;
  reg signed [       9:0] s3_exp_reg;
  reg        [PROD_W-1:0] s3_prod_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_sign_reg <= s2_sign_reg;
    s3_nan_reg  <= s2_nan_reg;
    s3_inf_reg  <= s2_inf_reg;
    s3_zero_reg <= s2_zero_reg;
    s3_exp_reg  <= s2_exp_reg;
    s3_prod_reg <= s2_outer_reg + {11'd0, s2_mid_reg, 12'd0};
  end

  // stage 4: normalize and round
  wire top = s3_prod_reg[PROD_W-1];
  wire [SIG_W-1:0] sig = top ? s3_prod_reg[47:24] : s3_prod_reg[46:23];
  wire guard = top ? s3_prod_reg[23] : s3_prod_reg[22];
  wire sticky = top ? (s3_prod_reg[22:0] != 23'd0) : (s3_prod_reg[21:0] != 22'd0);
  wire round_up = guard & (sticky | sig[0]);
  wire [SIG_W:0] rounded = {1'b0, sig} + {{SIG_W{1'b0}}, round_up};
  wire signed [9:0] exp_norm = s3_exp_reg + $signed({9'd0, top});
  wire signed [9:0] exp_up = s3_exp_reg + $signed({8'd0, top, ~top});
  wire signed [9:0] exp_final = rounded[SIG_W] ? exp_up : exp_norm;

  // just below the smallest normal, rounding at subnormal precision reaches it
  wire tiny_up = (exp_norm == 10'sd0) & (&sig);

  reg [`HDFE_FP_W-1:0] product_reg;
  reg out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_nan_reg) begin
      product_reg <= QNAN;
    end else if (s3_inf_reg || (!s3_zero_reg && exp_final >= 10'sd255)) begin
      product_reg <= {s3_sign_reg, EXP_MAX, {MAN_W{1'b0}}};
    end else if (!s3_zero_reg && tiny_up) begin
      product_reg <= {s3_sign_reg, 8'd1, {MAN_W{1'b0}}};
    end else if (s3_zero_reg || exp_final <= 10'sd0) begin
      product_reg <= {s3_sign_reg, {(`HDFE_FP_W - 1) {1'b0}}};
    end else begin
      product_reg <= {s3_sign_reg, exp_final[EXP_W-1:0], rounded[MAN_W-1:0]};
    end
  end

  assign out_valid = out_valid_reg;
  assign product   = product_reg;

endmodule
