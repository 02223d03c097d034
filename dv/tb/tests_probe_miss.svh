// acceptance cycles of the watched antenna, one entry a sample from the
// start of the watch, and the first cycle of the watch with tready low
int miss_ant = -1;
longint miss_accepted_at[$];
longint miss_ready_low;

initial begin
  forever begin
    @(posedge clk);
    if (miss_ant >= 0) begin
      if (tx_tvalid[miss_ant] === 1'b1 && tx_tready[miss_ant] === 1'b1)
        miss_accepted_at.push_back(cycle);
      if (miss_ready_low < 0 && tx_tready[miss_ant] !== 1'b1) miss_ready_low = cycle;
    end
  end
end

task automatic miss_counts(input int ant, output logic [31:0] stage1, output logic [31:0] stage2);
  ctrl_read(ant_reg(ant, `HDFE_ANT_CFR1_MISS), stage1);
  ctrl_read(ant_reg(ant, `HDFE_ANT_CFR2_MISS), stage2);
endtask

// path reset from offset cycles after the advance that takes segment sample alloc
task automatic miss_test_reset();
  int ant;
  int stage;
  int offset;
  longint lead;
  longint alloc;
  longint length;
  logic [31:0] thresh;
  logic [31:0] ctrl;
  logic [31:0] before1;
  logic [31:0] before2;
  logic [31:0] after1;
  logic [31:0] after2;
  longint first;
  longint write_at;
  longint set_at;
  int steady;
  string counts;
  ant = ctrl_ant();
  stage = obs_arg("MISS_STAGE", 1);
  offset = obs_arg("MISS_OFFSET", 0);
  lead = obs_arg("MISS_LEAD", 8);
  alloc = obs_arg("MISS_ALLOC", 0);
  length = obs_arg("MISS_LENGTH", 0);
  thresh = obs_arg("MISS_THRESH", `HDFE_DEF_CFR_THRESH);
  ctrl = obs_arg("MISS_CTRL", `HDFE_DEF_CFR_CTRL);
  if (length <= alloc + 1)
    fail($sformatf("segment of %0d samples, allocation at %0d", length, alloc));

  // one stage enabled, the other off
  ctrl_shadow(ant, `HDFE_GRP_CFR1_THRESH, stage == 1 ? thresh : `HDFE_DEF_CFR_THRESH);
  ctrl_shadow(ant, `HDFE_GRP_CFR1_CTRL, stage == 1 ? ctrl : `HDFE_DEF_CFR_CTRL);
  ctrl_shadow(ant, `HDFE_GRP_CFR2_THRESH, stage == 2 ? thresh : `HDFE_DEF_CFR_THRESH);
  ctrl_shadow(ant, `HDFE_GRP_CFR2_CTRL, stage == 2 ? ctrl : `HDFE_DEF_CFR_CTRL);
  ctrl_request(ant, `HDFE_MODE_SAMPLE);
  step(ant, lead);
  apb_poll(ctrl_grp(ant, 1'b1, stage == 1 ? `HDFE_GRP_CFR1_CTRL : `HDFE_GRP_CFR2_CTRL), ctrl, '1,
           2000);
  wait_acc(ant, lead);

  // fresh path, every generator free
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
  wait_cycles(8);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
  miss_counts(ant, before1, before2);

  miss_accepted_at = {};
  miss_ready_low = -1;
  miss_ant = ant;
  step(ant, length);
  while (miss_accepted_at.size() == 0) @(posedge clk);

  // at full rate sample k is accepted in cycle first + k and taken by the
  // stages in the cycle after, and the reset holds from the second cycle
  // after its write
  first = miss_accepted_at[0];
  write_at = first + alloc + 1 + offset - 2;
  while (cycle < write_at - 2) @(posedge clk);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
  set_at = u_apb.done_cycle - 1;
  wait_cycles(16);
  apb_write(`HDFE_REG_SOFT_RESET, 32'h0);

  // the rest of the segment is low
  wait_acc(ant, lead + length);
  wait_cycles(32);
  miss_ant = -1;
  miss_counts(ant, after1, after2);

  steady = 0;
  while (steady < miss_accepted_at.size() && miss_accepted_at[steady] == first + steady) steady++;
  counts = $sformatf(
      "cfr1_before=%0d cfr1_after=%0d cfr2_before=%0d cfr2_after=%0d",
      before1,
      after1,
      before2,
      after2
  );
  log_event("miss_reset", $sformatf(
            "stage=%0d offset=%0d first=%0d set=%0d ready_low=%0d steady=%0d %s",
            stage,
            offset,
            first,
            set_at,
            miss_ready_low,
            steady,
            counts
            ));
endtask

task automatic miss_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "probe_miss_reset": miss_test_reset();
    default: found = 1'b0;
  endcase
endtask
