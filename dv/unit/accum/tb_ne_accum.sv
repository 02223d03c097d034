`include "hdfe_defs.vh"

module tb_ne_accum;

  parameter int NUM_COEF = 40;
  parameter int NUM_LUT = 12;
  parameter int NUM_LANES = 64;

  localparam int SAMPLES = `HDFE_STREAM_SAMPLES;
  localparam int WORDS = `HDFE_MAT_WORDS;
  localparam int COEF_WORDS = `HDFE_COEF_WORDS;
  localparam int TIMEOUT = 1000000;

  logic clk;
  logic rst_n;
  logic abort;
  logic start;
  logic done;
  logic [NUM_COEF*7-1:0] coef_map;
  logic [NUM_LUT*6-1:0] dpd_delay;
  logic [31:0] z_peak;
  logic pass_req;
  logic str_valid;
  logic [2*`HDFE_Z_W-1:0] str_z;
  logic [31:0] str_u;
  logic str_last;
  logic acc_we;
  logic [`HDFE_MAT_ADDR_W-1:0] acc_waddr;
  logic [`HDFE_MAT_ENTRY_W-1:0] acc_wdata;
  logic [7:0] passes;
  logic [31:0] cycles;
  logic [31:0] valid_count;

  logic tb_we;
  logic [`HDFE_MAT_ADDR_W-1:0] tb_waddr;
  logic [`HDFE_MAT_ENTRY_W-1:0] tb_wdata;
  logic re;
  logic [`HDFE_MAT_ADDR_W-1:0] raddr;
  logic [`HDFE_MAT_ENTRY_W-1:0] rdata;

  hdfe_ne_accum #(
      .NUM_COEF (NUM_COEF),
      .NUM_LUT  (NUM_LUT),
      .NUM_LANES(NUM_LANES)
  ) u_accum (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .start      (start),
      .done       (done),
      .coef_map   (coef_map),
      .dpd_delay  (dpd_delay),
      .z_peak     (z_peak),
      .pass_req   (pass_req),
      .str_valid  (str_valid),
      .str_z      (str_z),
      .str_u      (str_u),
      .str_last   (str_last),
      .mat_we     (acc_we),
      .mat_waddr  (acc_waddr),
      .mat_wdata  (acc_wdata),
      .passes     (passes),
      .cycles     (cycles),
      .valid_count(valid_count)
  );

  hdfe_adapt_mat #(
      .NUM_COEF(NUM_COEF)
  ) u_mat (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (acc_we || tb_we),
      .waddr(tb_we ? tb_waddr : acc_waddr),
      .wdata(tb_we ? tb_wdata : acc_wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // clock and cycle count
  longint cycle;
  initial clk = 1'b0;
  always #1356 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // settings and stream
  string dir;
  int gap;
  int latency;
  int abort_at;
  int reset_at;
  int seed;
  int rogue;
  int errors;
  logic [2*`HDFE_Z_W-1:0] stream_z[SAMPLES];
  logic [31:0] stream_u[SAMPLES];

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endtask

  task automatic load();
    int fd;
    int count;
    logic [NUM_COEF*7-1:0] map_value;
    logic [NUM_LUT*6-1:0] delay_value;
    logic [31:0] peak_value;
    fd = $fopen({dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "no settings file in %s", dir);
    count = $fscanf(fd, "%h %h %h", map_value, delay_value, peak_value);
    if (count != 3) $fatal(1, "bad settings file");
    $fclose(fd);
    coef_map  = map_value;
    dpd_delay = delay_value;
    z_peak    = peak_value;
    fd = $fopen({dir, "/stream.txt"}, "r");
    if (fd == 0) $fatal(1, "no stream file in %s", dir);
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      count = $fscanf(fd, "%h %h", stream_z[sample], stream_u[sample]);
      if (count != 2) $fatal(1, "stream file ends at line %0d", sample);
    end
    $fclose(fd);
  endtask

  // alignment unit stand-in: one pass of the stream per request
  bit feeding;
  bit feed_stop;

  task automatic feed_pass();
    feeding = 1'b1;
    repeat (latency) @(posedge clk);
    for (int sample = 0; sample < SAMPLES && !feed_stop; sample ++) begin
      while (gap > 0 && ($urandom % 100) < gap && !feed_stop) begin
        str_valid <= 1'b0;
        @(posedge clk);
      end
      if (feed_stop) break;
      str_valid <= 1'b1;
      str_z     <= stream_z[sample];
      str_u     <= stream_u[sample];
      str_last  <= (sample == SAMPLES - 1);
      @(posedge clk);
    end
    str_valid <= 1'b0;
    str_last  <= 1'b0;
    str_z     <= $urandom;
    str_u     <= $urandom;
    feeding = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && pass_req) begin
      if (feeding) fail("pass requested while a pass is streaming");
      else
        fork
          feed_pass();
        join_none
    end
  end

  // start and done as seen at the clock edge
  longint start_cycle;
  longint done_cycle;
  logic [31:0] cycles_at_done;
  bit done_seen;

  always @(posedge clk) begin
    if (start) start_cycle <= cycle;
    if (done) begin
      done_cycle     <= cycle;
      cycles_at_done <= cycles;
      done_seen      <= 1'b1;
    end
  end

  // run one accumulation to done, measuring its cycles
  task automatic accumulate(output bit finished);
    longint limit;
    done_seen = 1'b0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    limit = cycle + TIMEOUT;
    finished = 1'b0;
    while (!done_seen && cycle < limit) @(posedge clk);
    if (!done_seen) begin
      fail("no done before the time-out");
      return;
    end
    finished = 1'b1;
    if (cycles_at_done != 32'(done_cycle - start_cycle)) begin
      fail($sformatf("cycles %0d, measured %0d", cycles_at_done, done_cycle - start_cycle));
    end
    @(posedge clk);
    if (cycles != cycles_at_done) fail("cycles not held after done");
    $display("RESULT passes %0d cycles %0d valid %0d", passes, cycles, valid_count);
  endtask

  // an accumulation cut short by an abort or a reset
  task automatic interrupted(input bit by_reset, input int after);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (after) @(posedge clk);
    if (done) fail("done before the interruption");
    if (by_reset) rst_n <= 1'b0;
    else abort <= 1'b1;
    feed_stop = 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    if (feeding) fail("feeder still running after the interruption");
    feed_stop = 1'b0;
    // nothing may be written after an abort
    repeat (200) begin
      @(posedge clk);
      if (acc_we) fail("matrix write after the interruption");
    end
  endtask

  task automatic read_region(input int base, input int count, input string name);
    int fd;
    fd = $fopen({dir, "/", name}, "w");
    for (int word = 0; word <= count; word++) begin
      re    <= (word < count);
      raddr <= `HDFE_MAT_ADDR_W'(base + word);
      @(posedge clk);
      if (word > 0) $fdisplay(fd, "%016h", rdata);
    end
    re <= 1'b0;
    @(posedge clk);
    $fclose(fd);
  endtask

  // coefficient region: written words read back, others read zero, and the
  // status word counts one write of coefficient 0 and is valid after the last
  task automatic check_coefficients();
    logic [`HDFE_MAT_ENTRY_W-1:0] value;
    logic [`HDFE_MAT_ENTRY_W-1:0] held;
    for (int word = 0; word < COEF_WORDS; word++) begin
      tb_we    <= 1'b1;
      tb_waddr <= `HDFE_MAT_ADDR_W'(WORDS + word);
      tb_wdata <= {32'(word) ^ 32'h5a5a_0000, 32'(word * 7)};
      @(posedge clk);
    end
    tb_we <= 1'b0;
    for (int word = 0; word < COEF_WORDS; word++) begin
      re    <= 1'b1;
      raddr <= `HDFE_MAT_ADDR_W'(WORDS + word);
      @(posedge clk);
      re <= 1'b0;
      @(posedge clk);
      value = (word < NUM_COEF) ? {32'(word) ^ 32'h5a5a_0000, 32'(word * 7)} : '0;
      if (word == `HDFE_COEF_STATUS) value = 64'h0000_0000_0001_0001;
      if (rdata !== value) fail($sformatf("coefficient %0d reads %h", word, rdata));
      held = rdata;
      @(posedge clk);
      if (rdata !== held) fail("read data not held while idle");
    end
  endtask

  bit finished;

  initial begin
    errors = 0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("latency=%d", latency)) latency = 3;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rogue=%d", rogue)) rogue = 0;
    void'($urandom(seed));
    load();

    rst_n     = 1'b0;
    abort     = 1'b0;
    start     = 1'b0;
    str_valid = 1'b0;
    str_last  = 1'b0;
    str_z     = '0;
    str_u     = '0;
    tb_we     = 1'b0;
    tb_waddr  = '0;
    tb_wdata  = '0;
    re        = 1'b0;
    raddr     = '0;
    feeding   = 1'b0;
    feed_stop = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // a sample nobody asked for, which the checker must flag
    if (rogue > 0) begin
      str_valid <= 1'b1;
      @(posedge clk);
      str_valid <= 1'b0;
      repeat (4) @(posedge clk);
    end

    if (abort_at > 0) interrupted(1'b0, abort_at);
    if (reset_at > 0) interrupted(1'b1, reset_at);
    accumulate(finished);
    if (finished) begin
      read_region(0, WORDS, "matrix.txt");
      check_coefficients();
    end

    if (errors == 0) $display("TB_ACCUM PASS");
    else $display("TB_ACCUM FAIL %0d errors", errors);
    $finish;
  end

endmodule
