`include "hdfe_defs.vh"

module tb_builder;

  localparam int NUM_ANT = 2;
  localparam int NUM_LUT = `TB_NUM_LUT;
  localparam int NUM_COEF = `TB_NUM_COEF;
  localparam int MAP_W = `HDFE_COEF_MAP_W;
  localparam int WORD_W = `HDFE_AXI_DATA_W;
  localparam int ENTRIES = `HDFE_LUT_ENTRIES;
  localparam int MIRROR = NUM_ANT * 2 * 16 * ENTRIES;
  localparam int TIMEOUT = 100000;

  logic clk = 1'b0;
  logic rst_n;
  logic abort;
  logic start;
  logic start_first;
  logic start_second;
  logic [1:0] ant;
  logic [1:0] ant_first;
  logic [31:0] tag_epoch;
  logic [31:0] tag_epoch_first;
  logic tag_bank;
  logic tag_bank_first;
  logic [15:0] scale;
  logic [15:0] mu;
  logic [15:0] sat_limit;
  logic [NUM_COEF*MAP_W-1:0] coef_map;
  logic [NUM_ANT*32-1:0] epoch;
  logic [NUM_ANT-1:0] act_bank;
  logic mat_re;
  logic [`HDFE_MAT_ADDR_W-1:0] mat_raddr;
  logic [`HDFE_MAT_ENTRY_W-1:0] mat_rdata;
  logic [NUM_ANT-1:0] req_valid;
  logic [NUM_ANT-1:0] req_ready;
  logic req_write;
  logic [8:0] req_addr;
  logic [WORD_W-1:0] req_wdata;
  logic [NUM_ANT-1:0] rsp_valid;
  logic [NUM_ANT*WORD_W-1:0] rsp_rdata;
  logic [NUM_ANT-1:0] rsp_err;
  logic [NUM_ANT-1:0] work_bank;
  logic [NUM_ANT-1:0] flip_req;
  logic [31:0] flip_epoch;
  logic flip_bank;
  logic [NUM_ANT-1:0] flip_done;
  logic [NUM_ANT-1:0] flip_refused;
  logic done;
  logic built;
  logic stale;
  logic saturated;
  logic [31:0] sat_count;
  logic [31:0] cycles;
  logic busy;
  logic claim;

  hdfe_lut_builder #(
      .NUM_ANT (NUM_ANT),
      .NUM_LUT (NUM_LUT),
      .NUM_COEF(NUM_COEF)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .start          (start),
      .ant            (ant),
      .tag_epoch      (tag_epoch),
      .tag_bank       (tag_bank),
      .scale          (scale),
      .mu             (mu),
      .sat_limit      (sat_limit),
      .coef_map       (coef_map),
      .epoch          (epoch),
      .act_bank       (act_bank),
      .mat_re         (mat_re),
      .mat_raddr      (mat_raddr),
      .mat_rdata      (mat_rdata),
      .m_lut_req_valid(req_valid),
      .m_lut_req_ready(req_ready),
      .m_lut_req_write(req_write),
      .m_lut_req_addr (req_addr),
      .m_lut_req_wdata(req_wdata),
      .m_lut_rsp_valid(rsp_valid),
      .m_lut_rsp_rdata(rsp_rdata),
      .m_lut_rsp_err  (rsp_err),
      .flip_req       (flip_req),
      .flip_epoch     (flip_epoch),
      .flip_bank      (flip_bank),
      .done           (done),
      .built          (built),
      .stale          (stale),
      .saturated      (saturated),
      .sat_count      (sat_count),
      .cycles         (cycles),
      .busy           (busy),
      .claim          (claim)
  );

  always #1 clk = ~clk;

  // the second start takes the other antenna's live bank and epoch
  assign start     = start_first | start_second;
  assign ant       = start_second ? 2'(second_ant) : ant_first;
  assign tag_epoch = start_second ? epoch[second_ant*32+:32] : tag_epoch_first;
  assign tag_bank  = start_second ? act_bank[second_ant] : tag_bank_first;

  // scenario
  string dir;
  int ready_pct;
  int jitter;
  int event_at;
  int event_kind;
  int flip_mode;
  int second;
  int second_ant;
  int flip_delay;
  int pass_delay;
  logic [NUM_ANT-1:0] eng_owner;
  logic [NUM_ANT-1:0] tok_busy;

  // coefficient memory, read data in the next cycle, random when not read
  logic [`HDFE_MAT_ENTRY_W-1:0] coef_mem[`HDFE_COEF_WORDS];
  int bad_reads;

  always @(posedge clk) begin
    if (mat_re) begin
      if (mat_raddr < `HDFE_MAT_COEF_BASE || mat_raddr >= `HDFE_MAT_COEF_BASE + NUM_COEF)
        bad_reads++;
      mat_rdata <= coef_mem[mat_raddr[5:0]];
    end else begin
      mat_rdata <= {$urandom, $urandom};
    end
  end

  // mirror contents of every antenna, bank and LUT slot
  logic [31:0] mirror[MIRROR];

  int cycle;
  int start_cycle;
  int writes;
  int reads;
  int refused;
  int late_accepts;
  int after_refuse;
  int first_write;
  int flip_cycle;
  int done_cycle;
  int land_cycle;
  int pass_cycle;
  int release_cycle;
  int claim_gaps;
  int busy_at_flip;
  int busy_at_done;
  int free_wait;
  int second_start;
  int second_flip;
  int second_done;
  int second_bank;
  int flips;
  int wrong_ant;
  int flip_mismatch;
  bit halted;
  bit started;
  int build_ant;

  function automatic int mirror_index(int a, int b, int k, int j);
    return ((a * 2 + b) * 16 + k) * ENTRIES + j;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // requests and answers seen by the builder
  always @(posedge clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      if (req_valid[a] && a != build_ant) wrong_ant++;
      if (req_valid[a] && req_ready[a]) begin
        if (refused > 0 || !started) after_refuse++;
        if (halted || !started) late_accepts++;
        if (req_write) begin
          writes++;
          if (first_write < 0) first_write = cycle - start_cycle;
          if (!claim) claim_gaps++;
        end else begin
          reads++;
        end
      end
      if (started && rsp_valid[a] && rsp_err[a]) refused++;
    end
  end

`ifdef TB_REAL_PORT

  // the LUT ports themselves, with random bus traffic beside the builder
  int bus_pct;
  int bus_writes_ok;
  int bus_answers;
  int bus_sent;
  bit load_mirror;
  bit dump_mirror;
  logic [NUM_ANT-1:0] bus_valid;
  logic [NUM_ANT-1:0] bus_ready;
  logic [NUM_ANT-1:0] bus_write;
  logic [NUM_ANT-1:0] bus_rsp_valid;
  logic [NUM_ANT-1:0] bus_rsp_err;
  logic [NUM_ANT-1:0] bus_pending_write;
  logic [NUM_ANT-1:0] port_work_bank;
  logic [8:0] bus_addr[NUM_ANT];
  logic [WORD_W-1:0] bus_wdata[NUM_ANT];
  logic [3:0] bus_wen[NUM_ANT];
  logic [63:0] dp_mem[NUM_ANT][NUM_LUT][128];

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_port
    logic [NUM_LUT-1:0] dp_en;
    logic [6:0] dp_addr;
    logic [63:0] dp_data;
    logic [WORD_W-1:0] bus_rdata;

    hdfe_dpd_lut_port #(
        .NUM_LUT(NUM_LUT)
    ) u_port (
        .clk            (clk),
        .hw_rst_n       (rst_init_n),
        .path_rst_n     (1'b1),
        .eng_owner      (eng_owner[a]),
        .tok_busy       (tok_busy[a]),
        .sw_flip_busy   (1'b0),
        .act_bank       (act_bank[a]),
        .work_bank      (work_bank[a]),
        .s_lut_req_valid(bus_valid[a]),
        .s_lut_req_ready(bus_ready[a]),
        .s_lut_req_write(bus_write[a]),
        .s_lut_req_addr (bus_addr[a]),
        .s_lut_req_wdata(bus_wdata[a]),
        .s_lut_req_wen  (bus_wen[a]),
        .s_lut_rsp_valid(bus_rsp_valid[a]),
        .s_lut_rsp_rdata(bus_rdata),
        .s_lut_rsp_err  (bus_rsp_err[a]),
        .s_bld_req_valid(req_valid[a]),
        .s_bld_req_ready(req_ready[a]),
        .s_bld_req_write(req_write),
        .s_bld_req_addr (req_addr),
        .s_bld_req_wdata(req_wdata),
        .s_bld_rsp_valid(rsp_valid[a]),
        .s_bld_rsp_rdata(rsp_rdata[a*WORD_W+:WORD_W]),
        .s_bld_rsp_err  (rsp_err[a]),
        .bld_work_bank  (port_work_bank[a]),
        .write_busy     (),
        .dp_wr_en       (dp_en),
        .dp_wr_addr     (dp_addr),
        .dp_wr_data     (dp_data)
    );

    always @(posedge clk) begin
      for (int k = 0; k < NUM_LUT; k++) begin
        if (dp_en[k]) dp_mem[a][k][dp_addr] <= dp_data;
      end
      if (load_mirror) begin
        for (int w = 0; w < 256; w++) begin
          for (int e = 0; e < 8; e++) begin
            u_port.u_mirror.mem_reg[w][32*e+:32] <=
                mirror[mirror_index(a, w/128, (w/8)%16, 8*(w%8)+e)];
          end
        end
      end
      if (dump_mirror) begin
        for (int w = 0; w < 256; w++) begin
          for (int e = 0; e < 8; e++) begin
            mirror[mirror_index(a, w/128, (w/8)%16, 8*(w%8)+e)] =
                u_port.u_mirror.mem_reg[w][32*e+:32];
          end
        end
      end
    end
  end

  wire unused_port_bank = &{1'b0, port_work_bank};

  always @(posedge clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      if (!rst_init_n) begin
        bus_valid[a] <= 1'b0;
      end else if (bus_valid[a] && bus_ready[a]) begin
        bus_valid[a] <= 1'b0;
        bus_pending_write[a] <= bus_write[a];
        bus_sent++;
      end else if (!bus_valid[a] && started && ($urandom % 100) < bus_pct) begin
        bus_valid[a] <= 1'b1;
        bus_write[a] <= ($urandom % 4) == 0;
        bus_addr[a]  <= {1'($urandom), 4'($urandom % (NUM_LUT + 1)), 4'($urandom)};
        bus_wdata[a] <= {$urandom, $urandom, $urandom, $urandom};
        bus_wen[a]   <= 4'($urandom % 15 + 1);
      end
      if (started && bus_rsp_valid[a]) begin
        bus_answers++;
        if (bus_pending_write[a] && !bus_rsp_err[a]) bus_writes_ok++;
      end
    end
  end

`else

  // behavioral LUT ports, one request at a time per antenna
  logic [NUM_ANT-1:0] port_busy;
  logic [NUM_ANT-1:0] ready_draw;
  int port_wait[NUM_ANT];
  logic port_write[NUM_ANT];
  logic port_refuse[NUM_ANT];
  logic [8:0] port_addr[NUM_ANT];
  logic [WORD_W-1:0] port_data[NUM_ANT];

  assign req_ready = ready_draw & ~port_busy;

  // A read or a write refused at its first check is answered 2 cycles after
  // it is taken and a passing write 8 cycles after, as the bus port does. The
  // jitter brings answers up to that many cycles earlier, down to 1, and
  // every draw can still give the latest cycle.
  function automatic int answer_cycles(int latest);
    int earliest;
    earliest = (latest - jitter > 1) ? latest - jitter : 1;
    return earliest + int'($urandom % (latest - earliest + 1));
  endfunction

  always @(posedge clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      ready_draw[a] <= ($urandom % 100) < ready_pct;
      rsp_valid[a]  <= 1'b0;

      // take a request
      if (req_valid[a] && req_ready[a]) begin
        logic bank;
        bank = req_addr[8];
        port_write[a] = req_write;
        port_addr[a] = req_addr;
        port_data[a] = req_wdata;
        port_refuse[a] = (req_addr[7:4] >= NUM_LUT) ||
            (req_write && (!eng_owner[a] || tok_busy[a] || bank == act_bank[a] ||
                           bank == work_bank[a]));
        port_wait[a] = answer_cycles((req_write && !port_refuse[a]) ? 8 : 2) - 1;
      end

      // answer it
      if (port_busy[a] || (req_valid[a] && req_ready[a])) begin
        if (port_wait[a] == 0) begin
          port_busy[a] <= 1'b0;
          rsp_valid[a] <= 1'b1;
          rsp_err[a]   <= port_refuse[a];
          for (int e = 0; e < 4; e++) begin
            int index;
            index = mirror_index(a, port_addr[a][8], port_addr[a][7:4], 4 * port_addr[a][3:0] + e);
            if (port_write[a] && !port_refuse[a]) mirror[index] = port_data[a][32*e+:32];
            rsp_rdata[a*WORD_W+32*e+:32] <= port_refuse[a] ? 32'd0 : mirror[index];
          end
        end else begin
          port_busy[a] <= 1'b1;
          port_wait[a]--;
        end
      end
    end
  end

`endif

  // commit engine and actuator: flips land or are refused
  int flip_wait;
  int flip_ant;
  int pass_wait;
  logic [NUM_ANT-1:0] flip_refused_reg;

  assign flip_refused = (flip_mode == 2) ? flip_req : flip_refused_reg;

  always @(posedge clk) begin
    flip_done        <= '0;
    flip_refused_reg <= '0;
    if (started && |flip_req && flips > 0) begin
      // a later request stays pending, its antenna's samples having stopped
      flips++;
      second_flip = cycle - start_cycle;
      if (flip_epoch != epoch[second_ant*32+:32] || flip_bank != act_bank[second_ant] ||
          !flip_req[second_ant])
        flip_mismatch++;
    end else if (started && |flip_req) begin
      flips++;
      flip_ant   = (flip_req[1]) ? 1 : 0;
      flip_cycle = cycle - start_cycle;
      busy_at_flip = busy;
      if (flip_epoch != epoch[flip_ant*32+:32] || flip_bank != act_bank[flip_ant]) begin
        $display("flip request %h %0d against epoch %h bank %0d", flip_epoch, flip_bank,
                 epoch[flip_ant*32+:32], act_bank[flip_ant]);
        flip_mismatch++;
      end
      if (flip_mode < 2) flip_wait = flip_delay;
    end else if (flip_wait > 0) begin
      flip_wait--;
      if (flip_wait == 0) begin
        if (flip_mode == 0) begin
          flip_done[flip_ant] <= 1'b1;
          act_bank[flip_ant] <= ~act_bank[flip_ant];
          epoch[flip_ant*32+:32] <= epoch[flip_ant*32+:32] + 1;
          land_cycle = cycle - start_cycle;
          pass_wait  = pass_delay;
        end else begin
          flip_refused_reg[flip_ant] <= 1'b1;
        end
      end
    end
    if (pass_wait > 0) begin
      pass_wait--;
      if (pass_wait == 0) begin
        work_bank[flip_ant] <= act_bank[flip_ant];
        pass_cycle = cycle - start_cycle + 1;
      end
    end
  end


  // an event the builder must react to, given in cycles after the start, or
  // with event_write at the edge that takes that builder write, so the tag
  // moves in the cycle after the write is taken
  logic rst_init_n;
  logic rst_event_n;
  int event_write;
  int event_cycle;
  int event_writes;

  assign rst_n = rst_init_n & rst_event_n;

  always @(posedge clk) begin
    bit write_taken;
    bit fire;
    if (!started) begin
      abort <= 1'b0;
      rst_event_n <= 1'b1;
    end else begin
      abort <= 1'b0;
      write_taken = req_valid[build_ant] && req_ready[build_ant] && req_write;
      if (write_taken) event_writes++;
      if (event_write > 0) fire = write_taken && event_writes == event_write;
      else fire = cycle - start_cycle == event_at;
      if (event_cycle >= 0 && cycle - start_cycle == event_cycle + 2) rst_event_n <= 1'b1;
      if (event_cycle < 0 && fire) begin
        event_cycle = cycle - start_cycle;
        halted <= 1'b1;
        case (event_kind)
          0: epoch[build_ant*32+:32] <= epoch[build_ant*32+:32] + 1;
          1: act_bank[build_ant] <= ~act_bank[build_ant];
          2: tok_busy[build_ant] <= 1'b1;
          3: abort <= 1'b1;
          default: rst_event_n <= 1'b0;
        endcase
      end
    end
  end

  // claim, done and busy
  logic claim_prev;

  always @(posedge clk) begin
    claim_prev <= claim;
    if (started && done_cycle >= 0 && free_wait < 0 && !busy)
      free_wait = cycle - start_cycle - done_cycle;
    if (started && done) begin
      if (done_cycle < 0) begin
        done_cycle   = cycle - start_cycle;
        busy_at_done = busy;
        if (!busy) free_wait = 0;
      end else if (second != 0 && second_done < 0) begin
        second_done = cycle - start_cycle;
      end else begin
        $fatal(1, "second done");
      end
    end
    if (started && claim_prev && !claim && release_cycle < 0) release_cycle = cycle - start_cycle;
  end

  // a second build for the other antenna in the cycle after the first flip request
  always @(posedge clk) begin
    start_second <= 1'b0;
    if (second != 0 && started && |flip_req && second_start < 0) begin
      start_second <= 1'b1;
      second_start = cycle - start_cycle + 1;
      second_bank  = act_bank[second_ant];
      build_ant    = second_ant;
    end
  end

  // the builder takes the coefficient table at the start, so it is churned afterwards
  always @(posedge clk) begin
    if (started && second == 0) begin
      for (int c = 0; c < NUM_COEF; c++) coef_map[c*MAP_W+:MAP_W] <= MAP_W'($urandom);
    end
  end

  task automatic pulse_start();
    start_first <= 1'b1;
    @(posedge clk);
    start_first <= 1'b0;
    start_cycle = cycle;
    started = 1'b1;
  endtask

  initial begin
    int map_bytes[NUM_COEF];
    int wait_cycles;
    int out_file;
    int scale_arg;
    int mu_arg;
    int limit_arg;
    int ant_arg;
    int bank_arg;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("scale=%d", scale_arg)) scale_arg = 16384;
    if (!$value$plusargs("mu=%d", mu_arg)) mu_arg = 16384;
    if (!$value$plusargs("limit=%d", limit_arg)) limit_arg = 65535;
    if (!$value$plusargs("ant=%d", ant_arg)) ant_arg = 0;
    if (!$value$plusargs("bank=%d", bank_arg)) bank_arg = 0;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 0;
    if (!$value$plusargs("event_at=%d", event_at)) event_at = -1;
    if (!$value$plusargs("event_kind=%d", event_kind)) event_kind = 0;
    if (!$value$plusargs("event_write=%d", event_write)) event_write = 0;
    if (!$value$plusargs("flip_mode=%d", flip_mode)) flip_mode = 0;
    if (!$value$plusargs("flip_delay=%d", flip_delay)) flip_delay = 3;
    if (!$value$plusargs("pass_delay=%d", pass_delay)) pass_delay = 40;
    if (!$value$plusargs("second=%d", second)) second = 0;
    $readmemh({dir, "/coef.hex"}, coef_mem);
    $readmemh({dir, "/mirror.hex"}, mirror);
    $readmemh({dir, "/map.hex"}, map_bytes);
    for (int c = 0; c < NUM_COEF; c++) coef_map[c*MAP_W+:MAP_W] = map_bytes[c][MAP_W-1:0];

    cycle = 0;
    writes = 0;
    reads = 0;
    refused = 0;
    late_accepts = 0;
    after_refuse = 0;
    first_write = -1;
    flip_cycle = -1;
    done_cycle = -1;
    land_cycle = -1;
    pass_cycle = -1;
    release_cycle = -1;
    claim_gaps = 0;
    busy_at_flip = -1;
    busy_at_done = -1;
    free_wait = -1;
    second_start = -1;
    second_flip = -1;
    second_done = -1;
    second_bank = -1;
    flips = 0;
    wrong_ant = 0;
    flip_mismatch = 0;
    bad_reads = 0;
    flip_wait = 0;
    pass_wait = 0;
    halted = 1'b0;
    started = 1'b0;
    event_cycle = -1;
    event_writes = 0;
`ifndef TB_REAL_PORT
    port_busy = '0;
`endif
    start_first = 1'b0;
    start_second = 1'b0;
    ant_first = ant_arg[1:0];
    build_ant = ant_arg;
    second_ant = 1 - ant_arg;
    scale = scale_arg[15:0];
    mu = mu_arg[15:0];
    sat_limit = limit_arg[15:0];
    eng_owner = '1;
    tok_busy = '0;
    for (int a = 0; a < NUM_ANT; a++) begin
      epoch[a*32+:32] = 32'h1000 * (a + 1) + $urandom % 64;
      act_bank[a] = (a == ant_arg) ? bank_arg[0] : $urandom % 2;
      work_bank[a] = act_bank[a];
    end
    tag_epoch_first = epoch[ant_arg*32+:32];
    tag_bank_first  = act_bank[ant_arg];
    rst_init_n = 1'b0;
`ifdef TB_REAL_PORT
    if (!$value$plusargs("bus_pct=%d", bus_pct)) bus_pct = 0;
    bus_writes_ok = 0;
    bus_answers = 0;
    bus_sent = 0;
    // the ports' state is random until the first reset edge, so the mirrors
    // are loaded one edge later
    dump_mirror <= 1'b0;
    @(posedge clk);
    load_mirror <= 1'b1;
    @(posedge clk);
    load_mirror <= 1'b0;
`endif
    repeat (3) @(posedge clk);
    rst_init_n <= 1'b1;
    repeat (2 + $urandom % 5) @(posedge clk);
    pulse_start();
    if (second == 0) begin
      tag_epoch_first <= $urandom;
      tag_bank_first  <= $urandom % 2;
      scale           <= $urandom;
      mu              <= $urandom;
      sat_limit       <= $urandom;
      ant_first       <= $urandom % 4;
    end

    // run until the builder is free again
    wait_cycles = 0;
    while (busy || (wait_cycles < 4) || (wait_cycles <= event_at + 4) ||
           (second != 0 && second_done < 0)) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > TIMEOUT) $fatal(1, "builder still busy");
    end
    repeat (20) @(posedge clk);
    if (done_cycle < 0 && busy) $fatal(1, "busy without done");

`ifdef TB_REAL_PORT
    // let bus requests drain, then read the mirrors back
    bus_pct = 0;
    repeat (20) @(posedge clk);
    dump_mirror <= 1'b1;
    @(posedge clk);
    dump_mirror <= 1'b0;
    @(posedge clk);
    out_file = $fopen({dir, "/dp.hex"}, "w");
    for (int k = 0; k < NUM_LUT; k++) begin
      for (int w = 0; w < 128; w++) $fdisplay(out_file, "%016h", dp_mem[build_ant][k][w]);
    end
    $fclose(out_file);
`endif
    out_file = $fopen({dir, "/status.txt"}, "w");
`ifdef TB_REAL_PORT
    $fdisplay(out_file, "bus_sent %0d", bus_sent);
    $fdisplay(out_file, "bus_answers %0d", bus_answers);
    $fdisplay(out_file, "bus_writes_ok %0d", bus_writes_ok);
`endif
    $fdisplay(out_file, "done %0d", done_cycle);
    $fdisplay(out_file, "built %0d", (done_cycle >= 0) ? built : 0);
    $fdisplay(out_file, "stale %0d", (done_cycle >= 0) ? stale : 0);
    $fdisplay(out_file, "saturated %0d", (done_cycle >= 0) ? saturated : 0);
    $fdisplay(out_file, "sat_count %0d", sat_count);
    $fdisplay(out_file, "cycles %0d", cycles);
    $fdisplay(out_file, "writes %0d", writes);
    $fdisplay(out_file, "reads %0d", reads);
    $fdisplay(out_file, "refused %0d", refused);
    $fdisplay(out_file, "late_accepts %0d", late_accepts);
    $fdisplay(out_file, "after_refuse %0d", after_refuse);
    $fdisplay(out_file, "first_write %0d", first_write);
    $fdisplay(out_file, "flip %0d", flip_cycle);
    $fdisplay(out_file, "land %0d", land_cycle);
    $fdisplay(out_file, "pass %0d", pass_cycle);
    $fdisplay(out_file, "release %0d", release_cycle);
    $fdisplay(out_file, "claim_gaps %0d", claim_gaps);
    $fdisplay(out_file, "busy_at_flip %0d", busy_at_flip);
    $fdisplay(out_file, "busy_at_done %0d", busy_at_done);
    $fdisplay(out_file, "free_wait %0d", free_wait);
    $fdisplay(out_file, "second_start %0d", second_start);
    $fdisplay(out_file, "second_flip %0d", second_flip);
    $fdisplay(out_file, "second_done %0d", second_done);
    $fdisplay(out_file, "second_bank %0d", second_bank);
    $fdisplay(out_file, "flips %0d", flips);
    $fdisplay(out_file, "wrong_ant %0d", wrong_ant);
    $fdisplay(out_file, "flip_mismatch %0d", flip_mismatch);
    $fdisplay(out_file, "bad_reads %0d", bad_reads);
    $fdisplay(out_file, "busy %0d", busy);
    $fdisplay(out_file, "claim %0d", claim);
    $fclose(out_file);
    $writememh({dir, "/out.hex"}, mirror);
    $display("TB_BUILDER PASS");
    $finish;
  end

endmodule
