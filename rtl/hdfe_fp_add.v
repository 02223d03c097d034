`include "hdfe_defs.vh"

module hdfe_fp_add (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire [`HDFE_FP_W-1:0] a,
    input  wire [`HDFE_FP_W-1:0] b,
    output wire                  out_valid,
    output wire [`HDFE_FP_W-1:0] sum
);

  localparam EXP_W = 8;
  localparam MAN_W = 23;
  localparam SIG_W = 24;
  localparam EXT_W = 27;
  localparam SHIFT_W = 50;
  localparam EXP_MAX = 8'hff;
  localparam [`HDFE_FP_W-1:0] QNAN = 32'h7fc00000;

  // operand fields, subnormals taken as zero
  wire [EXP_W-1:0] a_exp = a[30:23];
  wire [EXP_W-1:0] b_exp = b[30:23];
  wire             a_zero = (a_exp == {EXP_W{1'b0}});
  wire             b_zero = (b_exp == {EXP_W{1'b0}});
  wire             a_max = (a_exp == EXP_MAX);
  wire             b_max = (b_exp == EXP_MAX);
  wire             a_nan = a_max & (a[MAN_W-1:0] != {MAN_W{1'b0}});
  wire             b_nan = b_max & (b[MAN_W-1:0] != {MAN_W{1'b0}});
  wire             a_inf = a_max & ~a_nan;
  wire             b_inf = b_max & ~b_nan;
  wire [SIG_W-1:0] a_sig = a_zero ? {SIG_W{1'b0}} : {1'b1, a[MAN_W-1:0]};
  wire [SIG_W-1:0] b_sig = b_zero ? {SIG_W{1'b0}} : {1'b1, b[MAN_W-1:0]};
  wire             swap = {b_exp, b_sig} > {a_exp, a_sig};

  // stage 1: order by magnitude
  reg              s1_valid_reg;
  reg              s1_nan_reg;
  reg              s1_inf_reg;
  reg              s1_inf_sign_reg;
  reg              s1_sign_reg;
  reg              s1_zero_sign_reg;
  reg              s1_sub_reg;
  reg  [EXP_W-1:0] s1_exp_reg;
  reg  [EXP_W-1:0] s1_diff_reg;
  reg  [SIG_W-1:0] s1_big_reg;
  reg  [SIG_W-1:0] s1_small_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s1_nan_reg       <= a_nan | b_nan | (a_inf & b_inf & (a[31] ^ b[31]));
    s1_inf_reg       <= a_inf | b_inf;
    s1_inf_sign_reg  <= a_inf ? a[31] : b[31];
    s1_sign_reg      <= swap ? b[31] : a[31];
    s1_zero_sign_reg <= a[31] & b[31];
    s1_sub_reg       <= a[31] ^ b[31];
    s1_exp_reg       <= swap ? b_exp : a_exp;
    s1_diff_reg      <= swap ? b_exp - a_exp : a_exp - b_exp;
    s1_big_reg       <= swap ? b_sig : a_sig;
    s1_small_reg     <= swap ? a_sig : b_sig;
  end

  // stage 2: align the smaller operand
  wire [SHIFT_W-1:0] shifted = {s1_small_reg, 26'd0} >> s1_diff_reg[4:0];
  wire far = (s1_diff_reg >= 8'd26);
  wire [25:0] aligned = far ? 26'd0 : shifted[SHIFT_W-1:24];
  wire aligned_sticky = far ? (s1_small_reg != {SIG_W{1'b0}}) : (shifted[23:0] != 24'd0);

  reg s2_valid_reg;
  reg s2_nan_reg;
  reg s2_inf_reg;
  reg s2_inf_sign_reg;
  reg s2_sign_reg;
  reg s2_zero_sign_reg;
  reg s2_sub_reg;
  reg [EXP_W-1:0] s2_exp_reg;
  reg [EXT_W-1:0] s2_big_reg;
  reg [EXT_W-1:0] s2_small_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_nan_reg       <= s1_nan_reg;
    s2_inf_reg       <= s1_inf_reg;
    s2_inf_sign_reg  <= s1_inf_sign_reg;
    s2_sign_reg      <= s1_sign_reg;
    s2_zero_sign_reg <= s1_zero_sign_reg;
    s2_sub_reg       <= s1_sub_reg;
    s2_exp_reg       <= s1_exp_reg;
    s2_big_reg       <= {s1_big_reg, 3'b000};
    s2_small_reg     <= {aligned, aligned_sticky};
  end

  // stage 3: add or subtract
  reg             s3_valid_reg;
  reg             s3_nan_reg;
  reg             s3_inf_reg;
  reg             s3_inf_sign_reg;
  reg             s3_sign_reg;
  reg             s3_zero_sign_reg;
  reg [EXP_W-1:0] s3_exp_reg;
  reg [  EXT_W:0] s3_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_nan_reg       <= s2_nan_reg;
    s3_inf_reg       <= s2_inf_reg;
    s3_inf_sign_reg  <= s2_inf_sign_reg;
    s3_sign_reg      <= s2_sign_reg;
    s3_zero_sign_reg <= s2_zero_sign_reg;
    s3_exp_reg       <= s2_exp_reg;
    if (s2_sub_reg) begin
      s3_sum_reg <= {1'b0, s2_big_reg} - {1'b0, s2_small_reg};
    end else begin
      s3_sum_reg <= {1'b0, s2_big_reg} + {1'b0, s2_small_reg};
    end
  end

  // stage 4: normalize and round
  reg [4:0] lead_zeros;
  integer bit_index;

  always @(*) begin
    lead_zeros = 5'd0;
    for (bit_index = 0; bit_index < EXT_W; bit_index = bit_index + 1) begin
      if (s3_sum_reg[bit_index]) begin
        lead_zeros = EXT_W[4:0] - 5'd1 - bit_index[4:0];
      end
    end
  end

  wire carry = s3_sum_reg[EXT_W];
  wire exact_zero = (s3_sum_reg == {(EXT_W + 1) {1'b0}});
  wire [EXT_W-1:0] normalized = s3_sum_reg[EXT_W-1:0] << lead_zeros;
  wire [SIG_W-1:0] sig = carry ? s3_sum_reg[EXT_W:4] : normalized[EXT_W-1:3];
  wire guard = carry ? s3_sum_reg[3] : normalized[2];
  wire sticky = carry ? (s3_sum_reg[2:0] != 3'd0) : (normalized[1:0] != 2'd0);
  wire round_up = guard & (sticky | sig[0]);
  wire [SIG_W:0] rounded = {1'b0, sig} + {{SIG_W{1'b0}}, round_up};
  wire signed [9:0] exp_base = $signed({2'b00, s3_exp_reg}) - $signed({5'd0, lead_zeros});
  wire signed [9:0] exp_norm = carry ? $signed({2'b00, s3_exp_reg}) + 10'sd1 : exp_base;
  wire signed [9:0] exp_up = carry ? $signed({2'b00, s3_exp_reg}) + 10'sd2 : exp_base + 10'sd1;
  wire signed [9:0] exp_final = rounded[SIG_W] ? exp_up : exp_norm;

  reg [`HDFE_FP_W-1:0] sum_reg;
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
      sum_reg <= QNAN;
    end else if (s3_inf_reg) begin
      sum_reg <= {s3_inf_sign_reg, EXP_MAX, {MAN_W{1'b0}}};
    end else if (exact_zero) begin
      sum_reg <= {s3_zero_sign_reg, {(`HDFE_FP_W - 1) {1'b0}}};
    end else if (exp_final >= 10'sd255) begin
      sum_reg <= {s3_sign_reg, EXP_MAX, {MAN_W{1'b0}}};
    end else if (exp_final <= 10'sd0) begin
      sum_reg <= {s3_sign_reg, {(`HDFE_FP_W - 1) {1'b0}}};
    end else begin
      sum_reg <= {s3_sign_reg, exp_final[EXP_W-1:0], rounded[MAN_W-1:0]};
    end
  end

  assign out_valid = out_valid_reg;
  assign sum       = sum_reg;

endmodule
