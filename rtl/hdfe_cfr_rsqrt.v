module hdfe_cfr_rsqrt #(
    parameter SIDE_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              adv,
    input  wire              s_peak,
    input  wire [      31:0] s_power,
    input  wire [SIDE_W-1:0] s_side,
    output wire              m_peak,
    output wire [      15:0] m_y,
    output wire [       3:0] m_shift,
    output wire [SIDE_W-1:0] m_side
);

  localparam CARRY_W = SIDE_W + 4;

  reg                peak6_reg;
  reg  [       31:0] power6_reg;
  reg  [        4:0] norm6_reg;
  reg  [        3:0] shift6_reg;
  reg  [ SIDE_W-1:0] side6_reg;

  reg                peak7_reg;
  reg  [       15:0] u7_reg;
  reg  [        3:0] shift7_reg;
  reg  [ SIDE_W-1:0] side7_reg;

  reg                peak8_reg;
  reg  [       15:0] u8_reg;
  reg  [       15:0] y8_reg;
  reg  [        3:0] shift8_reg;
  reg  [ SIDE_W-1:0] side8_reg;

  wire [        3:0] half_shift;
  wire [        4:0] norm;
  // bits below the rounding bit of U are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       31:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       16:0] u_round;
  wire [       15:0] u_next;

  wire               step1_peak;
  wire [       15:0] step1_u;
  wire [       15:0] step1_y;
  wire [CARRY_W-1:0] step1_side;
  wire               step2_peak;
  // U is not needed after the last step
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       15:0] step2_u;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       15:0] step2_y;
  wire [CARRY_W-1:0] step2_side;

  // half the even left shift that brings bit 31 or 30 to one
  function [3:0] pair_zeros;
    input [31:0] value;
    integer b;
    begin
      pair_zeros = 4'd15;
      for (b = 0; b < 16; b = b + 1) begin
        if (value[2*b] | value[2*b+1]) begin
          pair_zeros = 4'd15 - b[3:0];
        end
      end
    end
  endfunction

  // seed(i) = round(16384 * sqrt(64 / (i + 0.5))) for i = 16 to 63
  function [15:0] seed;
    input [5:0] index;
    begin
      case (index)
        6'd16:   seed = 16'd32268;
        6'd17:   seed = 16'd31332;
        6'd18:   seed = 16'd30474;
        6'd19:   seed = 16'd29682;
        6'd20:   seed = 16'd28949;
        6'd21:   seed = 16'd28268;
        6'd22:   seed = 16'd27632;
        6'd23:   seed = 16'd27038;
        6'd24:   seed = 16'd26481;
        6'd25:   seed = 16'd25956;
        6'd26:   seed = 16'd25462;
        6'd27:   seed = 16'd24994;
        6'd28:   seed = 16'd24552;
        6'd29:   seed = 16'd24132;
        6'd30:   seed = 16'd23733;
        6'd31:   seed = 16'd23354;
        6'd32:   seed = 16'd22992;
        6'd33:   seed = 16'd22646;
        6'd34:   seed = 16'd22315;
        6'd35:   seed = 16'd21999;
        6'd36:   seed = 16'd21695;
        6'd37:   seed = 16'd21404;
        6'd38:   seed = 16'd21124;
        6'd39:   seed = 16'd20855;
        6'd40:   seed = 16'd20596;
        6'd41:   seed = 16'd20346;
        6'd42:   seed = 16'd20106;
        6'd43:   seed = 16'd19873;
        6'd44:   seed = 16'd19649;
        6'd45:   seed = 16'd19431;
        6'd46:   seed = 16'd19221;
        6'd47:   seed = 16'd19018;
        6'd48:   seed = 16'd18821;
        6'd49:   seed = 16'd18630;
        6'd50:   seed = 16'd18444;
        6'd51:   seed = 16'd18264;
        6'd52:   seed = 16'd18090;
        6'd53:   seed = 16'd17920;
        6'd54:   seed = 16'd17755;
        6'd55:   seed = 16'd17594;
        6'd56:   seed = 16'd17438;
        6'd57:   seed = 16'd17285;
        6'd58:   seed = 16'd17137;
        6'd59:   seed = 16'd16992;
        6'd60:   seed = 16'd16851;
        6'd61:   seed = 16'd16714;
        6'd62:   seed = 16'd16579;
        6'd63:   seed = 16'd16448;
        // below 16 only for powers that are not peaks
        default: seed = 16'd32768;
      endcase
    end
  endfunction

  // even normalization shift
  assign half_shift = pair_zeros(s_power);
  assign norm = {half_shift, 1'b0};

  assign normalized = power6_reg << norm6_reg;
  assign u_round = {1'b0, normalized[31:16]} + {16'd0, normalized[15]};
  assign u_next = u_round[16] ? 16'hffff : u_round[15:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      peak6_reg <= 1'b0;
      peak7_reg <= 1'b0;
      peak8_reg <= 1'b0;
    end else if (adv) begin
      peak6_reg <= s_peak;
      peak7_reg <= peak6_reg;
      peak8_reg <= peak7_reg;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      power6_reg <= s_power;
      norm6_reg  <= norm;
      shift6_reg <= 4'd15 - half_shift;
      side6_reg  <= s_side;

      u7_reg     <= u_next;
      shift7_reg <= shift6_reg;
      side7_reg  <= side6_reg;

      u8_reg     <= u7_reg;
      y8_reg     <= seed(u7_reg[15:10]);
      shift8_reg <= shift7_reg;
      side8_reg  <= side7_reg;
    end
  end

  // two newton steps
  hdfe_cfr_newton #(
      .SIDE_W(CARRY_W)
  ) u_step1 (
      .clk   (clk),
      .rst_n (rst_n),
      .adv   (adv),
      .s_peak(peak8_reg),
      .s_u   (u8_reg),
      .s_y   (y8_reg),
      .s_side({shift8_reg, side8_reg}),
      .m_peak(step1_peak),
      .m_u   (step1_u),
      .m_y   (step1_y),
      .m_side(step1_side)
  );

  hdfe_cfr_newton #(
      .SIDE_W(CARRY_W)
  ) u_step2 (
      .clk   (clk),
      .rst_n (rst_n),
      .adv   (adv),
      .s_peak(step1_peak),
      .s_u   (step1_u),
      .s_y   (step1_y),
      .s_side(step1_side),
      .m_peak(step2_peak),
      .m_u   (step2_u),
      .m_y   (step2_y),
      .m_side(step2_side)
  );

  assign m_peak = step2_peak;
  assign m_y = step2_y;
  assign m_shift = step2_side[CARRY_W-1:SIDE_W];
  assign m_side = step2_side[SIDE_W-1:0];

endmodule
