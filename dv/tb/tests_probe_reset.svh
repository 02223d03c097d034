// each reset alone against the ports behind it: traffic in flight, transfers
// offered while it holds and accesses in the first cycle after it

localparam logic [31:0] PROBE_ENGINE = 32'h1 << `HDFE_SOFT_ENGINE_BIT;
localparam int PROBE_HW_CYCLES = 24;
localparam int PROBE_TIMEOUT = 4000;

typedef struct {
  longint cycle;
  logic rst;
  logic [NUM_ANT-1:0] tx_valid;
  logic [NUM_ANT-1:0] tx_ready;
  logic [NUM_ANT-1:0] dac_valid;
  logic [NUM_ANT-1:0] dac_ready;
  logic obs_valid;
  logic obs_ready;
  logic pready;
  logic ar;
  logic aw;
  logic w;
  logic r;
  logic b;
} probe_cycle_t;

typedef struct {
  longint cycle;
  logic [AXI_ID_W-1:0] id;
  logic [23:0] addr;
  logic [1:0] resp;
  logic [127:0] data;
  logic last;
} probe_beat_t;

bit probe_watch = 1'b0;
probe_cycle_t probe_cycles[$];
probe_beat_t probe_ar[$];
probe_beat_t probe_aw[$];
probe_beat_t probe_r[$];
probe_beat_t probe_b[$];

