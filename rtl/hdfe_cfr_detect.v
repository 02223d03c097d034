`include "hdfe_defs.vh"

module hdfe_cfr_detect #(
    parameter STAGE = 0
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        hw_rst_n,
    input  wire                        adv,
    // only this stage's two group words and the token bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `HDFE_GRP_W-1:0] act_grp,
    input  wire [      `HDFE_SB_W-1:0] s_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `HDFE_CPLX_W-1:0] s_data,
    output wire                        work_bank,
    output wire                        m_peak,
    output wire [    `HDFE_CPLX_W-1:0] m_data,
    output wire [                31:0] m_power,
    output wire [  `HDFE_SAMPLE_W-1:0] m_thresh,
    output wire                        m_bank,
    output wire [`HDFE_CFR_HALF_W-1:0] m_half
);

  localparam THRESH_WORD = (STAGE == 0) ? `HDFE_GRP_CFR1_THRESH : `HDFE_GRP_CFR2_THRESH;
  localparam CTRL_WORD = (STAGE == 0) ? `HDFE_GRP_CFR1_CTRL : `HDFE_GRP_CFR2_CTRL;
  localparam SW = `HDFE_SAMPLE_W;
  localparam HW = `HDFE_CFR_HALF_W;
  localparam [31:0] DEF_THRESH = `HDFE_DEF_CFR_THRESH;
  localparam [31:0] DEF_CTRL = `HDFE_DEF_CFR_CTRL;

  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  31:0] thresh_word;
  wire        [  31:0] ctrl_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 load;

  // working copy, also the settings of the sample at depth 1
  reg         [SW-1:0] thresh_reg;
  reg                  enable_reg;
  reg                  bank_reg;
  reg         [HW-1:0] half_reg;

  reg signed  [SW-1:0] i1_reg;
  reg signed  [SW-1:0] q1_reg;

  reg         [  31:0] ii2_reg;
  reg         [  31:0] qq2_reg;
  reg         [  31:0] tt2_reg;
  reg         [  31:0] x2_reg;
  reg         [SW-1:0] thresh2_reg;
  reg                  enable2_reg;
  reg                  bank2_reg;
  reg         [HW-1:0] half2_reg;

  reg         [  31:0] p3_reg;
  reg         [  31:0] tt3_reg;
  reg         [  31:0] x3_reg;
  reg         [SW-1:0] thresh3_reg;
  reg                  enable3_reg;
  reg                  bank3_reg;
  reg         [HW-1:0] half3_reg;

  reg         [  31:0] p4_reg;
  reg         [  31:0] tt4_reg;
  reg         [  31:0] x4_reg;
  reg         [SW-1:0] thresh4_reg;
  reg                  enable4_reg;
  reg                  bank4_reg;
  reg         [HW-1:0] half4_reg;

  reg         [  31:0] p5_reg;
  reg                  peak5_reg;
  reg         [  31:0] x5_reg;
  reg         [SW-1:0] thresh5_reg;
  reg                  bank5_reg;
  reg         [HW-1:0] half5_reg;

  wire signed [  31:0] ii_next;
  wire signed [  31:0] qq_next;
  wire        [  31:0] tt_next;
  wire                 peak_next;

  assign thresh_word = act_grp[32*THRESH_WORD+:32];
  assign ctrl_word = act_grp[32*CTRL_WORD+:32];
  assign load = s_sb[`HDFE_SB_TOK] | s_sb[`HDFE_SB_FORCE];

  // working copy
  always @(posedge clk) begin
    if (!hw_rst_n) begin
      thresh_reg <= DEF_THRESH[SW-1:0];
      enable_reg <= DEF_CTRL[`HDFE_CFR_EN_BIT];
      bank_reg   <= DEF_CTRL[`HDFE_CFR_BANK_BIT];
      half_reg   <= DEF_CTRL[`HDFE_CFR_HALF_LSB+:HW];
    end else if (rst_n && adv && load) begin
      thresh_reg <= thresh_word[SW-1:0];
      enable_reg <= ctrl_word[`HDFE_CFR_EN_BIT];
      bank_reg   <= ctrl_word[`HDFE_CFR_BANK_BIT];
      half_reg   <= ctrl_word[`HDFE_CFR_HALF_LSB+:HW];
    end
  end

  // squares
  assign ii_next   = i1_reg * i1_reg;
  assign qq_next   = q1_reg * q1_reg;
  assign tt_next   = thresh_reg * thresh_reg;

  // local maximum of the sample at depth 4
  assign peak_next = enable4_reg & (p4_reg > tt4_reg) & (p4_reg > p5_reg) & (p4_reg >= p3_reg);

  // samples before the first one after a reset count as zero
  always @(posedge clk) begin
    if (!rst_n) begin
      i1_reg    <= {SW{1'b0}};
      q1_reg    <= {SW{1'b0}};
      ii2_reg   <= 32'd0;
      qq2_reg   <= 32'd0;
      p3_reg    <= 32'd0;
      p4_reg    <= 32'd0;
      p5_reg    <= 32'd0;
      peak5_reg <= 1'b0;
    end else if (adv) begin
      i1_reg    <= s_data[SW-1:0];
      q1_reg    <= s_data[2*SW-1:SW];
      ii2_reg   <= ii_next;
      qq2_reg   <= qq_next;
      p3_reg    <= ii2_reg + qq2_reg;
      p4_reg    <= p3_reg;
      p5_reg    <= p4_reg;
      peak5_reg <= peak_next;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      tt2_reg     <= tt_next;
      x2_reg      <= {q1_reg, i1_reg};
      thresh2_reg <= thresh_reg;
      enable2_reg <= enable_reg;
      bank2_reg   <= bank_reg;
      half2_reg   <= half_reg;

      tt3_reg     <= tt2_reg;
      x3_reg      <= x2_reg;
      thresh3_reg <= thresh2_reg;
      enable3_reg <= enable2_reg;
      bank3_reg   <= bank2_reg;
      half3_reg   <= half2_reg;

      tt4_reg     <= tt3_reg;
      x4_reg      <= x3_reg;
      thresh4_reg <= thresh3_reg;
      enable4_reg <= enable3_reg;
      bank4_reg   <= bank3_reg;
      half4_reg   <= half3_reg;

      x5_reg      <= x4_reg;
      thresh5_reg <= thresh4_reg;
      bank5_reg   <= bank4_reg;
      half5_reg   <= half4_reg;
    end
  end

  assign work_bank = bank_reg;
  assign m_peak = peak5_reg;
  assign m_data = x5_reg;
  assign m_power = p5_reg;
  assign m_thresh = thresh5_reg;
  assign m_bank = bank5_reg;
  assign m_half = half5_reg;

endmodule
