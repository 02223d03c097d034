`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module hdfe_tb_axi
  import hdfe_tb_pkg::*;
#(
    parameter int ID_W = 4
) (
    input logic clk,
    input logic rst_n,
    input longint cycle,
    output logic [ID_W-1:0] awid,
    output logic [23:0] awaddr,
    output logic [7:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic awvalid,
    input logic awready,
    output logic [127:0] wdata,
    output logic [15:0] wstrb,
    output logic wlast,
    output logic wvalid,
    input logic wready,
    input logic [ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    output logic bready,
    output logic [ID_W-1:0] arid,
    output logic [23:0] araddr,
    output logic [7:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    output logic arvalid,
    input logic arready,
    input logic [ID_W-1:0] rid,
    input logic [127:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    output logic rready,
    output int errors
);

  localparam logic [2:0] SIZE_FULL = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  int gap_percent;
  int stall_percent;
  // when not negative, wlast is driven on this beat of every write burst
  // instead of the last one, and on no beat if the burst is shorter
  int wlast_beat;
  logic [31:0] rng_aw;
  logic [31:0] rng_w;
  logic [31:0] rng_b;
  logic [31:0] rng_ar;
  logic [31:0] rng_r;
  // finish counts move with nonblocking writes so that a response seen at
  // the last handshake still counts as outstanding
  int writes_started;
  int writes_done;
  int reads_started;
  int reads_done;

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("AXIGAP=%d", gap_percent)) gap_percent = 25;
    if (!$value$plusargs("AXIBP=%d", stall_percent)) stall_percent = 25;
    rng_aw = seed_mix(seed, 201);
    rng_w = seed_mix(seed, 202);
    rng_b = seed_mix(seed, 203);
    rng_ar = seed_mix(seed, 204);
    rng_r = seed_mix(seed, 205);
    errors = 0;
    wlast_beat = -1;
    writes_started = 0;
    writes_done = 0;
    reads_started = 0;
    reads_done = 0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0d: axi %s", cycle, text);
  endtask

  // responses with no burst outstanding
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) continue;
      if (bvalid === 1'b1 && writes_started == writes_done)
        fail("bvalid with no write burst outstanding");
      if (rvalid === 1'b1 && reads_started == reads_done)
        fail("rvalid with no read burst outstanding");
    end
  end

  task automatic run_write(input logic [23:0] addr, input logic [127:0] data[$],
                           input logic [15:0] strb[$], input logic [2:0] size,
                           input logic [1:0] burst, output logic [1:0] resp);
    logic [ID_W-1:0] id;
    int beats;
    beats = data.size();
    id = ID_W'(rand_next(rng_aw));
    writes_started++;
    fork
      begin
        while (rand_percent(rng_aw, gap_percent)) @(posedge clk);
        awid <= id;
        awaddr <= addr;
        awlen <= 8'(beats - 1);
        awsize <= size;
        awburst <= burst;
        awvalid <= 1'b1;
        do @(posedge clk); while (awready !== 1'b1);
        awvalid <= 1'b0;
      end
      begin
        for (int i = 0; i < beats; i++) begin
          while (rand_percent(
              rng_w, gap_percent
          )) begin
            wvalid <= 1'b0;
            wdata  <= {4{rand_next(rng_w)}};
            @(posedge clk);
          end
          wdata  <= data[i];
          wstrb  <= strb[i];
          wlast  <= wlast_beat < 0 ? i == beats - 1 : i == wlast_beat;
          wvalid <= 1'b1;
          do @(posedge clk); while (wready !== 1'b1);
        end
        wvalid <= 1'b0;
        wlast  <= 1'b0;
      end
    join
    forever begin
      bready <= !rand_percent(rng_b, stall_percent);
      @(posedge clk);
      if (bvalid === 1'b1 && bready) break;
    end
    bready <= 1'b0;
    resp = bresp;
    if (bid !== id) fail($sformatf("bid %0h, expected %0h", bid, id));
    writes_done <= writes_done + 1;
  endtask

  task automatic run_read(input logic [23:0] addr, input int beats, input logic [2:0] size,
                          input logic [1:0] burst, output logic [127:0] data[$],
                          output logic [1:0] resp[$]);
    logic [ID_W-1:0] id;
    int count;
    id   = ID_W'(rand_next(rng_ar));
    data = {};
    resp = {};
    reads_started++;
    while (rand_percent(rng_ar, gap_percent)) @(posedge clk);
    arid <= id;
    araddr <= addr;
    arlen <= 8'(beats - 1);
    arsize <= size;
    arburst <= burst;
    arvalid <= 1'b1;
    do @(posedge clk); while (arready !== 1'b1);
    arvalid <= 1'b0;
    count = 0;
    while (count < beats) begin
      rready <= !rand_percent(rng_r, stall_percent);
      @(posedge clk);
      if (rvalid === 1'b1 && rready) begin
        data.push_back(rdata);
        resp.push_back(rresp);
        if (rid !== id) fail($sformatf("rid %0h, expected %0h", rid, id));
        if (rlast !== (count == beats - 1))
          fail($sformatf("rlast %0d on beat %0d of %0d", rlast, count, beats));
        count++;
      end
    end
    rready <= 1'b0;
    reads_done <= reads_done + 1;
  endtask

  // one server process per direction runs every burst, so the channel logic
  // is compiled once and reads and writes stay independent
  logic [23:0] wr_addr;
  logic [127:0] wr_data[$];
  logic [15:0] wr_strb[$];
  logic [2:0] wr_size;
  logic [1:0] wr_burst;
  logic [1:0] wr_resp;
  bit wr_pending;
  event wr_posted;
  event wr_done;
  logic [23:0] rd_addr;
  int rd_beats;
  logic [2:0] rd_size;
  logic [1:0] rd_burst;
  logic [127:0] rd_data[$];
  logic [1:0] rd_resp[$];
  bit rd_pending;
  event rd_posted;
  event rd_done;

  initial begin
    logic [1:0] resp;
    wr_pending = 1'b0;
    forever begin
      while (!wr_pending) @(wr_posted);
      run_write(wr_addr, wr_data, wr_strb, wr_size, wr_burst, resp);
      wr_resp = resp;
      wr_pending = 1'b0;
      ->wr_done;
    end
  end

  initial begin
    logic [127:0] data[$];
    logic [  1:0] resp[$];
    rd_pending = 1'b0;
    forever begin
      while (!rd_pending) @(rd_posted);
      run_read(rd_addr, rd_beats, rd_size, rd_burst, data, resp);
      rd_data = data;
      rd_resp = resp;
      rd_pending = 1'b0;
      ->rd_done;
    end
  end

  task automatic write_raw(input logic [23:0] addr, input logic [127:0] data[$],
                           input logic [15:0] strb[$], input logic [2:0] size,
                           input logic [1:0] burst, output logic [1:0] resp);
    while (wr_pending) @(wr_done);
    wr_addr = addr;
    wr_data = data;
    wr_strb = strb;
    wr_size = size;
    wr_burst = burst;
    wr_pending = 1'b1;
    ->wr_posted;
    @(wr_done);
    resp = wr_resp;
  endtask

  task automatic read_raw(input logic [23:0] addr, input int beats, input logic [2:0] size,
                          input logic [1:0] burst, output logic [127:0] data[$],
                          output logic [1:0] resp[$]);
    while (rd_pending) @(rd_done);
    rd_addr = addr;
    rd_beats = beats;
    rd_size = size;
    rd_burst = burst;
    rd_pending = 1'b1;
    ->rd_posted;
    @(rd_done);
    data = rd_data;
    resp = rd_resp;
  endtask

  task automatic write(input logic [23:0] addr, input logic [127:0] data[$],
                       input logic [15:0] strb[$], input logic [1:0] expect_resp);
    logic [1:0] resp;
    write_raw(addr, data, strb, SIZE_FULL, BURST_INCR, resp);
    if (resp !== expect_resp)
      fail($sformatf(
           "write 0x%06h, %0d beats: %s, expected %s",
           addr,
           data.size(),
           resp_name(
               resp
           ),
           resp_name(
               expect_resp
           )
           ));
  endtask

  task automatic write_full(input logic [23:0] addr, input logic [127:0] data[$],
                            input logic [1:0] expect_resp);
    logic [15:0] strb[$];
    strb = {};
    foreach (data[i]) strb.push_back(16'hffff);
    write(addr, data, strb, expect_resp);
  endtask

  // checks the worst response of the burst
  task automatic read(input logic [23:0] addr, input int beats, input logic [1:0] expect_resp,
                      output logic [127:0] data[$]);
    logic [1:0] resp  [$];
    logic [1:0] worst;
    read_raw(addr, beats, SIZE_FULL, BURST_INCR, data, resp);
    worst = RESP_OKAY;
    foreach (resp[i]) worst = resp_worst(worst, resp[i]);
    if (worst !== expect_resp)
      fail($sformatf(
           "read 0x%06h, %0d beats: %s, expected %s",
           addr,
           beats,
           resp_name(
               worst
           ),
           resp_name(
               expect_resp
           )
           ));
  endtask

  task automatic set_wlast(input int beat);
    wlast_beat = beat;
  endtask

  task automatic write1(input logic [23:0] addr, input logic [127:0] data, input logic [15:0] strb,
                        input logic [1:0] expect_resp);
    logic [127:0] beat[$];
    logic [15:0] beat_strb[$];
    beat = {data};
    beat_strb = {strb};
    write(addr, beat, beat_strb, expect_resp);
  endtask

  task automatic read1(input logic [23:0] addr, input logic [127:0] expected,
                       input logic [1:0] expect_resp);
    logic [127:0] data[$];
    read(addr, 1, expect_resp, data);
    if (expect_resp == RESP_OKAY && data.size() == 1 && data[0] !== expected)
      fail($sformatf("read 0x%06h: %032h, expected %032h", addr, data[0], expected));
  endtask

endmodule
