`include "hdfe_defs.vh"

module hdfe_align_corr #(
    parameter integer LANES = `HDFE_ALIGN_LANES
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            abort,
    input  wire                            adv,
    input  wire                            acc_en,
    input  wire [        `HDFE_CPLX_W-1:0] y_sample,
    input  wire [        `HDFE_CPLX_W-1:0] u_sample,
    input  wire                            unload,
    output wire [2*`HDFE_ALIGN_CORR_W-1:0] m_corr
);

  localparam integer ACC_W = `HDFE_ALIGN_CORR_W;
  localparam integer PROD_W = 2 * `HDFE_SAMPLE_W;
  localparam integer SUM_W = PROD_W + 1;

  reg        [  `HDFE_CPLX_W-1:0] line_reg    [0:LANES-1];
  reg signed [`HDFE_SAMPLE_W-1:0] u_i_reg;
  reg signed [`HDFE_SAMPLE_W-1:0] u_q_reg;
  reg                             en_reg;
  reg                             prod_en_reg;
  reg                             sum_en_reg;

  reg signed [        PROD_W-1:0] prod_ii_reg [0:LANES-1];
  reg signed [        PROD_W-1:0] prod_qq_reg [0:LANES-1];
  reg signed [        PROD_W-1:0] prod_qi_reg [0:LANES-1];
  reg signed [        PROD_W-1:0] prod_iq_reg [0:LANES-1];
  reg signed [         SUM_W-1:0] sum_i_reg   [0:LANES-1];
  reg signed [         SUM_W-1:0] sum_q_reg   [0:LANES-1];
  reg signed [         ACC_W-1:0] acc_i_reg   [0:LANES-1];
  reg signed [         ACC_W-1:0] acc_q_reg   [0:LANES-1];

  assign m_corr = {acc_q_reg[0], acc_i_reg[0]};

  // delay line and u
  integer lane;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (lane = 0; lane < LANES; lane = lane + 1) line_reg[lane] <= {`HDFE_CPLX_W{1'b0}};
      u_i_reg <= {`HDFE_SAMPLE_W{1'b0}};
      u_q_reg <= {`HDFE_SAMPLE_W{1'b0}};
    end else if (adv) begin
      for (lane = 0; lane < LANES - 1; lane = lane + 1) line_reg[lane] <= line_reg[lane+1];
      line_reg[LANES-1] <= y_sample;
      u_i_reg <= u_sample[`HDFE_SAMPLE_W-1:0];
      u_q_reg <= u_sample[`HDFE_CPLX_W-1:`HDFE_SAMPLE_W];
    end
  end

  // enables
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      en_reg      <= 1'b0;
      prod_en_reg <= 1'b0;
      sum_en_reg  <= 1'b0;
    end else begin
      en_reg      <= adv && acc_en;
      prod_en_reg <= en_reg;
      sum_en_reg  <= prod_en_reg;
    end
  end

  // lanes
  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      wire signed [`HDFE_SAMPLE_W-1:0] y_i = line_reg[k][`HDFE_SAMPLE_W-1:0];
      wire signed [`HDFE_SAMPLE_W-1:0] y_q = line_reg[k][`HDFE_CPLX_W-1:`HDFE_SAMPLE_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          prod_ii_reg[k] <= {PROD_W{1'b0}};
          prod_qq_reg[k] <= {PROD_W{1'b0}};
          prod_qi_reg[k] <= {PROD_W{1'b0}};
          prod_iq_reg[k] <= {PROD_W{1'b0}};
          sum_i_reg[k]   <= {SUM_W{1'b0}};
          sum_q_reg[k]   <= {SUM_W{1'b0}};
        end else begin
          prod_ii_reg[k] <= y_i * u_i_reg;
          prod_qq_reg[k] <= y_q * u_q_reg;
          prod_qi_reg[k] <= y_q * u_i_reg;
          prod_iq_reg[k] <= y_i * u_q_reg;
          sum_i_reg[k]   <= prod_ii_reg[k] + prod_qq_reg[k];
          sum_q_reg[k]   <= prod_qi_reg[k] - prod_iq_reg[k];
        end
      end

      // unload shifts lane k + 1 down, so zeros follow the last lag
      wire signed [ACC_W-1:0] next_i = (k == LANES - 1) ? {ACC_W{1'b0}} : acc_i_reg[(k+1)%LANES];
      wire signed [ACC_W-1:0] next_q = (k == LANES - 1) ? {ACC_W{1'b0}} : acc_q_reg[(k+1)%LANES];

      always @(posedge clk) begin
        if (!rst_n || abort) begin
          acc_i_reg[k] <= {ACC_W{1'b0}};
          acc_q_reg[k] <= {ACC_W{1'b0}};
        end else if (unload) begin
          acc_i_reg[k] <= next_i;
          acc_q_reg[k] <= next_q;
        end else if (sum_en_reg) begin
          acc_i_reg[k] <= acc_i_reg[k] + {{(ACC_W - SUM_W) {sum_i_reg[k][SUM_W-1]}}, sum_i_reg[k]};
          acc_q_reg[k] <= acc_q_reg[k] + {{(ACC_W - SUM_W) {sum_q_reg[k][SUM_W-1]}}, sum_q_reg[k]};
        end
      end
    end
  endgenerate

endmodule
