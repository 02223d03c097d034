  localparam logic [31:0] ENG_ST_BUSY = 32'h1;
  localparam logic [31:0] ENG_ST_MATRIX = 32'h2;
  localparam logic [31:0] ENG_MATRIX_ONLY = 32'h1 << `HDFE_ENG_MATRIX_ONLY_BIT;
  localparam int ENG_MAT_BEATS = `HDFE_MAT_WORDS * 8 / 16;
  localparam int ENG_PROCESS_LIMIT = 600000;
  localparam int ENG_ABORT_LIMIT = 200;

  // apb writes from a file of "ADDR DATA" lines
  task automatic eng_setup(input string path);
    int fd;
    int fields;
    string line;
    logic [31:0] addr;
    logic [31:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      fields = $sscanf(line, "%h %h", addr, data);
      if (fields == 2) apb_write(16'(addr), data);
    end
    $fclose(fd);
  endtask

  task automatic eng_log(input string label, input logic [15:0] addr);
    logic [31:0] value;
    bit err;
    apb_read(addr, value, err);
    log_event("eng_reg", $sformatf("%s 0x%04h 0x%08h %0d", label, addr, value, err));
  endtask

  task automatic eng_log_regs(input string label);
    for (logic [15:0] addr = `HDFE_REG_ENG_STATUS; addr <= `HDFE_REG_ENG_ABORTS; addr += 16'h4)
      eng_log(label, addr);
    eng_log(label, `HDFE_REG_CAP_TAG);
    eng_log(label, `HDFE_REG_CAP_TIME_LO);
    eng_log(label, `HDFE_REG_CAP_DONE);
    eng_log(label, `HDFE_REG_OBS_STATUS);
    eng_log(label, `HDFE_REG_IRQ_STATUS);
  endtask

  task automatic eng_dump_matrix(input string path);
    logic [127:0] data[$];
    int fd;
    fd = $fopen(path, "w");
    for (int burst = 0; burst < ENG_MAT_BEATS / OBS_BURST; burst++) begin
      u_axi.read(`HDFE_WIN_MAT_BASE + 24'(16 * OBS_BURST * burst), OBS_BURST, RESP_OKAY, data);
      foreach (data[i]) $fdisplay(fd, "%032h", data[i]);
    end
    $fclose(fd);
  endtask

  // single beats to every region the engine guards, logged with their responses
  task automatic eng_probe(input string label, input bit write_back);
    logic [127:0] data[$];
    logic [1:0] resp[$];
    logic [127:0] beat[$];
    logic [15:0] strb[$];
    logic [1:0] wresp;
    logic [23:0] where[4];
    where = '{`HDFE_WIN_CAP_X + 24'h40, `HDFE_WIN_CAP_U + 24'h1230, `HDFE_WIN_CAP_Y + 24'hfff0,
              `HDFE_WIN_MAT_BASE + 24'h10};
    foreach (where[i]) begin
      u_axi.read_raw(where[i], 1, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, data, resp);
      log_event("eng_probe", $sformatf("%s r 0x%06h %0d", label, where[i], resp[0]));
      beat = {};
      strb = {};
      beat.push_back(resp[0] == RESP_OKAY ? data[0] : 128'h0123_4567_89ab_cdef_0011_2233_4455_6677);
      strb.push_back(16'hffff);
      // a write that the window takes puts back what was read
      if (write_back || where[i] >= `HDFE_WIN_MAT_BASE) begin
        u_axi.write_raw(where[i], beat, strb, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, wresp);
        log_event("eng_probe", $sformatf("%s w 0x%06h %0d", label, where[i], wresp));
      end
    end
    u_axi.read_raw(`HDFE_WIN_COEF_BASE, 1, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, data, resp);
    log_event("eng_probe", $sformatf("%s r 0x%06h %0d", label, `HDFE_WIN_COEF_BASE, resp[0]));
    eng_log(label, `HDFE_REG_ENG_STATUS);
  endtask

  task automatic eng_abort(input string kind, input int ant);
    eng_log("before_abort", `HDFE_REG_ENG_STATUS);
    log_event("eng_abort", kind);
    case (kind)
      "engine": begin
        apb_write(`HDFE_REG_SOFT_RESET, OBS_ENGINE);
        wait_cycles(16);
        apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      end
      "path": begin
        apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
        wait_cycles(16);
        apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      end
      "disable": apb_write(ant_reg(ant, `HDFE_ANT_ADAPT_CTRL), 32'h0);
      default: fail($sformatf("unknown abort %s", kind));
    endcase
    apb_poll(`HDFE_REG_ENG_STATUS, 32'h0, ENG_ST_BUSY, ENG_ABORT_LIMIT);
    log_event("eng_idle", kind);
  endtask

  // one processed capture a step, each with its coarse delay, mode and disturbance
  task automatic eng_test_run();
    string path;
    string kind;
    int ant;
    int captures;
    int delay;
    int abort_at;
    logic [31:0] value;
    logic [31:0] done;
    bit err;
    ant = obs_arg("ANT", 0);
    captures = obs_arg("CAPTURES", 1);
    wait_cycles(OBS_FLUSH);
    if ($value$plusargs("SETUP=%s", path)) eng_setup(path);
    apb_write(`HDFE_REG_ENG_CTRL, ENG_MATRIX_ONLY);
    obs_start_path(ant);
    obs_slot_grid(ant);
    obs_tdd("all", '0);
    apb_write(`HDFE_REG_OBS_SETTLE, 32'h10);
    for (int step = 0; step < captures; step++) begin
      delay = obs_arg($sformatf("DELAY%0d", step), 0);
      abort_at = obs_arg($sformatf("ABORT_AT%0d", step), 0);
      if (!$value$plusargs($sformatf("ABORT%0d=%%s", step), kind)) kind = "none";
      obs_enable(32'h1 << ant, delay);
      if (kind == "disable") begin
        apb_write(`HDFE_REG_ENG_CTRL, 32'h0);
        apb_write(ant_reg(ant, `HDFE_ANT_ADAPT_CTRL), 32'h1);
        apb_poll(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), 32'h20, 32'h20, 2000);
      end
      // hold would keep the last capture and block this one, and the engine
      // owns the buffer while it processes, so a single shot is enough
      obs_read(`HDFE_REG_CAP_DONE, done);
      apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE);
      apb_poll(`HDFE_REG_CAP_DONE, done + 1, '1, 6 * OBS_SLOT);
      log_event("eng_start", $sformatf("%0d %0d %s", step, delay, kind));
      apb_read(`HDFE_REG_ENG_STATUS, value, err);
      if (err) begin
        fail("ENG_STATUS answers pslverr, so the engine is missing");
        return;
      end
      if (kind != "none") begin
        wait_cycles(abort_at);
        eng_log_regs($sformatf("pre%0d", step));
        eng_abort(kind, ant);
        eng_log_regs($sformatf("abort%0d", step));
        eng_probe($sformatf("aborted%0d", step), 1'b0);
        if (obs_arg($sformatf("DUMP%0d", step), 0) != 0) obs_dump($sformatf("cap%0d", step));
        if (kind == "path") begin
          obs_commit(ant, `HDFE_MODE_SAMPLE, 1'b0);
          obs_wait_idle(ant);
        end
        if (kind == "disable") begin
          apb_poll(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), 32'h0, 32'h20, 2000);
          apb_write(`HDFE_REG_ENG_CTRL, ENG_MATRIX_ONLY);
        end
      end else begin
        if (obs_arg($sformatf("PROBE%0d", step), 0) != 0) eng_probe($sformatf("busy%0d", step), 1'b1);
        apb_poll(`HDFE_REG_ENG_STATUS, ENG_ST_MATRIX, ENG_ST_BUSY | ENG_ST_MATRIX, ENG_PROCESS_LIMIT);
        log_event("eng_done", $sformatf("%0d", step));
        eng_log_regs($sformatf("done%0d", step));
        obs_dump($sformatf("cap%0d", step));
        eng_dump_matrix($sformatf("mat%0d.txt", step));
        if (obs_arg($sformatf("PROBE%0d", step), 0) != 0) eng_probe($sformatf("idle%0d", step), 1'b1);
      end
      apb_write(`HDFE_REG_OBS_CTRL, 32'h0);
    end
  endtask

  task automatic eng_dispatch(input string name, output bit found);
    found = 1'b1;
    case (name)
      "eng_run": eng_test_run();
      default: found = 1'b0;
    endcase
  endtask
