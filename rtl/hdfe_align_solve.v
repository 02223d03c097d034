`include "hdfe_defs.vh"

module hdfe_align_solve (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 abort,
    input  wire                                 start_lag,
    input  wire                                 start_gain,
    input  wire                                 start_err,
    input  wire                                 start_step,
    input  wire signed [   `HDFE_ALIGN_KEY_W:0] num,
    input  wire        [   `HDFE_ALIGN_KEY_W:0] den,
    input  wire signed [`HDFE_ALIGN_WIDE_W-1:0] gain_sum_i,
    input  wire signed [`HDFE_ALIGN_WIDE_W-1:0] gain_sum_q,
    input  wire        [`HDFE_ALIGN_WIDE_W-1:0] u_power,
    input  wire        [`HDFE_ALIGN_WIDE_W-1:0] err_power,
    input  wire        [`HDFE_ALIGN_WIDE_W-1:0] x_power,
    input  wire signed [`HDFE_ALIGN_WIDE_W-1:0] step_sum,
    input  wire        [`HDFE_ALIGN_WIDE_W-1:0] step_power,
    output wire                                 done,
    output wire signed [                  16:0] mu,
    output wire        [        `HDFE_FP_W-1:0] gain_i,
    output wire        [        `HDFE_FP_W-1:0] gain_q,
    output wire signed [`HDFE_ALIGN_MANT_W-1:0] inv_i,
    output wire signed [`HDFE_ALIGN_MANT_W-1:0] inv_q,
    output wire signed [ `HDFE_ALIGN_EXP_W-1:0] inv_exp,
    output wire        [        `HDFE_FP_W-1:0] err
);

  localparam integer WIDE_W = `HDFE_ALIGN_WIDE_W;
  localparam integer EXP_W = `HDFE_ALIGN_EXP_W;
  localparam integer MANT_W = `HDFE_ALIGN_MANT_W;
  localparam integer KEY_W = `HDFE_ALIGN_KEY_W;
  localparam integer MU_W = 17;
  localparam integer REGS = 4;

  localparam [1:0] OP_NORM = `HDFE_ALIGN_OP_NORM;
  localparam [1:0] OP_MUL = `HDFE_ALIGN_OP_MUL;
  localparam [1:0] OP_MAG = `HDFE_ALIGN_OP_MAG;
  localparam [1:0] OP_RECIP = `HDFE_ALIGN_OP_RECIP;

  // program steps
  localparam [4:0] STEP_LAG = 5'd0;
  localparam [4:0] STEP_GAIN = 5'd4;
  localparam [4:0] STEP_ERR = 5'd11;
  localparam [4:0] STEP_DELAY = 5'd15;

  // operand sources
  localparam [3:0] SRC_NUM = 4'd0;
  localparam [3:0] SRC_DEN = 4'd1;
  localparam [3:0] SRC_U = 4'd2;
  localparam [3:0] SRC_GAIN = 4'd3;
  localparam [3:0] SRC_X = 4'd4;
  localparam [3:0] SRC_ERR = 4'd5;
  localparam [3:0] SRC_REG = 4'd6;
  localparam [3:0] SRC_CONJ = 4'd7;
  localparam [3:0] SRC_SLOPE = 4'd8;
  localparam [3:0] SRC_SLOPE_POWER = 4'd9;

  reg        [       1:0] step_op;
  reg        [       3:0] step_src;
  reg        [       1:0] step_a;
  reg        [       1:0] step_k;
  reg        [       1:0] step_dst;
  reg                     step_last;

  reg        [       4:0] step_reg;
  reg                     delay_mode_reg;
  reg                     busy_reg;
  reg                     issue_reg;
  reg signed [MANT_W-1:0] f_i_reg        [0:REGS-1];
  reg signed [MANT_W-1:0] f_q_reg        [0:REGS-1];
  reg signed [ EXP_W-1:0] f_exp_reg      [0:REGS-1];

  always @(*) begin
    step_op   = OP_NORM;
    step_src  = SRC_REG;
    step_a    = 2'd0;
    step_k    = 2'd0;
    step_dst  = 2'd0;
    step_last = 1'b0;
    case (step_reg)
      // fractional lag: num / den
      5'd0: begin
        step_src = SRC_NUM;
        step_dst = 2'd0;
      end
      5'd1: begin
        step_src = SRC_DEN;
        step_dst = 2'd1;
      end
      5'd2: begin
        step_op  = OP_RECIP;
        step_a   = 2'd1;
        step_dst = 2'd1;
      end
      5'd3: begin
        step_op   = OP_MUL;
        step_a    = 2'd0;
        step_k    = 2'd1;
        step_dst  = 2'd0;
        step_last = 1'b1;
      end
      // gain and its inverse
      5'd4: begin
        step_src = SRC_U;
        step_dst = 2'd0;
      end
      5'd5: begin
        step_src = SRC_GAIN;
        step_dst = 2'd1;
      end
      5'd6: begin
        step_op  = OP_RECIP;
        step_a   = 2'd0;
        step_dst = 2'd2;
      end
      5'd7: begin
        step_op  = OP_MUL;
        step_a   = 2'd1;
        step_k   = 2'd2;
        step_dst = 2'd1;
      end
      5'd8: begin
        step_op  = OP_MAG;
        step_a   = 2'd1;
        step_dst = 2'd2;
      end
      5'd9: begin
        step_op  = OP_RECIP;
        step_a   = 2'd2;
        step_dst = 2'd2;
      end
      5'd10: begin
        step_op   = OP_MUL;
        step_src  = SRC_CONJ;
        step_a    = 2'd1;
        step_k    = 2'd2;
        step_dst  = 2'd3;
        step_last = 1'b1;
      end
      // error power
      5'd11: begin
        step_src = SRC_X;
        step_dst = 2'd0;
      end
      5'd12: begin
        step_src = SRC_ERR;
        step_dst = 2'd1;
      end
      5'd13: begin
        step_op  = OP_RECIP;
        step_a   = 2'd0;
        step_dst = 2'd2;
      end
      5'd14: begin
        step_op   = OP_MUL;
        step_a    = 2'd1;
        step_k    = 2'd2;
        step_dst  = 2'd1;
        step_last = 1'b1;
      end
      // delay step: S / P
      5'd15: begin
        step_src = SRC_SLOPE;
        step_dst = 2'd0;
      end
      5'd16: begin
        step_src = SRC_SLOPE_POWER;
        step_dst = 2'd1;
      end
      5'd17: begin
        step_op  = OP_RECIP;
        step_a   = 2'd1;
        step_dst = 2'd1;
      end
      default: begin
        step_op   = OP_MUL;
        step_a    = 2'd0;
        step_k    = 2'd1;
        step_dst  = 2'd0;
        step_last = 1'b1;
      end
    endcase
  end

  // operands
  reg signed  [WIDE_W-1:0] op_i;
  reg signed  [WIDE_W-1:0] op_q;
  reg signed  [ EXP_W-1:0] op_exp;

  // mantissas stay within 2^14, so the negation cannot overflow
  wire signed [MANT_W-1:0] conj_q = -f_q_reg[step_a];

  always @(*) begin
    op_i   = {{(WIDE_W - MANT_W) {f_i_reg[step_a][MANT_W-1]}}, f_i_reg[step_a]};
    op_q   = {{(WIDE_W - MANT_W) {f_q_reg[step_a][MANT_W-1]}}, f_q_reg[step_a]};
    op_exp = f_exp_reg[step_a];
    case (step_src)
      SRC_NUM: begin
        op_i   = {{(WIDE_W - KEY_W - 1) {num[KEY_W]}}, num};
        op_q   = {WIDE_W{1'b0}};
        op_exp = {EXP_W{1'b0}};
      end
      SRC_DEN: begin
        op_i   = {{(WIDE_W - KEY_W - 1) {1'b0}}, den};
        op_q   = {WIDE_W{1'b0}};
        op_exp = {EXP_W{1'b0}};
      end
      SRC_U: begin
        op_i   = u_power;
        op_q   = {WIDE_W{1'b0}};
        op_exp = {EXP_W{1'b0}};
      end
      SRC_GAIN: begin
        op_i   = gain_sum_i;
        op_q   = gain_sum_q;
        op_exp = {EXP_W{1'b0}};
      end
      SRC_X: begin
        op_i   = x_power;
        op_q   = {WIDE_W{1'b0}};
        op_exp = {EXP_W{1'b0}};
      end
      SRC_ERR: begin
        op_i   = err_power;
        op_q   = {WIDE_W{1'b0}};
        op_exp = {EXP_W{1'b0}};
      end
      SRC_SLOPE: begin
        op_i   = step_sum;
        op_q   = {WIDE_W{1'b0}};
        op_exp = {EXP_W{1'b0}};
      end
      SRC_SLOPE_POWER: begin
        op_i   = step_power;
        op_q   = {WIDE_W{1'b0}};
        op_exp = {EXP_W{1'b0}};
      end
      SRC_CONJ: op_q = {{(WIDE_W - MANT_W) {conj_q[MANT_W-1]}}, conj_q};
      default:  ;
    endcase
  end

  wire                     res_valid;
  wire signed [MANT_W-1:0] res_i;
  wire signed [MANT_W-1:0] res_q;
  wire signed [ EXP_W-1:0] res_exp;

  hdfe_align_fpu u_fpu (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .op_valid (issue_reg),
      .op       (step_op),
      .a_i      (op_i),
      .a_q      (op_q),
      .a_exp    (op_exp),
      .k_mant   (f_i_reg[step_k]),
      .k_exp    (f_exp_reg[step_k]),
      .res_valid(res_valid),
      .res_i    (res_i),
      .res_q    (res_q),
      .res_exp  (res_exp)
  );

  // sequencer, one operation in flight
  reg [1:0] finish_reg;
  integer index;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      step_reg       <= STEP_LAG;
      delay_mode_reg <= 1'b0;
      busy_reg       <= 1'b0;
      issue_reg      <= 1'b0;
      finish_reg     <= 2'd0;
      for (index = 0; index < REGS; index = index + 1) begin
        f_i_reg[index]   <= {MANT_W{1'b0}};
        f_q_reg[index]   <= {MANT_W{1'b0}};
        f_exp_reg[index] <= {EXP_W{1'b0}};
      end
    end else begin
      issue_reg  <= 1'b0;
      finish_reg <= {finish_reg[0], 1'b0};
      if (!busy_reg && (start_lag || start_gain || start_err || start_step)) begin
        busy_reg       <= 1'b1;
        issue_reg      <= 1'b1;
        delay_mode_reg <= start_step;
        if (start_lag) step_reg <= STEP_LAG;
        else if (start_gain) step_reg <= STEP_GAIN;
        else if (start_err) step_reg <= STEP_ERR;
        else step_reg <= STEP_DELAY;
      end else if (busy_reg && res_valid) begin
        f_i_reg[step_dst]   <= res_i;
        f_q_reg[step_dst]   <= res_q;
        f_exp_reg[step_dst] <= res_exp;
        if (step_last) begin
          busy_reg      <= 1'b0;
          finish_reg[0] <= 1'b1;
        end else begin
          step_reg  <= step_reg + 1'b1;
          issue_reg <= 1'b1;
        end
      end
    end
  end

  // fractional lag and delay step in units of 2^-16, S / P being half the step
  localparam signed [MU_W-1:0] MU_MAX = 17'sd32768;
  localparam signed [MU_W-1:0] MU_MIN = -17'sd32768;
  localparam signed [MU_W+1:0] LEFT_MAX = 19'sd32768;
  localparam signed [MU_W+1:0] LEFT_MIN = -19'sd32768;

  wire signed [EXP_W-1:0] mu_k = f_exp_reg[0] + (delay_mode_reg ? 10'sd17 : 10'sd15);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EXP_W-1:0] mu_right = -mu_k - 1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  MU_W+1:0] mu_left = {{(MU_W + 2 - MANT_W) {f_i_reg[0][MANT_W-1]}}, f_i_reg[0]} <<< mu_k[1:0];
  wire signed [MANT_W:0] mu_cut = $signed({f_i_reg[0][MANT_W-1], f_i_reg[0]}) >>> mu_right[3:0];
  wire signed [MANT_W:0] mu_round = (mu_cut + 17'sd1) >>> 1;
  reg signed [MU_W-1:0] mu_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mu_reg <= {MU_W{1'b0}};
    end else if (finish_reg[0]) begin
      if (mu_k > 2) begin
        if (f_i_reg[0] == 0) mu_reg <= {MU_W{1'b0}};
        else mu_reg <= f_i_reg[0][MANT_W-1] ? MU_MIN : MU_MAX;
      end else if (mu_k >= 0) begin
        if (mu_left > LEFT_MAX) mu_reg <= MU_MAX;
        else if (mu_left < LEFT_MIN) mu_reg <= MU_MIN;
        else mu_reg <= mu_left[MU_W-1:0];
      end else if (mu_k < -15) begin
        mu_reg <= {MU_W{1'b0}};
      end else begin
        mu_reg <= mu_round;
      end
    end
  end

  // FP32 of a mantissa and exponent
  function [`HDFE_FP_W-1:0] pack;
    input signed [MANT_W-1:0] mant;
    input signed [EXP_W-1:0] exponent;
    reg [MANT_W-1:0] magnitude;
    reg [4:0] length;
    reg signed [EXP_W:0] field;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [23:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */
    integer bit_index;
    begin
      magnitude = mant[MANT_W-1] ? -mant : mant;
      length = 5'd0;
      for (bit_index = 0; bit_index < MANT_W; bit_index = bit_index + 1)
      if (magnitude[bit_index]) length = bit_index[4:0] + 1'b1;
      field   = {exponent[EXP_W-1], exponent} + {{(EXP_W - 4) {1'b0}}, length} + 11'd126;
      aligned = {8'd0, magnitude} << (5'd24 - length);
      if (magnitude == 0) pack = 32'd0;
      else if (field < 1) pack = {mant[MANT_W-1], 31'd0};
      else if (field > 254) pack = {mant[MANT_W-1], 8'hff, 23'd0};
      else pack = {mant[MANT_W-1], field[7:0], aligned[22:0]};
    end
  endfunction

  reg [`HDFE_FP_W-1:0] gain_i_reg;
  reg [`HDFE_FP_W-1:0] gain_q_reg;
  reg [`HDFE_FP_W-1:0] err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_i_reg <= {`HDFE_FP_W{1'b0}};
      gain_q_reg <= {`HDFE_FP_W{1'b0}};
      err_reg    <= {`HDFE_FP_W{1'b0}};
    end else if (finish_reg[0]) begin
      gain_i_reg <= pack(f_i_reg[1], f_exp_reg[1]);
      gain_q_reg <= pack(f_q_reg[1], f_exp_reg[1]);
      err_reg    <= pack(f_i_reg[1], f_exp_reg[1]);
    end
  end

  assign done    = finish_reg[1];
  assign mu      = mu_reg;
  assign gain_i  = gain_i_reg;
  assign gain_q  = gain_q_reg;
  assign inv_i   = f_i_reg[3];
  assign inv_q   = f_q_reg[3];
  assign inv_exp = f_exp_reg[3];
  assign err     = err_reg;

endmodule
