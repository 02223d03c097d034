`include "hdfe_defs.vh"

module tb_rsqrt;

  localparam int MAX_VALUES = 1 << 16;

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  logic start;
  logic [31:0] x;
  logic done;
  logic [31:0] y;

  logic [31:0] values[MAX_VALUES];
  string dir;
  int count;
  int out_file;
  int waited;

  hdfe_solver_rsqrt u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .x    (x),
      .done (done),
      .y    (y)
  );

  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("count=%d", count)) $fatal(1, "no +count");
    $readmemh({dir, "/x.hex"}, values, 0, count - 1);
    out_file = $fopen({dir, "/y.hex"}, "w");
    flush = 1'b0;
    start = 1'b0;
    x = $urandom;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int index = 0; index < count; index++) begin
      // every eighth value is first started and flushed part way
      if (index % 8 == 0) begin
        start <= 1'b1;
        x <= $urandom;
        @(posedge clk);
        start <= 1'b0;
        repeat ($urandom % 30) @(posedge clk);
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
      end
      start <= 1'b1;
      x <= values[index];
      @(posedge clk);
      start <= 1'b0;
      x <= $urandom;
      waited = 0;
      while (!done) begin
        @(posedge clk);
        waited++;
        if (waited > 200) $fatal(1, "no done");
      end
      $fdisplay(out_file, "%08x %0d", y, waited);
    end
    $fclose(out_file);
    $display("TB_RSQRT PASS");
    $finish;
  end

endmodule
