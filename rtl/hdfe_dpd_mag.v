`include "hdfe_defs.vh"

module hdfe_dpd_mag (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      adv,
    input  wire [  `HDFE_CPLX_W-1:0] s_data,
    output wire [`HDFE_SAMPLE_W-1:0] m_mag
);

  localparam integer POWER_W = 32;

  wire signed [`HDFE_SAMPLE_W-1:0] in_i = s_data[`HDFE_SAMPLE_W-1:0];
  wire signed [`HDFE_SAMPLE_W-1:0] in_q = s_data[`HDFE_CPLX_W-1:`HDFE_SAMPLE_W];

  reg signed  [       POWER_W-1:0] square_i_reg;
  reg signed  [       POWER_W-1:0] square_q_reg;
  reg         [       POWER_W-1:0] power_reg;

  // squares and power
  always @(posedge clk) begin
    if (!rst_n) begin
      square_i_reg <= {POWER_W{1'b0}};
      square_q_reg <= {POWER_W{1'b0}};
      power_reg    <= {POWER_W{1'b0}};
    end else if (adv) begin
      square_i_reg <= in_i * in_i;
      square_q_reg <= in_q * in_q;
      power_reg    <= square_i_reg + square_q_reg;
    end
  end

  hdfe_sqrt #(
      .RAD_W(POWER_W),
      .OUT_W(`HDFE_SAMPLE_W)
  ) u_sqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .adv        (adv),
      .radicand_in(power_reg),
      .root_out   (m_mag)
  );

endmodule
