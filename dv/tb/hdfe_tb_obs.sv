`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module hdfe_tb_obs
  import hdfe_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [63:0] tdata,
    output logic tvalid,
    input logic tready,
    output longint accepted,
    output int errors
);

  logic [63:0] beats[$];
  int gap_percent;
  bit repeat_file;
  logic [31:0] rng;

  task automatic push(input logic [63:0] beat);
    beats.push_back(beat);
  endtask

  initial begin
    string name;
    int seed;
    int fd;
    logic [63:0] beat;
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("OBSGAP=%d", gap_percent)) gap_percent = 0;
    repeat_file = $test$plusargs("OBSLOOP");
    rng = seed_mix(seed, 600);
    if ($value$plusargs("OBS=%s", name)) begin
      fd = $fopen(name, "r");
      if (fd == 0) begin
        errors++;
        $display("ERROR: observation source cannot open %s", name);
      end else begin
        while ($fscanf(fd, "%h\n", beat) == 1) push(beat);
        $fclose(fd);
      end
    end
  end

  initial begin
    bit presenting;
    bit offered;
    logic [63:0] beat;
    longint count;
    presenting = 1'b0;
    offered = 1'b0;
    count = 0;
    accepted = 0;
    tvalid = 1'b0;
    tdata = '0;
    forever begin
      @(posedge clk);
      if (offered && tready === 1'b1) begin
        count++;
        accepted <= count;
        presenting = 1'b0;
      end
      if (rst_n !== 1'b1) begin
        tvalid <= 1'b0;
        offered = 1'b0;
        continue;
      end
      if (!presenting && beats.size() > 0 && !rand_percent(rng, gap_percent)) begin
        beat = beats.pop_front();
        if (repeat_file) beats.push_back(beat);
        tdata <= beat;
        presenting = 1'b1;
      end
      tvalid <= presenting;
      offered = presenting;
    end
  end

endmodule
