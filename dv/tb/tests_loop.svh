  localparam logic [31:0] LOOP_ST_SW_PENDING = 32'h1;
  localparam logic [31:0] LOOP_ST_SW_FLIGHT = 32'h2;
  localparam logic [31:0] LOOP_ST_ENG_PENDING = 32'h4;
  localparam logic [31:0] LOOP_ST_ENG_FLIGHT = 32'h8;
  localparam logic [31:0] LOOP_ST_BANK = 32'h10;
  localparam logic [31:0] LOOP_ST_OWNER = 32'h20;
  localparam logic [31:0] LOOP_PHASE_MASK = 32'hf00;
  localparam longint LOOP_CAPTURE_LIMIT = 12 * OBS_SLOT;
  localparam longint LOOP_PROCESS_LIMIT = 700000;
  localparam longint LOOP_FLIP_LIMIT = 8000;
  localparam int LOOP_LUT_BEATS = `HDFE_LUT_ENTRIES / 4;

  import "DPI-C" function int hdfe_tb_branch(input int count);
  import "DPI-C" function int hdfe_tb_branch_failures();

  int loop_ant;
  int loop_align_mark;
  int loop_build_mark;
  int loop_solve_mark;
  int loop_write_mark;
  int loop_idle_ant;
  bit loop_idle_sink;
  logic [31:0] loop_ants;
  int loop_act_next;
  int loop_act_step;
  logic [31:0] loop_held_iter[4];
  longint loop_lead;
  longint loop_engine_lead;

  // polls without failing, so the test can tell what was missed
  task automatic loop_wait(input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask, input longint max_cycles, output bit matched,
                           output logic [31:0] value);
    bit err;
    longint first;
    first   = cycle;
    matched = 1'b0;
    forever begin
      apb_read(addr, value, err);
      if (!err && (value & mask) == (expected & mask)) begin
        matched = 1'b1;
        break;
      end
      if (cycle - first >= max_cycles) break;
    end
  endtask

  // the phase while processing runs, or nothing once it has ended
  task automatic loop_wait_phase(input int phase, output bit matched, output logic [31:0] value);
    bit err;
    matched = 1'b0;
    forever begin
      apb_read(`HDFE_REG_ENG_STATUS, value, err);
      if (err || !value[0]) break;
      if (int'(value[11:8]) == phase) begin
        matched = 1'b1;
        break;
      end
    end
  endtask

  // an engine flip of the antenna pending, or nothing once processing has ended
  task automatic loop_wait_pending(input int ant, output bit matched, output logic [31:0] value);
    logic [31:0] status;
    bit err;
    matched = 1'b0;
    forever begin
      apb_read(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), value, err);
      if (!err && (value & LOOP_ST_ENG_PENDING) != 0) begin
        matched = 1'b1;
        break;
      end
      apb_read(`HDFE_REG_ENG_STATUS, status, err);
      if (!err && !status[0]) begin
        apb_read(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), value, err);
        matched = !err && (value & LOOP_ST_ENG_PENDING) != 0;
        break;
      end
    end
  endtask

  // solver refusals of the adapted antennas so far
  task automatic loop_refusals(input logic [31:0] ants, output logic [31:0] total);
    logic [31:0] value;
    total = '0;
    for (int a = 0; a < NUM_ANT; a++)
    if (ants[a]) begin
      obs_read(ant_reg(a, `HDFE_ANT_ADAPT_REFUSE), value);
      total += value;
    end
  endtask

  task automatic loop_log_regs(input string label, input int ant);
    for (logic [15:0] offset = `HDFE_ANT_ADAPT_STAT; offset <= `HDFE_ANT_ADAPT_STALE; offset += 16'h4)
      eng_log(label, ant_reg(ant, 10'(offset)));
    eng_log(label, ant_reg(ant, `HDFE_ANT_COMMIT_STAT));
    eng_log(label, ant_reg(ant, `HDFE_ANT_EPOCH));
    eng_log(label, ant_reg(ant, `HDFE_ANT_ADAPT_CTRL));
    eng_log(label, `HDFE_REG_ENG_STATUS);
    eng_log(label, `HDFE_REG_ENG_MAT_CYC);
    eng_log(label, `HDFE_REG_ALIGN_ERR);
    eng_log(label, `HDFE_REG_ENG_ABORTS);
    eng_log(label, `HDFE_REG_CAP_TAG);
    eng_log(label, `HDFE_REG_CAP_DONE);
    eng_log(label, `HDFE_REG_CAP_DISCARD);
    eng_log(label, `HDFE_REG_IRQ_STATUS);
    eng_log(label, `HDFE_REG_IRQ_PENDING);
    log_event("loop_irq", $sformatf("%s %0d", label, irq));
  endtask

  task automatic loop_dump_region(input string path, input logic [23:0] base, input int beats);
    logic [127:0] data[$];
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    for (int first = 0; first < beats; first += OBS_BURST) begin
      u_axi.read(base + 24'(16 * first), beats - first < OBS_BURST ? beats - first : OBS_BURST,
                 RESP_OKAY, data);
      foreach (data[i]) $fdisplay(fd, "%032h", data[i]);
    end
    $fclose(fd);
  endtask

  // both LUT banks of the antenna, every LUT, from the mirror
  task automatic loop_dump_luts(input string path, input int ant);
    logic [127:0] data[$];
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    for (int bank = 0; bank < 2; bank++)
    for (int table_index = 0; table_index < NUM_LUT; table_index++) begin
      u_axi.read(obs_lut_addr(ant, bank, table_index), LOOP_LUT_BEATS, RESP_OKAY, data);
      foreach (data[i]) $fdisplay(fd, "%032h", data[i]);
    end
    $fclose(fd);
  endtask

  task automatic loop_dump_step(input string label, input int ant, input bit with_capture);
    if (with_capture) obs_dump({"cap_", label});
    loop_dump_region({"mat_", label, ".txt"}, `HDFE_WIN_MAT_BASE, ENG_MAT_BEATS);
    loop_dump_region({"coef_", label, ".txt"}, `HDFE_WIN_COEF_BASE, `HDFE_COEF_WORDS * 8 / 16);
    loop_dump_luts({"lut_", label, ".txt"}, ant);
  endtask

  // one beat to every LUT of a bank, each response logged
  task automatic loop_probe_bank(input string label, input int ant, input int bank);
    logic [127:0] beat[$];
    logic [15:0] strb[$];
    logic [1:0] resp;
    beat = {128'h0123_4567_89ab_cdef_0011_2233_4455_6677};
    strb = {16'hffff};
    u_axi.write_raw(obs_lut_addr(ant, bank, 0), beat, strb, `HDFE_AXI_SIZE_FULL,
                    `HDFE_AXI_BURST_INCR, resp);
    log_event("loop_probe", $sformatf("%s %0d %0d", label, bank, resp));
  endtask

  task automatic loop_unmute(input int ant);
    apb_write(obs_shadow(ant, `HDFE_GRP_OUT_CTRL), 32'h0);
    obs_commit(ant, `HDFE_MODE_SAMPLE, 1'b0);
    obs_wait_idle(ant);
  endtask

  // cycles from an APB write started on an idle bus to the reset seen by the
  // engine, measured before adaptation starts and on an antenna that is not adapted
  task automatic loop_calibrate(input int other);
    longint start;
    int resets;
    @(posedge clk);
    #1;
    resets = mon_resets[other];
    start = mon_now;
    apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << other);
    while (mon_resets[other] == resets && mon_now - start < 64) begin
      @(posedge clk);
      #1;
    end
    loop_lead = mon_resets[other] == resets ? -1 : mon_reset_at[other] - start;
    wait_cycles(16);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    @(posedge clk);
    #1;
    resets = mon_engine_resets;
    start = mon_now;
    apb_write(`HDFE_REG_SOFT_RESET, OBS_ENGINE);
    while (mon_engine_resets == resets && mon_now - start < 64) begin
      @(posedge clk);
      #1;
    end
    loop_engine_lead = mon_engine_resets == resets ? -1 : mon_engine_reset_at - start;
    wait_cycles(16);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    log_event("loop_lead", $sformatf("%0d %0d %0d", other, loop_lead, loop_engine_lead));
    if (loop_lead < 0 || loop_engine_lead < 0) fail("a calibration reset never reached the engine");
  endtask

  // waits on the engine monitor from just after a clock edge; gives up when
  // the run ends first
  task automatic loop_mon_wait(input string what, output bit seen);
    longint first;
    first = mon_now;
    seen = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      case (what)
        "align": seen = mon_align_starts != loop_align_mark;
        "last_lut": seen = mon_builds != loop_build_mark && mon_writes > (NUM_LUT - 1) * LOOP_LUT_BEATS;
        "solve": seen = mon_solves != loop_solve_mark;
        "writes": seen = mon_builds != loop_build_mark && mon_writes > loop_write_mark;
        default: seen = 1'b0;
      endcase
      if (seen || mon_now - first > LOOP_PROCESS_LIMIT) break;
      if (what != "align" && mon_align_starts != loop_align_mark && mon_phase == 0) break;
    end
  endtask

  // a path or engine reset that the engine sees offset cycles after the first
  // coefficient write of the solve, predicted from the previous solve
  task automatic loop_coef_reset(input int index, input int ant, input string kind,
                                 input int offset);
    longint target;
    longint distance;
    longint lead;
    longint seen_at;
    int resets;
    int branches;
    int branch;
    bit seen;
    bit engine;
    engine = kind == "engine_coef";
    lead = engine ? loop_engine_lead : loop_lead;
    distance = mon_coef_distance;
    loop_mon_wait("solve", seen);
    target = mon_solve_at + distance + offset;
    if (!seen || distance < 0 || lead < 0 || target - lead < mon_now) begin
      log_event("loop_placed", $sformatf("%0d %s miss %0d %0d %0d", index, kind, seen, distance, lead));
      return;
    end
    while (mon_now < target - lead) begin
      @(posedge clk);
      #1;
    end
    // +BRANCHES copies the run here, and each copy takes its own offset, none
    // earlier than +EV_AT, so one capture serves every offset
    branches = obs_arg($sformatf("BRANCHES%0d", index), 0);
    if (branches > 0) begin
      branch = hdfe_tb_branch(branches);
      if (hdfe_tb_branch_failures() != 0) fail("a branch of the run failed");
      offset = obs_arg($sformatf("EV_AT%0d_%0d", index, branch), offset);
      target = mon_solve_at + distance + offset;
      log_event("loop_branch", $sformatf("%0d %0d %0d", index, branch, offset));
      while (mon_now < target - lead) begin
        @(posedge clk);
        #1;
      end
    end
    resets = engine ? mon_engine_resets : mon_resets[ant];
    apb_write(`HDFE_REG_SOFT_RESET, engine ? OBS_ENGINE : 32'h1 << ant);
    while ((engine ? mon_engine_resets : mon_resets[ant]) == resets && mon_now < target + 64) begin
      @(posedge clk);
      #1;
    end
    if ((engine ? mon_engine_resets : mon_resets[ant]) == resets) seen_at = -1;
    else seen_at = engine ? mon_engine_reset_at : mon_reset_at[ant];
    wait_cycles(16);
    log_event("loop_placed", $sformatf(
              "%0d %s placed target=%0d reset=%0d first=%0d writes=%0d",
              index, kind, target, seen_at,
              mon_coef_first_at > mon_solve_at ? mon_coef_first_at : -1, mon_coef_writes));
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    eng_log($sformatf("ev%0d", index), `HDFE_REG_ENG_STATUS);
    if (!engine) loop_unmute(ant);
  endtask

  // a path reset that the engine sees offset cycles after the first cycle of
  // the evaluation or after the builder's flip request, predicted from the
  // alignment and the build of the previous run
  task automatic loop_placed_reset(input int index, input int ant, input string kind,
                                   input int offset);
    longint target;
    longint distance;
    int last_write;
    int resets;
    int flips;
    bit seen;
    last_write = (NUM_LUT - 1) * LOOP_LUT_BEATS;
    if (kind == "path_eval") begin
      distance = mon_align_cycles;
      loop_mon_wait("align", seen);
      target = mon_align_start_at + distance + 1 + offset;
    end else begin
      distance = mon_flips > 0 && mon_writes > last_write ? mon_flip_at - mon_write_at[last_write] : -1;
      loop_mon_wait("last_lut", seen);
      target = mon_write_at[last_write] + distance + offset;
    end
    if (!seen || distance < 0 || loop_lead < 0 || target - loop_lead < mon_now) begin
      log_event("loop_placed", $sformatf("%0d %s miss %0d %0d %0d", index, kind, seen, distance, loop_lead));
      return;
    end
    while (mon_now < target - loop_lead) begin
      @(posedge clk);
      #1;
    end
    resets = mon_resets[ant];
    flips = mon_flips;
    apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
    while (mon_resets[ant] == resets && mon_now < target + 64) begin
      @(posedge clk);
      #1;
    end
    // a flip the reset did not stop is counted when it comes in the cycles after
    wait_cycles(8);
    log_event("loop_placed", $sformatf(
              "%0d %s placed target=%0d reset=%0d phase=%0d eval=%0d flip=%0d flips=%0d",
              index, kind, target, mon_resets[ant] == resets ? -1 : mon_reset_at[ant],
              mon_reset_phase[ant], mon_eval_at, mon_flip_at, mon_flips - flips));
    wait_cycles(8);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    eng_log($sformatf("ev%0d", index), `HDFE_REG_ENG_STATUS);
    loop_unmute(ant);
  endtask

  // stops an antenna's input or DAC side during the last LUTs of its build, so that
  // its flip waits for samples while the other antennas go on adapting
  task automatic loop_idle_hold(input int index, input int ant, input bit sink, input int luts_left,
                                input bit probe);
    logic [31:0] rdata;
    bit matched;
    bit seen;
    bit err;
    logic [31:0] value;
    loop_write_mark = (NUM_LUT - 1 - luts_left) * LOOP_LUT_BEATS;
    loop_mon_wait("writes", seen);
    if (!seen) begin
      log_event("loop_idle", $sformatf("%0d %0d miss", index, ant));
      return;
    end
    loop_idle_ant  = ant;
    loop_idle_sink = sink;
    if (sink) set_stall(ant, 100);
    else pause(ant);
    log_event("loop_idle", $sformatf("%0d %0d %s", index, ant, sink ? "sink" : "src"));
    loop_wait_pending(ant, matched, value);
    log_event("loop_pending", $sformatf("%0d %0d %08h", index, matched, value));
    loop_log_regs($sformatf("pending%0d", index), ant);
    loop_dump_luts($sformatf("lut_pending%0d.txt", index), ant);
    for (int a = 0; a < NUM_ANT; a++)
    if (loop_ants[a]) obs_read(ant_reg(a, `HDFE_ANT_ADAPT_ITER), loop_held_iter[a]);
    if (!probe) return;

    // a bus write of each bank and a software flip while the flip waits
    loop_probe_bank($sformatf("pending%0d", index), ant, 0);
    loop_probe_bank($sformatf("pending%0d", index), ant, 1);
    loop_dump_luts($sformatf("lut_probed%0d.txt", index), ant);
    u_apb.access(1'b1, ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), obs_commit_word(`HDFE_MODE_SAMPLE, 1'b1),
                 4'hf, rdata, err);
    log_event("loop_swflip", $sformatf("%0d %0d %0d", index, ant, err));
    loop_log_regs($sformatf("swflip%0d", index), ant);
  endtask

  // lets the held antenna's samples flow again; its flip lands on the next sample it accepts
  task automatic loop_idle_resume(input int index);
    int ant;
    bit matched;
    logic [31:0] value;
    ant = loop_idle_ant;
    if (ant < 0) begin
      fail($sformatf("step %0d: no antenna is held", index));
      return;
    end
    loop_log_regs($sformatf("held%0d", index), ant);
    log_event("loop_resume", $sformatf("%0d %0d", index, ant));
    if (loop_idle_sink) set_stall(ant, 0);
    else stream(ant, 1'b1);
    loop_wait(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), 32'h0, LOOP_ST_ENG_PENDING | LOOP_ST_ENG_FLIGHT,
              LOOP_FLIP_LIMIT, matched, value);
    wait_cycles(8);
    log_event("loop_resumed", $sformatf("%0d %0d %0d", index, ant, matched));
    loop_log_regs($sformatf("resumed%0d", index), ant);
    loop_dump_luts($sformatf("lut_resumed%0d.txt", index), ant);
    loop_idle_ant = -1;
    // DAC beats well past the landing
    wait_cycles(obs_arg("IDLE_TAIL", 4096));
  endtask

  // path reset of the held antenna while another antenna's capture is processed
  task automatic loop_idle_reset(input int index);
    int ant;
    ant = loop_idle_ant;
    if (ant < 0) begin
      fail($sformatf("step %0d: no antenna is held", index));
      return;
    end
    loop_log_regs($sformatf("prereset%0d", index), ant);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
    wait_cycles(16);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    eng_log($sformatf("ev%0d", index), `HDFE_REG_ENG_STATUS);
    loop_log_regs($sformatf("reset%0d", index), ant);
    if (loop_idle_sink) set_stall(ant, 0);
    else stream(ant, 1'b1);
    loop_idle_ant = -1;
    loop_unmute(ant);
  endtask

  // disturbance of a step, once the engine is in the given phase
  task automatic loop_event(input int index, input int ant, input string kind);
    int phase;
    int delay;
    bit matched;
    logic [31:0] value;
    logic [31:0] status;
    string path;
    phase = obs_arg($sformatf("EV_PHASE%0d", index), -1);
    delay = obs_arg($sformatf("EV_AT%0d", index), 0);
    if (kind == "path_coef" || kind == "engine_coef") begin
      log_event("loop_event", $sformatf("%0d %s", index, kind));
      loop_coef_reset(index, ant, kind, delay);
      return;
    end
    if (kind == "path_eval" || kind == "path_flip") begin
      log_event("loop_event", $sformatf("%0d %s", index, kind));
      loop_placed_reset(index, ant, kind, delay);
      return;
    end
    if (kind == "engine_build" || kind == "settings_end" || kind == "settings_rollback") begin
      log_event("loop_event", $sformatf("%0d %s", index, kind));
      loop_late_event(index, ant, kind, phase, delay);
      return;
    end
    if (phase >= 0) begin
      loop_wait_phase(phase, matched, value);
      log_event("loop_phase", $sformatf("%0d %0d %0d %08h", index, phase, matched, value));
      if (!matched) return;
    end
    wait_cycles(delay);
    eng_log($sformatf("ev%0d", index), `HDFE_REG_ENG_STATUS);
    log_event("loop_event", $sformatf("%0d %s", index, kind));
    case (kind)
      "path": begin
        apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
        wait_cycles(16);
        apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
        eng_log($sformatf("ev%0d", index), `HDFE_REG_ENG_STATUS);
        loop_unmute(ant);
      end
      "engine": begin
        apb_write(`HDFE_REG_SOFT_RESET, OBS_ENGINE);
        wait_cycles(16);
        apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      end
      // engine registers written while the run is in progress, then read back
      "settings": begin
        if (!$value$plusargs($sformatf("EV_SET%0d=%%s", index), path)) begin
          fail($sformatf("step %0d: +EV_SET%0d is missing", index, index));
          return;
        end
        eng_setup(path);
        eng_log($sformatf("set%0d", index), `HDFE_REG_ENG_STATUS);
        eng_log($sformatf("set%0d", index), `HDFE_REG_ENG_CTRL);
        eng_log($sformatf("set%0d", index), `HDFE_REG_ADAPT_MARGIN);
        eng_log($sformatf("set%0d", index), `HDFE_REG_ADAPT_CEIL);
        eng_log($sformatf("set%0d", index), `HDFE_REG_ADAPT_LIMITS);
      end
      // software loads tables into the idle bank while the capture is in processing
      "tables": begin
        obs_read(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), status);
        loop_probe_bank($sformatf("owned%0d", index), ant, status[4] ? 0 : 1);
        apb_write(ant_reg(ant, `HDFE_ANT_ADAPT_CTRL), 32'h0);
        loop_wait(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), 32'h0, LOOP_ST_OWNER, LOOP_FLIP_LIMIT,
                  matched, value);
        log_event("loop_owner", $sformatf("%0d %0d %08h", index, matched, value));
        eng_log($sformatf("ev%0d", index), `HDFE_REG_ENG_STATUS);
        if ($value$plusargs("LUTB=%s", path)) obs_write_lut(ant, status[4] ? 0 : 1, path);
        loop_dump_luts($sformatf("lut_tables%0d.txt", index), ant);
      end
      // hold the input so that the engine's flip stays pending, then meet it with
      // a bus write to each bank and a software commit on the same sample
      "collide", "collide_reset", "flight": begin
        pause(ant);
        loop_wait_pending(ant, matched, value);
        log_event("loop_pending", $sformatf("%0d %0d %08h", index, matched, value));
        if (!matched) begin
          stream(ant, 1'b1);
          return;
        end
        loop_log_regs($sformatf("pending%0d", index), ant);
        loop_dump_luts($sformatf("lut_pending%0d.txt", index), ant);
        // one sample lands the flip, whose token then waits in the stalled path
        if (kind == "flight") begin
          step(ant, 1);
          wait_cycles(8);
          loop_log_regs($sformatf("landed%0d", index), ant);
        end
        loop_probe_bank($sformatf("pending%0d", index), ant, 0);
        loop_probe_bank($sformatf("pending%0d", index), ant, 1);
        if (kind != "collide_reset") begin
          apb_write(obs_shadow(ant, `HDFE_GRP_TRIM), 32'h0000_3fff);
          obs_commit(ant, `HDFE_MODE_SAMPLE, 1'b0);
        end else begin
          apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
          wait_cycles(16);
          apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
        end
        loop_log_regs($sformatf("collide%0d", index), ant);
        stream(ant, 1'b1);
        wait_cycles(4);
        loop_log_regs($sformatf("resumed%0d", index), ant);
        loop_dump_luts($sformatf("lut_resumed%0d.txt", index), ant);
        if (kind == "collide_reset") loop_unmute(ant);
      end
      default: fail($sformatf("unknown loop event %s", kind));
    endcase
  endtask

  // adaptation of the held antenna switched off while its flip waits and on again, then its
  // samples let go; the idle bank is probed while software owns the banks
  task automatic loop_idle_disable(input int index);
    int ant;
    bit matched;
    logic [31:0] value;
    logic [31:0] status;
    ant = loop_idle_ant;
    apb_write(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_FLIPREF_LSB + ant));
    loop_log_regs($sformatf("predisable%0d", index), ant);
    apb_write(ant_reg(ant, `HDFE_ANT_ADAPT_CTRL), 32'h0);
    loop_log_regs($sformatf("disabled%0d", index), ant);
    eng_log($sformatf("ev%0d", index), `HDFE_REG_ENG_STATUS);
    obs_read(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), status);
    loop_probe_bank($sformatf("disabled%0d", index), ant, status[4] ? 0 : 1);
    loop_probe_bank($sformatf("disabled%0d", index), ant, status[4] ? 1 : 0);
    apb_write(ant_reg(ant, `HDFE_ANT_ADAPT_CTRL), 32'h1);
    loop_wait(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), LOOP_ST_OWNER, LOOP_ST_OWNER, LOOP_FLIP_LIMIT,
              matched, value);
    log_event("loop_owner", $sformatf("%0d %0d %08h", index, matched, value));
    loop_log_regs($sformatf("enabled%0d", index), ant);
    log_event("loop_release", $sformatf("%0d %0d", index, ant));
    if (loop_idle_sink) set_stall(ant, 0);
    else stream(ant, 1'b1);
    wait_cycles(LOOP_FLIP_LIMIT);
    loop_log_regs($sformatf("released%0d", index), ant);
    loop_idle_ant = -1;
  endtask

  // engine soft reset between captures while the held antenna's flip waits
  task automatic loop_idle_engine(input int index);
    apb_write(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_FLIPREF_LSB + loop_idle_ant));
    loop_log_regs($sformatf("preengine%0d", index), loop_idle_ant);
    apb_write(`HDFE_REG_SOFT_RESET, OBS_ENGINE);
    wait_cycles(16);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    for (int a = 0; a < NUM_ANT; a++)
    if (loop_ants[a]) loop_log_regs($sformatf("engine%0d_a%0d", index, a), a);
  endtask

  // every adapted antenna but the held one has requested count flips since the hold
  task automatic loop_idle_updates(input int count, output bit enough);
    logic [31:0] value;
    enough = 1'b1;
    for (int a = 0; a < NUM_ANT; a++)
    if (loop_ants[a] && a != loop_idle_ant) begin
      obs_read(ant_reg(a, `HDFE_ANT_ADAPT_ITER), value);
      if (value < loop_held_iter[a] + 32'(count)) enough = 1'b0;
    end
  endtask

  // actions +ACT<n> of an idle-antenna run, taken in order. A capture action waits for a
  // capture of antenna +ACT_ANT<n> (-1 any, -2 any but the held one) and is taken again on
  // a later capture when the build or phase it needs never comes. A step-end action waits
  // for +ACT_STEPS<n> step ends after the action before it and until the other antennas
  // have made +ACT_UPDATES<n> flip requests since the hold.
  function automatic bit loop_act_kind(input bit at_capture, output string kind);
    if (!$value$plusargs($sformatf("ACT%0d=%%s", loop_act_next), kind)) return 1'b0;
    if (kind == "idle_src" || kind == "idle_sink" || kind == "disable" || kind == "path_reset")
      return at_capture;
    return !at_capture;
  endfunction

  task automatic loop_act_capture(input int index, input int ant);
    string kind;
    int want;
    int phase;
    bit matched;
    logic [31:0] value;
    if (!loop_act_kind(1'b1, kind)) return;
    want = obs_arg($sformatf("ACT_ANT%0d", loop_act_next), -1);
    if (want >= 0 && ant != want) return;
    if (want == -2 && ant == loop_idle_ant) return;
    log_event("loop_act", $sformatf("%0d %0d %0d %s", loop_act_next, index, ant, kind));
    if (kind == "idle_src" || kind == "idle_sink") begin
      loop_idle_hold(index, ant, kind == "idle_sink", obs_arg($sformatf("ACT_AT%0d", loop_act_next), 0),
                     obs_arg($sformatf("ACT_PROBE%0d", loop_act_next), 0) != 0);
      if (loop_idle_ant < 0) return;
    end else begin
      if (loop_idle_ant < 0) begin
        fail($sformatf("step %0d: %s with no antenna held", index, kind));
        return;
      end
      phase = obs_arg($sformatf("ACT_PHASE%0d", loop_act_next), -1);
      if (phase >= 0) begin
        loop_wait_phase(phase, matched, value);
        log_event("loop_phase", $sformatf("%0d %0d %0d %08h", index, phase, matched, value));
        if (!matched) return;
      end
      wait_cycles(obs_arg($sformatf("ACT_AT%0d", loop_act_next), 0));
      eng_log($sformatf("ev%0d", index), `HDFE_REG_ENG_STATUS);
      if (kind == "disable") loop_idle_disable(index);
      else loop_idle_reset(index);
    end
    log_event("loop_act_done", $sformatf("%0d %0d", loop_act_next, index));
    loop_act_next++;
    loop_act_step = index;
  endtask

  task automatic loop_act_end(input int index);
    string kind;
    bit enough;
    forever begin
      if (!loop_act_kind(1'b0, kind)) return;
      if (loop_idle_ant < 0) begin
        fail($sformatf("step %0d: %s with no antenna held", index, kind));
        return;
      end
      if (index - loop_act_step < obs_arg($sformatf("ACT_STEPS%0d", loop_act_next), 0)) return;
      loop_idle_updates(obs_arg($sformatf("ACT_UPDATES%0d", loop_act_next), 0), enough);
      if (!enough) return;
      log_event("loop_act", $sformatf("%0d %0d %0d %s", loop_act_next, index, loop_idle_ant, kind));
      case (kind)
        "resume": loop_idle_resume(index);
        "engine": loop_idle_engine(index);
        default: begin
          fail($sformatf("unknown loop action %s", kind));
          return;
        end
      endcase
      log_event("loop_act_done", $sformatf("%0d %0d", loop_act_next, index));
      loop_act_next++;
      loop_act_step = index;
    end
  endtask

  // identity tables live on bank 1, the actuator on, adaptation and observation enabled
  task automatic loop_start(input logic [31:0] ants, input logic [31:0] dpd_ctrl);
    string path;
    bit matched;
    logic [31:0] value;
    if (!$value$plusargs("LUTA=%s", path)) begin
      fail("+LUTA is missing");
      return;
    end
    for (int a = 0; a < NUM_ANT; a++)
    if (ants[a]) begin
      obs_write_lut(a, 1, path);
      apb_write(obs_shadow(a, `HDFE_GRP_DPD_CTRL), dpd_ctrl);
      apb_write(obs_shadow(a, `HDFE_GRP_OUT_CTRL), 32'h0);
      obs_commit(a, `HDFE_MODE_SAMPLE, 1'b1);
      obs_wait_idle(a);
      apb_write(ant_reg(a, `HDFE_ANT_ADAPT_CTRL), 32'h1);
      loop_wait(ant_reg(a, `HDFE_ANT_COMMIT_STAT), LOOP_ST_OWNER, LOOP_ST_OWNER, LOOP_FLIP_LIMIT,
                matched, value);
      if (!matched) fail($sformatf("antenna %0d: the engine did not take the banks", a));
    end
  endtask

  // one single-shot capture a step, processed by the engine, then logged and dumped
  task automatic loop_test_run();
    string path;
    string kind;
    logic [31:0] ants;
    logic [31:0] dpd_ctrl;
    logic [31:0] tag;
    logic [31:0] value;
    logic [31:0] done;
    logic [31:0] refusals;
    int retries;
    int steps;
    int ant;
    int pa_ant;
    int delay;
    bit matched;
    bit dump;
    bit err;
    loop_ant = obs_arg("ANT", 0);
    ants = 32'(obs_arg("ANTS", 1 << loop_ant));
    steps = obs_arg("STEPS", 1);
    delay = obs_arg("DELAY", 3);
    dpd_ctrl = 32'(obs_arg("DPDCTRL", 32'h6000_0000));
    dump = obs_arg("DUMP", 1) != 0;
    loop_ants = ants;
    loop_idle_ant = -1;
    loop_act_next = 0;
    loop_act_step = 0;
    wait_cycles(OBS_FLUSH);
    if ($value$plusargs("SETUP=%s", path)) eng_setup(path);
    loop_lead = -1;
    if (obs_arg("CALIBRATE", 0) != 0) loop_calibrate(loop_ant == 0 ? 1 : 0);
    apb_write(`HDFE_REG_ENG_CTRL, 32'h0);
    apb_write(`HDFE_REG_IRQ_ENABLE, 32'h3c00_0000);
    loop_start(ants, dpd_ctrl);
    obs_slot_grid(loop_ant);
    obs_tdd("all", '0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'h10);
    obs_enable(ants, delay);
    for (int a = 0; a < NUM_ANT; a++)
    if (ants[a]) begin
      loop_log_regs($sformatf("start_a%0d", a), a);
      loop_dump_luts($sformatf("lut_start_a%0d.txt", a), a);
      loop_dump_region($sformatf("coef_start_a%0d.txt", a), `HDFE_WIN_COEF_BASE,
                       `HDFE_COEF_WORDS * 8 / 16);
    end
    log_event("loop_start", $sformatf("%08h", ants));
    for (int index = 0; index < steps; index++) begin
      if ($value$plusargs($sformatf("PRE%0d=%%s", index), path)) eng_setup(path);
      if (obs_arg($sformatf("REARM%0d", index), 0) != 0)
        for (int a = 0; a < NUM_ANT; a++)
        if (ants[a]) begin
          apb_write(ant_reg(a, `HDFE_ANT_ADAPT_CTRL), 32'h0);
          apb_poll(ant_reg(a, `HDFE_ANT_COMMIT_STAT), 32'h0, LOOP_ST_OWNER, LOOP_FLIP_LIMIT);
          // value 2 also flips the banks while software owns them
          if (obs_arg($sformatf("REARM%0d", index), 0) == 2) begin
            obs_commit(a, `HDFE_MODE_SAMPLE, 1'b1);
            obs_wait_idle(a);
          end
          loop_log_regs($sformatf("rearm%0d", index), a);
          apb_write(ant_reg(a, `HDFE_ANT_ADAPT_CTRL), 32'h1);
          apb_poll(ant_reg(a, `HDFE_ANT_COMMIT_STAT), LOOP_ST_OWNER, LOOP_ST_OWNER, LOOP_FLIP_LIMIT);
        end
      // a capture whose solve is refused is taken again, up to +RETRY times a step
      retries = obs_arg("RETRY", 0);
      forever begin
        loop_refusals(ants, refusals);
        if ($value$plusargs($sformatf("PA%0d=%%s", index), path)) begin
          pa_ant = obs_arg($sformatf("PA_ANT%0d", index), loop_ant);
          u_rfloop.load_pa(pa_ant, path);
          log_event("loop_pa", $sformatf("%0d %0d %s", index, pa_ant, path));
        end
        // a single shot without hold, because hold keeps the last capture and starts none; the
        // buffer still shows that capture, so the new one is told by the count
        obs_read(`HDFE_REG_CAP_DONE, done);
        loop_align_mark = mon_align_starts;
        loop_build_mark = mon_builds;
        loop_solve_mark = mon_solves;
        apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE);
        loop_wait(`HDFE_REG_CAP_DONE, done + 32'h1, '1, LOOP_CAPTURE_LIMIT, matched, value);
        if (!matched) begin
          fail($sformatf("step %0d: no capture finished", index));
          return;
        end
        obs_read(`HDFE_REG_CAP_TAG, tag);
        ant = int'(tag[1:0]);
        log_event("loop_cap", $sformatf("%0d %0d", index, ant));
        apb_read(`HDFE_REG_ENG_STATUS, value, err);
        if (err) begin
          fail("ENG_STATUS answers pslverr, so the engine is missing");
          return;
        end
        eng_log($sformatf("cap%0d", index), `HDFE_REG_ENG_STATUS);
        if ($value$plusargs($sformatf("PAB%0d=%%s", index), path)) begin
          u_rfloop.load_pa(obs_arg($sformatf("PA_ANT%0d", index), loop_ant), path);
          log_event("loop_pa", $sformatf("%0d back %s", index, path));
        end
        if ($value$plusargs($sformatf("EV%0d=%%s", index), kind)) loop_event(index, ant, kind);
        loop_act_capture(index, ant);
        loop_wait(`HDFE_REG_ENG_STATUS, 32'h0, 32'h1, LOOP_PROCESS_LIMIT, matched, value);
        if (!matched) fail($sformatf("step %0d: processing still runs", index));
        loop_refusals(ants, value);
        if (retries == 0 || value == refusals) break;
        retries--;
        log_event("loop_retry", $sformatf("%0d %0d", index, ant));
      end
      log_event("loop_done", $sformatf("%0d %0d", index, ant));
      loop_log_regs($sformatf("done%0d", index), ant);
      if (dump) loop_dump_step($sformatf("%0d", index), ant, 1'b1);
      loop_wait(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), 32'h0, LOOP_ST_ENG_PENDING | LOOP_ST_ENG_FLIGHT,
                LOOP_FLIP_LIMIT, matched, value);
      wait_cycles(8);
      log_event("loop_landed", $sformatf("%0d %0d %0d", index, ant, matched));
      loop_log_regs($sformatf("flip%0d", index), ant);
      if (dump) loop_dump_luts($sformatf("lut_flip%0d.txt", index), ant);
      apb_write(`HDFE_REG_OBS_CTRL, 32'h0);
      if (loop_idle_ant >= 0) loop_log_regs($sformatf("idle%0d", index), loop_idle_ant);
      loop_act_end(index);
      // +STEPS bounds a run with actions, which ends once they are all taken
      if (obs_arg("ACTS", 0) > 0 && loop_act_next >= obs_arg("ACTS", 0)) break;
    end
    if (loop_act_next < obs_arg("ACTS", 0))
      fail($sformatf("%0d steps run with action %0d of %0d not taken", steps, loop_act_next,
                     obs_arg("ACTS", 0)));
    for (int a = 0; a < NUM_ANT; a++) if (ants[a]) loop_log_regs($sformatf("end_a%0d", a), a);
  endtask

  task automatic loop_dispatch(input string name, output bit found);
    found = 1'b1;
    case (name)
      "loop_run": loop_test_run();
      default: found = 1'b0;
    endcase
  endtask

  // per-phase length of the last completed occurrence, watched only with +PHASES
  longint loop_phase_start[16];
  longint loop_phase_cycles[16];

  initial begin
    int last;
    for (int p = 0; p < 16; p++) begin
      loop_phase_start[p]  = -1;
      loop_phase_cycles[p] = -1;
    end
    if (obs_arg("PHASES", 0) != 0) begin
      last = 0;
      forever begin
        @(posedge clk);
        #1;
        if (mon_phase != last) begin
          if (loop_phase_start[last] >= 0) loop_phase_cycles[last] = mon_now - loop_phase_start[last];
          loop_phase_start[mon_phase] = mon_now;
          last = mon_phase;
        end
      end
    end
  end

  // waits from just after a clock edge for the run to enter a phase; gives up when it ends
  task automatic loop_enter_phase(input int phase, output bit seen);
    longint first;
    first = mon_now;
    seen  = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      if (mon_phase == phase) begin
        seen = 1'b1;
        break;
      end
      if (mon_now - first > LOOP_PROCESS_LIMIT) break;
      if (mon_align_starts != loop_align_mark && mon_phase == 0) break;
    end
  endtask

  // the +EV_SET writes made visible offset cycles before the last cycle of the phase,
  // whose end is predicted from its length in the run before
  task automatic loop_settings_end(input int index, input int ant, input int phase, input int offset);
    string path;
    logic [31:0] value;
    longint start;
    longint predicted;
    longint written;
    longint ended;
    longint lead;
    bit seen;
    bit err;
    if (!$value$plusargs($sformatf("EV_SET%0d=%%s", index), path)) begin
      fail($sformatf("step %0d: +EV_SET%0d is missing", index, index));
      return;
    end

    // cycles of one access, from just after an edge to the edge that completes it
    @(posedge clk);
    #1;
    start = mon_now;
    apb_read(`HDFE_REG_ADAPT_MARGIN, value, err);
    #1;
    lead = mon_now - start;

    // the run can be in the phase already, so its start comes from the watcher, a step later
    loop_enter_phase(phase, seen);
    #1;
    start = loop_phase_start[phase];
    predicted = start + loop_phase_cycles[phase];
    if (!seen || loop_phase_cycles[phase] < 0 || predicted - 1 - offset - lead < mon_now) begin
      log_event("loop_late", $sformatf("%0d miss %0d %0d %0d", index, seen, loop_phase_cycles[phase], lead));
      return;
    end
    while (mon_now < predicted - 1 - offset - lead) begin
      @(posedge clk);
      #1;
    end
    eng_setup(path);
    #1;
    written = mon_now;
    while (mon_phase == phase && mon_now - written < LOOP_PROCESS_LIMIT) begin
      @(posedge clk);
      #1;
    end
    ended = mon_now;
    log_event("loop_late", $sformatf("%0d placed start=%0d predicted=%0d written=%0d end=%0d next=%0d lead=%0d",
                                     index, start, predicted, written, ended, mon_phase, lead));
    eng_log($sformatf("set%0d", index), `HDFE_REG_ENG_STATUS);
    eng_log($sformatf("set%0d", index), `HDFE_REG_ENG_CTRL);
    eng_log($sformatf("set%0d", index), `HDFE_REG_ADAPT_MARGIN);
    eng_log($sformatf("set%0d", index), `HDFE_REG_ADAPT_CEIL);
    eng_log($sformatf("set%0d", index), `HDFE_REG_ADAPT_LIMITS);
  endtask

  // the input held from the capture on, so that a rollback waits for a sample; the +EV_SET
  // writes go in while it waits, then the input resumes and the rollback lands
  task automatic loop_settings_rollback(input int index, input int ant);
    string path;
    logic [31:0] stat;
    logic [31:0] status;
    bit matched;
    bit err;
    longint first;
    if (!$value$plusargs($sformatf("EV_SET%0d=%%s", index), path)) begin
      fail($sformatf("step %0d: +EV_SET%0d is missing", index, index));
      return;
    end
    pause(ant);
    first = cycle;
    matched = 1'b0;
    forever begin
      apb_read(ant_reg(ant, `HDFE_ANT_ADAPT_STAT), stat, err);
      if (!err && (stat[2:0] == 3'd4 || stat[2:0] == 3'd1)) begin
        matched = 1'b1;
        break;
      end
      apb_read(`HDFE_REG_ENG_STATUS, status, err);
      if (!err && !status[0]) break;
      if (cycle - first >= LOOP_PROCESS_LIMIT) break;
    end
    log_event("loop_waiting", $sformatf("%0d %0d %08h", index, matched, stat));
    loop_log_regs($sformatf("waiting%0d", index), ant);
    eng_setup(path);
    eng_log($sformatf("set%0d", index), `HDFE_REG_ENG_STATUS);
    eng_log($sformatf("set%0d", index), `HDFE_REG_ADAPT_CEIL);
    eng_log($sformatf("set%0d", index), `HDFE_REG_ADAPT_LIMITS);
    loop_log_regs($sformatf("set%0d", index), ant);
    stream(ant, 1'b1);
    loop_wait(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), 32'h0, LOOP_ST_ENG_PENDING | LOOP_ST_ENG_FLIGHT,
              LOOP_FLIP_LIMIT, matched, status);
    wait_cycles(8);
    log_event("loop_resumed", $sformatf("%0d %0d %0d", index, ant, matched));
    loop_log_regs($sformatf("resumed%0d", index), ant);
  endtask

  // engine soft reset in the antenna's build, once its claim is set and +EV_AT LUT beats
  // are written, before the flip request
  task automatic loop_engine_build(input int index, input int ant, input int writes);
    logic [31:0] value;
    int flips;
    int written;
    bit matched;
    bit seen;
    loop_wait(ant_reg(ant, `HDFE_ANT_ADAPT_STAT), 32'h20, 32'h20, LOOP_PROCESS_LIMIT, matched, value);
    loop_write_mark = writes;
    if (matched) loop_mon_wait("writes", seen);
    if (!matched || !seen) begin
      log_event("loop_engine_build", $sformatf("%0d miss %0d %08h", index, matched, value));
      return;
    end
    loop_log_regs($sformatf("prereset%0d", index), ant);
    flips = mon_flips;
    written = mon_writes;
    apb_write(`HDFE_REG_SOFT_RESET, OBS_ENGINE);
    wait_cycles(16);
    apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
    loop_log_regs($sformatf("reset%0d", index), ant);
    wait_cycles(LOOP_FLIP_LIMIT);
    log_event("loop_engine_build", $sformatf("%0d placed writes=%0d flips=%0d", index, written,
                                             mon_flips - flips));
    loop_log_regs($sformatf("after%0d", index), ant);
  endtask

  task automatic loop_late_event(input int index, input int ant, input string kind, input int phase,
                                 input int delay);
    case (kind)
      "engine_build": loop_engine_build(index, ant, delay);
      "settings_end": loop_settings_end(index, ant, phase, delay);
      default: loop_settings_rollback(index, ant);
    endcase
  endtask
