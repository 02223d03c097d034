module hdfe_commit_check (
    input logic        clk,
    input logic        rst_n,
    input logic        path_rst_n,
    input logic        path_live_reg,
    input logic        req_valid,
    input logic [ 1:0] req_mode,
    input logic        req_flip,
    input logic        req_cancel,
    input logic        accept,
    input logic        exit_tok,
    input logic        exit_flip,
    input logic        land_tok,
    input logic        land_flip,
    input logic        land_copy,
    input logic        act_bank,
    input logic        eng_owner,
    input logic        sw_busy,
    input logic        sw_flip_busy,
    input logic        lut_busy,
    input logic [31:0] epoch,
    input logic        ev_reject,
    input logic        eng_flip_done,
    input logic        eng_flip_refused,
    input logic        sw_pending_reg,
    input logic [ 1:0] sw_mode_reg,
    input logic        sw_flip_reg,
    input logic        sw_flight_reg,
    input logic        eng_pending_reg,
    input logic        eng_flight_reg,
    input logic [63:0] tag_reg,
    input logic        sw_drop
);

  logic path_fall;
  logic epoch_step;

  assign path_fall  = path_live_reg & ~path_rst_n;
  assign epoch_step = land_tok | eng_flip_done | path_fall;

  // forced token tracker
  // The first sample accepted after a reset is the forced one, and the first
  // token to leave after it is its own because the path keeps order.
  logic forced_wait_reg;
  logic forced_flight_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !path_rst_n) begin
      forced_wait_reg   <= 1'b1;
      forced_flight_reg <= 1'b0;
    end else begin
      if (accept) forced_wait_reg <= 1'b0;
      if (accept && forced_wait_reg) forced_flight_reg <= 1'b1;
      else if (exit_tok) forced_flight_reg <= 1'b0;
    end
  end

  // landing
  land_needs_accept :
  assert property (@(posedge clk) disable iff (!rst_n) (land_tok | land_flip) |-> accept);

  land_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) land_tok |-> sw_pending_reg && land_copy);

  one_landing_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) land_tok |=> !sw_pending_reg && sw_flight_reg);

  reject_never_lands :
  assert property (@(posedge clk) disable iff (!rst_n) ev_reject |-> !land_tok);

  nothing_after_reject :
  assert property (@(posedge clk) disable iff (!rst_n) ev_reject |=> !sw_pending_reg);

  no_landing_behind_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      forced_flight_reg |-> !land_tok && !land_flip && !eng_flip_done);

  nothing_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) sw_drop |-> !land_tok ##1 !sw_pending_reg);

  // busy
  busy_blocks_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && sw_busy |=> sw_mode_reg == $past(
      sw_mode_reg
  ) && sw_flip_reg == $past(
      sw_flip_reg
  ) && tag_reg == $past(
      tag_reg
  ));

  pending_starts_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !sw_pending_reg ##1 sw_pending_reg |-> !$past(
      sw_flight_reg
  ) && $past(
      req_valid
  ));

  request_not_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_valid && req_cancel));

  request_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_mode != 2'd3);

  // flights end at an exit or a path reset
  sw_flight_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_flight_reg && !exit_tok && !exit_flip && !path_fall |=> sw_flight_reg);

  eng_flight_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_flight_reg && !exit_flip && !path_fall |=> eng_flight_reg);

  // epoch
  epoch_steps :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_step |=> epoch == $past(
      epoch
  ) + 32'd1);

  epoch_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !epoch_step |=> epoch == $past(epoch));

  single_epoch_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {land_tok, eng_flip_done, path_fall}
  ));

  // bank select
  bank_toggles_on_flip :
  assert property (@(posedge clk) disable iff (!rst_n) land_flip |=> act_bank != $past(act_bank));

  bank_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !land_flip |=> act_bank == $past(act_bank));

  // ownership
  no_sw_flip_under_engine :
  assert property (@(posedge clk) disable iff (!rst_n) land_tok && sw_flip_reg |-> !eng_owner);

  no_sw_flip_request_under_engine :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_flip |-> !eng_owner);

  owner_waits_for_sw_flip :
  assert property (@(posedge clk) disable iff (!rst_n) !eng_owner ##1 eng_owner |-> !$past(
      sw_flip_busy
  ) && !$past(
      req_valid && req_flip
  ));

  owner_excludes_sw_flip :
  assert property (@(posedge clk) disable iff (!rst_n) eng_owner |-> !sw_flip_busy);

  // flips wait while the lut port writes
  no_sw_flip_request_while_lut_writes :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_flip |-> !lut_busy);

  no_engine_flip_while_lut_writes :
  assert property (@(posedge clk) disable iff (!rst_n) eng_flip_done |-> !lut_busy);

  engine_flip_needs_owner :
  assert property (@(posedge clk) disable iff (!rst_n) eng_flip_done |-> eng_owner && !land_tok);

  engine_pending_needs_owner :
  assert property (@(posedge clk) disable iff (!rst_n) eng_pending_reg || eng_flight_reg |-> eng_owner);

  engine_flip_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_pending_reg && accept |-> eng_flip_done || eng_flip_refused);

  engine_flip_lands_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_flip_done |=> !eng_pending_reg && eng_flight_reg);

endmodule

bind hdfe_commit_engine hdfe_commit_check u_commit_check (
    .clk(clk),
    .rst_n(rst_n),
    .path_rst_n(path_rst_n),
    .path_live_reg(path_live_reg),
    .req_valid(req_valid),
    .req_mode(req_mode),
    .req_flip(req_flip),
    .req_cancel(req_cancel),
    .accept(accept),
    .exit_tok(exit_tok),
    .exit_flip(exit_flip),
    .land_tok(land_tok),
    .land_flip(land_flip),
    .land_copy(land_copy),
    .act_bank(act_bank),
    .eng_owner(eng_owner),
    .sw_busy(sw_busy),
    .sw_flip_busy(sw_flip_busy),
    .lut_busy(lut_busy),
    .epoch(epoch),
    .ev_reject(ev_reject),
    .eng_flip_done(eng_flip_done),
    .eng_flip_refused(eng_flip_refused),
    .sw_pending_reg(sw_pending_reg),
    .sw_mode_reg(sw_mode_reg),
    .sw_flip_reg(sw_flip_reg),
    .sw_flight_reg(sw_flight_reg),
    .eng_pending_reg(eng_pending_reg),
    .eng_flight_reg(eng_flight_reg),
    .tag_reg(tag_reg),
    .sw_drop(sw_drop)
);
