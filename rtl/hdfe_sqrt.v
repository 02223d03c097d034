module hdfe_sqrt #(
    parameter integer RAD_W = 32,
    parameter integer OUT_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             adv,
    input  wire [RAD_W-1:0] radicand_in,
    output wire [OUT_W-1:0] root_out
);

  localparam integer ROOT_W = RAD_W / 2;
  localparam integer STAGES = ROOT_W / 2;
  localparam integer REM_W = ROOT_W + 1;
  localparam [ROOT_W-1:0] ROOT_MAX = {{(ROOT_W - OUT_W) {1'b0}}, {OUT_W{1'b1}}};

  // restoring square root, two result bits a stage
  // the remainder never exceeds twice the root, so the top two bits of each
  // step result are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAD_W-1:0] radicand[0:STAGES];
  wire [REM_W-1:0] remainder[0:STAGES];
  wire [ROOT_W-1:0] root[0:STAGES];

  assign radicand[0]  = radicand_in;
  assign remainder[0] = {REM_W{1'b0}};
  assign root[0]      = {ROOT_W{1'b0}};

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_sqrt
      reg  [ RAD_W-1:0] radicand_reg;
      reg  [ REM_W-1:0] remainder_reg;
      reg  [ROOT_W-1:0] root_reg;

      wire [ REM_W+1:0] acc_a = {remainder[stage], radicand[stage][RAD_W-1-:2]};
      wire [ REM_W+1:0] trial_a = {1'b0, root[stage], 2'b01};
      wire              take_a = (acc_a >= trial_a);
      wire [ REM_W+1:0] rem_a = take_a ? (acc_a - trial_a) : acc_a;
      wire [ROOT_W-1:0] root_a = {root[stage][ROOT_W-2:0], take_a};

      wire [ REM_W+1:0] acc_b = {rem_a[REM_W-1:0], radicand[stage][RAD_W-3-:2]};
      wire [ REM_W+1:0] trial_b = {1'b0, root_a, 2'b01};
      wire              take_b = (acc_b >= trial_b);
      wire [ REM_W+1:0] rem_b = take_b ? (acc_b - trial_b) : acc_b;
      wire [ROOT_W-1:0] root_b = {root_a[ROOT_W-2:0], take_b};

      always @(posedge clk) begin
        if (!rst_n) begin
          radicand_reg  <= {RAD_W{1'b0}};
          remainder_reg <= {REM_W{1'b0}};
          root_reg      <= {ROOT_W{1'b0}};
        end else if (adv) begin
          radicand_reg  <= {radicand[stage][RAD_W-5:0], 4'b0000};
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

  // round to nearest, then clamp
  wire round_up = ({1'b0, remainder[STAGES]} > {2'b00, root[STAGES]});
  wire [ROOT_W:0] rounded = {1'b0, root[STAGES]} + {{ROOT_W{1'b0}}, round_up};

  reg [OUT_W-1:0] root_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      root_reg <= {OUT_W{1'b0}};
    end else if (adv) begin
      root_reg <= (rounded > {1'b0, ROOT_MAX}) ? ROOT_MAX[OUT_W-1:0] : rounded[OUT_W-1:0];
    end
  end

  assign root_out = root_reg;

endmodule
