`include "hdfe_defs.vh"

module hdfe_commit_engine (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        path_rst_n,
    input  wire [    `HDFE_TIME_W-1:0] time_count,
    input  wire                        req_valid,
    input  wire [    `HDFE_MODE_W-1:0] req_mode,
    input  wire                        req_flip,
    input  wire [    `HDFE_TIME_W-1:0] req_tag,
    input  wire                        req_cancel,
    input  wire                        adapt_en_req,
    input  wire                        eng_idle,
    input  wire                        eng_flip_req,
    input  wire [                31:0] eng_flip_epoch,
    input  wire                        eng_flip_bank,
    output wire                        eng_flip_done,
    output wire                        eng_flip_refused,
    input  wire                        accept,
    input  wire                        accept_sos,
    output wire                        land_tok,
    output wire                        land_flip,
    input  wire                        exit_tok,
    input  wire                        exit_flip,
    input  wire                        lut_busy,
    output wire                        land_copy,
    output wire                        act_bank,
    output wire                        eng_owner,
    output wire                        sw_busy,
    output wire                        sw_flip_busy,
    output wire [                31:0] epoch,
    output wire [`HDFE_APB_DATA_W-1:0] commit_status,
    output wire                        ev_reject,
    output wire                        ev_landed,
    output wire                        ev_flipref
);

  localparam HALF_W = `HDFE_TIME_W / 2;
  localparam EPOCH_W = 32;
  localparam [`HDFE_MODE_W-1:0] MODE_BAD = 2'd3;

  // software slot
  reg sw_pending_reg;
  reg sw_pending_next;
  reg [`HDFE_MODE_W-1:0] sw_mode_reg;
  reg [`HDFE_MODE_W-1:0] sw_mode_next;
  reg sw_flip_reg;
  reg sw_flip_next;
  reg sw_flight_reg;
  reg sw_flight_next;
  reg sw_flight_flip_reg;
  reg sw_flight_flip_next;
  reg [`HDFE_TIME_W-1:0] tag_reg;
  reg tag_new_reg;

  // tag compare pipeline
  reg [HALF_W-1:0] compare_lo_reg;
  reg compare_carry_reg;
  reg [HALF_W-1:0] compare_time_hi_reg;
  reg [HALF_W-1:0] compare_tag_hi_reg;
  reg reach_reg;
  reg [`HDFE_TIME_W-1:0] time_expected_reg;

  // engine slot
  reg eng_pending_reg;
  reg eng_pending_next;
  reg [EPOCH_W-1:0] eng_epoch_reg;
  reg eng_bank_reg;
  reg eng_flight_reg;
  reg eng_flight_next;

  // shared state
  reg owner_reg;
  reg owner_next;
  reg act_bank_reg;
  reg [EPOCH_W-1:0] epoch_reg;
  reg path_live_reg;
  reg force_pending_reg;
  reg force_pending_next;
  reg force_flight_reg;
  reg force_flight_next;
  reg [`HDFE_APB_DATA_W-1:0] status_word;

  // request intake
  wire path_fall = path_live_reg & ~path_rst_n;
  wire sw_busy_int = sw_pending_reg | sw_flight_reg;
  wire sw_flip_busy_int = (sw_pending_reg & sw_flip_reg) | (sw_flight_reg & sw_flight_flip_reg);
  wire sw_take = req_valid & ~sw_busy_int & (req_mode != MODE_BAD) &
      ~(req_flip & (owner_reg | lut_busy));
  wire [`HDFE_TIME_W-1:0] compare_tag = sw_take ? req_tag : tag_reg;

  // 64-bit time minus tag, low half this cycle and high half the next
  wire [        HALF_W:0] compare_lo_sum = {1'b0, time_count[HALF_W-1:0]} +
                                       {1'b0, ~compare_tag[HALF_W-1:0]} + {{HALF_W{1'b0}}, 1'b1};
  wire [        HALF_W:0] compare_hi_sum = {1'b0, compare_time_hi_reg} + {1'b1, ~compare_tag_hi_reg} +
                                       {{HALF_W{1'b0}}, compare_carry_reg};
  wire [`HDFE_TIME_W:0] compare_diff = {compare_hi_sum, compare_lo_reg};

  // The difference is two cycles old. With the time count stepping by one,
  // a difference of -2 or more means the tag is reached in this cycle.
  wire reach_now = ~compare_diff[`HDFE_TIME_W] | (&compare_diff[`HDFE_TIME_W:1]);
  wire lead_ok = compare_diff[`HDFE_TIME_W] & ~((&compare_diff[`HDFE_TIME_W:2]) & (|compare_diff[1:0]));

  // rejection and landing
  // The live time count reaches land_tok only through this equality, so a jump
  // in the landing cycle can still win over the landing.
  wire time_jump = time_count != time_expected_reg;
  wire tag_armed = sw_pending_reg & (sw_mode_reg == `HDFE_MODE_TAG);
  wire tag_reached = ~tag_new_reg & reach_reg & ~time_jump;

  // Nothing lands while the forced token of a path reset is in flight. A
  // later commit would change the active group before the forced token has
  // reloaded the later stages. A tag that comes due then is rejected, and
  // symbol and sample commits wait for the forced token to leave.
  wire hold_landing = force_flight_reg;
  wire                    reject = tag_armed & ~path_fall &
                                   (time_jump | (tag_new_reg & ~lead_ok) |
                                    (tag_reached & hold_landing));
  wire                    sw_due = sw_pending_reg & path_rst_n & ~hold_landing &
                                   ((sw_mode_reg == `HDFE_MODE_SAMPLE) |
                                    ((sw_mode_reg == `HDFE_MODE_SYMBOL) & accept_sos) |
                                    ((sw_mode_reg == `HDFE_MODE_TAG) & tag_reached));
  wire sw_land = accept & sw_due;
  wire sw_drop = req_cancel & sw_pending_reg & ~sw_land & ~reject;

  // engine flips
  // The LUT port checks a write against the banks only up to its mirror
  // write, so a software flip request is refused and an engine flip does not
  // land while the port holds a write.
  wire release_owner = owner_reg & ~adapt_en_req & ~eng_flight_reg;
  wire eng_match = (eng_epoch_reg == epoch_reg) & (eng_bank_reg == act_bank_reg);
  wire eng_try = accept & path_rst_n & eng_pending_reg & ~release_owner;
  wire eng_land = eng_try & eng_match & ~sw_land & ~hold_landing & ~lut_busy;
  wire eng_take = eng_flip_req & owner_reg & ~release_owner & ~eng_pending_reg & ~eng_flight_reg;
  wire                    eng_refuse = (eng_try & ~eng_land) |
                                       (eng_pending_reg & (release_owner | path_fall)) |
                                       (eng_flip_req & ~eng_take);

  // exits
  // The forced sample carries both marks. Because nothing else lands while it
  // is in flight, its flip bit ends an engine flight only when that flip
  // landed on the forced sample itself.
  wire exit_any = exit_tok | exit_flip;
  wire sw_exit = exit_tok;
  wire eng_exit = exit_flip & (~exit_tok | force_flight_reg);
  wire on_forced = accept & force_pending_reg;

  wire                    grab_owner = ~owner_reg & adapt_en_req & eng_idle & ~sw_flip_busy_int &
                                       ~(sw_take & req_flip);

  // software slot next state
  always @* begin
    sw_pending_next = sw_pending_reg;
    sw_mode_next = sw_mode_reg;
    sw_flip_next = sw_flip_reg;
    sw_flight_next = sw_flight_reg;
    sw_flight_flip_next = sw_flight_flip_reg;

    if (sw_exit) sw_flight_next = 1'b0;

    if (sw_land | reject | sw_drop) sw_pending_next = 1'b0;

    if (sw_land) begin
      sw_flight_next = 1'b1;
      sw_flight_flip_next = sw_flip_reg;
    end

    if (path_fall) begin
      sw_pending_next = 1'b0;
      sw_flight_next  = 1'b0;
    end

    if (sw_take) begin
      sw_pending_next = 1'b1;
      sw_mode_next = req_mode;
      sw_flip_next = req_flip;
    end
  end

  // engine slot next state
  always @* begin
    eng_pending_next = eng_pending_reg;
    eng_flight_next  = eng_flight_reg;

    if (eng_exit) eng_flight_next = 1'b0;

    if (eng_try | release_owner) eng_pending_next = 1'b0;

    if (eng_land) eng_flight_next = 1'b1;

    if (path_fall) begin
      eng_pending_next = 1'b0;
      eng_flight_next  = 1'b0;
    end

    if (eng_take) eng_pending_next = 1'b1;
  end

  // ownership and forced token
  always @* begin
    owner_next = owner_reg;
    if (grab_owner) owner_next = 1'b1;
    else if (release_owner) owner_next = 1'b0;

    force_pending_next = force_pending_reg & ~accept;
    force_flight_next  = (force_flight_reg & ~exit_any) | on_forced;
    if (~path_rst_n) begin
      force_pending_next = 1'b1;
      force_flight_next  = 1'b0;
    end
  end

  // control registers
  always @(posedge clk) begin
    if (~rst_n) begin
      sw_pending_reg <= 1'b0;
      sw_mode_reg <= `HDFE_MODE_TAG;
      sw_flip_reg <= 1'b0;
      sw_flight_reg <= 1'b0;
      sw_flight_flip_reg <= 1'b0;
      tag_new_reg <= 1'b0;
      eng_pending_reg <= 1'b0;
      eng_flight_reg <= 1'b0;
      owner_reg <= 1'b0;
      act_bank_reg <= 1'b0;
      epoch_reg <= {EPOCH_W{1'b0}};
      path_live_reg <= 1'b0;
      force_pending_reg <= 1'b1;
      force_flight_reg <= 1'b0;
    end else begin
      sw_pending_reg <= sw_pending_next;
      sw_mode_reg <= sw_mode_next;
      sw_flip_reg <= sw_flip_next;
      sw_flight_reg <= sw_flight_next;
      sw_flight_flip_reg <= sw_flight_flip_next;
      tag_new_reg <= sw_take & (req_mode == `HDFE_MODE_TAG);
      eng_pending_reg <= eng_pending_next;
      eng_flight_reg <= eng_flight_next;
      owner_reg <= owner_next;
      act_bank_reg <= act_bank_reg ^ ((sw_land & sw_flip_reg) | eng_land);
      if (sw_land | eng_land | path_fall) epoch_reg <= epoch_reg + 1'b1;
      path_live_reg <= path_rst_n;
      force_pending_reg <= force_pending_next;
      force_flight_reg <= force_flight_next;
    end
  end

  // request and compare data
  always @(posedge clk) begin
    if (sw_take) tag_reg <= req_tag;
    if (eng_take) begin
      eng_epoch_reg <= eng_flip_epoch;
      eng_bank_reg  <= eng_flip_bank;
    end
    compare_lo_reg <= compare_lo_sum[HALF_W-1:0];
    compare_carry_reg <= compare_lo_sum[HALF_W];
    compare_time_hi_reg <= time_count[`HDFE_TIME_W-1:HALF_W];
    compare_tag_hi_reg <= compare_tag[`HDFE_TIME_W-1:HALF_W];
    reach_reg <= reach_now;
    time_expected_reg <= time_count + 1'b1;
  end

  assign land_tok = sw_land;
  assign land_flip = (sw_land & sw_flip_reg) | eng_land;
  assign land_copy = sw_land;
  assign act_bank = act_bank_reg;
  assign eng_owner = owner_reg;
  assign sw_busy = sw_busy_int;
  assign sw_flip_busy = sw_flip_busy_int;
  assign epoch = epoch_reg;
  assign eng_flip_done = eng_land;
  assign eng_flip_refused = eng_refuse;
  assign ev_reject = reject;
  assign ev_landed = sw_land;
  assign ev_flipref = eng_refuse;

  always @* begin
    status_word = {`HDFE_APB_DATA_W{1'b0}};
    status_word[`HDFE_CS_PENDING_BIT] = sw_pending_reg;
    status_word[`HDFE_CS_FLIGHT_BIT] = sw_flight_reg;
    status_word[`HDFE_CS_EPEND_BIT] = eng_pending_reg;
    status_word[`HDFE_CS_EFLIGHT_BIT] = eng_flight_reg;
    status_word[`HDFE_CS_BANK_BIT] = act_bank_reg;
    status_word[`HDFE_CS_OWNER_BIT] = owner_reg;
    status_word[`HDFE_CS_FLIPPEND_BIT] = sw_flip_busy_int;
    if (sw_pending_reg) status_word[`HDFE_CS_MODE_LSB+:`HDFE_MODE_W] = sw_mode_reg;
  end

  assign commit_status = status_word;

endmodule
