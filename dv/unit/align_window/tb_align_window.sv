`timescale 1ns / 1ps
`include "hdfe_defs.vh"

module tb_align_window;

  localparam int TAPS = 5;
  localparam int WORD_SAMPLES = `HDFE_CAP_MACRO_W / `HDFE_CPLX_W;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              abort = 1'b0;
  logic                              load = 1'b0;
  logic [                      13:0] load_sample = '0;
  logic                              adv = 1'b0;
  logic                              step2 = 1'b0;
  logic                              ready;
  logic                              rd_req;
  logic [        `HDFE_CAP_RD_W-1:0] rd_addr;
  logic [     `HDFE_CAP_MACRO_W-1:0] rd_data;
  logic [TAPS*`HDFE_CPLX_W-1:0] taps;
  int                                errors = 0;

  always #1 clk = ~clk;

  hdfe_align_window #(
      .TAPS(TAPS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .load       (load),
      .load_sample(load_sample),
      .adv        (adv),
      .step2      (step2),
      .ready      (ready),
      .rd_req     (rd_req),
      .rd_addr    (rd_addr),
      .rd_data    (rd_data),
      .taps       (taps)
  );

  // capture memory, one cycle read latency
  function automatic logic [`HDFE_CPLX_W-1:0] sample(int index);
    return {16'(index * 40503 + 7), 16'(index)};
  endfunction

  always_ff @(posedge clk) begin
    if (rd_req) begin
      for (int j = 0; j < WORD_SAMPLES; j++) begin
        rd_data[j*`HDFE_CPLX_W+:`HDFE_CPLX_W] <= sample(int'(rd_addr) * WORD_SAMPLES + j);
      end
    end
  end

  task automatic fail(string what);
    $display("ERROR: %s at %0t", what, $time);
    errors++;
  endtask

  task automatic idle_quiet(int cycles, string after);
    repeat (cycles) begin
      @(posedge clk);
      #0.1;
      if (ready) fail($sformatf("ready without a load after %s", after));
      if (rd_req) fail($sformatf("read request without a load after %s", after));
    end
  endtask

  task automatic check_taps(int first);
    for (int t = 0; t < TAPS; t++) begin
      if (taps[t*`HDFE_CPLX_W+:`HDFE_CPLX_W] !== sample(first + t)) begin
        fail($sformatf("tap %0d is %h, sample %0d is %h", t, taps[t*`HDFE_CPLX_W+:`HDFE_CPLX_W],
                       first + t, sample(first + t)));
      end
    end
  endtask

  task automatic load_at(int first);
    @(negedge clk);
    load = 1'b1;
    load_sample = 14'(first);
    @(negedge clk);
    load = 1'b0;
    for (int wait_cycles = 0; !ready; wait_cycles++) begin
      if (wait_cycles == 8) begin
        fail($sformatf("no ready within 8 cycles of the load at %0d", first));
        return;
      end
      @(negedge clk);
    end
    check_taps(first);
  endtask

  task automatic advance(int first, int steps, bit two);
    int position = first;
    for (int k = 0; k < steps; k++) begin
      @(negedge clk);
      adv   = 1'b1;
      step2 = two;
      @(negedge clk);
      adv = 1'b0;
      position += two ? 2 : 1;
      if (!ready) fail("ready dropped while advancing");
      check_taps(position);
    end
  endtask

  initial begin
    // reset, then nothing may happen before a load
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    idle_quiet(8, "reset");

    load_at(13);
    advance(13, 12, 1'b0);

    // abort, then nothing until the next load
    @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    idle_quiet(8, "abort");

    load_at(200);
    advance(200, 10, 1'b1);

    // abort and reset in one cycle, then a load straight after
    @(negedge clk);
    abort = 1'b1;
    rst_n = 1'b0;
    @(negedge clk);
    abort = 1'b0;
    rst_n = 1'b1;
    idle_quiet(4, "reset with abort");
    load_at(7);
    advance(7, 9, 1'b0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #10000;
    $display("ERROR: cycle watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
