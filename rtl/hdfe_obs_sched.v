`include "hdfe_defs.vh"

module hdfe_obs_sched #(
    parameter NUM_ANT = 4
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire                                             hw_rst_n,
    input  wire [                         `HDFE_TIME_W-1:0] time_count,
    input  wire                                             slot_strobe,
    // the register words are wider than the fields used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                     31:0] obs_ctrl,
    input  wire                                             obs_single,
    input  wire [                                     15:0] obs_settle,
    input  wire [                                      5:0] tdd_slots,
    input  wire [                         `HDFE_TIME_W-1:0] tdd_t0,
    input  wire [`HDFE_DL_SLOTS*`HDFE_SYMBOLS_PER_SLOT-1:0] dl_pattern,
    input  wire [                           32*NUM_ANT-1:0] obs_ant_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   `HDFE_SB_W*NUM_ANT-1:0] cap_sb,
    input  wire [                              NUM_ANT-1:0] cap_valid,
    input  wire [                              NUM_ANT-1:0] accept_sos,
    input  wire [                              NUM_ANT-1:0] out_quiet,
    input  wire [                              NUM_ANT-1:0] path_rst_n,
    input  wire                                             capture_start,
    input  wire                                             capture_end,
    input  wire                                             capture_done,
    input  wire                                             buffer_full,
    output wire [                                      1:0] ant_sel,
    output wire                                             settling,
    output wire                                             armed,
    output wire                                             sym_dl,
    output wire                                             sym_other,
    output wire                                             aligned,
    output wire [                              NUM_ANT-1:0] label_lost,
    output wire                                             ev_label_lost
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SETTLE = 2'd1;
  localparam [1:0] ST_ARMED = 2'd2;
  localparam [1:0] ST_BUSY = 2'd3;
  localparam integer ANT_TOTAL = NUM_ANT;
  localparam [2:0] ANT_COUNT = ANT_TOTAL[2:0];
  localparam integer LAST_INDEX = NUM_ANT - 1;
  localparam [1:0] ANT_LAST = LAST_INDEX[1:0];
  localparam integer IDLE_W = $clog2(`HDFE_OBS_TAP_IDLE + 1);
  localparam [IDLE_W-1:0] IDLE_LIMIT = `HDFE_OBS_TAP_IDLE;

  // downlink pattern
  wire [NUM_ANT-1:0] tap_dl;
  wire [NUM_ANT-1:0] tap_other;

  hdfe_obs_tdd #(
      .NUM_ANT(NUM_ANT)
  ) u_tdd (
      .clk          (clk),
      .hw_rst_n     (hw_rst_n),
      .time_count   (time_count),
      .slot_strobe  (slot_strobe),
      .tdd_slots    (tdd_slots),
      .tdd_t0       (tdd_t0),
      .dl_pattern   (dl_pattern),
      .cap_sb       (cap_sb),
      .cap_valid    (cap_valid),
      .accept_sos   (accept_sos),
      .path_rst_n   (path_rst_n),
      .aligned      (aligned),
      .sym_dl       (tap_dl),
      .sym_other    (tap_other),
      .label_lost   (label_lost),
      .ev_label_lost(ev_label_lost)
  );

  // tap idle counts
  reg     [IDLE_W*NUM_ANT-1:0] idle_count_reg;
  reg     [IDLE_W*NUM_ANT-1:0] idle_count_next;
  wire    [       NUM_ANT-1:0] tap_idle;
  integer                      idle_ant;

  always @(*) begin
    idle_count_next = idle_count_reg;
    for (idle_ant = 0; idle_ant < NUM_ANT; idle_ant = idle_ant + 1)
    if (cap_valid[idle_ant] || !path_rst_n[idle_ant])
      idle_count_next[IDLE_W*idle_ant+:IDLE_W] = {IDLE_W{1'b0}};
    else if (!tap_idle[idle_ant])
      idle_count_next[IDLE_W*idle_ant+:IDLE_W] = idle_count_reg[IDLE_W*idle_ant+:IDLE_W] + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) idle_count_reg <= {IDLE_W * NUM_ANT{1'b0}};
    else idle_count_reg <= idle_count_next;
  end

  // eligibility
  reg     [        1:0] state_reg;
  reg     [        1:0] state_next;
  reg     [        1:0] sel_reg;
  reg     [        1:0] sel_next;
  reg     [        1:0] last_reg;
  reg     [        1:0] last_next;
  reg                   settled_reg;
  reg                   settled_next;
  reg     [       15:0] settle_count_reg;
  reg     [       15:0] settle_count_next;
  reg                   single_reg;

  wire    [NUM_ANT-1:0] eligible;
  reg                   sel_eligible;
  reg                   sel_dl;
  reg                   sel_other;
  wire                  wanted;
  integer               ant;

  genvar gant;
  generate
    for (gant = 0; gant < NUM_ANT; gant = gant + 1) begin : g_eligible
      assign tap_idle[gant] = idle_count_reg[IDLE_W*gant+:IDLE_W] >= IDLE_LIMIT;
      assign eligible[gant] = obs_ant_ctrl[32*gant+`HDFE_OBS_EN_BIT] & ~out_quiet[gant] &
          path_rst_n[gant] & ~tap_idle[gant];
    end
  endgenerate

  always @(*) begin
    sel_eligible = 1'b0;
    sel_dl       = 1'b0;
    sel_other    = 1'b0;
    for (ant = 0; ant < NUM_ANT; ant = ant + 1)
    if (sel_reg == ant[1:0]) begin
      sel_eligible = eligible[ant];
      sel_dl       = tap_dl[ant];
      sel_other    = tap_other[ant];
    end
  end

  assign wanted = (obs_ctrl[`HDFE_OBS_CONT_BIT] | single_reg) &
      ~(obs_ctrl[`HDFE_OBS_HOLD_BIT] & buffer_full);

  // round-robin pick after the last antenna
  reg     [1:0] pick;
  reg           pick_found;
  reg     [2:0] candidate;
  integer       offset;
  integer       index;

  always @(*) begin
    pick       = 2'd0;
    pick_found = 1'b0;
    candidate  = 3'd0;
    for (offset = 1; offset <= NUM_ANT; offset = offset + 1) begin
      candidate = {1'b0, last_reg} + offset[2:0];
      if (candidate >= ANT_COUNT) candidate = candidate - ANT_COUNT;
      for (index = 0; index < NUM_ANT; index = index + 1)
      if (!pick_found && candidate == index[2:0] && eligible[index]) begin
        pick       = candidate[1:0];
        pick_found = 1'b1;
      end
    end
  end

  // schedule states
  always @(*) begin
    state_next        = state_reg;
    sel_next          = sel_reg;
    last_next         = last_reg;
    settled_next      = settled_reg;
    settle_count_next = settle_count_reg;
    case (state_reg)
      ST_IDLE: begin
        if (wanted && pick_found) begin
          if (pick != sel_reg || !settled_reg) begin
            sel_next          = pick;
            settle_count_next = obs_settle;
            if (obs_settle == 16'd0) begin
              state_next   = ST_ARMED;
              settled_next = 1'b1;
            end else begin
              state_next   = ST_SETTLE;
              settled_next = 1'b0;
            end
          end else begin
            state_next = ST_ARMED;
          end
        end
      end
      ST_SETTLE: begin
        if (!wanted || !sel_eligible) begin
          state_next = ST_IDLE;
          last_next  = sel_reg;
        end else if (settle_count_reg == 16'd1) begin
          state_next   = ST_ARMED;
          settled_next = 1'b1;
        end else begin
          settle_count_next = settle_count_reg - 1'b1;
        end
      end
      ST_ARMED: begin
        if (capture_start) begin
          state_next = ST_BUSY;
        end else if (!wanted || !sel_eligible) begin
          state_next = ST_IDLE;
          last_next  = sel_reg;
        end
      end
      default: begin
        if (capture_end) begin
          state_next = ST_IDLE;
          last_next  = sel_reg;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      sel_reg          <= 2'd0;
      last_reg         <= ANT_LAST;
      settled_reg      <= 1'b0;
      settle_count_reg <= 16'd0;
    end else begin
      state_reg        <= state_next;
      sel_reg          <= sel_next;
      last_reg         <= last_next;
      settled_reg      <= settled_next;
      settle_count_reg <= settle_count_next;
    end
  end

  // single-shot request
  always @(posedge clk) begin
    if (!rst_n) single_reg <= 1'b0;
    else if (obs_single) single_reg <= 1'b1;
    else if (capture_done) single_reg <= 1'b0;
  end

  assign ant_sel   = sel_reg;
  assign settling  = (state_reg == ST_SETTLE);
  assign armed     = (state_reg == ST_ARMED) & wanted & sel_eligible;
  assign sym_dl    = sel_dl;
  assign sym_other = sel_other;

endmodule
