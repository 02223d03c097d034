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
    input  wire [                              NUM_ANT-1:0] path_rst_n,
    output wire                                             aligned,
    output wire [                              NUM_ANT-1:0] sym_dl,
    output wire [                              NUM_ANT-1:0] sym_other
);

  localparam SLOT_W = 6;
  localparam SYM_W = 4;
  localparam HALF_W = `HDFE_TIME_W / 2;
  localparam [SYM_W-1:0] SYM_BEYOND = `HDFE_SYMBOLS_PER_SLOT;
  localparam [SLOT_W-1:0] SLOT_LAST = `HDFE_DL_SLOTS - 1;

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

  // pattern word of the current slot, all uplink until aligned
  reg [`HDFE_SYMBOLS_PER_SLOT-1:0] slot_word_reg;
  reg [`HDFE_SYMBOLS_PER_SLOT-1:0] slot_word_next;
  integer slot;

  always @(*) begin
    slot_word_next = {`HDFE_SYMBOLS_PER_SLOT{1'b0}};
    for (slot = 0; slot < `HDFE_DL_SLOTS; slot = slot + 1)
    if (aligned_reg && slot_reg == slot[SLOT_W-1:0])
      slot_word_next = dl_pattern[slot*`HDFE_SYMBOLS_PER_SLOT+:`HDFE_SYMBOLS_PER_SLOT];
  end

  always @(posedge clk) begin
    if (!hw_rst_n) slot_word_reg <= {`HDFE_SYMBOLS_PER_SLOT{1'b0}};
    else slot_word_reg <= slot_word_next;
  end

  // symbol index at each tap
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

      assign sym_start  = cap_valid[ant] & cap_sb[ant*`HDFE_SB_W+`HDFE_SB_SOS];
      assign slot_start = cap_sb[ant*`HDFE_SB_W+`HDFE_SB_SOT];
      assign known_now  = slot_start | known_reg;

      always @(*) begin
        if (slot_start) index_now = {SYM_W{1'b0}};
        else if (index_reg == SYM_BEYOND) index_now = SYM_BEYOND;
        else index_now = index_reg + 1'b1;
      end

      always @(*) begin
        downlink = 1'b0;
        if (known_now && index_now < SYM_BEYOND) downlink = slot_word_reg[index_now];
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

      assign sym_dl[ant]    = sym_start & downlink;
      assign sym_other[ant] = sym_start & ~downlink;
    end
  endgenerate

endmodule
