`include "hdfe_defs.vh"

module hdfe_align_fit (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 abort,
    input  wire                                 clear,
    input  wire                                 s_valid,
    input  wire        [    2*`HDFE_CPLX_W-1:0] s_y,
    input  wire        [    2*`HDFE_CPLX_W-1:0] s_u,
    input  wire        [    2*`HDFE_CPLX_W-1:0] s_x,
    input  wire signed [`HDFE_ALIGN_MANT_W-1:0] inv_i,
    input  wire signed [`HDFE_ALIGN_MANT_W-1:0] inv_q,
    input  wire        [                   4:0] inv_shift,
    output wire signed [`HDFE_ALIGN_WIDE_W-1:0] gain_sum_i,
    output wire signed [`HDFE_ALIGN_WIDE_W-1:0] gain_sum_q,
    output wire        [`HDFE_ALIGN_WIDE_W-1:0] u_power,
    output wire        [`HDFE_ALIGN_WIDE_W-1:0] err_power,
    output wire        [`HDFE_ALIGN_WIDE_W-1:0] x_power,
    output wire        [`HDFE_ALIGN_PEAK_W-1:0] z_peak,
    output wire                                 m_valid,
    output wire        [       2*`HDFE_Z_W-1:0] m_z0,
    output wire        [       2*`HDFE_Z_W-1:0] m_z1,
    output wire        [    2*`HDFE_CPLX_W-1:0] m_u
);

  localparam integer SAMPLE_W = `HDFE_SAMPLE_W;
  localparam integer CPLX_W = `HDFE_CPLX_W;
  localparam integer WIDE_W = `HDFE_ALIGN_WIDE_W;
  localparam integer Z_W = `HDFE_Z_W;
  localparam integer PEAK_W = `HDFE_ALIGN_PEAK_W;
  localparam integer PROD_W = 2 * SAMPLE_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer DIFF_W = 19;
  localparam integer SQUARE_W = 38;
  localparam integer SQUARE_STAGES = 3;
  localparam signed [SUM_W-1:0] PRE_MAX = 33'sd262142;
  localparam signed [SUM_W-1:0] PRE_MIN = -33'sd262145;
  localparam signed [Z_W-1:0] Z_MAX = 18'sd131071;
  localparam signed [Z_W-1:0] Z_MIN = -18'sd131072;

  function [WIDE_W-1:0] widen;
    input signed [SUM_W:0] value;
    begin
      widen = {{(WIDE_W - SUM_W - 1) {value[SUM_W]}}, value};
    end
  endfunction

  // gain sums: ya conj(u) and |u|^2
  reg                       gain_valid_reg[0:2];
  reg signed [     SUM_W:0] lane_gi_reg   [0:1];
  reg signed [     SUM_W:0] lane_gq_reg   [0:1];
  reg signed [     SUM_W:0] lane_uu_reg   [0:1];
  reg signed [     SUM_W:0] both_gi_reg;
  reg signed [     SUM_W:0] both_gq_reg;
  reg signed [     SUM_W:0] both_uu_reg;
  reg signed [  WIDE_W-1:0] acc_gi_reg;
  reg signed [  WIDE_W-1:0] acc_gq_reg;
  reg        [  WIDE_W-1:0] acc_uu_reg;

  // z
  reg                       z_valid_reg   [0:3];
  reg signed [   SUM_W-1:0] lane_vi_reg   [0:1];
  reg signed [   SUM_W-1:0] lane_vq_reg   [0:1];
  reg signed [   SUM_W-1:0] lane_ti_reg   [0:1];
  reg signed [   SUM_W-1:0] lane_tq_reg   [0:1];
  reg signed [     Z_W-1:0] lane_zi_reg   [0:1];
  reg signed [     Z_W-1:0] lane_zq_reg   [0:1];
  reg        [2*CPLX_W-1:0] u_line_reg    [0:3];
  reg        [2*CPLX_W-1:0] x_line_reg    [0:3];

  integer                   stage;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (stage = 0; stage < 3; stage = stage + 1) gain_valid_reg[stage] <= 1'b0;
      for (stage = 0; stage < 4; stage = stage + 1) z_valid_reg[stage] <= 1'b0;
    end else begin
      gain_valid_reg[0] <= s_valid;
      gain_valid_reg[1] <= gain_valid_reg[0];
      gain_valid_reg[2] <= gain_valid_reg[1];
      z_valid_reg[0]    <= s_valid;
      z_valid_reg[1]    <= z_valid_reg[0];
      z_valid_reg[2]    <= z_valid_reg[1];
      z_valid_reg[3]    <= z_valid_reg[2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < 4; stage = stage + 1) begin
        u_line_reg[stage] <= {(2 * CPLX_W) {1'b0}};
        x_line_reg[stage] <= {(2 * CPLX_W) {1'b0}};
      end
    end else begin
      u_line_reg[0] <= s_u;
      x_line_reg[0] <= s_x;
      for (stage = 1; stage < 4; stage = stage + 1) begin
        u_line_reg[stage] <= u_line_reg[stage-1];
        x_line_reg[stage] <= x_line_reg[stage-1];
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire signed [SAMPLE_W-1:0] y_i = s_y[lane*CPLX_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] y_q = s_y[lane*CPLX_W+SAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] u_i = s_u[lane*CPLX_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] u_q = s_u[lane*CPLX_W+SAMPLE_W+:SAMPLE_W];

      reg signed [PROD_W-1:0] yu_ii_reg;
      reg signed [PROD_W-1:0] yu_qq_reg;
      reg signed [PROD_W-1:0] yu_qi_reg;
      reg signed [PROD_W-1:0] yu_iq_reg;
      reg signed [PROD_W-1:0] uu_i_reg;
      reg signed [PROD_W-1:0] uu_q_reg;
      reg signed [PROD_W-1:0] yh_ii_reg;
      reg signed [PROD_W-1:0] yh_qq_reg;
      reg signed [PROD_W-1:0] yh_iq_reg;
      reg signed [PROD_W-1:0] yh_qi_reg;

      // shift one short of r, then round and saturate, the limits tested
      // before the rounding so the adder stays narrow
      wire signed [Z_W+1:0] low_i = lane_ti_reg[lane][Z_W+1:0];
      wire signed [Z_W+1:0] low_q = lane_tq_reg[lane][Z_W+1:0];
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [Z_W+1:0] round_i = (low_i + 20'sd1) >>> 1;
      wire signed [Z_W+1:0] round_q = (low_q + 20'sd1) >>> 1;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (!rst_n) begin
          yu_ii_reg         <= {PROD_W{1'b0}};
          yu_qq_reg         <= {PROD_W{1'b0}};
          yu_qi_reg         <= {PROD_W{1'b0}};
          yu_iq_reg         <= {PROD_W{1'b0}};
          uu_i_reg          <= {PROD_W{1'b0}};
          uu_q_reg          <= {PROD_W{1'b0}};
          yh_ii_reg         <= {PROD_W{1'b0}};
          yh_qq_reg         <= {PROD_W{1'b0}};
          yh_iq_reg         <= {PROD_W{1'b0}};
          yh_qi_reg         <= {PROD_W{1'b0}};
          lane_gi_reg[lane] <= {(SUM_W + 1) {1'b0}};
          lane_gq_reg[lane] <= {(SUM_W + 1) {1'b0}};
          lane_uu_reg[lane] <= {(SUM_W + 1) {1'b0}};
          lane_vi_reg[lane] <= {SUM_W{1'b0}};
          lane_vq_reg[lane] <= {SUM_W{1'b0}};
          lane_ti_reg[lane] <= {SUM_W{1'b0}};
          lane_tq_reg[lane] <= {SUM_W{1'b0}};
          lane_zi_reg[lane] <= {Z_W{1'b0}};
          lane_zq_reg[lane] <= {Z_W{1'b0}};
        end else begin
          yu_ii_reg <= y_i * u_i;
          yu_qq_reg <= y_q * u_q;
          yu_qi_reg <= y_q * u_i;
          yu_iq_reg <= y_i * u_q;
          uu_i_reg <= u_i * u_i;
          uu_q_reg <= u_q * u_q;
          lane_gi_reg[lane] <= {{2{yu_ii_reg[PROD_W-1]}}, yu_ii_reg} +
              {{2{yu_qq_reg[PROD_W-1]}}, yu_qq_reg};
          lane_gq_reg[lane] <= {{2{yu_qi_reg[PROD_W-1]}}, yu_qi_reg} -
              {{2{yu_iq_reg[PROD_W-1]}}, yu_iq_reg};
          lane_uu_reg[lane] <= {{2{uu_i_reg[PROD_W-1]}}, uu_i_reg} +
              {{2{uu_q_reg[PROD_W-1]}}, uu_q_reg};

          yh_ii_reg <= y_i * inv_i;
          yh_qq_reg <= y_q * inv_q;
          yh_iq_reg <= y_i * inv_q;
          yh_qi_reg <= y_q * inv_i;
          lane_vi_reg[lane] <= yh_ii_reg - yh_qq_reg;
          lane_vq_reg[lane] <= yh_iq_reg + yh_qi_reg;
          lane_ti_reg[lane] <= lane_vi_reg[lane] >>> inv_shift;
          lane_tq_reg[lane] <= lane_vq_reg[lane] >>> inv_shift;
          if (lane_ti_reg[lane] > PRE_MAX) lane_zi_reg[lane] <= Z_MAX;
          else if (lane_ti_reg[lane] < PRE_MIN) lane_zi_reg[lane] <= Z_MIN;
          else lane_zi_reg[lane] <= round_i[Z_W-1:0];
          if (lane_tq_reg[lane] > PRE_MAX) lane_zq_reg[lane] <= Z_MAX;
          else if (lane_tq_reg[lane] < PRE_MIN) lane_zq_reg[lane] <= Z_MIN;
          else lane_zq_reg[lane] <= round_q[Z_W-1:0];
        end
      end
    end
  endgenerate

  // gain accumulation
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      both_gi_reg <= {(SUM_W + 1) {1'b0}};
      both_gq_reg <= {(SUM_W + 1) {1'b0}};
      both_uu_reg <= {(SUM_W + 1) {1'b0}};
      acc_gi_reg  <= {WIDE_W{1'b0}};
      acc_gq_reg  <= {WIDE_W{1'b0}};
      acc_uu_reg  <= {WIDE_W{1'b0}};
    end else begin
      both_gi_reg <= lane_gi_reg[0] + lane_gi_reg[1];
      both_gq_reg <= lane_gq_reg[0] + lane_gq_reg[1];
      both_uu_reg <= lane_uu_reg[0] + lane_uu_reg[1];
      if (gain_valid_reg[2]) begin
        acc_gi_reg <= acc_gi_reg + widen(both_gi_reg);
        acc_gq_reg <= acc_gq_reg + widen(both_gq_reg);
        acc_uu_reg <= acc_uu_reg + widen(both_uu_reg);
      end
    end
  end

  // error sums: |z - x|^2, |x|^2 and the largest |z|^2
  reg                            diff_valid_reg;
  reg signed [       DIFF_W-1:0] diff_reg         [0:3];
  reg signed [       DIFF_W-1:0] zs_reg           [0:3];
  reg signed [       DIFF_W-1:0] xs_reg           [0:3];
  reg        [SQUARE_STAGES-1:0] square_valid_reg;

  wire       [     SQUARE_W-1:0] diff_square      [0:3];
  // z has 18 bits, so its squares stay below 2^35
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [     SQUARE_W-1:0] z_square         [0:3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [     SQUARE_W-1:0] x_square         [0:3];

  integer                        part;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      diff_valid_reg   <= 1'b0;
      square_valid_reg <= {SQUARE_STAGES{1'b0}};
    end else begin
      diff_valid_reg   <= z_valid_reg[3];
      square_valid_reg <= {square_valid_reg[SQUARE_STAGES-2:0], diff_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (part = 0; part < 4; part = part + 1) begin
        diff_reg[part] <= {DIFF_W{1'b0}};
        zs_reg[part]   <= {DIFF_W{1'b0}};
        xs_reg[part]   <= {DIFF_W{1'b0}};
      end
    end else begin
      for (part = 0; part < 4; part = part + 1) begin
        zs_reg[part] <= (part % 2 == 0) ? {lane_zi_reg[part/2][Z_W-1], lane_zi_reg[part/2]} :
            {lane_zq_reg[part/2][Z_W-1], lane_zq_reg[part/2]};
        xs_reg[part] <= {
          {(DIFF_W - SAMPLE_W) {x_line_reg[3][part*SAMPLE_W+SAMPLE_W-1]}},
          x_line_reg[3][part*SAMPLE_W+:SAMPLE_W]
        };
        diff_reg[part] <= ((part % 2 == 0) ? {lane_zi_reg[part/2][Z_W-1], lane_zi_reg[part/2]} :
            {lane_zq_reg[part/2][Z_W-1], lane_zq_reg[part/2]}) -
            {{(DIFF_W - SAMPLE_W) {x_line_reg[3][part*SAMPLE_W+SAMPLE_W-1]}},
             x_line_reg[3][part*SAMPLE_W+:SAMPLE_W]};
      end
    end
  end

  genvar sq;
  generate
    for (sq = 0; sq < 4; sq = sq + 1) begin : g_square
      hdfe_align_square u_diff (
          .clk   (clk),
          .rst_n (rst_n),
          .value (diff_reg[sq]),
          .square(diff_square[sq])
      );
      hdfe_align_square u_z (
          .clk   (clk),
          .rst_n (rst_n),
          .value (zs_reg[sq]),
          .square(z_square[sq])
      );
      hdfe_align_square u_x (
          .clk   (clk),
          .rst_n (rst_n),
          .value (xs_reg[sq]),
          .square(x_square[sq])
      );
    end
  endgenerate

  reg                lane_valid_reg;
  reg [  SQUARE_W:0] lane_err_reg   [0:1];
  reg [  PEAK_W-1:0] lane_z_reg     [0:1];
  reg [  SQUARE_W:0] lane_x_reg     [0:1];
  reg                pair_valid_reg;
  reg [SQUARE_W+1:0] pair_err_reg;
  reg [  PEAK_W-1:0] pair_z_reg;
  reg [SQUARE_W+1:0] pair_x_reg;
  reg [  WIDE_W-1:0] acc_err_reg;
  reg [  WIDE_W-1:0] acc_x_reg;
  reg [  PEAK_W-1:0] acc_peak_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      lane_valid_reg <= 1'b0;
      pair_valid_reg <= 1'b0;
      for (part = 0; part < 2; part = part + 1) begin
        lane_err_reg[part] <= {(SQUARE_W + 1) {1'b0}};
        lane_z_reg[part]   <= {PEAK_W{1'b0}};
        lane_x_reg[part]   <= {(SQUARE_W + 1) {1'b0}};
      end
      pair_err_reg <= {(SQUARE_W + 2) {1'b0}};
      pair_z_reg   <= {PEAK_W{1'b0}};
      pair_x_reg   <= {(SQUARE_W + 2) {1'b0}};
      acc_err_reg  <= {WIDE_W{1'b0}};
      acc_x_reg    <= {WIDE_W{1'b0}};
      acc_peak_reg <= {PEAK_W{1'b0}};
    end else begin
      lane_valid_reg <= square_valid_reg[SQUARE_STAGES-1];
      pair_valid_reg <= lane_valid_reg;
      for (part = 0; part < 2; part = part + 1) begin
        lane_err_reg[part] <= diff_square[2*part] + diff_square[2*part+1];
        lane_z_reg[part]   <= z_square[2*part][PEAK_W-1:0] + z_square[2*part+1][PEAK_W-1:0];
        lane_x_reg[part]   <= x_square[2*part] + x_square[2*part+1];
      end
      pair_err_reg <= lane_err_reg[0] + lane_err_reg[1];
      pair_x_reg   <= lane_x_reg[0] + lane_x_reg[1];
      pair_z_reg   <= (lane_z_reg[0] > lane_z_reg[1]) ? lane_z_reg[0] : lane_z_reg[1];
      if (pair_valid_reg) begin
        acc_err_reg <= acc_err_reg + {{(WIDE_W - SQUARE_W - 2) {1'b0}}, pair_err_reg};
        acc_x_reg   <= acc_x_reg + {{(WIDE_W - SQUARE_W - 2) {1'b0}}, pair_x_reg};
        if (pair_z_reg > acc_peak_reg) acc_peak_reg <= pair_z_reg;
      end
    end
  end

  assign gain_sum_i = acc_gi_reg;
  assign gain_sum_q = acc_gq_reg;
  assign u_power    = acc_uu_reg;
  assign err_power  = acc_err_reg;
  assign x_power    = acc_x_reg;
  assign z_peak     = acc_peak_reg;
  assign m_valid    = z_valid_reg[3];
  assign m_z0       = {lane_zq_reg[0], lane_zi_reg[0]};
  assign m_z1       = {lane_zq_reg[1], lane_zi_reg[1]};
  assign m_u        = u_line_reg[3];

endmodule
