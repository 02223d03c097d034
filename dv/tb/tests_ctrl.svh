localparam logic [31:0] CTRL_ST_PEND = 32'h1 << `HDFE_CS_PENDING_BIT;
localparam logic [31:0] CTRL_ST_FLIGHT = 32'h1 << `HDFE_CS_FLIGHT_BIT;
localparam logic [31:0] CTRL_ST_BANK = 32'h1 << `HDFE_CS_BANK_BIT;
localparam logic [31:0] CTRL_ST_OWNER = 32'h1 << `HDFE_CS_OWNER_BIT;
localparam logic [31:0] CTRL_ST_FLIPPEND = 32'h1 << `HDFE_CS_FLIPPEND_BIT;
localparam logic [31:0] CTRL_ST_MODE = 32'h3 << `HDFE_CS_MODE_LSB;
localparam logic [31:0] CTRL_ST_BUSY = CTRL_ST_PEND | CTRL_ST_FLIGHT;
localparam logic [1:0] CTRL_MODE_BAD = 2'd3;
localparam int CTRL_SETTLE = 1500;
localparam int CTRL_IDLE_LIMIT = 6000;

bit ctrl_matched;

// helpers

function automatic int ctrl_ant();
  int ant;
  if (!$value$plusargs("ANT=%d", ant)) ant = NUM_ANT - 1;
  if (ant >= NUM_ANT) ant = NUM_ANT - 1;
  return ant;
endfunction

function automatic logic [31:0] ctrl_word(input logic [1:0] mode, input bit flip = 1'b0,
                                          input bit request = 1'b1, input bit cancel = 1'b0);
  logic [31:0] word;
  word = '0;
  word[`HDFE_CC_MODE_LSB+:`HDFE_MODE_W] = mode;
  word[`HDFE_CC_FLIP_BIT] = flip;
  word[`HDFE_CC_REQUEST_BIT] = request;
  word[`HDFE_CC_CANCEL_BIT] = cancel;
  return word;
endfunction

function automatic logic [15:0] ctrl_grp(input int ant, input bit active, input int word);
  return ant_reg(ant, (active ? `HDFE_ANT_ACTIVE : `HDFE_ANT_SHADOW) + 10'(4 * word));
endfunction

function automatic logic [31:0] ctrl_default(input int word);
  logic [31:0] defaults[`HDFE_GRP_MAPPED];
  defaults = '{
      `HDFE_DEF_CFR_THRESH,
      `HDFE_DEF_CFR_CTRL,
      `HDFE_DEF_CFR_THRESH,
      `HDFE_DEF_CFR_CTRL,
      `HDFE_DEF_CLIP_CEIL,
      `HDFE_DEF_DPD_CTRL,
      NUM_LUT > 8 ? `HDFE_DEF_DPD_DELAY0_LARGE : `HDFE_DEF_DPD_DELAY0_SMALL,
      NUM_LUT > 8 ? `HDFE_DEF_DPD_DELAY1_LARGE : `HDFE_DEF_DPD_DELAY1_SMALL,
      `HDFE_DEF_DPD_DELAY2_LARGE,
      `HDFE_DEF_TRIM,
      `HDFE_DEF_OUT_CTRL,
      `HDFE_DEF_OUT_RAMP
  };
  if (word == `HDFE_GRP_DPD_DELAY2 && NUM_LUT <= 8) return 32'h0;
  return word < `HDFE_GRP_MAPPED ? defaults[word] : 32'h0;
endfunction

function automatic logic [23:0] ctrl_lut_addr(input int ant, input int bank, input int table_index,
                                              input int entry = 0);
  return `HDFE_WIN_LUT_BASE + `HDFE_WIN_LUT_ANT * 24'(ant) + `HDFE_WIN_LUT_BANK * 24'(bank) +
        `HDFE_WIN_LUT_TABLE * 24'(table_index) + 24'(4 * entry);
endfunction

function automatic logic [23:0] ctrl_pulse_addr(input int ant, input int stage, input int bank,
                                                input int tap = 0);
  return `HDFE_WIN_PULSE_BASE + `HDFE_WIN_PULSE_ANT * 24'(ant) +
        `HDFE_WIN_PULSE_STAGE * 24'(stage) + `HDFE_WIN_PULSE_BANK * 24'(bank) + 24'(4 * tap);
endfunction

function automatic logic [127:0] ctrl_random_beat();
  return {$urandom, $urandom, $urandom, $urandom};
endfunction

task automatic ctrl_read(input logic [15:0] addr, output logic [31:0] data);
  bit err;
  apb_read(addr, data, err);
  if (err) fail($sformatf("read 0x%04h: unexpected pslverr", addr));
endtask

task automatic ctrl_expect(input string what, input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1);
  logic [31:0] data;
  ctrl_read(addr, data);
  if ((data & mask) !== (expected & mask))
    fail($sformatf(
         "%s: 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h",
         what,
         addr,
         data,
         expected,
         mask
         ));
endtask

task automatic ctrl_status(input int ant, output logic [31:0] status);
  ctrl_read(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), status);
endtask

task automatic ctrl_expect_status(input string what, input int ant, input logic [31:0] expected,
                                  input logic [31:0] mask);
  ctrl_expect({what, ", COMMIT_STATUS"}, ant_reg(ant, `HDFE_ANT_COMMIT_STAT), expected, mask);
endtask

task automatic ctrl_epoch(input int ant, output logic [31:0] epoch);
  ctrl_read(ant_reg(ant, `HDFE_ANT_EPOCH), epoch);
endtask

