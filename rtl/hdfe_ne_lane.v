`include "hdfe_defs.vh"

module hdfe_ne_lane (
    input  wire                       clk,
    input  wire                       clear,
    input  wire                       add,
    input  wire                       shift,
    input  wire [`HDFE_NE_SLOT_W-1:0] x,
    input  wire [`HDFE_NE_SLOT_W-1:0] y,
    input  wire [ `HDFE_NE_ACC_W-1:0] next_re,
    input  wire [ `HDFE_NE_ACC_W-1:0] next_im,
    output wire [ `HDFE_NE_ACC_W-1:0] acc_re,
    output wire [ `HDFE_NE_ACC_W-1:0] acc_im
);

  localparam integer ZW = `HDFE_Z_W;
  localparam integer PROD_W = 2 * ZW;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer ACC_W = `HDFE_NE_ACC_W;
  localparam integer LO_W = ACC_W / 2;
  localparam integer HI_W = ACC_W - LO_W;

  wire signed [ZW-1:0] x_i = x[ZW-1:0];
  wire signed [ZW-1:0] x_q = x[2*ZW-1:ZW];
  wire signed [ZW-1:0] y_i = y[ZW-1:0];
  wire signed [ZW-1:0] y_q = y[2*ZW-1:ZW];

  // conj(x) y
  wire signed [PROD_W-1:0] prod_ii;
  wire signed [PROD_W-1:0] prod_qq;
  wire signed [PROD_W-1:0] prod_iq;
  wire signed [PROD_W-1:0] prod_qi;

  hdfe_ne_mul u_mul_ii (
      .clk(clk),
      .a  (x_i),
      .b  (y_i),
      .p  (prod_ii)
  );

  hdfe_ne_mul u_mul_qq (
      .clk(clk),
      .a  (x_q),
      .b  (y_q),
      .p  (prod_qq)
  );

  hdfe_ne_mul u_mul_iq (
      .clk(clk),
      .a  (x_i),
      .b  (y_q),
      .p  (prod_iq)
  );

  hdfe_ne_mul u_mul_qi (
      .clk(clk),
      .a  (x_q),
      .b  (y_i),
      .p  (prod_qi)
  );

  reg signed [TERM_W-1:0] term_re_reg;
  reg signed [TERM_W-1:0] term_im_reg;

  always @(posedge clk) begin
    term_re_reg <= {prod_ii[PROD_W-1], prod_ii} + {prod_qq[PROD_W-1], prod_qq};
    term_im_reg <= {prod_iq[PROD_W-1], prod_iq} - {prod_qi[PROD_W-1], prod_qi};
  end

  // split accumulators, the low carry lands in the high half one cycle later
  reg [LO_W-1:0] re_lo_reg;
  reg [HI_W-1:0] re_hi_reg;
  reg re_carry_reg;
  reg [LO_W-1:0] im_lo_reg;
  reg [HI_W-1:0] im_hi_reg;
  reg im_carry_reg;

  wire [HI_W-1:0] re_top = {
    {(HI_W - TERM_W + LO_W) {term_re_reg[TERM_W-1]}}, term_re_reg[TERM_W-1:LO_W]
  };
  wire [HI_W-1:0] im_top = {
    {(HI_W - TERM_W + LO_W) {term_im_reg[TERM_W-1]}}, term_im_reg[TERM_W-1:LO_W]
  };
  wire [LO_W:0] re_low_sum = {1'b0, re_lo_reg} + {1'b0, term_re_reg[LO_W-1:0]};
  wire [LO_W:0] im_low_sum = {1'b0, im_lo_reg} + {1'b0, term_im_reg[LO_W-1:0]};
  wire [HI_W-1:0] re_carry_in = {{(HI_W - 1) {1'b0}}, re_carry_reg};
  wire [HI_W-1:0] im_carry_in = {{(HI_W - 1) {1'b0}}, im_carry_reg};

  always @(posedge clk) begin
    if (clear) begin
      re_lo_reg    <= {LO_W{1'b0}};
      re_hi_reg    <= {HI_W{1'b0}};
      re_carry_reg <= 1'b0;
      im_lo_reg    <= {LO_W{1'b0}};
      im_hi_reg    <= {HI_W{1'b0}};
      im_carry_reg <= 1'b0;
    end else if (shift) begin
      re_lo_reg    <= next_re[LO_W-1:0];
      re_hi_reg    <= next_re[ACC_W-1:LO_W];
      re_carry_reg <= 1'b0;
      im_lo_reg    <= next_im[LO_W-1:0];
      im_hi_reg    <= next_im[ACC_W-1:LO_W];
      im_carry_reg <= 1'b0;
    end else if (add) begin
      re_lo_reg    <= re_low_sum[LO_W-1:0];
      re_hi_reg    <= re_hi_reg + re_top + re_carry_in;
      re_carry_reg <= re_low_sum[LO_W];
      im_lo_reg    <= im_low_sum[LO_W-1:0];
      im_hi_reg    <= im_hi_reg + im_top + im_carry_in;
      im_carry_reg <= im_low_sum[LO_W];
    end else begin
      re_hi_reg    <= re_hi_reg + re_carry_in;
      re_carry_reg <= 1'b0;
      im_hi_reg    <= im_hi_reg + im_carry_in;
      im_carry_reg <= 1'b0;
    end
  end

  assign acc_re = {re_hi_reg, re_lo_reg};
  assign acc_im = {im_hi_reg, im_lo_reg};

endmodule
