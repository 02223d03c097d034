`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module hdfe_tb_sink
  import hdfe_tb_pkg::*;
#(
    parameter int ANT = 0
) (
    input logic clk,
    input logic rst_n,
    input longint cycle,
    input bit exempt,
    input int stall_percent,
    input logic [63:0] tdata,
    input logic tvalid,
    output logic tready,
    output longint beats,
    output longint nonzero_beats,
    output int errors
);

  logic [31:0] rng;
  int dac_file;

  initial begin
    string name;
    int seed;
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = seed_mix(seed, 500 + ANT);
    dac_file = 0;
    if ($value$plusargs($sformatf("DAC%0d=%%s", ANT), name)) begin
      dac_file = $fopen(name, "w");
      if (dac_file == 0) begin
        errors++;
        $display("ERROR: sink %0d cannot open %s", ANT, name);
      end
    end
  end

  // a beat that is offered must stay until taken, except across a reset
  initial begin
    longint count;
    longint nonzero;
    bit waiting;
    logic [63:0] held;
    count = 0;
    nonzero = 0;
    nonzero_beats = 0;
    waiting = 1'b0;
    held = '0;
    beats = 0;
    tready = 1'b0;
    forever begin
      @(posedge clk);
      if (waiting && !exempt && (tvalid !== 1'b1 || tdata !== held)) begin
        errors++;
        $display("ERROR %0d: dac %0d dropped or changed a beat before it was taken", cycle, ANT);
      end
      waiting = 1'b0;
      if (tvalid === 1'b1 && tready) begin
        if (dac_file != 0) $fdisplay(dac_file, "%016h", tdata);
        count++;
        beats <= count;
        if (tdata != '0) begin
          nonzero++;
          nonzero_beats <= nonzero;
        end
      end else if (tvalid === 1'b1) begin
        waiting = 1'b1;
        held = tdata;
      end
      if (rst_n !== 1'b1) begin
        waiting = 1'b0;
        tready <= 1'b0;
      end else begin
        tready <= !rand_percent(rng, stall_percent);
      end
    end
  end

  final if (dac_file != 0) $fclose(dac_file);

endmodule