task automatic ctrl_expect_epoch(input string what, input int ant, input logic [31:0] expected);
  ctrl_expect({what, ", EPOCH"}, ant_reg(ant, `HDFE_ANT_EPOCH), expected);
endtask

task automatic ctrl_irq_clear();
  apb_write(`HDFE_REG_IRQ_STATUS, '1);
endtask

task automatic ctrl_expect_irq(input string what, input int bit_index, input bit expected);
  ctrl_expect({what, ", IRQ_STATUS"}, `HDFE_REG_IRQ_STATUS, 32'(expected) << bit_index,
              32'h1 << bit_index);
endtask

task automatic ctrl_request(input int ant, input logic [1:0] mode, input bit flip = 1'b0,
                            input bit expect_err = 1'b0);
  apb_write(ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), ctrl_word(mode, flip), 4'hf, expect_err);
endtask

task automatic ctrl_cancel(input int ant);
  apb_write(ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), ctrl_word(2'd0, 1'b0, 1'b0, 1'b1));
endtask

task automatic ctrl_tag(input int ant, input logic [63:0] tag);
  apb_write(ant_reg(ant, `HDFE_ANT_TAG_LO), tag[31:0]);
  apb_write(ant_reg(ant, `HDFE_ANT_TAG_HI), tag[63:32]);
endtask

task automatic ctrl_shadow(input int ant, input int word, input logic [31:0] value);
  apb_write(ctrl_grp(ant, 1'b0, word), value);
endtask

// lets the forced tokens of the last reset leave every running path
task automatic ctrl_settle();
  for (int a = 0; a < NUM_ANT; a++) wait_acc(a, accepted[a] + CTRL_SETTLE);
endtask

task automatic ctrl_wait_idle(input string what, input int ant);
  u_apb.poll(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), 32'h0, CTRL_ST_BUSY, CTRL_IDLE_LIMIT,
             ctrl_matched);
  if (!ctrl_matched) fail($sformatf("%s: antenna %0d never became idle", what, ant));
endtask

task automatic ctrl_wait_time(input logic [63:0] count);
  while (time_count != count) @(posedge clk);
endtask

task automatic ctrl_wait_past(input logic [63:0] count);
  while (time_count <= count) @(posedge clk);
endtask

task automatic ctrl_commit_waits(input int ant, output int waits);
  ctrl_cancel(ant);
  waits = u_apb.done_waits;
endtask

// the count steps to target at the second edge from now
task automatic ctrl_time_set(input logic [63:0] target);
  u_timing.jump(longint'(target - time_count - 64'd1));
endtask

task automatic ctrl_land(input string what, input int ant, input bit flip = 1'b0);
  ctrl_request(ant, `HDFE_MODE_SAMPLE, flip);
  ctrl_wait_idle(what, ant);
endtask

// a stream runs at full rate when it is accepted every cycle, and so does
// its DAC side once the path is full
task automatic ctrl_watch_full_rate(input int ant, input int cycles, input bit dac_too = 1'b1);
  int missed;
  int dac_missed;
  missed = 0;
  dac_missed = 0;
  repeat (cycles) begin
    @(posedge clk);
    if (!(tx_tvalid[ant] && tx_tready[ant])) missed++;
    if (dac_too && !(dac_tvalid[ant] && dac_tready[ant])) dac_missed++;
  end
  if (missed != 0 || dac_missed != 0)
    fail($sformatf(
         "antenna %0d disturbed: %0d input and %0d DAC cycles without a transfer in %0d",
         ant,
         missed,
         dac_missed,
         cycles
         ));
endtask

task automatic ctrl_watch_held(input int ant, input int cycles);
  int bad;
  bad = 0;
  repeat (cycles) begin
    @(posedge clk);
    if (tx_tready[ant] !== 1'b0 || dac_tvalid[ant] !== 1'b0) bad++;
  end
  if (bad != 0)
    fail($sformatf(
         "antenna %0d: tready or DAC tvalid high in %0d of %0d reset cycles", ant, bad, cycles));
endtask

// time count

task automatic ctrl_test_time();
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] again;
  logic [63:0] first;
  logic [63:0] seen;
  logic [63:0] last;
  ctrl_time_set(64'h0000_0001_ffff_ff80);
  wait_cycles(2);
  for (int i = 0; i < 60; i++) begin
    first = time_count + 64'd1;
    ctrl_read(`HDFE_REG_TIME_LO, low);
    last = u_apb.done_time;
    ctrl_read(`HDFE_REG_TIME_HI, high);
    seen = {high, low};
    if (seen < first || seen > last)
      fail($sformatf("TIME_HI:TIME_LO 0x%016h outside 0x%016h to 0x%016h", seen, first, last));
  end
  u_timing.jump(-64'sh1_0000_0000);
  ctrl_read(`HDFE_REG_TIME_HI, again);
  check_value("TIME_HI after a jump without a TIME_LO read", again, high);
  u_timing.hold(5);
  ctrl_read(`HDFE_REG_TIME_LO, low);
  ctrl_read(`HDFE_REG_TIME_HI, high);
  if ({high, low} > time_count || {high, low} + 64'd16 < time_count)
    fail($sformatf("TIME_HI:TIME_LO 0x%08h_%08h far from count 0x%016h", high, low, time_count));
endtask

// commit modes

task automatic ctrl_test_commit_sample();
  int ant;
  logic [31:0] epoch;
  logic [31:0] others[NUM_ANT];
  logic [31:0] value;
  ant   = ctrl_ant();
  value = 32'h2000_3000;
  ctrl_settle();
  for (int a = 0; a < NUM_ANT; a++) ctrl_epoch(a, others[a]);
  epoch = others[ant];
  pause(ant);
  ctrl_irq_clear();
  ctrl_shadow(ant, `HDFE_GRP_TRIM, value);
  ctrl_expect("shadow TRIM", ctrl_grp(ant, 1'b0, `HDFE_GRP_TRIM), value);
  ctrl_expect("active TRIM before the request", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM),
              `HDFE_DEF_TRIM);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  ctrl_expect_status("sample commit requested", ant, CTRL_ST_PEND | (32'd2 << 8),
                     CTRL_ST_BUSY | CTRL_ST_MODE | CTRL_ST_FLIPPEND);
  ctrl_expect("COMMIT_CTRL while pending", ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), ctrl_word(
              `HDFE_MODE_SAMPLE, 1'b0, 1'b0), 32'h13);
  wait_cycles(64);
  ctrl_expect("active TRIM with no sample accepted", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM),
              `HDFE_DEF_TRIM);
  ctrl_expect_epoch("no sample accepted", ant, epoch);
  ctrl_expect_status("no sample accepted", ant, CTRL_ST_PEND, CTRL_ST_BUSY);
  ctrl_expect_irq("no sample accepted", `HDFE_IRQ_LANDED_LSB + ant, 1'b0);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  ctrl_expect_status("one sample accepted", ant, CTRL_ST_FLIGHT, CTRL_ST_BUSY);
  ctrl_expect("active TRIM after one sample", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), value);
  ctrl_expect_epoch("one sample accepted", ant, epoch + 1);
  ctrl_expect_irq("one sample accepted", `HDFE_IRQ_LANDED_LSB + ant, 1'b1);
  stream(ant, 1'b1);
  ctrl_wait_idle("sample commit", ant);
  for (int a = 0; a < NUM_ANT; a++) begin
    if (a == ant) continue;
    ctrl_expect_epoch($sformatf("antenna %0d untouched", a), a, others[a]);
    ctrl_expect($sformatf("antenna %0d active TRIM", a), ctrl_grp(a, 1'b1, `HDFE_GRP_TRIM),
                `HDFE_DEF_TRIM);
    ctrl_expect_irq($sformatf("antenna %0d", a), `HDFE_IRQ_LANDED_LSB + a, 1'b0);
  end
endtask

task automatic ctrl_test_commit_symbol();
  int ant;
  int symbol_length;
  longint lead_samples;
  logic [31:0] epoch;
  logic [31:0] value;
  logic [15:0] clip_active;
  ant = ctrl_ant();
  clip_active = ctrl_grp(ant, 1'b1, `HDFE_GRP_CLIP_CEIL);
  value = 32'h0000_6000;
  if (!$value$plusargs("SYMLEN=%d", symbol_length)) symbol_length = 64;
  ctrl_settle();
  pause(ant);
  if (accepted[ant] % symbol_length == 0) begin
    step(ant, 1);
    wait_acc(ant, src_quota[ant]);
  end
  lead_samples = symbol_length - accepted[ant] % symbol_length;
  ctrl_epoch(ant, epoch);
  ctrl_shadow(ant, `HDFE_GRP_CLIP_CEIL, value);
  ctrl_request(ant, `HDFE_MODE_SYMBOL);
  ctrl_expect_status("symbol commit requested", ant, CTRL_ST_PEND | (32'd1 << 8),
                     CTRL_ST_BUSY | CTRL_ST_MODE);
  step(ant, lead_samples);
  wait_acc(ant, src_quota[ant]);
  ctrl_expect_status($sformatf("%0d samples without tuser", lead_samples), ant, CTRL_ST_PEND,
                     CTRL_ST_BUSY);
  ctrl_expect("active CLIP_CEIL before the start of symbol", clip_active, `HDFE_DEF_CLIP_CEIL);
  ctrl_expect_epoch("before the start of symbol", ant, epoch);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  ctrl_expect_status("start of symbol accepted", ant, CTRL_ST_FLIGHT, CTRL_ST_BUSY);
  ctrl_expect("active CLIP_CEIL at the start of symbol", clip_active, value);
  ctrl_expect_epoch("start of symbol accepted", ant, epoch + 1);
  stream(ant, 1'b1);
  ctrl_wait_idle("symbol commit", ant);

  // with gaps in the stream
  set_gap(ant, 40);
  ctrl_shadow(ant, `HDFE_GRP_CLIP_CEIL, `HDFE_DEF_CLIP_CEIL);
  ctrl_request(ant, `HDFE_MODE_SYMBOL);
  ctrl_wait_idle("symbol commit with gaps", ant);
  ctrl_expect_epoch("symbol commit with gaps", ant, epoch + 2);
  ctrl_expect("active CLIP_CEIL back", clip_active, `HDFE_DEF_CLIP_CEIL);
  set_gap(ant, 0);
endtask

task automatic ctrl_test_commit_tag();
  int ant;
  logic [31:0] epoch;
  logic [63:0] tag;
  ant = ctrl_ant();
  ctrl_settle();
  ctrl_epoch(ant, epoch);
  ctrl_irq_clear();

  // one cycle before the tag, then long after it
  pause(ant);
  tag = time_count + 64'd400;
  ctrl_tag(ant, tag);
  ctrl_shadow(ant, `HDFE_GRP_TRIM, 32'h1111_2222);
  ctrl_request(ant, `HDFE_MODE_TAG);
  ctrl_expect_status("tag commit requested", ant, CTRL_ST_PEND, CTRL_ST_BUSY | CTRL_ST_MODE);
  ctrl_wait_time(tag - 64'd3);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  check_value("harness: time count of the sample before the tag", accepted_time[ant], tag - 64'd1);
  ctrl_expect_status("sample one cycle before the tag", ant, CTRL_ST_PEND, CTRL_ST_BUSY);
  ctrl_expect_epoch("sample one cycle before the tag", ant, epoch);
  ctrl_expect("active TRIM before the tag", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), `HDFE_DEF_TRIM);
  ctrl_wait_past(tag + 64'd50);
  ctrl_expect_status("tag passed with no sample", ant, CTRL_ST_PEND, CTRL_ST_BUSY);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  ctrl_expect_status("first sample after the tag", ant, CTRL_ST_FLIGHT, CTRL_ST_BUSY);
  ctrl_expect_epoch("first sample after the tag", ant, epoch + 1);
  ctrl_expect("active TRIM after the tag", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), 32'h1111_2222);
  stream(ant, 1'b1);
  ctrl_wait_idle("late tag commit", ant);

  // a sample exactly at the tag
  pause(ant);
  tag = time_count + 64'd300;
  ctrl_tag(ant, tag);
  ctrl_shadow(ant, `HDFE_GRP_TRIM, 32'h3333_4444);
  ctrl_request(ant, `HDFE_MODE_TAG);
  ctrl_wait_time(tag - 64'd2);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  check_value("harness: time count of the sample at the tag", accepted_time[ant], tag);
  ctrl_expect_status("sample at the tag", ant, CTRL_ST_FLIGHT, CTRL_ST_BUSY);
  ctrl_expect_epoch("sample at the tag", ant, epoch + 2);
  ctrl_expect("active TRIM at the tag", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), 32'h3333_4444);
  stream(ant, 1'b1);
  ctrl_wait_idle("tag commit", ant);

  // streaming at full rate across a tag far ahead
  tag = time_count + 64'd5000;
  ctrl_tag(ant, tag);
  ctrl_shadow(ant, `HDFE_GRP_TRIM, `HDFE_DEF_TRIM);
  ctrl_request(ant, `HDFE_MODE_TAG);
  ctrl_wait_time(tag - 64'd20);
  ctrl_expect_status("streaming before the tag", ant, CTRL_ST_PEND, CTRL_ST_BUSY);
  ctrl_wait_idle("streaming tag commit", ant);
  ctrl_expect_epoch("streaming tag commit", ant, epoch + 3);
  ctrl_expect_irq("no rejection", `HDFE_IRQ_REJECT_LSB + ant, 1'b0);
endtask

// tag lead, armed at the lead and rejected one cycle inside it
task automatic ctrl_test_tag_lead();
  int ant;
  int waits;
  logic [31:0] epoch;
  logic [63:0] start;
  logic [63:0] tag;
  ant = ctrl_ant();
  ctrl_settle();
  ctrl_epoch(ant, epoch);
  for (int lead = `HDFE_TAG_LEAD; lead >= `HDFE_TAG_LEAD - 1; lead--) begin
    ctrl_commit_waits(ant, waits);
    ctrl_irq_clear();
    start = time_count + 64'd200;
    tag   = start + 64'd2 + 64'(lead);
    ctrl_tag(ant, tag);
    ctrl_shadow(ant, `HDFE_GRP_OUT_RAMP, 32'h80 + 32'(lead));
    ctrl_wait_time(start);
    ctrl_request(ant, `HDFE_MODE_TAG);
    if (u_apb.done_time - 64'(waits) != tag - 64'(lead)) begin
      fail($sformatf(
           "harness: request written at count 0x%0h, 0x%0h planned",
           u_apb.done_time - 64'(waits),
           tag - 64'(lead)
           ));
      continue;
    end
    ctrl_wait_past(tag + 64'd100);
    ctrl_wait_idle($sformatf("tag %0d ahead", lead), ant);
    if (lead >= `HDFE_TAG_LEAD) begin
      epoch++;
      ctrl_expect_irq($sformatf("tag %0d ahead", lead), `HDFE_IRQ_REJECT_LSB + ant, 1'b0);
      ctrl_expect_irq($sformatf("tag %0d ahead", lead), `HDFE_IRQ_LANDED_LSB + ant, 1'b1);
      ctrl_expect("tag at the lead", ctrl_grp(ant, 1'b1, `HDFE_GRP_OUT_RAMP), 32'h80 + 32'(lead));
    end else begin
      ctrl_expect_irq($sformatf("tag %0d ahead", lead), `HDFE_IRQ_REJECT_LSB + ant, 1'b1);
      ctrl_expect_irq($sformatf("tag %0d ahead", lead), `HDFE_IRQ_LANDED_LSB + ant, 1'b0);
      ctrl_expect("tag inside the lead", ctrl_grp(ant, 1'b1, `HDFE_GRP_OUT_RAMP),
                  32'h80 + 32'(lead + 1));
    end
    ctrl_expect_epoch($sformatf("tag %0d ahead", lead), ant, epoch);
  end

  // a tag in the past
  ctrl_irq_clear();
  ctrl_tag(ant, time_count - 64'd50);
  ctrl_shadow(ant, `HDFE_GRP_OUT_RAMP, 32'h40);
  ctrl_request(ant, `HDFE_MODE_TAG);
  ctrl_expect_status("past tag", ant, 32'h0, CTRL_ST_BUSY);
  ctrl_expect_irq("past tag", `HDFE_IRQ_REJECT_LSB + ant, 1'b1);
  wait_cycles(200);
  ctrl_expect_epoch("past tag", ant, epoch);
endtask

// steps of the time count while a tag is armed
task automatic ctrl_test_tag_jumps();
  int ant;
  logic [31:0] epoch;
  logic [63:0] tag;
  string kind;
  ant = ctrl_ant();
  ctrl_settle();
  ctrl_epoch(ant, epoch);

  // steps with no tag armed reject nothing
  ctrl_irq_clear();
  u_timing.jump(1000);
  u_timing.jump(-20);
  u_timing.hold(4);
  pause(ant);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  u_timing.jump(77);
  u_timing.hold(2);
  ctrl_expect_status("sample commit across time steps", ant, CTRL_ST_PEND, CTRL_ST_BUSY);
  ctrl_expect_irq("time steps with no tag armed", `HDFE_IRQ_REJECT_LSB + ant, 1'b0);
  ctrl_cancel(ant);
  stream(ant, 1'b1);

  for (int kind_index = 0; kind_index < 5; kind_index++) begin
    ctrl_irq_clear();
    tag = time_count + (kind_index == 3 ? 64'd100 : 64'd3000);
    ctrl_tag(ant, tag);
    ctrl_shadow(ant, `HDFE_GRP_OUT_RAMP, 32'h100 + 32'(kind_index));
    ctrl_request(ant, `HDFE_MODE_TAG);
    ctrl_expect_status("tag armed", ant, CTRL_ST_PEND, CTRL_ST_BUSY);
    wait_cycles(16);
    case (kind_index)
      0: begin
        kind = "jump forward";
        u_timing.jump(10);
      end
      1: begin
        kind = "jump back";
        u_timing.jump(-10);
      end
      2: begin
        kind = "hold";
        u_timing.hold(3);
      end
      3: begin
        kind = "jump past the tag";
        u_timing.jump(400);
      end
      default: begin
        kind = "one-cycle hold";
        u_timing.jump(0);
      end
    endcase
    wait_cycles(4);
    ctrl_expect_irq(kind, `HDFE_IRQ_REJECT_LSB + ant, 1'b1);
    ctrl_expect_status(kind, ant, 32'h0, CTRL_ST_BUSY);
    ctrl_wait_past(tag + 64'd100);
    ctrl_expect_epoch(kind, ant, epoch);
    ctrl_expect_irq(kind, `HDFE_IRQ_LANDED_LSB + ant, 1'b0);
    ctrl_expect({kind, ", active OUT_RAMP"}, ctrl_grp(ant, 1'b1, `HDFE_GRP_OUT_RAMP),
                `HDFE_DEF_OUT_RAMP);
  end
endtask

// refusals while busy
task automatic ctrl_test_busy();
  int ant;
  logic [31:0] epoch;
  logic [15:0] commit_ctrl;
  ant = ctrl_ant();
  commit_ctrl = ant_reg(ant, `HDFE_ANT_COMMIT_CTRL);
  ctrl_settle();
  ctrl_epoch(ant, epoch);
  ctrl_tag(ant, 64'h0123_4567_89ab_cdef);
  ctrl_shadow(ant, `HDFE_GRP_TRIM, 32'h0800_0800);
  pause(ant);
  ctrl_irq_clear();
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  for (int phase = 0; phase < 2; phase++) begin
    string what;
    what = phase ? "in flight" : "pending";
    ctrl_irq_clear();
    ctrl_request(ant, `HDFE_MODE_SAMPLE, 1'b0, 1'b1);
    ctrl_expect_irq({what, ", second request"}, `HDFE_IRQ_REFUSE_LSB + ant, 1'b1);
    ctrl_irq_clear();
    ctrl_request(ant, `HDFE_MODE_TAG, 1'b0, 1'b1);
    ctrl_expect_irq({what, ", second request in tag mode"}, `HDFE_IRQ_REFUSE_LSB + ant, 1'b1);
    apb_write(commit_ctrl, ctrl_word(CTRL_MODE_BAD), 4'hf, 1'b1);
    apb_write(commit_ctrl, ctrl_word(`HDFE_MODE_SAMPLE, 1'b0, 1'b1, 1'b1), 4'hf, 1'b1);
    apb_write(ctrl_grp(ant, 1'b0, `HDFE_GRP_TRIM), 32'h0fff_0fff, 4'hf, 1'b1);
    apb_write(ctrl_grp(ant, 1'b0, `HDFE_GRP_CLIP_CEIL), 32'h0000_1000, 4'h1, 1'b1);
    apb_write(ant_reg(ant, `HDFE_ANT_TAG_LO), 32'h0, 4'hf, 1'b1);
    apb_write(ant_reg(ant, `HDFE_ANT_TAG_HI), 32'h0, 4'hf, 1'b1);
    ctrl_expect({what, ", shadow TRIM"}, ctrl_grp(ant, 1'b0, `HDFE_GRP_TRIM), 32'h0800_0800);
    ctrl_expect({what, ", shadow CLIP_CEIL"}, ctrl_grp(ant, 1'b0, `HDFE_GRP_CLIP_CEIL),
                `HDFE_DEF_CLIP_CEIL);
    ctrl_expect({what, ", TAG_LO"}, ant_reg(ant, `HDFE_ANT_TAG_LO), 32'h89ab_cdef);
    ctrl_expect({what, ", TAG_HI"}, ant_reg(ant, `HDFE_ANT_TAG_HI), 32'h0123_4567);
    ctrl_cancel(ant);
    if (phase == 0) begin
      ctrl_expect_status("cancel drops the pending commit", ant, 32'h0, CTRL_ST_BUSY);
      ctrl_request(ant, `HDFE_MODE_SAMPLE);
      step(ant, 1);
      wait_acc(ant, src_quota[ant]);
      ctrl_expect_status("landed", ant, CTRL_ST_FLIGHT, CTRL_ST_BUSY);
    end else begin
      ctrl_expect_status("cancel while in flight", ant, CTRL_ST_FLIGHT, CTRL_ST_BUSY);
    end
  end
  ctrl_expect_epoch("one landing", ant, epoch + 1);
  ctrl_expect("active TRIM", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), 32'h0800_0800);
  stream(ant, 1'b1);
  ctrl_wait_idle("busy", ant);

  // malformed requests with nothing pending
  ctrl_irq_clear();
  apb_write(commit_ctrl, ctrl_word(CTRL_MODE_BAD), 4'hf, 1'b1);
  ctrl_expect_irq("mode 3", `HDFE_IRQ_REFUSE_LSB + ant, 1'b1);
  ctrl_irq_clear();
  apb_write(commit_ctrl, ctrl_word(`HDFE_MODE_SAMPLE, 1'b0, 1'b1, 1'b1), 4'hf, 1'b1);
  ctrl_expect_irq("request with cancel", `HDFE_IRQ_REFUSE_LSB + ant, 1'b1);
  wait_cycles(100);
  ctrl_expect_status("malformed requests", ant, 32'h0, CTRL_ST_BUSY);
  ctrl_expect_epoch("malformed requests", ant, epoch + 1);
  ctrl_shadow(ant, `HDFE_GRP_TRIM, `HDFE_DEF_TRIM);
  apb_write(ant_reg(ant, `HDFE_ANT_TAG_LO), 32'h0);
endtask

task automatic ctrl_test_cancel();
  int ant;
  int waits;
  logic [31:0] epoch;
  ant = ctrl_ant();
  ctrl_settle();
  ctrl_epoch(ant, epoch);
  ctrl_cancel(ant);
  ctrl_shadow(ant, `HDFE_GRP_TRIM, 32'h1000_1000);

  // pending sample commit
  pause(ant);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  ctrl_cancel(ant);
  ctrl_expect_status("cancelled", ant, 32'h0, CTRL_ST_BUSY);
  step(ant, 8);
  wait_acc(ant, src_quota[ant]);
  ctrl_expect_epoch("cancelled sample commit", ant, epoch);
  ctrl_expect("cancelled sample commit", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), `HDFE_DEF_TRIM);
  stream(ant, 1'b1);

  // pending tag commit
  ctrl_tag(ant, time_count + 64'd300);
  ctrl_request(ant, `HDFE_MODE_TAG);
  ctrl_cancel(ant);
  ctrl_wait_past(time_count + 64'd400);
  ctrl_expect_epoch("cancelled tag commit", ant, epoch);
  ctrl_expect_status("cancelled tag commit", ant, 32'h0, CTRL_ST_BUSY);

  // cancel in the landing cycle
  pause(ant);
  ctrl_commit_waits(ant, waits);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  fork
    ctrl_cancel(ant);
    step(ant, 1);
  join
  wait_acc(ant, src_quota[ant]);
  if (accepted_time[ant] != u_apb.done_time - 64'(waits))
    fail($sformatf(
         "harness: sample at count 0x%0h, cancel at 0x%0h",
         accepted_time[ant],
         u_apb.done_time - 64'(waits)
         ));
  ctrl_expect_epoch("cancel in the landing cycle", ant, epoch + 1);
  ctrl_expect("cancel in the landing cycle", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), 32'h1000_1000);
  stream(ant, 1'b1);
  ctrl_wait_idle("cancel in the landing cycle", ant);
endtask

task automatic ctrl_test_epoch();
  int ant;
  logic [31:0] epoch;
  logic [31:0] others[NUM_ANT];
  ant = ctrl_ant();
  ctrl_settle();
  for (int a = 0; a < NUM_ANT; a++) ctrl_epoch(a, others[a]);
  epoch = others[ant];
  ctrl_land("first landing", ant);
  ctrl_expect_epoch("landing", ant, epoch + 1);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
  wait_cycles(20);
  ctrl_expect_epoch("path reset asserted", ant, epoch + 2);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
  wait_cycles(20);
  ctrl_expect_epoch("path reset written again while asserted", ant, epoch + 2);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
  wait_cycles(20);
  ctrl_expect_epoch("path reset released", ant, epoch + 2);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
  wait_cycles(20);
  ctrl_expect_epoch("short path reset", ant, epoch + 3);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << `HDFE_SOFT_ENGINE_BIT);
  wait_cycles(20);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
  ctrl_expect_epoch("engine reset", ant, epoch + 3);
  ctrl_settle();
  ctrl_land("landing after resets", ant);
  ctrl_expect_epoch("landing after resets", ant, epoch + 4);
  for (int a = 0; a < NUM_ANT; a++)
    if (a != ant) ctrl_expect_epoch($sformatf("antenna %0d untouched", a), a, others[a]);
endtask

// LUT bank flips and ownership

task automatic ctrl_test_flip();
  int ant;
  logic [31:0] epoch;
  ant = ctrl_ant();
  ctrl_settle();
  ctrl_epoch(ant, epoch);
  ctrl_expect_status("after reset", ant, 32'h0, CTRL_ST_BANK | CTRL_ST_OWNER | CTRL_ST_FLIPPEND);
  pause(ant);
  ctrl_request(ant, `HDFE_MODE_SAMPLE, 1'b1);
  ctrl_expect_status("flip pending", ant, CTRL_ST_PEND | CTRL_ST_FLIPPEND,
                     CTRL_ST_BUSY | CTRL_ST_FLIPPEND | CTRL_ST_BANK);
  ctrl_expect("COMMIT_CTRL with a flip pending", ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), ctrl_word(
              `HDFE_MODE_SAMPLE, 1'b1, 1'b0), 32'h13);
  wait_cycles(30);
  ctrl_expect_status("flip pending, no sample", ant, CTRL_ST_PEND | CTRL_ST_FLIPPEND,
                     CTRL_ST_BUSY | CTRL_ST_FLIPPEND | CTRL_ST_BANK);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  ctrl_expect_status("flip landed", ant, CTRL_ST_FLIGHT | CTRL_ST_FLIPPEND | CTRL_ST_BANK,
                     CTRL_ST_BUSY | CTRL_ST_FLIPPEND | CTRL_ST_BANK);
  ctrl_expect_epoch("flip landed", ant, epoch + 1);
  stream(ant, 1'b1);
  ctrl_wait_idle("flip", ant);
  ctrl_expect_status("flip left the path", ant, CTRL_ST_BANK, CTRL_ST_FLIPPEND | CTRL_ST_BANK);
  ctrl_land("commit without a flip", ant);
  ctrl_expect_status("commit without a flip", ant, CTRL_ST_BANK, CTRL_ST_BANK);
  ctrl_land("second flip", ant, 1'b1);
  ctrl_expect_status("second flip", ant, 32'h0, CTRL_ST_BANK | CTRL_ST_FLIPPEND);
  ctrl_expect_epoch("three landings", ant, epoch + 3);
endtask

task automatic ctrl_owner(input int ant, input bit engine);
  apb_write(ant_reg(ant, `HDFE_ANT_ADAPT_CTRL), 32'(engine));
  u_apb.poll(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), engine ? CTRL_ST_OWNER : 32'h0, CTRL_ST_OWNER,
             2000, ctrl_matched);
endtask

task automatic ctrl_test_adapt_owner();
  int ant;
  logic [31:0] status;
  logic [31:0] epoch;
  longint first;
  ant = ctrl_ant();
  ctrl_settle();
  ctrl_epoch(ant, epoch);

  // flip refused while the engine owns
  ctrl_owner(ant, 1'b1);
  ctrl_irq_clear();
  ctrl_request(ant, `HDFE_MODE_SAMPLE, 1'b1, 1'b1);
  ctrl_expect_irq("flip while the engine owns", `HDFE_IRQ_FLIPREF_LSB + ant, 1'b1);
  ctrl_expect_status("flip while the engine owns", ant, CTRL_ST_OWNER,
                     CTRL_ST_BUSY | CTRL_ST_OWNER | CTRL_ST_BANK);
  ctrl_land("commit without a flip while the engine owns", ant);
  ctrl_expect_status("commit without a flip while the engine owns", ant, CTRL_ST_OWNER,
                     CTRL_ST_OWNER | CTRL_ST_BANK);
  ctrl_expect_epoch("one landing", ant, epoch + 1);
  ctrl_owner(ant, 1'b0);

  // handover waits for the flip to leave the path
  pause(ant);
  ctrl_request(ant, `HDFE_MODE_SAMPLE, 1'b1);
  apb_write(ant_reg(ant, `HDFE_ANT_ADAPT_CTRL), 32'h1);
  repeat (10) begin
    wait_cycles(20);
    ctrl_expect_status("flip pending", ant, CTRL_ST_PEND | CTRL_ST_FLIPPEND,
                       CTRL_ST_BUSY | CTRL_ST_FLIPPEND | CTRL_ST_OWNER);
  end
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  repeat (5) begin
    wait_cycles(20);
    ctrl_expect_status("flip in flight", ant, CTRL_ST_FLIGHT | CTRL_ST_FLIPPEND | CTRL_ST_BANK,
                       CTRL_ST_BUSY | CTRL_ST_FLIPPEND | CTRL_ST_OWNER | CTRL_ST_BANK);
  end
  stream(ant, 1'b1);
  first = cycle;
  do begin
    ctrl_status(ant, status);
    if (status[`HDFE_CS_OWNER_BIT] && (status & (CTRL_ST_BUSY | CTRL_ST_FLIPPEND)) != 0)
      fail($sformatf("engine owns while the flip is still in the path, status 0x%08h", status));
  end while (!status[`HDFE_CS_OWNER_BIT] && cycle - first < CTRL_IDLE_LIMIT);
  if (!status[`HDFE_CS_OWNER_BIT]) fail("engine never became owner after the flip left");
  ctrl_expect_epoch("two landings", ant, epoch + 2);
  ctrl_owner(ant, 1'b0);
  ctrl_expect_status("software owns again", ant, CTRL_ST_BANK, CTRL_ST_OWNER | CTRL_ST_BANK);
endtask

// interrupts

task automatic ctrl_test_irq();
  int ant;
  int waits;
  logic [31:0] valid;
  logic [31:0] pending;
  ant   = ctrl_ant();
  valid = 32'(1 << `HDFE_IRQ_CAP_DONE) | 32'(1 << `HDFE_IRQ_CAP_DISCARD);
  for (int a = 0; a < NUM_ANT; a++) valid |= 32'h1111 << a;
  ctrl_settle();
  ctrl_irq_clear();
  ctrl_expect("IRQ_STATUS cleared", `HDFE_REG_IRQ_STATUS, 32'h0, 32'h0000_ffff);
  wait_cycles(3);
  check_value("irq with nothing pending", irq, 1'b0);

  // refused request, disabled then enabled
  apb_write(ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), ctrl_word(CTRL_MODE_BAD), 4'hf, 1'b1);
  ctrl_expect_irq("refused", `HDFE_IRQ_REFUSE_LSB + ant, 1'b1);
  ctrl_expect("refused, disabled", `HDFE_REG_IRQ_PENDING, 32'h0);
  wait_cycles(3);
  check_value("irq while disabled", irq, 1'b0);
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h1 << (`HDFE_IRQ_REFUSE_LSB + ant));
  ctrl_expect("IRQ_ENABLE", `HDFE_REG_IRQ_ENABLE, 32'h1 << (`HDFE_IRQ_REFUSE_LSB + ant));
  ctrl_expect("refused, enabled", `HDFE_REG_IRQ_PENDING, 32'h1 << (`HDFE_IRQ_REFUSE_LSB + ant));
  wait_cycles(3);
  check_value("irq while enabled", irq, 1'b1);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'h0);
  ctrl_expect_irq("write of zero", `HDFE_IRQ_REFUSE_LSB + ant, 1'b1);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_REFUSE_LSB + ant));
  ctrl_expect_irq("write of one", `HDFE_IRQ_REFUSE_LSB + ant, 1'b0);
  wait_cycles(3);
  check_value("irq after the clear", irq, 1'b0);

  // byte strobes on the clear
  apb_write(ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), ctrl_word(CTRL_MODE_BAD), 4'hf, 1'b1);
  ctrl_land("landing", ant);
  ctrl_expect_irq("landing", `HDFE_IRQ_LANDED_LSB + ant, 1'b1);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff, 4'h1);
  ctrl_expect_irq("byte 0 cleared", `HDFE_IRQ_REFUSE_LSB + ant, 1'b0);
  ctrl_expect_irq("byte 1 kept", `HDFE_IRQ_LANDED_LSB + ant, 1'b1);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff, 4'h0);
  ctrl_expect_irq("no strobe", `HDFE_IRQ_LANDED_LSB + ant, 1'b1);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff, 4'h2);
  ctrl_expect_irq("byte 1 cleared", `HDFE_IRQ_LANDED_LSB + ant, 1'b0);

  // landing in the cycle of its clear
  pause(ant);
  apb_write(`HDFE_REG_IRQ_STATUS, 32'h0);
  waits = u_apb.done_waits;
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  fork
    apb_write(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_LANDED_LSB + ant));
    step(ant, 1);
  join
  wait_acc(ant, src_quota[ant]);
  if (accepted_time[ant] != u_apb.done_time - 64'(waits))
    fail($sformatf(
         "harness: sample at count 0x%0h, clear at 0x%0h",
         accepted_time[ant],
         u_apb.done_time - 64'(waits)
         ));
  ctrl_expect_irq("landing and clear in one cycle", `HDFE_IRQ_LANDED_LSB + ant, 1'b1);
  stream(ant, 1'b1);
  ctrl_wait_idle("landing and clear", ant);

  // rejected tag and refused flip
  ctrl_irq_clear();
  ctrl_tag(ant, time_count - 64'd10);
  ctrl_request(ant, `HDFE_MODE_TAG);
  ctrl_expect_irq("past tag", `HDFE_IRQ_REJECT_LSB + ant, 1'b1);
  ctrl_owner(ant, 1'b1);
  ctrl_request(ant, `HDFE_MODE_SAMPLE, 1'b1, 1'b1);
  ctrl_expect_irq("flip refused", `HDFE_IRQ_FLIPREF_LSB + ant, 1'b1);
  ctrl_owner(ant, 1'b0);

  // everything enabled, no bit outside the built antennas
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'hffff_ffff);
  ctrl_read(`HDFE_REG_IRQ_PENDING, pending);
  if ((pending & ~valid & 32'h0000_ffff) != 0)
    fail($sformatf("IRQ_PENDING 0x%08h has bits of antennas beyond NUM_ANT", pending));
  check_value("IRQ_PENDING of this antenna", pending & (32'h1111 << ant), 32'h0101 << ant);
  wait_cycles(3);
  check_value("irq with everything enabled", irq, 1'b1);
  ctrl_irq_clear();
  ctrl_expect("all cleared", `HDFE_REG_IRQ_STATUS, 32'h0, 32'h0000_ffff);
  wait_cycles(3);
  check_value("irq after clearing everything", irq, 1'b0);
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h0);
endtask

// memory window

task automatic ctrl_test_axi_decode();
  logic [23:0] holes[$];
  logic [127:0] beat;
  logic [127:0] data[$];
  int ant;
  ant = ctrl_ant();
  holes = {
    `HDFE_WIN_CAP_SIZE,
    24'h0f_fff0,
    `HDFE_WIN_PULSE_BASE + `HDFE_WIN_PULSE_ANT * 24'(NUM_ANT),
    24'h1f_fff0,
    `HDFE_WIN_LUT_BASE + `HDFE_WIN_LUT_ANT * 24'(NUM_ANT),
    ctrl_lut_addr(0, 0, NUM_LUT),
    ctrl_lut_addr(ant, 1, NUM_LUT),
    ctrl_lut_addr(ant, 1, 15, 60),
    24'h2f_fff0,
    `HDFE_WIN_COEF_BASE + 24'h00_0200,
    24'h3f_fff0,
    24'h80_0000,
    24'hff_fff0
  };
  if (NUM_ANT < 4) begin
    holes.push_back(ctrl_pulse_addr(3, 0, 0));
    holes.push_back(ctrl_lut_addr(3, 1, 0));
  end
  ctrl_settle();
  foreach (holes[i]) begin
    u_axi.read(holes[i], 1, RESP_DECERR, data);
    u_axi.write1(holes[i], ctrl_random_beat(), 16'hffff, RESP_DECERR);
  end

  // the engine memories are read only
  u_axi.write1(`HDFE_WIN_MAT_BASE, ctrl_random_beat(), 16'hffff, RESP_SLVERR);
  u_axi.write1(`HDFE_WIN_COEF_BASE, ctrl_random_beat(), 16'hffff, RESP_SLVERR);

  // what is mapped answers OKAY
  beat = ctrl_random_beat();
  u_axi.write1(ctrl_lut_addr(ant, 1, NUM_LUT - 1, 60), beat, 16'hffff, RESP_OKAY);
  u_axi.read1(ctrl_lut_addr(ant, 1, NUM_LUT - 1, 60), beat, RESP_OKAY);
  for (int stage = 0; stage < 2; stage++) begin
    beat = ctrl_random_beat();
    u_axi.write1(ctrl_pulse_addr(ant, stage, 1, 252), beat, 16'hffff, RESP_OKAY);
    u_axi.read1(ctrl_pulse_addr(ant, stage, 1, 252), beat, RESP_OKAY);
  end
  for (int signal = 0; signal < 3; signal++) begin
    logic [23:0] addr;
    addr = `HDFE_WIN_CAP_BASE + 24'h01_0000 * 24'(signal) + 24'h00_fff0;
    beat = ctrl_random_beat();
    u_axi.write1(addr, beat, 16'hffff, RESP_OKAY);
    u_axi.read1(addr, beat, RESP_OKAY);
  end
endtask

task automatic ctrl_test_axi_errors();
  int ant;
  logic [23:0] base;
  logic [23:0] edge_addr;
  logic [127:0] start[$];
  logic [127:0] data[$];
  logic [127:0] seen[$];
  logic [15:0] strb[$];
  logic [1:0] resp[$];
  logic [1:0] single;
  logic [127:0] beat;
  ant  = ctrl_ant();
  base = ctrl_lut_addr(ant, 1, 0);
  ctrl_settle();
  start = {};
  for (int i = 0; i < 4; i++) start.push_back(ctrl_random_beat());
  u_axi.write_full(base, start, RESP_OKAY);

  // size and burst
  data = {ctrl_random_beat(), ctrl_random_beat()};
  strb = {16'hffff, 16'hffff};
  for (int kind = 0; kind < 4; kind++) begin
    logic [2:0] size;
    logic [1:0] burst;
    size  = kind == 0 ? 3'd3 : kind == 1 ? 3'd5 : 3'd4;
    burst = kind == 2 ? 2'b00 : kind == 3 ? 2'b10 : `HDFE_AXI_BURST_INCR;
    u_axi.write_raw(base, data, strb, size, burst, single);
    if (single !== RESP_SLVERR)
      fail($sformatf(
           "write with size %0d burst %0d: %s, expected SLVERR", size, burst, resp_name(single)));
    u_axi.read_raw(base, 2, size, burst, seen, resp);
    foreach (resp[i])
    if (resp[i] !== RESP_SLVERR)
      fail($sformatf(
           "read beat %0d with size %0d burst %0d: %s, expected SLVERR",
           i,
           size,
           burst,
           resp_name(
               resp[i]
           )
           ));
  end
  u_axi.read(base, 4, RESP_OKAY, seen);
  foreach (start[i])
    if (seen[i] !== start[i]) fail($sformatf("beat %0d written by a refused burst", i));

  // strobes
  beat = ctrl_random_beat();
  u_axi.write1(base, beat, 16'h0001, RESP_SLVERR);
  u_axi.write1(base, beat, 16'h0ff8, RESP_SLVERR);
  u_axi.write1(base, beat, 16'h0000, RESP_OKAY);
  u_axi.read1(base, start[0], RESP_OKAY);
  u_axi.write1(base, beat, 16'hf0f0, RESP_OKAY);
  start[0] = {beat[127:96], start[0][95:64], beat[63:32], start[0][31:0]};
  u_axi.read1(base, start[0], RESP_OKAY);

  // worst response of a burst, each beat decoded alone
  data = {ctrl_random_beat(), ctrl_random_beat(), ctrl_random_beat()};
  strb = {16'hffff, 16'h007f, 16'hffff};
  u_axi.write(base + 24'h10, data, strb, RESP_SLVERR);
  u_axi.read(base + 24'h10, 3, RESP_OKAY, seen);
  check_value("first beat of a burst with a partial strobe", seen[0], data[0]);
  check_value("partial beat", seen[1], start[2]);
  check_value("last beat of a burst with a partial strobe", seen[2], data[2]);

  edge_addr = ctrl_lut_addr(ant, 1, NUM_LUT - 1, 60);
  data = {ctrl_random_beat(), ctrl_random_beat()};
  strb = {16'hffff, 16'hffff};
  u_axi.write(edge_addr, data, strb, RESP_DECERR);
  u_axi.read1(edge_addr, data[0], RESP_OKAY);
  data = {ctrl_random_beat(), ctrl_random_beat(), ctrl_random_beat()};
  strb = {16'hffff, 16'h0007, 16'hffff};
  u_axi.write(edge_addr - 24'h10, data, strb, RESP_DECERR);
  u_axi.read_raw(edge_addr - 24'h10, 3, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, seen, resp);
  if (resp.size() == 3) begin
    check_value("read across the last LUT, beat 0", resp[0], RESP_OKAY);
    check_value("read across the last LUT, beat 1", resp[1], RESP_OKAY);
    check_value("read across the last LUT, beat 2", resp[2], RESP_DECERR);
    check_value("data of beat 0", seen[0], data[0]);
  end

  // a long burst
  data = {};
  for (int i = 0; i < 64; i++) data.push_back(ctrl_random_beat());
  u_axi.write_full(ctrl_lut_addr(ant, 1, 0), data, RESP_OKAY);
  u_axi.read(ctrl_lut_addr(ant, 1, 0), 64, RESP_OKAY, seen);
  foreach (data[i])
    if (seen[i] !== data[i]) fail($sformatf("long burst beat %0d read back wrong", i));
endtask

task automatic ctrl_test_lut_owner();
  int ant;
  logic [127:0] beat;
  logic [127:0] earlier[$];
  logic [127:0] later[$];
  ant = ctrl_ant();
  ctrl_settle();

  // bank 0 active
  beat = ctrl_random_beat();
  u_axi.write1(ctrl_lut_addr(ant, 1, 2, 8), beat, 16'hffff, RESP_OKAY);
  u_axi.read1(ctrl_lut_addr(ant, 1, 2, 8), beat, RESP_OKAY);
  u_axi.read(ctrl_lut_addr(ant, 0, 2), 4, RESP_OKAY, earlier);
  u_axi.write1(ctrl_lut_addr(ant, 0, 2, 4), ctrl_random_beat(), 16'hffff, RESP_SLVERR);
  u_axi.read(ctrl_lut_addr(ant, 0, 2), 4, RESP_OKAY, later);
  foreach (earlier[i])
    if (earlier[i] !== later[i])
      fail($sformatf("active bank changed by a refused write, beat %0d", i));

  // bank 1 active after a flip
  ctrl_land("flip", ant, 1'b1);
  ctrl_expect_status("flip", ant, CTRL_ST_BANK, CTRL_ST_BANK);
  u_axi.write1(ctrl_lut_addr(ant, 1, 2, 8), ctrl_random_beat(), 16'hffff, RESP_SLVERR);
  u_axi.read1(ctrl_lut_addr(ant, 1, 2, 8), beat, RESP_OKAY);
  beat = ctrl_random_beat();
  u_axi.write1(ctrl_lut_addr(ant, 0, 2, 8), beat, 16'hffff, RESP_OKAY);
  u_axi.read1(ctrl_lut_addr(ant, 0, 2, 8), beat, RESP_OKAY);

  // token in flight
  pause(ant);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  u_axi.write1(ctrl_lut_addr(ant, 0, 3), beat, 16'hffff, RESP_OKAY);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  ctrl_expect_status("token in flight", ant, CTRL_ST_FLIGHT, CTRL_ST_BUSY);
  u_axi.write1(ctrl_lut_addr(ant, 0, 3), ~beat, 16'hffff, RESP_SLVERR);
  u_axi.read1(ctrl_lut_addr(ant, 0, 3), beat, RESP_OKAY);
  stream(ant, 1'b1);
  ctrl_wait_idle("token", ant);
  u_axi.write1(ctrl_lut_addr(ant, 0, 3), ~beat, 16'hffff, RESP_OKAY);
  u_axi.read1(ctrl_lut_addr(ant, 0, 3), ~beat, RESP_OKAY);

  // engine owns
  ctrl_owner(ant, 1'b1);
  u_axi.write1(ctrl_lut_addr(ant, 0, 3), beat, 16'hffff, RESP_SLVERR);
  u_axi.read1(ctrl_lut_addr(ant, 0, 3), ~beat, RESP_OKAY);
  ctrl_owner(ant, 1'b0);
  u_axi.write1(ctrl_lut_addr(ant, 0, 3), beat, 16'hffff, RESP_OKAY);

  // other antennas keep their own bank 0 active
  for (int a = 0; a < NUM_ANT; a++) begin
    if (a == ant) continue;
    u_axi.write1(ctrl_lut_addr(a, 0, 0), beat, 16'hffff, RESP_SLVERR);
    u_axi.write1(ctrl_lut_addr(a, 1, 0), beat, 16'hffff, RESP_OKAY);
  end
endtask

// resets in mid-traffic

task automatic ctrl_unmute_all(input logic [63:0] tag);
  for (int a = 0; a < NUM_ANT; a++) begin
    ctrl_shadow(a, `HDFE_GRP_OUT_CTRL, 32'h0);
    ctrl_tag(a, tag);
    ctrl_request(a, `HDFE_MODE_TAG);
  end
  ctrl_wait_past(tag);
  for (int a = 0; a < NUM_ANT; a++) ctrl_wait_idle("unmute", a);
endtask

task automatic ctrl_test_reset_hw();
  logic [127:0] kept[$];
  logic [127:0] seen[$];
  logic [31:0] time_low;
  logic [63:0] tag;
  int gap;
  int ant;
  ant = ctrl_ant();
  ctrl_settle();
  kept = {};
  for (int i = 0; i < 2; i++) kept.push_back(ctrl_random_beat());
  u_axi.write_full(ctrl_lut_addr(ant, 1, 1), kept, RESP_OKAY);
  u_timing.jump(64'sh1_0000_0000);
  ctrl_read(`HDFE_REG_TIME_LO, time_low);
  tag = time_count + 64'd3000;
  for (int a = 0; a < NUM_ANT; a++) begin
    ctrl_shadow(a, `HDFE_GRP_TRIM, 32'h1234_5678);
    ctrl_land("before the reset", a, a == ant);
    ctrl_shadow(a, `HDFE_GRP_CLIP_CEIL, 32'h0000_5000);
    ctrl_tag(a, tag);
    ctrl_request(a, `HDFE_MODE_TAG);
  end
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'hffff);
  wait_cycles(17);

  gap = u_axi.gap_percent;
  u_axi.gap_percent = 0;
  fork
    reset_pulse(24);
    begin
      wait_cycles(2);
      for (int a = 0; a < NUM_ANT; a++)
      fork
        automatic int held = a;
        ctrl_watch_held(held, 21);
      join_none
      wait fork;
    end
  join
  fork
    apb_check(`HDFE_REG_IRQ_ENABLE, 32'h0);
    u_axi.read(ctrl_lut_addr(ant, 1, 1), 2, RESP_OKAY, seen);
  join
  u_axi.gap_percent = gap;
  foreach (kept[i])
    if (seen.size() > i && seen[i] !== kept[i])
      fail($sformatf("LUT contents lost in the hardware reset, beat %0d", i));

  apb_check(`HDFE_REG_ID, `HDFE_ID_VALUE);
  apb_check(`HDFE_REG_SOFT_RESET, 32'h0);
  apb_check(`HDFE_REG_TIME_HI, 32'h0);
  apb_check(`HDFE_REG_IRQ_STATUS, 32'h0);
  apb_check(`HDFE_REG_IRQ_PENDING, 32'h0);
  for (int a = 0; a < NUM_ANT; a++) begin
    ctrl_expect_status("after the hardware reset", a, 32'h0, '1);
    for (int word = 0; word < `HDFE_GRP_MAPPED; word++) begin
      ctrl_expect($sformatf("shadow word %0d after the hardware reset", word), ctrl_grp(
                  a, 1'b0, word), ctrl_default(word));
      ctrl_expect($sformatf("active word %0d after the hardware reset", word), ctrl_grp(
                  a, 1'b1, word), ctrl_default(word));
    end
  end
  for (int a = 0; a < NUM_ANT; a++) ctrl_expect_epoch("after the hardware reset", a, 32'h0);
  ctrl_wait_past(tag + 64'd200);
  for (int a = 0; a < NUM_ANT; a++) begin
    ctrl_expect_epoch("dropped tag commit", a, 32'h0);
    ctrl_expect("dropped tag commit", ctrl_grp(a, 1'b1, `HDFE_GRP_CLIP_CEIL), `HDFE_DEF_CLIP_CEIL);
  end
endtask

task automatic ctrl_test_reset_path();
  int ant;
  logic [31:0] epoch;
  logic [127:0] kept[$];
  logic [127:0] seen[$];
  logic [63:0] tag;
  longint dac_mark;
  longint nonzero_mark;
  bit skip_reset;
  int gap;
  ant = ctrl_ant();
  skip_reset = $test$plusargs("NO_RESET");
  if (!$value$plusargs("UNMUTE_TAG=%h", tag)) tag = 64'h0000_0000_0000_2000;
  ctrl_unmute_all(tag);
  ctrl_settle();
  for (int a = 0; a < NUM_ANT; a++)
    if (dac_nonzero[a] == 0) fail($sformatf("antenna %0d never unmuted", a));
  kept = {ctrl_random_beat()};
  u_axi.write_full(ctrl_lut_addr(ant, 1, 0), kept, RESP_OKAY);
  ctrl_shadow(ant, `HDFE_GRP_TRIM, 32'h2000_2000);
  ctrl_land("landed before the reset", ant);
  ctrl_shadow(ant, `HDFE_GRP_TRIM, 32'h3000_3000);
  ctrl_epoch(ant, epoch);
  pause(ant);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  ctrl_expect_status("in flight before the reset", ant, CTRL_ST_FLIGHT, CTRL_ST_BUSY);
  stream(ant, 1'b1);
  wait_cycles(3);
  mark("path reset");
  if (skip_reset) begin
    ctrl_wait_idle("no reset", ant);
    wait_cycles(400);
    return;
  end

  fork
    begin
      apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
      wait_cycles(2);
      ctrl_watch_held(ant, 40);
      ctrl_expect_status("in reset", ant, 32'h0, CTRL_ST_BUSY);
      u_axi.write1(ctrl_lut_addr(ant, 1, 0), ctrl_random_beat(), 16'hffff, RESP_SLVERR);
      u_axi.read(ctrl_lut_addr(ant, 1, 0), 1, RESP_SLVERR, seen);
      gap = u_axi.gap_percent;
      u_axi.gap_percent = 0;
      apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      fork
        apb_check(ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), 32'h3000_3000);
        u_axi.read(ctrl_lut_addr(ant, 1, 0), 1, RESP_OKAY, seen);
      join
      u_axi.gap_percent = gap;
    end
    for (int a = 0; a < NUM_ANT; a++) begin
      if (a != ant)
        fork
          automatic int other = a;
          ctrl_watch_full_rate(other, 150);
        join_none
    end
  join
  wait fork;
  if (seen.size() == 1 && seen[0] !== kept[0]) fail("LUT contents lost in the path reset");
  mark("path released");

  ctrl_expect_epoch("path reset", ant, epoch + 2);
  ctrl_expect_status("after the path reset", ant, 32'h0, CTRL_ST_BUSY);
  ctrl_expect("shadow kept", ctrl_grp(ant, 1'b0, `HDFE_GRP_TRIM), 32'h3000_3000);
  ctrl_expect("landed commit kept", ctrl_grp(ant, 1'b1, `HDFE_GRP_TRIM), 32'h3000_3000);
  ctrl_expect("OUT_CTRL kept", ctrl_grp(ant, 1'b1, `HDFE_GRP_OUT_CTRL), 32'h0);

  // the forced token keeps the output muted
  dac_mark = dac_beats[ant];
  nonzero_mark = dac_nonzero[ant];
  wait_dac(ant, dac_mark + 3000);
  if (dac_nonzero[ant] != nonzero_mark)
    fail($sformatf(
         "antenna %0d: %0d nonzero DAC beats after the path reset",
         ant,
         dac_nonzero[ant] - nonzero_mark
         ));
  ctrl_land("unmute after the path reset", ant);
  wait_dac(ant, dac_beats[ant] + 3000);
  if (dac_nonzero[ant] == nonzero_mark) fail("no output after the unmute commit");
  ctrl_expect_epoch("unmute", ant, epoch + 3);
endtask

task automatic ctrl_test_reset_engine();
  logic [127:0] kept[$];
  logic [127:0] seen[$];
  logic [23:0] addr;
  int gap;
  ctrl_settle();
  addr = `HDFE_WIN_CAP_U + 24'h00_0100;
  kept = {ctrl_random_beat(), ctrl_random_beat()};
  u_axi.write_full(addr, kept, RESP_OKAY);
  apb_write(`HDFE_REG_OBS_SETTLE, 32'h0000_0123);
  apb_write(`HDFE_REG_TDD_CTRL, 32'h0000_0005);
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h0000_1000);
  for (int a = 0; a < NUM_ANT; a++) ctrl_shadow(a, `HDFE_GRP_CLIP_CEIL, 32'h0000_7000);
  mark("engine reset");
  fork
    begin
      apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << `HDFE_SOFT_ENGINE_BIT);
      wait_cycles(3);
      u_axi.read(addr, 1, RESP_SLVERR, seen);
      u_axi.write1(addr, ctrl_random_beat(), 16'hffff, RESP_SLVERR);
      wait_cycles(20);
      gap = u_axi.gap_percent;
      u_axi.gap_percent = 0;
      apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      fork
        apb_check(`HDFE_REG_OBS_SETTLE, 32'h0000_0123, 32'h0000_ffff);
        u_axi.read(addr, 2, RESP_OKAY, seen);
      join
      u_axi.gap_percent = gap;
    end
    for (int a = 0; a < NUM_ANT; a++)
    fork
      automatic int other = a;
      ctrl_watch_full_rate(other, 120);
    join_none
  join
  wait fork;
  mark("engine released");
  foreach (kept[i])
    if (seen.size() > i && seen[i] !== kept[i])
      fail($sformatf("capture buffer beat %0d lost in the engine reset", i));
  apb_check(`HDFE_REG_TDD_CTRL, 32'h0000_0005, 32'h0000_003f);
  apb_check(`HDFE_REG_IRQ_ENABLE, 32'h0000_1000);
  for (int a = 0; a < NUM_ANT; a++) begin
    ctrl_expect("shadow kept", ctrl_grp(a, 1'b0, `HDFE_GRP_CLIP_CEIL), 32'h0000_7000);
    ctrl_expect_epoch("engine reset", a, 32'h0);
  end
endtask

task automatic ctrl_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ctrl_time": ctrl_test_time();
    "ctrl_commit_sample": ctrl_test_commit_sample();
    "ctrl_commit_symbol": ctrl_test_commit_symbol();
    "ctrl_commit_tag": ctrl_test_commit_tag();
    "ctrl_tag_lead": ctrl_test_tag_lead();
    "ctrl_tag_jumps": ctrl_test_tag_jumps();
    "ctrl_busy": ctrl_test_busy();
    "ctrl_cancel": ctrl_test_cancel();
    "ctrl_epoch": ctrl_test_epoch();
    "ctrl_flip": ctrl_test_flip();
    "ctrl_adapt_owner": ctrl_test_adapt_owner();
    "ctrl_irq": ctrl_test_irq();
    "ctrl_axi_decode": ctrl_test_axi_decode();
    "ctrl_axi_errors": ctrl_test_axi_errors();
    "ctrl_lut_owner": ctrl_test_lut_owner();
    "ctrl_reset_hw": ctrl_test_reset_hw();
    "ctrl_reset_path": ctrl_test_reset_path();
    "ctrl_reset_engine": ctrl_test_reset_engine();
    default: found = 1'b0;
  endcase
endtask
