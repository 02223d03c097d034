`include "hdfe_defs.vh"

module hdfe_align_fpu (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 abort,
    input  wire                                 op_valid,
    input  wire        [                   1:0] op,
    input  wire signed [`HDFE_ALIGN_WIDE_W-1:0] a_i,
    input  wire signed [`HDFE_ALIGN_WIDE_W-1:0] a_q,
    input  wire signed [ `HDFE_ALIGN_EXP_W-1:0] a_exp,
    input  wire signed [`HDFE_ALIGN_MANT_W-1:0] k_mant,
    input  wire signed [ `HDFE_ALIGN_EXP_W-1:0] k_exp,
    output wire                                 res_valid,
    output wire signed [`HDFE_ALIGN_MANT_W-1:0] res_i,
    output wire signed [`HDFE_ALIGN_MANT_W-1:0] res_q,
    output wire signed [ `HDFE_ALIGN_EXP_W-1:0] res_exp
);

  localparam integer WIDE_W = `HDFE_ALIGN_WIDE_W;
  localparam integer EXP_W = `HDFE_ALIGN_EXP_W;
  localparam integer MANT_W = `HDFE_ALIGN_MANT_W;
  localparam integer PROD_W = 2 * MANT_W;
  localparam integer LEN_W = 7;
  localparam integer SEED_W = 16;
  localparam integer SEEDS = 128;
  localparam signed [EXP_W-1:0] NORM_BITS = 10'sd14;

  localparam [1:0] OP_NORM = `HDFE_ALIGN_OP_NORM;
  localparam [1:0] OP_MUL = `HDFE_ALIGN_OP_MUL;
  localparam [1:0] OP_MAG = `HDFE_ALIGN_OP_MAG;
  localparam [1:0] OP_RECIP = `HDFE_ALIGN_OP_RECIP;

  function [LEN_W-1:0] bit_length;
    input [WIDE_W-1:0] value;
    integer bit_index;
    begin
      bit_length = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index < WIDE_W; bit_index = bit_index + 1)
      if (value[bit_index] ^ value[WIDE_W-1]) bit_length = bit_index[LEN_W-1:0] + 1'b1;
    end
  endfunction

  // seed table, a constant
  function [SEED_W-1:0] seed;
    input integer index;
    integer divisor;
    /* verilator lint_off UNUSEDSIGNAL */
    integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      divisor = 8192 + 64 * index + 32;
      value   = ((1 << 28) + divisor / 2) / divisor;
      seed    = value[SEED_W-1:0];
    end
  endfunction

  wire [SEED_W-1:0] seed_rom[0:SEEDS-1];
  genvar entry;
  generate
    for (entry = 0; entry < SEEDS; entry = entry + 1) begin : g_seed
      localparam [SEED_W-1:0] SEED_VALUE = seed(entry);
      assign seed_rom[entry] = SEED_VALUE;
    end
  endgenerate

  // operands
  reg        [       1:0] op_reg;
  reg                     valid_reg;
  reg signed [WIDE_W-1:0] a_i_reg;
  reg signed [WIDE_W-1:0] a_q_reg;
  reg signed [ EXP_W-1:0] a_exp_reg;
  reg signed [MANT_W-1:0] k_mant_reg;
  reg signed [ EXP_W-1:0] k_exp_reg;
  reg        [SEED_W-1:0] seed_reg;

  wire       [       6:0] seed_index = a_i[14] ? 7'd127 : a_i[12:6];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      valid_reg  <= 1'b0;
      op_reg     <= OP_NORM;
      a_i_reg    <= {WIDE_W{1'b0}};
      a_q_reg    <= {WIDE_W{1'b0}};
      a_exp_reg  <= {EXP_W{1'b0}};
      k_mant_reg <= {MANT_W{1'b0}};
      k_exp_reg  <= {EXP_W{1'b0}};
      seed_reg   <= {SEED_W{1'b0}};
    end else begin
      valid_reg  <= op_valid;
      op_reg     <= op;
      a_i_reg    <= a_i;
      a_q_reg    <= a_q;
      a_exp_reg  <= a_exp;
      k_mant_reg <= k_mant;
      k_exp_reg  <= k_exp;
      seed_reg   <= seed_rom[seed_index];
    end
  end

  // products
  wire signed [MANT_W-1:0] a_i_mant = a_i_reg[MANT_W-1:0];
  wire signed [MANT_W-1:0] a_q_mant = a_q_reg[MANT_W-1:0];
  wire signed [MANT_W-1:0] mult_a = (op_reg == OP_MAG) ? a_i_mant : k_mant_reg;
  wire signed [MANT_W-1:0] mult_b = (op_reg == OP_MAG) ? a_q_mant : k_mant_reg;
  wire signed [  SEED_W:0] seed_signed = {1'b0, seed_reg};
  wire signed [  PROD_W:0] prod_seed = a_i_mant * seed_signed;

  reg                      prod_valid_reg;
  reg         [       1:0] prod_op_reg;
  reg signed  [  PROD_W:0] prod_i_reg;
  reg signed  [  PROD_W:0] prod_q_reg;
  reg signed  [WIDE_W-1:0] pass_i_reg;
  reg signed  [WIDE_W-1:0] pass_q_reg;
  reg signed  [ EXP_W-1:0] prod_exp_reg;
  reg         [SEED_W-1:0] prod_seed_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      prod_valid_reg <= 1'b0;
      prod_op_reg    <= OP_NORM;
      prod_i_reg     <= {(PROD_W + 1) {1'b0}};
      prod_q_reg     <= {(PROD_W + 1) {1'b0}};
      pass_i_reg     <= {WIDE_W{1'b0}};
      pass_q_reg     <= {WIDE_W{1'b0}};
      prod_exp_reg   <= {EXP_W{1'b0}};
      prod_seed_reg  <= {SEED_W{1'b0}};
    end else begin
      prod_valid_reg <= valid_reg;
      prod_op_reg    <= op_reg;
      prod_i_reg     <= (op_reg == OP_RECIP) ? prod_seed : a_i_mant * mult_a;
      prod_q_reg     <= a_q_mant * mult_b;
      pass_i_reg     <= a_i_reg;
      pass_q_reg     <= a_q_reg;
      prod_seed_reg  <= seed_reg;
      case (op_reg)
        OP_MUL:   prod_exp_reg <= a_exp_reg + k_exp_reg;
        OP_MAG:   prod_exp_reg <= a_exp_reg <<< 1;
        OP_RECIP: prod_exp_reg <= -a_exp_reg - 41;
        default:  prod_exp_reg <= a_exp_reg;
      endcase
    end
  end

  // Newton error, and the power sum of mag
  localparam signed [PROD_W:0] ONE = 33'sd1 << 28;

  wire signed [  PROD_W:0] newton_error = (ONE + 33'sd32) - prod_i_reg;
  wire signed [  PROD_W:0] power_sum = prod_i_reg + prod_q_reg;

  reg                      step_valid_reg;
  reg         [       1:0] step_op_reg;
  reg signed  [  PROD_W:0] step_i_reg;
  reg signed  [  PROD_W:0] step_q_reg;
  reg signed  [WIDE_W-1:0] step_pass_i_reg;
  reg signed  [WIDE_W-1:0] step_pass_q_reg;
  reg signed  [ EXP_W-1:0] step_exp_reg;
  reg         [SEED_W-1:0] step_seed_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      step_valid_reg  <= 1'b0;
      step_op_reg     <= OP_NORM;
      step_i_reg      <= {(PROD_W + 1) {1'b0}};
      step_q_reg      <= {(PROD_W + 1) {1'b0}};
      step_pass_i_reg <= {WIDE_W{1'b0}};
      step_pass_q_reg <= {WIDE_W{1'b0}};
      step_exp_reg    <= {EXP_W{1'b0}};
      step_seed_reg   <= {SEED_W{1'b0}};
    end else begin
      step_valid_reg <= prod_valid_reg;
      step_op_reg    <= prod_op_reg;
      case (prod_op_reg)
        OP_RECIP: step_i_reg <= newton_error >>> 6;
        OP_MAG:   step_i_reg <= power_sum;
        default:  step_i_reg <= prod_i_reg;
      endcase
      step_q_reg      <= (prod_op_reg == OP_MAG) ? {(PROD_W + 1) {1'b0}} : prod_q_reg;
      step_pass_i_reg <= pass_i_reg;
      step_pass_q_reg <= pass_q_reg;
      step_exp_reg    <= prod_exp_reg;
      step_seed_reg   <= prod_seed_reg;
    end
  end

  // correction product, the error fits 16 bits
  wire signed [MANT_W-1:0] newton_d = step_i_reg[MANT_W-1:0];
  wire signed [  PROD_W:0] correction = newton_d * $signed({1'b0, step_seed_reg});

  reg                      corr_valid_reg;
  reg         [       1:0] corr_op_reg;
  reg signed  [  PROD_W:0] corr_i_reg;
  reg signed  [  PROD_W:0] corr_q_reg;
  reg signed  [WIDE_W-1:0] corr_pass_i_reg;
  reg signed  [WIDE_W-1:0] corr_pass_q_reg;
  reg signed  [ EXP_W-1:0] corr_exp_reg;
  reg         [SEED_W-1:0] corr_seed_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      corr_valid_reg  <= 1'b0;
      corr_op_reg     <= OP_NORM;
      corr_i_reg      <= {(PROD_W + 1) {1'b0}};
      corr_q_reg      <= {(PROD_W + 1) {1'b0}};
      corr_pass_i_reg <= {WIDE_W{1'b0}};
      corr_pass_q_reg <= {WIDE_W{1'b0}};
      corr_exp_reg    <= {EXP_W{1'b0}};
      corr_seed_reg   <= {SEED_W{1'b0}};
    end else begin
      corr_valid_reg  <= step_valid_reg;
      corr_op_reg     <= step_op_reg;
      corr_i_reg      <= (step_op_reg == OP_RECIP) ? correction : step_i_reg;
      corr_q_reg      <= step_q_reg;
      corr_pass_i_reg <= step_pass_i_reg;
      corr_pass_q_reg <= step_pass_q_reg;
      corr_exp_reg    <= step_exp_reg;
      corr_seed_reg   <= step_seed_reg;
    end
  end

  // rounded correction
  reg                     fix_valid_reg;
  reg        [       1:0] fix_op_reg;
  reg signed [  PROD_W:0] fix_i_reg;
  reg signed [  PROD_W:0] fix_q_reg;
  reg signed [WIDE_W-1:0] fix_pass_i_reg;
  reg signed [WIDE_W-1:0] fix_pass_q_reg;
  reg signed [ EXP_W-1:0] fix_exp_reg;
  reg        [SEED_W-1:0] fix_seed_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      fix_valid_reg  <= 1'b0;
      fix_op_reg     <= OP_NORM;
      fix_i_reg      <= {(PROD_W + 1) {1'b0}};
      fix_q_reg      <= {(PROD_W + 1) {1'b0}};
      fix_pass_i_reg <= {WIDE_W{1'b0}};
      fix_pass_q_reg <= {WIDE_W{1'b0}};
      fix_exp_reg    <= {EXP_W{1'b0}};
      fix_seed_reg   <= {SEED_W{1'b0}};
    end else begin
      fix_valid_reg  <= corr_valid_reg;
      fix_op_reg     <= corr_op_reg;
      fix_i_reg      <= (corr_op_reg == OP_RECIP) ? (corr_i_reg + 33'sd256) >>> 9 : corr_i_reg;
      fix_q_reg      <= corr_q_reg;
      fix_pass_i_reg <= corr_pass_i_reg;
      fix_pass_q_reg <= corr_pass_q_reg;
      fix_exp_reg    <= corr_exp_reg;
      fix_seed_reg   <= corr_seed_reg;
    end
  end

  // value to normalize
  wire signed [PROD_W:0] recip_value = $signed({4'd0, fix_seed_reg, 13'd0}) + fix_i_reg;

  reg value_valid_reg;
  reg signed [WIDE_W-1:0] value_i_reg;
  reg signed [WIDE_W-1:0] value_q_reg;
  reg signed [EXP_W-1:0] value_exp_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      value_valid_reg <= 1'b0;
      value_i_reg     <= {WIDE_W{1'b0}};
      value_q_reg     <= {WIDE_W{1'b0}};
      value_exp_reg   <= {EXP_W{1'b0}};
    end else begin
      value_valid_reg <= fix_valid_reg;
      value_exp_reg   <= fix_exp_reg;
      case (fix_op_reg)
        OP_NORM: begin
          value_i_reg <= fix_pass_i_reg;
          value_q_reg <= fix_pass_q_reg;
        end
        OP_RECIP: begin
          value_i_reg <= {{(WIDE_W - PROD_W - 1) {recip_value[PROD_W]}}, recip_value};
          value_q_reg <= {WIDE_W{1'b0}};
        end
        default: begin
          value_i_reg <= {{(WIDE_W - PROD_W - 1) {fix_i_reg[PROD_W]}}, fix_i_reg};
          value_q_reg <= {{(WIDE_W - PROD_W - 1) {fix_q_reg[PROD_W]}}, fix_q_reg};
        end
      endcase
    end
  end

  // normalize: length, shift one short, round
  wire       [ LEN_W-1:0] len_i = bit_length(value_i_reg);
  wire       [ LEN_W-1:0] len_q = bit_length(value_q_reg);
  wire       [ LEN_W-1:0] len_max = (len_i > len_q) ? len_i : len_q;

  reg                     len_valid_reg;
  reg signed [WIDE_W-1:0] len_i_reg;
  reg signed [WIDE_W-1:0] len_q_reg;
  reg signed [ EXP_W-1:0] len_exp_reg;
  reg signed [ EXP_W-1:0] len_shift_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      len_valid_reg <= 1'b0;
      len_i_reg     <= {WIDE_W{1'b0}};
      len_q_reg     <= {WIDE_W{1'b0}};
      len_exp_reg   <= {EXP_W{1'b0}};
      len_shift_reg <= {EXP_W{1'b0}};
    end else begin
      len_valid_reg <= value_valid_reg;
      len_i_reg     <= value_i_reg;
      len_q_reg     <= value_q_reg;
      len_exp_reg   <= value_exp_reg;
      len_shift_reg <= $signed({{(EXP_W - LEN_W) {1'b0}}, len_max}) - NORM_BITS;
    end
  end

  wire                     shift_right = (len_shift_reg > 0);
  wire        [ LEN_W-1:0] right_amount = len_shift_reg[LEN_W-1:0] - 1'b1;
  wire        [ LEN_W-1:0] left_amount = -len_shift_reg[LEN_W-1:0];

  // the shift leaves at most 16 bits and a sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] right_i = len_i_reg >>> right_amount;
  wire signed [WIDE_W-1:0] right_q = len_q_reg >>> right_amount;
  wire signed [WIDE_W-1:0] left_i = len_i_reg <<< left_amount;
  wire signed [WIDE_W-1:0] left_q = len_q_reg <<< left_amount;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                      cut_valid_reg;
  reg                      cut_round_reg;
  reg signed  [  MANT_W:0] cut_i_reg;
  reg signed  [  MANT_W:0] cut_q_reg;
  reg signed  [ EXP_W-1:0] cut_exp_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      cut_valid_reg <= 1'b0;
      cut_round_reg <= 1'b0;
      cut_i_reg     <= {(MANT_W + 1) {1'b0}};
      cut_q_reg     <= {(MANT_W + 1) {1'b0}};
      cut_exp_reg   <= {EXP_W{1'b0}};
    end else begin
      cut_valid_reg <= len_valid_reg;
      cut_round_reg <= shift_right;
      cut_i_reg     <= shift_right ? right_i[MANT_W:0] : left_i[MANT_W:0];
      cut_q_reg     <= shift_right ? right_q[MANT_W:0] : left_q[MANT_W:0];
      cut_exp_reg   <= len_exp_reg + len_shift_reg;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  MANT_W:0] round_i = (cut_i_reg + 17'sd1) >>> 1;
  wire signed [  MANT_W:0] round_q = (cut_q_reg + 17'sd1) >>> 1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                      res_valid_reg;
  reg signed  [MANT_W-1:0] res_i_reg;
  reg signed  [MANT_W-1:0] res_q_reg;
  reg signed  [ EXP_W-1:0] res_exp_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      res_valid_reg <= 1'b0;
      res_i_reg     <= {MANT_W{1'b0}};
      res_q_reg     <= {MANT_W{1'b0}};
      res_exp_reg   <= {EXP_W{1'b0}};
    end else begin
      res_valid_reg <= cut_valid_reg;
      res_i_reg     <= cut_round_reg ? round_i[MANT_W-1:0] : cut_i_reg[MANT_W-1:0];
      res_q_reg     <= cut_round_reg ? round_q[MANT_W-1:0] : cut_q_reg[MANT_W-1:0];
      res_exp_reg   <= cut_exp_reg;
    end
  end

  assign res_valid = res_valid_reg;
  assign res_i     = res_i_reg;
  assign res_q     = res_q_reg;
  assign res_exp   = res_exp_reg;

endmodule
