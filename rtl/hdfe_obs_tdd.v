`include "hdfe_defs.vh"

module hdfe_obs_tdd #(
    parameter NUM_ANT = 4
) (
    input  wire                                             clk,
    input  wire                                             hw_rst_n,
    input  wire [                         `HDFE_TIME_W-1:0] time_count,
    input  wire                                             slot_strobe,
    input  wire [                                      5:0] tdd_slots,
    input  wire [                         `HDFE_TIME_W-1:0] tdd_t0,
    input  wire [`HDFE_DL_SLOTS*`HDFE_SYMBOLS_PER_SLOT-1:0] dl_pattern,
    // token bits of the sideband are not needed to count symbols
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   `HDFE_SB_W*NUM_ANT-1:0] cap_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                              NUM_ANT-1:0] cap_valid,
    input  wire [                              NUM_ANT-1:0] accept_sos,
    input  wire [                              NUM_ANT-1:0] path_rst_n,
    output wire                                             aligned,
    output wire [                              NUM_ANT-1:0] sym_dl,
    output wire [                              NUM_ANT-1:0] sym_other,
    output wire [                              NUM_ANT-1:0] label_lost,
    output wire                                             ev_label_lost
);

  localparam SLOT_W = 6;
  localparam SYM_W = 4;
  localparam HALF_W = `HDFE_TIME_W / 2;
  localparam [SYM_W-1:0] SYM_BEYOND = `HDFE_SYMBOLS_PER_SLOT;
  localparam [SLOT_W-1:0] SLOT_LAST = `HDFE_DL_SLOTS - 1;
  localparam WORD_W = `HDFE_SYMBOLS_PER_SLOT;
  localparam LABEL_W = SLOT_W + 1;
  localparam QUEUE_DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam LOST_W = 10;

  // pattern word of a slot label, all uplink without an index
  function automatic [WORD_W-1:0] label_word;
    input [LABEL_W-1:0] label;
    input [`HDFE_DL_SLOTS*WORD_W-1:0] pattern;
    integer slot;
    begin
      label_word = {WORD_W{1'b0}};
      for (slot = 0; slot < `HDFE_DL_SLOTS; slot = slot + 1)
      if (label[SLOT_W] && label[SLOT_W-1:0] == slot[SLOT_W-1:0])
        label_word = pattern[slot*WORD_W+:WORD_W];
    end
  endfunction

  // a start of slot reads only symbol 0 of its word
  function automatic first_symbol;
    input [LABEL_W-1:0] label;
    input [`HDFE_DL_SLOTS*WORD_W-1:0] pattern;
    integer slot;
    begin
      first_symbol = 1'b0;
      for (slot = 0; slot < `HDFE_DL_SLOTS; slot = slot + 1)
      if (label[SLOT_W] && label[SLOT_W-1:0] == slot[SLOT_W-1:0])
        first_symbol = pattern[slot*WORD_W];
    end
  endfunction

  // time compare, split over two stages
  reg  strobe_reg;
  reg  high_greater_reg;
  reg  high_equal_reg;
  reg  low_reached_reg;
  wire t0_reached;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      strobe_reg       <= 1'b0;
      high_greater_reg <= 1'b0;
      high_equal_reg   <= 1'b0;
      low_reached_reg  <= 1'b0;
    end else begin
      strobe_reg       <= slot_strobe;
      high_greater_reg <= time_count[`HDFE_TIME_W-1:HALF_W] > tdd_t0[`HDFE_TIME_W-1:HALF_W];
      high_equal_reg   <= time_count[`HDFE_TIME_W-1:HALF_W] == tdd_t0[`HDFE_TIME_W-1:HALF_W];
      low_reached_reg  <= time_count[HALF_W-1:0] >= tdd_t0[HALF_W-1:0];
    end
  end

  assign t0_reached = high_greater_reg | (high_equal_reg & low_reached_reg);

  // slot counter
  reg  [SLOT_W-1:0] slot_reg;
  reg  [SLOT_W-1:0] slot_next;
  reg               aligned_reg;
  reg               aligned_next;
  wire [SLOT_W-1:0] slot_incr;

  assign slot_incr = slot_reg + 1'b1;

  always @(*) begin
    slot_next    = slot_reg;
    aligned_next = aligned_reg;
    if (strobe_reg) begin
      if (aligned_reg) begin
        if (slot_incr >= tdd_slots || slot_reg == SLOT_LAST) slot_next = {SLOT_W{1'b0}};
        else slot_next = slot_incr;
      end else if (t0_reached) begin
        slot_next    = {SLOT_W{1'b0}};
        aligned_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      slot_reg    <= {SLOT_W{1'b0}};
      aligned_reg <= 1'b0;
    end else begin
      slot_reg    <= slot_next;
      aligned_reg <= aligned_next;
    end
  end

  assign aligned = aligned_reg;

  // the counter two cycles on includes every strobe up to the acceptance
  wire [LABEL_W-1:0] label_now = {aligned_reg, slot_reg};
  wire [NUM_ANT-1:0] lose_first;

  genvar ant;
  generate
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin : g_ant
      reg  [SYM_W-1:0] index_reg;
      reg              known_reg;
      reg  [SYM_W-1:0] index_now;
      reg              downlink;
      wire             known_now;
      wire             sym_start;
      wire             slot_start;
      wire             path_clear = !hw_rst_n || !path_rst_n[ant];

      assign sym_start  = cap_valid[ant] & cap_sb[ant*`HDFE_SB_W+`HDFE_SB_SOS];
      assign slot_start = cap_sb[ant*`HDFE_SB_W+`HDFE_SB_SOT];
      assign known_now  = slot_start | known_reg;

      // starts of slot accepted at the ingress, marked as the ingress marks them
      reg strobe_seen_reg;
      reg [2:1] sot_delay_reg;
      wire sot_accept = accept_sos[ant] & (strobe_seen_reg | slot_strobe);

      always @(posedge clk) begin
        if (!hw_rst_n) strobe_seen_reg <= 1'b0;
        else if (accept_sos[ant]) strobe_seen_reg <= 1'b0;
        else if (slot_strobe) strobe_seen_reg <= 1'b1;
      end

      always @(posedge clk) begin
        if (path_clear) sot_delay_reg <= 2'b00;
        else sot_delay_reg <= {sot_delay_reg[1], sot_accept};
      end

      // slot labels in flight between the ingress and the tap
      reg [LABEL_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
      reg [PTR_W-1:0] wr_ptr_reg;
      reg [PTR_W-1:0] rd_ptr_reg;
      reg [COUNT_W-1:0] count_reg;
      reg [LABEL_W-1:0] tap_label_reg;
      reg head_first_reg;
      reg [WORD_W-1:0] tap_word_reg;
      reg [LOST_W-1:0] lost_reg;
      reg lose_first_reg;
      integer entry;

      // Starts of slot behind a lost label are counted, not queued, so that
      // every queued label still belongs to the start of slot that reads it.
      wire filled = (count_reg != {COUNT_W{1'b0}});
      wire [LABEL_W-1:0] head_label = filled ? queue_reg[rd_ptr_reg] : {LABEL_W{1'b0}};
      wire tap_sot = sym_start & slot_start;
      wire pop = tap_sot & filled;
      wire losing = (lost_reg != {LOST_W{1'b0}});
      wire room = (count_reg != QUEUE_FULL) | pop;
      wire push = sot_delay_reg[2] & ~losing & room;
      wire lose = sot_delay_reg[2] & (losing | ~room);
      wire settle = tap_sot & ~filled & losing;
      wire [LABEL_W-1:0] tap_label_next = tap_sot ? head_label : tap_label_reg;
      wire [LOST_W-1:0] lose_step = {{(LOST_W - 1) {1'b0}}, lose};
      wire [LOST_W-1:0] settle_step = {{(LOST_W - 1) {1'b0}}, settle};

      always @(posedge clk) begin
        if (path_clear) begin
          wr_ptr_reg     <= {PTR_W{1'b0}};
          rd_ptr_reg     <= {PTR_W{1'b0}};
          count_reg      <= {COUNT_W{1'b0}};
          tap_label_reg  <= {LABEL_W{1'b0}};
          head_first_reg <= 1'b0;
          tap_word_reg   <= {WORD_W{1'b0}};
          lost_reg       <= {LOST_W{1'b0}};
          lose_first_reg <= 1'b0;
          for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1)
          queue_reg[entry] <= {LABEL_W{1'b0}};
        end else begin
          lost_reg <= lost_reg + lose_step - settle_step;
          lose_first_reg <= lose & ~losing;
          if (push) queue_reg[wr_ptr_reg] <= label_now;
          wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, push};
          rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
          count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
          tap_label_reg <= tap_label_next;
          head_first_reg <= first_symbol(head_label, dl_pattern);
          tap_word_reg <= label_word(tap_label_next, dl_pattern);
        end
      end

      always @(*) begin
        if (slot_start) index_now = {SYM_W{1'b0}};
        else if (index_reg == SYM_BEYOND) index_now = SYM_BEYOND;
        else index_now = index_reg + 1'b1;
      end

      always @(*) begin
        downlink = 1'b0;
        if (slot_start) downlink = head_first_reg;
        else if (known_now && index_now < SYM_BEYOND) downlink = tap_word_reg[index_now];
      end

      always @(posedge clk) begin
        if (!hw_rst_n || !path_rst_n[ant]) begin
          index_reg <= SYM_BEYOND;
          known_reg <= 1'b0;
        end else if (sym_start) begin
          index_reg <= index_now;
          known_reg <= known_now;
        end
      end

      assign sym_dl[ant]     = sym_start & downlink;
      assign sym_other[ant]  = sym_start & ~downlink;
      assign label_lost[ant] = losing;
      assign lose_first[ant] = lose_first_reg;
    end
  endgenerate

  assign ev_label_lost = |lose_first;

endmodule
