`include "hdfe_defs.vh"

module hdfe_out_check (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   adv,
    // only the OUT_CTRL and OUT_RAMP words are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`HDFE_GRP_W-1:0] act_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ `HDFE_SB_W-1:0] s_sb,
    input logic [`HDFE_DAC_W-1:0] m_axis_tdata,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic                   room_q,
    input logic                   exit_tok,
    input logic                   exit_flip,
    input logic                   out_quiet,
    // only the token and force bits matter to the ramp
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ `HDFE_SB_W-1:0] ramp_in_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   mute_reg,
    input logic [           32:0] gain_early_reg,
    input logic [           32:0] gain_late_reg,
    input logic [           32:0] step,
    input logic                   step_ready,
    input logic [`HDFE_DAC_W-1:0] push_data,
    input logic                   fire,
    input logic                   fault,
    input logic                   shut_reg,
    input logic                   window_end
);

  localparam int LATENCY = 7;
  localparam int RAMP_TAIL = 3;
  localparam int DEPTH = 4;
  localparam logic [32:0] UNITY = 33'h1_0000_0000;
  localparam int FIRE_STAGE = 5;
  localparam int SHUT_START = 2 * `HDFE_OVP_SHUT_DELAY;
  localparam int SHUT_SAMPLES = 32;
  localparam int ZERO_PAIR = 32;

  logic pop;
  logic act_mute;
  logic [15:0] act_len;
  logic ramp_token;
  logic ramp_forced;
  logic [15:0] ramp_len;

  assign pop         = m_axis_tvalid && m_axis_tready;
  assign act_mute    = act_grp[`HDFE_GRP_OUT_CTRL*32+`HDFE_OUT_MUTE_BIT];
  assign act_len     = act_grp[`HDFE_GRP_OUT_RAMP*32+:16];
  assign ramp_token  = adv && ramp_in_sb[`HDFE_SB_TOK];
  assign ramp_forced = ramp_in_sb[`HDFE_SB_FORCE];
  assign ramp_len    = (act_len == 16'd0) ? 16'd1 : act_len;

  // egress occupancy and order
  logic [2:0] fill;
  logic [`HDFE_DAC_W-1:0] queue[DEPTH];
  logic [1:0] head;
  logic [1:0] tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      head <= '0;
      tail <= '0;
    end else begin
      fill <= fill + 3'(adv) - 3'(pop);
      if (adv) begin
        queue[tail] <= push_data;
        tail <= tail + 2'd1;
      end
      if (pop) head <= head + 2'd1;
    end
  end

  // sideband seen at the input, LATENCY advances back
  logic [`HDFE_SB_W-1:0] sb_pipe[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) sb_pipe[i] <= '0;
    end else if (adv) begin
      sb_pipe[0] <= s_sb;
      for (int i = 1; i < LATENCY; i++) sb_pipe[i] <= sb_pipe[i-1];
    end
  end

  // pairs that must leave as zero: before the first unmute, or at zero gain
  logic unmuted;
  logic [RAMP_TAIL-1:0] zero_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unmuted   <= 1'b0;
      zero_pipe <= '1;
    end else if (adv) begin
      if (ramp_token && !ramp_forced && !act_mute) unmuted <= 1'b1;
      zero_pipe <= {zero_pipe[RAMP_TAIL-2:0], (gain_early_reg == '0) && (gain_late_reg == '0)};
    end
  end

  // egress handshake
  valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid)
  else $error("tvalid high after reset");

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ))
  else $error("egress beat dropped or changed before tready");

  valid_means_filled :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (fill != 3'd0))
  else $error("tvalid does not match the buffer fill");

  push_finds_room :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> room_q && fill < 3'(DEPTH))
  else $error("egress write without room");

  room_matches_fill :
  assert property (@(posedge clk) disable iff (!rst_n) room_q |-> fill < 3'(DEPTH))
  else $error("room_q high with a full buffer");

  data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> m_axis_tdata == queue[head])
  else $error("egress beat out of order");

  // exit pulses
  exit_tok_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      exit_tok == (adv && sb_pipe[LATENCY-1][`HDFE_SB_TOK]))
  else $error("exit_tok out of step with the token");

  exit_flip_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      exit_flip == (adv && sb_pipe[LATENCY-1][`HDFE_SB_FLIP]))
  else $error("exit_flip out of step with the flip bit");

  // mute rules
  muted_after_reset :
  assert property (@(posedge clk) !rst_n |=> mute_reg && gain_late_reg == '0 && out_quiet)
  else $error("output not muted after reset");

  forced_token_keeps_mute :
  assert property (@(posedge clk) disable iff (!rst_n)
      ramp_token && ramp_forced && mute_reg |=> mute_reg)
  else $error("forced token cleared the mute");

  mute_changes_on_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ramp_token && !(adv && shut_reg) |=> $stable(
      mute_reg
  ))
  else $error("mute changed without a token or a shutdown");

  silent_until_unmuted :
  assert property (@(posedge clk) disable iff (!rst_n) adv && !unmuted |-> push_data == '0)
  else $error("nonzero output before the first unmute");

  silent_at_zero_gain :
  assert property (@(posedge clk) disable iff (!rst_n)
      adv && zero_pipe[RAMP_TAIL-1] |-> push_data == '0)
  else $error("nonzero output at zero gain");

  gain_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_early_reg <= UNITY && gain_late_reg <= UNITY)
  else $error("ramp gain above unity");

  quiet_matches_ramp :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_quiet == (mute_reg || gain_late_reg != UNITY || fault))
  else $error("out_quiet does not match the ramp state");

  // overpower shutdown: pair offsets from the firing pair, tracked until the
  // antenna is unmuted again
  logic tracking;
  int   offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      offset   <= 0;
    end else if (fire && !tracking) begin
      tracking <= 1'b1;
      offset   <= FIRE_STAGE + 1;
    end else if (tracking && adv && !mute_reg && !shut_reg && !fault) begin
      tracking <= 1'b0;
    end else if (tracking && adv) begin
      offset <= offset + 1;
    end
  end

  function automatic logic within_envelope(input logic [`HDFE_DAC_W-1:0] pair, input int first);
    int   bound;
    logic fits;
    fits = 1'b1;
    for (int part = 0; part < 4; part++) begin
      int sample = first + part / 2;
      int value = int'($signed(pair[16*part+:16]));
      bound = (sample < SHUT_START) ? 32768 :
          32768 - (32768 / SHUT_SAMPLES) * (sample - SHUT_START + 1);
      if (bound < 0) bound = 0;
      if (value > bound || -value > bound) fits = 1'b0;
    end
    return fits;
  endfunction

  shutdown_under_envelope :
  assert property (@(posedge clk) disable iff (!rst_n) adv && tracking && !fire |-> within_envelope(
      push_data, 2 * offset
  ))
  else $error("output above the shutdown envelope");

  shutdown_reaches_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      adv && tracking && offset >= ZERO_PAIR |-> push_data == '0)
  else $error("output not zero 64 samples after an overpower fire");

  no_unmute_under_fault :
  assert property (@(posedge clk) disable iff (!rst_n) fault |=> !$fell(mute_reg))
  else $error("unmuted while the overpower fault was set");

  shut_with_fault :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> fault && shut_reg)
  else $error("overpower fire did not latch the fault and the shut state");

  // meter state kept through a path reset
  no_window_end_in_reset :
  assert property (@(posedge clk) !rst_n |-> !window_end)
  else $error("meter window ended in a path reset");

  // ramp step
  step_ready_at_token :
  assert property (@(posedge clk) disable iff (!rst_n) ramp_token |-> step_ready)
  else $error("token reached the ramp before its step was formed");

  step_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      ramp_token |-> (64'(step) * 64'(ramp_len) >= 64'(UNITY))
      && (64'(step) * 64'(ramp_len - 16'd1) < 64'(UNITY)))
  else $error("ramp step does not give the committed length");

endmodule

bind hdfe_tx_output hdfe_out_check u_out_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .adv           (adv),
    .act_grp       (act_grp),
    .s_sb          (s_sb),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .room_q        (room_q),
    .exit_tok      (exit_tok),
    .exit_flip     (exit_flip),
    .out_quiet     (out_quiet),
    .ramp_in_sb    (trim_sb),
    .mute_reg      (u_ramp.mute_reg),
    .gain_early_reg(u_ramp.gain_early_reg),
    .gain_late_reg (u_ramp.gain_late_reg),
    .step          (ramp_step),
    .step_ready    (ramp_step_ready),
    .push_data     (ramp_data),
    .fire          (ovp_fire),
    .fault         (fault),
    .shut_reg      (u_ramp.shut_reg),
    .window_end    (u_meter.window_end)
);
