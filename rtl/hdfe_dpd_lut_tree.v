module hdfe_dpd_lut_tree #(
    parameter integer LEVELS = 4,
    parameter integer LEAF_W = 33
) (
    input  wire                          clk,
    input  wire                          adv,
    input  wire [(1<<LEVELS)*LEAF_W-1:0] s_leaf,
    output wire [     LEAF_W+LEVELS-1:0] m_sum
);

  genvar level;
  genvar node;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = 1 << (LEVELS - level - 1);
      localparam integer IN_W = LEAF_W + level;
      localparam integer OUT_W = IN_W + 1;

      wire [2*NODES*IN_W-1:0] operand;
      reg  [       OUT_W-1:0] sum_reg [0:NODES-1];

      if (level == 0) begin : g_first
        assign operand = s_leaf;
      end else begin : g_next
        for (node = 0; node < 2 * NODES; node = node + 1) begin : g_node
          assign operand[node*IN_W+:IN_W] = g_level[level-1].sum_reg[node];
        end
      end

      for (node = 0; node < NODES; node = node + 1) begin : g_add
        wire [IN_W-1:0] left = operand[2*node*IN_W+:IN_W];
        wire [IN_W-1:0] right = operand[(2*node+1)*IN_W+:IN_W];

        always @(posedge clk) begin
          if (adv) begin
            sum_reg[node] <= {left[IN_W-1], left} + {right[IN_W-1], right};
          end
        end
      end
    end
  endgenerate

  assign m_sum = g_level[LEVELS-1].sum_reg[0];

endmodule
