`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

`include "hdfe_defs.vh"

`ifndef HDFE_TB_NUM_ANT
`define HDFE_TB_NUM_ANT 4
`endif
`ifndef HDFE_TB_NUM_LUT
`define HDFE_TB_NUM_LUT 12
`endif
`ifndef HDFE_TB_NUM_COEF
`define HDFE_TB_NUM_COEF 40
`endif
`ifndef HDFE_TB_NUM_LANES
`define HDFE_TB_NUM_LANES 64
`endif
`ifndef HDFE_TB_AXI_ID_W
`define HDFE_TB_AXI_ID_W 4
`endif

module hdfe_tb
  import hdfe_tb_pkg::*;
#(
    parameter int NUM_ANT   = `HDFE_TB_NUM_ANT,
    parameter int NUM_LUT   = `HDFE_TB_NUM_LUT,
    parameter int NUM_COEF  = `HDFE_TB_NUM_COEF,
    parameter int NUM_LANES = `HDFE_TB_NUM_LANES,
    parameter int AXI_ID_W  = `HDFE_TB_AXI_ID_W
);

  logic clk;
  logic rst_n;
  longint cycle;
  logic [63:0] time_count;
  logic slot_strobe;
  logic watchdog_expired;
  longint watchdog_limit;

  logic [32*NUM_ANT-1:0] tx_tdata;
  logic [NUM_ANT-1:0] tx_tuser;
  logic [NUM_ANT-1:0] tx_tvalid;
  logic [NUM_ANT-1:0] tx_tready;
  logic [64*NUM_ANT-1:0] dac_tdata;
  logic [NUM_ANT-1:0] dac_tvalid;
  logic [NUM_ANT-1:0] dac_tready;
  logic [63:0] obs_tdata;
  logic obs_tvalid;
  logic obs_tready;
  logic [63:0] obs_file_tdata;
  logic obs_file_tvalid;
  logic [63:0] loop_tdata;
  logic loop_tvalid;
  bit loop_enable;
  logic [1:0] obs_ant_sel;
  logic obs_settle;
  logic irq;

  logic [15:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;

  logic [AXI_ID_W-1:0] axi_awid;
  logic [23:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [127:0] axi_wdata;
  logic [15:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [23:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [127:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  // stream controls, written with nonblocking assignments only
  bit src_run[NUM_ANT];
  int src_gap[NUM_ANT];
  longint src_quota[NUM_ANT];
  int sink_stall[NUM_ANT];
  bit sink_exempt[NUM_ANT];
  longint accepted[NUM_ANT];
  logic [63:0] accepted_time[NUM_ANT];
  longint dac_beats[NUM_ANT];
  longint dac_nonzero[NUM_ANT];
  longint obs_accepted;

  int tb_errors;
  int apb_errors;
  int axi_errors;
  int obs_errors;
  int src_errors[NUM_ANT];
  int sink_errors[NUM_ANT];
  int events_fd;
  int seed;
  logic [31:0] soft_reset_value;

  hdfe_tb_clkrst u_clkrst (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  hdfe_tb_timing u_timing (
      .clk(clk),
      .time_count(time_count),
      .slot_strobe(slot_strobe)
  );

  hdfe_tb_watchdog u_watchdog (
      .clk(clk),
      .cycle(cycle),
      .expired(watchdog_expired),
      .limit(watchdog_limit)
  );

  hdfe_top #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LUT  (NUM_LUT),
      .NUM_COEF (NUM_COEF),
      .NUM_LANES(NUM_LANES),
      .AXI_ID_W (AXI_ID_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tx_tdata(tx_tdata),
      .s_axis_tx_tuser(tx_tuser),
      .s_axis_tx_tvalid(tx_tvalid),
      .s_axis_tx_tready(tx_tready),
      .m_axis_dac_tdata(dac_tdata),
      .m_axis_dac_tvalid(dac_tvalid),
      .m_axis_dac_tready(dac_tready),
      .s_axis_obs_tdata(obs_tdata),
      .s_axis_obs_tvalid(obs_tvalid),
      .s_axis_obs_tready(obs_tready),
      .obs_ant_sel(obs_ant_sel),
      .obs_settle(obs_settle),
      .s_apb_paddr(apb_paddr),
      .s_apb_psel(apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_pstrb(apb_pstrb),
      .s_apb_pprot(apb_pprot),
      .s_apb_pready(apb_pready),
      .s_apb_prdata(apb_prdata),
      .s_apb_pslverr(apb_pslverr),
      .s_axi_awid(axi_awid),
      .s_axi_awaddr(axi_awaddr),
      .s_axi_awlen(axi_awlen),
      .s_axi_awsize(axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_wdata(axi_wdata),
      .s_axi_wstrb(axi_wstrb),
      .s_axi_wlast(axi_wlast),
      .s_axi_wvalid(axi_wvalid),
      .s_axi_wready(axi_wready),
      .s_axi_bid(axi_bid),
      .s_axi_bresp(axi_bresp),
      .s_axi_bvalid(axi_bvalid),
      .s_axi_bready(axi_bready),
      .s_axi_arid(axi_arid),
      .s_axi_araddr(axi_araddr),
      .s_axi_arlen(axi_arlen),
      .s_axi_arsize(axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_rid(axi_rid),
      .s_axi_rdata(axi_rdata),
      .s_axi_rresp(axi_rresp),
      .s_axi_rlast(axi_rlast),
      .s_axi_rvalid(axi_rvalid),
      .s_axi_rready(axi_rready),
      .time_count(time_count),
      .slot_strobe(slot_strobe),
      .irq(irq)
  );

  hdfe_tb_apb u_apb (
      .clk(clk),
      .cycle(cycle),
      .time_count(time_count),
      .paddr(apb_paddr),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .pready(apb_pready),
      .prdata(apb_prdata),
      .pslverr(apb_pslverr),
      .errors(apb_errors)
  );

  hdfe_tb_axi #(
      .ID_W(AXI_ID_W)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .awid(axi_awid),
      .awaddr(axi_awaddr),
      .awlen(axi_awlen),
      .awsize(axi_awsize),
      .awburst(axi_awburst),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wdata(axi_wdata),
      .wstrb(axi_wstrb),
      .wlast(axi_wlast),
      .wvalid(axi_wvalid),
      .wready(axi_wready),
      .bid(axi_bid),
      .bresp(axi_bresp),
      .bvalid(axi_bvalid),
      .bready(axi_bready),
      .arid(axi_arid),
      .araddr(axi_araddr),
      .arlen(axi_arlen),
      .arsize(axi_arsize),
      .arburst(axi_arburst),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .rid(axi_rid),
      .rdata(axi_rdata),
      .rresp(axi_rresp),
      .rlast(axi_rlast),
      .rvalid(axi_rvalid),
      .rready(axi_rready),
      .errors(axi_errors)
  );

  hdfe_tb_obs u_obs (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(obs_file_tdata),
      .tvalid(obs_file_tvalid),
      .tready(obs_tready),
      .accepted(obs_accepted),
      .errors(obs_errors)
  );

  hdfe_tb_rfloop #(
      .NUM_ANT(NUM_ANT)
  ) u_rfloop (
      .clk(clk),
      .cycle(cycle),
      .time_count(time_count),
      .dac_tdata(dac_tdata),
      .dac_tvalid(dac_tvalid),
      .dac_tready(dac_tready),
      .obs_ant_sel(obs_ant_sel),
      .enable(loop_enable),
      .tdata(loop_tdata),
      .tvalid(loop_tvalid),
      .tready(obs_tready)
  );

  assign obs_tdata  = loop_enable ? loop_tdata : obs_file_tdata;
  assign obs_tvalid = loop_enable ? loop_tvalid : obs_file_tvalid;

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    hdfe_tb_src #(
        .ANT(a)
    ) u_src (
        .clk(clk),
        .rst_n(rst_n),
        .time_count(time_count),
        .run(src_run[a]),
        .gap_percent(src_gap[a]),
        .quota(src_quota[a]),
        .tdata(tx_tdata[32*a+:32]),
        .tuser(tx_tuser[a]),
        .tvalid(tx_tvalid[a]),
        .tready(tx_tready[a]),
        .accepted(accepted[a]),
        .last_time(accepted_time[a]),
        .errors(src_errors[a])
    );

    hdfe_tb_sink #(
        .ANT(a)
    ) u_sink (
        .clk(clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .exempt(sink_exempt[a]),
        .stall_percent(sink_stall[a]),
        .tdata(dac_tdata[64*a+:64]),
        .tvalid(dac_tvalid[a]),
        .tready(dac_tready[a]),
        .beats(dac_beats[a]),
        .nonzero_beats(dac_nonzero[a]),
        .errors(sink_errors[a])
    );
  end

  // run setup
  initial begin
    string name;
    int value;
    logic [31:0] run_mask;
    tb_errors = 0;
    events_fd = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("RUN=%h", run_mask)) run_mask = '1;
    for (int a = 0; a < NUM_ANT; a++) begin
      src_run[a]   = run_mask[a];
      src_quota[a] = -1;
      if (!$value$plusargs($sformatf("GAP%0d=%%d", a), src_gap[a])) src_gap[a] = 0;
      if (!$value$plusargs($sformatf("BP%0d=%%d", a), sink_stall[a])) sink_stall[a] = 0;
    end
    if ($value$plusargs("EVENTS=%s", name)) begin
      events_fd = $fopen(name, "w");
      if (events_fd == 0) fail($sformatf("cannot open event log %s", name));
    end
    if ($value$plusargs("GAP=%d", value)) for (int a = 0; a < NUM_ANT; a++) src_gap[a] = value;
    if ($value$plusargs("BP=%d", value)) for (int a = 0; a < NUM_ANT; a++) sink_stall[a] = value;
  end

  // bus monitor: APB write log and the soft reset bits
  // a write acts in the wait cycle before pready, so its log line carries the
  // counts of that cycle, and SOFT_RESET (never refused) is followed there
  initial begin
    int quiet[NUM_ANT];
    string write_head;
    soft_reset_value = '0;
    write_head = "";
    foreach (quiet[a]) quiet[a] = 8;
    forever begin
      @(posedge clk);
      if (apb_psel && apb_penable && apb_pready !== 1'b1 && apb_pwrite) begin
        write_head = event_head();
        if (apb_paddr == `HDFE_REG_SOFT_RESET)
          for (int b = 0; b < 4; b++)
          if (apb_pstrb[b]) soft_reset_value[8*b+:8] = apb_pwdata[8*b+:8];
      end
      if (apb_psel && apb_penable && apb_pready === 1'b1 && apb_pwrite) begin
        log_event("apb_w", $sformatf(
                  "0x%04h 0x%08h 0x%h %0d", apb_paddr, apb_pwdata, apb_pstrb, apb_pslverr),
                  write_head);
        write_head = "";
      end
      if (!rst_n) soft_reset_value = '0;
      for (int a = 0; a < NUM_ANT; a++) begin
        if (!rst_n || soft_reset_value[a]) quiet[a] = 8;
        else if (quiet[a] > 0) quiet[a]--;
        sink_exempt[a] <= quiet[a] > 0;
      end
    end
  end

  always @(posedge watchdog_expired) begin
    fail($sformatf("watchdog: %0d cycles reached", watchdog_limit));
    finish_run();
  end

  // reporting
  function automatic int total_errors();
    int total;
    total = tb_errors + apb_errors + axi_errors + obs_errors;
    for (int a = 0; a < NUM_ANT; a++) total += src_errors[a] + sink_errors[a];
    return total;
  endfunction

  function automatic void fail(input string text);
    tb_errors++;
    $display("ERROR %0d: %s", cycle, text);
  endfunction

  function automatic void check_value(input string what, input logic [127:0] seen,
                                      input logic [127:0] expected);
    if (seen !== expected) fail($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  task automatic finish_run();
    int total;
    total = total_errors();
    if (events_fd != 0) $fclose(events_fd);
    events_fd = 0;
    if (total == 0) $display("TB PASS");
    else $display("TB FAIL %0d errors", total);
    $finish;
  endtask

  // counts up to and including the cycle now ending
  function automatic string counts_text();
    string acc_text;
    string dac_text;
    acc_text = "";
    dac_text = "";
    for (int a = 0; a < NUM_ANT; a++) begin
      acc_text = {
        acc_text, a ? "," : "", $sformatf("%0d", accepted[a] + (tx_tvalid[a] & tx_tready[a]))
      };
      dac_text = {
        dac_text, a ? "," : "", $sformatf("%0d", dac_beats[a] + (dac_tvalid[a] & dac_tready[a]))
      };
    end
    return $sformatf("acc=%s dac=%s", acc_text, dac_text);
  endfunction

  function automatic string event_head();
    return $sformatf("%0d %016h %s", cycle, time_count, counts_text());
  endfunction

  function automatic void log_event(input string kind, input string text, input string head = "");
    if (events_fd != 0)
      $fdisplay(events_fd, "%s %s %s", head == "" ? event_head() : head, kind, text);
  endfunction

  // stimulus helpers for the tests
  function automatic logic [15:0] ant_reg(input int ant, input logic [9:0] offset);
    return 16'h1000 + 16'h0400 * 16'(ant) + 16'(offset);
  endfunction

  task automatic wait_cycles(input longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf, input bit expect_err = 1'b0);
    u_apb.write(addr, data, strb, expect_err);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data_out,
                          output bit err_out);
    u_apb.read(addr, data_out, err_out);
  endtask

  task automatic apb_check(input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1, input bit expect_err = 1'b0);
    u_apb.check(addr, expected, mask, expect_err);
  endtask

  task automatic apb_poll(input logic [15:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask, input longint max_cycles);
    bit matched;
    u_apb.poll(addr, expected, mask, max_cycles, matched);
  endtask

  task automatic stream(input int ant, input bit on);
    src_run[ant]   <= on;
    src_quota[ant] <= -1;
    @(posedge clk);
  endtask

  // stops the source and waits until the beat it was offering is taken
  task automatic pause(input int ant);
    int limit;
    src_run[ant] <= 1'b0;
    @(posedge clk);
    limit = 1000;
    while (tx_tvalid[ant] && limit > 0) begin
      @(posedge clk);
      limit--;
    end
  endtask

  // lets exactly count more samples in from a paused, idle source
  task automatic step(input int ant, input longint count);
    src_quota[ant] <= accepted[ant] + count;
    src_run[ant]   <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_acc(input int ant, input longint count);
    while (accepted[ant] < count) @(posedge clk);
  endtask

  task automatic wait_dac(input int ant, input longint count);
    while (dac_beats[ant] < count) @(posedge clk);
  endtask

  task automatic set_gap(input int ant, input int percent);
    src_gap[ant] <= percent;
    @(posedge clk);
  endtask

  task automatic set_stall(input int ant, input int percent);
    sink_stall[ant] <= percent;
    @(posedge clk);
  endtask

  task automatic mark(input string text);
    log_event("mark", text);
  endtask

  task automatic reset_pulse(input int cycles);
    log_event("reset", $sformatf("%0d", cycles));
    u_clkrst.pulse(cycles);
  endtask

  `include "hdfe_tb_script.svh"
  `include "tests_ctrl.svh"
  `include "tests_path.svh"
  `include "tests_obs.svh"
  `include "tests_eng.svh"
  `include "tests_loop.svh"
  `include "tests_meet.svh"
  `include "tests_probe_spec.svh"
  `include "tests_probe_reset.svh"
  `include "tests_probe_spec2.svh"
  `include "tests_probe_bus.svh"
  `include "tests_probe_miss.svh"
  `include "tests_probe_slot.svh"
  `include "tests_probe_kept.svh"

  initial begin
    string script;
    string test;
    bit found;
    u_clkrst.wait_release();
    if ($value$plusargs("SCRIPT=%s", script)) begin
      run_script(script);
    end else if ($value$plusargs("TEST=%s", test)) begin
      found = 1'b0;
      ctrl_dispatch(test, found);
      if (!found) path_dispatch(test, found);
      if (!found) obs_dispatch(test, found);
      if (!found) eng_dispatch(test, found);
      if (!found) loop_dispatch(test, found);
      if (!found) meet_dispatch(test, found);
      if (!found) probe_dispatch(test, found);
      if (!found) reset_probe_dispatch(test, found);
      if (!found) probe2_dispatch(test, found);
      if (!found) bus_dispatch(test, found);
      if (!found) miss_dispatch(test, found);
      if (!found) slot_dispatch(test, found);
      if (!found) kept_dispatch(test, found);
      if (!found) fail($sformatf("no test named %s", test));
    end else begin
      fail("neither +SCRIPT nor +TEST given");
    end
    finish_run();
  end

endmodule
