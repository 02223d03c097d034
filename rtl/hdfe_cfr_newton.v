module hdfe_cfr_newton #(
    parameter SIDE_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              adv,
    input  wire              s_peak,
    input  wire [      15:0] s_u,
    input  wire [      15:0] s_y,
    input  wire [SIDE_W-1:0] s_side,
    output wire              m_peak,
    output wire [      15:0] m_u,
    output wire [      15:0] m_y,
    output wire [SIDE_W-1:0] m_side
);

  localparam DEPTH = 6;
  localparam [18:0] THREE_HALF_UP = 19'd98305;

  reg     [ DEPTH-1:0] peak_reg;
  reg     [      15:0] u_reg    [0:DEPTH-1];
  reg     [      15:0] y_reg    [0:DEPTH-1];
  reg     [SIDE_W-1:0] side_reg [0:DEPTH-1];

  reg     [      15:0] b_reg;
  reg     [      15:0] h_reg;
  reg     [      15:0] ynew_reg;
  wire    [      18:0] c_next;

  // product bits below the rounding bit are not needed, and B, H and the
  // new Y stay below 2^16 for every normalized power
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      31:0] a1_reg;
  reg     [      31:0] a2_reg;
  reg     [      31:0] a3_reg;
  wire    [      16:0] b_next;
  wire    [      18:0] h_sum;
  wire    [      16:0] y_next;
  /* verilator lint_on UNUSEDSIGNAL */

  integer              k;

  // rounded products of one step
  assign b_next = a1_reg[31:15] + {16'd0, a1_reg[14]};
  assign c_next = {1'b0, a2_reg[31:14]} + {18'd0, a2_reg[13]};
  assign h_sum  = THREE_HALF_UP - c_next;
  assign y_next = a3_reg[31:15] + {16'd0, a3_reg[14]};

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg <= {DEPTH{1'b0}};
    end else if (adv) begin
      peak_reg <= {peak_reg[DEPTH-2:0], s_peak};
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      u_reg[0]    <= s_u;
      y_reg[0]    <= s_y;
      side_reg[0] <= s_side;
      for (k = 1; k < DEPTH; k = k + 1) begin
        u_reg[k]    <= u_reg[k-1];
        y_reg[k]    <= y_reg[k-1];
        side_reg[k] <= side_reg[k-1];
      end
      a1_reg   <= s_u * s_y;
      b_reg    <= b_next[15:0];
      a2_reg   <= b_reg * y_reg[1];
      h_reg    <= h_sum[16:1];
      a3_reg   <= y_reg[3] * h_reg;
      ynew_reg <= y_next[15:0];
    end
  end

  assign m_peak = peak_reg[DEPTH-1];
  assign m_u = u_reg[DEPTH-1];
  assign m_y = ynew_reg;
  assign m_side = side_reg[DEPTH-1];

endmodule
