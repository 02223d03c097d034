`include "hdfe_defs.vh"

module hdfe_commit_formal (
    input wire                    clk,
    input wire                    path_rst_n,
    input wire [`HDFE_TIME_W-1:0] time_count,
    input wire                    req_valid,
    input wire [`HDFE_MODE_W-1:0] req_mode,
    input wire                    req_flip,
    input wire [`HDFE_TIME_W-1:0] req_tag,
    input wire                    req_cancel,
    input wire                    adapt_en_req,
    input wire                    eng_idle,
    input wire                    eng_flip_req,
    input wire [            31:0] eng_flip_epoch,
    input wire                    eng_flip_bank,
    input wire                    accept,
    input wire                    sos,
    input wire                    exit_go,
    input wire                    lut_busy
);

  localparam integer TIME_W = `HDFE_TIME_W;
  localparam integer QUEUE = 3;
  localparam [TIME_W:0] LEAD = `HDFE_TAG_LEAD;

  // commit engine and its surroundings
  `include "hdfe_formal_env.svh"

  wire             forced_now = accept & forced_wait;
  wire             mark_now = forced_now | land_tok | land_flip;
  wire             pop = exit_go & path_rst_n & (q_count != 2'd0);

  always @* begin
    exit_tok  = pop & (q_tok[0] | q_forced[0]);
    exit_flip = pop & (q_flip[0] | q_forced[0]);
  end

  integer entry;
  reg [1:0] base;

  always @(posedge clk) begin
    if (!rst_n || !path_rst_n) begin
      q_count     <= 2'd0;
      q_tok       <= {QUEUE{1'b0}};
      q_flip      <= {QUEUE{1'b0}};
      q_forced    <= {QUEUE{1'b0}};
      q_sw        <= {QUEUE{1'b0}};
      q_eng       <= {QUEUE{1'b0}};
      forced_wait <= 1'b1;
    end else begin
      if (accept) forced_wait <= 1'b0;
      base = q_count - {1'b0, pop};
      if (pop) begin
        for (entry = 0; entry < QUEUE - 1; entry = entry + 1) begin
          q_tok[entry]    <= q_tok[entry+1];
          q_flip[entry]   <= q_flip[entry+1];
          q_forced[entry] <= q_forced[entry+1];
          q_sw[entry]     <= q_sw[entry+1];
          q_eng[entry]    <= q_eng[entry+1];
        end
        q_tok[QUEUE-1]    <= 1'b0;
        q_flip[QUEUE-1]   <= 1'b0;
        q_forced[QUEUE-1] <= 1'b0;
        q_sw[QUEUE-1]     <= 1'b0;
        q_eng[QUEUE-1]    <= 1'b0;
      end
      if (mark_now && base < QUEUE) begin
        q_tok[base]    <= land_tok;
        q_flip[base]   <= land_flip;
        q_forced[base] <= forced_now;
        q_sw[base]     <= land_tok;
        q_eng[base]    <= eng_flip_done;
      end
      if (mark_now && base < QUEUE) q_count <= base + 2'd1;
      else q_count <= base;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) overflow <= 1'b0;
    else if (mark_now && q_count == QUEUE && !pop) overflow <= 1'b1;
  end

  wire forced_flight = |(q_forced & ((1 << q_count) - 1));
  wire sw_in_path = |(q_sw & ((1 << q_count) - 1));
  wire eng_in_path = |(q_eng & ((1 << q_count) - 1));

  // request records
  wire sw_take = req_valid & ~sw_busy;
  wire eng_take = eng_flip_req & ~eng_flip_refused;
  wire [TIME_W:0] take_lead = {1'b0, req_tag} - {1'b0, time_count};
  wire lead_bad = take_lead[TIME_W] | (take_lead < LEAD);

  reg [`HDFE_MODE_W-1:0] rec_mode;
  reg rec_flip;
  reg [TIME_W-1:0] rec_tag;
  reg rec_landed;
  reg rec_jumped;
  reg [31:0] rec_epoch;
  reg rec_bank;

  // previous cycle
  reg past_valid;
  reg [TIME_W-1:0] past_time;
  reg past_path_rst_n;
  reg past_take;
  reg past_take_tag;
  reg past_lead_bad;
  reg past_busy_req;
  reg [`HDFE_MODE_W-1:0] past_mode;
  reg [31:0] past_epoch;
  reg past_epoch_step;
  reg past_bank;
  reg past_land_flip;
  reg past_owner;
  reg past_adapt_en;
  reg past_eng_idle;
  reg past_sw_flip_busy;
  reg past_flip_req;
  reg past_eng_pending;
  reg past_eng_flight;
  reg past_eng_refused;
  reg past_flight;
  reg past_exit_tok;
  reg past_exit_flip;

  wire path_fall = past_path_rst_n & ~path_rst_n;
  wire time_step = time_count == past_time + 1'b1;
  wire tag_due = {1'b0, time_count} >= {1'b0, rec_tag};

  // no sample is accepted while the path is in reset
  always @* if (!path_rst_n) assume (!accept);

  always @(posedge clk) begin
    past_valid <= rst_n;
    past_time <= time_count;
    past_path_rst_n <= rst_n ? path_rst_n : 1'b0;
    past_take <= sw_take;
    past_take_tag <= sw_take & (req_mode == `HDFE_MODE_TAG);
    past_lead_bad <= lead_bad;
    past_busy_req <= req_valid & sw_busy & pending;
    past_mode <= mode;
    past_epoch <= epoch;
    past_epoch_step <= land_tok | eng_flip_done | path_fall;
    past_bank <= act_bank;
    past_land_flip <= land_flip;
    past_owner <= eng_owner;
    past_adapt_en <= adapt_en_req;
    past_eng_idle <= eng_idle;
    past_sw_flip_busy <= sw_flip_busy;
    past_flip_req <= req_valid & req_flip & ~sw_busy;
    past_eng_pending <= eng_pending;
    past_eng_flight <= eng_flight;
    past_eng_refused <= eng_flip_refused;
    past_flight <= flight;
    past_exit_tok <= exit_tok;
    past_exit_flip <= exit_flip;

    if (sw_take) begin
      rec_mode <= req_mode;
      rec_flip <= req_flip;
      rec_tag <= req_tag;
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

  wire tag_armed = pending & (mode == `HDFE_MODE_TAG);
  wire sw_eligible = pending & path_rst_n & accept & ~forced_flight & ~past_take &
                     ((mode == `HDFE_MODE_SAMPLE) | ((mode == `HDFE_MODE_SYMBOL) & sos) |
                      ((mode == `HDFE_MODE_TAG) & tag_due & time_step & ~rec_jumped));
  wire eng_stale = (rec_epoch != epoch) | (rec_bank != act_bank);

  always @* begin
    if (past_valid && rst_n) begin
      // landing is all or nothing on one accepted sample
      land_on_accept: assert (!(land_tok || land_flip || eng_flip_done) || accept);
      copy_with_token: assert (land_copy == land_tok);
      token_carries_flip: assert (!land_tok || (land_flip == rec_flip));
      land_once: assert (!land_tok || (pending && !rec_landed));
      epoch_counts: assert (epoch == past_epoch + {31'd0, past_epoch_step});
      bank_on_flip_only: assert (act_bank == (past_bank ^ past_land_flip));

      // tags
      tag_lands_due: assert (!(land_tok && mode == `HDFE_MODE_TAG) || (tag_due && !rec_jumped && time_step));
      tag_lead_rejected: assert (!(past_take_tag && past_lead_bad) || ev_reject || path_fall);
      tag_lead_armed: assert (!(past_take_tag && !past_lead_bad && time_step) || !ev_reject);
      tag_jump_rejected: assert (!(tag_armed && !time_step && !path_fall) || ev_reject);
      reject_not_landed: assert (!ev_reject || !land_tok);
      reject_only_tag: assert (!ev_reject || tag_armed);

      // one software commit at a time
      pending_or_flight: assert (!(pending && flight));
      eng_pending_or_flight: assert (!(eng_pending && eng_flight));
      busy_bits: assert (sw_busy == (pending || flight));
      busy_keeps_request: assert (!past_busy_req || !pending || mode == past_mode);
      flight_tracks_token: assert (flight == sw_in_path);
      eng_flight_tracks_flip: assert (eng_flight == eng_in_path);
      path_no_overflow: assert (!overflow);

      // landing when due
      sw_lands_when_due: assert (!sw_eligible || land_tok);
      nothing_behind_forced: assert (!forced_flight || !(land_tok || land_flip || eng_flip_done));
      tag_behind_forced_rejected: assert (!(tag_armed && forced_flight && tag_due && time_step && !rec_jumped && !past_take && !path_fall) || ev_reject);

      // engine flips
      eng_done_matches: assert (!eng_flip_done || (eng_pending && !eng_stale && eng_owner && !land_tok));
      eng_stale_refused: assert (!(eng_pending && accept && eng_stale) || (eng_flip_refused && !eng_flip_done));
      eng_answered: assert (!(eng_pending && accept) || eng_flip_done || eng_flip_refused);
      eng_needs_owner: assert (!(eng_pending || eng_flight) || eng_owner);
      eng_waits_for_lut: assert (!eng_flip_done || !lut_busy);

      // ownership
      owner_grab_rule: assert (!(!past_owner && eng_owner) || (past_adapt_en && past_eng_idle && !past_sw_flip_busy && !past_flip_req));
      owner_grab_taken: assert (!(!past_owner && past_adapt_en && past_eng_idle && !past_sw_flip_busy && !past_flip_req) || eng_owner);
      owner_release_rule: assert (!(past_owner && !eng_owner) || (!past_adapt_en && !past_eng_flight));
      owner_release_taken: assert (!(past_owner && !past_adapt_en && !past_eng_flight) || !eng_owner);
      owner_release_refuses: assert (!(past_owner && !past_adapt_en && !past_eng_flight && past_eng_pending) || past_eng_refused);
      owner_excludes_sw_flip: assert (!eng_owner || !sw_flip_busy);
    end
  end

  // reachability of the cases above
  always @* begin
    if (past_valid && rst_n) begin
      cover_tag_lands: cover (land_tok && mode == `HDFE_MODE_TAG && rec_flip);
      cover_symbol_lands: cover (land_tok && mode == `HDFE_MODE_SYMBOL);
      cover_jump_rejected: cover (ev_reject && time_step == 1'b0);
      cover_lead_rejected: cover (ev_reject && past_take_tag);
      cover_eng_lands: cover (eng_flip_done && flight);
      cover_eng_stale: cover (eng_flip_refused && eng_pending && accept && eng_stale);
      cover_forced_landing: cover (land_tok && forced_now);
      cover_owner_release: cover (past_owner && !eng_owner && past_eng_pending);
    end
  end

  // invariants that close the induction
  wire [QUEUE-1:0] q_valid = (1 << q_count) - 1;
  wire [1:0] sw_entries = {1'b0, q_sw[0] & q_valid[0]} + {1'b0, q_sw[1] & q_valid[1]} + {1'b0, q_sw[2] & q_valid[2]};
  wire [1:0] eng_entries = {1'b0, q_eng[0] & q_valid[0]} + {1'b0, q_eng[1] & q_valid[1]} + {1'b0, q_eng[2] & q_valid[2]};

  always @* begin
    if (past_valid && rst_n) begin
      inv_time: assert (u_commit.time_expected_reg == past_time + 1'b1);
      inv_live: assert (u_commit.path_live_reg == past_path_rst_n);
      inv_force_wait: assert (u_commit.force_pending_reg == forced_wait);
      inv_force_flight: assert (u_commit.force_flight_reg == forced_flight);
      inv_tag_new: assert (u_commit.tag_new_reg == past_take_tag);
      inv_tag: assert (!tag_armed || u_commit.tag_reg == rec_tag);
      inv_flip: assert (!pending || u_commit.sw_flip_reg == rec_flip);
      inv_eng_epoch: assert (!eng_pending || u_commit.eng_epoch_reg == rec_epoch);
      inv_eng_bank: assert (!eng_pending || u_commit.eng_bank_reg == rec_bank);
      inv_pending_fresh: assert (!pending || !rec_landed);
      inv_armed_steady: assert (!tag_armed || !rec_jumped);
      inv_queue_depth: assert (q_count <= 2'd2);
      inv_queue_sw: assert (sw_entries <= 2'd1);
      inv_queue_eng: assert (eng_entries <= 2'd1);
      inv_queue_forced: assert (!forced_flight || (q_count == 2'd1 && q_forced[0]));
      inv_queue_marks: assert ((q_valid & ~(q_sw | q_eng | q_forced)) == 0);
      inv_queue_eng_flip: assert ((q_valid & q_eng & ~(q_flip & ~q_tok)) == 0);
      inv_queue_sw_tok: assert ((q_valid & q_sw & ~q_tok) == 0);
      inv_queue_sw_flip: assert (!flight || u_commit.sw_flight_flip_reg == |(q_valid & q_sw & q_flip));
      inv_queue_no_wait: assert (!forced_wait || q_count == 2'd0);
      inv_queue_flip_owner: assert (!(|(q_valid & q_sw & q_flip)) || !eng_owner);
    end
  end

endmodule
