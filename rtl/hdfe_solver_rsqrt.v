`include "hdfe_defs.vh"

module hdfe_solver_rsqrt (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    input  wire                  start,
    input  wire [`HDFE_FP_W-1:0] x,
    output wire                  done,
    output wire [`HDFE_FP_W-1:0] y
);

  localparam FP_W = `HDFE_FP_W;
  localparam STEPS = 8;
  localparam [FP_W-1:0] THREE_HALVES = 32'h3fc00000;

  // step order within one Newton iteration, h y before the second y so that
  // no product leaves the normal range for any pivot from 2^-125 up
  localparam [1:0] OP_HALF = 2'd0;
  localparam [1:0] OP_SQUARE = 2'd1;
  localparam [1:0] OP_DIFF = 2'd2;
  localparam [1:0] OP_UPDATE = 2'd3;

  // seed(i) = round(256 * (v - 1)), k = i mod 64, m = 1 + (k + 0.5) / 64,
  // v = 2 / sqrt(m) for i < 64 and v = sqrt(2 / m) for i >= 64
  function [7:0] seed;
    input [6:0] index;
    begin
      case (index)
        7'd0: seed = 8'd254;
        7'd1: seed = 8'd250;
        7'd2: seed = 8'd246;
        7'd3: seed = 8'd243;
        7'd4: seed = 8'd239;
        7'd5: seed = 8'd235;
        7'd6: seed = 8'd232;
        7'd7: seed = 8'd228;
        7'd8: seed = 8'd225;
        7'd9: seed = 8'd222;
        7'd10: seed = 8'd219;
        7'd11: seed = 8'd215;
        7'd12: seed = 8'd212;
        7'd13: seed = 8'd209;
        7'd14: seed = 8'd206;
        7'd15: seed = 8'd203;
        7'd16: seed = 8'd201;
        7'd17: seed = 8'd198;
        7'd18: seed = 8'd195;
        7'd19: seed = 8'd192;
        7'd20: seed = 8'd190;
        7'd21: seed = 8'd187;
        7'd22: seed = 8'd184;
        7'd23: seed = 8'd182;
        7'd24: seed = 8'd179;
        7'd25: seed = 8'd177;
        7'd26: seed = 8'd175;
        7'd27: seed = 8'd172;
        7'd28: seed = 8'd170;
        7'd29: seed = 8'd168;
        7'd30: seed = 8'd165;
        7'd31: seed = 8'd163;
        7'd32: seed = 8'd161;
        7'd33: seed = 8'd159;
        7'd34: seed = 8'd157;
        7'd35: seed = 8'd155;
        7'd36: seed = 8'd153;
        7'd37: seed = 8'd151;
        7'd38: seed = 8'd149;
        7'd39: seed = 8'd147;
        7'd40: seed = 8'd145;
        7'd41: seed = 8'd143;
        7'd42: seed = 8'd141;
        7'd43: seed = 8'd139;
        7'd44: seed = 8'd137;
        7'd45: seed = 8'd135;
        7'd46: seed = 8'd134;
        7'd47: seed = 8'd132;
        7'd48: seed = 8'd130;
        7'd49: seed = 8'd128;
        7'd50: seed = 8'd127;
        7'd51: seed = 8'd125;
        7'd52: seed = 8'd123;
        7'd53: seed = 8'd122;
        7'd54: seed = 8'd120;
        7'd55: seed = 8'd119;
        7'd56: seed = 8'd117;
        7'd57: seed = 8'd116;
        7'd58: seed = 8'd114;
        7'd59: seed = 8'd113;
        7'd60: seed = 8'd111;
        7'd61: seed = 8'd110;
        7'd62: seed = 8'd108;
        7'd63: seed = 8'd107;
        7'd64: seed = 8'd105;
        7'd65: seed = 8'd102;
        7'd66: seed = 8'd99;
        7'd67: seed = 8'd97;
        7'd68: seed = 8'd94;
        7'd69: seed = 8'd91;
        7'd70: seed = 8'd89;
        7'd71: seed = 8'd87;
        7'd72: seed = 8'd84;
        7'd73: seed = 8'd82;
        7'd74: seed = 8'd80;
        7'd75: seed = 8'd77;
        7'd76: seed = 8'd75;
        7'd77: seed = 8'd73;
        7'd78: seed = 8'd71;
        7'd79: seed = 8'd69;
        7'd80: seed = 8'd67;
        7'd81: seed = 8'd65;
        7'd82: seed = 8'd63;
        7'd83: seed = 8'd61;
        7'd84: seed = 8'd59;
        7'd85: seed = 8'd57;
        7'd86: seed = 8'd55;
        7'd87: seed = 8'd54;
        7'd88: seed = 8'd52;
        7'd89: seed = 8'd50;
        7'd90: seed = 8'd48;
        7'd91: seed = 8'd47;
        7'd92: seed = 8'd45;
        7'd93: seed = 8'd44;
        7'd94: seed = 8'd42;
        7'd95: seed = 8'd40;
        7'd96: seed = 8'd39;
        7'd97: seed = 8'd37;
        7'd98: seed = 8'd36;
        7'd99: seed = 8'd34;
        7'd100: seed = 8'd33;
        7'd101: seed = 8'd31;
        7'd102: seed = 8'd30;
        7'd103: seed = 8'd29;
        7'd104: seed = 8'd27;
        7'd105: seed = 8'd26;
        7'd106: seed = 8'd25;
        7'd107: seed = 8'd23;
        7'd108: seed = 8'd22;
        7'd109: seed = 8'd21;
        7'd110: seed = 8'd20;
        7'd111: seed = 8'd18;
        7'd112: seed = 8'd17;
        7'd113: seed = 8'd16;
        7'd114: seed = 8'd15;
        7'd115: seed = 8'd13;
        7'd116: seed = 8'd12;
        7'd117: seed = 8'd11;
        7'd118: seed = 8'd10;
        7'd119: seed = 8'd9;
        7'd120: seed = 8'd8;
        7'd121: seed = 8'd7;
        7'd122: seed = 8'd6;
        7'd123: seed = 8'd5;
        7'd124: seed = 8'd4;
        7'd125: seed = 8'd3;
        7'd126: seed = 8'd2;
        7'd127: seed = 8'd1;
        default: seed = 8'd0;
      endcase
    end
  endfunction

  wire            unit_rst_n = rst_n & ~flush;

  reg             busy_reg;
  reg             wait_reg;
  reg             done_reg;
  reg  [     2:0] step_reg;
  reg  [FP_W-1:0] half_reg;
  reg  [FP_W-1:0] y_reg;
  reg  [FP_W-1:0] t_reg;

  wire [     1:0] op = step_reg[1:0];
  wire            issue = busy_reg & ~wait_reg;
  wire            mul_valid;
  wire            add_valid;
  wire [FP_W-1:0] product;
  wire [FP_W-1:0] sum;
  reg  [FP_W-1:0] mul_a;
  reg  [FP_W-1:0] mul_b;

  always @(*) begin
    case (op)
      OP_HALF: begin
        mul_a = half_reg;
        mul_b = y_reg;
      end
      OP_SQUARE: begin
        mul_a = t_reg;
        mul_b = y_reg;
      end
      default: begin
        mul_a = y_reg;
        mul_b = t_reg;
      end
    endcase
  end

  hdfe_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (issue & (op != OP_DIFF)),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_valid),
      .product  (product)
  );

  hdfe_fp_add u_add (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (issue & (op == OP_DIFF)),
      .a        (THREE_HALVES),
      .b        ({~t_reg[FP_W-1], t_reg[FP_W-2:0]}),
      .out_valid(add_valid),
      .sum      (sum)
  );

  // seed from the exponent parity and the top mantissa bits
  wire [7:0] x_exp = x[30:23];
  wire [8:0] x_scale = {1'b0, x_exp} - 9'd127;
  wire [7:0] seed_exp = 8'd126 - x_scale[8:1];

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      busy_reg <= 1'b0;
      wait_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= 3'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg <= 1'b1;
        wait_reg <= 1'b0;
        step_reg <= 3'd0;
      end else if (issue) begin
        wait_reg <= 1'b1;
      end else if (busy_reg && (mul_valid || add_valid)) begin
        wait_reg <= 1'b0;
        step_reg <= step_reg + 3'd1;
        if (step_reg == STEPS[2:0] - 3'd1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      half_reg <= {x[FP_W-1], x_exp - 8'd1, x[22:0]};
      y_reg    <= {1'b0, seed_exp, seed({x_scale[0], x[22:17]}), 15'd0};
    end else if (mul_valid && op == OP_UPDATE) begin
      y_reg <= product;
    end
    if (mul_valid && op != OP_UPDATE) begin
      t_reg <= product;
    end else if (add_valid) begin
      t_reg <= sum;
    end
  end

  assign done = done_reg;
  assign y    = y_reg;

endmodule
