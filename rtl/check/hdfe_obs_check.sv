`include "hdfe_defs.vh"

module hdfe_obs_check #(
    parameter int NUM_ANT = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  hw_rst_n,
    input logic [          63:0] time_count,
    input logic [   NUM_ANT-1:0] tok_busy,
    input logic [32*NUM_ANT-1:0] epoch,
    input logic [   NUM_ANT-1:0] act_bank,
    input logic [           1:0] ant_sel,
    input logic [           1:0] obs_ant_sel,
    input logic                  obs_settle,
    input logic                  capture_start,
    input logic                  capture_end,
    input logic                  capture_done,
    input logic                  running,
    input logic                  bus_write,
    input logic [          31:0] cap_tag,
    input logic [          63:0] cap_time,
    input logic                  ev_cap_done,
    input logic                  ev_cap_discard,
    input logic                  s_cap_req_valid,
    input logic                  s_cap_req_ready,
    input logic                  s_cap_rsp_valid,
    input logic                  s_cap_rsp_err
);

  localparam int RUN_MAX = 8192 + 1023 + 1;

  // what the capture started with
  logic        open_reg;
  logic [ 1:0] start_ant_reg;
  logic        start_bank_reg;
  logic [31:0] start_epoch_reg;
  logic [63:0] start_time_reg;
  logic        epoch_moved_reg;
  logic        ended_reg;
  int          run_cycles_reg;
  logic [31:0] live_epoch;
  logic [ 3:0] tok_all;
  logic [ 3:0] bank_all;

  assign tok_all = 4'(tok_busy);
  assign bank_all = 4'(act_bank);

  assign live_epoch = epoch[start_ant_reg*32+:32];

  always_ff @(posedge clk) begin
    if (!hw_rst_n) begin
      open_reg        <= 1'b0;
      epoch_moved_reg <= 1'b0;
      ended_reg       <= 1'b0;
      run_cycles_reg  <= 0;
      start_ant_reg   <= 2'd0;
      start_bank_reg  <= 1'b0;
      start_epoch_reg <= 32'd0;
      start_time_reg  <= 64'd0;
    end else begin
      ended_reg <= capture_end;
      if (capture_start) begin
        open_reg        <= 1'b1;
        epoch_moved_reg <= 1'b0;
        run_cycles_reg  <= 0;
        start_ant_reg   <= ant_sel;
        start_bank_reg  <= bank_all[ant_sel];
        start_epoch_reg <= epoch[ant_sel*32+:32];
        start_time_reg  <= time_count;
      end else if (open_reg) begin
        run_cycles_reg <= run_cycles_reg + 1;
        if (live_epoch != start_epoch_reg) epoch_moved_reg <= 1'b1;
        if (capture_end) open_reg <= 1'b0;
      end
    end
  end

  // start
  start_without_token :
  assert property (@(posedge clk) disable iff (!hw_rst_n) capture_start |-> !tok_all[ant_sel]);

  start_after_settle :
  assert property (@(posedge clk) disable iff (!hw_rst_n) capture_start |-> !obs_settle);

  start_on_stable_select :
  assert property (@(posedge clk) disable iff (!hw_rst_n) capture_start |-> obs_ant_sel == ant_sel);

  no_start_while_open :
  assert property (@(posedge clk) disable iff (!hw_rst_n) capture_start |-> !open_reg);

  // select and settle
  select_stable_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> $stable(obs_ant_sel));

  select_stable_while_settling :
  assert property (@(posedge clk) disable iff (!rst_n) obs_settle && $past(
      obs_settle
  ) |-> $stable(
      obs_ant_sel
  ));

  settle_only_between_captures :
  assert property (@(posedge clk) disable iff (!rst_n) obs_settle |-> !running);

  // outcome
  outcome_bounded :
  assert property (@(posedge clk) disable iff (!hw_rst_n) open_reg |-> run_cycles_reg <= RUN_MAX);

  one_outcome :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !(ev_cap_done && ev_cap_discard));

  event_follows_end :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (ev_cap_done || ev_cap_discard) |-> ended_reg);

  done_keeps_tag :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      ev_cap_done |-> cap_tag[1:0] == start_ant_reg && cap_tag[4] == start_bank_reg &&
          cap_tag[31:16] == start_epoch_reg[15:0] && cap_time == start_time_reg);

  done_without_epoch_change :
  assert property (@(posedge clk) disable iff (!hw_rst_n) capture_done |-> !epoch_moved_reg);

  tag_reserved_zero :
  assert property (@(posedge clk) disable iff (!hw_rst_n) cap_tag[15:5] == 0 && cap_tag[3:2] == 0);

  // bus
  bus_write_never_during_capture :
  assert property (@(posedge clk) disable iff (!hw_rst_n) bus_write |-> !running);

  bus_refused_during_capture :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      s_cap_req_valid && s_cap_req_ready && running |-> ##3 s_cap_rsp_valid && s_cap_rsp_err);

endmodule

bind hdfe_obs_capture hdfe_obs_check #(
    .NUM_ANT(NUM_ANT)
) u_obs_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .hw_rst_n       (hw_rst_n),
    .time_count     (time_count),
    .tok_busy       (tok_busy),
    .epoch          (epoch),
    .act_bank       (act_bank),
    .ant_sel        (ant_sel),
    .obs_ant_sel    (obs_ant_sel),
    .obs_settle     (obs_settle),
    .capture_start  (capture_start),
    .capture_end    (capture_end),
    .capture_done   (capture_done),
    .running        (running_reg),
    .bus_write      (bus_write),
    .cap_tag        (cap_tag),
    .cap_time       (cap_time),
    .ev_cap_done    (ev_cap_done),
    .ev_cap_discard (ev_cap_discard),
    .s_cap_req_valid(s_cap_req_valid),
    .s_cap_req_ready(s_cap_req_ready),
    .s_cap_rsp_valid(s_cap_rsp_valid),
    .s_cap_rsp_err  (s_cap_rsp_err)
);

module hdfe_obs_sched_check #(
    parameter int NUM_ANT = 4,
    parameter int IDLE_W  = 11
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      hw_rst_n,
    input logic [       NUM_ANT-1:0] cap_valid,
    input logic [       NUM_ANT-1:0] path_rst_n,
    input logic [IDLE_W*NUM_ANT-1:0] idle_count,
    input logic [               1:0] ant_sel,
    input logic                      settling,
    input logic                      armed,
    input logic [               1:0] state,
    input logic                      wanted,
    input logic                      capture_start,
    input logic [    32*NUM_ANT-1:0] obs_ant_ctrl,
    input logic [       NUM_ANT-1:0] out_quiet
);

  localparam int LIMIT = `HDFE_OBS_TAP_IDLE;

  logic [3:0] tap_idle;
  logic [3:0] tap_idle_reg;
  logic [1:0] ant_sel_reg;
  logic       rst_n_reg;

  always_comb begin
    tap_idle = 4'd0;
    for (int a = 0; a < NUM_ANT; a++) tap_idle[a] = int'(idle_count[IDLE_W*a+:IDLE_W]) >= LIMIT;
  end

  always_ff @(posedge clk) begin
    tap_idle_reg <= tap_idle;
    ant_sel_reg  <= ant_sel;
    rst_n_reg    <= rst_n;
  end

  // count rules
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_count
    int count;
    int expected_reg;

    assign count = int'(idle_count[IDLE_W*a+:IDLE_W]);

    always_ff @(posedge clk) begin
      if (!rst_n || !path_rst_n[a] || cap_valid[a]) expected_reg <= 0;
      else if (expected_reg < LIMIT) expected_reg <= expected_reg + 1;
    end

    idle_count_follows_rules :
    assert property (@(posedge clk) disable iff (!hw_rst_n) count == expected_reg);
  end

  // an idle tap is never picked, settled on or armed
  pick_only_active_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_reg && ant_sel != ant_sel_reg |-> !tap_idle_reg[ant_sel]);

  settle_only_active_tap :
  assert property (@(posedge clk) disable iff (!rst_n) settling |-> !tap_idle_reg[ant_sel]);

  arm_only_active_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> !tap_idle[ant_sel] && !tap_idle_reg[ant_sel]);

  idle_tap_ends_settle :
  assert property (@(posedge clk) disable iff (!rst_n) settling && tap_idle[ant_sel] |=> !settling);

  // give-ups where the idle tap is the only reason
  localparam logic [1:0] SETTLE = 2'd1;
  localparam logic [1:0] ARMED = 2'd2;

  logic [3:0] held;
  logic [3:0] beat;
  logic [3:0] last_count;

  always_comb begin
    held       = 4'd0;
    beat       = 4'(cap_valid);
    last_count = 4'd0;
    for (int a = 0; a < NUM_ANT; a++) begin
      held[a]       = obs_ant_ctrl[32*a+`HDFE_OBS_EN_BIT] && !out_quiet[a] && path_rst_n[a];
      last_count[a] = int'(idle_count[IDLE_W*a+:IDLE_W]) == LIMIT - 1;
    end
  end

  armed_idle_tap_given_up :
  cover property (@(posedge clk) rst_n && state == ARMED && wanted && !capture_start &&
      tap_idle[ant_sel] && held[ant_sel]);

  settling_idle_tap_given_up :
  cover property (@(posedge clk) rst_n && state == SETTLE && wanted && tap_idle[ant_sel] &&
      held[ant_sel]);

  idle_tap_skipped :
  cover property (@(posedge clk) rst_n && capture_start && |(held & tap_idle));

  idle_tap_beat_resumes :
  cover property (@(posedge clk) rst_n && |(held & tap_idle & beat));

  armed_tap_beat_at_last_count :
  cover property (@(posedge clk) rst_n && state == ARMED && beat[ant_sel] && last_count[ant_sel]);

endmodule

bind hdfe_obs_sched hdfe_obs_sched_check #(
    .NUM_ANT(NUM_ANT),
    .IDLE_W (IDLE_W)
) u_obs_sched_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .hw_rst_n     (hw_rst_n),
    .cap_valid    (cap_valid),
    .path_rst_n   (path_rst_n),
    .idle_count   (idle_count_reg),
    .ant_sel      (ant_sel),
    .settling     (settling),
    .armed        (armed),
    .state        (state_reg),
    .wanted       (wanted),
    .capture_start(capture_start),
    .obs_ant_ctrl (obs_ant_ctrl),
    .out_quiet    (out_quiet)
);
