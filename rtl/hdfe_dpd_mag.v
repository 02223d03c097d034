`include "hdfe_defs.vh"

module hdfe_dpd_mag (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      adv,
    input  wire [  `HDFE_CPLX_W-1:0] s_data,
    output wire [`HDFE_SAMPLE_W-1:0] m_mag
);

  localparam integer SQRT_STAGES = 8;
  localparam integer REM_W = 17;
  localparam integer ROOT_W = 16;
  localparam integer POWER_W = 32;

  wire signed [`HDFE_SAMPLE_W-1:0] in_i = s_data[`HDFE_SAMPLE_W-1:0];
  wire signed [`HDFE_SAMPLE_W-1:0] in_q = s_data[`HDFE_CPLX_W-1:`HDFE_SAMPLE_W];

  reg signed  [       POWER_W-1:0] square_i_reg;
  reg signed  [       POWER_W-1:0] square_q_reg;
  reg         [       POWER_W-1:0] power_reg;
  reg         [        ROOT_W-1:0] mag_reg;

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

  // restoring square root, two result bits a stage
  // the remainder never exceeds twice the root, so the top two bits of each
  // step result are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POWER_W-1:0] radicand [0:SQRT_STAGES];
  wire [  REM_W-1:0] remainder[0:SQRT_STAGES];
  wire [ ROOT_W-1:0] root     [0:SQRT_STAGES];

  assign radicand[0]  = power_reg;
  assign remainder[0] = {REM_W{1'b0}};
  assign root[0]      = {ROOT_W{1'b0}};

  genvar stage;
  generate
    for (stage = 0; stage < SQRT_STAGES; stage = stage + 1) begin : g_sqrt
      reg  [POWER_W-1:0] radicand_reg;
      reg  [  REM_W-1:0] remainder_reg;
      reg  [ ROOT_W-1:0] root_reg;

      wire [  REM_W+1:0] acc_a = {remainder[stage], radicand[stage][POWER_W-1-:2]};
      wire [  REM_W+1:0] trial_a = {1'b0, root[stage], 2'b01};
      wire               take_a = (acc_a >= trial_a);
      wire [  REM_W+1:0] rem_a = take_a ? (acc_a - trial_a) : acc_a;
      wire [ ROOT_W-1:0] root_a = {root[stage][ROOT_W-2:0], take_a};

      wire [  REM_W+1:0] acc_b = {rem_a[REM_W-1:0], radicand[stage][POWER_W-3-:2]};
      wire [  REM_W+1:0] trial_b = {1'b0, root_a, 2'b01};
      wire               take_b = (acc_b >= trial_b);
      wire [  REM_W+1:0] rem_b = take_b ? (acc_b - trial_b) : acc_b;
      wire [ ROOT_W-1:0] root_b = {root_a[ROOT_W-2:0], take_b};

      always @(posedge clk) begin
        if (!rst_n) begin
          radicand_reg  <= {POWER_W{1'b0}};
          remainder_reg <= {REM_W{1'b0}};
          root_reg      <= {ROOT_W{1'b0}};
        end else if (adv) begin
          radicand_reg  <= {radicand[stage][POWER_W-5:0], 4'b0000};
          remainder_reg <= rem_b[REM_W-1:0];
          root_reg      <= root_b;
        end
      end

      assign radicand[stage+1]  = radicand_reg;
      assign remainder[stage+1] = remainder_reg;
      assign root[stage+1]      = root_reg;
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

  // round to nearest
  wire round_up = ({1'b0, remainder[SQRT_STAGES]} > {2'b00, root[SQRT_STAGES]});

  always @(posedge clk) begin
    if (!rst_n) begin
      mag_reg <= {ROOT_W{1'b0}};
    end else if (adv) begin
      mag_reg <= root[SQRT_STAGES] + {{(ROOT_W - 1) {1'b0}}, round_up};
    end
  end

  assign m_mag = mag_reg;

endmodule
