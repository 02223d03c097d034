`include "hdfe_defs.vh"

module hdfe_solver_cmac #(
    parameter TAG_W = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    input  wire                         in_valid,
    input  wire                         conj,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] a,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] b,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] c,
    input  wire [            TAG_W-1:0] in_tag,
    output wire                         busy,
    output wire                         out_valid,
    output wire [`HDFE_MAT_ENTRY_W-1:0] result,
    output wire [            TAG_W-1:0] out_tag
);

  localparam FP_W = `HDFE_FP_W;
  localparam MUL_LAT = `HDFE_FP_MUL_LAT;
  localparam ADD_LAT = `HDFE_FP_ADD_LAT;
  localparam LAT = MUL_LAT + 2 * ADD_LAT;

  wire            unit_rst_n = rst_n & ~flush;

  // the twin units keep step with u_mul_rr and u_add_re
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     4:0] twin_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // partial products
  wire            mul_valid;
  wire [FP_W-1:0] rr;
  wire [FP_W-1:0] ii;
  wire [FP_W-1:0] ri;
  wire [FP_W-1:0] ir;

  hdfe_fp_mul u_mul_rr (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (in_valid),
      .a        (a[FP_W-1:0]),
      .b        (b[FP_W-1:0]),
      .out_valid(mul_valid),
      .product  (rr)
  );

  hdfe_fp_mul u_mul_ii (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (in_valid),
      .a        (a[2*FP_W-1:FP_W]),
      .b        (b[2*FP_W-1:FP_W]),
      .out_valid(twin_valid[0]),
      .product  (ii)
  );

  hdfe_fp_mul u_mul_ri (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (in_valid),
      .a        (a[FP_W-1:0]),
      .b        (b[2*FP_W-1:FP_W]),
      .out_valid(twin_valid[1]),
      .product  (ri)
  );

  hdfe_fp_mul u_mul_ir (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (in_valid),
      .a        (a[2*FP_W-1:FP_W]),
      .b        (b[FP_W-1:0]),
      .out_valid(twin_valid[2]),
      .product  (ir)
  );

  // addend and conjugate select ride beside the units
  reg [MUL_LAT-1:0] conj_pipe_reg;
  reg [`HDFE_MAT_ENTRY_W-1:0] c_pipe_reg[0:MUL_LAT+ADD_LAT-1];
  reg [TAG_W-1:0] tag_pipe_reg[0:LAT-1];
  integer stage;

  always @(posedge clk) begin
    conj_pipe_reg   <= {conj_pipe_reg[MUL_LAT-2:0], conj};
    c_pipe_reg[0]   <= c;
    tag_pipe_reg[0] <= in_tag;
    for (stage = 1; stage < MUL_LAT + ADD_LAT; stage = stage + 1) begin
      c_pipe_reg[stage] <= c_pipe_reg[stage-1];
    end
    for (stage = 1; stage < LAT; stage = stage + 1) begin
      tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
    end
  end

  // product of conj(a) or a with b
  wire            conj_late = conj_pipe_reg[MUL_LAT-1];
  wire            prod_valid;
  wire [FP_W-1:0] prod_re;
  wire [FP_W-1:0] prod_im;

  hdfe_fp_add u_add_re (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (mul_valid),
      .a        (rr),
      .b        ({ii[FP_W-1] ^ ~conj_late, ii[FP_W-2:0]}),
      .out_valid(prod_valid),
      .sum      (prod_re)
  );

  hdfe_fp_add u_add_im (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (mul_valid),
      .a        (ri),
      .b        ({ir[FP_W-1] ^ conj_late, ir[FP_W-2:0]}),
      .out_valid(twin_valid[3]),
      .sum      (prod_im)
  );

  // subtract from the addend
  wire [`HDFE_MAT_ENTRY_W-1:0] c_late = c_pipe_reg[MUL_LAT+ADD_LAT-1];

  hdfe_fp_add u_sub_re (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (prod_valid),
      .a        (c_late[FP_W-1:0]),
      .b        ({~prod_re[FP_W-1], prod_re[FP_W-2:0]}),
      .out_valid(out_valid),
      .sum      (result[FP_W-1:0])
  );

  hdfe_fp_add u_sub_im (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (prod_valid),
      .a        (c_late[2*FP_W-1:FP_W]),
      .b        ({~prod_im[FP_W-1], prod_im[FP_W-2:0]}),
      .out_valid(twin_valid[4]),
      .sum      (result[2*FP_W-1:FP_W])
  );

  // operations in flight
  reg [LAT-1:0] live_reg;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      live_reg <= {LAT{1'b0}};
    end else begin
      live_reg <= {live_reg[LAT-2:0], in_valid};
    end
  end

  assign busy    = |live_reg;
  assign out_tag = tag_pipe_reg[LAT-1];

endmodule
