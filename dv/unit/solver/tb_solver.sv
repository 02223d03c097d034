`include "hdfe_defs.vh"

module tb_solver;

  localparam int K = `TB_NUM_COEF;
  localparam int WORDS = `HDFE_MAT_WORDS + `HDFE_COEF_WORDS;
  localparam int TIMEOUT = 400000;

  logic clk = 1'b0;
  logic rst_n;
  logic abort;
  logic start;
  logic done;
  logic refused;
  logic [`HDFE_SOLVE_REASON_W-1:0] reason;
  logic [31:0] delta;
  logic [31:0] pivot;
  logic [31:0] min_energy;
  logic [15:0] min_valid;
  logic mat_re;
  logic [`HDFE_MAT_ADDR_W-1:0] mat_raddr;
  logic [`HDFE_MAT_ENTRY_W-1:0] mat_rdata;
  logic mat_we;
  logic [`HDFE_MAT_ADDR_W-1:0] mat_waddr;
  logic [`HDFE_MAT_ENTRY_W-1:0] mat_wdata;
  logic [31:0] cycles;

  logic [`HDFE_MAT_ENTRY_W-1:0] mem[WORDS];
  string dir;
  int abort_at;
  int reset_instead;
  int writes;
  int out_file;
  int waited;
  bit aborted;

  hdfe_solver #(
      .NUM_COEF(K)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (start),
      .done      (done),
      .refused   (refused),
      .reason    (reason),
      .delta     (delta),
      .pivot     (pivot),
      .min_energy(min_energy),
      .min_valid (min_valid),
      .mat_re    (mat_re),
      .mat_raddr (mat_raddr),
      .mat_rdata (mat_rdata),
      .mat_we    (mat_we),
      .mat_waddr (mat_waddr),
      .mat_wdata (mat_wdata),
      .cycles    (cycles)
  );

  always #1 clk = ~clk;

  // matrix memory, read data in the next cycle, random data when not read
  always @(posedge clk) begin
    if (mat_re) begin
      mat_rdata <= mem[mat_raddr];
    end else begin
      mat_rdata <= {$urandom, $urandom};
    end
    if (rst_n && mat_we) begin
      if (mat_waddr < `HDFE_MAT_WORDS || mat_waddr >= `HDFE_MAT_WORDS + K)
        $fatal(1, "write outside the coefficients at %0d", mat_waddr);
      if (aborted) $fatal(1, "write after abort");
      mem[mat_waddr] <= mat_wdata;
      writes <= writes + 1;
    end
  end

  task automatic run_to_done();
    waited = 0;
    while (!done) begin
      @(posedge clk);
      waited++;
      if (waited > TIMEOUT) $fatal(1, "no done");
    end
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("delta=%h", delta)) delta = 32'h0;
    if (!$value$plusargs("pivot=%h", pivot)) pivot = 32'h0;
    if (!$value$plusargs("min_energy=%h", min_energy)) min_energy = 32'h0;
    if (!$value$plusargs("min_valid=%d", min_valid)) min_valid = 16'd0;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    if (!$value$plusargs("reset_instead=%d", reset_instead)) reset_instead = 0;
    $readmemh({dir, "/mem.hex"}, mem);
    writes  = 0;
    aborted = 1'b0;
    abort   = 1'b0;
    start   = 1'b0;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2 + $urandom % 5) @(posedge clk);

    // optional aborted run first
    if (abort_at > 0) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat (abort_at) begin
        @(posedge clk);
        if (done) $fatal(1, "done before the abort");
      end
      // cancel by abort, or by the engine reset
      if (reset_instead != 0) rst_n <= 1'b0;
      else abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      rst_n <= 1'b1;
      aborted = 1'b1;
      repeat (40) begin
        @(posedge clk);
        if (done) $fatal(1, "done after abort");
      end
      aborted = 1'b0;
      if (writes != 0) $fatal(1, "aborted run wrote %0d coefficients", writes);
    end

    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    run_to_done();
    repeat (4) begin
      @(posedge clk);
      if (done) $fatal(1, "done is not a pulse");
    end
    out_file = $fopen({dir, "/status.txt"}, "w");
    $fdisplay(out_file, "%0d %0d %0d %0d", refused, reason, cycles, writes);
    $fclose(out_file);
    $writememh({dir, "/out.hex"}, mem);
    $display("TB_SOLVER PASS");
    $finish;
  end

endmodule
