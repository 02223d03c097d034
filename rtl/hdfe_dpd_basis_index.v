`include "hdfe_defs.vh"

module hdfe_dpd_basis_index (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          adv,
    input  wire [                    `HDFE_SAMPLE_W-1:0] s_mag,
    input  wire [                 `HDFE_DPD_SCALE_W-1:0] scale,
    output wire [`HDFE_LUT_INDEX_W+`HDFE_LUT_FRAC_W-1:0] m_index
);

  localparam integer INDEX_W = `HDFE_LUT_INDEX_W + `HDFE_LUT_FRAC_W;
  localparam integer PRODUCT_W = `HDFE_SAMPLE_W + `HDFE_DPD_SCALE_W;
  localparam integer SHIFT = 13;
  localparam integer SHIFTED_W = PRODUCT_W - SHIFT + 2;

  // the low product bits only decide the rounding, which needs bit 12 alone
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] product_reg;
  reg [INDEX_W-1:0] index_reg;

  // round half up, then clamp to the last entry
  wire [SHIFTED_W-1:0] halves = {1'b0, product_reg[PRODUCT_W-1:SHIFT-1]} + {{(SHIFTED_W - 1) {1'b0}}, 1'b1};
  wire [SHIFTED_W-2:0] rounded = halves[SHIFTED_W-1:1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire overflow = |rounded[SHIFTED_W-2:INDEX_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      product_reg <= {PRODUCT_W{1'b0}};
      index_reg   <= {INDEX_W{1'b0}};
    end else if (adv) begin
      product_reg <= s_mag * scale;
      index_reg   <= overflow ? {INDEX_W{1'b1}} : rounded[INDEX_W-1:0];
    end
  end

  assign m_index = index_reg;

endmodule
