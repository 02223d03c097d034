`include "hdfe_defs.vh"

module hdfe_align (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           abort,
    input  wire                           start,
    output wire                           done,
    output wire                           fail,
    output wire                           cap_rd_en,
    output wire [   3*`HDFE_CAP_RD_W-1:0] cap_rd_addr,
    input  wire [3*`HDFE_CAP_MACRO_W-1:0] cap_rd_data,
    input  wire                           pass_req,
    output wire                           str_valid,
    output wire [        2*`HDFE_Z_W-1:0] str_z,
    output wire [       `HDFE_CPLX_W-1:0] str_u,
    output wire                           str_last,
    output wire [                    7:0] lag,
    output wire [         `HDFE_FP_W-1:0] frac,
    output wire [         `HDFE_FP_W-1:0] gain_i,
    output wire [         `HDFE_FP_W-1:0] gain_q,
    output wire [         `HDFE_FP_W-1:0] err,
    output wire [         `HDFE_FP_W-1:0] z_peak
);

  localparam integer CPLX_W = `HDFE_CPLX_W;
  localparam integer WORD_W = `HDFE_CAP_MACRO_W;
  localparam integer ADDR_W = `HDFE_CAP_RD_W;
  localparam integer FP_W = `HDFE_FP_W;
  localparam integer Z_W = `HDFE_Z_W;
  localparam integer WIDE_W = `HDFE_ALIGN_WIDE_W;
  localparam integer MANT_W = `HDFE_ALIGN_MANT_W;
  localparam integer EXP_W = `HDFE_ALIGN_EXP_W;
  localparam integer KEY_W = `HDFE_ALIGN_KEY_W;
  localparam integer PEAK_W = `HDFE_ALIGN_PEAK_W;
  localparam integer COUNT_W = 14;
  localparam integer FARROW_LAT = 4;
  localparam integer CORR_DRAIN = 3;
  localparam integer GAIN_DRAIN = FARROW_LAT + 4;
  localparam integer ERR_DRAIN = FARROW_LAT + 11;
  localparam integer STREAM_DRAIN = FARROW_LAT + 6;
  localparam integer CORR_DRAIN_LAST = CORR_DRAIN - 1;
  localparam integer GAIN_DRAIN_LAST = GAIN_DRAIN - 1;
  localparam integer ERR_DRAIN_LAST = ERR_DRAIN - 1;
  localparam integer STREAM_DRAIN_LAST = STREAM_DRAIN - 1;
  localparam integer LAST_SAMPLE_PREV = `HDFE_STREAM_SAMPLES - 2;
  localparam integer PASS_Y0 = `HDFE_STREAM_OFFSET - 1 - `HDFE_LAG_SPAN / 2;
  localparam integer LAST_LANE = `HDFE_ALIGN_LANES - 1;
  localparam integer LAST_GROUP = `HDFE_LAG_SPAN / `HDFE_ALIGN_LANES - 1;

  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_CORR_LOAD = 5'd1;
  localparam [4:0] S_CORR_RUN = 5'd2;
  localparam [4:0] S_CORR_DRAIN = 5'd3;
  localparam [4:0] S_CORR_UNLOAD = 5'd4;
  localparam [4:0] S_PEAK = 5'd5;
  localparam [4:0] S_LAG_SOLVE = 5'd6;
  localparam [4:0] S_COEF = 5'd7;
  localparam [4:0] S_GAIN_LOAD = 5'd8;
  localparam [4:0] S_GAIN_RUN = 5'd9;
  localparam [4:0] S_GAIN_DRAIN = 5'd10;
  localparam [4:0] S_GAIN_SOLVE = 5'd11;
  localparam [4:0] S_ERR_LOAD = 5'd12;
  localparam [4:0] S_ERR_RUN = 5'd13;
  localparam [4:0] S_ERR_DRAIN = 5'd14;
  localparam [4:0] S_ERR_SOLVE = 5'd15;
  localparam [4:0] S_FINISH = 5'd16;
  localparam [4:0] S_STREAM_LOAD = 5'd17;
  localparam [4:0] S_STREAM_RUN = 5'd18;
  localparam [4:0] S_STREAM_DRAIN = 5'd19;
  localparam [4:0] S_STEP_SOLVE = 5'd20;
  localparam [4:0] S_STEP_MOVE = 5'd21;

  localparam integer DELAY_W = 23;
  localparam integer DELAY_LAST_ROUND = 2;
  localparam signed [DELAY_W:0] DELAY_MIN = -24'sd2129920;
  localparam signed [DELAY_W:0] DELAY_MAX = 24'sd2064383;

  reg [4:0] state_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [1:0] group_reg;
  reg wait_reg;
  reg fail_reg;
  reg ready_reg;
  reg beat_phase_reg;

  // windows
  wire corr_mode = (state_reg == S_CORR_LOAD) || (state_reg == S_CORR_RUN);
  wire                 load_state = (state_reg == S_CORR_LOAD) || (state_reg == S_GAIN_LOAD) ||
      (state_reg == S_ERR_LOAD) || (state_reg == S_STREAM_LOAD);
  wire load = load_state && !wait_reg;
  wire                 run_state = (state_reg == S_CORR_RUN) || (state_reg == S_GAIN_RUN) ||
      (state_reg == S_ERR_RUN) || (state_reg == S_STREAM_RUN);
  wire adv = run_state && ((state_reg != S_STREAM_RUN) || beat_phase_reg);

  // delay in units of 2^-16 samples, interpolator base in its top bits
  reg signed [DELAY_W-1:0] delay_reg;
  reg [1:0] round_reg;
  wire [6:0] delay_base = delay_reg[DELAY_W-1:16];
  wire [13:0] corr_y_start = 14'd`HDFE_ALIGN_CORR_Y0 + {8'd0, group_reg, 4'd0};
  wire [13:0] pass_y_start = PASS_Y0[13:0] + 14'd32 + {{7{delay_base[6]}}, delay_base};
  wire [13:0] y_start = corr_mode ? corr_y_start : pass_y_start;
  // u taps start one sample early for the slope
  wire [13:0] u_start = corr_mode ? 14'd`HDFE_ALIGN_CORR_U0 - 14'd1 : 14'd`HDFE_STREAM_OFFSET - 14'd1;

  wire x_ready;
  wire u_ready;
  wire y_ready;
  wire x_req;
  wire u_req;
  wire y_req;
  wire [ADDR_W-1:0] x_addr;
  wire [ADDR_W-1:0] u_addr;
  wire [ADDR_W-1:0] y_addr;
  wire [2*CPLX_W-1:0] x_taps;
  wire [4*CPLX_W-1:0] u_taps;
  wire [5*CPLX_W-1:0] y_taps;
  wire windows_ready = u_ready && y_ready && (corr_mode || x_ready);

  hdfe_align_window #(
      .TAPS(2)
  ) u_window_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .load       (load && !corr_mode),
      .load_sample(14'd`HDFE_STREAM_OFFSET),
      .adv        (adv && !corr_mode),
      .step2      (1'b1),
      .ready      (x_ready),
      .rd_req     (x_req),
      .rd_addr    (x_addr),
      .rd_data    (cap_rd_data[WORD_W-1:0]),
      .taps       (x_taps)
  );

  hdfe_align_window #(
      .TAPS(4)
  ) u_window_u (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .load       (load),
      .load_sample(u_start),
      .adv        (adv),
      .step2      (!corr_mode),
      .ready      (u_ready),
      .rd_req     (u_req),
      .rd_addr    (u_addr),
      .rd_data    (cap_rd_data[2*WORD_W-1:WORD_W]),
      .taps       (u_taps)
  );

  hdfe_align_window #(
      .TAPS(5)
  ) u_window_y (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .load       (load),
      .load_sample(y_start),
      .adv        (adv),
      .step2      (!corr_mode),
      .ready      (y_ready),
      .rd_req     (y_req),
      .rd_addr    (y_addr),
      .rd_data    (cap_rd_data[3*WORD_W-1:2*WORD_W]),
      .taps       (y_taps)
  );

  assign cap_rd_en   = x_req || u_req || y_req;
  assign cap_rd_addr = {y_addr, u_addr, x_addr};

  // correlation and peak
  wire                                   unload = (state_reg == S_CORR_UNLOAD);
  wire        [2*`HDFE_ALIGN_CORR_W-1:0] corr;
  wire                                   peak_done;
  wire        [                     5:0] peak_index;
  wire                                   peak_zero;
  wire                                   peak_edge;
  wire signed [                 KEY_W:0] num;
  wire        [                 KEY_W:0] den;

  hdfe_align_corr u_corr (
      .clk     (clk),
      .rst_n   (rst_n),
      .abort   (abort),
      .adv     (adv && corr_mode),
      .acc_en  (count_reg >= `HDFE_ALIGN_CORR_SKIP),
      .y_sample(y_taps[CPLX_W-1:0]),
      .u_sample(u_taps[2*CPLX_W-1:CPLX_W]),
      .unload  (unload),
      .m_corr  (corr)
  );

  hdfe_align_peak u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (start && (state_reg == S_IDLE)),
      .s_valid   (unload),
      .s_corr    (corr),
      .done      (peak_done),
      .peak_index(peak_index),
      .peak_zero (peak_zero),
      .peak_edge (peak_edge),
      .num       (num),
      .den       (den)
  );

  // scalar solves
  wire                     solve_done;
  wire signed [      16:0] solve_mu;
  wire        [  FP_W-1:0] solve_gain_i;
  wire        [  FP_W-1:0] solve_gain_q;
  wire        [  FP_W-1:0] solve_err;
  wire signed [MANT_W-1:0] inv_i;
  wire signed [MANT_W-1:0] inv_q;
  wire signed [ EXP_W-1:0] inv_exp;
  wire signed [WIDE_W-1:0] gain_sum_i;
  wire signed [WIDE_W-1:0] gain_sum_q;
  wire        [WIDE_W-1:0] u_power;
  wire        [WIDE_W-1:0] err_power;
  wire        [WIDE_W-1:0] x_power;
  wire        [PEAK_W-1:0] power_peak;
  wire signed [WIDE_W-1:0] step_sum;
  wire        [WIDE_W-1:0] step_power;

  hdfe_align_solve u_solve (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start_lag ((state_reg == S_LAG_SOLVE) && !wait_reg),
      .start_gain((state_reg == S_GAIN_SOLVE) && !wait_reg),
      .start_err ((state_reg == S_ERR_SOLVE) && !wait_reg),
      .start_step((state_reg == S_STEP_SOLVE) && !wait_reg),
      .num       (num),
      .den       (den),
      .gain_sum_i(gain_sum_i),
      .gain_sum_q(gain_sum_q),
      .u_power   (u_power),
      .err_power (err_power),
      .x_power   (x_power),
      .step_sum  (step_sum),
      .step_power(step_power),
      .done      (solve_done),
      .mu        (solve_mu),
      .gain_i    (solve_gain_i),
      .gain_q    (solve_gain_q),
      .inv_i     (inv_i),
      .inv_q     (inv_q),
      .inv_exp   (inv_exp),
      .err       (solve_err)
  );

  // interpolator and fit
  wire                coef_done;
  wire                farrow_valid;
  wire [2*CPLX_W-1:0] farrow_y;
  reg  [4*CPLX_W-1:0] u_delay_reg                  [0:FARROW_LAT-1];
  reg  [2*CPLX_W-1:0] x_delay_reg                  [0:FARROW_LAT-1];
  wire                pass_adv = adv && !corr_mode;

  hdfe_align_farrow u_farrow (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .coef_start((state_reg == S_COEF) && !wait_reg),
      .fraction  (delay_reg[15:0]),
      .coef_done (coef_done),
      .s_valid   (pass_adv),
      .s_taps    (y_taps),
      .m_valid   (farrow_valid),
      .m_data    (farrow_y)
  );

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < FARROW_LAT; stage = stage + 1) begin
        u_delay_reg[stage] <= {(4 * CPLX_W) {1'b0}};
        x_delay_reg[stage] <= {(2 * CPLX_W) {1'b0}};
      end
    end else begin
      u_delay_reg[0] <= u_taps;
      x_delay_reg[0] <= x_taps;
      for (stage = 1; stage < FARROW_LAT; stage = stage + 1) begin
        u_delay_reg[stage] <= u_delay_reg[stage-1];
        x_delay_reg[stage] <= x_delay_reg[stage-1];
      end
    end
  end

  reg signed [  MANT_W-1:0] inv_i_reg;
  reg signed [  MANT_W-1:0] inv_q_reg;
  reg        [         4:0] inv_shift_reg;
  wire                      fit_valid;
  wire       [   2*Z_W-1:0] fit_z0;
  wire       [   2*Z_W-1:0] fit_z1;
  wire       [2*CPLX_W-1:0] fit_u;

  hdfe_align_fit u_fit (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .clear     (load && !corr_mode),
      .s_valid   (farrow_valid),
      .s_y       (farrow_y),
      .s_u       (u_delay_reg[FARROW_LAT-1][3*CPLX_W-1:CPLX_W]),
      .s_x       (x_delay_reg[FARROW_LAT-1]),
      .inv_i     (inv_i_reg),
      .inv_q     (inv_q_reg),
      .inv_shift (inv_shift_reg),
      .gain_sum_i(gain_sum_i),
      .gain_sum_q(gain_sum_q),
      .u_power   (u_power),
      .err_power (err_power),
      .x_power   (x_power),
      .z_peak    (power_peak),
      .m_valid   (fit_valid),
      .m_z0      (fit_z0),
      .m_z1      (fit_z1),
      .m_u       (fit_u)
  );

  hdfe_align_slope u_slope (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .clear     (load && !corr_mode),
      .s_u       (u_delay_reg[FARROW_LAT-1]),
      .s_valid   (fit_valid),
      .s_z0      (fit_z0),
      .s_z1      (fit_z1),
      .step_sum  (step_sum),
      .step_power(step_power)
  );

  // z_peak rounded up to 24 significant bits
  function [5:0] length36;
    input [PEAK_W-1:0] value;
    integer bit_index;
    begin
      length36 = 6'd0;
      for (bit_index = 0; bit_index < PEAK_W; bit_index = bit_index + 1)
      if (value[bit_index]) length36 = bit_index[5:0] + 1'b1;
    end
  endfunction

  function [FP_W-1:0] pack_int;
    input signed [PEAK_W+1:0] value;
    input signed [EXP_W-1:0] exponent;
    reg [PEAK_W+1:0] magnitude;
    reg [5:0] length;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [PEAK_W+1:0] aligned;
    reg signed [EXP_W:0] field;
    /* verilator lint_on UNUSEDSIGNAL */
    integer bit_index;
    begin
      magnitude = value[PEAK_W+1] ? -value : value;
      length = 6'd0;
      for (bit_index = 0; bit_index < PEAK_W + 2; bit_index = bit_index + 1)
      if (magnitude[bit_index]) length = bit_index[5:0] + 1'b1;
      aligned = magnitude << (6'd38 - length);
      field   = {exponent[EXP_W-1], exponent} + {{(EXP_W - 5) {1'b0}}, length} + 11'd126;
      if (magnitude == 0) pack_int = {FP_W{1'b0}};
      else pack_int = {value[PEAK_W+1], field[7:0], aligned[PEAK_W:PEAK_W-22]};
    end
  endfunction

  reg  [     5:0] peak_len_reg;
  reg  [PEAK_W:0] peak_ceil_reg;
  reg  [FP_W-1:0] peak_fp_reg;
  wire [     5:0] peak_cut = (peak_len_reg > 6'd24) ? peak_len_reg - 6'd24 : 6'd0;
  wire [PEAK_W:0] peak_mask = ~({(PEAK_W + 1) {1'b1}} << peak_cut);

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_len_reg  <= 6'd0;
      peak_ceil_reg <= {(PEAK_W + 1) {1'b0}};
      peak_fp_reg   <= {FP_W{1'b0}};
    end else begin
      peak_len_reg  <= length36(power_peak);
      peak_ceil_reg <= ({1'b0, power_peak} + peak_mask) & ~peak_mask;
      peak_fp_reg   <= pack_int({1'b0, peak_ceil_reg}, -10'sd30);
    end
  end

  // control
  wire [COUNT_W-1:0] run_last = (state_reg == S_CORR_RUN) ? `HDFE_ALIGN_CORR_ADV - 1 :
      `HDFE_ALIGN_BEATS - 1;
  wire inv_range = (inv_exp <= -10'sd1) && (inv_exp >= -10'sd32);
  wire gain_zero = (gain_sum_i == 0) && (gain_sum_q == 0);

  reg [FP_W-1:0] gain_i_work_reg;
  reg [FP_W-1:0] gain_q_work_reg;
  reg [FP_W-1:0] err_work_reg;
  reg done_reg;

  // delay step and the moved delay, clamped a cycle later
  reg signed [16:0] delta_reg;
  reg signed [DELAY_W:0] moved_reg;
  wire signed [DELAY_W:0] moved = {delay_reg[DELAY_W-1], delay_reg} -
      {{(DELAY_W - 16) {delta_reg[16]}}, delta_reg};
  wire signed [DELAY_W-1:0] peak_delay = {{1'b0, peak_index} - 7'd32, 16'd0};
  wire signed [DELAY_W-1:0] lag_delay = delay_reg + {{(DELAY_W - 17) {solve_mu[16]}}, solve_mu};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg      <= S_IDLE;
      count_reg      <= {COUNT_W{1'b0}};
      group_reg      <= 2'd0;
      wait_reg       <= 1'b0;
      fail_reg       <= 1'b0;
      ready_reg      <= 1'b0;
      beat_phase_reg <= 1'b0;
      done_reg       <= 1'b0;
      delay_reg      <= {DELAY_W{1'b0}};
      round_reg      <= 2'd0;
      delta_reg      <= 17'sd0;
      moved_reg      <= {(DELAY_W + 1) {1'b0}};
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          wait_reg <= 1'b0;
          if (start) begin
            state_reg <= S_CORR_LOAD;
            group_reg <= 2'd0;
            round_reg <= 2'd0;
            fail_reg  <= 1'b0;
            ready_reg <= 1'b0;
          end else if (pass_req && ready_reg) begin
            state_reg <= S_STREAM_LOAD;
          end
        end

        S_CORR_LOAD, S_GAIN_LOAD, S_ERR_LOAD, S_STREAM_LOAD: begin
          wait_reg       <= 1'b1;
          count_reg      <= {COUNT_W{1'b0}};
          beat_phase_reg <= 1'b1;
          if (wait_reg && windows_ready) begin
            wait_reg  <= 1'b0;
            state_reg <= state_reg + 1'b1;
          end
        end

        S_CORR_RUN, S_GAIN_RUN, S_ERR_RUN, S_STREAM_RUN: begin
          beat_phase_reg <= !beat_phase_reg;
          if (adv) begin
            count_reg <= count_reg + 1'b1;
            if (count_reg == run_last) begin
              count_reg <= {COUNT_W{1'b0}};
              state_reg <= state_reg + 1'b1;
            end
          end
        end

        S_CORR_DRAIN: begin
          count_reg <= count_reg + 1'b1;
          if (count_reg == CORR_DRAIN_LAST[COUNT_W-1:0]) begin
            count_reg <= {COUNT_W{1'b0}};
            state_reg <= S_CORR_UNLOAD;
          end
        end

        S_CORR_UNLOAD: begin
          count_reg <= count_reg + 1'b1;
          if (count_reg == LAST_LANE[COUNT_W-1:0]) begin
            count_reg <= {COUNT_W{1'b0}};
            group_reg <= group_reg + 1'b1;
            state_reg <= (group_reg == LAST_GROUP[1:0]) ? S_PEAK : S_CORR_LOAD;
          end
        end

        S_PEAK: begin
          if (peak_done) begin
            delay_reg <= peak_delay;
            if (peak_zero) begin
              fail_reg  <= 1'b1;
              state_reg <= S_FINISH;
            end else begin
              state_reg <= peak_edge ? S_COEF : S_LAG_SOLVE;
            end
          end
        end

        S_LAG_SOLVE, S_GAIN_SOLVE, S_ERR_SOLVE, S_STEP_SOLVE: begin
          wait_reg <= 1'b1;
          if (wait_reg && solve_done) begin
            wait_reg <= 1'b0;
            case (state_reg)
              S_LAG_SOLVE: begin
                delay_reg <= lag_delay;
                state_reg <= S_COEF;
              end
              S_STEP_SOLVE: begin
                delta_reg <= (step_power == 0) ? 17'sd0 : solve_mu;
                state_reg <= S_STEP_MOVE;
              end
              S_GAIN_SOLVE: begin
                gain_i_work_reg <= solve_gain_i;
                gain_q_work_reg <= solve_gain_q;
                inv_i_reg       <= inv_i;
                inv_q_reg       <= inv_q;
                inv_shift_reg   <= -inv_exp[4:0] - 1'b1;
                if ((u_power == 0) || gain_zero || !inv_range) begin
                  fail_reg  <= 1'b1;
                  state_reg <= S_FINISH;
                end else begin
                  state_reg <= S_ERR_LOAD;
                end
              end
              default: begin
                err_work_reg <= solve_err;
                if (x_power == 0) fail_reg <= 1'b1;
                state_reg <= S_FINISH;
              end
            endcase
          end
        end

        S_STEP_MOVE: begin
          count_reg <= count_reg + 1'b1;
          moved_reg <= moved;
          if (count_reg != 0) begin
            count_reg <= {COUNT_W{1'b0}};
            round_reg <= round_reg + 1'b1;
            state_reg <= S_COEF;
            if (moved_reg > DELAY_MAX) delay_reg <= DELAY_MAX[DELAY_W-1:0];
            else if (moved_reg < DELAY_MIN) delay_reg <= DELAY_MIN[DELAY_W-1:0];
            else delay_reg <= moved_reg[DELAY_W-1:0];
          end
        end

        // the second step pass keeps the first inverse gain
        S_COEF: begin
          wait_reg <= 1'b1;
          if (wait_reg && coef_done) begin
            wait_reg  <= 1'b0;
            state_reg <= (round_reg == 2'd1) ? S_ERR_LOAD : S_GAIN_LOAD;
          end
        end

        S_GAIN_DRAIN, S_ERR_DRAIN, S_STREAM_DRAIN: begin
          count_reg <= count_reg + 1'b1;
          if (((state_reg == S_GAIN_DRAIN) && (count_reg == GAIN_DRAIN_LAST[COUNT_W-1:0])) ||
              ((state_reg == S_ERR_DRAIN) && (count_reg == ERR_DRAIN_LAST[COUNT_W-1:0])) ||
              ((state_reg == S_STREAM_DRAIN) && (count_reg == STREAM_DRAIN_LAST[COUNT_W-1:0]))) begin
            count_reg <= {COUNT_W{1'b0}};
            if (state_reg == S_STREAM_DRAIN) state_reg <= S_IDLE;
            else if ((state_reg == S_ERR_DRAIN) && (round_reg != DELAY_LAST_ROUND[1:0]))
              state_reg <= S_STEP_SOLVE;
            else state_reg <= state_reg + 1'b1;
          end
        end

        S_FINISH: begin
          done_reg  <= 1'b1;
          ready_reg <= !fail_reg;
          state_reg <= S_IDLE;
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // results, changed only with done
  reg [        7:0] lag_reg;
  reg [   FP_W-1:0] frac_reg;
  reg [   FP_W-1:0] gain_i_reg;
  reg [   FP_W-1:0] gain_q_reg;
  reg [   FP_W-1:0] err_reg;
  reg [   FP_W-1:0] z_peak_reg;
  reg               fail_out_reg;

  // lag rounded from the delay, the fraction is the rest
  reg [DELAY_W-2:0] delay_round_reg;

  // the rounded delay fits 22 bits, so the top bit is dropped before the add
  always @(posedge clk) begin
    if (!rst_n) delay_round_reg <= {(DELAY_W - 1) {1'b0}};
    else delay_round_reg <= delay_reg[DELAY_W-2:0] + 22'd32768;
  end

  wire [ 5:0] lag_bits = delay_round_reg[21:16];
  wire [15:0] frac_bits = {~delay_round_reg[15], delay_round_reg[14:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      lag_reg      <= 8'd0;
      frac_reg     <= {FP_W{1'b0}};
      gain_i_reg   <= {FP_W{1'b0}};
      gain_q_reg   <= {FP_W{1'b0}};
      err_reg      <= {FP_W{1'b0}};
      z_peak_reg   <= {FP_W{1'b0}};
      fail_out_reg <= 1'b0;
    end else if (abort) begin
      fail_out_reg <= 1'b0;
    end else if (state_reg == S_FINISH) begin
      fail_out_reg <= fail_reg;
      if (fail_reg) begin
        lag_reg    <= 8'd0;
        frac_reg   <= {FP_W{1'b0}};
        gain_i_reg <= {FP_W{1'b0}};
        gain_q_reg <= {FP_W{1'b0}};
        err_reg    <= {FP_W{1'b0}};
        z_peak_reg <= {FP_W{1'b0}};
      end else begin
        lag_reg    <= {{2{lag_bits[5]}}, lag_bits};
        frac_reg   <= pack_int({{(PEAK_W - 14) {frac_bits[15]}}, frac_bits}, -10'sd16);
        gain_i_reg <= gain_i_work_reg;
        gain_q_reg <= gain_q_work_reg;
        err_reg    <= err_work_reg;
        z_peak_reg <= peak_fp_reg;
      end
    end else begin
      fail_out_reg <= 1'b0;
    end
  end

  // stream, two samples a beat out one a cycle
  reg               stream_mode_reg;
  reg               str_valid_reg;
  reg               str_last_reg;
  reg [  2*Z_W-1:0] str_z_reg;
  reg [ CPLX_W-1:0] str_u_reg;
  reg               hold_reg;
  reg [  2*Z_W-1:0] hold_z_reg;
  reg [ CPLX_W-1:0] hold_u_reg;
  reg [COUNT_W-1:0] str_count_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      stream_mode_reg <= 1'b0;
      str_valid_reg   <= 1'b0;
      str_last_reg    <= 1'b0;
      hold_reg        <= 1'b0;
      str_count_reg   <= {COUNT_W{1'b0}};
    end else begin
      if (state_reg == S_STREAM_LOAD) stream_mode_reg <= 1'b1;
      else if (state_reg == S_IDLE) stream_mode_reg <= 1'b0;
      str_valid_reg <= 1'b0;
      str_last_reg  <= 1'b0;
      if (stream_mode_reg && fit_valid) begin
        str_valid_reg <= 1'b1;
        hold_reg      <= 1'b1;
      end else if (hold_reg) begin
        str_valid_reg <= 1'b1;
        hold_reg      <= 1'b0;
        str_last_reg  <= (str_count_reg == LAST_SAMPLE_PREV[COUNT_W-1:0]);
      end
      if (str_valid_reg) str_count_reg <= str_last_reg ? {COUNT_W{1'b0}} : str_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      str_z_reg  <= {(2 * Z_W) {1'b0}};
      str_u_reg  <= {CPLX_W{1'b0}};
      hold_z_reg <= {(2 * Z_W) {1'b0}};
      hold_u_reg <= {CPLX_W{1'b0}};
    end else if (stream_mode_reg && fit_valid) begin
      str_z_reg  <= fit_z0;
      str_u_reg  <= fit_u[CPLX_W-1:0];
      hold_z_reg <= fit_z1;
      hold_u_reg <= fit_u[2*CPLX_W-1:CPLX_W];
    end else if (hold_reg) begin
      str_z_reg <= hold_z_reg;
      str_u_reg <= hold_u_reg;
    end
  end

  assign done      = done_reg;
  assign fail      = fail_out_reg;
  assign str_valid = str_valid_reg;
  assign str_last  = str_last_reg;
  assign str_z     = str_z_reg;
  assign str_u     = str_u_reg;
  assign lag       = lag_reg;
  assign frac      = frac_reg;
  assign gain_i    = gain_i_reg;
  assign gain_q    = gain_q_reg;
  assign err       = err_reg;
  assign z_peak    = z_peak_reg;

endmodule
