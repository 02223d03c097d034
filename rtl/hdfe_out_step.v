module hdfe_out_step (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        adv,
    input  wire [15:0] ramp_len,
    output wire [32:0] step,
    output wire        step_ready
);

  localparam integer LEN_W = 16;
  localparam integer QUOT_W = 32;
  localparam integer STEP_W = 33;
  localparam [5:0] ROUNDS = 6'd32;
  localparam [STEP_W-1:0] STEP_RESET = 33'h0_0400_0000;

  // a zero length ramps in one sample
  wire [LEN_W-1:0] divisor = (ramp_len == {LEN_W{1'b0}}) ? {{(LEN_W - 1) {1'b0}}, 1'b1} : ramp_len;

  reg [LEN_W-1:0] divisor_reg;
  reg [LEN_W-1:0] rem_reg;
  reg [QUOT_W-1:0] quot_reg;
  reg [5:0] rounds_reg;
  reg [STEP_W-1:0] step_reg;
  reg ready_reg;

  // one quotient bit of (2^32 - 1) / divisor per advance
  wire [LEN_W:0] trial = {rem_reg, 1'b1};
  wire [LEN_W:0] trial_diff = trial - {1'b0, divisor_reg};
  wire take = !trial_diff[LEN_W];

  wire restart = (divisor != divisor_reg);
  wire running = (rounds_reg != 6'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      divisor_reg <= {LEN_W{1'b0}};
      rem_reg     <= {LEN_W{1'b0}};
      quot_reg    <= {QUOT_W{1'b0}};
      rounds_reg  <= 6'd0;
      step_reg    <= STEP_RESET;
      ready_reg   <= 1'b0;
    end else if (adv) begin
      if (restart) begin
        divisor_reg <= divisor;
        rem_reg     <= {LEN_W{1'b0}};
        quot_reg    <= {QUOT_W{1'b0}};
        rounds_reg  <= ROUNDS;
        ready_reg   <= 1'b0;
      end else if (running) begin
        rem_reg    <= take ? trial_diff[LEN_W-1:0] : trial[LEN_W-1:0];
        quot_reg   <= {quot_reg[QUOT_W-2:0], take};
        rounds_reg <= rounds_reg - 1'b1;
      end else if (!ready_reg) begin
        step_reg  <= {1'b0, quot_reg} + 1'b1;
        ready_reg <= 1'b1;
      end
    end
  end

  assign step       = step_reg;
  assign step_ready = ready_reg;

endmodule
