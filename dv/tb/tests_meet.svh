// requests that meet on one cycle: window handshakes, placed reads and writes

localparam int MEET_SYMBOL = 1024;
localparam int MEET_CAP_LIMIT = 40000;
localparam logic [31:0] MEET_ENG_RESET = 32'h1 << `HDFE_SOFT_ENGINE_BIT;

// every window handshake goes to the event log with the cycle it happens in
initial begin
  if ($test$plusargs("AXIMON")) begin
    forever begin
      @(posedge clk);
      if (rst_n === 1'b1) begin
        if (axi_arvalid && axi_arready)
          log_event("mon_ar", $sformatf("0x%06h %0d", axi_araddr, axi_arlen + 1));
        if (axi_rvalid && axi_rready)
          log_event("mon_r", $sformatf("%0d %032h %0d", axi_rresp, axi_rdata, axi_rlast));
        if (axi_awvalid && axi_awready)
          log_event("mon_aw", $sformatf("0x%06h %0d", axi_awaddr, axi_awlen + 1));
        if (axi_wvalid && axi_wready) log_event("mon_w", $sformatf("%032h", axi_wdata));
        if (axi_bvalid && axi_bready) log_event("mon_b", $sformatf("%0d", axi_bresp));
      end
    end
  end
end

// script op: the APB write's first access cycle is two cycles after the
// cycle in which DAC beat index beat of ant is presented
task automatic script_apb_w_at_dac(input int ant, input longint beat, input logic [15:0] addr,
                                   input logic [31:0] data);
  longint limit;
  limit = 0;
  forever begin
    @(posedge clk);
    if (dac_tvalid[ant] && dac_tready[ant] && dac_beats[ant] == beat) break;
    if (dac_beats[ant] > beat || ++limit > 2_000_000) begin
      fail($sformatf("apb_w_at_dac: DAC beat %0d of antenna %0d was never presented", beat, ant));
      return;
    end
  end
  log_event("dac_at", $sformatf("%0d %0d", ant, beat));
  apb_write(addr, data);
endtask

// helpers

task automatic meet_read_reg(input logic [15:0] addr, output logic [31:0] value);
  bit err;
  apb_read(addr, value, err);
  if (err) fail($sformatf("read 0x%04h answered pslverr", addr));
endtask

task automatic meet_log_reg(input string label, input logic [15:0] addr);
  logic [31:0] value;
  meet_read_reg(addr, value);
  log_event("meet_reg", $sformatf("%s 0x%04h 0x%08h", label, addr, value));
endtask

// AR handshake in the cycle whose time count is target, if arready is high
task automatic meet_read_at(input logic [63:0] target, input logic [23:0] addr, input int beats);
  logic [127:0] data[$];
  logic [  1:0] resp[$];
  if (time_count >= target - 64'd1) begin
    fail($sformatf("read placement at %0h is already past", target));
    return;
  end
  while (time_count != target - 64'd1) @(posedge clk);
  u_axi.read_raw(addr, beats, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, data, resp);
endtask

task automatic meet_fill_buffer(input int round, input int beats);
  logic [127:0] pattern[$];
  pattern = {};
  for (int i = 0; i < beats; i++)
    pattern.push_back({8'(round), 24'(i), 32'h5a5a_0000 + 32'(i), $urandom, $urandom});
  u_axi.write_full(`HDFE_WIN_CAP_X, pattern, RESP_OKAY);
  foreach (pattern[i]) log_event("meet_fill", $sformatf("%0d %0d %032h", round, i, pattern[i]));
endtask

task automatic meet_cap_time(output logic [63:0] start);
  logic [31:0] low;
  logic [31:0] high;
  meet_read_reg(`HDFE_REG_CAP_TIME_LO, low);
  meet_read_reg(`HDFE_REG_CAP_TIME_HI, high);
  start = {high, low};
endtask

task automatic meet_wait_full(input string what);
  bit matched;
  u_apb.poll(`HDFE_REG_OBS_STATUS, OBS_ST_FULL, OBS_ST_FULL, MEET_CAP_LIMIT, matched);
  if (!matched) fail($sformatf("%s: no finished capture", what));
endtask

// a capture that starts on the symbol start at the tap in the cycle whose
// time count is start, requested about 700 cycles ahead
task automatic meet_request_capture(input int round, input logic [63:0] start);
  while (time_count < start - 64'd900) @(posedge clk);
  meet_fill_buffer(round, 8);
  apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE | OBS_HOLD);
  mark($sformatf("meet_round %0d %016h", round, start));
endtask

// tests

// capture-buffer and matrix reads around the start of a capture and of
// the matrix-only run that processes it; every run is aborted once placed
task automatic meet_test_cap_start();
  int ant;
  int delay;
  logic [63:0] first;
  logic [63:0] start;
  logic [63:0] last;
  logic [127:0] reference[$];
  int round;
  ant   = obs_arg("ANT", 0);
  delay = obs_arg("DELAY", 5);
  wait_cycles(OBS_FLUSH);
  obs_start_path(ant);
  obs_slot_grid(ant);
  obs_tdd("all", '0);
  apb_write(`HDFE_REG_OBS_SETTLE, 32'h0);
  obs_enable(32'h1 << ant, delay);

  // first capture finds the symbol grid at the tap
  meet_fill_buffer(0, 8);
  apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE | OBS_HOLD);
  meet_wait_full("first capture");
  meet_cap_time(first);
  log_event("meet_first", $sformatf("%016h", first));

  // matrix contents before any run
  mark("meet_matrix_before");
  u_axi.read(`HDFE_WIN_MAT_BASE, 4, RESP_OKAY, reference);
  wait_cycles(20);

  // capture start: beat 0 taken at c - 2, c - 1 and c
  round = 1;
  for (int place = 0; place < 3; place++) begin
    start = first + 64'(MEET_SYMBOL) * 64'((time_count - first + 64'd1500) / 64'(MEET_SYMBOL));
    meet_request_capture(round, start);
    meet_read_at(start - 64'd5 + 64'(place), `HDFE_WIN_CAP_X, place == 0 ? 4 : 2);
    meet_wait_full("placed capture");
    meet_log_reg($sformatf("cap_time %0d", round), `HDFE_REG_CAP_TIME_LO);
    round++;
  end

  // capture's last cycle r, run start r + 1: matrix beat 1 taken at r and
  // at r + 1, and buffer beats taken from r - 2 to r + 3
  apb_write(`HDFE_REG_ENG_CTRL, 32'h1);
  for (int place = 0; place < 3; place++) begin
    start = first + 64'(MEET_SYMBOL) * 64'((time_count - first + 64'd1500) / 64'(MEET_SYMBOL));
    last  = start + 64'(delay) + 64'(`HDFE_CAP_SAMPLES / 2 - 1);
    meet_request_capture(round, start);
    case (place)
      0: meet_read_at(last - 64'd5, `HDFE_WIN_MAT_BASE, 4);
      1: meet_read_at(last - 64'd4, `HDFE_WIN_MAT_BASE, 4);
      default: meet_read_at(last - 64'd5, `HDFE_WIN_CAP_X, 6);
    endcase
    meet_log_reg($sformatf("eng_status %0d", round), `HDFE_REG_ENG_STATUS);
    meet_log_reg($sformatf("cap_time %0d", round), `HDFE_REG_CAP_TIME_LO);
    meet_log_reg($sformatf("obs_status %0d", round), `HDFE_REG_OBS_STATUS);
    apb_write(`HDFE_REG_SOFT_RESET, MEET_ENG_RESET);
    wait_cycles(8);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    wait_cycles(8);
    meet_log_reg($sformatf("eng_after %0d", round), `HDFE_REG_ENG_STATUS);
    round++;
  end
  meet_log_reg("aborts", `HDFE_REG_ENG_ABORTS);
  apb_write(`HDFE_REG_OBS_CTRL, 32'h0);
endtask

// beats of two bursts, started in the same cycle
task automatic meet_pair(input string name, input logic [23:0] read_addr, input int read_beats,
                         input logic [23:0] write_addr, input int write_beats,
                         input logic [1:0] write_resp);
  logic [127:0] data[$];
  mark($sformatf("meet_part %s", name));
  data = {};
  repeat (write_beats) data.push_back(ctrl_random_beat());
  @(posedge clk);
  fork
    if (read_beats > 0) begin
      logic [127:0] seen[$];
      logic [  1:0] resp[$];
      u_axi.read_raw(read_addr, read_beats, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, seen, resp);
    end
    if (write_beats > 0) u_axi.write_full(write_addr, data, write_resp);
  join
  wait_cycles(20);
endtask

// one-beat writes placed while a long read burst streams from the same memory
task automatic meet_writes_in_read(input string name, input logic [23:0] read_addr,
                                   input int read_beats, input logic [23:0] write_addr);
  longint begin_cycle;
  int offsets[$];
  offsets = {40, 80, 120};
  mark($sformatf("meet_part %s", name));
  @(posedge clk);
  begin_cycle = cycle;
  fork
    begin
      logic [127:0] seen[$];
      logic [  1:0] resp[$];
      u_axi.read_raw(read_addr, read_beats, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, seen, resp);
    end
    begin
      foreach (offsets[i]) begin
        while (cycle < begin_cycle + offsets[i]) @(posedge clk);
        u_axi.write1(write_addr + 24'(16 * i), ctrl_random_beat(), 16'hffff, RESP_OKAY);
      end
    end
  join
  wait_cycles(20);
endtask

// pace of each memory alone, in pairs on one memory and on two memories
task automatic meet_test_pace();
  int ant;
  logic [23:0] cap;
  logic [23:0] cap_y;
  logic [23:0] pulse;
  logic [23:0] lut;
  ant   = ctrl_ant();
  cap   = `HDFE_WIN_CAP_X;
  cap_y = `HDFE_WIN_CAP_Y;
  pulse = ctrl_pulse_addr(ant, 0, 1);
  lut   = ctrl_lut_addr(ant, 1, 0);
  ctrl_settle();

  // a lone one-beat write gives the write latency, then the first meeting
  // after rst_n and two more in one read burst
  meet_pair("lone_cap_write", cap, 0, cap_y, 1, RESP_OKAY);
  meet_writes_in_read("meetings", cap, 160, cap_y);

  // each memory alone
  meet_pair("cap_read", cap, 16, cap, 0, RESP_OKAY);
  meet_pair("cap_write", cap, 0, cap_y, 16, RESP_OKAY);
  meet_pair("pulse_read", pulse, 16, pulse, 0, RESP_OKAY);
  meet_pair("pulse_write", pulse, 0, pulse, 16, RESP_OKAY);
  meet_pair("lut_read", lut, 16, lut, 0, RESP_OKAY);
  meet_pair("lut_write", lut, 0, lut, 16, RESP_OKAY);
  meet_pair("mat_read", `HDFE_WIN_MAT_BASE, 16, cap, 0, RESP_OKAY);
  meet_pair("mat_write", cap, 0, `HDFE_WIN_MAT_BASE, 16, RESP_SLVERR);

  // a read and a write burst on one memory
  meet_pair("cap_both", cap, 24, cap_y, 24, RESP_OKAY);
  meet_pair("pulse_both", pulse, 24, pulse + 24'h200, 24, RESP_OKAY);
  meet_pair("lut_both", lut, 24, lut + 24'h400, 24, RESP_OKAY);
  meet_pair("mat_both", `HDFE_WIN_MAT_BASE, 24, `HDFE_WIN_MAT_BASE, 24, RESP_SLVERR);

  // bursts on two memories
  meet_pair("cap_read_lut_write", cap, 32, lut, 8, RESP_OKAY);
  meet_pair("mat_read_cap_write", `HDFE_WIN_MAT_BASE, 12, cap_y, 12, RESP_OKAY);
  meet_pair("lut_read_pulse_write", lut, 12, pulse, 12, RESP_OKAY);
endtask

task automatic meet_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "meet_cap_start": meet_test_cap_start();
    "meet_pace": meet_test_pace();
    default: found = 1'b0;
  endcase
endtask
