`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module hdfe_tb_clkrst #(
    parameter int HALF_PERIOD_PS = 1356
) (
    output logic   clk,
    output logic   rst_n,
    output longint cycle
);

  int reset_cycles;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // power-up reset
  // checkers wake after the first clock edge, because until the synchronous
  // reset has been clocked once every register holds its random start value
  initial begin
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    $assertoff;
    rst_n = 1'b0;
    @(posedge clk);
    $asserton;
    repeat (reset_cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
  end

  // the caller resumes in the first cycle with rst_n high
  task automatic pulse(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_release();
    @(posedge clk);
    while (rst_n !== 1'b1) @(posedge clk);
  endtask

endmodule
