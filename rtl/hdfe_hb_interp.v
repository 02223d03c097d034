`include "hdfe_defs.vh"
`include "hdfe_hb_coefs.vh"

module hdfe_hb_interp (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    adv,
    input  wire [`HDFE_CPLX_W-1:0] s_data,
    input  wire [  `HDFE_SB_W-1:0] s_sb,
    output wire [ `HDFE_DAC_W-1:0] m_data,
    output wire [  `HDFE_SB_W-1:0] m_sb
);

  localparam integer PAIRS = `HDFE_HB_PAIRS;
  localparam integer TAPS = 2 * PAIRS;
  localparam integer FRAC = `HDFE_HB_FRAC;
  localparam integer SAMPLE_W = `HDFE_SAMPLE_W;
  localparam integer PRE_W = SAMPLE_W + 1;
  localparam integer ACC_W = 32;
  localparam integer HIGH_W = ACC_W - FRAC;
  localparam [ACC_W-1:0] ROUND_HALF = 1 << (FRAC - 1);
  localparam [SAMPLE_W-1:0] SAT_POS = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam [SAMPLE_W-1:0] SAT_NEG = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // registers after the delay line
  localparam integer PIPE = 6;

  function signed [SAMPLE_W-1:0] coef;
    input integer index;
    begin
      case (index)
        0: coef = `HDFE_HB_COEF_0;
        1: coef = `HDFE_HB_COEF_1;
        2: coef = `HDFE_HB_COEF_2;
        3: coef = `HDFE_HB_COEF_3;
        4: coef = `HDFE_HB_COEF_4;
        default: coef = `HDFE_HB_COEF_5;
      endcase
    end
  endfunction

  // sideband beside the delay line, then beside the pass-through sample
  reg  [  `HDFE_SB_W-1:0] sb_line_reg[0:PAIRS];
  reg  [  `HDFE_SB_W-1:0] sb_reg     [ 1:PIPE];
  reg  [`HDFE_CPLX_W-1:0] pass_reg   [ 1:PIPE];

  wire [`HDFE_CPLX_W-1:0] pass_next;

  always @(posedge clk) begin : sideband_line
    integer step;
    if (!rst_n) begin
      for (step = 0; step <= PAIRS; step = step + 1) sb_line_reg[step] <= {`HDFE_SB_W{1'b0}};
      for (step = 1; step <= PIPE; step = step + 1) begin
        sb_reg[step]   <= {`HDFE_SB_W{1'b0}};
        pass_reg[step] <= {`HDFE_CPLX_W{1'b0}};
      end
    end else if (adv) begin
      sb_line_reg[0] <= s_sb;
      for (step = 1; step <= PAIRS; step = step + 1) sb_line_reg[step] <= sb_line_reg[step-1];
      sb_reg[1]   <= sb_line_reg[PAIRS];
      pass_reg[1] <= pass_next;
      for (step = 2; step <= PIPE; step = step + 1) begin
        sb_reg[step]   <= sb_reg[step-1];
        pass_reg[step] <= pass_reg[step-1];
      end
    end
  end

  wire [SAMPLE_W-1:0] mid_part[0:1];
  wire [SAMPLE_W-1:0] centre_part[0:1];

  genvar part;
  genvar index;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      reg signed [SAMPLE_W-1:0] tap_reg[0:TAPS-1];
      reg signed [PRE_W-1:0] pre_reg[0:PAIRS-1];
      reg signed [ACC_W-1:0] prod_reg[0:PAIRS-1];
      reg signed [ACC_W-1:0] sum_a_reg[0:2];
      reg signed [ACC_W-1:0] sum_b_reg[0:1];
      reg signed [HIGH_W-1:0] acc_reg;
      reg [SAMPLE_W-1:0] mid_reg;

      wire signed [SAMPLE_W-1:0] sample_in = s_data[SAMPLE_W*part+:SAMPLE_W];

      // delay line
      always @(posedge clk) begin : delay_line
        integer step;
        if (!rst_n) begin
          for (step = 0; step < TAPS; step = step + 1) tap_reg[step] <= {SAMPLE_W{1'b0}};
        end else if (adv) begin
          tap_reg[0] <= sample_in;
          for (step = 1; step < TAPS; step = step + 1) tap_reg[step] <= tap_reg[step-1];
        end
      end

      assign centre_part[part] = tap_reg[PAIRS];

      // symmetric pre-add and constant products
      wire signed [PRE_W-1:0] pre_next [0:PAIRS-1];
      wire signed [ACC_W-1:0] prod_next[0:PAIRS-1];

      for (index = 0; index < PAIRS; index = index + 1) begin : g_tap
        localparam signed [SAMPLE_W-1:0] COEF = coef(index);

        assign pre_next[index] = {tap_reg[PAIRS-1-index][SAMPLE_W-1], tap_reg[PAIRS-1-index]}
            + {tap_reg[PAIRS+index][SAMPLE_W-1], tap_reg[PAIRS+index]};

        // every product fits 32 bits because the largest coefficient is below 2^15
        assign prod_next[index] = pre_reg[index] * COEF;
      end

      // adder tree with the rounding constant folded in
      wire signed [ACC_W-1:0] sum_a_next[0:2];
      wire signed [ACC_W-1:0] sum_b_next[0:1];
      // the fraction bits are dropped once the rounding constant is in
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] acc_sum = sum_b_reg[0] + sum_b_reg[1];
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [HIGH_W-1:0] acc_next = acc_sum[ACC_W-1:FRAC];

      assign sum_a_next[0] = prod_reg[0] + prod_reg[1];
      assign sum_a_next[1] = prod_reg[2] + prod_reg[3];
      assign sum_a_next[2] = prod_reg[4] + prod_reg[5];
      assign sum_b_next[0] = sum_a_reg[0] + sum_a_reg[1];
      assign sum_b_next[1] = sum_a_reg[2] + ROUND_HALF;

      // round half up and saturate
      wire overflow = (acc_reg[HIGH_W-1] != acc_reg[SAMPLE_W-1]);
      wire [SAMPLE_W-1:0] mid_next = overflow ? (acc_reg[HIGH_W-1] ? SAT_NEG : SAT_POS)
          : acc_reg[SAMPLE_W-1:0];

      always @(posedge clk) begin : filter_pipe
        integer step;
        if (!rst_n) begin
          for (step = 0; step < PAIRS; step = step + 1) begin
            pre_reg[step]  <= {PRE_W{1'b0}};
            prod_reg[step] <= {ACC_W{1'b0}};
          end
          for (step = 0; step < 3; step = step + 1) sum_a_reg[step] <= {ACC_W{1'b0}};
          for (step = 0; step < 2; step = step + 1) sum_b_reg[step] <= {ACC_W{1'b0}};
          acc_reg <= {HIGH_W{1'b0}};
          mid_reg <= {SAMPLE_W{1'b0}};
        end else if (adv) begin
          for (step = 0; step < PAIRS; step = step + 1) begin
            pre_reg[step]  <= pre_next[step];
            prod_reg[step] <= prod_next[step];
          end
          for (step = 0; step < 3; step = step + 1) sum_a_reg[step] <= sum_a_next[step];
          for (step = 0; step < 2; step = step + 1) sum_b_reg[step] <= sum_b_next[step];
          acc_reg <= acc_next;
          mid_reg <= mid_next;
        end
      end

      assign mid_part[part] = mid_reg;
    end
  endgenerate

  assign pass_next = {centre_part[1], centre_part[0]};

  assign m_data = {mid_part[1], mid_part[0], pass_reg[PIPE]};
  assign m_sb = sb_reg[PIPE];

endmodule
