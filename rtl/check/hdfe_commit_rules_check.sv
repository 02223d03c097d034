`include "hdfe_defs.vh"

module hdfe_commit_rules_check (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    path_rst_n,
    input logic [`HDFE_TIME_W-1:0] time_count,
    input logic                    req_valid,
    input logic [`HDFE_MODE_W-1:0] req_mode,
    input logic                    req_flip,
    input logic [`HDFE_TIME_W-1:0] req_tag,
    input logic                    adapt_en_req,
    input logic                    eng_idle,
    input logic                    eng_flip_req,
    input logic [            31:0] eng_flip_epoch,
    input logic                    eng_flip_bank,
    input logic                    eng_flip_done,
    input logic                    eng_flip_refused,
    input logic                    accept,
    input logic                    accept_sos,
    input logic                    land_tok,
    input logic                    land_flip,
    input logic                    land_copy,
    input logic                    exit_tok,
    input logic                    exit_flip,
    input logic                    act_bank,
    input logic                    eng_owner,
    input logic                    sw_busy,
    input logic                    sw_flip_busy,
    input logic [            31:0] epoch,
    input logic [            31:0] commit_status,
    input logic                    ev_reject,
    input logic [`HDFE_TIME_W-1:0] time_expected_reg,
    input logic                    path_live_reg,
    input logic                    force_pending_reg,
    input logic                    force_flight_reg,
    input logic                    tag_new_reg,
    input logic [`HDFE_TIME_W-1:0] tag_reg,
    input logic                    sw_flip_reg,
    input logic                    sw_flight_flip_reg,
    input logic [            31:0] eng_epoch_reg,
    input logic                    eng_bank_reg
);

  localparam int TIME_W = `HDFE_TIME_W;
  localparam int QUEUE = 3;
  localparam logic [TIME_W:0] LEAD = `HDFE_TAG_LEAD;

  logic                    pending;
  logic                    flight;
  logic                    eng_pending;
  logic                    eng_flight;
  logic [`HDFE_MODE_W-1:0] mode;
  logic                    tag_armed;

  assign pending     = commit_status[`HDFE_CS_PENDING_BIT];
  assign flight      = commit_status[`HDFE_CS_FLIGHT_BIT];
  assign eng_pending = commit_status[`HDFE_CS_EPEND_BIT];
  assign eng_flight  = commit_status[`HDFE_CS_EFLIGHT_BIT];
  assign mode        = commit_status[`HDFE_CS_MODE_LSB+:`HDFE_MODE_W];
  assign tag_armed   = pending && (mode == `HDFE_MODE_TAG);

  // marked samples in the path, oldest first
  logic [QUEUE-1:0] q_forced;
  logic [QUEUE-1:0] q_flip;
  logic [QUEUE-1:0] q_sw;
  logic [QUEUE-1:0] q_eng;
  logic [      1:0] q_count;
  logic             forced_wait;
  logic             overflow;
  logic             forced_now;
  logic             mark_now;
  logic             pop;
  logic [      1:0] base;
  logic [QUEUE-1:0] q_valid;

  assign forced_now = accept && forced_wait;
  assign mark_now = forced_now || land_tok || land_flip;
  assign pop = (exit_tok || exit_flip) && (q_count != 2'd0);
  assign base = q_count - {1'b0, pop};
  assign q_valid = QUEUE'((1 << q_count) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || !path_rst_n) begin
      q_count     <= 2'd0;
      q_forced    <= '0;
      q_flip      <= '0;
      q_sw        <= '0;
      q_eng       <= '0;
      forced_wait <= 1'b1;
    end else begin
      if (accept) forced_wait <= 1'b0;
      if (pop) begin
        q_forced <= q_forced >> 1;
        q_flip   <= q_flip >> 1;
        q_sw     <= q_sw >> 1;
        q_eng    <= q_eng >> 1;
      end
      if (mark_now && int'(base) < QUEUE) begin
        q_forced[base] <= forced_now;
        q_flip[base]   <= land_flip;
        q_sw[base]     <= land_tok;
        q_eng[base]    <= eng_flip_done;
      end
      q_count <= (mark_now && int'(base) < QUEUE) ? base + 2'd1 : base;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) overflow <= 1'b0;
    else if (mark_now && int'(q_count) == QUEUE && !pop) overflow <= 1'b1;
  end

  logic forced_flight;
  logic sw_in_path;
  logic eng_in_path;

  assign forced_flight = |(q_forced & q_valid);
  assign sw_in_path = |(q_sw & q_valid);
  assign eng_in_path = |(q_eng & q_valid);

  // request records
  logic                    sw_take;
  logic                    eng_take;
  logic [      TIME_W:0] take_lead;
  logic                    lead_bad;
  logic                    rec_flip;
  logic [    TIME_W-1:0] rec_tag;
  logic                    rec_landed;
  logic                    rec_jumped;
  logic [            31:0] rec_epoch;
  logic                    rec_bank;
  logic                    started;
  logic [    TIME_W-1:0] past_time;
  logic                    past_path_rst_n;
  logic                    past_take;
  logic                    past_take_tag;
  logic                    time_step;
  logic                    tag_due;
  logic                    path_fall;

  assign sw_take = req_valid && !sw_busy;
  assign eng_take = eng_flip_req && !eng_flip_refused;
  assign take_lead = {1'b0, req_tag} - {1'b0, time_count};
  assign lead_bad = take_lead[TIME_W] || (take_lead < LEAD);
  assign time_step = time_count == past_time + 1'b1;
  assign tag_due = time_count >= rec_tag;
  assign path_fall = past_path_rst_n && !path_rst_n;

  always_ff @(posedge clk) begin
    started <= rst_n;
    past_time <= time_count;
    past_path_rst_n <= rst_n ? path_rst_n : 1'b0;
    past_take <= sw_take;
    past_take_tag <= sw_take && (req_mode == `HDFE_MODE_TAG);
    if (sw_take) begin
      rec_flip <= req_flip;
      rec_tag  <= req_tag;
    end
    if (!rst_n || sw_take) rec_landed <= 1'b0;
    else if (land_tok) rec_landed <= 1'b1;
    if (!rst_n || sw_take) rec_jumped <= 1'b0;
    else if (pending && !time_step) rec_jumped <= 1'b1;
    if (eng_take) begin
      rec_epoch <= eng_flip_epoch;
      rec_bank  <= eng_flip_bank;
    end
  end

  logic sw_eligible;
  logic eng_stale;
  logic grab_allowed;

  assign sw_eligible = pending && path_rst_n && accept && !forced_flight && !past_take &&
      ((mode == `HDFE_MODE_SAMPLE) || ((mode == `HDFE_MODE_SYMBOL) && accept_sos) ||
       ((mode == `HDFE_MODE_TAG) && tag_due && time_step && !rec_jumped));
  assign eng_stale = (rec_epoch != epoch) || (rec_bank != act_bank);
  assign grab_allowed = !eng_owner && adapt_en_req && eng_idle && !sw_flip_busy &&
      !(req_valid && req_flip && !sw_busy);

  // environment
  accept_first_reset_cycle_only :
  assert property (@(posedge clk) disable iff (!rst_n) !path_rst_n && !path_fall |-> !accept);

  // landing
  rule_copy_with_token :
  assert property (@(posedge clk) disable iff (!rst_n) land_copy == land_tok);

  rule_token_carries_flip :
  assert property (@(posedge clk) disable iff (!rst_n) started && land_tok |-> land_flip == rec_flip);

  rule_land_once :
  assert property (@(posedge clk) disable iff (!rst_n) started && land_tok |-> !rec_landed);

  rule_eng_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) eng_flip_done |-> accept);

  // tags
  rule_tag_lands_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && land_tok && mode == `HDFE_MODE_TAG |-> tag_due && time_step && !rec_jumped);

  rule_tag_lead_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_take && req_mode == `HDFE_MODE_TAG && lead_bad |=> ev_reject || path_fall);

  rule_tag_lead_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_take && req_mode == `HDFE_MODE_TAG && !lead_bad |=> !time_step || ev_reject == 1'b0);

  rule_tag_jump_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && tag_armed && !time_step && !path_fall |-> ev_reject);

  rule_reject_only_tag :
  assert property (@(posedge clk) disable iff (!rst_n) ev_reject |-> tag_armed);

  // one software commit and one engine flip at a time
  rule_pending_or_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(pending && flight));

  rule_eng_pending_or_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_pending && eng_flight));

  rule_busy_bits :
  assert property (@(posedge clk) disable iff (!rst_n) sw_busy == (pending || flight));

  rule_flight_tracks_token :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> flight == sw_in_path);

  rule_eng_flight_tracks_flip :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> eng_flight == eng_in_path);

  rule_path_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  // landing when due, never behind the forced token
  rule_sw_lands_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) started && sw_eligible |-> land_tok);

  rule_tag_behind_forced_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && tag_armed && forced_flight && tag_due && time_step && !rec_jumped && !past_take &&
      !path_fall |-> ev_reject);

  rule_nothing_behind_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      forced_flight |-> !land_tok && !land_flip && !eng_flip_done);

  // engine flips
  rule_eng_done_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_flip_done |-> eng_pending && !eng_stale && eng_owner && !land_tok);

  rule_eng_stale_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_pending && accept && eng_stale |-> eng_flip_refused && !eng_flip_done);

  // ownership
  rule_owner_grab :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !eng_owner |=> eng_owner == $past(grab_allowed));

  rule_owner_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && eng_owner |=> !eng_owner == $past(!adapt_en_req && !eng_flight));

  rule_owner_release_refuses :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_owner && !adapt_en_req && !eng_flight && eng_pending |-> eng_flip_refused);

  // register lemmas that close the formal induction
  lemma_time :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> time_expected_reg == past_time + 1'b1);

  lemma_live :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> path_live_reg == past_path_rst_n);

  lemma_force_wait :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> force_pending_reg == forced_wait);

  lemma_force_flight :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> force_flight_reg == forced_flight);

  lemma_tag_new :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> tag_new_reg == past_take_tag);

  lemma_tag :
  assert property (@(posedge clk) disable iff (!rst_n) started && tag_armed |-> tag_reg == rec_tag);

  lemma_flip :
  assert property (@(posedge clk) disable iff (!rst_n) started && pending |-> sw_flip_reg == rec_flip);

  lemma_flight_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && flight |-> sw_flight_flip_reg == |(q_valid & q_sw & q_flip));

  lemma_eng_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && eng_pending |-> eng_epoch_reg == rec_epoch && eng_bank_reg == rec_bank);

  lemma_pending_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) started && pending |-> !rec_landed);

  lemma_armed_steady :
  assert property (@(posedge clk) disable iff (!rst_n) started && tag_armed |-> !rec_jumped);

endmodule

bind hdfe_commit_engine hdfe_commit_rules_check u_commit_rules_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .path_rst_n      (path_rst_n),
    .time_count      (time_count),
    .req_valid       (req_valid),
    .req_mode        (req_mode),
    .req_flip        (req_flip),
    .req_tag         (req_tag),
    .adapt_en_req    (adapt_en_req),
    .eng_idle        (eng_idle),
    .eng_flip_req    (eng_flip_req),
    .eng_flip_epoch  (eng_flip_epoch),
    .eng_flip_bank   (eng_flip_bank),
    .eng_flip_done   (eng_flip_done),
    .eng_flip_refused(eng_flip_refused),
    .accept          (accept),
    .accept_sos      (accept_sos),
    .land_tok        (land_tok),
    .land_flip       (land_flip),
    .land_copy       (land_copy),
    .exit_tok        (exit_tok),
    .exit_flip       (exit_flip),
    .act_bank        (act_bank),
    .eng_owner       (eng_owner),
    .sw_busy         (sw_busy),
    .sw_flip_busy    (sw_flip_busy),
    .epoch           (epoch),
    .commit_status   (commit_status),
    .ev_reject       (ev_reject),
    .time_expected_reg (time_expected_reg),
    .path_live_reg     (path_live_reg),
    .force_pending_reg (force_pending_reg),
    .force_flight_reg  (force_flight_reg),
    .tag_new_reg       (tag_new_reg),
    .tag_reg           (tag_reg),
    .sw_flip_reg       (sw_flip_reg),
    .sw_flight_flip_reg(sw_flight_flip_reg),
    .eng_epoch_reg     (eng_epoch_reg),
    .eng_bank_reg      (eng_bank_reg)
);
