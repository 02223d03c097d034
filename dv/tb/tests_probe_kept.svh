// path resets placed on updates of state that the reset keeps

localparam int KEPT_HOLD = 16;
localparam int KEPT_LIMIT = 100000;
localparam int KEPT_METER_LEN = 1000;
localparam int KEPT_WINDOW_BEATS = KEPT_METER_LEN / 2;
localparam logic [31:0] KEPT_THRESH[`HDFE_CCDF_BINS] = '{
    32'h0, 32'h1, 32'h0010_0000, 32'h0040_0000, 32'h0100_0000, 32'h0200_0000, 32'h1000_0000,
    32'hffff_ffff
};
localparam logic [31:0] KEPT_LOUD = 32'h55f0_55f0;
localparam logic [31:0] KEPT_OVP_THRESH = 32'h2800_0000;
localparam int KEPT_QUIET = 12;
localparam int KEPT_BURST = 64;
localparam logic [31:0] KEPT_CLIP_CEIL = 32'h0000_0c00;
localparam logic [31:0] KEPT_DPD_ON = 32'h4000_0000;
localparam logic [31:0] KEPT_DPD_DELAY = 32'h4444_4444;
localparam logic [127:0] KEPT_LUT_BEAT = {4{32'h0000_7fff}};
localparam int KEPT_LUT_BEATS = 16;
localparam int KEPT_COUNT_SLACK = 12;
localparam longint KEPT_CAP_BEATS = `HDFE_CAP_SAMPLES / 2;
localparam longint KEPT_SYMBOL = 1024;
localparam logic [31:0] KEPT_REASON_RESET = 32'd6;

// checks by name: cases that broke them, cases seen, first break
int kept_bad[string];
int kept_seen[string];
string kept_first[string];

function automatic void kept_check(input string name, input bit ok, input string text);
  if (!kept_seen.exists(name)) begin
    kept_seen[name] = 0;
    kept_bad[name] = 0;
    kept_first[name] = "";
  end
  kept_seen[name]++;
  if (!ok) begin
    kept_bad[name]++;
    if (kept_first[name] == "") kept_first[name] = text;
    log_event("kept_break", $sformatf("%s %s", name, text));
  end
endfunction

function automatic void kept_verdicts();
  foreach (kept_seen[name]) probe_verdict(name, kept_bad[name], kept_seen[name], kept_first[name]);
endfunction

// every DAC beat and accepted sample of the watched antenna, by index since power-up
bit kept_watch = 1'b0;
int kept_ant = 0;
logic [63:0] kept_beat[longint];
longint kept_beat_cycle[longint];
longint kept_accept_cycle[longint];

initial begin
  forever begin
    @(posedge clk);
    if (kept_watch) begin
      if (dac_tvalid[kept_ant] === 1'b1 && dac_tready[kept_ant] === 1'b1) begin
        kept_beat[dac_beats[kept_ant]] = dac_tdata[64*kept_ant+:64];
        kept_beat_cycle[dac_beats[kept_ant]] = cycle;
      end
      if (tx_tvalid[kept_ant] === 1'b1 && tx_tready[kept_ant] === 1'b1)
        kept_accept_cycle[accepted[kept_ant]] = cycle;
    end
  end
end

// helpers

function automatic string kept_words(input logic [31:0] words[12]);
  string text;
  text = "";
  foreach (words[i]) text = {text, i ? "," : "", $sformatf("%0h", words[i])};
  return text;
endfunction

function automatic string kept_offset(input int offset);
  return offset < 0 ? $sformatf("%0d", offset) : $sformatf("+%0d", offset);
endfunction

function automatic bit kept_same(input logic [31:0] first[12], input logic [31:0] second[12]);
  foreach (first[i]) if (first[i] !== second[i]) return 1'b0;
  return 1'b1;
endfunction

task automatic kept_start(input int ant);
  kept_ant = ant;
  kept_watch = 1'b1;
  ctrl_settle();
endtask

task automatic kept_until(input longint target);
  while (cycle < target) @(posedge clk);
endtask

// the SOFT_RESET write acts in at + 2, so the reset holds from at + 4
task automatic kept_reset_at(input int ant, input longint at, output longint first);
  kept_until(at);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
  first = u_apb.done_cycle + 1;
endtask

task automatic kept_reset_now(input int ant, output longint first);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
  first = u_apb.done_cycle + 1;
endtask

// index of the first DAC beat after the release
task automatic kept_release(input int ant, output longint segment);
  segment = dac_beats[ant];
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
endtask

// first access cycle of a register read
task automatic kept_read_at(input logic [15:0] addr, output logic [31:0] value, output longint at);
  ctrl_read(addr, value);
  at = u_apb.done_cycle - 1;
endtask

task automatic kept_unmute(input int ant);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
endtask

// power meter

function automatic logic [15:0] kept_meter_reg(input int ant, input int index);
  if (index < 4) return ant_reg(ant, `HDFE_ANT_METER_WINDOW + 10'(4 * index));
  return ant_reg(ant, `HDFE_ANT_CCDF_COUNT + 10'(4 * (index - 4)));
endfunction

task automatic kept_snapshot(input int ant, output logic [31:0] words[12]);
  foreach (words[i]) ctrl_read(kept_meter_reg(ant, i), words[i]);
endtask

// snapshot words of the window whose first sample is the earlier one of beat first
function automatic bit kept_window(input longint first, output logic [31:0] words[12]);
  longint sum;
  longint peak;
  longint counts[`HDFE_CCDF_BINS];
  sum = 0;
  peak = 0;
  foreach (counts[i]) counts[i] = 0;
  for (longint beat = first; beat < first + KEPT_WINDOW_BEATS; beat++) begin
    if (!kept_beat.exists(beat)) return 1'b0;
    for (int half = 0; half < 2; half++) begin
      logic signed [15:0] i_part;
      logic signed [15:0] q_part;
      longint power;
      i_part = kept_beat[beat][32*half+:16];
      q_part = kept_beat[beat][32*half+16+:16];
      power = longint'(i_part) * longint'(i_part) + longint'(q_part) * longint'(q_part);
      sum += power;
      if (power > peak) peak = power;
      foreach (counts[i]) if (power >= longint'(KEPT_THRESH[i])) counts[i]++;
    end
  end
  words[0] = KEPT_METER_LEN;
  words[1] = sum[31:0];
  words[2] = sum[63:32];
  words[3] = peak[31:0];
  foreach (counts[i]) words[4+i] = counts[i][31:0];
  return 1'b1;
endfunction

function automatic longint kept_window_last(input longint segment, input int window);
  return segment + longint'(window + 1) * KEPT_WINDOW_BEATS - 1;
endfunction

task automatic kept_clear_meter(input int ant);
  apb_write(ant_reg(ant, `HDFE_ANT_METER_STATUS), 32'h3);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_METER_LSB + ant));
endtask

// window 0 after a release holds the segment's first samples only
task automatic kept_meter_restart(input int ant, input longint segment, input string label);
  logic [31:0] status;
  logic [31:0] seen[12];
  logic [31:0] wanted[12];
  bit known;
  wait_dac(ant, kept_window_last(segment, 0) + 10);
  ctrl_read(ant_reg(ant, `HDFE_ANT_METER_STATUS), status);
  kept_snapshot(ant, seen);
  known = kept_window(segment, wanted);
  kept_check("meter_restart", known && status[1:0] == 2'b01 && kept_same(seen, wanted),
             $sformatf("%s: METER_STATUS 0x%0h, snapshot %s, window 0 of the DAC beats %s", label,
                       status, kept_words(seen), known ? kept_words(wanted) : "not seen"));
  kept_clear_meter(ant);
endtask

// the reset placed offset cycles after the end E of window window, with the
// ready bit set at E when overrun is set
task automatic kept_meter_round(input int ant, inout longint segment, input int window,
                                input int offset, input bit overrun);
  logic [31:0] previous[12];
  logic [31:0] seen[12];
  logic [31:0] wanted[12];
  logic [31:0] ended[12];
  logic [31:0] status;
  logic [31:0] irq_status;
  longint last;
  longint placed;
  longint first;
  longint at;
  bit known;
  bit taken;
  bit full_rate;
  string label;
  label = $sformatf("reset at E%s, ready %0d at E", kept_offset(offset), overrun);
  last = kept_window_last(segment, window);

  // the window before is snapshot, then the ready bit is cleared or kept
  wait_dac(ant, kept_window_last(segment, window - 1) + 10);
  if (overrun) apb_write(ant_reg(ant, `HDFE_ANT_METER_STATUS), 32'h2);
  else apb_write(ant_reg(ant, `HDFE_ANT_METER_STATUS), 32'h3);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_METER_LSB + ant));
  kept_snapshot(ant, previous);
  known = kept_window(kept_window_last(segment, window - 1) - KEPT_WINDOW_BEATS + 1, wanted);
  kept_check("meter_before", known && kept_same(previous, wanted),
             $sformatf("%s: snapshot %s before the reset, window %0d of the DAC beats %s", label,
                       kept_words(previous), window - 1, known ? kept_words(wanted) : "not seen"));

  // E is two cycles after the last beat of the window is presented, and the
  // reset holds from four cycles after the beat presented where the call returns
  placed = last + offset - 2;
  forever begin
    @(posedge clk);
    if (dac_tvalid[ant] && dac_tready[ant] && dac_beats[ant] == placed) break;
    if (dac_beats[ant] > placed) break;
  end
  at = cycle;
  kept_reset_now(ant, first);
  full_rate = kept_beat_cycle.exists(placed) && kept_beat_cycle[placed] == at && first == at + 4;
  for (longint beat = placed + 1; beat <= placed + 3; beat++)
    full_rate &= kept_beat_cycle.exists(beat) && kept_beat_cycle[beat] == at + (beat - placed);
  kept_check("meter_placed", full_rate,
             $sformatf("%s: beat %0d presented in %0d, reset from %0d, beats not at full rate", label,
                       placed, at, first));

  wait_cycles(KEPT_HOLD);
  ctrl_read(ant_reg(ant, `HDFE_ANT_METER_STATUS), status);
  ctrl_read(`HDFE_REG_IRQ_STATUS, irq_status);
  kept_snapshot(ant, seen);
  // the path does not advance in the reset, so a window due to end in its
  // first cycle is abandoned like one due later
  taken = offset > 0;
  known = kept_window(last - KEPT_WINDOW_BEATS + 1, ended);
  wanted = taken && !overrun ? ended : previous;
  kept_check("meter_snapshot", (known || !taken) && kept_same(seen, wanted),
             $sformatf("%s: snapshot %s after the reset, %s expected, window %0d of the DAC beats %s",
                       label, kept_words(seen), kept_words(wanted), window,
                       known ? kept_words(ended) : "not presented whole"));
  kept_check("meter_status", status[1:0] == {taken && overrun, taken || overrun} &&
                 irq_status[`HDFE_IRQ_METER_LSB+ant] == (taken && !overrun),
             $sformatf("%s: METER_STATUS 0x%0h, IRQ_STATUS bit %0d %0d, expected 0x%0h and %0d",
                       label, status, `HDFE_IRQ_METER_LSB + ant,
                       irq_status[`HDFE_IRQ_METER_LSB+ant], {taken && overrun, taken || overrun},
                       taken && !overrun));

  kept_clear_meter(ant);
  kept_release(ant, segment);
  kept_unmute(ant);
  kept_meter_restart(ant, segment, label);
endtask

task automatic kept_test_meter();
  int ant;
  longint segment;
  longint first;
  longint last;
  longint rise;
  logic [31:0] seen[12];
  logic [31:0] wanted[12];
  bit known;
  int offsets[7];
  bit overruns[7];
  ant = NUM_ANT - 1;
  kept_start(ant);
  apb_write(ant_reg(ant, `HDFE_ANT_METER_LEN), KEPT_METER_LEN);
  foreach (KEPT_THRESH[i]) apb_write(ant_reg(ant, `HDFE_ANT_CCDF_THRESH + 10'(4 * i)), KEPT_THRESH[i]);
  ctrl_shadow(ant, `HDFE_GRP_OUT_CTRL, 32'h0);

  // a first reset starts the meter over with the new length
  kept_reset_now(ant, first);
  wait_cycles(KEPT_HOLD);
  kept_clear_meter(ant);
  kept_release(ant, segment);
  kept_unmute(ant);
  kept_meter_restart(ant, segment, "first release");

  // the end of a window without a reset, seen by its interrupt
  wait_dac(ant, kept_window_last(segment, 1) + 10);
  kept_clear_meter(ant);
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h1 << (`HDFE_IRQ_METER_LSB + ant));
  last = kept_window_last(segment, 2);
  rise = -1;
  repeat (3 * KEPT_WINDOW_BEATS) begin
    @(posedge clk);
    if (irq === 1'b1) begin
      rise = cycle;
      break;
    end
  end
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h0);
  kept_check("meter_timing", rise > 0 && kept_beat_cycle.exists(last) &&
                 rise - 1 == kept_beat_cycle[last] + 2,
             $sformatf("window end seen in %0d, last beat presented in %0d", rise - 1,
                       kept_beat_cycle.exists(last) ? kept_beat_cycle[last] : -1));
  kept_snapshot(ant, seen);
  known = kept_window(last - KEPT_WINDOW_BEATS + 1, wanted);
  kept_check("meter_before", known && kept_same(seen, wanted),
             $sformatf("window 2 without a reset: snapshot %s, DAC beats %s", kept_words(seen),
                       known ? kept_words(wanted) : "not seen"));
  kept_clear_meter(ant);

  offsets = '{-2, -1, 0, 1, -1, 0, 1};
  overruns = '{0, 0, 0, 0, 1, 1, 1};
  foreach (offsets[i]) kept_meter_round(ant, segment, i == 0 ? 4 : 2, offsets[i], overruns[i]);
  kept_watch = 1'b0;
  kept_verdicts();
endtask

// overpower fire

// quiet samples around one loud sample, so only its own DAC sample fires
task automatic kept_push_loud();
  repeat (KEPT_QUIET) g_ant[NUM_ANT-1].u_src.push(1'b0, 32'h0);
  g_ant[NUM_ANT-1].u_src.push(1'b0, KEPT_LOUD);
  repeat (KEPT_QUIET) g_ant[NUM_ANT-1].u_src.push(1'b0, 32'h0);
endtask

task automatic kept_wait_loud(input int ant, output longint at);
  at = -1;
  repeat (1000) begin
    @(posedge clk);
    if (tx_tvalid[ant] === 1'b1 && tx_tready[ant] === 1'b1 &&
        tx_tdata[32*ant+:32] === KEPT_LOUD) begin
      at = cycle;
      break;
    end
  end
  if (at < 0) fail("the loud sample was never accepted");
endtask

// cycle in which the loud sample's DAC beat is presented, -1 if none was
function automatic longint kept_loud_beat(input longint from);
  foreach (kept_beat[beat])
    if (beat >= from && kept_beat[beat][31:0] === KEPT_LOUD) return kept_beat_cycle[beat];
  return -1;
endfunction

task automatic kept_ovp_restart(input int ant);
  ctrl_wait_idle("restart", ant);
  apb_write(ant_reg(ant, `HDFE_ANT_OVP_STATUS), 32'h1 << `HDFE_OVP_FAULT_BIT);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_OVERPWR_LSB + ant));
  kept_unmute(ant);
  ctrl_wait_idle("unmute", ant);
  wait_cycles(200);
endtask

task automatic kept_test_ovp();
  int ant;
  int latency;
  longint loud;
  longint presented;
  longint rise;
  longint from;
  longint first;
  longint segment;
  longint nonzero;
  logic [31:0] fault;
  logic [31:0] irq_status;
  int offsets[3];
  ant = NUM_ANT - 1;
  if (!$value$plusargs("LATENCY=%d", latency)) begin
    fail("+LATENCY not given");
    return;
  end
  kept_start(ant);
  ctrl_shadow(ant, `HDFE_GRP_OUT_CTRL, 32'h0);
  ctrl_shadow(ant, `HDFE_GRP_OVP_THRESH, KEPT_OVP_THRESH);
  ctrl_shadow(ant, `HDFE_GRP_OVP_CTRL, 32'h0);
  kept_ovp_restart(ant);

  // a fire without a reset, seen by its interrupt, four cycles after its beat
  from = dac_beats[ant];
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h1 << (`HDFE_IRQ_OVERPWR_LSB + ant));
  kept_push_loud();
  kept_wait_loud(ant, loud);
  rise = -1;
  repeat (latency + 100) begin
    @(posedge clk);
    if (irq === 1'b1) begin
      rise = cycle;
      break;
    end
  end
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h0);
  presented = kept_loud_beat(from);
  kept_check("ovp_timing", presented == loud + latency + 2 && rise - 1 == presented + 4,
             $sformatf("loud sample accepted in %0d, its beat presented in %0d, fire seen in %0d",
                       loud, presented, rise - 1));
  kept_ovp_restart(ant);

  // the reset placed offset cycles after the fire cycle F, L + 6 cycles after
  // the loud sample is accepted
  offsets = '{-1, 0, 1};
  foreach (offsets[i]) begin
    bit fired;
    string label;
    label = $sformatf("reset at F%s", kept_offset(offsets[i]));
    fired = offsets[i] >= 0;
    from = dac_beats[ant];
    kept_push_loud();
    kept_wait_loud(ant, loud);
    kept_reset_at(ant, loud + latency + 2 + offsets[i], first);
    presented = kept_loud_beat(from);
    kept_check("ovp_placed", presented == loud + latency + 2 &&
                   first == presented + 4 + offsets[i],
               $sformatf("%s: beat presented in %0d, reset from %0d", label, presented, first));
    wait_cycles(KEPT_HOLD);
    ctrl_read(ant_reg(ant, `HDFE_ANT_OVP_STATUS), fault);
    ctrl_read(`HDFE_REG_IRQ_STATUS, irq_status);
    kept_check("ovp_fault", fault[`HDFE_OVP_FAULT_BIT] == fired &&
                   irq_status[`HDFE_IRQ_OVERPWR_LSB+ant] == fired,
               $sformatf("%s: OVP_STATUS 0x%0h, IRQ_STATUS bit %0d %0d, fault %0d expected", label,
                         fault, `HDFE_IRQ_OVERPWR_LSB + ant, irq_status[`HDFE_IRQ_OVERPWR_LSB+ant],
                         fired));

    // an unmute commit after the release unmutes only without a fault
    kept_release(ant, segment);
    kept_unmute(ant);
    ctrl_wait_idle("unmute after the reset", ant);
    wait_cycles(200);
    nonzero = dac_nonzero[ant];
    wait_cycles(300);
    nonzero = dac_nonzero[ant] - nonzero;
    kept_check("ovp_shut", (nonzero == 0) == fired,
               $sformatf("%s: %0d nonzero DAC beats in 300 cycles after the unmute commit", label,
                         nonzero));
    kept_ovp_restart(ant);
  end
  kept_watch = 1'b0;
  kept_verdicts();
endtask

// path counters

task automatic kept_counts(input int ant, output logic [31:0] stall, output logic [31:0] gap,
                           output longint stall_at, output longint gap_at);
  kept_read_at(ant_reg(ant, `HDFE_ANT_STALL_CNT), stall, stall_at);
  kept_read_at(ant_reg(ant, `HDFE_ANT_GAP_CNT), gap, gap_at);
endtask

task automatic kept_test_counts();
  int ant;
  logic [31:0] stall[3];
  logic [31:0] gap[3];
  logic [31:0] clip[4];
  logic [31:0] sat[4];
  logic [127:0] table_beats[$];
  longint stall_at;
  longint gap_at;
  longint clip_at;
  longint sat_at;
  longint at;
  longint first;
  longint segment;
  longint base;
  longint last;
  longint gaps;
  int latency;
  bit full_rate;
  int offsets[3];
  ant = NUM_ANT - 1;
  if (!$value$plusargs("LATENCY=%d", latency)) begin
    fail("+LATENCY not given");
    return;
  end
  kept_start(ant);

  // at full rate neither counter counts the reset, and the input buffer is
  // empty in the second and third cycles after the clearing write
  for (int round = 0; round < 3; round++) begin
    kept_counts(ant, stall[0], gap[0], stall_at, gap_at);
    wait_cycles(37 + 13 * round);
    kept_reset_now(ant, first);
    wait_cycles(KEPT_HOLD);
    kept_counts(ant, stall[1], gap[1], stall_at, gap_at);
    kept_release(ant, segment);
    wait_cycles(20);
    kept_counts(ant, stall[2], gap[2], stall_at, gap_at);
    kept_check("counts_full_rate", stall[1] == stall[0] && stall[2] == stall[0] &&
                   gap[1] == gap[0] && gap[2] == gap[0] + 2,
               $sformatf("round %0d: STALL_COUNT %0d, %0d in the reset, %0d after; GAP_COUNT %0d, %0d, %0d",
                         round, stall[0], stall[1], stall[2], gap[0], gap[1], gap[2]));
    wait_cycles(latency);
  end

  // DAC side held: every cycle before the reset stalls, none from it on
  set_stall(ant, 100);
  wait_cycles(200);
  kept_counts(ant, stall[0], gap[0], stall_at, gap_at);
  kept_reset_now(ant, first);
  wait_cycles(KEPT_HOLD);
  kept_counts(ant, stall[1], gap[1], at, at);
  kept_check("counts_stall", stall[1] - stall[0] == first - stall_at && gap[1] == gap[0],
             $sformatf("STALL_COUNT %0d read in %0d, %0d in the reset from %0d; GAP_COUNT %0d, %0d",
                       stall[0], stall_at, stall[1], first, gap[0], gap[1]));
  set_stall(ant, 0);
  kept_release(ant, segment);
  wait_cycles(latency);

  // input stopped: every cycle before the reset is a gap, none from it on
  pause(ant);
  wait_cycles(200);
  kept_counts(ant, stall[0], gap[0], stall_at, gap_at);
  kept_reset_now(ant, first);
  wait_cycles(KEPT_HOLD);
  kept_counts(ant, stall[1], gap[1], at, at);
  kept_check("counts_gap", gap[1] - gap[0] == first - gap_at && stall[1] == stall[0],
             $sformatf("GAP_COUNT %0d read in %0d, %0d in the reset from %0d; STALL_COUNT %0d, %0d",
                       gap[0], gap_at, gap[1], first, stall[0], stall[1]));
  kept_release(ant, segment);
  wait_cycles(100);

  // a burst from the stopped input: the buffer is empty from G, two cycles
  // after the last sample is accepted, and the reset holds from G + offset
  offsets = '{-1, 0, 1};
  foreach (offsets[i]) begin
    string label;
    label = $sformatf("reset at G%s", kept_offset(offsets[i]));
    base = accepted[ant];
    step(ant, KEPT_BURST);
    wait_acc(ant, base + 10);
    kept_read_at(ant_reg(ant, `HDFE_ANT_GAP_CNT), gap[0], gap_at);
    // returns at the end of the cycle that accepts burst sample N - 3 + offset
    wait_acc(ant, base + KEPT_BURST - 3 + offsets[i]);
    at = cycle;
    kept_reset_now(ant, first);
    wait_cycles(KEPT_HOLD);
    last = base + KEPT_BURST - 1;
    full_rate = first == at + 4;
    for (longint sample = base; sample <= last; sample++)
      full_rate &= kept_accept_cycle.exists(sample) &&
          kept_accept_cycle[sample] == kept_accept_cycle[base] + (sample - base);
    kept_check("counts_burst_placed", full_rate && first == kept_accept_cycle[last] + 2 + offsets[i],
               $sformatf("%s: burst not at full rate or reset from %0d, last sample in %0d", label,
                         first, kept_accept_cycle.exists(last) ? kept_accept_cycle[last] : -1));
    ctrl_read(ant_reg(ant, `HDFE_ANT_GAP_CNT), gap[1]);
    gaps = offsets[i] > 0 ? offsets[i] : 0;
    kept_check("counts_burst_gap", gap[1] - gap[0] == gaps,
               $sformatf("%s: GAP_COUNT %0d read in %0d, %0d in the reset, %0d more expected",
                         label, gap[0], gap_at, gap[1], gaps));
    kept_release(ant, segment);
    wait_cycles(100);
  end

  // clipped and saturated samples count on through a reset, with the LUTs
  // written once the forced token of the last release has left
  stream(ant, 1'b1);
  wait_cycles(latency + 100);
  table_beats = {};
  repeat (KEPT_LUT_BEATS) table_beats.push_back(KEPT_LUT_BEAT);
  for (int table_index = 0; table_index < NUM_LUT; table_index++)
    u_axi.write_full(ctrl_lut_addr(ant, 1, table_index), table_beats, RESP_OKAY);
  ctrl_shadow(ant, `HDFE_GRP_CLIP_CEIL, KEPT_CLIP_CEIL);
  ctrl_shadow(ant, `HDFE_GRP_DPD_CTRL, KEPT_DPD_ON);
  for (int word = `HDFE_GRP_DPD_DELAY0; word <= `HDFE_GRP_DPD_DELAY2; word++)
    ctrl_shadow(ant, word, KEPT_DPD_DELAY);
  ctrl_request(ant, `HDFE_MODE_SAMPLE, 1'b1);
  ctrl_wait_idle("clip and predistorter commit", ant);
  wait_cycles(200);
  for (int round = 0; round < 3; round++) begin
    string label;
    label = $sformatf("round %0d", round);
    kept_read_at(ant_reg(ant, `HDFE_ANT_CLIP_CNT), clip[0], clip_at);
    kept_read_at(ant_reg(ant, `HDFE_ANT_DPD_SAT), sat[0], sat_at);
    wait_cycles(5 + 7 * round);
    kept_reset_now(ant, first);
    wait_cycles(KEPT_HOLD);
    ctrl_read(ant_reg(ant, `HDFE_ANT_CLIP_CNT), clip[1]);
    ctrl_read(ant_reg(ant, `HDFE_ANT_DPD_SAT), sat[1]);
    wait_cycles(KEPT_HOLD);
    ctrl_read(ant_reg(ant, `HDFE_ANT_CLIP_CNT), clip[2]);
    ctrl_read(ant_reg(ant, `HDFE_ANT_DPD_SAT), sat[2]);
    kept_release(ant, segment);
    wait_cycles(latency + 200);
    ctrl_read(ant_reg(ant, `HDFE_ANT_CLIP_CNT), clip[3]);
    ctrl_read(ant_reg(ant, `HDFE_ANT_DPD_SAT), sat[3]);
    kept_check("counts_clip", clip[0] > 0 && clip[1] >= clip[0] &&
                   clip[1] - clip[0] <= 2 * (first - clip_at + KEPT_COUNT_SLACK) &&
                   clip[2] == clip[1] && clip[3] > clip[2],
               $sformatf("%s: CLIP_COUNT %0d read in %0d, %0d and %0d in the reset from %0d, %0d after",
                         label, clip[0], clip_at, clip[1], clip[2], first, clip[3]));
    kept_check("counts_sat", sat[0] > 0 && sat[1] >= sat[0] &&
                   sat[1] - sat[0] <= 2 * (first - sat_at + KEPT_COUNT_SLACK) &&
                   sat[2] == sat[1] && sat[3] > sat[2],
               $sformatf("%s: DPD_SAT %0d read in %0d, %0d and %0d in the reset from %0d, %0d after",
                         label, sat[0], sat_at, sat[1], sat[2], first, sat[3]));
  end
  kept_watch = 1'b0;
  kept_verdicts();
endtask

// captures

longint kept_time_offset;

task automatic kept_cap_regs(output logic [31:0] values[6]);
  ctrl_read(`HDFE_REG_OBS_STATUS, values[0]);
  ctrl_read(`HDFE_REG_CAP_DONE, values[1]);
  ctrl_read(`HDFE_REG_CAP_DISCARD, values[2]);
  ctrl_read(`HDFE_REG_CAP_REASON, values[3]);
  ctrl_read(`HDFE_REG_CAP_TIME_LO, values[4]);
  ctrl_read(`HDFE_REG_IRQ_STATUS, values[5]);
endtask

function automatic string kept_cap_text(input logic [31:0] values[6]);
  return $sformatf("OBS_STATUS 0x%0h, CAP_DONE %0d, CAP_DISCARDS %0d, CAP_REASON %0d, CAP_TIME_LO 0x%0h, IRQ_STATUS 0x%0h",
                   values[0], values[1], values[2], values[3], values[4], values[5]);
endfunction

// a single-shot capture to its finish, and the cycle c it started in
task automatic kept_capture(input string what, output longint start);
  logic [31:0] done;
  logic [31:0] low;
  logic [31:0] high;
  ctrl_read(`HDFE_REG_CAP_DONE, done);
  apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE);
  u_apb.poll(`HDFE_REG_CAP_DONE, done + 1, '1, KEPT_LIMIT, ctrl_matched);
  if (!ctrl_matched) fail($sformatf("%s: no capture finished", what));
  ctrl_read(`HDFE_REG_CAP_TIME_LO, low);
  ctrl_read(`HDFE_REG_CAP_TIME_HI, high);
  start = longint'({high, low}) - kept_time_offset;
  apb_write(`HDFE_REG_IRQ_STATUS, 32'h3 << `HDFE_IRQ_CAP_DONE);
endtask

// a request placed just after one symbol start at the tap, so the capture
// starts on the next one
task automatic kept_request(input longint reference, output longint start);
  longint next;
  @(posedge clk);
  next = reference + ((cycle + 10 - reference) / KEPT_SYMBOL + 1) * KEPT_SYMBOL;
  kept_until(next + 5);
  apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE);
  start = next + KEPT_SYMBOL;
endtask

task automatic kept_cap_release(input int ant, output longint reference, input string what);
  longint segment;
  kept_release(ant, segment);
  kept_unmute(ant);
  ctrl_wait_idle(what, ant);
  kept_capture(what, reference);
endtask

task automatic kept_test_capture();
  int ant;
  longint reference;
  longint start;
  longint first;
  logic [31:0] previous[6];
  logic [31:0] after[6];
  logic [31:0] busy;
  logic [31:0] eng_status;
  logic [31:0] aborts[2];
  int offsets[3];
  ant = NUM_ANT - 1;
  kept_start(ant);
  @(posedge clk);
  kept_time_offset = longint'(time_count) - cycle;
  obs_start_path(ant);
  obs_slot_grid(ant);
  obs_tdd("all", '0);
  apb_write(`HDFE_REG_OBS_SETTLE, 32'h0);
  obs_enable(32'h1 << ant, 0);
  apb_write(`HDFE_REG_IRQ_STATUS, '1);
  kept_capture("first capture", reference);

  // the next capture starts one symbol after the symbol start that precedes its request
  kept_request(reference, start);
  kept_capture("timing", reference);
  kept_check("capture_timing", reference == start,
             $sformatf("capture started in %0d, %0d predicted", reference, start));

  // the reset placed offset cycles after the start cycle c
  offsets = '{-1, 0, 1};
  foreach (offsets[i]) begin
    bit started;
    string label;
    label = $sformatf("reset at c%s", kept_offset(offsets[i]));
    started = offsets[i] > 0;
    kept_cap_regs(previous);
    kept_request(reference, start);
    kept_reset_at(ant, start + offsets[i] - 4, first);
    kept_check("capture_placed", first == start + offsets[i],
               $sformatf("%s: reset from %0d, c predicted %0d", label, first, start));
    wait_cycles(KEPT_HOLD);
    kept_cap_regs(after);
    kept_check("capture_start", after[0][1:0] == {!started, 1'b0} && after[1] == previous[1] &&
                   after[2] == previous[2] + started &&
                   after[3] == (started ? KEPT_REASON_RESET : previous[3]) &&
                   after[5][`HDFE_IRQ_CAP_DISCARD] == started &&
                   !after[5][`HDFE_IRQ_CAP_DONE],
               $sformatf("%s: before %s; after %s", label, kept_cap_text(previous),
                         kept_cap_text(after)));
    kept_cap_release(ant, reference, label);
  end

  // the reset placed offset cycles after the last busy cycle c + 8192, with
  // matrix-only runs on, so a run starts in that cycle if the path is out of reset
  foreach (offsets[i]) begin
    bit finished;
    string label;
    logic [63:0] start_time;
    label = $sformatf("reset at c+8192%s", kept_offset(offsets[i]));
    finished = offsets[i] >= 0;
    kept_cap_regs(previous);
    ctrl_read(`HDFE_REG_ENG_ABORTS, aborts[0]);
    apb_write(`HDFE_REG_ENG_CTRL, 32'h1);
    kept_request(reference, start);
    kept_until(start + 100);
    ctrl_read(`HDFE_REG_OBS_STATUS, busy);
    kept_reset_at(ant, start + KEPT_CAP_BEATS + offsets[i] - 4, first);
    kept_check("capture_placed", busy[0] && first == start + KEPT_CAP_BEATS + offsets[i],
               $sformatf("%s: OBS_STATUS 0x%0h in c+100, reset from %0d, c predicted %0d", label,
                         busy, first, start));
    wait_cycles(KEPT_HOLD);
    kept_cap_regs(after);
    ctrl_read(`HDFE_REG_ENG_STATUS, eng_status);
    ctrl_read(`HDFE_REG_ENG_ABORTS, aborts[1]);
    apb_write(`HDFE_REG_ENG_CTRL, 32'h0);
    start_time = 64'(start + kept_time_offset);
    kept_check("capture_end", after[0][1:0] == {finished, 1'b0} &&
                   after[1] == previous[1] + finished && after[2] == previous[2] + !finished &&
                   after[3] == (finished ? previous[3] : KEPT_REASON_RESET) &&
                   (!finished || after[4] == start_time[31:0]) &&
                   after[5][`HDFE_IRQ_CAP_DONE] == finished &&
                   after[5][`HDFE_IRQ_CAP_DISCARD] == !finished,
               $sformatf("%s: before %s; after %s; c at time 0x%0h", label, kept_cap_text(previous),
                         kept_cap_text(after), start_time));
    kept_check("capture_run", !eng_status[0] && aborts[1] == aborts[0] + (offsets[i] > 0),
               $sformatf("%s: ENG_STATUS 0x%0h, ENG_ABORTS %0d, %0d before", label, eng_status,
                         aborts[1], aborts[0]));
    kept_cap_release(ant, reference, label);
  end
  kept_watch = 1'b0;
  kept_verdicts();
endtask

task automatic kept_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "kept_meter": kept_test_meter();
    "kept_ovp": kept_test_ovp();
    "kept_counts": kept_test_counts();
    "kept_capture": kept_test_capture();
    default: found = 1'b0;
  endcase
endtask
