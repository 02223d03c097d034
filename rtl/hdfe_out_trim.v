`include "hdfe_defs.vh"

module hdfe_out_trim (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   adv,
    input  wire [           31:0] act_trim,
    input  wire [`HDFE_DAC_W-1:0] s_data,
    input  wire [ `HDFE_SB_W-1:0] s_sb,
    output wire [`HDFE_DAC_W-1:0] m_data,
    output wire [ `HDFE_SB_W-1:0] m_sb
);

  localparam integer SAMPLE_W = `HDFE_SAMPLE_W;
  localparam integer PRODUCT_W = 2 * SAMPLE_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer FRAC = 14;
  localparam integer HIGH_W = SUM_W - FRAC + 1;
  localparam [31:0] TRIM_RESET = `HDFE_DEF_TRIM;
  localparam [SAMPLE_W-1:0] SAT_POS = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam [SAMPLE_W-1:0] SAT_NEG = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // working trim
  reg [31:0] trim_reg;
  wire [31:0] trim_next = s_sb[`HDFE_SB_TOK] ? act_trim : trim_reg;

  wire signed [SAMPLE_W-1:0] gain_re = trim_next[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] gain_im = trim_next[2*SAMPLE_W-1:SAMPLE_W];

  reg [`HDFE_SB_W-1:0] sb_reg[1:3];

  always @(posedge clk) begin : working_trim
    integer step;
    if (!rst_n) begin
      trim_reg <= TRIM_RESET;
      for (step = 1; step <= 3; step = step + 1) sb_reg[step] <= {`HDFE_SB_W{1'b0}};
    end else if (adv) begin
      trim_reg  <= trim_next;
      sb_reg[1] <= s_sb;
      for (step = 2; step <= 3; step = step + 1) sb_reg[step] <= sb_reg[step-1];
    end
  end

  wire [2*SAMPLE_W-1:0] lane_out[0:1];

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      localparam integer BASE = lane * 2 * SAMPLE_W;

      wire signed [SAMPLE_W-1:0] in_i = s_data[BASE+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] in_q = s_data[BASE+SAMPLE_W+:SAMPLE_W];

      reg signed [PRODUCT_W-1:0] ii_reg;
      reg signed [PRODUCT_W-1:0] qq_reg;
      reg signed [PRODUCT_W-1:0] iq_reg;
      reg signed [PRODUCT_W-1:0] qi_reg;
      reg signed [SUM_W-1:0] re_reg;
      reg signed [SUM_W-1:0] im_reg;
      reg [2*SAMPLE_W-1:0] out_reg;

      // complex product
      wire signed [PRODUCT_W-1:0] ii_next = in_i * gain_re;
      wire signed [PRODUCT_W-1:0] qq_next = in_q * gain_im;
      wire signed [PRODUCT_W-1:0] iq_next = in_i * gain_im;
      wire signed [PRODUCT_W-1:0] qi_next = in_q * gain_re;

      wire signed [SUM_W-1:0] re_next = {ii_reg[PRODUCT_W-1], ii_reg} - {qq_reg[PRODUCT_W-1], qq_reg};
      wire signed [SUM_W-1:0] im_next = {iq_reg[PRODUCT_W-1], iq_reg} + {qi_reg[PRODUCT_W-1], qi_reg};

      // round half up and saturate
      wire signed [HIGH_W-1:0] re_round = {re_reg[SUM_W-1], re_reg[SUM_W-1:FRAC]}
          + {{(HIGH_W - 1) {1'b0}}, re_reg[FRAC-1]};
      wire signed [HIGH_W-1:0] im_round = {im_reg[SUM_W-1], im_reg[SUM_W-1:FRAC]}
          + {{(HIGH_W - 1) {1'b0}}, im_reg[FRAC-1]};

      wire re_high = (re_round > $signed({{(HIGH_W - SAMPLE_W) {1'b0}}, SAT_POS}));
      wire re_low = (re_round < $signed({{(HIGH_W - SAMPLE_W) {1'b1}}, SAT_NEG}));
      wire im_high = (im_round > $signed({{(HIGH_W - SAMPLE_W) {1'b0}}, SAT_POS}));
      wire im_low = (im_round < $signed({{(HIGH_W - SAMPLE_W) {1'b1}}, SAT_NEG}));

      wire [SAMPLE_W-1:0] re_sat = re_high ? SAT_POS : (re_low ? SAT_NEG : re_round[SAMPLE_W-1:0]);
      wire [SAMPLE_W-1:0] im_sat = im_high ? SAT_POS : (im_low ? SAT_NEG : im_round[SAMPLE_W-1:0]);

      always @(posedge clk) begin
        if (!rst_n) begin
          ii_reg  <= {PRODUCT_W{1'b0}};
          qq_reg  <= {PRODUCT_W{1'b0}};
          iq_reg  <= {PRODUCT_W{1'b0}};
          qi_reg  <= {PRODUCT_W{1'b0}};
          re_reg  <= {SUM_W{1'b0}};
          im_reg  <= {SUM_W{1'b0}};
          out_reg <= {2 * SAMPLE_W{1'b0}};
        end else if (adv) begin
          ii_reg  <= ii_next;
          qq_reg  <= qq_next;
          iq_reg  <= iq_next;
          qi_reg  <= qi_next;
          re_reg  <= re_next;
          im_reg  <= im_next;
          out_reg <= {im_sat, re_sat};
        end
      end

      assign lane_out[lane] = out_reg;
    end
  endgenerate

  assign m_data = {lane_out[1], lane_out[0]};
  assign m_sb   = sb_reg[3];

endmodule
