`include "hdfe_defs.vh"

module tb_align;

  localparam int WORDS = `HDFE_CAP_SAMPLES / 8;
  localparam int STREAM = `HDFE_STREAM_SAMPLES;
  localparam int RUN_LIMIT = 60000;

  logic         clk;
  logic         rst_n;
  logic         abort;
  logic         start;
  logic         done;
  logic         fail;
  logic         cap_rd_en;
  logic [ 32:0] cap_rd_addr;
  logic [767:0] cap_rd_data;
  logic         pass_req;
  logic         str_valid;
  logic [ 35:0] str_z;
  logic [ 31:0] str_u;
  logic         str_last;
  logic [  7:0] lag;
  logic [ 31:0] frac;
  logic [ 31:0] gain_i;
  logic [ 31:0] gain_q;
  logic [ 31:0] err;
  logic [ 31:0] z_peak;

  hdfe_align u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .start      (start),
      .done       (done),
      .fail       (fail),
      .cap_rd_en  (cap_rd_en),
      .cap_rd_addr(cap_rd_addr),
      .cap_rd_data(cap_rd_data),
      .pass_req   (pass_req),
      .str_valid  (str_valid),
      .str_z      (str_z),
      .str_u      (str_u),
      .str_last   (str_last),
      .lag        (lag),
      .frac       (frac),
      .gain_i     (gain_i),
      .gain_q     (gain_q),
      .err        (err),
      .z_peak     (z_peak)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // capture buffer: data only in the cycle after a read, noise otherwise
  logic [767:0] mem      [WORDS];
  logic         read_reg;
  logic [ 32:0] addr_reg;

  always_ff @(posedge clk) begin
    read_reg <= cap_rd_en;
    addr_reg <= cap_rd_addr;
  end

  always_comb begin
    if (read_reg)
      cap_rd_data = {
        mem[addr_reg[32:22]][767:512], mem[addr_reg[21:11]][511:256], mem[addr_reg[10:0]][255:0]
      };
    else cap_rd_data = {24{32'hdead_beef}};
  end

  string dir;
  int    passes;
  int    abort_at;
  int    reset_at;
  int    abort_pass;
  int    gap;
  int    seed;
  int    errors;
  int    out_fd;
  int    cycle;

  int    start_cycle;
  int    done_cycle;
  logic  fail_seen;

  // cycles of start and done as the unit sees them
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (start) start_cycle <= cycle;
    if (done) begin
      done_cycle <= cycle;
      fail_seen  <= fail;
    end
  end

  task automatic fail_check(input string text);
    errors++;
    $display("ERROR %0t %s", $time, text);
  endtask

  task automatic wait_done(output int cycles);
    cycles = 0;
    while (!done) begin
      @(posedge clk);
      cycles++;
      if (cycles > RUN_LIMIT) begin
        fail_check("no done");
        return;
      end
    end
  endtask

  task automatic run_pass(input int index, input bit record, input int cut);
    int count;
    int idle;
    int waited;
    count  = 0;
    idle   = 0;
    waited = 0;
    pass_req <= 1'b1;
    @(posedge clk);
    pass_req <= 1'b0;
    while (!str_valid) begin
      @(posedge clk);
      waited++;
      if (cut > 0 && waited == cut) return;
      if (waited > 100) begin
        fail_check("pass does not begin");
        return;
      end
    end
    if (record) $fdisplay(out_fd, "pass_wait %0d", waited);
    while (1) begin
      if (str_valid) begin
        if (record) $fdisplay(out_fd, "z %09h %08h", str_z, str_u);
        count++;
        if (cut > 0 && count == cut) return;
        if (str_last) begin
          if (count != STREAM) fail_check($sformatf("pass %0d has %0d samples", index, count));
          break;
        end
      end else begin
        idle++;
      end
      if (count > STREAM) begin
        fail_check("pass without str_last");
        break;
      end
      @(posedge clk);
    end
    if (idle != 0) fail_check($sformatf("pass %0d has %0d gaps", index, idle));
    @(posedge clk);
  endtask

  task automatic check_quiet(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (cap_rd_en || str_valid || done) fail_check("activity after abort");
    end
  endtask

  int run_cycles;

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    abort = 1'b0;
    start = 1'b0;
    pass_req = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("passes=%d", passes)) passes = 2;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("abort_pass=%d", abort_pass)) abort_pass = 0;
    if (!$value$plusargs("gap=%d", gap)) gap = 3;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $readmemh({dir, "/capture.hex"}, mem);
    out_fd = $fopen({dir, "/result.txt"}, "w");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // abort in the middle of a run, then a clean run
    if (abort_at > 0) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat (abort_at) @(posedge clk);
      if (done) fail_check("done before the abort point");
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      check_quiet(20);
    end

    // engine reset under traffic
    if (reset_at > 0) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat (reset_at) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      check_quiet(20);
    end

    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    wait_done(run_cycles);
    @(posedge clk);
    $fdisplay(out_fd, "cycles %0d", done_cycle - start_cycle);
    $fdisplay(out_fd, "fail %0d", fail_seen);
    $fdisplay(out_fd, "lag %0d", $signed(lag));
    $fdisplay(out_fd, "frac %08h", frac);
    $fdisplay(out_fd, "gain_i %08h", gain_i);
    $fdisplay(out_fd, "gain_q %08h", gain_q);
    $fdisplay(out_fd, "err %08h", err);
    $fdisplay(out_fd, "z_peak %08h", z_peak);
    @(posedge clk);

    if (!fail_seen) begin
      // an aborted pass, then whole passes with gaps
      if (abort_pass > 0) begin
        run_pass(0, 1'b0, abort_pass);
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        check_quiet(50);
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        wait_done(run_cycles);
        @(posedge clk);
      end
      for (int p = 0; p < passes; p++) begin
        run_pass(p, p == 0 || p == passes - 1, 0);
        repeat ($urandom_range(gap)) @(posedge clk);
      end
    end

    $fclose(out_fd);
    if (errors == 0) $display("TB_ALIGN PASS");
    else $display("TB_ALIGN FAIL %0d errors", errors);
    $finish;
  end

endmodule
