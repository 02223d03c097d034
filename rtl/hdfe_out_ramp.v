`include "hdfe_defs.vh"

module hdfe_out_ramp (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   adv,
    input  wire                   act_mute,
    input  wire [           32:0] act_step,
    input  wire                   shut_set,
    input  wire                   fault,
    input  wire [`HDFE_DAC_W-1:0] s_data,
    input  wire [ `HDFE_SB_W-1:0] s_sb,
    output wire [`HDFE_DAC_W-1:0] m_data,
    output wire [ `HDFE_SB_W-1:0] m_sb,
    output wire                   out_quiet
);

  localparam integer SAMPLE_W = `HDFE_SAMPLE_W;
  localparam integer GAIN_W = 33;
  localparam integer WIDE_W = GAIN_W + 2;
  localparam integer LEVEL_W = 16;
  localparam integer PRODUCT_W = 2 * SAMPLE_W;
  localparam [GAIN_W-1:0] UNITY = {1'b1, {(GAIN_W - 1) {1'b0}}};
  localparam [GAIN_W-1:0] STEP_RESET = 33'h0_0400_0000;
  localparam [GAIN_W-1:0] SHUT_STEP = `HDFE_OVP_SHUT_STEP;

  // working mute and step, a forced token never clears the mute
  reg mute_reg;
  reg [GAIN_W-1:0] step_reg;
  reg shut_reg;

  wire token = s_sb[`HDFE_SB_TOK];
  wire forced = s_sb[`HDFE_SB_FORCE];
  wire mute_next = shut_reg | (token ? (act_mute | (forced & mute_reg)) : mute_reg);
  wire [GAIN_W-1:0] step_next = token ? act_step : step_reg;
  wire [GAIN_W-1:0] step_use = shut_reg ? SHUT_STEP : step_next;

  // gains of the earlier and later sample
  reg [GAIN_W-1:0] gain_early_reg;
  reg [GAIN_W-1:0] gain_late_reg;

  wire [WIDE_W-1:0] gain_wide = {2'b00, gain_late_reg};
  wire [WIDE_W-1:0] step_wide = {2'b00, step_use};
  wire [WIDE_W-1:0] down_one = gain_wide - step_wide;
  wire [WIDE_W-1:0] down_two = gain_wide - {step_wide[WIDE_W-2:0], 1'b0};
  wire [WIDE_W-1:0] up_one = gain_wide + step_wide;
  wire [WIDE_W-1:0] up_two = gain_wide + {step_wide[WIDE_W-2:0], 1'b0};

  wire [GAIN_W-1:0] early_down = down_one[WIDE_W-1] ? {GAIN_W{1'b0}} : down_one[GAIN_W-1:0];
  wire [GAIN_W-1:0] late_down = down_two[WIDE_W-1] ? {GAIN_W{1'b0}} : down_two[GAIN_W-1:0];
  wire [GAIN_W-1:0] early_up = (up_one[WIDE_W-1:GAIN_W-1] != 3'b000) ? UNITY : up_one[GAIN_W-1:0];
  wire [GAIN_W-1:0] late_up = (up_two[WIDE_W-1:GAIN_W-1] != 3'b000) ? UNITY : up_two[GAIN_W-1:0];

  wire [GAIN_W-1:0] gain_early_next = mute_next ? early_down : early_up;
  wire [GAIN_W-1:0] gain_late_next = mute_next ? late_down : late_up;

  reg quiet_reg;
  wire quiet_next = mute_next | (gain_late_next != UNITY);

  // The shut state is set by the fire itself, so a fault cleared at once
  // still takes the gain down to zero.
  always @(posedge clk) begin
    if (!rst_n) shut_reg <= 1'b0;
    else if (shut_set | fault) shut_reg <= 1'b1;
    else if (adv & (gain_late_reg == {GAIN_W{1'b0}})) shut_reg <= 1'b0;
  end

  // gain levels with 15 fraction bits, rounded half up
  reg [LEVEL_W-1:0] level_reg[0:1];

  wire [LEVEL_W-1:0] level_early_next = gain_early_reg[GAIN_W-1-:LEVEL_W]
      + {{(LEVEL_W - 1) {1'b0}}, gain_early_reg[GAIN_W-1-LEVEL_W]};
  wire [LEVEL_W-1:0] level_late_next = gain_late_reg[GAIN_W-1-:LEVEL_W]
      + {{(LEVEL_W - 1) {1'b0}}, gain_late_reg[GAIN_W-1-LEVEL_W]};

  // samples and sideband beside the gain
  reg [`HDFE_DAC_W-1:0] data_reg[1:2];
  reg [`HDFE_SB_W-1:0] sb_reg[1:4];

  always @(posedge clk) begin : ramp_state
    integer step;
    if (!rst_n) begin
      mute_reg       <= 1'b1;
      step_reg       <= STEP_RESET;
      gain_early_reg <= {GAIN_W{1'b0}};
      gain_late_reg  <= {GAIN_W{1'b0}};
      quiet_reg      <= 1'b1;
      level_reg[0]   <= {LEVEL_W{1'b0}};
      level_reg[1]   <= {LEVEL_W{1'b0}};
      data_reg[1]    <= {`HDFE_DAC_W{1'b0}};
      data_reg[2]    <= {`HDFE_DAC_W{1'b0}};
      for (step = 1; step <= 4; step = step + 1) sb_reg[step] <= {`HDFE_SB_W{1'b0}};
    end else if (adv) begin
      mute_reg       <= mute_next;
      step_reg       <= step_next;
      gain_early_reg <= gain_early_next;
      gain_late_reg  <= gain_late_next;
      quiet_reg      <= quiet_next;
      level_reg[0]   <= level_early_next;
      level_reg[1]   <= level_late_next;
      data_reg[1]    <= s_data;
      sb_reg[1]      <= s_sb;
      data_reg[2]    <= data_reg[1];
      for (step = 2; step <= 4; step = step + 1) sb_reg[step] <= sb_reg[step-1];
    end
  end

  wire [2*SAMPLE_W-1:0] lane_out[0:1];

  genvar lane;
  genvar part;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam integer BASE = (2 * lane + part) * SAMPLE_W;

        reg signed [PRODUCT_W-1:0] prod_reg;
        reg [SAMPLE_W-1:0] out_reg;

        // level is at most 2^15, so the product and the rounded result fit
        wire signed [SAMPLE_W-1:0] sample = data_reg[2][BASE+:SAMPLE_W];
        wire signed [LEVEL_W:0] level = {1'b0, level_reg[lane]};
        wire signed [PRODUCT_W-1:0] prod_next = sample * level;
        wire [SAMPLE_W-1:0] out_next = prod_reg[PRODUCT_W-2-:SAMPLE_W]
            + {{(SAMPLE_W - 1) {1'b0}}, prod_reg[PRODUCT_W-2-SAMPLE_W]};

        always @(posedge clk) begin
          if (!rst_n) begin
            prod_reg <= {PRODUCT_W{1'b0}};
            out_reg  <= {SAMPLE_W{1'b0}};
          end else if (adv) begin
            prod_reg <= prod_next;
            out_reg  <= out_next;
          end
        end

        assign lane_out[lane][part*SAMPLE_W+:SAMPLE_W] = out_reg;
      end
    end
  endgenerate

  assign m_data    = {lane_out[1], lane_out[0]};
  assign m_sb      = sb_reg[4];
  assign out_quiet = quiet_reg | fault;

endmodule
