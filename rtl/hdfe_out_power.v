`include "hdfe_defs.vh"

module hdfe_out_power (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     adv,
    input  wire [  `HDFE_DAC_W-1:0] s_data,
    output wire [`HDFE_POWER_W-1:0] power_early,
    output wire [`HDFE_POWER_W-1:0] power_late,
    output wire [  `HDFE_POWER_W:0] pair_sum,
    output wire [`HDFE_POWER_W-1:0] sum_early,
    output wire [`HDFE_POWER_W-1:0] sum_late
);

  localparam integer SAMPLE_W = `HDFE_SAMPLE_W;
  localparam integer SQUARE_W = 2 * SAMPLE_W - 1;
  localparam integer POWER_W = `HDFE_POWER_W;

  wire [POWER_W-1:0] lane_power[0:1];

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      localparam integer BASE = lane * 2 * SAMPLE_W;

      wire signed [SAMPLE_W-1:0] in_i = s_data[BASE+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] in_q = s_data[BASE+SAMPLE_W+:SAMPLE_W];

      // squares are at most 2^30, so the sign bit is dropped
      wire signed [2*SAMPLE_W-1:0] square_i = in_i * in_i;
      wire signed [2*SAMPLE_W-1:0] square_q = in_q * in_q;

      reg [SQUARE_W-1:0] square_i_reg;
      reg [SQUARE_W-1:0] square_q_reg;
      reg [POWER_W-1:0] power_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          square_i_reg <= {SQUARE_W{1'b0}};
          square_q_reg <= {SQUARE_W{1'b0}};
          power_reg    <= {POWER_W{1'b0}};
        end else if (adv) begin
          square_i_reg <= square_i[SQUARE_W-1:0];
          square_q_reg <= square_q[SQUARE_W-1:0];
          power_reg    <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
        end
      end

      assign lane_power[lane] = power_reg;

      wire unused_sign = &{1'b0, square_i[2*SAMPLE_W-1], square_q[2*SAMPLE_W-1]};
    end
  endgenerate

  // pair sum, with both powers kept beside it
  reg [  POWER_W:0] pair_sum_reg;
  reg [POWER_W-1:0] sum_early_reg;
  reg [POWER_W-1:0] sum_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_sum_reg  <= {(POWER_W + 1) {1'b0}};
      sum_early_reg <= {POWER_W{1'b0}};
      sum_late_reg  <= {POWER_W{1'b0}};
    end else if (adv) begin
      pair_sum_reg  <= {1'b0, lane_power[0]} + {1'b0, lane_power[1]};
      sum_early_reg <= lane_power[0];
      sum_late_reg  <= lane_power[1];
    end
  end

  assign power_early = lane_power[0];
  assign power_late  = lane_power[1];
  assign pair_sum    = pair_sum_reg;
  assign sum_early   = sum_early_reg;
  assign sum_late    = sum_late_reg;

endmodule
