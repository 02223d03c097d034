`include "hdfe_defs.vh"

module hdfe_align_farrow (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      abort,
    input  wire                      coef_start,
    input  wire [              15:0] fraction,
    output wire                      coef_done,
    input  wire                      s_valid,
    input  wire [5*`HDFE_CPLX_W-1:0] s_taps,
    output wire                      m_valid,
    output wire [2*`HDFE_CPLX_W-1:0] m_data
);

  localparam integer TAPS = 4;
  localparam integer SAMPLE_W = `HDFE_SAMPLE_W;
  localparam integer COEF_W = 16;
  localparam integer NUM_W = 19;
  localparam integer PROD_W = SAMPLE_W + COEF_W - 1;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer THIRD_W = 14;
  localparam [THIRD_W-1:0] SIXTH = 14'd10923;
  localparam integer COEF_STAGES = 8;

  // branch polynomials at t
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COEF_STAGES-1:0] coef_stage_reg;
  reg [15:0] t_reg;
  reg [31:0] t_square_reg;
  reg [15:0] t2_reg;
  reg [31:0] t_cube_reg;
  reg [15:0] t3_reg;
  reg signed [NUM_W-1:0] part_m1_reg;
  reg signed [NUM_W-1:0] part_0_reg;
  reg signed [NUM_W-1:0] part_1_reg;
  reg signed [NUM_W-1:0] part_2_reg;
  reg signed [NUM_W-1:0] num_m1_reg;
  reg signed [NUM_W-1:0] num_0_reg;
  reg signed [NUM_W-1:0] num_1_reg;
  reg signed [NUM_W-1:0] num_2_reg;
  reg signed [31:0] sixth_m1_reg;
  reg signed [31:0] sixth_2_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [COEF_W-1:0] coef_reg[0:TAPS-1];

  wire signed [NUM_W-1:0] t_s = {{(NUM_W - 16) {1'b0}}, t_reg};
  wire signed [NUM_W-1:0] t2_s = {{(NUM_W - 16) {1'b0}}, t2_reg};
  wire signed [NUM_W-1:0] t3_s = {{(NUM_W - 16) {1'b0}}, t3_reg};
  // coefficients lie within 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NUM_W-1:0] round_0 = (num_0_reg + 19'sd4) >>> 3;
  wire signed [NUM_W-1:0] round_1 = (num_1_reg + 19'sd4) >>> 3;
  wire signed [31:0] round_m1 = (sixth_m1_reg + 32'sd131072) >>> 18;
  wire signed [31:0] round_2 = (sixth_2_reg + 32'sd131072) >>> 18;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [15:0] num_m1_cut = num_m1_reg[15:0];
  wire signed [15:0] num_2_cut = num_2_reg[15:0];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      coef_stage_reg <= {COEF_STAGES{1'b0}};
    end else begin
      coef_stage_reg <= {coef_stage_reg[COEF_STAGES-2:0], coef_start};
    end
  end

  integer tap;
  always @(posedge clk) begin
    if (!rst_n) begin
      t_reg        <= 16'd0;
      t_square_reg <= 32'd0;
      t2_reg       <= 16'd0;
      t_cube_reg   <= 32'd0;
      t3_reg       <= 16'd0;
      part_m1_reg  <= {NUM_W{1'b0}};
      part_0_reg   <= {NUM_W{1'b0}};
      part_1_reg   <= {NUM_W{1'b0}};
      part_2_reg   <= {NUM_W{1'b0}};
      num_m1_reg   <= {NUM_W{1'b0}};
      num_0_reg    <= {NUM_W{1'b0}};
      num_1_reg    <= {NUM_W{1'b0}};
      num_2_reg    <= {NUM_W{1'b0}};
      sixth_m1_reg <= 32'd0;
      sixth_2_reg  <= 32'd0;
      for (tap = 0; tap < TAPS; tap = tap + 1) coef_reg[tap] <= {COEF_W{1'b0}};
    end else begin
      if (coef_start) t_reg <= fraction;
      t_square_reg <= t_reg * t_reg;
      t2_reg       <= t_square_reg[31:16] + {15'd0, t_square_reg[15]};
      t_cube_reg   <= t2_reg * t_reg;
      t3_reg       <= t_cube_reg[31:16] + {15'd0, t_cube_reg[15]};
      part_m1_reg  <= (t2_s <<< 1) + t2_s - t3_s;
      part_0_reg   <= t3_s - (t2_s <<< 1);
      part_1_reg   <= t2_s - t3_s;
      part_2_reg   <= t3_s - t_s;
      num_m1_reg   <= part_m1_reg - (t_s <<< 1);
      num_0_reg    <= part_0_reg - t_s + 19'sd131072;
      num_1_reg    <= part_1_reg + (t_s <<< 1);
      num_2_reg    <= part_2_reg;
      sixth_m1_reg <= num_m1_cut * $signed({1'b0, SIXTH});
      sixth_2_reg  <= num_2_cut * $signed({1'b0, SIXTH});
      if (coef_stage_reg[COEF_STAGES-1]) begin
        coef_reg[0] <= round_m1[COEF_W-1:0];
        coef_reg[1] <= round_0[COEF_W-1:0];
        coef_reg[2] <= round_1[COEF_W-1:0];
        coef_reg[3] <= round_2[COEF_W-1:0];
      end
    end
  end

  reg coef_done_reg;
  always @(posedge clk) begin
    if (!rst_n || abort) coef_done_reg <= 1'b0;
    else coef_done_reg <= coef_stage_reg[COEF_STAGES-1];
  end

  assign coef_done = coef_done_reg;

  // two-lane filter: lane 0 uses taps 0 to 3, lane 1 taps 1 to 4
  reg [3:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) valid_reg <= 4'd0;
    else valid_reg <= {valid_reg[2:0], s_valid};
  end

  genvar lane;
  genvar part;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      for (part = 0; part < 2; part = part + 1) begin : g_part
        reg signed [ PROD_W-1:0] prod_reg [0:TAPS-1];
        reg signed [PROD_W:0]    pair_reg [0:1];
        reg signed [ SUM_W-1:0] sum_reg;
        reg signed [SAMPLE_W-1:0] out_reg;

        wire signed [SUM_W-1:0] half = sum_reg >>> 13;
        wire signed [SAMPLE_W+1:0] low = half[SAMPLE_W+1:0];
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [SAMPLE_W+1:0] rounded = (low + 18'sd1) >>> 1;
        /* verilator lint_on UNUSEDSIGNAL */

        integer k;
        always @(posedge clk) begin
          if (!rst_n) begin
            for (k = 0; k < TAPS; k = k + 1) prod_reg[k] <= {PROD_W{1'b0}};
            pair_reg[0] <= {(PROD_W + 1) {1'b0}};
            pair_reg[1] <= {(PROD_W + 1) {1'b0}};
            sum_reg     <= {SUM_W{1'b0}};
            out_reg     <= {SAMPLE_W{1'b0}};
          end else begin
            for (k = 0; k < TAPS; k = k + 1)
            prod_reg[k] <= $signed(
                s_taps[(lane+k)*`HDFE_CPLX_W+part*SAMPLE_W+:SAMPLE_W]
            ) * coef_reg[k];
            pair_reg[0] <= prod_reg[0] + prod_reg[1];
            pair_reg[1] <= prod_reg[2] + prod_reg[3];
            sum_reg     <= pair_reg[0] + pair_reg[1];
            if (half > 33'sd65534) out_reg <= 16'sd32767;
            else if (half < -33'sd65537) out_reg <= -16'sd32768;
            else out_reg <= rounded[SAMPLE_W-1:0];
          end
        end

        assign m_data[lane*`HDFE_CPLX_W+part*SAMPLE_W+:SAMPLE_W] = out_reg;
      end
    end
  endgenerate

  assign m_valid = valid_reg[3];

endmodule
