`include "hdfe_defs.vh"

module hdfe_out_ovp (
    input  wire                     clk,
    input  wire                     hw_rst_n,
    input  wire                     rst_n,
    input  wire                     adv,
    input  wire                     push_tok,
    input  wire [  `HDFE_GRP_W-1:0] act_grp,
    input  wire [  `HDFE_POWER_W:0] pair_sum,
    input  wire [`HDFE_POWER_W-1:0] sum_early,
    input  wire                     fault_clear,
    output wire                     fire,
    output wire                     fault,
    output wire                     ev_overpower
);

  localparam integer POWER_W = `HDFE_POWER_W;
  localparam integer AVG_MAX = `HDFE_OVP_AVG_MAX;
  localparam integer RUN_W = POWER_W + AVG_MAX;
  localparam integer DEPTH = 1 << (AVG_MAX - 1);
  localparam integer TOK_STAGES = 5;

  // committed threshold, scaled by the window length when the token leaves
  wire [POWER_W-1:0] act_thresh = act_grp[`HDFE_GRP_OVP_THRESH*32+:POWER_W];
  wire [`HDFE_OVP_AVG_W-1:0] act_avg = act_grp[`HDFE_GRP_OVP_CTRL*32+`HDFE_OVP_AVG_LSB+:`HDFE_OVP_AVG_W];
  localparam [`HDFE_OVP_AVG_W-1:0] AVG_TOP = AVG_MAX[`HDFE_OVP_AVG_W-1:0];
  wire [`HDFE_OVP_AVG_W-1:0] act_exp = (act_avg > AVG_TOP) ? AVG_TOP : act_avg;
  wire [RUN_W-1:0] act_scaled = {{AVG_MAX{1'b0}}, act_thresh} << act_exp;

  // The token's values wait here until the token reaches the stage that
  // uses them. No second token can reach the egress in that time.
  reg [RUN_W-1:0] pend_thresh_reg;
  reg pend_on_reg;
  reg [`HDFE_OVP_AVG_W-1:0] pend_exp_reg;
  reg [TOK_STAGES:1] tok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_thresh_reg <= {RUN_W{1'b0}};
      pend_on_reg     <= 1'b0;
      pend_exp_reg    <= {`HDFE_OVP_AVG_W{1'b0}};
      tok_reg         <= {TOK_STAGES{1'b0}};
    end else if (adv) begin
      if (push_tok) begin
        pend_thresh_reg <= act_scaled;
        pend_on_reg     <= (act_thresh != {POWER_W{1'b0}});
        pend_exp_reg    <= act_exp;
      end
      tok_reg <= {tok_reg[TOK_STAGES-1:1], push_tok};
    end
  end

  // running sum of the powers, modulo 2^RUN_W
  reg [RUN_W-1:0] run_early_reg;
  reg [RUN_W-1:0] run_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_early_reg <= {RUN_W{1'b0}};
      run_late_reg  <= {RUN_W{1'b0}};
    end else if (adv) begin
      run_early_reg <= run_late_reg + {{(RUN_W - POWER_W) {1'b0}}, sum_early};
      run_late_reg  <= run_late_reg + {{(RUN_W - POWER_W - 1) {1'b0}}, pair_sum};
    end
  end

  // earlier running sums, entry j from j + 1 pairs back
  reg [RUN_W-1:0] line_early_reg[0:DEPTH-1];
  reg [RUN_W-1:0] line_late_reg [0:DEPTH-1];

  always @(posedge clk) begin : history
    integer entry;
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        line_early_reg[entry] <= {RUN_W{1'b0}};
        line_late_reg[entry]  <= {RUN_W{1'b0}};
      end
    end else if (adv) begin
      line_early_reg[0] <= run_early_reg;
      line_late_reg[0]  <= run_late_reg;
      for (entry = 1; entry < DEPTH; entry = entry + 1) begin
        line_early_reg[entry] <= line_early_reg[entry-1];
        line_late_reg[entry]  <= line_late_reg[entry-1];
      end
    end
  end

  // window sums of the last 2^k samples
  reg [`HDFE_OVP_AVG_W-1:0] exp_reg;
  reg [RUN_W-1:0] back_early;
  reg [RUN_W-1:0] back_late;
  reg [RUN_W-1:0] window_early_reg;
  reg [RUN_W-1:0] window_late_reg;
  integer tap;

  wire [`HDFE_OVP_AVG_W-1:0] exp_use = tok_reg[4] ? pend_exp_reg : exp_reg;

  always @* begin
    back_early = line_late_reg[0];
    back_late  = run_early_reg;
    for (tap = 1; tap <= AVG_MAX; tap = tap + 1) begin
      if (exp_use == tap[`HDFE_OVP_AVG_W-1:0]) begin
        back_early = line_early_reg[(1<<(tap-1))-1];
        back_late  = line_late_reg[(1<<(tap-1))-1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_reg          <= {`HDFE_OVP_AVG_W{1'b0}};
      window_early_reg <= {RUN_W{1'b0}};
      window_late_reg  <= {RUN_W{1'b0}};
    end else if (adv) begin
      exp_reg          <= exp_use;
      window_early_reg <= run_early_reg - back_early;
      window_late_reg  <= run_late_reg - back_late;
    end
  end

  // threshold compare
  reg [RUN_W-1:0] thresh_reg;
  reg on_reg;

  wire [RUN_W-1:0] thresh_use = tok_reg[5] ? pend_thresh_reg : thresh_reg;
  wire on_use = tok_reg[5] ? pend_on_reg : on_reg;
  wire over = (window_early_reg >= thresh_use) | (window_late_reg >= thresh_use);

  always @(posedge clk) begin
    if (!rst_n) begin
      thresh_reg <= {RUN_W{1'b0}};
      on_reg     <= 1'b0;
    end else if (adv) begin
      thresh_reg <= thresh_use;
      on_reg     <= on_use;
    end
  end

  assign fire = adv & on_use & over;

  // fault latch, kept through a path reset
  reg fault_reg;

  always @(posedge clk) begin
    if (!hw_rst_n) fault_reg <= 1'b0;
    else if (fire) fault_reg <= 1'b1;
    else if (fault_clear) fault_reg <= 1'b0;
  end

  assign fault = fault_reg;
  assign ev_overpower = fire & ~fault_reg;

endmodule
