`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module hdfe_tb_watchdog (
    input  logic   clk,
    input  longint cycle,
    output logic   expired,
    output longint limit
);

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 2_000_000;
    expired = 1'b0;
    forever begin
      @(posedge clk);
      if (cycle >= limit && !expired) expired <= 1'b1;
    end
  end

endmodule
