`include "hdfe_defs.vh"

module tb_fp;

  localparam int MAX_OPS = 1 << 20;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic [31:0] a;
  logic [31:0] b;
  logic add_valid;
  logic mul_valid;
  logic [31:0] sum;
  logic [31:0] product;

  logic [63:0] ops[MAX_OPS];
  string dir;
  int count;
  int issued;
  int added;
  int multiplied;
  int cycle;
  int issue_cycle[MAX_OPS];
  int out_file;
  int gap;

  hdfe_fp_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .out_valid(add_valid),
      .sum      (sum)
  );

  hdfe_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .out_valid(mul_valid),
      .product  (product)
  );

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // results must come out exactly the stated latency after their operands
  always @(posedge clk) begin
    if (rst_n && add_valid) begin
      if (cycle - issue_cycle[added] != `HDFE_FP_ADD_LAT)
        $fatal(1, "add latency %0d", cycle - issue_cycle[added]);
      $fdisplay(out_file, "a %08x", sum);
      added <= added + 1;
    end
    if (rst_n && mul_valid) begin
      if (cycle - issue_cycle[multiplied] != `HDFE_FP_MUL_LAT) $fatal(1, "mul latency");
      $fdisplay(out_file, "m %08x", product);
      multiplied <= multiplied + 1;
    end
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("count=%d", count)) $fatal(1, "no +count");
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    $readmemh({dir, "/ops.hex"}, ops, 0, count - 1);
    out_file = $fopen({dir, "/out.txt"}, "w");
    cycle = 0;
    added = 0;
    multiplied = 0;
    issued = 0;
    in_valid = 1'b0;
    a = $urandom;
    b = $urandom;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    while (issued < count) begin
      in_valid = ($urandom % 100) >= gap;
      a = in_valid ? ops[issued][63:32] : $urandom;
      b = in_valid ? ops[issued][31:0] : $urandom;
      if (in_valid) issue_cycle[issued] = cycle;
      @(negedge clk);
      if (in_valid) issued++;
    end
    in_valid = 1'b0;
    repeat (10) @(negedge clk);
    if (added != count || multiplied != count) $fatal(1, "lost results %0d %0d", added, multiplied);
    $fclose(out_file);
    $display("TB_FP PASS");
    $finish;
  end

endmodule
