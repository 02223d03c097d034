`include "hdfe_defs.vh"

module hdfe_align_peak (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   abort,
    input  wire                                   start,
    input  wire                                   s_valid,
    input  wire        [2*`HDFE_ALIGN_CORR_W-1:0] s_corr,
    output wire                                   done,
    output wire        [                     5:0] peak_index,
    output wire                                   peak_zero,
    output wire                                   peak_edge,
    output wire signed [     `HDFE_ALIGN_KEY_W:0] num,
    output wire        [     `HDFE_ALIGN_KEY_W:0] den
);

  localparam integer CORR_W = `HDFE_ALIGN_CORR_W;
  localparam integer KEY_W = `HDFE_ALIGN_KEY_W;
  localparam integer EXP_W = `HDFE_ALIGN_KEY_EXP_W;
  localparam integer MANT_W = 16;
  localparam integer LEN_W = 6;
  localparam integer POWER_W = 30;
  localparam integer LAST_LAG = `HDFE_LAG_SPAN - 1;

  function [LEN_W-1:0] bit_length;
    input [CORR_W-1:0] value;
    integer bit_index;
    begin
      bit_length = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index < CORR_W; bit_index = bit_index + 1)
      if (value[bit_index] ^ value[CORR_W-1]) bit_length = bit_index[LEN_W-1:0] + 1'b1;
    end
  endfunction

  function [LEN_W-1:0] power_length;
    input [POWER_W-1:0] value;
    integer bit_index;
    begin
      power_length = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index < POWER_W; bit_index = bit_index + 1)
      if (value[bit_index]) power_length = bit_index[LEN_W-1:0] + 1'b1;
    end
  endfunction

  wire signed [CORR_W-1:0] in_i = s_corr[CORR_W-1:0];
  wire signed [CORR_W-1:0] in_q = s_corr[2*CORR_W-1:CORR_W];
  wire        [ LEN_W-1:0] len_i = bit_length(in_i);
  wire        [ LEN_W-1:0] len_q = bit_length(in_q);
  wire        [ LEN_W-1:0] len_max = (len_i > len_q) ? len_i : len_q;

  // scale to 15 bits
  reg                      scale_valid_reg;
  reg signed  [CORR_W-1:0] scale_i_reg;
  reg signed  [CORR_W-1:0] scale_q_reg;
  reg         [ LEN_W-1:0] shift_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      scale_valid_reg <= 1'b0;
      scale_i_reg     <= {CORR_W{1'b0}};
      scale_q_reg     <= {CORR_W{1'b0}};
      shift_reg       <= {LEN_W{1'b0}};
    end else begin
      scale_valid_reg <= s_valid;
      scale_i_reg     <= in_i;
      scale_q_reg     <= in_q;
      shift_reg       <= (len_max > 6'd14) ? len_max - 6'd14 : {LEN_W{1'b0}};
    end
  end

  // shift one short of the result, then round
  wire        [ LEN_W-1:0] pre_shift = (shift_reg == 0) ? {LEN_W{1'b0}} : shift_reg - 1'b1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CORR_W-1:0] pre_i = scale_i_reg >>> pre_shift;
  wire signed [CORR_W-1:0] pre_q = scale_q_reg >>> pre_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                      pre_valid_reg;
  reg                      pre_round_reg;
  reg signed  [  MANT_W:0] pre_i_reg;
  reg signed  [  MANT_W:0] pre_q_reg;
  reg         [ LEN_W-1:0] pre_shift_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pre_valid_reg <= 1'b0;
      pre_round_reg <= 1'b0;
      pre_i_reg     <= {(MANT_W + 1) {1'b0}};
      pre_q_reg     <= {(MANT_W + 1) {1'b0}};
      pre_shift_reg <= {LEN_W{1'b0}};
    end else begin
      pre_valid_reg <= scale_valid_reg;
      pre_round_reg <= (shift_reg != 0);
      pre_i_reg     <= pre_i[MANT_W:0];
      pre_q_reg     <= pre_q[MANT_W:0];
      pre_shift_reg <= shift_reg;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  MANT_W:0] round_i = (pre_i_reg + 17'sd1) >>> 1;
  wire signed [  MANT_W:0] round_q = (pre_q_reg + 17'sd1) >>> 1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                      mant_valid_reg;
  reg signed  [MANT_W-1:0] mant_i_reg;
  reg signed  [MANT_W-1:0] mant_q_reg;
  reg         [ LEN_W-1:0] mant_shift_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      mant_valid_reg <= 1'b0;
      mant_i_reg     <= {MANT_W{1'b0}};
      mant_q_reg     <= {MANT_W{1'b0}};
      mant_shift_reg <= {LEN_W{1'b0}};
    end else begin
      mant_valid_reg <= pre_valid_reg;
      mant_i_reg     <= pre_round_reg ? round_i[MANT_W-1:0] : pre_i_reg[MANT_W-1:0];
      mant_q_reg     <= pre_round_reg ? round_q[MANT_W-1:0] : pre_q_reg[MANT_W-1:0];
      mant_shift_reg <= pre_shift_reg;
    end
  end

  // power
  reg                 square_valid_reg;
  reg  [2*MANT_W-1:0] square_i_reg;
  reg  [2*MANT_W-1:0] square_q_reg;
  reg  [   LEN_W-1:0] square_shift_reg;
  reg                 power_valid_reg;
  reg  [ POWER_W-1:0] power_reg;
  reg  [   LEN_W-1:0] power_shift_reg;

  // two squares of at most 2^28 each
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*MANT_W-1:0] power_sum = square_i_reg + square_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      square_valid_reg <= 1'b0;
      square_i_reg     <= {(2 * MANT_W) {1'b0}};
      square_q_reg     <= {(2 * MANT_W) {1'b0}};
      square_shift_reg <= {LEN_W{1'b0}};
      power_valid_reg  <= 1'b0;
      power_reg        <= {POWER_W{1'b0}};
      power_shift_reg  <= {LEN_W{1'b0}};
    end else begin
      square_valid_reg <= mant_valid_reg;
      square_i_reg     <= mant_i_reg * mant_i_reg;
      square_q_reg     <= mant_q_reg * mant_q_reg;
      square_shift_reg <= mant_shift_reg;
      power_valid_reg  <= square_valid_reg;
      power_reg        <= power_sum[POWER_W-1:0];
      power_shift_reg  <= square_shift_reg;
    end
  end

  // key
  wire [  LEN_W-1:0] power_len = power_length(power_reg);

  reg                key_valid_reg;
  reg  [  EXP_W-1:0] key_exp_reg;
  reg  [POWER_W-1:0] key_power_reg;
  reg  [  LEN_W-1:0] key_len_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      key_valid_reg <= 1'b0;
      key_exp_reg   <= {EXP_W{1'b0}};
      key_power_reg <= {POWER_W{1'b0}};
      key_len_reg   <= {LEN_W{1'b0}};
    end else begin
      key_valid_reg <= power_valid_reg;
      key_exp_reg <= (power_reg == 0) ? {EXP_W{1'b0}} : {power_shift_reg, 1'b0} + {1'b0, power_len};
      key_power_reg <= power_reg;
      key_len_reg <= power_len;
    end
  end

  wire [KEY_W-1:0] key_mant = key_power_reg << (6'd30 - key_len_reg);

  reg              cand_valid_reg;
  reg  [EXP_W-1:0] cand_exp_reg;
  reg  [KEY_W-1:0] cand_mant_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      cand_valid_reg <= 1'b0;
      cand_exp_reg   <= {EXP_W{1'b0}};
      cand_mant_reg  <= {KEY_W{1'b0}};
    end else begin
      cand_valid_reg <= key_valid_reg;
      cand_exp_reg   <= key_exp_reg;
      cand_mant_reg  <= key_mant;
    end
  end

  // scan, lowest lag wins a tie
  reg [5:0] scan_index_reg;
  reg [5:0] best_index_reg;
  reg [EXP_W-1:0] best_exp_reg;
  reg [KEY_W-1:0] best_mant_reg;
  reg [EXP_W-1:0] left_exp_reg;
  reg [KEY_W-1:0] left_mant_reg;
  reg [EXP_W-1:0] right_exp_reg;
  reg [KEY_W-1:0] right_mant_reg;
  reg [EXP_W-1:0] prev_exp_reg;
  reg [KEY_W-1:0] prev_mant_reg;
  reg scan_done_reg;

  wire greater = (cand_exp_reg > best_exp_reg) ||
      ((cand_exp_reg == best_exp_reg) && (cand_mant_reg > best_mant_reg));
  wire take = (scan_index_reg == 6'd0) || greater;

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      scan_index_reg <= 6'd0;
      best_index_reg <= 6'd0;
      best_exp_reg   <= {EXP_W{1'b0}};
      best_mant_reg  <= {KEY_W{1'b0}};
      left_exp_reg   <= {EXP_W{1'b0}};
      left_mant_reg  <= {KEY_W{1'b0}};
      right_exp_reg  <= {EXP_W{1'b0}};
      right_mant_reg <= {KEY_W{1'b0}};
      prev_exp_reg   <= {EXP_W{1'b0}};
      prev_mant_reg  <= {KEY_W{1'b0}};
      scan_done_reg  <= 1'b0;
    end else begin
      scan_done_reg <= cand_valid_reg && (scan_index_reg == LAST_LAG[5:0]);
      if (cand_valid_reg) begin
        scan_index_reg <= scan_index_reg + 1'b1;
        prev_exp_reg   <= cand_exp_reg;
        prev_mant_reg  <= cand_mant_reg;
        if (take) begin
          best_index_reg <= scan_index_reg;
          best_exp_reg   <= cand_exp_reg;
          best_mant_reg  <= cand_mant_reg;
          left_exp_reg   <= prev_exp_reg;
          left_mant_reg  <= prev_mant_reg;
        end else if (scan_index_reg == best_index_reg + 1'b1) begin
          right_exp_reg  <= cand_exp_reg;
          right_mant_reg <= cand_mant_reg;
        end
      end
    end
  end

  // neighbours at the peak exponent
  wire       [EXP_W-1:0] left_shift = best_exp_reg - left_exp_reg;
  wire       [EXP_W-1:0] right_shift = best_exp_reg - right_exp_reg;

  reg                    align_done_reg;
  reg        [KEY_W-1:0] left_aligned_reg;
  reg        [KEY_W-1:0] right_aligned_reg;
  reg                    diff_done_reg;
  reg signed [  KEY_W:0] num_reg;
  reg        [  KEY_W:0] side_sum_reg;
  reg        [  KEY_W:0] den_reg;
  reg                    done_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      align_done_reg    <= 1'b0;
      left_aligned_reg  <= {KEY_W{1'b0}};
      right_aligned_reg <= {KEY_W{1'b0}};
      diff_done_reg     <= 1'b0;
      num_reg           <= {(KEY_W + 1) {1'b0}};
      side_sum_reg      <= {(KEY_W + 1) {1'b0}};
      den_reg           <= {(KEY_W + 1) {1'b0}};
      done_reg          <= 1'b0;
    end else begin
      align_done_reg <= scan_done_reg;
      left_aligned_reg  <= (left_shift >= KEY_W[EXP_W-1:0]) ? {KEY_W{1'b0}} : left_mant_reg >> left_shift;
      right_aligned_reg <= (right_shift >= KEY_W[EXP_W-1:0]) ? {KEY_W{1'b0}} : right_mant_reg >> right_shift;
      diff_done_reg <= align_done_reg;
      num_reg <= {1'b0, right_aligned_reg} - {1'b0, left_aligned_reg};
      side_sum_reg <= {1'b0, right_aligned_reg} + {1'b0, left_aligned_reg};
      done_reg <= diff_done_reg;
      den_reg <= {best_mant_reg, 1'b0} - side_sum_reg;
    end
  end

  assign done       = done_reg;
  assign peak_index = best_index_reg;
  assign peak_zero  = (best_mant_reg == 0);
  assign peak_edge  = (best_index_reg == 6'd0) || (best_index_reg == LAST_LAG[5:0]);
  assign num        = num_reg;
  assign den        = den_reg;

endmodule
