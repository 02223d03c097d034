// port timing of interrupts and soft resets, cycle by cycle

// port values of each cycle, indexed by cycle, under +PROBE_MON
bit probe_irq[longint];
bit probe_obs_ready[longint];
logic [NUM_ANT-1:0] probe_tx_ready[longint];
logic [NUM_ANT-1:0] probe_dac_valid[longint];
longint probe_accept_cycle[NUM_ANT];
longint probe_write_cycle[int];

initial begin
  foreach (probe_accept_cycle[a]) probe_accept_cycle[a] = -1;
  if ($test$plusargs("PROBE_MON")) begin
    forever begin
      @(posedge clk);
      probe_irq[cycle] = irq;
      probe_obs_ready[cycle] = obs_tready;
      probe_tx_ready[cycle] = tx_tready;
      probe_dac_valid[cycle] = dac_tvalid;
      for (int a = 0; a < NUM_ANT; a++) if (tx_tvalid[a] && tx_tready[a]) probe_accept_cycle[a] = cycle;
      if (apb_psel && apb_penable && apb_pready !== 1'b1 && apb_pwrite)
        probe_write_cycle[int'(apb_paddr)] = cycle;
    end
  end
end

// helpers

function automatic longint probe_acted(input logic [15:0] addr);
  return probe_write_cycle.exists(int'(addr)) ? probe_write_cycle[int'(addr)] : -1;
endfunction

function automatic void probe_expect_irq(input string what, input longint first, input longint last,
                                         input bit expected);
  for (longint c = first; c <= last; c++) begin
    if (!probe_irq.exists(c)) fail($sformatf("%s: irq of cycle %0d was not recorded", what, c));
    else if (probe_irq[c] !== expected) begin
      fail($sformatf("%s: irq %0d in cycle %0d, %0d expected from cycle %0d to %0d", what,
                     probe_irq[c], c, expected, first, last));
      return;
    end
  end
endfunction

function automatic void probe_expect_tx_ready(input string what, input int ant, input longint first,
                                              input longint last, input bit expected);
  for (longint c = first; c <= last; c++) begin
    if (!probe_tx_ready.exists(c)) fail($sformatf("%s: tready of cycle %0d was not recorded", what, c));
    else if (probe_tx_ready[c][ant] !== expected) begin
      fail($sformatf("%s: antenna %0d tready %0d in cycle %0d, %0d expected from cycle %0d to %0d", what,
                     ant, probe_tx_ready[c][ant], c, expected, first, last));
      return;
    end
  end
endfunction

function automatic void probe_expect_dac_low(input string what, input int ant, input longint first,
                                             input longint last);
  for (longint c = first; c <= last; c++) begin
    if (probe_dac_valid.exists(c) && probe_dac_valid[c][ant] !== 1'b0) begin
      fail($sformatf("%s: antenna %0d DAC tvalid high in cycle %0d of the reset (%0d to %0d)", what, ant,
                     c, first, last));
      return;
    end
  end
endfunction

function automatic void probe_expect_obs_ready(input string what, input longint first, input longint last,
                                               input bit expected);
  for (longint c = first; c <= last; c++) begin
    if (!probe_obs_ready.exists(c)) fail($sformatf("%s: obs tready of cycle %0d was not recorded", what, c));
    else if (probe_obs_ready[c] !== expected) begin
      fail($sformatf("%s: obs tready %0d in cycle %0d, %0d expected from cycle %0d to %0d", what,
                     probe_obs_ready[c], c, expected, first, last));
      return;
    end
  end
endfunction

// a sample commit lands on one sample let in with the write forked beside it
task automatic probe_land_with_write(input string what, input int ant, input logic [15:0] addr,
                                     input logic [31:0] data, output longint event_cycle);
  longint acted;
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  fork
    apb_write(addr, data);
    step(ant, 1);
  join
  wait_acc(ant, src_quota[ant]);
  event_cycle = probe_accept_cycle[ant];
  acted = probe_acted(addr);
  if (acted != event_cycle)
    fail($sformatf("harness, %s: write acted in cycle %0d, the sample was accepted in cycle %0d", what,
                   acted, event_cycle));
  wait_cycles(8);
  stream(ant, 1'b1);
  ctrl_wait_idle(what, ant);
  pause(ant);
endtask

task automatic probe_land(input string what, input int ant, output longint event_cycle);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  step(ant, 1);
  wait_acc(ant, src_quota[ant]);
  event_cycle = probe_accept_cycle[ant];
  wait_cycles(8);
  stream(ant, 1'b1);
  ctrl_wait_idle(what, ant);
  pause(ant);
endtask

// interrupt pin against the landing event and writes of IRQ_ENABLE and IRQ_STATUS
task automatic probe_test_irq_timing();
  int ant;
  logic [31:0] landed;
  longint event_cycle;
  longint acted;
  ant = ctrl_ant();
  landed = 32'h1 << (`HDFE_IRQ_LANDED_LSB + ant);
  ctrl_settle();
  pause(ant);
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h0);
  ctrl_irq_clear();
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq high with IRQ_ENABLE zero");

  // enabled event
  apb_write(`HDFE_REG_IRQ_ENABLE, landed);
  probe_land("enabled landing", ant, event_cycle);
  probe_expect_irq("enabled landing", event_cycle - 2, event_cycle, 1'b0);
  probe_expect_irq("enabled landing", event_cycle + 1, event_cycle + 6, 1'b1);

  // write of one that clears the last pending bit
  apb_write(`HDFE_REG_IRQ_STATUS, landed);
  acted = probe_acted(`HDFE_REG_IRQ_STATUS);
  wait_cycles(4);
  probe_expect_irq("clear of the last pending bit", acted, acted, 1'b1);
  probe_expect_irq("clear of the last pending bit", acted + 1, acted + 4, 1'b0);

  // enable set in the cycle of the event
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h0);
  probe_land_with_write("enable set in the event cycle", ant, `HDFE_REG_IRQ_ENABLE, landed, event_cycle);
  probe_expect_irq("enable set in the event cycle", event_cycle - 2, event_cycle, 1'b0);
  probe_expect_irq("enable set in the event cycle", event_cycle + 1, event_cycle + 6, 1'b1);
  ctrl_expect("enable set in the event cycle, IRQ_PENDING", `HDFE_REG_IRQ_PENDING, landed);

  // enable cleared in the cycle of the event
  apb_write(`HDFE_REG_IRQ_STATUS, landed);
  wait_cycles(2);
  probe_land_with_write("enable cleared in the event cycle", ant, `HDFE_REG_IRQ_ENABLE, 32'h0,
                        event_cycle);
  probe_expect_irq("enable cleared in the event cycle", event_cycle - 2, event_cycle + 8, 1'b0);
  ctrl_expect_irq("enable cleared in the event cycle", `HDFE_IRQ_LANDED_LSB + ant, 1'b1);
  ctrl_expect("enable cleared in the event cycle, IRQ_PENDING", `HDFE_REG_IRQ_PENDING, 32'h0);

  // enable written while the bit is set, one way and back
  apb_write(`HDFE_REG_IRQ_ENABLE, landed);
  acted = probe_acted(`HDFE_REG_IRQ_ENABLE);
  wait_cycles(4);
  probe_expect_irq("enable set over a set bit", acted, acted, 1'b0);
  probe_expect_irq("enable set over a set bit", acted + 1, acted + 4, 1'b1);
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h0);
  acted = probe_acted(`HDFE_REG_IRQ_ENABLE);
  wait_cycles(4);
  probe_expect_irq("enable cleared over a set bit", acted, acted, 1'b1);
  probe_expect_irq("enable cleared over a set bit", acted + 1, acted + 4, 1'b0);

  // write of one in the cycle of the event, enabled
  apb_write(`HDFE_REG_IRQ_STATUS, landed);
  apb_write(`HDFE_REG_IRQ_ENABLE, landed);
  wait_cycles(2);
  probe_land_with_write("clear in the event cycle", ant, `HDFE_REG_IRQ_STATUS, landed, event_cycle);
  probe_expect_irq("clear in the event cycle", event_cycle - 2, event_cycle, 1'b0);
  probe_expect_irq("clear in the event cycle", event_cycle + 1, event_cycle + 6, 1'b1);
  ctrl_expect_irq("clear in the event cycle", `HDFE_IRQ_LANDED_LSB + ant, 1'b1);
  apb_write(`HDFE_REG_IRQ_ENABLE, 32'h0);
  ctrl_irq_clear();
  stream(ant, 1'b1);
endtask

// tready of a path and of the observation input around SOFT_RESET writes
task automatic probe_test_soft_reset_timing();
  int ant;
  longint set_cycle;
  longint clear_cycle;
  ant = ctrl_ant();
  ctrl_settle();

  // path reset
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
  set_cycle = probe_acted(`HDFE_REG_SOFT_RESET);
  wait_cycles(30);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
  clear_cycle = probe_acted(`HDFE_REG_SOFT_RESET);
  wait_cycles(30);
  probe_expect_tx_ready("path reset set", ant, set_cycle - 4, set_cycle + 1, 1'b1);
  probe_expect_tx_ready("path reset held", ant, set_cycle + 2, clear_cycle + 2, 1'b0);
  probe_expect_tx_ready("path reset released", ant, clear_cycle + 3, clear_cycle + 24, 1'b1);
  probe_expect_dac_low("path reset held", ant, set_cycle + 2, clear_cycle + 1);
  for (int a = 0; a < NUM_ANT; a++)
    if (a != ant)
      probe_expect_tx_ready("another antenna's path reset", a, set_cycle - 4, clear_cycle + 24, 1'b1);
  probe_expect_obs_ready("path reset", set_cycle - 4, clear_cycle + 24, 1'b1);

  // engine reset
  ctrl_settle();
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << `HDFE_SOFT_ENGINE_BIT);
  set_cycle = probe_acted(`HDFE_REG_SOFT_RESET);
  wait_cycles(30);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
  clear_cycle = probe_acted(`HDFE_REG_SOFT_RESET);
  wait_cycles(30);
  probe_expect_obs_ready("engine reset set", set_cycle - 4, set_cycle + 1, 1'b1);
  probe_expect_obs_ready("engine reset held", set_cycle + 2, clear_cycle + 2, 1'b0);
  probe_expect_obs_ready("engine reset released", clear_cycle + 3, clear_cycle + 24, 1'b1);
  for (int a = 0; a < NUM_ANT; a++)
    probe_expect_tx_ready("engine reset", a, set_cycle - 4, clear_cycle + 24, 1'b1);
endtask

task automatic probe_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "probe_irq_timing": probe_test_irq_timing();
    "probe_soft_reset_timing": probe_test_soft_reset_timing();
    default: found = 1'b0;
  endcase
endtask
