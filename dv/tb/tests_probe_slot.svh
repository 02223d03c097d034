// strobe period that never comes round in a run
localparam longint unsigned SLOT_ONCE = 64'h1 << 40;

// first cycles of the watched antenna with tvalid, with the start of symbol
// offered and taken, and with tready low
int slot_ant = -1;
longint slot_valid_at;
longint slot_offer_at;
longint slot_taken_at;
longint slot_ready_low;

initial begin
  forever begin
    @(posedge clk);
    if (slot_ant >= 0) begin
      if (slot_valid_at < 0 && tx_tvalid[slot_ant] === 1'b1) slot_valid_at = cycle;
      if (tx_tvalid[slot_ant] === 1'b1 && tx_tuser[slot_ant] === 1'b1) begin
        if (slot_offer_at < 0) slot_offer_at = cycle;
        if (slot_taken_at < 0 && tx_tready[slot_ant] === 1'b1) slot_taken_at = cycle;
      end
      if (slot_ready_low < 0 && tx_tready[slot_ant] !== 1'b1) slot_ready_low = cycle;
    end
  end
end

task automatic slot_watch();
  slot_valid_at  = -1;
  slot_offer_at  = -1;
  slot_taken_at  = -1;
  slot_ready_low = -1;
endtask

// one slot strobe, in the cycle whose time count is at
task automatic slot_strobe_at(input logic [63:0] at);
  u_timing.set_slot(SLOT_ONCE, at);
  log_event("slot_strobe", $sformatf("%016h", at));
endtask

task automatic slot_log_regs(input string kind);
  logic [31:0] done;
  logic [31:0] discards;
  logic [31:0] reason;
  logic [31:0] time_lo;
  logic [31:0] time_hi;
  logic [31:0] status;
  logic [63:0] start_time;
  obs_read(`HDFE_REG_CAP_DONE, done);
  obs_read(`HDFE_REG_CAP_DISCARD, discards);
  obs_read(`HDFE_REG_CAP_REASON, reason);
  obs_read(`HDFE_REG_CAP_TIME_LO, time_lo);
  obs_read(`HDFE_REG_CAP_TIME_HI, time_hi);
  obs_read(`HDFE_REG_OBS_STATUS, status);
  start_time = {time_hi, time_lo};
  log_event(kind, $sformatf(
            "done=%0d discards=%0d reason=%0d time=%0d status=%0d",
            done,
            discards,
            reason,
            start_time,
            status
            ));
endtask

// a start of symbol, the first after a slot strobe, offered offset cycles
// from the first cycle of a path reset
task automatic slot_test_reset();
  int ant;
  int offset;
  int symbol;
  int hold;
  longint called;
  longint lead;
  longint reset_at;
  longint set_at;
  longint release_at;
  ant = ctrl_ant();
  offset = obs_arg("SLOT_OFFSET", 0);
  symbol = obs_arg("SYMLEN", 64);
  hold = obs_arg("SLOT_HOLD", 16);

  // every symbol of pattern slot 0 downlink, one slot a pattern
  ctrl_shadow(ant, `HDFE_GRP_OUT_CTRL, 32'h0);
  obs_tdd("all", '0);
  apb_write(`HDFE_REG_OBS_SETTLE, 32'h10);
  obs_enable(32'h1 << ant, 0);

  // one symbol in, the source stopped before the next start of symbol, and
  // the cycles from a source start to its first tvalid
  slot_watch();
  slot_ant = ant;
  @(posedge clk);
  called = cycle;
  step(ant, symbol);
  wait_acc(ant, symbol);
  lead = slot_valid_at - called;
  wait_cycles(4);

  // strobe while the source waits
  slot_strobe_at(time_count + 64'd4);
  wait_cycles(8);

  // the reset holds from the second cycle after the write that sets it
  slot_watch();
  reset_at = cycle + 24;
  fork
    begin
      while (cycle < reset_at - 4) @(posedge clk);
      apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
      set_at = u_apb.done_cycle - 1;
    end
    begin
      while (cycle < reset_at + offset - lead) @(posedge clk);
      stream(ant, 1'b1);
    end
  join
  wait_cycles(hold);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
  release_at = u_apb.done_cycle - 1;

  // unmute and ask for a capture
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE);

  // the first capture of the slot has finished halfway into its symbol 10
  wait_acc(ant, symbol + 10 * symbol + symbol / 2);
  log_event("slot_reset", $sformatf(
            "offset=%0d set=%0d release=%0d ready_low=%0d offer=%0d taken=%0d reset_time=%0d",
            offset,
            set_at,
            release_at,
            slot_ready_low,
            slot_offer_at,
            slot_taken_at,
            time_count - 64'(cycle - set_at - 2)
            ));
  slot_log_regs("slot_first");

  // second strobe and request
  slot_strobe_at(time_count + 64'd4);
  wait_cycles(8);
  apb_write(`HDFE_REG_OBS_CTRL, OBS_SINGLE);
  wait_acc(ant, symbol + 21 * symbol);
  slot_log_regs("slot_second");
  slot_ant = -1;
endtask

task automatic slot_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "probe_slot_reset": slot_test_reset();
    default: found = 1'b0;
  endcase
endtask
