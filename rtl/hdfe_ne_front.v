`include "hdfe_defs.vh"

module hdfe_ne_front (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 kill,
    input  wire                                 pass_start,
    input  wire signed [                   5:0] norm_shift,
    input  wire        [                   5:0] power_shift,
    input  wire                                 in_valid,
    input  wire                                 in_last,
    input  wire        [       2*`HDFE_Z_W-1:0] in_z,
    input  wire        [                  31:0] in_u,
    output wire                                 term_valid,
    output wire                                 term_last,
    output wire        [                  15:0] term_count,
    output wire        [     8*2*`HDFE_Z_W-1:0] win_zn,
    output wire        [8*7*`HDFE_NE_POW_W-1:0] win_pow,
    output wire        [                  31:0] win_u
);

  localparam integer ZW = `HDFE_Z_W;
  localparam integer PW = `HDFE_NE_POW_W;
  localparam integer WIDE_W = ZW + 16;
  localparam integer SQ_W = 2 * ZW;
  localparam integer TAPS = 8;
  localparam integer TARGET_TAP = 4;
  localparam [15:0] FIRST_TERM = 16'd7;
  localparam integer DEPTH = 22;
  localparam integer ZN_DELAY = 19;
  localparam integer A2_DELAY = 10;
  localparam integer LATE_DELAY = 3;
  localparam signed [WIDE_W-1:0] ZN_MAX = (1 <<< (ZW - 1)) - 1;
  localparam signed [WIDE_W-1:0] ZN_MIN = -(1 <<< (ZW - 1));
  localparam [PW-1:0] POW_MAX = {PW{1'b1}};
  localparam [SQ_W:0] HALF = 1 << (PW - 1);

  // a power is the product, doubled when its shift bit is set, rounded and clamped
  function [PW-1:0] round_power;
    input [SQ_W-1:0] product;
    input double;
    reg [SQ_W:0] scaled;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SQ_W:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      scaled = double ? {product, 1'b0} : {1'b0, product};
      rounded = scaled + HALF;
      round_power = (|rounded[SQ_W:2*PW]) ? POW_MAX : rounded[2*PW-1:PW];
    end
  endfunction

  // input and sideband delay
  reg signed [ZW-1:0] z_i_reg;
  reg signed [ZW-1:0] z_q_reg;
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] last_reg;
  reg [31:0] u_reg[0:DEPTH-1];

  integer stage;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      valid_reg <= {DEPTH{1'b0}};
      last_reg  <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], in_valid};
      last_reg  <= {last_reg[DEPTH-2:0], in_valid && in_last};
    end
  end

  always @(posedge clk) begin
    z_i_reg  <= in_z[ZW-1:0];
    z_q_reg  <= in_z[2*ZW-1:ZW];
    u_reg[0] <= in_u;
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      u_reg[stage] <= u_reg[stage-1];
    end
  end

  // normalize to the block exponent
  reg signed [WIDE_W-1:0] wide_i_reg;
  reg signed [WIDE_W-1:0] wide_q_reg;
  reg signed [ZW-1:0] zn_i_reg;
  reg signed [ZW-1:0] zn_q_reg;

  wire signed [WIDE_W-1:0] ext_i = {{(WIDE_W - ZW) {z_i_reg[ZW-1]}}, z_i_reg};
  wire signed [WIDE_W-1:0] ext_q = {{(WIDE_W - ZW) {z_q_reg[ZW-1]}}, z_q_reg};
  wire signed [WIDE_W-1:0] one = {{(WIDE_W - 1) {1'b0}}, 1'b1};
  wire [4:0] left_amount = norm_shift[4:0];
  wire right = norm_shift[5];

  always @(posedge clk) begin
    if (right) begin
      wide_i_reg <= (ext_i + one) >>> 1;
      wide_q_reg <= (ext_q + one) >>> 1;
    end else begin
      wide_i_reg <= ext_i <<< left_amount;
      wide_q_reg <= ext_q <<< left_amount;
    end
  end

  always @(posedge clk) begin
    if (wide_i_reg > ZN_MAX) zn_i_reg <= ZN_MAX[ZW-1:0];
    else if (wide_i_reg < ZN_MIN) zn_i_reg <= ZN_MIN[ZW-1:0];
    else zn_i_reg <= wide_i_reg[ZW-1:0];
    if (wide_q_reg > ZN_MAX) zn_q_reg <= ZN_MAX[ZW-1:0];
    else if (wide_q_reg < ZN_MIN) zn_q_reg <= ZN_MIN[ZW-1:0];
    else zn_q_reg <= wide_q_reg[ZW-1:0];
  end

  // squared magnitude
  wire signed [SQ_W-1:0] square_i;
  wire signed [SQ_W-1:0] square_q;
  reg [SQ_W-1:0] power_reg;

  hdfe_ne_mul u_square_i (
      .clk(clk),
      .a  (zn_i_reg),
      .b  (zn_i_reg),
      .p  (square_i)
  );

  hdfe_ne_mul u_square_q (
      .clk(clk),
      .a  (zn_q_reg),
      .b  (zn_q_reg),
      .p  (square_q)
  );

  always @(posedge clk) begin
    power_reg <= square_i + square_q;
  end

  // first and second powers
  wire [PW-1:0] pow_1;
  reg  [PW-1:0] pow_2_reg[0:A2_DELAY-1];

  hdfe_sqrt #(
      .RAD_W(SQ_W),
      .OUT_W(PW)
  ) u_sqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .adv        (1'b1),
      .radicand_in(power_reg),
      .root_out   (pow_1)
  );

  always @(posedge clk) begin
    pow_2_reg[0] <= round_power(power_reg, power_shift[0]);
    for (stage = 1; stage < A2_DELAY; stage = stage + 1) begin
      pow_2_reg[stage] <= pow_2_reg[stage-1];
    end
  end

  // third and fourth powers
  wire [PW-1:0] pow_2 = pow_2_reg[A2_DELAY-1];
  wire signed [SQ_W-1:0] prod_3;
  wire signed [SQ_W-1:0] prod_4;
  reg [PW-1:0] pow_3_reg;
  reg [PW-1:0] pow_4_reg;
  reg [PW-1:0] early_1_reg[0:LATE_DELAY-1];
  reg [PW-1:0] early_2_reg[0:LATE_DELAY-1];

  hdfe_ne_mul u_prod_3 (
      .clk(clk),
      .a  ({1'b0, pow_2}),
      .b  ({1'b0, pow_1}),
      .p  (prod_3)
  );

  hdfe_ne_mul u_prod_4 (
      .clk(clk),
      .a  ({1'b0, pow_2}),
      .b  ({1'b0, pow_2}),
      .p  (prod_4)
  );

  always @(posedge clk) begin
    pow_3_reg      <= round_power(prod_3, power_shift[1]);
    pow_4_reg      <= round_power(prod_4, power_shift[2]);
    early_1_reg[0] <= pow_1;
    early_2_reg[0] <= pow_2;
    for (stage = 1; stage < LATE_DELAY; stage = stage + 1) begin
      early_1_reg[stage] <= early_1_reg[stage-1];
      early_2_reg[stage] <= early_2_reg[stage-1];
    end
  end

  // fifth to seventh powers
  wire [PW-1:0] pow_1_late = early_1_reg[LATE_DELAY-1];
  wire [PW-1:0] pow_2_late = early_2_reg[LATE_DELAY-1];
  wire signed [SQ_W-1:0] prod_5;
  wire signed [SQ_W-1:0] prod_6;
  wire signed [SQ_W-1:0] prod_7;
  reg [PW-1:0] pow_5_reg;
  reg [PW-1:0] pow_6_reg;
  reg [PW-1:0] pow_7_reg;
  reg [4*PW-1:0] low_reg[0:LATE_DELAY-1];

  hdfe_ne_mul u_prod_5 (
      .clk(clk),
      .a  ({1'b0, pow_4_reg}),
      .b  ({1'b0, pow_1_late}),
      .p  (prod_5)
  );

  hdfe_ne_mul u_prod_6 (
      .clk(clk),
      .a  ({1'b0, pow_4_reg}),
      .b  ({1'b0, pow_2_late}),
      .p  (prod_6)
  );

  hdfe_ne_mul u_prod_7 (
      .clk(clk),
      .a  ({1'b0, pow_4_reg}),
      .b  ({1'b0, pow_3_reg}),
      .p  (prod_7)
  );

  always @(posedge clk) begin
    pow_5_reg  <= round_power(prod_5, power_shift[3]);
    pow_6_reg  <= round_power(prod_6, power_shift[4]);
    pow_7_reg  <= round_power(prod_7, power_shift[5]);
    low_reg[0] <= {pow_4_reg, pow_3_reg, pow_2_late, pow_1_late};
    for (stage = 1; stage < LATE_DELAY; stage = stage + 1) begin
      low_reg[stage] <= low_reg[stage-1];
    end
  end

  // normalized sample delay
  reg [2*ZW-1:0] zn_reg[0:ZN_DELAY-1];

  always @(posedge clk) begin
    zn_reg[0] <= {zn_q_reg, zn_i_reg};
    for (stage = 1; stage < ZN_DELAY; stage = stage + 1) begin
      zn_reg[stage] <= zn_reg[stage-1];
    end
  end

  // window of the last eight samples
  localparam integer ENTRY_W = 2 * ZW + 7 * PW;

  reg [ENTRY_W-1:0] window_reg[0:TAPS-1];
  reg [31:0] target_reg[0:TARGET_TAP];
  reg [15:0] sample_reg;
  reg [15:0] count_reg;
  reg term_valid_reg;
  reg term_last_reg;

  wire shift_in = valid_reg[DEPTH-1];
  wire [ENTRY_W-1:0] entry = {
    pow_7_reg, pow_6_reg, pow_5_reg, low_reg[LATE_DELAY-1], zn_reg[ZN_DELAY-1]
  };

  always @(posedge clk) begin
    if (shift_in) begin
      window_reg[0] <= entry;
      target_reg[0] <= u_reg[DEPTH-1];
      for (stage = 1; stage < TAPS; stage = stage + 1) begin
        window_reg[stage] <= window_reg[stage-1];
      end
      for (stage = 1; stage <= TARGET_TAP; stage = stage + 1) begin
        target_reg[stage] <= target_reg[stage-1];
      end
    end
  end

  // sample index and terms of the pass
  wire is_term = (sample_reg >= FIRST_TERM);

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      sample_reg     <= 16'd0;
      count_reg      <= 16'd0;
      term_valid_reg <= 1'b0;
      term_last_reg  <= 1'b0;
    end else begin
      term_valid_reg <= shift_in && is_term;
      term_last_reg  <= shift_in && last_reg[DEPTH-1];
      if (pass_start) begin
        sample_reg <= 16'd0;
        count_reg  <= 16'd0;
      end else if (shift_in) begin
        if (sample_reg != 16'hffff) sample_reg <= sample_reg + 16'd1;
        if (is_term && count_reg != 16'hffff) count_reg <= count_reg + 16'd1;
      end
    end
  end

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_taps
      assign win_zn[tap*2*ZW+:2*ZW]  = window_reg[tap][2*ZW-1:0];
      assign win_pow[tap*7*PW+:7*PW] = window_reg[tap][ENTRY_W-1:2*ZW];
    end
  endgenerate

  assign win_u      = target_reg[TARGET_TAP];
  assign term_valid = term_valid_reg;
  assign term_last  = term_last_reg;
  assign term_count = count_reg;

endmodule
