`include "hdfe_defs.vh"

module tb_obs;

`ifdef TB_NUM_ANT
  localparam int NUM_ANT = `TB_NUM_ANT;
`else
  localparam int NUM_ANT = 4;
`endif

  localparam int SYM = 1024;
  localparam int SYMBOLS = 14;
  localparam int SLOT = SYM * SYMBOLS;
  localparam int TAP_BASE = 3000;
  localparam int PATH_LEAD = 400;
  localparam int RING = 1024;
  localparam longint TIME_BASE = 64'h0000_0001_0000_0000 - 64'd2500;
  localparam int BEATS = 8192;
  localparam int WATCHDOG = 3_000_000;

  // clock and resets
  logic clk = 1'b0;
  logic hw_rst_n = 1'b0;
  logic engine_reset = 1'b0;
  logic rst_n;
  int   cyc = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;
  assign rst_n = hw_rst_n & ~engine_reset;

  // register file
  logic [                                     31:0] obs_ctrl = 32'd0;
  logic                                             obs_single = 1'b0;
  logic [                                     15:0] obs_settle_time = 16'd0;
  logic [                                      5:0] tdd_slots = 6'd1;
  logic [                                     63:0] tdd_t0 = 64'd0;
  logic [`HDFE_DL_SLOTS*`HDFE_SYMBOLS_PER_SLOT-1:0] dl_pattern = '0;
  logic [                           32*NUM_ANT-1:0] obs_ant_ctrl = '0;

  // antenna models
  int                                               tap_offset              [NUM_ANT];
  int                                               stall_at                [NUM_ANT];
  int                                               stop_from               [NUM_ANT];
  int                                               stop_to                 [NUM_ANT];
  int                                               quiet_from              [NUM_ANT];
  int                                               quiet_to                [NUM_ANT];
  logic                                             path_reset              [NUM_ANT];
  logic                                             tok                     [NUM_ANT];
  logic [                                     31:0] epoch_value             [NUM_ANT];
  logic                                             bank_value              [NUM_ANT];
  int                                               gap_at = -1;
  int                                               strobe_lead = 16;
  logic                                             obs_tvalid_en = 1'b1;

  logic [                                     63:0] time_count;
  logic                                             slot_strobe;
  logic [                           64*NUM_ANT-1:0] cap_x;
  logic [                           64*NUM_ANT-1:0] cap_u;
  logic [                            5*NUM_ANT-1:0] cap_sb;
  logic [                              NUM_ANT-1:0] cap_valid;
  logic [                              NUM_ANT-1:0] accept_sos;
  logic [                              NUM_ANT-1:0] sot_mark;
  logic                                             strobe_pending          [NUM_ANT];
  logic                                             mark_ring               [NUM_ANT] [RING];
  logic [                              NUM_ANT-1:0] out_quiet;
  logic [                              NUM_ANT-1:0] path_rst_n;
  logic [                              NUM_ANT-1:0] tok_busy;
  logic [                           32*NUM_ANT-1:0] epoch;
  logic [                              NUM_ANT-1:0] act_bank;
  logic [                                     63:0] obs_tdata;
  logic                                             obs_tvalid;
  logic                                             obs_tready;

  function automatic int tap_position(int ant, int t);
    return t - TAP_BASE - tap_offset[ant];
  endfunction

  function automatic logic [63:0] x_beat(int ant, int t);
    return {8'(8'h20 + ant), 24'(t), 8'(8'h10 + ant), 24'(t)};
  endfunction

  function automatic logic [63:0] u_beat(int ant, int t);
    return {8'(8'h40 + ant), 24'(t), 8'(8'h30 + ant), 24'(t)};
  endfunction

  function automatic logic [63:0] y_beat(int t);
    return {8'h60, 24'(t), 8'h50, 24'(t)};
  endfunction

  assign time_count = TIME_BASE + 64'(cyc);
  // strobes lead the ingress, which leads the tap by PATH_LEAD cycles
  assign slot_strobe = (cyc + PATH_LEAD + strobe_lead - TAP_BASE) >= 0 &&
      ((cyc + PATH_LEAD + strobe_lead - TAP_BASE) % SLOT) == 0;
  assign obs_tdata = y_beat(cyc);
  assign obs_tvalid = obs_tvalid_en && cyc != gap_at;

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      automatic int position = tap_position(a, cyc);
      cap_valid[a]    = !path_reset[a] && cyc != stall_at[a] &&
          !(cyc >= stop_from[a] && cyc < stop_to[a]);
      cap_x[64*a+:64] = x_beat(a, cyc);
      cap_u[64*a+:64] = u_beat(a, cyc);
      cap_sb[5*a+:5]  = '0;
      if (position >= 0 && position % SYM == 0) begin
        cap_sb[5*a+`HDFE_SB_SOS] = 1'b1;
        cap_sb[5*a+`HDFE_SB_SOT] = mark_ring[a][cyc%RING];
      end
      out_quiet[a]    = cyc >= quiet_from[a] && cyc < quiet_to[a];
      path_rst_n[a]   = hw_rst_n && !path_reset[a];
      tok_busy[a]     = tok[a];
      epoch[32*a+:32] = epoch_value[a];
      act_bank[a]     = bank_value[a];
    end
  end

  // ingress marking: start of slot on the first start of symbol at or after a strobe
  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      automatic int ahead = tap_position(a, cyc + PATH_LEAD);
      accept_sos[a] = hw_rst_n && !path_reset[a] && ahead >= 0 && ahead % SYM == 0;
      sot_mark[a]   = accept_sos[a] && (strobe_pending[a] || slot_strobe);
    end
  end

  always @(posedge clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      if (!hw_rst_n) strobe_pending[a] <= 1'b0;
      else if (accept_sos[a]) strobe_pending[a] <= 1'b0;
      else if (slot_strobe) strobe_pending[a] <= 1'b1;
      mark_ring[a][(cyc+PATH_LEAD)%RING] <= sot_mark[a];
    end
  end

  initial begin
    for (int a = 0; a < NUM_ANT; a++) begin
      strobe_pending[a] = 1'b0;
      for (int i = 0; i < RING; i++) mark_ring[a][i] = 1'b0;
    end
  end

  // bus port
  logic         req_valid = 1'b0;
  logic         req_ready;
  logic         req_write = 1'b0;
  logic [ 13:0] req_addr = '0;
  logic [127:0] req_wdata = '0;
  logic [  3:0] req_wen = '0;
  logic         rsp_valid;
  logic [127:0] rsp_rdata;
  logic         rsp_err;

  // devices under test
  logic [  1:0] ant_sel;
  logic         settling;
  logic         armed;
  logic         sym_dl;
  logic         sym_other;
  logic         aligned;
  logic [NUM_ANT-1:0] label_lost;
  logic         ev_label_lost;
  logic         capture_start;
  logic         capture_end;
  logic         capture_done;
  logic         buffer_full;
  logic [  1:0] obs_ant_sel;
  logic         obs_settle;
  logic [ 31:0] obs_status;
  logic [ 31:0] cap_tag;
  logic [ 63:0] cap_time;
  logic [  3:0] cap_reason;
  logic [ 31:0] cap_done_count;
  logic [ 31:0] cap_discard_count;
  logic         ev_cap_done;
  logic         ev_cap_discard;

  hdfe_obs_sched #(
      .NUM_ANT(NUM_ANT)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .hw_rst_n     (hw_rst_n),
      .time_count   (time_count),
      .slot_strobe  (slot_strobe),
      .obs_ctrl     (obs_ctrl),
      .obs_single   (obs_single),
      .obs_settle   (obs_settle_time),
      .tdd_slots    (tdd_slots),
      .tdd_t0       (tdd_t0),
      .dl_pattern   (dl_pattern),
      .obs_ant_ctrl (obs_ant_ctrl),
      .cap_sb       (cap_sb),
      .cap_valid    (cap_valid),
      .accept_sos   (accept_sos),
      .out_quiet    (out_quiet),
      .path_rst_n   (path_rst_n),
      .capture_start(capture_start),
      .capture_end  (capture_end),
      .capture_done (capture_done),
      .buffer_full  (buffer_full),
      .ant_sel      (ant_sel),
      .settling     (settling),
      .armed        (armed),
      .sym_dl       (sym_dl),
      .sym_other    (sym_other),
      .aligned      (aligned),
      .label_lost   (label_lost),
      .ev_label_lost(ev_label_lost)
  );

  hdfe_obs_capture #(
      .NUM_ANT(NUM_ANT)
  ) u_capture (
      .clk              (clk),
      .rst_n            (rst_n),
      .hw_rst_n         (hw_rst_n),
      .time_count       (time_count),
      .obs_ctrl         (obs_ctrl),
      .obs_ant_ctrl     (obs_ant_ctrl),
      .cap_x            (cap_x),
      .cap_u            (cap_u),
      .cap_valid        (cap_valid),
      .out_quiet        (out_quiet),
      .path_rst_n       (path_rst_n),
      .tok_busy         (tok_busy),
      .epoch            (epoch),
      .act_bank         (act_bank),
      .s_axis_obs_tdata (obs_tdata),
      .s_axis_obs_tvalid(obs_tvalid),
      .s_axis_obs_tready(obs_tready),
      .ant_sel          (ant_sel),
      .settling         (settling),
      .armed            (armed),
      .sym_dl           (sym_dl),
      .sym_other        (sym_other),
      .aligned          (aligned),
      .label_lost       (label_lost),
      .capture_start    (capture_start),
      .capture_end      (capture_end),
      .capture_done     (capture_done),
      .buffer_full      (buffer_full),
      .obs_ant_sel      (obs_ant_sel),
      .obs_settle       (obs_settle),
      .obs_status       (obs_status),
      .cap_tag          (cap_tag),
      .cap_time         (cap_time),
      .cap_reason       (cap_reason),
      .cap_done_count   (cap_done_count),
      .cap_discard_count(cap_discard_count),
      .ev_cap_done      (ev_cap_done),
      .ev_cap_discard   (ev_cap_discard),
      .s_cap_req_valid  (req_valid),
      .s_cap_req_ready  (req_ready),
      .s_cap_req_write  (req_write),
      .s_cap_req_addr   (req_addr),
      .s_cap_req_wdata  (req_wdata),
      .s_cap_req_wen    (req_wen),
      .s_cap_rsp_valid  (rsp_valid),
      .s_cap_rsp_rdata  (rsp_rdata),
      .s_cap_rsp_err    (rsp_err),
      .capture_ant      (),
      .capture_epoch    (),
      .capture_bank     (),
      .processing       (1'b0),
      .cap_rd_en        (1'b0),
      .cap_rd_addr      ('0),
      .cap_rd_data      ()
  );

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, text);
  endtask

  // downlink reference: every start of slot takes the slot counter at its
  // acceptance and carries it to the tap
  logic model_aligned;
  int model_slot;
  logic next_aligned;
  int next_slot;
  int label_queue[NUM_ANT][$];
  int tap_label[NUM_ANT];
  int model_index[NUM_ANT];
  logic model_known[NUM_ANT];
  logic model_dl[NUM_ANT];
  logic model_other[NUM_ANT];
  localparam int NO_LABEL = -1;

  function automatic int slot_count();
    int n = int'(tdd_slots);
    if (n == 0) n = 1;
    if (n > 40) n = 40;
    return n;
  endfunction

  always_comb begin
    next_aligned = model_aligned;
    next_slot    = model_slot;
    if (slot_strobe) begin
      if (model_aligned) next_slot = (model_slot + 1 >= slot_count()) ? 0 : model_slot + 1;
      else if (time_count >= tdd_t0) begin
        next_aligned = 1'b1;
        next_slot    = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      model_aligned <= 1'b0;
      model_slot    <= 0;
    end else begin
      model_aligned <= next_aligned;
      model_slot    <= next_slot;
    end
  end

  // classification of the symbol start at each tap in this cycle
  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      automatic logic start = cap_valid[a] && cap_sb[5*a+`HDFE_SB_SOS];
      automatic logic slot_start = cap_sb[5*a+`HDFE_SB_SOT];
      automatic int   label = tap_label[a];
      automatic int   index = model_index[a];
      automatic logic known = model_known[a] || slot_start;
      automatic logic down;
      if (slot_start) begin
        label = (label_queue[a].size() > 0) ? label_queue[a][0] : NO_LABEL;
        index = 0;
      end else if (index < SYMBOLS) begin
        index = index + 1;
      end
      down = known && index < SYMBOLS && label != NO_LABEL && dl_pattern[label*SYMBOLS+index];
      model_dl[a] = start && down;
      model_other[a] = start && !down;
    end
  end

  always @(posedge clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      if (!hw_rst_n || path_reset[a]) begin
        label_queue[a].delete();
        tap_label[a]   <= NO_LABEL;
        model_index[a] <= SYMBOLS;
        model_known[a] <= 1'b0;
      end else begin
        if (cap_valid[a] && cap_sb[5*a+`HDFE_SB_SOS]) begin
          if (cap_sb[5*a+`HDFE_SB_SOT]) begin
            tap_label[a]   <= (label_queue[a].size() > 0) ? label_queue[a][0] : NO_LABEL;
            model_index[a] <= 0;
            model_known[a] <= 1'b1;
            if (label_queue[a].size() > 0) void'(label_queue[a].pop_front());
          end else if (model_index[a] < SYMBOLS) begin
            model_index[a] <= model_index[a] + 1;
          end
        end
        if (sot_mark[a]) label_queue[a].push_back(next_aligned ? next_slot : NO_LABEL);
      end
    end
  end

  // expected start, the first downlink symbol start once armed
  logic check_start = 1'b0;
  logic check_uplink = 1'b0;
  int uplink_discard = -1;
  logic waiting = 1'b0;
  int earliest = 0;
  int expected_start = -1;
  int last_start = -1;
  logic last_settle = 1'b0;
  logic last_keep = 1'b0;
  int settle_left = 0;
  logic [1:0] last_sel = 2'd0;
  int starts = 0;
  int dones = 0;
  int discards = 0;
  int last_done_cycle = -1;
  int last_discard_cycle = -1;
  int done_ants[$];
  int run_delay = 0;
  // strobe leads that put the strobe on, after and before the acceptance of
  // the first symbol of antenna 0
  int edge_leads[3] = '{-3, -4, -2};

  // obs_single high in cycle t is a request taken in cycle t
  logic single_pending = 1'b0;
  logic single_last = 1'b0;
  logic single_now;
  logic full = 1'b0;
  logic full_now;
  logic wanted;
  logic last_wanted = 1'b0;

  // idle count of every capture tap
  int tap_idle[NUM_ANT];

  always @(posedge clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      if (!rst_n || !path_rst_n[a] || cap_valid[a]) tap_idle[a] <= 0;
      else if (tap_idle[a] < `HDFE_OBS_TAP_IDLE) tap_idle[a] <= tap_idle[a] + 1;
    end
  end

  function automatic logic antenna_enabled(int a);
    return obs_ant_ctrl[32*a+`HDFE_OBS_EN_BIT] && !out_quiet[a] && path_rst_n[a] &&
        tap_idle[a] < `HDFE_OBS_TAP_IDLE;
  endfunction

  // A finished capture clears the requests taken before its last cycle, the
  // cycle before ev_cap_done, so in the cycle of ev_cap_done only a request
  // taken in that last cycle is still pending. The buffer is full from the
  // cycle of ev_cap_done on.
  assign single_now = ev_cap_done ? single_last : single_pending;
  assign full_now = full || ev_cap_done;
  assign wanted = (obs_ctrl[`HDFE_OBS_CONT_BIT] || single_now) &&
      !(obs_ctrl[`HDFE_OBS_HOLD_BIT] && full_now);

  always @(posedge clk) begin
    if (!hw_rst_n) full <= 1'b0;
    else if (ev_cap_done) full <= 1'b1;
    else if (capture_start || bus_wrote) full <= 1'b0;
    if (!rst_n) begin
      single_pending <= 1'b0;
      single_last    <= 1'b0;
    end else begin
      single_pending <= obs_single || single_now;
      single_last    <= obs_single;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting     <= 1'b1;
      earliest    <= cyc + 1;
      last_settle <= 1'b0;
      last_keep   <= 1'b0;
      settle_left <= 0;
      last_sel    <= 2'd0;
      last_wanted <= 1'b0;
    end else begin
      automatic int   from = earliest;
      automatic logic expect_now;
      last_settle <= obs_settle;
      last_keep   <= wanted && antenna_enabled(obs_ant_sel);
      last_sel    <= obs_ant_sel;
      last_wanted <= wanted;

      // settle length after every change of select
      if (obs_ant_sel != last_sel && obs_settle_time != 0 && !obs_settle)
        fail("select changed without settle");
      if (obs_settle && !last_settle) begin
        settle_left <= int'(obs_settle_time) - 1;
      end else if (settle_left > 0) begin
        // an antenna that is given up ends its settle early
        if (!obs_settle && last_keep)
          fail($sformatf("settle ended early, %0d cycles left", settle_left));
        settle_left <= obs_settle ? settle_left - 1 : 0;
      end else if (obs_settle) begin
        fail("settle longer than OBS_SETTLE");
      end

      if (last_settle && !obs_settle) from = cyc;
      if (wanted && !last_wanted) from = cyc + 1;
      expect_now = check_start && waiting && wanted && cyc >= from && !obs_settle &&
          model_dl[obs_ant_sel] && !tok[obs_ant_sel] && antenna_enabled(obs_ant_sel);
      if (expect_now) expected_start = cyc;
      if (capture_start) begin
        starts++;
        last_start <= cyc;
        run_delay  <= int'(obs_ant_ctrl[32*obs_ant_sel+`HDFE_OBS_DELAY_LSB+:`HDFE_OBS_DELAY_W]);
        if (check_start && !expect_now) fail("capture started where the reference expects none");
      end else if (expect_now) begin
        fail($sformatf(
             "no capture start on antenna %0d where the reference expects one", obs_ant_sel));
      end
      if (capture_start || expect_now) waiting <= 1'b0;

      // a symbol start that is not downlink inside x and u
      if (capture_start) uplink_discard <= -1;
      else if (!waiting && uplink_discard < 0 && cyc <= last_start + BEATS - 1 &&
               model_other[obs_ant_sel])
        uplink_discard <= cyc + 2;
      if (check_uplink && ev_cap_discard && cyc != uplink_discard)
        fail($sformatf("discard at %0d, reference expects %0d", cyc, uplink_discard));
      if (check_uplink && ev_cap_done && uplink_discard >= 0)
        fail($sformatf("capture finished, reference expects a discard at %0d", uplink_discard));

      if (ev_cap_done || ev_cap_discard) begin
        waiting  <= 1'b1;
        earliest <= cyc + 1;
      end else if (last_settle && !obs_settle) begin
        earliest <= cyc;
      end else if (wanted && !last_wanted) begin
        earliest <= cyc + 1;
      end
      if (ev_cap_done) begin
        dones++;
        if (cyc != last_start + run_delay + BEATS + 1)
          fail($sformatf("capture done %0d cycles after its start", cyc - last_start));
        last_done_cycle <= cyc;
        done_ants.push_back(int'(cap_tag[1:0]));
      end
      if (ev_cap_discard) begin
        discards++;
        last_discard_cycle <= cyc;
      end
    end
  end

  // bus tasks
  logic bus_wrote = 1'b0;

  task automatic bus_access(input logic write, input int index, input logic [127:0] data,
                            input logic [3:0] wen, output logic [127:0] rdata, output logic err);
    int accepted;
    @(negedge clk);
    req_valid = 1'b1;
    req_write = write;
    req_addr  = 14'(index);
    req_wdata = data;
    req_wen   = wen;
    while (!req_ready) @(negedge clk);
    accepted = cyc;
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) @(negedge clk);
    if (cyc - accepted != 3) fail($sformatf("response after %0d cycles", cyc - accepted));
    rdata = rsp_rdata;
    err   = rsp_err;
    if (write && !err) begin
      bus_wrote = 1'b1;
      @(negedge clk);
      bus_wrote = 1'b0;
    end
  endtask

  // back-to-back requests, responses collected in order
  task automatic bus_burst(input logic write, input int first, input int count,
                           input logic [127:0] data[], output logic [127:0] rdata[],
                           output int errs);
    rdata = new[count];
    errs  = 0;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          @(negedge clk);
          req_valid = 1'b1;
          req_write = write;
          req_addr  = 14'(first + n);
          req_wdata = write ? data[n] : '0;
          req_wen   = 4'hf;
          while (!req_ready) @(negedge clk);
        end
        @(negedge clk);
        req_valid = 1'b0;
      end
      begin
        for (int n = 0; n < count; n++) begin
          @(negedge clk);
          while (!rsp_valid) @(negedge clk);
          rdata[n] = rsp_rdata;
          if (rsp_err) errs++;
        end
      end
    join
  endtask

  function automatic logic [31:0] expected_sample(int signal, int ant, int start, int delay, int k);
    int t;
    logic [7:0] marker;
    t = (signal == 2) ? start + delay + k / 2 : start + k / 2;
    case (signal)
      0: marker = 8'(((k % 2) ? 8'h20 : 8'h10) + ant);
      1: marker = 8'(((k % 2) ? 8'h40 : 8'h30) + ant);
      default: marker = (k % 2) ? 8'h60 : 8'h50;
    endcase
    return {marker, 24'(t)};
  endfunction

  task automatic check_buffer(int ant, int start, int delay, int reads);
    logic [127:0] data;
    logic err;
    for (int signal = 0; signal < 3; signal++) begin
      for (int n = 0; n < reads; n++) begin
        int word;
        if (n == 0) word = 0;
        else if (n == 1) word = 4095;
        else word = int'($urandom_range(4095));
        bus_access(1'b0, 4096 * signal + word, '0, 4'h0, data, err);
        if (err) fail($sformatf("read of signal %0d word %0d refused", signal, word));
        for (int i = 0; i < 4; i++) begin
          logic [31:0] want = expected_sample(signal, ant, start, delay, 4 * word + i);
          if (data[32*i+:32] !== want)
            fail($sformatf(
                 "signal %0d sample %0d is %08x, expected %08x",
                 signal,
                 4 * word + i,
                 data[32*i+:32],
                 want
                 ));
        end
      end
    end
  endtask

  // helpers
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until(int target);
    while (cyc < target) @(negedge clk);
  endtask

  task automatic wait_event(output logic done, input int limit);
    int stop = cyc + limit;
    done = 1'b0;
    @(negedge clk);
    while (!ev_cap_done && !ev_cap_discard && cyc < stop) @(negedge clk);
    if (cyc >= stop) fail("no capture outcome within the limit");
    done = ev_cap_done;
  endtask

  task automatic wait_start(int limit);
    int stop = cyc + limit;
    while (!capture_start && cyc < stop) @(negedge clk);
    if (!capture_start) fail("no capture start within the limit");
  endtask

  task automatic stop_captures();
    logic done;
    obs_ctrl = 32'h0;
    wait_cycles(2);
    if (obs_status[0]) wait_event(done, 20000);
  endtask

  task automatic set_enable(int ant, logic enable, int delay);
    obs_ant_ctrl[32*ant+`HDFE_OBS_EN_BIT] = enable;
    obs_ant_ctrl[32*ant+`HDFE_OBS_DELAY_LSB+:`HDFE_OBS_DELAY_W] = 10'(delay);
  endtask

  // first cycle at or after t where the tap of ant starts a slot
  function automatic int next_slot_start(int ant, int t);
    int position = tap_position(ant, t);
    return t + ((SLOT - position % SLOT) % SLOT);
  endfunction

  task automatic hardware_reset();
    @(negedge clk);
    hw_rst_n     = 1'b0;
    engine_reset = 1'b0;
    obs_ctrl     = 32'd0;
    obs_ant_ctrl = '0;
    gap_at       = -1;
    check_start  = 1'b0;
    for (int a = 0; a < NUM_ANT; a++) begin
      tap_offset[a]  = 40 * a + 3;
      stall_at[a]    = -1;
      stop_from[a]   = 0;
      stop_to[a]     = 0;
      quiet_from[a]  = 0;
      quiet_to[a]    = 0;
      path_reset[a]  = 1'b0;
      tok[a]         = 1'b0;
      epoch_value[a] = 32'h0001_0000 * (a + 1) + 32'h10;
      bank_value[a]  = a[0];
    end
    wait_cycles(4);
    hw_rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // every slot downlink, aligned at the first strobe
  task automatic all_downlink();
    tdd_slots  = 6'd4;
    tdd_t0     = 64'd0;
    dl_pattern = '1;
  endtask

  // tests
  task automatic test_basic();
    logic done;
    int   start;
    $display("test basic");
    hardware_reset();
    all_downlink();
    obs_settle_time = 16'd40;
    set_enable(0, 1'b1, 7);
    check_start = 1'b1;
    obs_ctrl    = 32'h5;
    wait_event(done, 40000);
    start = expected_start;
    if (!done) fail("first capture discarded");
    if (cap_tag !== {epoch_value[0][15:0], 11'd0, bank_value[0], 2'd0, 2'd0})
      fail($sformatf("tag %08x", cap_tag));
    if (cap_time !== TIME_BASE + 64'(start)) fail($sformatf("time %0x", cap_time));
    if (obs_status[3:0] !== 4'b1110) fail($sformatf("status %0x while held", obs_status));
    if (cap_done_count !== 1) fail("done count");
    begin
      int prior = starts;
      wait_cycles(3000);
      if (starts != prior) fail("capture started while held");
    end
    check_buffer(0, start, 7, 24);
    obs_ctrl = 32'h1;
    wait_event(done, 40000);
    if (!done) fail("second capture discarded");
    if (cap_time !== TIME_BASE + 64'(expected_start)) fail("time of second capture");
    stop_captures();
  endtask

  task automatic test_round_robin();
    logic done;
    $display("test round robin");
    hardware_reset();
    all_downlink();
    obs_settle_time = 16'd25;
    for (int a = 0; a < NUM_ANT; a++) set_enable(a, 1'b1, 3 * a);
    check_start = 1'b1;
    obs_ctrl    = 32'h1;
    done_ants.delete();
    for (int n = 0; n < 2 * NUM_ANT; n++) begin
      wait_event(done, 40000);
      if (!done) fail("round robin capture discarded");
    end
    foreach (done_ants[i])
      if (done_ants[i] != i % NUM_ANT)
        fail($sformatf("capture %0d on antenna %0d", i, done_ants[i]));
    // a muted antenna is skipped
    if (NUM_ANT > 2) begin
      quiet_from[1] = 0;
      quiet_to[1]   = 32'h7fff_ffff;
      done_ants.delete();
      for (int n = 0; n < NUM_ANT; n++) begin
        wait_event(done, 40000);
      end
      foreach (done_ants[i]) if (done_ants[i] == 1) fail("muted antenna captured");
    end
    stop_captures();
  endtask

  task automatic discard_case(string name, int reason, int kind);
    logic done;
    int   hit;
    int   prior = int'(cap_discard_count);
    wait_start(40000);
    hit = cyc + 1500 + 13 * kind;
    wait_until(hit);
    case (kind)
      1: epoch_value[0] = epoch_value[0] + 1;
      2: begin
        quiet_from[0] = hit;
        quiet_to[0]   = hit + 3;
      end
      3: stall_at[0] = hit;
      4: gap_at = hit;
      6: path_reset[0] = 1'b1;
      7: engine_reset = 1'b1;
      default: ;
    endcase
    wait_event(done, 20000);
    if (done) fail($sformatf("%s did not discard", name));
    if (cyc != hit + ((kind == 7) ? 1 : 2))
      fail($sformatf("%s discard after %0d cycles", name, cyc - hit));
    if (cap_reason !== 4'(reason)) fail($sformatf("%s reason %0d", name, cap_reason));
    if (int'(cap_discard_count) != prior + 1) fail($sformatf("%s discard count", name));
    path_reset[0] = 1'b0;
    engine_reset  = 1'b0;
  endtask

  task automatic test_discards();
    logic done;
    $display("test discards");
    hardware_reset();
    all_downlink();
    obs_settle_time = 16'd10;
    set_enable(0, 1'b1, 300);
    obs_ctrl = 32'h1;
    discard_case("epoch", 1, 1);
    discard_case("mute", 2, 2);
    discard_case("stall", 3, 3);
    discard_case("gap", 4, 4);
    discard_case("path reset", 6, 6);
    discard_case("engine reset", 6, 7);
    // gap in the coarse delay before y starts is harmless
    wait_start(40000);
    gap_at = cyc + 100;
    wait_event(done, 20000);
    if (!done) fail("gap before y discarded the capture");
    // downlink ends inside the capture
    stop_captures();
    check_start = 1'b1;
    dl_pattern  = '0;
    for (int s = 0; s < 4; s++) dl_pattern[s*SYMBOLS+:SYMBOLS] = 14'h03ff;
    obs_ctrl = 32'h1;
    begin
      logic uplink_seen = 1'b0;
      for (int n = 0; n < 3 && !uplink_seen; n++) begin
        int start;
        int symbol;
        wait_start(40000);
        start  = cyc;
        symbol = (tap_position(0, start) / SYM) % SYMBOLS;
        wait_event(done, 40000);
        if (symbol + 7 >= 10) begin
          uplink_seen = 1'b1;
          if (done || cap_reason !== `HDFE_REASON_UPLINK || cyc != start + (10 - symbol) * SYM + 2)
            fail($sformatf("uplink discard at %0d, start %0d on symbol %0d", cyc, start, symbol));
        end else if (!done) fail("capture inside the downlink discarded");
      end
      if (!uplink_seen) fail("no capture reached an uplink symbol");
    end
    obs_ctrl = 32'h0;
    wait_cycles(20000);
  endtask

  task automatic test_token();
    logic done;
    int   first;
    $display("test token");
    hardware_reset();
    all_downlink();
    obs_settle_time = 16'd5;
    set_enable(0, 1'b1, 0);
    check_start = 1'b1;
    // token in flight over the first three symbol starts of the next slot
    first = next_slot_start(0, cyc + 100) + SYM;
    tok[0] = 1'b1;
    obs_ctrl = 32'h2;
    obs_single = 1'b1;
    @(negedge clk);
    obs_single = 1'b0;
    wait_until(first + SYM + 10);
    tok[0] = 1'b0;
    wait_event(done, 40000);
    if (!done || cap_time !== TIME_BASE + 64'(first + 2 * SYM))
      fail("start not delayed by the token");
    begin
      int prior = starts;
      wait_cycles(30000);
      if (starts != prior) fail("single shot captured twice");
    end
  endtask

  task automatic test_alignment();
    logic done;
    int   aligned_slot;
    $display("test alignment");
    hardware_reset();
    tdd_slots = 6'd3;
    dl_pattern = '0;
    dl_pattern[0+:SYMBOLS] = 14'h3fff;
    // align on the third strobe from now
    aligned_slot = next_slot_start(0, cyc + 100) + 2 * SLOT;
    tdd_t0 = TIME_BASE + 64'(aligned_slot - tap_offset[0] - strobe_lead - PATH_LEAD - 5);
    obs_settle_time = 16'd0;
    set_enable(0, 1'b1, 2);
    check_start = 1'b1;
    obs_ctrl = 32'h1;
    wait_event(done, 200000);
    if (!done) fail("aligned capture discarded");
    if (cap_time != TIME_BASE + 64'(aligned_slot)) fail("capture not on the first aligned slot");
    if (!obs_status[3]) fail("alignment status");
    obs_ctrl = 32'h0;
    wait_cycles(40000);
  endtask

  // a strobe on, just after and just before the acceptance of a slot start
  task automatic test_slot_edge();
    $display("test slot edge");
    foreach (edge_leads[i]) begin
      int prior_done = dones;
      int prior_discard = discards;
      hardware_reset();
      strobe_lead = edge_leads[i];
      $display("  strobe lead %0d from cycle %0d", strobe_lead, cyc);
      tdd_slots              = 6'd2;
      tdd_t0                 = 64'd0;
      dl_pattern             = '0;
      dl_pattern[0+:SYMBOLS] = 14'h3fff;
      obs_settle_time        = 16'd3;
      set_enable(0, 1'b1, 1);
      check_start  = 1'b1;
      check_uplink = 1'b1;
      obs_ctrl     = 32'h1;
      wait_cycles(6 * SLOT);
      stop_captures();
      check_uplink = 1'b0;
      if (dones == prior_done || discards == prior_discard)
        fail($sformatf("lead %0d saw no finish or no discard", strobe_lead));
    end
    strobe_lead = 16;
  endtask

  task automatic test_bus();
    logic [127:0] data;
    logic err;
    logic done;
    $display("test bus");
    hardware_reset();
    all_downlink();
    // engine in soft reset refuses everything
    engine_reset = 1'b1;
    bus_access(1'b0, 5, '0, 4'h0, data, err);
    if (!err) fail("read in engine reset accepted");
    bus_access(1'b1, 5, '1, 4'hf, data, err);
    if (!err) fail("write in engine reset accepted");
    engine_reset = 1'b0;
    wait_cycles(2);
    // read-modify-write of each half
    for (int signal = 0; signal < 3; signal++) begin
      int word = 2 * (37 + 300 * signal);
      bus_access(1'b1, 4096 * signal + word, {4{32'h1111_0000 + signal}}, 4'hf, data, err);
      bus_access(1'b1, 4096 * signal + word + 1, {4{32'h2222_0000 + signal}}, 4'hf, data, err);
      bus_access(1'b1, 4096 * signal + word, {
                 32'haaaa_aaaa, 32'hbbbb_bbbb, 32'hcccc_cccc, 32'hdddd_dddd}, 4'b0101, data, err);
      if (err) fail("write refused");
      bus_access(1'b0, 4096 * signal + word, '0, 4'h0, data, err);
      if (err || data !== {32'h1111_0000 + signal, 32'hbbbb_bbbb, 32'h1111_0000 + signal, 32'hdddd_dddd})
        fail($sformatf("half 0 of signal %0d reads %032x", signal, data));
      bus_access(1'b0, 4096 * signal + word + 1, '0, 4'h0, data, err);
      if (err || data !== {4{32'h2222_0000 + signal}})
        fail($sformatf("half 1 of signal %0d reads %032x", signal, data));
    end
    // a burst writes both halves of each word back to back
    begin
      logic [127:0] burst_data[];
      logic [127:0] burst_read[];
      int errs;
      burst_data = new[16];
      foreach (burst_data[n]) burst_data[n] = {$urandom, $urandom, $urandom, $urandom};
      bus_burst(1'b1, 4096 + 1000, 16, burst_data, burst_read, errs);
      if (errs != 0) fail("burst write refused");
      bus_burst(1'b0, 4096 + 1000, 16, burst_data, burst_read, errs);
      if (errs != 0) fail("burst read refused");
      foreach (burst_data[n])
      if (burst_read[n] !== burst_data[n])
        fail($sformatf("burst word %0d reads %032x", n, burst_read[n]));
    end
    bus_access(1'b0, 12288, '0, 4'h0, data, err);
    if (!err) fail("index 12288 accepted");
    bus_access(1'b1, 16383, '0, 4'hf, data, err);
    if (!err) fail("index 16383 accepted");
    // refused while a capture runs, and a write clears the finished flag
    set_enable(0, 1'b1, 0);
    obs_ctrl   = 32'h4;
    obs_single = 1'b1;
    @(negedge clk);
    obs_single = 1'b0;
    wait_start(40000);
    wait_cycles(5);
    bus_access(1'b0, 100, '0, 4'h0, data, err);
    if (!err) fail("read during capture accepted");
    bus_access(1'b1, 100, '0, 4'hf, data, err);
    if (!err) fail("write during capture accepted");
    wait_event(done, 20000);
    if (!done || !obs_status[1] || !obs_status[2]) fail("capture not held");
    check_buffer(0, int'(cap_time - TIME_BASE), 0, 8);
    bus_access(1'b1, 100, '0, 4'hf, data, err);
    if (err) fail("write after capture refused");
    wait_cycles(2);
    if (obs_status[1]) fail("bus write left the finished flag set");
    // a write in progress holds off the start to the next symbol
    obs_ctrl = 32'h0;
    begin
      int sos = next_slot_start(0, cyc + 200) + 3 * SYM;
      int prior = starts;
      wait_until(sos - 20);
      obs_single = 1'b1;
      @(negedge clk);
      obs_single = 1'b0;
      wait_until(sos - 2);
      bus_access(1'b1, 8, '0, 4'hf, data, err);
      if (err) fail("write before the start refused");
      wait_until(sos + SYM + 1);
      if (starts != prior + 1 || last_start != sos + SYM)
        fail($sformatf("start at %0d with a write pending at %0d", last_start, sos));
      wait_event(done, 20000);
    end
  endtask

  // a single-shot request two cycles before, one cycle before, in and one
  // cycle after the last cycle of a capture
  task automatic test_single_edge();
    int offsets[4] = '{-2, -1, 0, 1};
    int delay = 5;
    logic done;
    $display("test single edge");
    foreach (offsets[i]) begin
      int start;
      int last;
      int prior;
      logic again;
      hardware_reset();
      all_downlink();
      obs_settle_time = 16'd8;
      set_enable(0, 1'b1, delay);
      check_start = 1'b1;
      obs_ctrl = 32'h0;
      obs_single = 1'b1;
      @(negedge clk);
      obs_single = 1'b0;
      wait_start(40000);
      start = cyc;
      last  = start + delay + BEATS;
      $display("  request at last cycle %0d, capture from %0d to %0d", offsets[i], start, last);

      for (int t = last - 3; t <= last + 2; t++) begin
        wait_until(t);
        obs_single = (t == last + offsets[i]);
        if (t == last && (obs_status[1:0] !== 2'b01 || ev_cap_done))
          fail($sformatf("status %0b in the last cycle of the capture", obs_status[1:0]));
        if (t == last + 1 && (obs_status[1:0] !== 2'b10 || !ev_cap_done))
          fail($sformatf("status %0b, done %0b after the last cycle", obs_status[1:0], ev_cap_done));
      end
      wait_until(last + 3);
      obs_single = 1'b0;

      // a request taken in the last cycle or later asks for another capture
      again = offsets[i] >= 0;
      prior = starts;
      wait_until(last + 3 * SYM);
      if (again && starts != prior + 1)
        fail($sformatf("request at last cycle %0d: %0d more captures, expected 1", offsets[i],
                       starts - prior));
      if (!again && (starts != prior || armed || settling))
        fail($sformatf("request at last cycle %0d: %0d more captures, armed %0b, expected none",
                       offsets[i], starts - prior, armed));
      if (again) begin
        wait_event(done, 20000);
        if (!done) fail("second capture discarded");
        prior = starts;
        wait_cycles(3 * SYM);
        if (starts != prior || armed || settling)
          fail($sformatf("request at last cycle %0d: a third capture", offsets[i]));
      end
      check_start = 1'b0;
    end
  endtask

  // capture tap idle counts
  localparam int TAP_IDLE = `HDFE_OBS_TAP_IDLE;
  localparam int FOREVER = 32'h7fff_ffff;

  task automatic expect_state(int at, logic want_settle, logic want_armed, int ant, string what);
    wait_until(at);
    if (settling !== want_settle || armed !== want_armed || int'(ant_sel) != ant)
      fail($sformatf(
           "%s: settling %0b armed %0b antenna %0d, expected %0b %0b %0d",
           what,
           settling,
           armed,
           ant_sel,
           want_settle,
           want_armed,
           ant
           ));
  endtask

  // the tap of ant is idle from cycle zero on, so its count is 0 in that
  // cycle and reaches the limit TAP_IDLE cycles later
  task automatic expect_give_up(int ant, int zero, int first, logic from_settle, string what);
    for (int t = first; t < zero + TAP_IDLE; t++)
      expect_state(t, from_settle, !from_settle, ant, $sformatf("%s, count %0d", what, t - zero));
    expect_state(zero + TAP_IDLE, from_settle, 1'b0, ant, {what, ", limit"});
    expect_state(zero + TAP_IDLE + 1, 1'b0, 1'b0, ant, $sformatf("%s, given up", what));
  endtask

  task automatic wait_state(logic want_settle, logic want_armed, int ant, int limit);
    int stop = cyc + limit;
    while (cyc < stop && !(settling === want_settle && armed === want_armed && int'(ant_sel) == ant))
      @(negedge clk);
    if (cyc >= stop) fail($sformatf("antenna %0d not reached within the limit", ant));
  endtask

  // gaps of 1,023 and 1,024 idle cycles while armed
  task automatic test_tap_gap();
    logic done;
    int   gap;
    $display("test tap gap");
    hardware_reset();
    all_downlink();
    obs_settle_time = 16'd20;
    set_enable(0, 1'b1, 0);
    tok[0]   = 1'b1;
    obs_ctrl = 32'h1;
    wait_state(1'b0, 1'b1, 0, 200);
    // the gaps leave out a symbol start that is not a slot start
    gap = next_slot_start(0, cyc + 10) + 10;
    stop_from[0] = gap;
    stop_to[0] = gap + TAP_IDLE - 1;
    for (int t = gap; t < gap + TAP_IDLE + 100; t++) expect_state(t, 1'b0, 1'b1, 0, "gap of 1,023");
    // the beat that ends the gap comes in the cycle the count reaches the limit
    gap = next_slot_start(0, cyc + 10) + 10;
    stop_from[0] = gap;
    stop_to[0] = gap + TAP_IDLE;
    expect_give_up(0, gap, gap, 1'b0, "gap of 1,024");
    expect_state(gap + TAP_IDLE + 2, 1'b0, 1'b1, 0, "armed again after the beat");
    tok[0] = 1'b0;
    wait_event(done, 40000);
    if (!done || cap_tag[1:0] !== 2'd0) fail("no capture after the gap");
    stop_captures();
  endtask

  // a stopped antenna is given up, armed or settling, and skipped
  task automatic test_tap_stop();
    logic done;
    int   stop;
    $display("test tap stop");
    hardware_reset();
    all_downlink();
    obs_settle_time = 16'd20;
    for (int a = 0; a < NUM_ANT; a++) set_enable(a, 1'b1, 2 * a);
    tok[0]   = 1'b1;
    obs_ctrl = 32'h1;
    wait_state(1'b0, 1'b1, 0, 200);
    stop = cyc + 10;
    stop_from[0] = stop;
    stop_to[0] = FOREVER;
    expect_give_up(0, stop, stop, 1'b0, "stopped while armed");
    expect_state(stop + TAP_IDLE + 2, 1'b1, 1'b0, 1, "next antenna");
    done_ants.delete();
    for (int n = 0; n < 2 * (NUM_ANT - 1); n++) begin
      wait_event(done, 40000);
      if (!done) fail("capture after the stopped antenna discarded");
      if (obs_ant_sel == 2'd0) fail("stopped antenna selected");
    end
    foreach (done_ants[i])
      if (done_ants[i] != 1 + i % (NUM_ANT - 1))
        fail($sformatf("capture %0d on antenna %0d", i, done_ants[i]));
    stop_captures();
    if (obs_ant_sel == 2'd0) fail("stopped antenna selected");
    // the last capture leaves the round robin before antenna 0
    tok[0]          = 1'b0;
    stop_to[0]      = cyc;
    obs_settle_time = 16'd3000;
    wait_cycles(5);
    obs_ctrl = 32'h1;
    wait_state(1'b1, 1'b0, 0, 10);
    stop = cyc + 10;
    stop_from[0] = stop;
    stop_to[0] = FOREVER;
    expect_give_up(0, stop, stop, 1'b1, "stopped while settling");
    expect_state(stop + TAP_IDLE + 2, 1'b1, 1'b0, 1, "next antenna");
    stop_captures();
  endtask

  // path and engine resets clear the count, the next beat ends the idle
  task automatic test_tap_resume();
    logic done;
    int   resume_at;
    $display("test tap resume");
    hardware_reset();
    all_downlink();
    obs_settle_time = 16'd20;
    set_enable(0, 1'b1, 0);
    stop_from[0] = 0;
    stop_to[0]   = FOREVER;
    wait_cycles(TAP_IDLE + 10);
    obs_ctrl = 32'h1;
    for (int n = 0; n < 3000; n++) expect_state(cyc + 1, 1'b0, 1'b0, 0, "stopped antenna in idle");
    // path reset
    path_reset[0] = 1'b1;
    wait_cycles(8);
    path_reset[0] = 1'b0;
    resume_at = cyc;
    expect_state(resume_at + 1, 1'b1, 1'b0, 0, "pick after the path reset");
    expect_give_up(0, resume_at, resume_at + 21, 1'b0, "after the path reset");
    for (int n = 0; n < 2000; n++)
      expect_state(cyc + 1, 1'b0, 1'b0, 0, "idle after the path reset");
    // engine reset
    engine_reset = 1'b1;
    wait_cycles(4);
    engine_reset = 1'b0;
    resume_at = cyc;
    expect_state(resume_at + 1, 1'b1, 1'b0, 0, "pick after the engine reset");
    expect_give_up(0, resume_at, resume_at + 21, 1'b0, "after the engine reset");
    for (int n = 0; n < 2000; n++)
      expect_state(cyc + 1, 1'b0, 1'b0, 0, "idle after the engine reset");
    // the antenna is settled, so the pick after the next beat arms it at once
    resume_at  = cyc + 10;
    stop_to[0] = resume_at;
    expect_state(resume_at, 1'b0, 1'b0, 0, "cycle of the beat");
    expect_state(resume_at + 1, 1'b0, 1'b0, 0, "pick after the beat");
    expect_state(resume_at + 2, 1'b0, 1'b1, 0, "armed after the beat");
    wait_event(done, 40000);
    if (!done || cap_tag[1:0] !== 2'd0) fail("no capture after the taps resumed");
    stop_captures();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int a = 0; a < NUM_ANT; a++) begin
      stall_at[a] = -1;
      stop_from[a] = 0;
      stop_to[a] = 0;
      path_reset[a] = 1'b0;
      tok[a] = 1'b0;
      quiet_from[a] = 0;
      quiet_to[a] = 0;
      tap_offset[a] = 0;
      epoch_value[a] = 0;
      bank_value[a] = 0;
    end
    if ($test$plusargs("TAP_IDLE")) begin
      test_tap_gap();
      test_tap_stop();
      test_tap_resume();
    end else if ($test$plusargs("SINGLE_EDGE")) begin
      test_single_edge();
    end else begin
      test_basic();
      test_round_robin();
      test_discards();
      test_token();
      test_alignment();
      test_slot_edge();
      test_bus();
    end
    $display("captures started %0d, finished %0d, discarded %0d", starts, dones, discards);
    if (errors == 0) $display("TB_OBS PASS");
    else $display("TB_OBS FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    wait (cyc == WATCHDOG);
    $display("TB_OBS FAIL watchdog at cycle %0d", cyc);
    $finish;
  end

endmodule