// values of the cycle that has just ended, read at its closing edge
initial begin
  probe_cycle_t now;
  probe_beat_t beat;
  forever begin
    @(posedge clk);
    if (probe_watch) begin
      now.cycle = cycle;
      now.rst = rst_n;
      now.tx_valid = tx_tvalid;
      now.tx_ready = tx_tready;
      now.dac_valid = dac_tvalid;
      now.dac_ready = dac_tready;
      now.obs_valid = obs_tvalid;
      now.obs_ready = obs_tready;
      now.pready = apb_pready;
      now.ar = axi_arvalid & axi_arready;
      now.aw = axi_awvalid & axi_awready;
      now.w = axi_wvalid & axi_wready;
      now.r = axi_rvalid & axi_rready;
      now.b = axi_bvalid & axi_bready;
      probe_cycles.push_back(now);
      beat = '{cycle: cycle, id: '0, addr: '0, resp: '0, data: '0, last: 1'b0};
      if (now.ar === 1'b1) begin
        beat.id = axi_arid;
        beat.addr = axi_araddr;
        probe_ar.push_back(beat);
      end
      if (now.aw === 1'b1) begin
        beat.id = axi_awid;
        beat.addr = axi_awaddr;
        probe_aw.push_back(beat);
      end
      if (now.r === 1'b1) begin
        beat.id = axi_rid;
        beat.resp = axi_rresp;
        beat.data = axi_rdata;
        beat.last = axi_rlast;
        probe_r.push_back(beat);
      end
      if (now.b === 1'b1) begin
        beat.id = axi_bid;
        beat.resp = axi_bresp;
        probe_b.push_back(beat);
      end
    end
  end
end

function automatic void probe_start();
  probe_cycles = {};
  probe_ar = {};
  probe_aw = {};
  probe_r = {};
  probe_b = {};
  probe_watch = 1'b1;
endfunction

// one line a check: name, cycles or items that broke it, those checked, first break
function automatic void probe_verdict(input string check, input int bad, input int seen,
                                      input string first);
  log_event("probe", $sformatf("%s %0d %0d %s", check, bad, seen, first == "" ? "-" : first));
endfunction

function automatic void probe_count(inout int bad, inout int seen, inout string first,
                                    input bit ok, input string text);
  seen++;
  if (!ok) begin
    bad++;
    if (first == "") first = text;
  end
endfunction

// first access cycle of the APB write that has just completed
function automatic longint reset_probe_write_cycle();
  return u_apb.done_cycle - 1;
endfunction

function automatic logic [127:0] probe_random_beat();
  return {$urandom, $urandom, $urandom, $urandom};
endfunction

// AXI manager of the hardware reset test
// u_axi cannot follow a burst that the reset ends, so the test drives the
// window through forces and tells u_axi that bursts are outstanding, which
// keeps its check of unasked responses quiet
logic probe_arvalid = 1'b0;
logic [23:0] probe_araddr = '0;
logic [7:0] probe_arlen = '0;
logic [AXI_ID_W-1:0] probe_arid = '0;
logic probe_awvalid = 1'b0;
logic [23:0] probe_awaddr = '0;
logic [7:0] probe_awlen = '0;
logic [AXI_ID_W-1:0] probe_awid = '0;
logic probe_wvalid = 1'b0;
logic [127:0] probe_wdata = '0;
logic probe_wlast = 1'b0;
logic [127:0] probe_wqueue[$];
bit probe_wserve = 1'b0;

task automatic probe_axi_take();
  force axi_arvalid = probe_arvalid;
  force axi_araddr = probe_araddr;
  force axi_arlen = probe_arlen;
  force axi_arid = probe_arid;
  force axi_arsize = `HDFE_AXI_SIZE_FULL;
  force axi_arburst = `HDFE_AXI_BURST_INCR;
  force axi_rready = 1'b1;
  force axi_awvalid = probe_awvalid;
  force axi_awaddr = probe_awaddr;
  force axi_awlen = probe_awlen;
  force axi_awid = probe_awid;
  force axi_awsize = `HDFE_AXI_SIZE_FULL;
  force axi_awburst = `HDFE_AXI_BURST_INCR;
  force axi_wvalid = probe_wvalid;
  force axi_wdata = probe_wdata;
  force axi_wstrb = 16'hffff;
  force axi_wlast = probe_wlast;
  force axi_bready = 1'b1;
  u_axi.reads_started = u_axi.reads_done + 1;
  u_axi.writes_started = u_axi.writes_done + 1;
endtask

task automatic probe_axi_give();
  release axi_arvalid;
  release axi_araddr;
  release axi_arlen;
  release axi_arid;
  release axi_arsize;
  release axi_arburst;
  release axi_rready;
  release axi_awvalid;
  release axi_awaddr;
  release axi_awlen;
  release axi_awid;
  release axi_awsize;
  release axi_awburst;
  release axi_wvalid;
  release axi_wdata;
  release axi_wstrb;
  release axi_wlast;
  release axi_bready;
  u_axi.reads_started = u_axi.reads_done;
  u_axi.writes_started = u_axi.writes_done;
endtask

// presents the head of probe_wqueue until the window takes it
task automatic probe_w_server();
  while (probe_wserve) begin
    @(posedge clk);
    if (axi_wvalid === 1'b1 && axi_wready === 1'b1 && probe_wqueue.size() > 0)
      void'(probe_wqueue.pop_front());
    probe_wvalid <= probe_wqueue.size() > 0;
    if (probe_wqueue.size() > 0) probe_wdata <= probe_wqueue[0];
    probe_wlast <= probe_wqueue.size() == 1;
  end
  probe_wvalid <= 1'b0;
endtask

task automatic probe_ar_until_taken();
  int waited;
  waited = 0;
  do @(posedge clk);
  while (!(axi_arvalid === 1'b1 && axi_arready === 1'b1) && ++waited < PROBE_TIMEOUT);
  probe_arvalid <= 1'b0;
endtask

task automatic probe_aw_until_taken();
  int waited;
  waited = 0;
  do @(posedge clk);
  while (!(axi_awvalid === 1'b1 && axi_awready === 1'b1) && ++waited < PROBE_TIMEOUT);
  probe_awvalid <= 1'b0;
endtask

// hardware reset

task automatic probe_test_reset_hw();
  logic [127:0] known[$];
  logic [127:0] fresh[$];
  logic [127:0] seen[$];
  logic [23:0] known_addr;
  logic [23:0] fresh_addr;
  longint first_reset;
  longint first_after;
  longint limit;
  int bad;
  int count;
  string first;
  int r_before;
  int b_before;
  known_addr = `HDFE_WIN_CAP_U + 24'h0400;
  fresh_addr = `HDFE_WIN_CAP_Y + 24'h2000;
  ctrl_settle();
  known = {};
  repeat (16) known.push_back(probe_random_beat());
  u_axi.write_full(known_addr, known, RESP_OKAY);
  fresh = {};
  repeat (4) fresh.push_back(probe_random_beat());

  // a LUT read and a capture buffer write in progress when the reset comes
  @(posedge clk);
  #1;
  probe_axi_take();
  probe_start();
  probe_wqueue = {};
  repeat (64) probe_wqueue.push_back(probe_random_beat());
  probe_wserve = 1'b1;
  fork
    probe_w_server();
  join_none
  wait_cycles(20);
  probe_araddr <= ctrl_lut_addr(0, 1, 0);
  probe_arlen <= 8'(16 * NUM_LUT - 1);
  probe_arid <= 4'h1;
  probe_arvalid <= 1'b1;
  probe_awaddr <= `HDFE_WIN_CAP_Y;
  probe_awlen <= 8'd63;
  probe_awid <= 4'h2;
  probe_awvalid <= 1'b1;
  fork
    probe_ar_until_taken();
    probe_aw_until_taken();
  join
  wait_cycles(60);

  // an APB read with its setup phase in the cycle before the reset, held
  #1;
  force apb_psel = 1'b1;
  force apb_penable = 1'b0;
  force apb_pwrite = 1'b0;
  force apb_paddr = `HDFE_REG_ID;
  @(posedge clk);
  first_reset = cycle + 1;
  r_before = probe_r.size();
  b_before = probe_b.size();

  // every port is offered a transfer in every cycle of the reset
  probe_araddr <= known_addr;
  probe_arlen <= 8'd15;
  probe_arid <= 4'h3;
  probe_arvalid <= 1'b1;
  probe_awaddr <= fresh_addr;
  probe_awlen <= 8'd3;
  probe_awid <= 4'h4;
  probe_awvalid <= 1'b1;
  fork
    reset_pulse(PROBE_HW_CYCLES);
    begin
      #1;
      force apb_penable = 1'b1;
      force tx_tvalid = '1;
      force dac_tready = '1;
      force obs_tvalid = 1'b1;
    end
    fork
      probe_ar_until_taken();
      probe_aw_until_taken();
    join_none
  join
  first_after = cycle + 1;
  probe_wqueue = {};
  probe_wvalid <= 1'b0;
  fork
    apb_check(`HDFE_REG_ID, `HDFE_ID_VALUE);
  join_none
  #1;
  release apb_psel;
  release apb_penable;
  release apb_pwrite;
  release apb_paddr;
  release tx_tvalid;
  release dac_tready;
  @(posedge clk);
  probe_wqueue = fresh;
  #1;
  release obs_tvalid;

  // the new bursts complete, then nothing more arrives
  limit = cycle + PROBE_TIMEOUT;
  while (cycle < limit &&
         (probe_r.size() < r_before + 16 || probe_b.size() < b_before + 1 || probe_wqueue.size() > 0))
    @(posedge clk);
  wait_cycles(300);
  probe_watch = 1'b0;
  probe_wserve = 1'b0;
  wait_cycles(2);
  #1;
  probe_axi_give();
  u_axi.read(fresh_addr, 4, RESP_OKAY, seen);
  log_event("probe_mark", $sformatf("reset %0d after %0d", first_reset, first_after));

  // the reset met both bursts in mid-flight
  bad = 0;
  count = 0;
  first = "";
  probe_count(bad, count, first, r_before > 0 && r_before < 16 * NUM_LUT,
              $sformatf("%0d read beats before the reset", r_before));
  probe_count(bad, count, first, b_before == 0, $sformatf("%0d write responses before the reset",
                                                           b_before));
  probe_count(bad, count, first, probe_cycles[0].cycle < first_reset - 60 &&
                  probe_cycles[$].cycle > first_after + 200, "watch window too short");
  foreach (probe_cycles[i])
    probe_count(bad, count, first, (probe_cycles[i].cycle >= first_reset &&
                                    probe_cycles[i].cycle < first_after) ==
                    (probe_cycles[i].rst === 1'b0),
                $sformatf("cycle %0d: rst_n %b, the reset placed at %0d to %0d",
                          probe_cycles[i].cycle, probe_cycles[i].rst, first_reset, first_after - 1));
  probe_verdict("hw_placed", bad, count, first);

  // no stream takes or gives a transfer while rst_n is low
  begin
    int tx_bad, tx_seen, dac_bad, dac_seen, obs_bad, obs_seen, apb_bad, apb_seen, axi_bad, axi_seen;
    string tx_first, dac_first, obs_first, apb_first, axi_first;
    tx_bad = 0; tx_seen = 0; dac_bad = 0; dac_seen = 0; obs_bad = 0; obs_seen = 0;
    apb_bad = 0; apb_seen = 0; axi_bad = 0; axi_seen = 0;
    tx_first = ""; dac_first = ""; obs_first = ""; apb_first = ""; axi_first = "";
    foreach (probe_cycles[i]) begin
      probe_cycle_t now;
      bit held;
      now  = probe_cycles[i];
      held = now.cycle >= first_reset && now.cycle < first_after;
      if (held) begin
        probe_count(tx_bad, tx_seen, tx_first, now.tx_ready === '0 && now.tx_valid === '1,
                    $sformatf("cycle %0d: tvalid %b, tready %b", now.cycle, now.tx_valid,
                              now.tx_ready));
        probe_count(dac_bad, dac_seen, dac_first, now.dac_valid === '0 && now.dac_ready === '1,
                    $sformatf("cycle %0d: DAC tvalid %b, tready %b", now.cycle, now.dac_valid,
                              now.dac_ready));
        probe_count(axi_bad, axi_seen, axi_first,
                    {now.ar, now.aw, now.w, now.r, now.b} === 5'b0,
                    $sformatf("cycle %0d: handshakes AR %b AW %b W %b R %b B %b", now.cycle,
                              now.ar, now.aw, now.w, now.r, now.b));
        if (now.cycle > first_reset)
          probe_count(apb_bad, apb_seen, apb_first, now.pready === 1'b0,
                      $sformatf("cycle %0d: pready %b in reset cycle %0d", now.cycle, now.pready,
                                now.cycle - first_reset + 1));
      end
      if (now.cycle <= first_after)
        probe_count(obs_bad, obs_seen, obs_first, now.obs_ready === !(now.cycle >= first_reset),
                    $sformatf("cycle %0d: obs tready %b, tvalid %b", now.cycle, now.obs_ready,
                              now.obs_valid));
      else
        probe_count(obs_bad, obs_seen, obs_first, now.obs_ready === 1'b1,
                    $sformatf("cycle %0d: obs tready %b after the reset", now.cycle,
                              now.obs_ready));
    end
    probe_verdict("hw_tx_ready", tx_bad, tx_seen, tx_first);
    probe_verdict("hw_dac_valid", dac_bad, dac_seen, dac_first);
    probe_verdict("hw_obs_ready", obs_bad, obs_seen, obs_first);
    probe_verdict("hw_apb_ready", apb_bad, apb_seen, apb_first);
    probe_verdict("hw_axi_held", axi_bad, axi_seen, axi_first);
  end

  // addresses held through the reset are taken in the first cycle after it
  bad = 0;
  count = 0;
  first = "";
  begin
    int ar_count, aw_count;
    ar_count = 0;
    aw_count = 0;
    foreach (probe_ar[i])
      if (probe_ar[i].cycle >= first_reset) begin
        ar_count++;
        probe_count(bad, count, first, probe_ar[i].cycle == first_after &&
                    probe_ar[i].addr == known_addr,
                    $sformatf("read address 0x%06h taken in cycle %0d, first cycle after is %0d",
                              probe_ar[i].addr, probe_ar[i].cycle, first_after));
      end
    foreach (probe_aw[i])
      if (probe_aw[i].cycle >= first_reset) begin
        aw_count++;
        probe_count(bad, count, first, probe_aw[i].cycle == first_after &&
                    probe_aw[i].addr == fresh_addr,
                    $sformatf("write address 0x%06h taken in cycle %0d, first cycle after is %0d",
                              probe_aw[i].addr, probe_aw[i].cycle, first_after));
      end
    probe_count(bad, count, first, ar_count == 1 && aw_count == 1,
                $sformatf("%0d read and %0d write addresses taken from the reset on", ar_count,
                          aw_count));
  end
  probe_verdict("hw_axi_first", bad, count, first);

  // the bursts the reset met end without a response
  bad = 0;
  count = 0;
  first = "";
  begin
    int index;
    index = 0;
    foreach (probe_r[i])
      if (probe_r[i].cycle >= first_reset) begin
        probe_count(bad, count, first, index < 16 && probe_r[i].id == 4'h3 &&
                    probe_r[i].resp == RESP_OKAY && probe_r[i].data === known[index % 16] &&
                    probe_r[i].last == (index == 15),
                    $sformatf("R beat %0d after the reset: ID %0h, %s, last %b, data %032h",
                              index, probe_r[i].id, resp_name(probe_r[i].resp), probe_r[i].last,
                              probe_r[i].data));
        index++;
      end
    probe_count(bad, count, first, index == 16,
                $sformatf("%0d R beats after the reset, 16 expected", index));
    index = 0;
    foreach (probe_b[i])
      if (probe_b[i].cycle >= first_reset) begin
        probe_count(bad, count, first, index == 0 && probe_b[i].id == 4'h4 &&
                    probe_b[i].resp == RESP_OKAY,
                    $sformatf("B %0d after the reset: ID %0h, %s", index, probe_b[i].id,
                              resp_name(probe_b[i].resp)));
        index++;
      end
    probe_count(bad, count, first, index == 1,
                $sformatf("%0d write responses after the reset, 1 expected", index));
    foreach (fresh[i])
      probe_count(bad, count, first, seen.size() > i && seen[i] === fresh[i],
                  $sformatf("beat %0d of the write after the reset not stored", i));
  end
  probe_verdict("hw_axi_dropped", bad, count, first);

  // every stream runs again
  bad = 0;
  count = 0;
  first = "";
  for (int a = 0; a < NUM_ANT; a++) begin
    bit tx_moved;
    bit dac_moved;
    tx_moved = 1'b0;
    dac_moved = 1'b0;
    foreach (probe_cycles[i])
      if (probe_cycles[i].cycle > first_after + 100) begin
        tx_moved |= probe_cycles[i].tx_valid[a] & probe_cycles[i].tx_ready[a];
        dac_moved |= probe_cycles[i].dac_valid[a] & probe_cycles[i].dac_ready[a];
      end
    probe_count(bad, count, first, tx_moved && dac_moved,
                $sformatf("antenna %0d: input %0d, DAC %0d after the reset", a, tx_moved,
                          dac_moved));
  end
  probe_verdict("hw_streams", bad, count, first);
endtask

// path soft reset

task automatic probe_test_reset_path();
  int ant;
  int other;
  int beats;
  logic [127:0] lut[$];
  logic [127:0] other_lut[$];
  logic [127:0] data[$];
  logic [1:0] resp[$];
  logic [1:0] other_resp;
  logic [127:0] seen[$];
  logic [15:0] strb[$];
  logic [31:0] epoch;
  logic [31:0] epoch_after;
  longint set_at;
  longint clear_at;
  longint read_at;
  int bad;
  int count;
  string first;
  ant = ctrl_ant();
  other = ant == 0 ? 1 : 0;
  beats = 16 * NUM_LUT;
  ctrl_settle();
  lut = {};
  repeat (beats) lut.push_back(probe_random_beat());
  u_axi.write_full(ctrl_lut_addr(ant, 1, 0), lut, RESP_OKAY);
  other_lut = {};
  strb = {};
  repeat (16) begin
    other_lut.push_back(probe_random_beat());
    strb.push_back(16'hffff);
  end
  ctrl_epoch(ant, epoch);

  // a LUT read of the antenna and a LUT write of another antenna across the reset
  probe_start();
  fork
    u_axi.read_raw(ctrl_lut_addr(ant, 1, 0), beats, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR,
                   data, resp);
    u_axi.write_raw(ctrl_lut_addr(other, 1, 0), other_lut, strb, `HDFE_AXI_SIZE_FULL,
                    `HDFE_AXI_BURST_INCR, other_resp);
    begin
      wait_cycles(60);
      apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
      set_at = reset_probe_write_cycle();
      wait_cycles(40);
      apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      clear_at = reset_probe_write_cycle();
      ctrl_epoch(ant, epoch_after);
      read_at = u_apb.start_cycle;
    end
  join
  wait_cycles(100);
  probe_watch = 1'b0;
  u_axi.read(ctrl_lut_addr(other, 1, 0), 16, RESP_OKAY, seen);
  log_event("probe_mark", $sformatf("set %0d clear %0d", set_at, clear_at));

  // the antenna's streams from the second cycle after the setting write to
  // the second cycle after the clearing write
  begin
    int tx_bad, tx_seen, dac_bad, dac_seen, rest_bad, rest_seen, obs_bad, obs_seen;
    string tx_first, dac_first, rest_first, obs_first;
    tx_bad = 0; tx_seen = 0; dac_bad = 0; dac_seen = 0; rest_bad = 0; rest_seen = 0;
    obs_bad = 0; obs_seen = 0;
    tx_first = ""; dac_first = ""; rest_first = ""; obs_first = "";
    foreach (probe_cycles[i]) begin
      probe_cycle_t now;
      now = probe_cycles[i];
      if (now.cycle >= set_at + 2 && now.cycle <= clear_at + 2) begin
        probe_count(tx_bad, tx_seen, tx_first, now.tx_ready[ant] === 1'b0 &&
                    now.tx_valid[ant] === 1'b1,
                    $sformatf("cycle %0d (write %0d): tvalid %b, tready %b", now.cycle, set_at,
                              now.tx_valid[ant], now.tx_ready[ant]));
        probe_count(dac_bad, dac_seen, dac_first, now.dac_valid[ant] === 1'b0 &&
                    now.dac_ready[ant] === 1'b1,
                    $sformatf("cycle %0d (write %0d): DAC tvalid %b, tready %b", now.cycle,
                              set_at, now.dac_valid[ant], now.dac_ready[ant]));
      end else if (now.cycle == clear_at + 3 || now.cycle <= set_at + 1) begin
        probe_count(tx_bad, tx_seen, tx_first, now.tx_ready[ant] === 1'b1 &&
                    now.tx_valid[ant] === 1'b1,
                    $sformatf("cycle %0d (writes %0d, %0d): tvalid %b, tready %b", now.cycle,
                              set_at, clear_at, now.tx_valid[ant], now.tx_ready[ant]));
      end
      for (int a = 0; a < NUM_ANT; a++)
        if (a != ant)
          probe_count(rest_bad, rest_seen, rest_first,
                      now.tx_valid[a] & now.tx_ready[a] & now.dac_valid[a] & now.dac_ready[a],
                      $sformatf("cycle %0d: antenna %0d without an input or DAC transfer",
                                now.cycle, a));
      probe_count(obs_bad, obs_seen, obs_first, now.obs_ready === 1'b1,
                  $sformatf("cycle %0d: obs tready %b", now.cycle, now.obs_ready));
    end
    probe_verdict("path_tx_ready", tx_bad, tx_seen, tx_first);
    probe_verdict("path_dac_valid", dac_bad, dac_seen, dac_first);
    probe_verdict("path_others", rest_bad, rest_seen, rest_first);
    probe_verdict("path_obs_ready", obs_bad, obs_seen, obs_first);
  end

  // the LUT read answers SLVERR on one run of beats inside the reset only
  bad = 0;
  count = 0;
  first = "";
  begin
    int refused;
    int runs;
    refused = 0;
    runs = 0;
    probe_count(bad, count, first, resp.size() == beats,
                $sformatf("%0d of %0d read beats", resp.size(), beats));
    foreach (resp[i]) begin
      if (resp[i] == RESP_SLVERR) begin
        refused++;
        if (i == 0 || resp[i-1] != RESP_SLVERR) runs++;
      end else begin
        probe_count(bad, count, first, resp[i] == RESP_OKAY && data[i] === lut[i],
                    $sformatf("beat %0d: %s, data %032h", i, resp_name(resp[i]), data[i]));
      end
    end
    probe_count(bad, count, first, runs == 1 && resp[0] == RESP_OKAY &&
                resp[resp.size()-1] == RESP_OKAY && refused <= clear_at - set_at,
                $sformatf("%0d refused beats in %0d runs, reset of %0d cycles", refused, runs,
                          clear_at - set_at));
  end
  probe_verdict("path_lut_read", bad, count, first);

  bad = 0;
  count = 0;
  first = "";
  probe_count(bad, count, first, other_resp == RESP_OKAY,
              $sformatf("antenna %0d LUT write answered %s", other, resp_name(other_resp)));
  foreach (other_lut[i])
    probe_count(bad, count, first, seen.size() > i && seen[i] === other_lut[i],
                $sformatf("antenna %0d LUT beat %0d not stored", other, i));
  probe_verdict("path_lut_other", bad, count, first);

  bad = 0;
  count = 0;
  first = "";
  probe_count(bad, count, first, read_at == clear_at + 2,
              $sformatf("EPOCH read set up in cycle %0d, clearing write in %0d", read_at,
                        clear_at));
  probe_count(bad, count, first, epoch_after == epoch + 1,
              $sformatf("EPOCH %0d before the reset, %0d after", epoch, epoch_after));
  probe_verdict("path_apb_first", bad, count, first);
endtask

// engine soft reset

task automatic probe_test_reset_engine();
  logic [127:0] cap[$];
  logic [127:0] mat[$];
  logic [127:0] lut[$];
  logic [127:0] data[$];
  logic [1:0] resp[$];
  logic [127:0] mat_data[$];
  logic [1:0] mat_resp[$];
  logic [1:0] lut_resp;
  logic [127:0] seen[$];
  logic [15:0] strb[$];
  logic [31:0] settle;
  longint set_at[2];
  longint clear_at[2];
  longint read_at;
  longint taken;
  int bad;
  int count;
  string first;
  ctrl_settle();
  cap = {};
  repeat (128) cap.push_back(probe_random_beat());
  u_axi.write_full(`HDFE_WIN_CAP_U, cap, RESP_OKAY);
  lut = {};
  strb = {};
  repeat (16) begin
    lut.push_back(probe_random_beat());
    strb.push_back(16'hffff);
  end
  u_axi.read(`HDFE_WIN_MAT_BASE, 64, RESP_OKAY, mat);
  apb_write(`HDFE_REG_OBS_SETTLE, 32'h0000_0321);
  probe_start();

  // first reset across a capture buffer read burst
  fork
    u_axi.read_raw(`HDFE_WIN_CAP_U, 128, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, data, resp);
    begin
      while (probe_ar.size() == 0) @(posedge clk);
      wait_cycles(30);
      apb_write(`HDFE_REG_SOFT_RESET, PROBE_ENGINE);
      set_at[0] = reset_probe_write_cycle();
      wait_cycles(20);
      apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      clear_at[0] = reset_probe_write_cycle();
      ctrl_read(`HDFE_REG_OBS_SETTLE, settle);
      read_at = u_apb.start_cycle;
    end
  join
  taken = probe_ar.size() > 0 ? probe_ar[0].cycle : -1;

  // second reset across a matrix read burst and a LUT write burst
  fork
    u_axi.read_raw(`HDFE_WIN_MAT_BASE, 64, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, mat_data,
                   mat_resp);
    u_axi.write_raw(ctrl_lut_addr(0, 1, 0), lut, strb, `HDFE_AXI_SIZE_FULL,
                    `HDFE_AXI_BURST_INCR, lut_resp);
    begin
      wait_cycles(40);
      apb_write(`HDFE_REG_SOFT_RESET, PROBE_ENGINE);
      set_at[1] = reset_probe_write_cycle();
      wait_cycles(20);
      apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      clear_at[1] = reset_probe_write_cycle();
    end
  join
  wait_cycles(100);
  probe_watch = 1'b0;
  u_axi.read(ctrl_lut_addr(0, 1, 0), 16, RESP_OKAY, seen);
  log_event("probe_mark", $sformatf("set %0d %0d clear %0d %0d ar %0d", set_at[0], set_at[1],
                                    clear_at[0], clear_at[1], taken));

  // observation tready and the streams of every antenna, cycle by cycle
  begin
    int obs_bad, obs_seen, rest_bad, rest_seen;
    string obs_first, rest_first;
    obs_bad = 0; obs_seen = 0; rest_bad = 0; rest_seen = 0;
    obs_first = ""; rest_first = "";
    foreach (probe_cycles[i]) begin
      probe_cycle_t now;
      bit held;
      now  = probe_cycles[i];
      held = 1'b0;
      for (int k = 0; k < 2; k++)
        if (now.cycle >= set_at[k] + 2 && now.cycle <= clear_at[k] + 2) held = 1'b1;
      probe_count(obs_bad, obs_seen, obs_first, now.obs_valid === 1'b1 &&
                  now.obs_ready === !held,
                  $sformatf("cycle %0d (writes %0d, %0d and %0d, %0d): obs tvalid %b, tready %b",
                            now.cycle, set_at[0], clear_at[0], set_at[1], clear_at[1],
                            now.obs_valid, now.obs_ready));
      for (int a = 0; a < NUM_ANT; a++)
        probe_count(rest_bad, rest_seen, rest_first,
                    now.tx_valid[a] & now.tx_ready[a] & now.dac_valid[a] & now.dac_ready[a],
                    $sformatf("cycle %0d: antenna %0d without an input or DAC transfer",
                              now.cycle, a));
    end
    probe_verdict("eng_obs_ready", obs_bad, obs_seen, obs_first);
    probe_verdict("eng_streams", rest_bad, rest_seen, rest_first);
  end

  // capture buffer beat i is taken in cycle H + 3 + i and refused while the reset holds
  bad = 0;
  count = 0;
  first = "";
  probe_count(bad, count, first, resp.size() == 128 && taken >= 0,
              $sformatf("%0d of 128 beats, address taken in cycle %0d", resp.size(), taken));
  foreach (resp[i]) begin
    longint when;
    bit held;
    when = taken + 3 + i;
    held = when >= set_at[0] + 2 && when <= clear_at[0] + 1;
    probe_count(bad, count, first, held ? resp[i] == RESP_SLVERR :
                resp[i] == RESP_OKAY && data[i] === cap[i],
                $sformatf("beat %0d taken in cycle %0d (reset %0d to %0d): %s", i, when,
                          set_at[0] + 2, clear_at[0] + 1, resp_name(resp[i])));
  end
  probe_verdict("eng_cap_read", bad, count, first);

  bad = 0;
  count = 0;
  first = "";
  probe_count(bad, count, first, mat_resp.size() == 64,
              $sformatf("%0d of 64 matrix beats", mat_resp.size()));
  foreach (mat_resp[i])
    probe_count(bad, count, first, mat_resp[i] == RESP_OKAY && mat_data[i] === mat[i],
                $sformatf("matrix beat %0d: %s", i, resp_name(mat_resp[i])));
  probe_verdict("eng_mat_read", bad, count, first);

  bad = 0;
  count = 0;
  first = "";
  probe_count(bad, count, first, lut_resp == RESP_OKAY,
              $sformatf("LUT write answered %s", resp_name(lut_resp)));
  foreach (lut[i])
    probe_count(bad, count, first, seen.size() > i && seen[i] === lut[i],
                $sformatf("LUT beat %0d not stored", i));
  probe_verdict("eng_lut_write", bad, count, first);

  bad = 0;
  count = 0;
  first = "";
  probe_count(bad, count, first, read_at == clear_at[0] + 2,
              $sformatf("OBS_SETTLE read set up in cycle %0d, clearing write in %0d", read_at,
                        clear_at[0]));
  probe_count(bad, count, first, settle == 32'h0000_0321,
              $sformatf("OBS_SETTLE 0x%08h after the reset", settle));
  probe_verdict("eng_apb_first", bad, count, first);
endtask

task automatic reset_probe_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "probe_reset_hw": probe_test_reset_hw();
    "probe_reset_path": probe_test_reset_path();
    "probe_reset_engine": probe_test_reset_engine();
    default: found = 1'b0;
  endcase
endtask
