`include "hdfe_defs.vh"

module hdfe_polar_clip (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   hw_rst_n,
    input  wire                   adv,
    // only the CLIP_CEIL word is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`HDFE_GRP_W-1:0] act_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`HDFE_DAC_W-1:0] s_data,
    input  wire [ `HDFE_SB_W-1:0] s_sb,
    output wire [`HDFE_DAC_W-1:0] m_data,
    output wire [ `HDFE_SB_W-1:0] m_sb,
    output wire [           31:0] clip_count
);

  localparam integer SAMPLE_W = `HDFE_SAMPLE_W;
  localparam integer CEIL_W = 16;
  localparam integer POWER_W = 32;
  localparam integer ROOT_IN_W = 17;
  localparam integer BASE_W = 16;
  localparam integer SLOPE_W = 13;
  localparam integer FRAC_W = 8;
  localparam integer DROP_W = SLOPE_W + FRAC_W;
  localparam integer DROP_SHIFT = 12;
  localparam integer SHIFT_W = 4;
  localparam integer SCALE_W = 16;
  localparam integer PRODUCT_W = 32;
  localparam integer PIPE = 11;
  localparam [31:0] CEIL_WORD = `HDFE_DEF_CLIP_CEIL;
  localparam [CEIL_W-1:0] CEIL_RESET = CEIL_WORD[CEIL_W-1:0];

  // count of all-zero bit pairs at the top of a word, at most 15
  function [SHIFT_W-1:0] zero_pairs;
    input [POWER_W-1:0] value;
    integer pair;
    reg found;
    begin
      zero_pairs = 4'd15;
      found = 1'b0;
      for (pair = 15; pair >= 0; pair = pair - 1) begin
        if (!found && (value[2*pair+:2] != 2'b00)) begin
          zero_pairs = 4'd15 - pair[SHIFT_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // working ceiling
  reg [CEIL_W-1:0] ceil_reg;
  wire [CEIL_W-1:0] ceil_next = s_sb[`HDFE_SB_TOK]
      ? act_grp[`HDFE_GRP_CLIP_CEIL*32+:CEIL_W] : ceil_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ceil_reg <= CEIL_RESET;
    end else if (adv) begin
      ceil_reg <= ceil_next;
    end
  end

  // samples and sideband beside the scale pipeline
  reg [`HDFE_DAC_W-1:0] data_reg[1:PIPE-1];
  reg [ `HDFE_SB_W-1:0] sb_reg  [  1:PIPE];

  always @(posedge clk) begin : sample_line
    integer step;
    if (!rst_n) begin
      for (step = 1; step < PIPE; step = step + 1) data_reg[step] <= {`HDFE_DAC_W{1'b0}};
      for (step = 1; step <= PIPE; step = step + 1) sb_reg[step] <= {`HDFE_SB_W{1'b0}};
    end else if (adv) begin
      data_reg[1] <= s_data;
      sb_reg[1]   <= s_sb;
      for (step = 2; step < PIPE; step = step + 1) data_reg[step] <= data_reg[step-1];
      for (step = 2; step <= PIPE; step = step + 1) sb_reg[step] <= sb_reg[step-1];
    end
  end

  // ceiling square and reduced ceiling, shared by both lanes
  reg [CEIL_W-1:0] ceil_1_reg;
  reg [POWER_W-1:0] ceil_sq_1_reg;
  reg [POWER_W-1:0] ceil_sq_2_reg;
  reg [CEIL_W-1:0] ceil_2_reg;
  reg [CEIL_W-1:0] reduced_reg[3:7];

  wire [CEIL_W-1:0] reduced_next = (ceil_2_reg == {CEIL_W{1'b0}}) ? {CEIL_W{1'b0}}
      : ceil_2_reg - 1'b1;

  always @(posedge clk) begin : ceiling_line
    integer step;
    if (!rst_n) begin
      ceil_1_reg    <= {CEIL_W{1'b0}};
      ceil_sq_1_reg <= {POWER_W{1'b0}};
      ceil_2_reg    <= {CEIL_W{1'b0}};
      ceil_sq_2_reg <= {POWER_W{1'b0}};
      for (step = 3; step <= 7; step = step + 1) reduced_reg[step] <= {CEIL_W{1'b0}};
    end else if (adv) begin
      ceil_1_reg    <= ceil_next;
      ceil_sq_1_reg <= ceil_next * ceil_next;
      ceil_2_reg    <= ceil_1_reg;
      ceil_sq_2_reg <= ceil_sq_1_reg;
      reduced_reg[3] <= reduced_next;
      for (step = 4; step <= 7; step = step + 1) reduced_reg[step] <= reduced_reg[step-1];
    end
  end

  wire [2*SAMPLE_W-1:0] lane_out [0:1];
  wire                  lane_clip[0:1];

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      localparam integer BASE = lane * 2 * SAMPLE_W;

      wire signed [SAMPLE_W-1:0] in_i = s_data[BASE+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] in_q = s_data[BASE+SAMPLE_W+:SAMPLE_W];

      reg [POWER_W-1:0] square_i_reg;
      reg [POWER_W-1:0] square_q_reg;
      reg [POWER_W-1:0] power_reg;
      reg [POWER_W-1:0] power_3_reg;
      reg [SHIFT_W-1:0] shift_reg[3:8];
      reg clip_reg[3:10];
      reg [ROOT_IN_W-1:0] norm_reg;
      reg [BASE_W-1:0] base_reg[5:6];
      reg [SLOPE_W-1:0] slope_reg;
      reg [FRAC_W-1:0] frac_reg;
      reg [DROP_W-1:0] drop_reg;
      reg [BASE_W-1:0] root_reg;
      reg [POWER_W-1:0] reach_reg;
      reg [SCALE_W-1:0] scale_reg;
      reg [PRODUCT_W-1:0] prod_i_reg;
      reg [PRODUCT_W-1:0] prod_q_reg;
      reg [2*SAMPLE_W-1:0] out_reg;

      // squared magnitude
      wire [POWER_W-1:0] square_i_next = in_i * in_i;
      wire [POWER_W-1:0] square_q_next = in_q * in_q;
      wire [POWER_W-1:0] power_next = square_i_reg + square_q_reg;

      // decision and even normalization
      wire clip_next = (power_reg > ceil_sq_2_reg);
      wire [SHIFT_W-1:0] shift_next = zero_pairs(power_reg);

      wire [POWER_W-1:0] normal = power_3_reg << {shift_reg[3], 1'b0};
      wire [ROOT_IN_W-1:0] norm_next = {1'b0, normal[POWER_W-1-:16]}
          + {{(ROOT_IN_W - 1) {1'b0}}, |normal[15:0]};

      // reciprocal square root by tangent segments
      wire [BASE_W-1:0] base_next;
      wire [SLOPE_W-1:0] slope_next;

      hdfe_clip_rsqrt u_rsqrt (
          .segment(norm_reg[ROOT_IN_W-1:FRAC_W]),
          .base   (base_next),
          .slope  (slope_next)
      );

      wire [DROP_W-1:0] drop_next = slope_reg * frac_reg;
      wire [DROP_W-DROP_SHIFT:0] drop_up = {1'b0, drop_reg[DROP_W-1:DROP_SHIFT]}
          + {{(DROP_W - DROP_SHIFT) {1'b0}}, |drop_reg[DROP_SHIFT-1:0]};
      wire [BASE_W-1:0] root_next = base_reg[6] - {{(BASE_W + DROP_SHIFT - DROP_W - 1) {1'b0}}, drop_up};

      // scale, rounded down by the shift
      wire [POWER_W-1:0] reach_next = reduced_reg[7] * root_reg;
      // the upper half is zero whenever the sample is clipped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [POWER_W-1:0] reach_shifted = reach_reg >> (4'd15 - shift_reg[8]);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SCALE_W-1:0] scale_next = reach_shifted[SCALE_W-1:0];

      // scaled sample, rounded half up
      wire signed [SAMPLE_W-1:0] hold_i = data_reg[9][BASE+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] hold_q = data_reg[9][BASE+SAMPLE_W+:SAMPLE_W];
      wire signed [SCALE_W:0] scale_signed = {1'b0, scale_reg};
      wire signed [PRODUCT_W-1:0] prod_i_next = scale_signed * hold_i;
      wire signed [PRODUCT_W-1:0] prod_q_next = scale_signed * hold_q;

      wire [SAMPLE_W-1:0] round_i = prod_i_reg[PRODUCT_W-1-:SAMPLE_W]
          + {{(SAMPLE_W - 1) {1'b0}}, prod_i_reg[SAMPLE_W-1]};
      wire [SAMPLE_W-1:0] round_q = prod_q_reg[PRODUCT_W-1-:SAMPLE_W]
          + {{(SAMPLE_W - 1) {1'b0}}, prod_q_reg[SAMPLE_W-1]};
      wire [2*SAMPLE_W-1:0] out_next = clip_reg[10] ? {round_q, round_i}
          : data_reg[10][BASE+:2*SAMPLE_W];

      always @(posedge clk) begin : lane_pipe
        integer step;
        if (!rst_n) begin
          square_i_reg <= {POWER_W{1'b0}};
          square_q_reg <= {POWER_W{1'b0}};
          power_reg    <= {POWER_W{1'b0}};
          power_3_reg  <= {POWER_W{1'b0}};
          for (step = 3; step <= 8; step = step + 1) shift_reg[step] <= {SHIFT_W{1'b0}};
          for (step = 3; step <= 10; step = step + 1) clip_reg[step] <= 1'b0;
          norm_reg    <= {ROOT_IN_W{1'b0}};
          base_reg[5] <= {BASE_W{1'b0}};
          base_reg[6] <= {BASE_W{1'b0}};
          slope_reg   <= {SLOPE_W{1'b0}};
          frac_reg    <= {FRAC_W{1'b0}};
          drop_reg    <= {DROP_W{1'b0}};
          root_reg    <= {BASE_W{1'b0}};
          reach_reg   <= {POWER_W{1'b0}};
          scale_reg   <= {SCALE_W{1'b0}};
          prod_i_reg  <= {PRODUCT_W{1'b0}};
          prod_q_reg  <= {PRODUCT_W{1'b0}};
          out_reg     <= {2 * SAMPLE_W{1'b0}};
        end else if (adv) begin
          square_i_reg <= square_i_next;
          square_q_reg <= square_q_next;
          power_reg    <= power_next;
          power_3_reg  <= power_reg;
          shift_reg[3] <= shift_next;
          clip_reg[3]  <= clip_next;
          for (step = 4; step <= 8; step = step + 1) shift_reg[step] <= shift_reg[step-1];
          for (step = 4; step <= 10; step = step + 1) clip_reg[step] <= clip_reg[step-1];
          norm_reg    <= norm_next;
          base_reg[5] <= base_next;
          base_reg[6] <= base_reg[5];
          slope_reg   <= slope_next;
          frac_reg    <= norm_reg[FRAC_W-1:0];
          drop_reg    <= drop_next;
          root_reg    <= root_next;
          reach_reg   <= reach_next;
          scale_reg   <= scale_next;
          prod_i_reg  <= prod_i_next;
          prod_q_reg  <= prod_q_next;
          out_reg     <= out_next;
        end
      end

      assign lane_out[lane]  = out_reg;
      assign lane_clip[lane] = clip_reg[10];
    end
  endgenerate

  // samples scaled, saturating, cleared by the hardware reset only
  reg  [31:0] count_reg;
  wire [ 1:0] count_step = {1'b0, lane_clip[0] & adv} + {1'b0, lane_clip[1] & adv};
  wire [32:0] count_sum = {1'b0, count_reg} + {31'd0, count_step};
  wire [31:0] count_next = count_sum[32] ? 32'hffff_ffff : count_sum[31:0];

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      count_reg <= 32'd0;
    end else if (rst_n) begin
      count_reg <= count_next;
    end
  end

  assign m_data     = {lane_out[1], lane_out[0]};
  assign m_sb       = sb_reg[PIPE];
  assign clip_count = count_reg;

endmodule
