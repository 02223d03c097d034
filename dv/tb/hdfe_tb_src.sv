`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module hdfe_tb_src
  import hdfe_tb_pkg::*;
#(
    parameter int ANT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] time_count,
    input bit run,
    input int gap_percent,
    input longint quota,
    output logic [31:0] tdata,
    output logic tuser,
    output logic tvalid,
    input logic tready,
    output longint accepted,
    output logic [63:0] last_time,
    output int errors
);

  logic [31:0] queue_data[$];
  logic queue_user[$];
  bit from_file;
  int symbol_length;
  logic [31:0] rng_gap;
  logic [31:0] rng_data;
  longint produced;
  int acc_file;

  task automatic push(input logic user, input logic [31:0] data);
    queue_user.push_back(user);
    queue_data.push_back(data);
  endtask

  // without a file the source makes samples of about -18 dBFS and marks a
  // start of symbol every symbol_length samples
  function automatic void next_sample(output logic user, output logic [31:0] data);
    logic [31:0] draw;
    if (queue_data.size() > 0) begin
      user = queue_user.pop_front();
      data = queue_data.pop_front();
    end else begin
      draw = rand_next(rng_data);
      user = (produced % symbol_length) == 0;
      data = {{3{draw[31]}}, draw[30:18], {3{draw[15]}}, draw[14:2]};
    end
    produced++;
  endfunction

  function automatic bit available();
    return !from_file || queue_data.size() > 0;
  endfunction

  initial begin
    string name;
    int seed;
    int fd;
    int user;
    logic [31:0] data;
    errors   = 0;
    produced = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("SYMLEN=%d", symbol_length)) symbol_length = 64;
    rng_gap   = seed_mix(seed, 300 + ANT);
    rng_data  = seed_mix(seed, 400 + ANT);
    from_file = 1'b0;
    if ($value$plusargs($sformatf("STIM%0d=%%s", ANT), name)) begin
      from_file = 1'b1;
      fd = $fopen(name, "r");
      if (fd == 0) begin
        errors++;
        $display("ERROR: source %0d cannot open %s", ANT, name);
      end else begin
        while ($fscanf(fd, "%d %h\n", user, data) == 2) push(user[0], data);
        $fclose(fd);
      end
    end
    acc_file = 0;
    if ($value$plusargs($sformatf("ACC%0d=%%s", ANT), name)) begin
      acc_file = $fopen(name, "w");
      if (acc_file == 0) begin
        errors++;
        $display("ERROR: source %0d cannot open %s", ANT, name);
      end
    end
  end

  initial begin
    bit presenting;
    bit offered;
    longint count;
    logic user;
    logic [31:0] data;
    presenting = 1'b0;
    offered = 1'b0;
    count = 0;
    accepted = 0;
    last_time = '0;
    tvalid = 1'b0;
    tuser = 1'b0;
    tdata = '0;
    forever begin
      @(posedge clk);
      if (offered && tready === 1'b1) begin
        if (acc_file != 0) $fdisplay(acc_file, "%0h %016h", count, time_count);
        count++;
        accepted  <= count;
        last_time <= time_count;
        presenting = 1'b0;
      end

      // a beat not yet taken waits out a reset with tvalid low
      if (rst_n !== 1'b1) begin
        tvalid <= 1'b0;
        offered = 1'b0;
        continue;
      end

      if (!presenting && run && (quota < 0 || count < quota) && available() && !rand_percent(
              rng_gap, gap_percent
          )) begin
        next_sample(user, data);
        tdata <= data;
        tuser <= user;
        presenting = 1'b1;
      end else if (!presenting) begin
        tuser <= 1'b0;
        tdata <= rand_next(rng_gap);
      end
      tvalid <= presenting;
      offered = presenting;
    end
  end

  final if (acc_file != 0) $fclose(acc_file);

endmodule
