  localparam int OBS_SYMBOL = 1024;
  localparam longint OBS_SLOT = 7 * OBS_SYMBOL;
  localparam int OBS_BURST = 256;
  localparam int OBS_SIGNAL_BEATS = `HDFE_CAP_SAMPLES / 4;
  localparam logic [31:0] OBS_ST_RUN = 32'h1;
  localparam logic [31:0] OBS_ST_FULL = 32'h2;
  localparam logic [31:0] OBS_ST_ALIGNED = 32'h8;
  localparam logic [31:0] OBS_CONT = 32'h1 << `HDFE_OBS_CONT_BIT;
  localparam logic [31:0] OBS_SINGLE = 32'h1 << `HDFE_OBS_SINGLE_BIT;
  localparam logic [31:0] OBS_HOLD = 32'h1 << `HDFE_OBS_HOLD_BIT;
  localparam logic [31:0] OBS_DPD_ON = 32'h4000_0000;
  localparam logic [31:0] OBS_ENGINE = 32'h1 << `HDFE_SOFT_ENGINE_BIT;
  localparam int OBS_FLUSH = 2000;

  longint obs_phase;

  // helpers

  function automatic int obs_arg(input string name, input int fallback);
    int value;
    if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
    return value;
  endfunction

  function automatic logic [31:0] obs_commit_word(input logic [1:0] mode, input bit flip);
    logic [31:0] word;
    word = '0;
    word[`HDFE_CC_MODE_LSB+:`HDFE_MODE_W] = mode;
    word[`HDFE_CC_FLIP_BIT] = flip;
    word[`HDFE_CC_REQUEST_BIT] = 1'b1;
    return word;
  endfunction

  function automatic logic [15:0] obs_shadow(input int ant, input int word);
    return ant_reg(ant, `HDFE_ANT_SHADOW + 10'(4 * word));
  endfunction

  function automatic logic [23:0] obs_lut_addr(input int ant, input int bank,
                                                input int table_index);
    return `HDFE_WIN_LUT_BASE + `HDFE_WIN_LUT_ANT * 24'(ant) + `HDFE_WIN_LUT_BANK * 24'(bank) +
        `HDFE_WIN_LUT_TABLE * 24'(table_index);
  endfunction

  // time count of the cycle that accepts sample index, for a stream without gaps
  function automatic logic [63:0] obs_sample_time(input int ant, input longint index);
    return accepted_time[ant] + 64'(index - (accepted[ant] - 1));
  endfunction

  function automatic logic [63:0] obs_next_strobe(input logic [63:0] after);
    longint base;
    base = longint'(after) - obs_phase;
    if (base < 0) base = 0;
    return 64'(obs_phase + ((base + OBS_SLOT - 1) / OBS_SLOT) * OBS_SLOT);
  endfunction

  task automatic obs_read(input logic [15:0] addr, output logic [31:0] value);
    bit err;
    apb_read(addr, value, err);
    if (err) fail($sformatf("read 0x%04h answered pslverr", addr));
  endtask

  task automatic obs_wait_idle(input int ant);
    apb_poll(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), 32'h0, 32'h3, 6000);
  endtask

  task automatic obs_read_file(input string path, output logic [127:0] beats[$]);
    int fd;
    logic [127:0] beat;
    beats = {};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%h\n", beat) == 1) beats.push_back(beat);
    $fclose(fd);
  endtask

  task automatic obs_write_lut(input int ant, input int bank, input string path);
    logic [127:0] table_beats[$];
    logic [127:0] zeros[$];
    obs_read_file(path, table_beats);
    zeros = {};
    repeat (table_beats.size()) zeros.push_back('0);
    u_axi.write_full(obs_lut_addr(ant, bank, 0), table_beats, RESP_OKAY);
    for (int table_index = 1; table_index < NUM_LUT; table_index++)
      u_axi.write_full(obs_lut_addr(ant, bank, table_index), zeros, RESP_OKAY);
  endtask

  task automatic obs_commit(input int ant, input logic [1:0] mode, input bit flip);
    apb_write(ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), obs_commit_word(mode, flip));
  endtask

  // unmute, and with +LUTA the predistorter runs on bank 1 (LUT 0 from the file)
  task automatic obs_start_path(input int ant);
    string path;
    bit predistort;
    predistort = $value$plusargs("LUTA=%s", path);
    if (predistort) begin
      obs_write_lut(ant, 1, path);
      apb_write(obs_shadow(ant, `HDFE_GRP_DPD_CTRL), OBS_DPD_ON);
    end
    apb_write(obs_shadow(ant, `HDFE_GRP_OUT_CTRL), 32'h0);
    obs_commit(ant, `HDFE_MODE_SAMPLE, predistort);
    obs_wait_idle(ant);
    if ($value$plusargs("LUTB=%s", path)) obs_write_lut(ant, 0, path);
  endtask

  // strobes 4 cycles ahead of every seventh start of symbol at the input of ant
  task automatic obs_slot_grid(input int ant);
    longint next_symbol;
    @(posedge clk);
    next_symbol = ((accepted[ant] + 2 * OBS_SYMBOL) / OBS_SYMBOL) * OBS_SYMBOL;
    obs_phase = longint'((obs_sample_time(ant, next_symbol) - 64'd4) % 64'(OBS_SLOT));
    u_timing.set_slot(OBS_SLOT, obs_phase);
    log_event("obs_slot", $sformatf("%0d %0d", OBS_SLOT, obs_phase));
  endtask

  task automatic obs_tdd(input string kind, input logic [63:0] t0);
    logic [31:0] pattern[$];
    case (kind)
      "uplink": pattern = {32'h3fff, 32'h0};
      "dddsu": pattern = {32'h3fff, 32'h3fff, 32'h3fff, 32'h000f, 32'h0};
      default: pattern = {32'h3fff};
    endcase
    apb_write(`HDFE_REG_TDD_CTRL, 32'(pattern.size()));
    foreach (pattern[slot]) apb_write(`HDFE_REG_DL_PATTERN + 16'(4 * slot), pattern[slot]);
    apb_write(`HDFE_REG_TDD_T0_LO, t0[31:0]);
    apb_write(`HDFE_REG_TDD_T0_HI, t0[63:32]);
    log_event("obs_tdd", $sformatf("%s %016h", kind, t0));
  endtask

  task automatic obs_enable(input logic [31:0] mask, input int delay);
    logic [31:0] word;
    for (int a = 0; a < NUM_ANT; a++) begin
      word = 32'(mask[a]);
      word[`HDFE_OBS_DELAY_LSB+:`HDFE_OBS_DELAY_W] = `HDFE_OBS_DELAY_W'(delay);
      apb_write(ant_reg(a, `HDFE_ANT_OBS_CTRL), word);
    end
  endtask

  task automatic obs_log_regs(input string label);
    logic [31:0] tag;
    logic [31:0] time_lo;
    logic [31:0] time_hi;
    logic [31:0] done;
    logic [31:0] discards;
    logic [31:0] reason;
    logic [31:0] status;
    logic [31:0] irq_status;
    obs_read(`HDFE_REG_CAP_TAG, tag);
    obs_read(`HDFE_REG_CAP_TIME_LO, time_lo);
    obs_read(`HDFE_REG_CAP_TIME_HI, time_hi);
    obs_read(`HDFE_REG_CAP_DONE, done);
    obs_read(`HDFE_REG_CAP_DISCARD, discards);
    obs_read(`HDFE_REG_CAP_REASON, reason);
    obs_read(`HDFE_REG_OBS_STATUS, status);
    obs_read(`HDFE_REG_IRQ_STATUS, irq_status);
    log_event("obs_regs", $sformatf("%s %08h %08h%08h %0d %0d %0d %08h %08h", label, tag, time_hi,
                                    time_lo, done, discards, reason, status, irq_status));
  endtask

  task automatic obs_dump(input string prefix);
    logic [127:0] data[$];
    int fd;
    string names[3];
    names = '{"x", "u", "y"};
    for (int signal = 0; signal < 3; signal++) begin
      fd = $fopen($sformatf("%s_%s.txt", prefix, names[signal]), "w");
      for (int burst = 0; burst < OBS_SIGNAL_BEATS / OBS_BURST; burst++) begin
        u_axi.read(`HDFE_WIN_CAP_BASE + 24'(signal) * 24'h010000 + 24'(16 * OBS_BURST * burst),
                   OBS_BURST, RESP_OKAY, data);
        foreach (data[i]) $fdisplay(fd, "%032h", data[i]);
      end
      $fclose(fd);
    end
  endtask

  // switch and capture activity at the ports
  task automatic obs_watch_ports();
    fork
      begin
        logic [1:0] last_sel;
        logic last_settle;
        last_sel = obs_ant_sel;
        last_settle = obs_settle;
        forever begin
          @(posedge clk);
          if (obs_ant_sel !== last_sel) log_event("obs_sel", $sformatf("%0d", obs_ant_sel));
          if (obs_settle !== last_settle) log_event("obs_settle", $sformatf("%0d", obs_settle));
          last_sel = obs_ant_sel;
          last_settle = obs_settle;
        end
      end
    join_none
  endtask

  // tests

  task automatic obs_test_capture();
    int ant;
    ant = obs_arg("ANT", 0);
    wait_cycles(OBS_FLUSH);
    obs_start_path(ant);
    obs_slot_grid(ant);
    obs_tdd("all", '0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'(obs_arg("SETTLE", 16)));
    obs_enable(32'h1 << ant, obs_arg("DELAY", 0));
    apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE | OBS_HOLD);
    apb_poll(`HDFE_REG_OBS_STATUS, OBS_ST_FULL, OBS_ST_FULL, 40000);
    obs_log_regs("done");
    obs_dump("cap");
  endtask

  // a flip lands OFFSET samples after a start of symbol while the schedule is armed
  task automatic obs_test_flip();
    int ant;
    int offset;
    longint symbol;
    logic [63:0] symbol_time;
    logic [63:0] tag;
    ant = obs_arg("ANT", 0);
    offset = obs_arg("OFFSET", 1);
    wait_cycles(OBS_FLUSH);
    obs_start_path(ant);
    obs_slot_grid(ant);
    obs_tdd("all", '0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'h0);
    obs_enable(32'h1 << ant, 0);
    apb_poll(`HDFE_REG_OBS_STATUS, OBS_ST_ALIGNED, OBS_ST_ALIGNED, 2 * OBS_SLOT);
    wait_cycles(OBS_SYMBOL);

    @(posedge clk);
    symbol = ((accepted[ant] + 400) / OBS_SYMBOL + 1) * OBS_SYMBOL;
    symbol_time = obs_sample_time(ant, symbol);
    tag = symbol_time + 64'(offset);
    apb_write(ant_reg(ant, `HDFE_ANT_TAG_LO), tag[31:0]);
    apb_write(ant_reg(ant, `HDFE_ANT_TAG_HI), tag[63:32]);
    while (time_count < symbol_time - 64'd24) @(posedge clk);
    obs_commit(ant, `HDFE_MODE_TAG, 1'b1);
    apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE | OBS_HOLD);
    log_event("obs_flip", $sformatf("%0d %016h %016h", symbol, symbol_time, tag));

    apb_poll(`HDFE_REG_OBS_STATUS, OBS_ST_FULL, OBS_ST_FULL, 60000);
    obs_log_regs("done");
    obs_dump("cap");
  endtask

  task automatic obs_engine_reset_access();
    logic [127:0] data[$];
    apb_write(`HDFE_REG_SOFT_RESET, OBS_ENGINE);
    wait_cycles(4);
    u_axi.read(`HDFE_WIN_CAP_BASE, 1, RESP_SLVERR, data);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    log_event("obs_release", "");
    apb_check(`HDFE_REG_OBS_STATUS, 32'h0, OBS_ST_RUN);
    apb_check(`HDFE_REG_ID, `HDFE_ID_VALUE);
    wait_cycles(8);
    u_axi.read(`HDFE_WIN_CAP_BASE, 1, RESP_OKAY, data);
  endtask

  // one disturbance in the middle of a capture, named by +CAUSE
  task automatic obs_test_discard();
    string cause;
    int ant;
    int delay;
    ant = obs_arg("ANT", 0);
    delay = obs_arg("DELAY", 0);
    if (!$value$plusargs("CAUSE=%s", cause)) cause = "epoch";
    wait_cycles(OBS_FLUSH);
    obs_start_path(ant);
    obs_slot_grid(ant);
    obs_tdd(cause == "uplink" ? "uplink" : "all", '0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'h10);
    obs_enable(32'h1 << ant, delay);
    obs_log_regs("before");
    apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE);
    apb_poll(`HDFE_REG_OBS_STATUS, OBS_ST_RUN, OBS_ST_RUN, 3 * OBS_SLOT);
    wait_cycles(delay + 1500);
    log_event("obs_cause", cause);
    case (cause)
      "epoch": obs_commit(ant, `HDFE_MODE_SAMPLE, 1'b0);
      "flip": obs_commit(ant, `HDFE_MODE_SAMPLE, 1'b1);
      "mute": begin
        apb_write(obs_shadow(ant, `HDFE_GRP_OUT_CTRL), 32'h1);
        obs_commit(ant, `HDFE_MODE_SAMPLE, 1'b0);
      end
      "stall": begin
        set_stall(ant, 100);
        wait_cycles(40);
        set_stall(ant, 0);
      end
      "gap": u_rfloop.drop(3);
      "uplink": ;
      "path_reset": begin
        apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
        wait_cycles(16);
        apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      end
      "engine_reset": obs_engine_reset_access();
      default: fail($sformatf("unknown cause %s", cause));
    endcase
    apb_poll(`HDFE_REG_OBS_STATUS, 32'h0, OBS_ST_RUN, 3 * OBS_SLOT);
    apb_write(`HDFE_REG_OBS_CTRL, 32'h0);
    obs_log_regs("after");
  endtask

  // captures in continuous mode with some antennas muted or disabled
  task automatic obs_test_rotation();
    logic [31:0] unmuted;
    logic [31:0] enabled;
    logic [31:0] done;
    logic [31:0] last_done;
    int captures;
    if (!$value$plusargs("UNMUTED=%h", unmuted)) unmuted = 32'h1;
    if (!$value$plusargs("ENABLED=%h", enabled)) enabled = '1;
    captures = obs_arg("CAPTURES", 4);
    wait_cycles(OBS_FLUSH);
    for (int a = 0; a < NUM_ANT; a++) if (unmuted[a]) obs_start_path(a);
    obs_slot_grid(0);
    obs_tdd("all", '0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'(obs_arg("SETTLE", 100)));
    obs_enable(enabled, 0);
    obs_watch_ports();
    apb_write(`HDFE_REG_OBS_CTRL, OBS_CONT);
    last_done = 0;
    for (int count = 0; count < captures; count++) begin
      apb_poll(`HDFE_REG_CAP_DONE, last_done + 1, '1, 4 * OBS_SLOT);
      obs_log_regs("done");
      obs_read(`HDFE_REG_CAP_DONE, done);
      last_done = done;
    end
    apb_write(`HDFE_REG_OBS_CTRL, 32'h0);
  endtask

  // DDDSU pattern, a reset while the radio is in slot 2 and strobes go on
  task automatic obs_test_tdd();
    string kind;
    logic [63:0] t0;
    logic [63:0] reset_time;
    logic [63:0] stop_time;
    logic [31:0] status;
    logic [31:0] done;
    logic [31:0] discards;
    logic [31:0] seen_done;
    logic [31:0] seen_discards;
    longint next_symbol;
    if (!$value$plusargs("RESET=%s", kind)) kind = "engine";
    wait_cycles(OBS_FLUSH);
    obs_start_path(0);
    obs_slot_grid(0);
    t0 = obs_next_strobe(time_count + 64'(OBS_SLOT));
    obs_tdd("dddsu", t0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'h10);
    obs_enable(32'h1, 0);
    apb_write(`HDFE_REG_OBS_CTRL, OBS_CONT);
    apb_check(`HDFE_REG_OBS_STATUS, 32'h0, OBS_ST_ALIGNED | OBS_ST_RUN);

    // slot 2 of the pattern
    reset_time = t0 + 64'(2 * OBS_SLOT + 3000);
    stop_time = reset_time + 64'(9 * OBS_SLOT);
    seen_done = 0;
    seen_discards = 0;
    while (time_count < stop_time) begin
      if (time_count >= reset_time && reset_time != 0) begin
        log_event("obs_reset", kind);
        if (kind == "hw") begin
          pause(0);
          reset_pulse(20);
          seen_done = 0;
          seen_discards = 0;
          apb_check(`HDFE_REG_OBS_STATUS, 32'h0, OBS_ST_ALIGNED);
          // the source restarts on the strobe grid, as the radio would
          next_symbol = ((accepted[0] + OBS_SYMBOL - 1) / OBS_SYMBOL) * OBS_SYMBOL;
          while (((longint'(time_count) + 2 + (next_symbol - accepted[0]) - obs_phase - 4) %
                  OBS_SYMBOL) != 0)
            @(posedge clk);
          stream(0, 1'b1);
          wait_cycles(OBS_FLUSH);
          obs_start_path(0);
          t0 = obs_next_strobe(time_count + 64'(OBS_SLOT));
          while (((longint'(t0) - obs_phase) / OBS_SLOT) % 5 != 0) t0 = t0 + 64'(OBS_SLOT);
          obs_tdd("dddsu", t0);
          apb_write(`HDFE_REG_OBS_SETTLE, 32'h10);
          obs_enable(32'h1, 0);
          apb_write(`HDFE_REG_OBS_CTRL, OBS_CONT);
          apb_check(`HDFE_REG_OBS_STATUS, 32'h0, OBS_ST_ALIGNED | OBS_ST_RUN);
        end else begin
          apb_write(`HDFE_REG_SOFT_RESET, OBS_ENGINE);
          wait_cycles(20);
          apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
        end
        reset_time = 0;
      end
      obs_read(`HDFE_REG_CAP_DONE, done);
      obs_read(`HDFE_REG_CAP_DISCARD, discards);
      if (done != seen_done || discards != seen_discards) obs_log_regs("event");
      seen_done = done;
      seen_discards = discards;
      obs_read(`HDFE_REG_OBS_STATUS, status);
      if (status[3] && time_count < t0) fail("slot counter aligned before TDD_T0");
      wait_cycles(200);
    end
    apb_write(`HDFE_REG_OBS_CTRL, 32'h0);
  endtask

  // single-beat reads of the buffer before, during and after a capture
  task automatic obs_test_race();
    bit stop;
    int ant;
    ant = obs_arg("ANT", 0);
    wait_cycles(OBS_FLUSH);
    obs_start_path(ant);
    obs_slot_grid(ant);
    obs_tdd("all", '0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'h0);
    obs_enable(32'h1 << ant, obs_arg("DELAY", 5));
    stop = 1'b0;
    fork
      begin
        forever begin
          @(posedge clk);
          if (axi_arvalid && axi_arready) log_event("obs_ar", $sformatf("%06h", axi_araddr));
          if (axi_rvalid && axi_rready) log_event("obs_r", $sformatf("%0d", axi_rresp));
        end
      end
    join_none
    fork
      begin
        logic [127:0] data[$];
        logic [1:0] resp[$];
        int beat;
        beat = 0;
        while (!stop) begin
          u_axi.read_raw(`HDFE_WIN_CAP_BASE + 24'(16 * (beat % 64)), 1, `HDFE_AXI_SIZE_FULL,
                         `HDFE_AXI_BURST_INCR, data, resp);
          beat++;
        end
      end
      begin
        wait_cycles(50);
        apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE | OBS_HOLD);
        apb_poll(`HDFE_REG_OBS_STATUS, OBS_ST_FULL, OBS_ST_FULL, 3 * OBS_SLOT);
        wait_cycles(100);
        stop = 1'b1;
      end
    join
    obs_log_regs("done");
  endtask

  // idle capture taps

  bit obs_idle_stop_armed;
  bit obs_idle_acted;
  bit obs_idle_left;

  // port levels of every antenna, logged when they change
  task automatic obs_watch_streams();
    fork
      begin
        logic [3:0] level[NUM_ANT];
        logic [3:0] now;
        bit first;
        first = 1'b1;
        forever begin
          @(posedge clk);
          for (int a = 0; a < NUM_ANT; a++) begin
            now = {tx_tvalid[a], tx_tready[a], dac_tvalid[a], dac_tready[a]};
            if (first || now !== level[a]) log_event("obs_ports", $sformatf("%0d %b", a, now));
            level[a] = now;
          end
          first = 1'b0;
        end
      end
    join_none
  endtask

  // acts on the antenna in the cycle its pick shows at the ports: the input
  // stops or the DAC side stalls, and a gap of OBS_GAP cycles ends by itself
  task automatic obs_watch_pick(input int ant, input string kind, input int gap);
    fork
      begin
        logic [1:0] last_sel;
        logic last_settle;
        bit picked;
        last_sel = obs_ant_sel;
        last_settle = obs_settle;
        forever begin
          @(posedge clk);
          picked = obs_ant_sel == 2'(ant) &&
              (obs_ant_sel !== last_sel || (obs_settle && !last_settle));
          if (obs_ant_sel != 2'(ant) && last_sel == 2'(ant)) obs_idle_left = 1'b1;
          last_sel = obs_ant_sel;
          last_settle = obs_settle;
          if (obs_idle_stop_armed && picked) begin
            obs_idle_stop_armed = 1'b0;
            log_event("obs_act", $sformatf("stop %0d %s", ant, kind));
            if (kind == "dac") sink_stall[ant] <= 100;
            else src_run[ant] <= 1'b0;
            if (gap > 0) begin
              repeat (gap) @(posedge clk);
              log_event("obs_act", $sformatf("resume %0d", ant));
              src_run[ant] <= 1'b1;
              last_sel = obs_ant_sel;
              last_settle = obs_settle;
            end
            obs_idle_acted = 1'b1;
          end
        end
      end
    join_none
  endtask

  int obs_idle_done;
  int obs_idle_discards;

  // one poll of the capture counters, with the registers logged on a change
  task automatic obs_idle_poll();
    logic [31:0] done;
    logic [31:0] discards;
    obs_read(`HDFE_REG_CAP_DONE, done);
    obs_read(`HDFE_REG_CAP_DISCARD, discards);
    if (done != obs_idle_done || discards != obs_idle_discards) obs_log_regs("done");
    obs_idle_done = done;
    obs_idle_discards = discards;
    wait_cycles(40);
  endtask

  task automatic obs_idle_wait_captures(input int count);
    int target;
    longint limit;
    target = obs_idle_done + count;
    limit  = cycle + longint'(count + 1) * 3 * OBS_SLOT;
    while (obs_idle_done < target && cycle < limit) obs_idle_poll();
    if (obs_idle_done < target) fail($sformatf("%0d captures did not finish", count));
  endtask

  task automatic obs_idle_wait_ant(input int ant);
    logic [31:0] tag;
    int first;
    longint limit;
    first = obs_idle_done;
    limit = cycle + longint'(NUM_ANT + 2) * 3 * OBS_SLOT;
    tag   = '1;
    while (cycle < limit) begin
      obs_idle_poll();
      obs_read(`HDFE_REG_CAP_TAG, tag);
      if (obs_idle_done > first && tag[1:0] == 2'(ant)) break;
    end
    if (obs_idle_done == first || tag[1:0] != 2'(ant))
      fail($sformatf("no capture of antenna %0d finished", ant));
  endtask

  task automatic obs_idle_wait_flag(ref bit flag, input string what);
    longint limit;
    limit = cycle + 4 * OBS_SLOT * NUM_ANT;
    while (!flag && cycle < limit) obs_idle_poll();
    if (!flag) fail($sformatf("%s did not happen", what));
  endtask

  // stops the input so that the antenna's tap has been idle for the limit
  // half way through the settle that follows the capture of the antenna before it
  task automatic obs_idle_stop_settling(input int ant);
    logic [31:0] status;
    longint started;
    longint limit;
    int previous;
    bit selected;
    previous = (ant + NUM_ANT - 1) % NUM_ANT;
    limit = cycle + longint'(NUM_ANT + 1) * 3 * OBS_SLOT;
    // the switch holds still while a capture runs, so a running capture seen
    // after the previous antenna was selected is that antenna's
    status = '0;
    selected = 1'b0;
    while (!(status[0] && selected) && cycle < limit) begin
      selected = obs_ant_sel == 2'(previous);
      obs_read(`HDFE_REG_OBS_STATUS, status);
    end
    if (!status[0] || !selected) fail($sformatf("no capture of antenna %0d started", previous));
    started = cycle;
    while (cycle < started + OBS_SIGNAL_BEATS * 2 + 1 - `HDFE_OBS_TAP_IDLE +
           obs_arg("SETTLE", 200) / 2 - 2)
      @(posedge clk);
    log_event("obs_act", $sformatf("stop %0d settle", ant));
    src_run[ant] <= 1'b0;
    @(posedge clk);
  endtask

  // continuous captures on every antenna while antenna OBS_ANT stops
  // (OBS_CASE input, dac, settle, gap, path_reset or engine_reset)
  task automatic obs_test_idle();
    string kind;
    int ant;
    int gap;
    if (!$value$plusargs("OBS_CASE=%s", kind)) kind = "input";
    ant = obs_arg("OBS_ANT", NUM_ANT - 1);
    gap = obs_arg("OBS_GAP", 0);
    obs_idle_stop_armed = 1'b0;
    obs_idle_acted = 1'b0;
    obs_idle_left = 1'b0;
    obs_idle_done = 0;
    obs_idle_discards = 0;

    wait_cycles(OBS_FLUSH);
    for (int a = 0; a < NUM_ANT; a++) obs_start_path(a);
    obs_slot_grid(0);
    obs_tdd("all", '0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'(obs_arg("SETTLE", 200)));
    obs_enable('1, 0);
    apb_poll(`HDFE_REG_OBS_STATUS, OBS_ST_ALIGNED, OBS_ST_ALIGNED, 2 * OBS_SLOT);
    obs_watch_ports();
    obs_watch_streams();
    obs_watch_pick(ant, kind, gap);
    obs_log_regs("start");

    // the antenna has been idle for longer than the limit before captures begin
    if (kind == "engine_reset") begin
      stream(ant, 1'b0);
      log_event("obs_act", $sformatf("stop %0d input", ant));
      wait_cycles(2 * `HDFE_OBS_TAP_IDLE);
    end else if (kind != "settle") begin
      obs_idle_stop_armed = 1'b1;
    end
    apb_write(`HDFE_REG_OBS_CTRL, OBS_CONT);

    case (kind)
      "input", "dac", "settle": begin
        if (kind == "settle") begin
          obs_idle_stop_settling(ant);
          obs_idle_poll();
        end else begin
          obs_idle_wait_flag(obs_idle_acted, "the stop at the pick");
        end
        obs_idle_wait_captures(2);
        log_event("obs_act", $sformatf("resume %0d", ant));
        if (kind == "dac") set_stall(ant, 0);
        else stream(ant, 1'b1);
        obs_idle_wait_ant(ant);
      end
      "gap": begin
        obs_idle_wait_flag(obs_idle_acted, "the gap at the pick");
        obs_idle_wait_ant(ant);
      end
      "path_reset": begin
        obs_idle_wait_flag(obs_idle_acted, "the stop at the pick");
        obs_idle_wait_flag(obs_idle_left, "the switch away from the antenna");
        wait_cycles(500);
        apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
        wait_cycles(100);
        apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
        obs_idle_wait_captures(1);
        log_event("obs_act", $sformatf("resume %0d", ant));
        stream(ant, 1'b1);
        log_event("obs_act", $sformatf("unmute %0d", ant));
        obs_commit(ant, `HDFE_MODE_SAMPLE, 1'b0);
        obs_idle_wait_ant(ant);
      end
      "engine_reset": begin
        obs_idle_wait_captures(1);
        wait_cycles(3000);
        apb_write(`HDFE_REG_SOFT_RESET, OBS_ENGINE);
        wait_cycles(20);
        apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
        obs_idle_wait_captures(1);
        log_event("obs_act", $sformatf("resume %0d", ant));
        stream(ant, 1'b1);
        obs_idle_wait_ant(ant);
      end
      default: fail($sformatf("unknown case %s", kind));
    endcase
    obs_idle_wait_captures(1);
    apb_write(`HDFE_REG_OBS_CTRL, 32'h0);
    obs_log_regs("end");
  endtask

  task automatic obs_dispatch(input string name, output bit found);
    found = 1'b1;
    case (name)
      "obs_capture": obs_test_capture();
      "obs_flip": obs_test_flip();
      "obs_discard": obs_test_discard();
      "obs_rotation": obs_test_rotation();
      "obs_tdd": obs_test_tdd();
      "obs_race": obs_test_race();
      "obs_idle": obs_test_idle();
      default: found = 1'b0;
    endcase
  endtask
