`include "hdfe_defs.vh"

module hdfe_align_slope (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 abort,
    input  wire                                 clear,
    input  wire        [    4*`HDFE_CPLX_W-1:0] s_u,
    input  wire                                 s_valid,
    input  wire        [       2*`HDFE_Z_W-1:0] s_z0,
    input  wire        [       2*`HDFE_Z_W-1:0] s_z1,
    output wire signed [`HDFE_ALIGN_WIDE_W-1:0] step_sum,
    output wire        [`HDFE_ALIGN_WIDE_W-1:0] step_power
);

  localparam integer SAMPLE_W = `HDFE_SAMPLE_W;
  localparam integer CPLX_W = `HDFE_CPLX_W;
  localparam integer WIDE_W = `HDFE_ALIGN_WIDE_W;
  localparam integer Z_W = `HDFE_Z_W;
  localparam integer LINE = 4;
  localparam integer DIFF_W = 19;
  localparam integer SLOPE_W = SAMPLE_W + 1;
  localparam integer PROD_W = SAMPLE_W + SLOPE_W;
  localparam integer SQUARE_W = 38;
  localparam integer STAGES = 6;
  localparam signed [DIFF_W-1:0] E_MAX = 19'sd32767;
  localparam signed [DIFF_W-1:0] E_MIN = -19'sd32768;

  // u taps n - 1 to n + 2, delayed to meet z
  reg [4*CPLX_W-1:0] u_line_reg[0:LINE-1];
  reg [STAGES-1:0] valid_reg;

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < LINE; stage = stage + 1) u_line_reg[stage] <= {(4 * CPLX_W) {1'b0}};
    end else begin
      u_line_reg[0] <= s_u;
      for (stage = 1; stage < LINE; stage = stage + 1) u_line_reg[stage] <= u_line_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || clear) valid_reg <= {STAGES{1'b0}};
    else valid_reg <= {valid_reg[STAGES-2:0], s_valid};
  end

  // parts in the order lane 0 I, lane 0 Q, lane 1 I, lane 1 Q
  wire signed [  DIFF_W-1:0] e_wide  [0:3];
  wire signed [ SLOPE_W-1:0] d_wide  [0:3];
  reg signed  [SAMPLE_W-1:0] e_reg   [0:3];
  reg signed  [ SLOPE_W-1:0] d_reg   [0:3];
  wire        [SQUARE_W-1:0] d_square[0:3];

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      localparam integer LANE = part / 2;
      localparam integer SIDE = part % 2;
      wire signed [SAMPLE_W-1:0] u_prev = u_line_reg[LINE-1][LANE*CPLX_W+SIDE*SAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] u_mid = u_line_reg[LINE-1][(LANE+1)*CPLX_W+SIDE*SAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] u_next = u_line_reg[LINE-1][(LANE+2)*CPLX_W+SIDE*SAMPLE_W+:SAMPLE_W];
      wire signed [Z_W-1:0] z_part = (LANE == 0) ? s_z0[SIDE*Z_W+:Z_W] : s_z1[SIDE*Z_W+:Z_W];

      assign e_wide[part] = {z_part[Z_W-1], z_part} - {{(DIFF_W - SAMPLE_W) {u_mid[SAMPLE_W-1]}}, u_mid};
      assign d_wide[part] = {u_next[SAMPLE_W-1], u_next} - {u_prev[SAMPLE_W-1], u_prev};

      hdfe_align_square u_square (
          .clk   (clk),
          .rst_n (rst_n),
          .value ({{(DIFF_W - SLOPE_W) {d_reg[part][SLOPE_W-1]}}, d_reg[part]}),
          .square(d_square[part])
      );
    end
  endgenerate

  // e clamped to 16 bits, d = u(n + 1) - u(n - 1), then their products
  reg signed [  PROD_W-1:0] prod_reg       [0:3];
  reg signed [    PROD_W:0] lane_sum_reg   [0:1];
  reg signed [    PROD_W:0] lane_hold_reg  [0:1];
  reg signed [  PROD_W+1:0] pair_sum_reg;
  reg signed [  PROD_W+1:0] pair_hold_reg;
  reg        [  SQUARE_W:0] lane_power_reg [0:1];
  reg        [SQUARE_W+1:0] pair_power_reg;
  reg signed [  WIDE_W-1:0] acc_sum_reg;
  reg        [  WIDE_W-1:0] acc_power_reg;

  integer                   k;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < 4; k = k + 1) begin
        e_reg[k]    <= {SAMPLE_W{1'b0}};
        d_reg[k]    <= {SLOPE_W{1'b0}};
        prod_reg[k] <= {PROD_W{1'b0}};
      end
      for (k = 0; k < 2; k = k + 1) begin
        lane_sum_reg[k]   <= {(PROD_W + 1) {1'b0}};
        lane_hold_reg[k]  <= {(PROD_W + 1) {1'b0}};
        lane_power_reg[k] <= {(SQUARE_W + 1) {1'b0}};
      end
      pair_sum_reg   <= {(PROD_W + 2) {1'b0}};
      pair_hold_reg  <= {(PROD_W + 2) {1'b0}};
      pair_power_reg <= {(SQUARE_W + 2) {1'b0}};
    end else begin
      for (k = 0; k < 4; k = k + 1) begin
        if (e_wide[k] > E_MAX) e_reg[k] <= E_MAX[SAMPLE_W-1:0];
        else if (e_wide[k] < E_MIN) e_reg[k] <= E_MIN[SAMPLE_W-1:0];
        else e_reg[k] <= e_wide[k][SAMPLE_W-1:0];
        d_reg[k]    <= d_wide[k];
        prod_reg[k] <= e_reg[k] * d_reg[k];
      end
      for (k = 0; k < 2; k = k + 1) begin
        lane_sum_reg[k] <= {prod_reg[2*k][PROD_W-1], prod_reg[2*k]} +
            {prod_reg[2*k+1][PROD_W-1], prod_reg[2*k+1]};
        lane_hold_reg[k] <= lane_sum_reg[k];
        lane_power_reg[k] <= d_square[2*k] + d_square[2*k+1];
      end
      pair_sum_reg   <= {lane_hold_reg[0][PROD_W], lane_hold_reg[0]} +
          {lane_hold_reg[1][PROD_W], lane_hold_reg[1]};
      pair_hold_reg <= pair_sum_reg;
      pair_power_reg <= lane_power_reg[0] + lane_power_reg[1];
    end
  end

  // same depth as the error sums, so the error pass drain covers both
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_sum_reg   <= {WIDE_W{1'b0}};
      acc_power_reg <= {WIDE_W{1'b0}};
    end else if (valid_reg[STAGES-1]) begin
      acc_sum_reg   <= acc_sum_reg + {{(WIDE_W - PROD_W - 2) {pair_hold_reg[PROD_W+1]}}, pair_hold_reg};
      acc_power_reg <= acc_power_reg + {{(WIDE_W - SQUARE_W - 2) {1'b0}}, pair_power_reg};
    end
  end

  assign step_sum   = acc_sum_reg;
  assign step_power = acc_power_reg;

endmodule
