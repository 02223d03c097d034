`include "hdfe_defs.vh"

module hdfe_cfr_excess (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        adv,
    input  wire                        s_peak,
    input  wire [                15:0] s_y,
    input  wire [                 3:0] s_shift,
    input  wire [  `HDFE_SAMPLE_W-1:0] s_thresh,
    input  wire [    `HDFE_CPLX_W-1:0] s_data,
    input  wire                        s_bank,
    input  wire [`HDFE_CFR_HALF_W-1:0] s_half,
    output wire                        m_peak,
    output wire [    `HDFE_CPLX_W-1:0] m_excess,
    output wire                        m_bank,
    output wire [                 7:0] m_first,
    output wire [                 7:0] m_last
);

  localparam SW = `HDFE_SAMPLE_W;
  localparam HW = `HDFE_CFR_HALF_W;
  localparam integer CENTRE_TAP = `HDFE_PULSE_CENTRE;
  localparam integer LAST_TAP = `HDFE_PULSE_TAPS - 1;
  localparam [HW-1:0] CENTRE = CENTRE_TAP[HW-1:0];
  localparam [HW-1:0] LAST_UNCLIPPED = LAST_TAP[HW-1:0] - CENTRE;

  reg         [     4:0] peak_reg;

  reg         [    31:0] q21_reg;
  reg         [     3:0] shift21_reg;
  reg         [2*SW-1:0] x21_reg;
  reg                    bank21_reg;
  reg         [  HW-1:0] half21_reg;

  reg         [    32:0] r22_reg;
  reg         [2*SW-1:0] x22_reg;
  reg                    bank22_reg;
  reg         [  HW-1:0] half22_reg;

  reg         [    14:0] g23_reg;
  reg         [2*SW-1:0] x23_reg;
  reg                    bank23_reg;
  reg         [  HW-1:0] half23_reg;

  // bits below the rounding bit are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [    31:0] pi24_reg;
  reg signed  [    31:0] pq24_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                    bank24_reg;
  reg         [     7:0] first24_reg;
  reg         [     7:0] last24_reg;

  reg         [  SW-1:0] ei25_reg;
  reg         [  SW-1:0] eq25_reg;
  reg                    bank25_reg;
  reg         [     7:0] first25_reg;
  reg         [     7:0] last25_reg;

  wire        [    32:0] r_next;
  wire        [    16:0] k_round;
  wire        [    14:0] g_diff;
  wire        [    14:0] g_next;
  wire signed [  SW-1:0] x_i;
  wire signed [  SW-1:0] x_q;
  wire signed [  SW-1:0] g_signed;
  wire signed [    31:0] pi_next;
  wire signed [    31:0] pq_next;
  wire        [  SW-1:0] ei_next;
  wire        [  SW-1:0] eq_next;
  wire        [     7:0] first_next;
  wire        [     7:0] last_next;

  // T / |x|, one extra bit kept for rounding
  assign r_next = {q21_reg, 1'b0} >> shift21_reg;

  // G = 1 - T / |x|, clamped to 0 and 32767
  assign k_round = {1'b0, r22_reg[16:1]} + {16'd0, r22_reg[0]};
  assign g_diff = 15'd0 - k_round[14:0];
  assign g_next = (r22_reg[32:17] != 16'd0 || k_round[16:15] != 2'b00) ? 15'd0 :
                  (k_round == 17'd0) ? 15'h7fff : g_diff;

  // excess and tap range
  assign x_i = x23_reg[SW-1:0];
  assign x_q = x23_reg[2*SW-1:SW];
  assign g_signed = {1'b0, g23_reg};
  assign pi_next = x_i * g_signed;
  assign pq_next = x_q * g_signed;
  assign first_next = (half23_reg >= CENTRE) ? 8'd0 : CENTRE - half23_reg;
  assign last_next = (half23_reg >= LAST_UNCLIPPED) ? 8'd255 : CENTRE + half23_reg;

  // |x G| stays below 2^30, so bit 30 carries the sign
  assign ei_next = pi24_reg[30:15] + {{(SW - 1) {1'b0}}, pi24_reg[14]};
  assign eq_next = pq24_reg[30:15] + {{(SW - 1) {1'b0}}, pq24_reg[14]};

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg <= 5'd0;
    end else if (adv) begin
      peak_reg <= {peak_reg[3:0], s_peak};
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      q21_reg     <= s_thresh * s_y;
      shift21_reg <= s_shift;
      x21_reg     <= s_data;
      bank21_reg  <= s_bank;
      half21_reg  <= s_half;

      r22_reg     <= r_next;
      x22_reg     <= x21_reg;
      bank22_reg  <= bank21_reg;
      half22_reg  <= half21_reg;

      g23_reg     <= g_next;
      x23_reg     <= x22_reg;
      bank23_reg  <= bank22_reg;
      half23_reg  <= half22_reg;

      pi24_reg    <= pi_next;
      pq24_reg    <= pq_next;
      bank24_reg  <= bank23_reg;
      first24_reg <= first_next;
      last24_reg  <= last_next;

      ei25_reg    <= ei_next;
      eq25_reg    <= eq_next;
      bank25_reg  <= bank24_reg;
      first25_reg <= first24_reg;
      last25_reg  <= last24_reg;
    end
  end

  assign m_peak   = peak_reg[4];
  assign m_excess = {eq25_reg, ei25_reg};
  assign m_bank   = bank25_reg;
  assign m_first  = first25_reg;
  assign m_last   = last25_reg;

endmodule
