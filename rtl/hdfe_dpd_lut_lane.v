`include "hdfe_defs.vh"

module hdfe_dpd_lut_lane #(
    parameter integer ADDR_W = 7,
    parameter integer WORD_W = 64,
    parameter integer SUM_W  = 33
) (
    input  wire                        clk,
    input  wire                        adv,
    input  wire [          ADDR_W-1:0] rd_addr,
    input  wire [`HDFE_LUT_FRAC_W-1:0] s_frac,
    input  wire [    `HDFE_CPLX_W-1:0] s_sig,
    input  wire                        wr_en,
    input  wire [          ADDR_W-1:0] wr_addr,
    input  wire [          WORD_W-1:0] wr_data,
    output wire [           SUM_W-1:0] m_real,
    output wire [           SUM_W-1:0] m_imag
);

  localparam integer SW = `HDFE_SAMPLE_W;
  localparam integer FW = `HDFE_LUT_FRAC_W;
  localparam integer DIFF_W = SW + 1;
  localparam integer STEP_W = DIFF_W + FW + 1;
  localparam integer PRODUCT_W = 2 * SW;

  wire [WORD_W-1:0] word;

  hdfe_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (1 << ADDR_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (adv),
      .rd_addr(rd_addr),
      .rd_data(word),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // entry pair from the read
  wire signed [SW-1:0] low_i = word[0+:SW];
  wire signed [SW-1:0] low_q = word[SW+:SW];
  wire signed [SW-1:0] high_i = word[2*SW+:SW];
  wire signed [SW-1:0] high_q = word[3*SW+:SW];

  reg [FW-1:0] frac_1_reg;
  reg [FW-1:0] frac_2_reg;
  reg [`HDFE_CPLX_W-1:0] sig_1_reg;
  reg [`HDFE_CPLX_W-1:0] sig_2_reg;
  reg [`HDFE_CPLX_W-1:0] sig_3_reg;
  reg [`HDFE_CPLX_W-1:0] sig_4_reg;

  always @(posedge clk) begin
    if (adv) begin
      frac_1_reg <= s_frac;
      frac_2_reg <= frac_1_reg;
      sig_1_reg  <= s_sig;
      sig_2_reg  <= sig_1_reg;
      sig_3_reg  <= sig_2_reg;
      sig_4_reg  <= sig_3_reg;
    end
  end

  // interpolation
  reg signed [SW-1:0] base_i_reg;
  reg signed [SW-1:0] base_q_reg;
  reg signed [DIFF_W-1:0] diff_i_reg;
  reg signed [DIFF_W-1:0] diff_q_reg;
  reg signed [SW-1:0] base_i_3_reg;
  reg signed [SW-1:0] base_q_3_reg;
  reg signed [STEP_W-1:0] step_i_reg;
  reg signed [STEP_W-1:0] step_q_reg;
  reg signed [SW-1:0] gain_i_reg;
  reg signed [SW-1:0] gain_q_reg;

  wire signed [FW:0] frac_signed = {1'b0, frac_2_reg};
  wire signed [STEP_W-FW-1:0] step_i_round = step_i_reg[STEP_W-1:FW] + {{(STEP_W - FW - 1) {1'b0}}, step_i_reg[FW-1]};
  wire signed [STEP_W-FW-1:0] step_q_round = step_q_reg[STEP_W-1:FW] + {{(STEP_W - FW - 1) {1'b0}}, step_q_reg[FW-1]};
  // the interpolated value lies between two 16-bit entries, so the top sum bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [STEP_W-FW-1:0] gain_i_sum = {{(STEP_W - FW - SW) {base_i_3_reg[SW-1]}}, base_i_3_reg} + step_i_round;
  wire signed [STEP_W-FW-1:0] gain_q_sum = {{(STEP_W - FW - SW) {base_q_3_reg[SW-1]}}, base_q_3_reg} + step_q_round;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (adv) begin
      base_i_reg   <= low_i;
      base_q_reg   <= low_q;
      diff_i_reg   <= {high_i[SW-1], high_i} - {low_i[SW-1], low_i};
      diff_q_reg   <= {high_q[SW-1], high_q} - {low_q[SW-1], low_q};
      base_i_3_reg <= base_i_reg;
      base_q_3_reg <= base_q_reg;
      step_i_reg   <= frac_signed * diff_i_reg;
      step_q_reg   <= frac_signed * diff_q_reg;
      gain_i_reg   <= gain_i_sum[SW-1:0];
      gain_q_reg   <= gain_q_sum[SW-1:0];
    end
  end

  // complex product
  wire signed [       SW-1:0] sig_i = sig_4_reg[0+:SW];
  wire signed [       SW-1:0] sig_q = sig_4_reg[SW+:SW];

  reg signed  [PRODUCT_W-1:0] ii_reg;
  reg signed  [PRODUCT_W-1:0] qq_reg;
  reg signed  [PRODUCT_W-1:0] iq_reg;
  reg signed  [PRODUCT_W-1:0] qi_reg;
  reg signed  [    SUM_W-1:0] real_reg;
  reg signed  [    SUM_W-1:0] imag_reg;

  always @(posedge clk) begin
    if (adv) begin
      ii_reg   <= sig_i * gain_i_reg;
      qq_reg   <= sig_q * gain_q_reg;
      iq_reg   <= sig_i * gain_q_reg;
      qi_reg   <= sig_q * gain_i_reg;
      real_reg <= {ii_reg[PRODUCT_W-1], ii_reg} - {qq_reg[PRODUCT_W-1], qq_reg};
      imag_reg <= {iq_reg[PRODUCT_W-1], iq_reg} + {qi_reg[PRODUCT_W-1], qi_reg};
    end
  end

  assign m_real = real_reg;
  assign m_imag = imag_reg;

endmodule
