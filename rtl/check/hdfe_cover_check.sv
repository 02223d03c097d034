`include "hdfe_defs.vh"

module hdfe_cover_commit (
    input logic        clk,
    input logic        rst_n,
    input logic        sw_land,
    input logic [ 1:0] sw_mode_reg,
    input logic        sw_flip_reg,
    input logic        eng_land,
    input logic        eng_refuse,
    input logic        reject,
    input logic        time_jump,
    input logic [63:0] time_count,
    input logic [63:0] time_expected_reg,
    input logic        tag_new_reg,
    input logic        lead_ok,
    input logic        tag_reached,
    input logic        hold_landing
);

  // commit kinds and landing modes
  covergroup commit_landing_cg @(posedge clk);
    option.per_instance = 0;
    mode: coverpoint sw_mode_reg iff (rst_n && sw_land) {
      bins tag = {`HDFE_MODE_TAG};
      bins symbol = {`HDFE_MODE_SYMBOL};
      bins sample = {`HDFE_MODE_SAMPLE};
    }
    flip: coverpoint sw_flip_reg iff (rst_n && sw_land) {
      bins settings = {1'b0};
      bins bank_flip = {1'b1};
    }
    kind: cross mode, flip;
  endgroup

  commit_landing_cg landing = new;

  engine_flip_lands :
  cover property (@(posedge clk) rst_n && eng_land);

  engine_flip_refused :
  cover property (@(posedge clk) rst_n && eng_refuse);

  // rejected tags
  tag_in_past :
  cover property (@(posedge clk) rst_n && reject && tag_new_reg && !lead_ok && !time_jump);

  time_jump_forward :
  cover property (@(posedge clk) rst_n && reject && time_jump && time_count > time_expected_reg);

  time_hold :
  cover property (@(posedge clk) rst_n && reject && time_jump && time_count == time_expected_reg - 64'd1);

  time_jump_backward :
  cover property (@(posedge clk) rst_n && reject && time_jump && time_count < time_expected_reg - 64'd1);

  tag_due_behind_forced_token :
  cover property (@(posedge clk) rst_n && reject && !time_jump && tag_reached && hold_landing);

endmodule

module hdfe_cover_ovp (
    input logic clk,
    input logic rst_n,
    input logic ev_overpower,
    input logic tok_at_compare
);

  // The compare stage takes a token's threshold on the token's own pair, so
  // a fire with the token there is the commit landing on the firing sample.
  commit_on_shutdown_sample :
  cover property (@(posedge clk) rst_n && ev_overpower && tok_at_compare);

endmodule

module hdfe_cover_cfr (
    input logic clk,
    input logic rst_n,
    input logic miss
);

  peak_cluster_wider_than_generators :
  cover property (@(posedge clk) rst_n && miss);

endmodule

module hdfe_cover_solver (
    input logic       clk,
    input logic       rst_n,
    input logic       done,
    input logic       refused,
    input logic [3:0] reason
);

  covergroup solver_refusal_cg @(posedge clk);
    option.per_instance = 0;
    reason: coverpoint reason iff (rst_n && done && refused) {
      bins few = {`HDFE_SOLVE_FEW};
      bins empty = {`HDFE_SOLVE_EMPTY};
      bins singular = {`HDFE_SOLVE_SINGULAR};
      bins nonfinite = {`HDFE_SOLVE_NONFINITE};
    }
  endgroup

  solver_refusal_cg refusal = new;

endmodule

module hdfe_cover_iter (
    input logic       clk,
    input logic       rst_n,
    input logic       active,
    input logic       halt_now,
    input logic [3:0] halt_reason,
    input logic       take_rollback,
    input logic       in_undo,
    input logic       eng_flip_refused,
    input logic       undo_landed
);

  // Halt reason 5 needs the live bank to move while the engine owns it
  // without an engine flip, which no port sequence can do, so it has no bin.
  covergroup halt_cg @(posedge clk);
    option.per_instance = 0;
    reason: coverpoint halt_reason iff (rst_n && halt_now) {
      bins rollbacks = {`HDFE_HALT_ROLLBACKS};
      bins refusals = {`HDFE_HALT_REFUSALS};
      bins saturation = {`HDFE_HALT_SATURATION};
      bins ceiling = {`HDFE_HALT_CEILING};
    }
  endgroup

  halt_cg halt = new;

  // rollback retried after a refused undo flip
  logic undo_refused_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || take_rollback) undo_refused_reg <= 1'b0;
    else if (in_undo && eng_flip_refused) undo_refused_reg <= 1'b1;
  end

  rollback :
  cover property (@(posedge clk) rst_n && active && take_rollback);

  rollback_refused :
  cover property (@(posedge clk) rst_n && active && in_undo && eng_flip_refused);

  rollback_retried_lands :
  cover property (@(posedge clk) rst_n && undo_landed && undo_refused_reg);

endmodule

module hdfe_cover_top #(
    parameter int NUM_ANT = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   NUM_ANT-1:0] path_rst_n,
    input logic                  engine_rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  awvalid,
    input logic                  wvalid,
    input logic                  arvalid,
    input logic [   NUM_ANT-1:0] tx_tvalid,
    input logic                  obs_tvalid,
    input logic                  processing,
    input logic                  ev_cap_discard,
    input logic [           3:0] cap_reason,
    input logic [          31:0] obs_status,
    input logic [           1:0] capture_ant,
    input logic                  capture_start,
    input logic [           1:0] sched_ant_sel,
    input logic [   NUM_ANT-1:0] land_flip,
    input logic [   NUM_ANT-1:0] out_quiet,
    input logic [32*NUM_ANT-1:0] obs_ant_ctrl
);

  // capture discards
  covergroup discard_cg @(posedge clk);
    option.per_instance = 0;
    reason: coverpoint cap_reason iff (rst_n && ev_cap_discard) {
      bins epoch = {`HDFE_REASON_EPOCH};
      bins mute = {`HDFE_REASON_MUTE};
      bins stall = {`HDFE_REASON_STALL};
      bins obs_gap = {`HDFE_REASON_OBS_GAP};
      bins uplink = {`HDFE_REASON_UPLINK};
      bins reset = {`HDFE_REASON_RESET};
      bins label = {`HDFE_REASON_LABEL};
    }
  endgroup

  discard_cg discard = new;

  // observation corner cases
  logic             running;
  logic [NUM_ANT-1:0] observed;
  logic [NUM_ANT-1:0] enabled;

  assign running = obs_status[0];

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      observed[a] = running && capture_ant == a;
      enabled[a]  = obs_ant_ctrl[32*a+`HDFE_OBS_EN_BIT];
    end
  end

  bank_swap_during_capture :
  cover property (@(posedge clk) rst_n && |(observed & land_flip));

  muted_antenna_observed :
  cover property (@(posedge clk) rst_n && |(observed & out_quiet));

  muted_antenna_skipped :
  cover property (@(posedge clk) rst_n && capture_start && |(enabled & out_quiet) &&
      !out_quiet[sched_ant_sel]);

  // resets alone in mid-traffic
  // A reset counts as alone when no other reset is asserted in any of its
  // cycles, and as in mid-traffic when a stream it stops was valid in its
  // first cycle. A path reset needs its own antenna's stream.
  logic               rst_q;
  logic               engine_q;
  logic [NUM_ANT-1:0] path_q;
  logic               hw_busy_reg;
  logic               engine_ok_reg;
  logic [NUM_ANT-1:0] path_ok_reg;
  logic               apb_start;
  logic               axi_access;

  assign apb_start  = psel && !penable;
  assign axi_access = awvalid || wvalid || arvalid;

  always_ff @(posedge clk) begin
    rst_q    <= rst_n;
    engine_q <= engine_rst_n;
    path_q   <= path_rst_n;

    if (rst_q && !rst_n) hw_busy_reg <= |tx_tvalid || obs_tvalid;

    if (engine_q && !engine_rst_n) engine_ok_reg <= rst_n && &path_rst_n &&
        (|tx_tvalid || obs_tvalid || running || processing);
    else if (!engine_rst_n && !(rst_n && &path_rst_n)) engine_ok_reg <= 1'b0;

    for (int a = 0; a < NUM_ANT; a++) begin
      if (path_q[a] && !path_rst_n[a]) path_ok_reg[a] <= rst_n && engine_rst_n && tx_tvalid[a] &&
          ((path_rst_n | (NUM_ANT'(1) << a)) == {NUM_ANT{1'b1}});
      else if (!path_rst_n[a] && !(rst_n && engine_rst_n &&
               (path_rst_n | (NUM_ANT'(1) << a)) == {NUM_ANT{1'b1}}))
        path_ok_reg[a] <= 1'b0;
    end
  end

  logic               hw_release;
  logic               engine_release;
  logic               path_release;

  assign hw_release     = !rst_q && rst_n && hw_busy_reg;
  assign engine_release = rst_n && !engine_q && engine_rst_n && engine_ok_reg;
  assign path_release   = rst_n && |(~path_q & path_rst_n & path_ok_reg);

  hardware_reset_then_apb :
  cover property (@(posedge clk) hw_release && apb_start);

  hardware_reset_then_axi :
  cover property (@(posedge clk) hw_release && axi_access);

  path_reset_then_apb :
  cover property (@(posedge clk) path_release && apb_start);

  path_reset_then_axi :
  cover property (@(posedge clk) path_release && axi_access);

  engine_reset_then_apb :
  cover property (@(posedge clk) engine_release && apb_start);

  engine_reset_then_axi :
  cover property (@(posedge clk) engine_release && axi_access);

endmodule

bind hdfe_commit_engine hdfe_cover_commit u_cover_commit (
    .clk              (clk),
    .rst_n            (rst_n),
    .sw_land          (sw_land),
    .sw_mode_reg      (sw_mode_reg),
    .sw_flip_reg      (sw_flip_reg),
    .eng_land         (eng_land),
    .eng_refuse       (eng_refuse),
    .reject           (reject),
    .time_jump        (time_jump),
    .time_count       (time_count),
    .time_expected_reg(time_expected_reg),
    .tag_new_reg      (tag_new_reg),
    .lead_ok          (lead_ok),
    .tag_reached      (tag_reached),
    .hold_landing     (hold_landing)
);

bind hdfe_out_ovp hdfe_cover_ovp u_cover_ovp (
    .clk           (clk),
    .rst_n         (rst_n),
    .ev_overpower  (ev_overpower),
    .tok_at_compare(tok_reg[TOK_STAGES])
);

bind hdfe_cfr_stage hdfe_cover_cfr u_cover_cfr (
    .clk  (clk),
    .rst_n(rst_n),
    .miss (miss)
);

bind hdfe_solver hdfe_cover_solver u_cover_solver (
    .clk    (clk),
    .rst_n  (rst_n),
    .done   (done),
    .refused(refused),
    .reason (reason)
);

bind hdfe_adapt_ctrl_ant hdfe_cover_iter u_cover_iter (
    .clk             (clk),
    .rst_n           (rst_n),
    .active          (active),
    .halt_now        (halt_now),
    .halt_reason     (halt_reason),
    .take_rollback   (take_rollback),
    .in_undo         (in_undo),
    .eng_flip_refused(eng_flip_refused),
    .undo_landed     (undo_landed)
);

bind hdfe_top hdfe_cover_top #(
    .NUM_ANT(NUM_ANT)
) u_cover_top (
    .clk           (clk),
    .rst_n         (rst_n),
    .path_rst_n    (path_rst_n),
    .engine_rst_n  (engine_rst_n),
    .psel          (s_apb_psel),
    .penable       (s_apb_penable),
    .awvalid       (s_axi_awvalid),
    .wvalid        (s_axi_wvalid),
    .arvalid       (s_axi_arvalid),
    .tx_tvalid     (s_axis_tx_tvalid),
    .obs_tvalid    (s_axis_obs_tvalid),
    .processing    (processing),
    .ev_cap_discard(ev_cap_discard),
    .cap_reason    (cap_reason),
    .obs_status    (obs_status),
    .capture_ant   (capture_ant),
    .capture_start (capture_start),
    .sched_ant_sel (sched_ant_sel),
    .land_flip     (land_flip),
    .out_quiet     (out_quiet),
    .obs_ant_ctrl  (obs_ant_ctrl)
);
