// write beats taken so far, and that count when each write response appears
longint probe2_w_beats;
longint probe2_b_seen[$];

initial begin
  bit waiting;
  probe2_w_beats = 0;
  waiting = 1'b0;
  forever begin
    @(posedge clk);
    if (rst_n !== 1'b1) continue;
    if (axi_bvalid === 1'b1 && !waiting) probe2_b_seen.push_back(probe2_w_beats);
    waiting = axi_bvalid === 1'b1 && axi_bready !== 1'b1;
    if (axi_wvalid === 1'b1 && axi_wready === 1'b1) probe2_w_beats++;
  end
end

// bursts into capture buffer x with wlast early, missing, one beat late and on time
task automatic probe2_test_wlast();
  int lengths[5];
  int marks[5];
  logic [127:0] data[$];
  logic [127:0] all[$];
  logic [127:0] seen[$];
  logic [23:0] addr;
  longint total;
  lengths = '{4, 3, 2, 1, 5};
  marks = '{0, 255, 0, -1, 2};
  addr = `HDFE_WIN_CAP_X + 24'h100;
  total = 0;
  all = {};
  wait_cycles(100);
  foreach (lengths[b]) begin
    data = {};
    repeat (lengths[b]) data.push_back(ctrl_random_beat());
    // the bound bus checker stops the run on a wlast out of step with
    // awlen, which AXI4 forbids, so every assertion is off for such a burst
    u_axi.set_wlast(marks[b]);
    if (marks[b] >= 0) $assertoff;
    u_axi.write_full(addr, data, RESP_OKAY);
    $asserton;
    total += lengths[b];
    if (probe2_b_seen.size() != b + 1)
      fail($sformatf("burst %0d: %0d write responses seen, %0d expected", b, probe2_b_seen.size(), b + 1));
    else if (probe2_b_seen[b] != total)
      fail($sformatf("burst %0d of %0d beats, wlast %s: response after %0d write beats, %0d expected", b,
                     lengths[b], marks[b] < 0 ? "on the last beat" : marks[b] >= lengths[b] ? "on no beat" :
                     $sformatf("on beat %0d", marks[b]), probe2_b_seen[b], total));
    u_axi.read(addr, lengths[b], RESP_OKAY, seen);
    foreach (data[i])
      if (seen.size() > i && seen[i] !== data[i])
        fail($sformatf("burst %0d: beat %0d read back 0x%032h, 0x%032h written", b, i, seen[i], data[i]));
    all = {all, data};
    addr += 24'(16 * lengths[b]);
  end
  u_axi.set_wlast(-1);

  // a later burst must not have written over an earlier one
  u_axi.read(`HDFE_WIN_CAP_X + 24'h100, all.size(), RESP_OKAY, seen);
  foreach (all[i])
    if (seen.size() > i && seen[i] !== all[i])
      fail($sformatf("beat %0d of the bursts read back 0x%032h at the end, 0x%032h written", i, seen[i],
                     all[i]));
endtask

// one antenna unmuted and enabled, continuous captures that the observation
// input, left idle, discards at once, and an interrupt for every discard
task automatic probe2_obs_start(input int ant, input longint period, input logic [31:0] slots,
                                input logic [31:0] pattern);
  wait_cycles(OBS_FLUSH);
  obs_start_path(ant);
  apb_write(`HDFE_REG_TDD_CTRL, slots);
  apb_write(`HDFE_REG_DL_PATTERN, pattern);
  apb_write(`HDFE_REG_OBS_SETTLE, 32'h0);
  obs_enable(32'h1 << ant, 0);
  apb_write(`HDFE_REG_IRQ_STATUS, '1);
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h1 << `HDFE_IRQ_CAP_DISCARD);
  apb_write(`HDFE_REG_OBS_CTRL, OBS_CONT);
  u_timing.set_slot(period, 0);
  log_event("probe2_slot", $sformatf("%0d", period));
endtask

// logs the next count capture starts, each seen by its discard interrupt
task automatic probe2_starts(input string label, input int count, input longint limit);
  longint first;
  for (int n = 0; n < count; n++) begin
    first = cycle;
    while (irq !== 1'b1 && cycle - first < limit) @(posedge clk);
    if (irq !== 1'b1) begin
      fail($sformatf("%s: no capture started within %0d cycles, %0d of %0d seen", label, limit, n, count));
      return;
    end
    log_event("probe2_start", label);
    apb_write(`HDFE_REG_IRQ_STATUS, 32'h1 << `HDFE_IRQ_CAP_DISCARD);
    wait_cycles(2);
  end
endtask

// slot 0 alone has a downlink symbol, under TDD_CTRL 63, 41 and 0
task automatic probe2_test_slots();
  int ant;
  longint period;
  ant = obs_arg("ANT", 0);
  period = obs_arg("PERIOD", 256);
  probe2_obs_start(ant, period, 32'd63, 32'h1);
  probe2_starts("slots63", 2, 45 * period);
  apb_write(`HDFE_REG_TDD_CTRL, 32'd41);
  probe2_starts("slots41", 1, 45 * period);
  apb_write(`HDFE_REG_TDD_CTRL, 32'd0);
  probe2_starts("slots0", 3, 45 * period);
endtask

// slots longer than 14 symbols, every symbol of the pattern downlink
task automatic probe2_test_symbols();
  int ant;
  longint period;
  ant = obs_arg("ANT", 0);
  period = obs_arg("PERIOD", 1280);
  probe2_obs_start(ant, period, 32'd1, 32'h3fff);
  probe2_starts("symbols", obs_arg("STARTS", 44), 2 * period);
endtask

task automatic probe2_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "probe2_wlast": probe2_test_wlast();
    "probe2_slots": probe2_test_slots();
    "probe2_symbols": probe2_test_symbols();
    default: found = 1'b0;
  endcase
endtask
