`include "hdfe_defs.vh"

module hdfe_ne_basis #(
    parameter integer NUM_COEF = 40
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    kill,
    input  wire [                 NUM_COEF*10-1:0] coef_sel,
    input  wire                                    term_valid,
    input  wire                                    term_last,
    input  wire [               8*2*`HDFE_Z_W-1:0] win_zn,
    input  wire [          8*7*`HDFE_NE_POW_W-1:0] win_pow,
    input  wire [                            31:0] win_u,
    output wire                                    slot_valid,
    output wire                                    slot_last,
    output wire [(NUM_COEF+1)*`HDFE_NE_SLOT_W-1:0] slots
);

  localparam integer ZW = `HDFE_Z_W;
  localparam integer PW = `HDFE_NE_POW_W;
  localparam integer SW = `HDFE_NE_SLOT_W;
  localparam integer AMP_W = PW + 2;
  localparam integer PROD_W = AMP_W + ZW;
  localparam integer DEPTH = 4;
  localparam [PROD_W-1:0] HALF = 1 << (PW - 1);
  localparam [AMP_W-1:0] UNITY = 1 << PW;

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] last_reg;
  reg [31:0] target_reg[0:DEPTH-1];

  integer stage;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      valid_reg <= {DEPTH{1'b0}};
      last_reg  <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], term_valid};
      last_reg  <= {last_reg[DEPTH-2:0], term_last};
    end
  end

  always @(posedge clk) begin
    target_reg[0] <= win_u;
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      target_reg[stage] <= target_reg[stage-1];
    end
  end

  // target with 17 fraction bits
  wire [31:0] target = target_reg[DEPTH-1];

  assign slots[NUM_COEF*SW+:SW] = {target[31:16], 2'b00, target[15:0], 2'b00};

  genvar coef;
  generate
    for (coef = 0; coef < NUM_COEF; coef = coef + 1) begin : g_coef
      wire [2:0] delay_m = coef_sel[coef*10+:3];
      wire [2:0] delay_e = coef_sel[coef*10+3+:3];
      wire [2:0] power = coef_sel[coef*10+6+:3];
      wire absent = coef_sel[coef*10+9];

      reg signed [ZW-1:0] sig_i_reg;
      reg signed [ZW-1:0] sig_q_reg;
      reg signed [AMP_W-1:0] amp_reg;
      reg signed [ZW-1:0] phi_i_reg;
      reg signed [ZW-1:0] phi_q_reg;

      // operand pick from the window
      wire [2*ZW-1:0] sig_pick = win_zn[delay_m*2*ZW+:2*ZW];
      wire [7*PW-1:0] pow_pick = win_pow[delay_e*7*PW+:7*PW];
      wire [2:0] pow_index = (power == 3'd0) ? 3'd0 : power - 3'd1;
      wire [PW-1:0] amp_pick = pow_pick[pow_index*PW+:PW];

      always @(posedge clk) begin
        sig_i_reg <= sig_pick[ZW-1:0];
        sig_q_reg <= sig_pick[2*ZW-1:ZW];
        if (absent) amp_reg <= {AMP_W{1'b0}};
        else if (power == 3'd0) amp_reg <= UNITY;
        else amp_reg <= {2'b00, amp_pick};
      end

      // scale by the envelope power
      wire signed [PROD_W-1:0] prod_i;
      wire signed [PROD_W-1:0] prod_q;

      hdfe_ne_mul #(
          .A_W(AMP_W),
          .B_W(ZW)
      ) u_mul_i (
          .clk(clk),
          .a  (amp_reg),
          .b  (sig_i_reg),
          .p  (prod_i)
      );

      hdfe_ne_mul #(
          .A_W(AMP_W),
          .B_W(ZW)
      ) u_mul_q (
          .clk(clk),
          .a  (amp_reg),
          .b  (sig_q_reg),
          .p  (prod_q)
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire [PROD_W-1:0] round_i = prod_i + HALF;
      wire [PROD_W-1:0] round_q = prod_q + HALF;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        phi_i_reg <= round_i[PW+ZW-1:PW];
        phi_q_reg <= round_q[PW+ZW-1:PW];
      end

      assign slots[coef*SW+:SW] = {phi_q_reg, phi_i_reg};
    end
  endgenerate

  assign slot_valid = valid_reg[DEPTH-1];
  assign slot_last  = last_reg[DEPTH-1];

endmodule
