`include "hdfe_defs.vh"

module hdfe_out_meter (
    input  wire                                     clk,
    input  wire                                     hw_rst_n,
    input  wire                                     rst_n,
    input  wire                                     adv,
    input  wire [                `HDFE_POWER_W-1:0] power_early,
    input  wire [                `HDFE_POWER_W-1:0] power_late,
    input  wire [                  `HDFE_POWER_W:0] pair_sum,
    input  wire [                `HDFE_POWER_W-1:0] sum_early,
    input  wire [                `HDFE_POWER_W-1:0] sum_late,
    input  wire [                             31:0] meter_len,
    input  wire [`HDFE_CCDF_BINS*`HDFE_POWER_W-1:0] ccdf_thresh,
    input  wire                                     ready_clear,
    input  wire                                     overrun_clear,
    output wire                                     meter_ready,
    output wire                                     meter_overrun,
    output wire [           `HDFE_METER_SNAP_W-1:0] meter_snap,
    output wire                                     ev_meter
);

  localparam integer POWER_W = `HDFE_POWER_W;
  localparam integer SUM_W = `HDFE_POWER_SUM_W;
  localparam integer BINS = `HDFE_CCDF_BINS;
  localparam integer LEN_W = 32;
  localparam integer COUNT_W = 32;
  localparam [LEN_W-1:0] LEN_MIN = 2;
  localparam integer FILL = 3;

  // largest power and threshold tests of the pair
  reg [POWER_W-1:0] peak_pair_reg;
  reg [BINS-1:0] over_early_reg;
  reg [BINS-1:0] over_late_reg;
  integer bin;

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_pair_reg  <= {POWER_W{1'b0}};
      over_early_reg <= {BINS{1'b0}};
      over_late_reg  <= {BINS{1'b0}};
    end else if (adv) begin
      peak_pair_reg <= (power_late > power_early) ? power_late : power_early;
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        over_early_reg[bin] <= power_early >= ccdf_thresh[bin*POWER_W+:POWER_W];
        over_late_reg[bin]  <= power_late >= ccdf_thresh[bin*POWER_W+:POWER_W];
      end
    end
  end

  // pairs from before the reset are still in the pipeline for three advances
  // An advance in the first cycle of a path reset steps nothing, so a window
  // that would end there is abandoned.
  reg [FILL-1:0] fill_reg;
  wire count = rst_n & adv & fill_reg[FILL-1];

  always @(posedge clk) begin
    if (!rst_n) fill_reg <= {FILL{1'b0}};
    else if (adv) fill_reg <= {fill_reg[FILL-2:0], 1'b1};
  end

  // window boundaries, a window may end on either sample of a pair
  reg [LEN_W-1:0] left_reg;
  reg [LEN_W-1:0] len_reg;

  wire [LEN_W-1:0] len_now = (meter_len < LEN_MIN) ? LEN_MIN : meter_len;
  wire end_early = (left_reg == 32'd1);
  wire end_late = (left_reg == 32'd2);
  wire window_end = count & (end_early | end_late);

  always @(posedge clk) begin
    if (!rst_n) begin
      left_reg <= len_now;
      len_reg  <= len_now;
    end else if (count) begin
      if (end_early) begin
        left_reg <= len_now - 1'b1;
        len_reg  <= len_now;
      end else if (end_late) begin
        left_reg <= len_now;
        len_reg  <= len_now;
      end else begin
        left_reg <= left_reg - 32'd2;
      end
    end
  end

  // sum and peak
  reg [SUM_W-1:0] sum_reg;
  reg [POWER_W-1:0] peak_reg;

  wire [SUM_W-1:0] sum_add = end_early ? {{(SUM_W - POWER_W) {1'b0}}, sum_early} :
      {{(SUM_W - POWER_W - 1) {1'b0}}, pair_sum};
  wire [SUM_W-1:0] sum_total = sum_reg + sum_add;
  wire [POWER_W-1:0] peak_add = end_early ? sum_early : peak_pair_reg;
  wire [POWER_W-1:0] peak_total = (peak_add > peak_reg) ? peak_add : peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_reg  <= {SUM_W{1'b0}};
      peak_reg <= {POWER_W{1'b0}};
    end else if (count) begin
      if (end_early) begin
        sum_reg  <= {{(SUM_W - POWER_W) {1'b0}}, sum_late};
        peak_reg <= sum_late;
      end else if (end_late) begin
        sum_reg  <= {SUM_W{1'b0}};
        peak_reg <= {POWER_W{1'b0}};
      end else begin
        sum_reg  <= sum_total;
        peak_reg <= peak_total;
      end
    end
  end

  // CCDF counters
  wire [BINS*COUNT_W-1:0] count_total;

  genvar gbin;
  generate
    for (gbin = 0; gbin < BINS; gbin = gbin + 1) begin : g_bin
      reg [COUNT_W-1:0] count_reg;

      wire [1:0] count_add = end_early ? {1'b0, over_early_reg[gbin]} :
          {1'b0, over_early_reg[gbin]} + {1'b0, over_late_reg[gbin]};
      wire [COUNT_W:0] count_wide = {1'b0, count_reg} + {{(COUNT_W - 1) {1'b0}}, count_add};
      wire [COUNT_W-1:0] count_sat = count_wide[COUNT_W] ? {COUNT_W{1'b1}} :
          count_wide[COUNT_W-1:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (count) begin
          if (end_early) count_reg <= {{(COUNT_W - 1) {1'b0}}, over_late_reg[gbin]};
          else if (end_late) count_reg <= {COUNT_W{1'b0}};
          else count_reg <= count_sat;
        end
      end

      assign count_total[gbin*COUNT_W+:COUNT_W] = count_sat;
    end
  endgenerate

  // snapshot, held while the ready bit is set
  reg [`HDFE_METER_SNAP_W-1:0] snap_reg;
  reg ready_reg;
  reg overrun_reg;

  wire take = window_end & (~ready_reg | ready_clear);
  wire drop = window_end & ready_reg & ~ready_clear;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      snap_reg    <= {`HDFE_METER_SNAP_W{1'b0}};
      ready_reg   <= 1'b0;
      overrun_reg <= 1'b0;
    end else begin
      if (take) snap_reg <= {count_total, peak_total, sum_total, len_reg};
      if (take) ready_reg <= 1'b1;
      else if (ready_clear) ready_reg <= 1'b0;
      if (drop) overrun_reg <= 1'b1;
      else if (overrun_clear) overrun_reg <= 1'b0;
    end
  end

  assign meter_ready   = ready_reg;
  assign meter_overrun = overrun_reg;
  assign meter_snap    = snap_reg;
  assign ev_meter      = take;

endmodule
