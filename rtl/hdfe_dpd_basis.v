`include "hdfe_defs.vh"

module hdfe_dpd_basis #(
    parameter integer NUM_LUT = 12
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   adv,
    // only DPD_CTRL and DPD_DELAY0 to DPD_DELAY2 are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                `HDFE_GRP_W-1:0] act_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                `HDFE_DAC_W-1:0] s_data,
    input  wire [                 `HDFE_SB_W-1:0] s_sb,
    output wire [2*NUM_LUT*`HDFE_LUT_INDEX_W-1:0] m_entry,
    output wire [ 2*NUM_LUT*`HDFE_LUT_FRAC_W-1:0] m_frac,
    output wire [     2*NUM_LUT*`HDFE_CPLX_W-1:0] m_sig,
    output wire [                `HDFE_DAC_W-1:0] m_data,
    output wire [                 `HDFE_SB_W-1:0] m_sb
);

  localparam integer LANES = 2;
  localparam integer MAG_DELAY = 11;
  localparam integer INDEX_DELAY = MAG_DELAY + 2;
  localparam integer WINDOW_PAIRS = 4;
  localparam integer CENTRE_PAIR = 2;
  localparam integer TAPS = 9;
  localparam integer INDEX_W = `HDFE_LUT_INDEX_W + `HDFE_LUT_FRAC_W;
  localparam integer PAIR_W = LANES * INDEX_W;
  localparam integer DELAY_BYTE_W = 8;
  localparam integer DELAY_LSB = `HDFE_GRP_DPD_DELAY0 * `HDFE_APB_DATA_W;
  localparam integer SCALE_LSB = `HDFE_GRP_DPD_CTRL * `HDFE_APB_DATA_W + `HDFE_DPD_SCALE_LSB;
  localparam integer ENVELOPE_LSB = 4;
  localparam integer MARKS = CENTRE_PAIR + 3;
  localparam [`HDFE_APB_DATA_W-1:0] CTRL_DEFAULT = `HDFE_DEF_DPD_CTRL;
  localparam [3*`HDFE_APB_DATA_W-1:0] DELAY_LARGE = {
    `HDFE_DEF_DPD_DELAY2_LARGE, `HDFE_DEF_DPD_DELAY1_LARGE, `HDFE_DEF_DPD_DELAY0_LARGE
  };
  localparam [3*`HDFE_APB_DATA_W-1:0] DELAY_SMALL = {
    {`HDFE_APB_DATA_W{1'b0}}, `HDFE_DEF_DPD_DELAY1_SMALL, `HDFE_DEF_DPD_DELAY0_SMALL
  };
  localparam [3*`HDFE_APB_DATA_W-1:0] DELAY_WORDS = (NUM_LUT > 8) ? DELAY_LARGE : DELAY_SMALL;
  localparam [NUM_LUT*DELAY_BYTE_W-1:0] DELAY_DEFAULT = DELAY_WORDS[NUM_LUT*DELAY_BYTE_W-1:0];
  localparam [`HDFE_DPD_SCALE_W-1:0] SCALE_DEFAULT =
      CTRL_DEFAULT[`HDFE_DPD_SCALE_LSB+:`HDFE_DPD_SCALE_W];

  // sample and sideband delay beside the index pipeline
  reg [`HDFE_DAC_W-1:0] data_delay_reg[1:INDEX_DELAY];
  reg [`HDFE_SB_W-1:0] sb_delay_reg[1:INDEX_DELAY];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= INDEX_DELAY; stage = stage + 1) begin
        data_delay_reg[stage] <= {`HDFE_DAC_W{1'b0}};
        sb_delay_reg[stage]   <= {`HDFE_SB_W{1'b0}};
      end
    end else if (adv) begin
      data_delay_reg[1] <= s_data;
      sb_delay_reg[1]   <= s_sb;
      for (stage = 2; stage <= INDEX_DELAY; stage = stage + 1) begin
        data_delay_reg[stage] <= data_delay_reg[stage-1];
        sb_delay_reg[stage]   <= sb_delay_reg[stage-1];
      end
    end
  end

  // index scale, working and alternate copies
  // The alternate copy scales the two pairs on either side of a scale change
  // with the scale of the other side. Ahead of the token it follows the active
  // group, which already holds the incoming value. The token pair and the pair
  // after it take the outgoing value.
  wire [`HDFE_DPD_SCALE_W-1:0] act_scale = act_grp[SCALE_LSB+:`HDFE_DPD_SCALE_W];
  reg [`HDFE_DPD_SCALE_W-1:0] scale_reg;
  reg [`HDFE_DPD_SCALE_W-1:0] alternate_reg;
  wire scale_load = sb_delay_reg[MAG_DELAY][`HDFE_SB_TOK];
  wire scale_pending = (act_scale != scale_reg);
  wire scale_change = scale_load & scale_pending;
  wire [`HDFE_DPD_SCALE_W-1:0] scale_use = scale_load ? act_scale : scale_reg;
  wire [`HDFE_DPD_SCALE_W-1:0] alternate_use = scale_load ? scale_reg : alternate_reg;
  wire [`HDFE_DPD_SCALE_W-1:0] alternate_next = scale_load ? scale_reg : act_scale;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_reg     <= SCALE_DEFAULT;
      alternate_reg <= SCALE_DEFAULT;
    end else if (adv) begin
      scale_reg     <= scale_use;
      alternate_reg <= alternate_next;
    end
  end

  // change marks from the product register to the pair behind the centre
  reg [MARKS-1:0] change_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      change_reg <= {MARKS{1'b0}};
    end else if (adv) begin
      change_reg <= {change_reg[MARKS-2:0], scale_change};
    end
  end

  // The alternate pipeline holds while no change is near, to save power. It
  // must run until the pair before the change has reached the last tap.
  wire alternate_live = scale_pending | (|change_reg[MARKS-2:0]);
  wire alternate_adv = adv & alternate_live;

  // magnitude and both indices per lane
  wire [PAIR_W-1:0] lane_index;
  wire [PAIR_W-1:0] lane_alternate;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [`HDFE_SAMPLE_W-1:0] mag;

      hdfe_dpd_mag u_mag (
          .clk   (clk),
          .rst_n (rst_n),
          .adv   (adv),
          .s_data(s_data[lane*`HDFE_CPLX_W+:`HDFE_CPLX_W]),
          .m_mag (mag)
      );

      hdfe_dpd_basis_index u_index (
          .clk    (clk),
          .rst_n  (rst_n),
          .adv    (adv),
          .s_mag  (mag),
          .scale  (scale_use),
          .m_index(lane_index[lane*INDEX_W+:INDEX_W])
      );

      hdfe_dpd_basis_index u_alternate (
          .clk    (clk),
          .rst_n  (rst_n),
          .adv    (alternate_adv),
          .s_mag  (mag),
          .scale  (alternate_use),
          .m_index(lane_alternate[lane*INDEX_W+:INDEX_W])
      );
    end
  endgenerate

  // window of four older pairs behind the newest
  reg [`HDFE_DAC_W-1:0] window_data_reg     [1:WINDOW_PAIRS];
  reg [     PAIR_W-1:0] window_index_reg    [1:WINDOW_PAIRS];
  reg [     PAIR_W-1:0] window_alternate_reg[1:WINDOW_PAIRS];
  reg [ `HDFE_SB_W-1:0] window_sb_reg       [ 1:CENTRE_PAIR];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= WINDOW_PAIRS; stage = stage + 1) begin
        window_data_reg[stage]  <= {`HDFE_DAC_W{1'b0}};
        window_index_reg[stage] <= {PAIR_W{1'b0}};
      end
      window_sb_reg[1] <= {`HDFE_SB_W{1'b0}};
      window_sb_reg[2] <= {`HDFE_SB_W{1'b0}};
    end else if (adv) begin
      window_data_reg[1]  <= data_delay_reg[INDEX_DELAY];
      window_index_reg[1] <= lane_index;
      window_sb_reg[1]    <= sb_delay_reg[INDEX_DELAY];
      window_sb_reg[2]    <= window_sb_reg[1];
      for (stage = 2; stage <= WINDOW_PAIRS; stage = stage + 1) begin
        window_data_reg[stage]  <= window_data_reg[stage-1];
        window_index_reg[stage] <= window_index_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= WINDOW_PAIRS; stage = stage + 1) begin
        window_alternate_reg[stage] <= {PAIR_W{1'b0}};
      end
    end else if (alternate_adv) begin
      window_alternate_reg[1] <= lane_alternate;
      for (stage = 2; stage <= WINDOW_PAIRS; stage = stage + 1) begin
        window_alternate_reg[stage] <= window_alternate_reg[stage-1];
      end
    end
  end

  // index copy per window pair
  // Pair 0 is the newest and pair 2 the centre. A pair takes the alternate
  // copy when a change lies between it and the centre, so that every index
  // of an output pair is made with the scale of that output pair.
  wire [     PAIR_W-1:0] pair_index                          [0:WINDOW_PAIRS];
  wire [     PAIR_W-1:0] pair_alternate                      [0:WINDOW_PAIRS];
  wire [     PAIR_W-1:0] pair_pick                           [0:WINDOW_PAIRS];
  wire [ WINDOW_PAIRS:0] pair_swap;
  wire [CENTRE_PAIR+1:0] pair_change = change_reg[MARKS-1:1];

  assign pair_swap[0] = pair_change[0] | pair_change[1];
  assign pair_swap[1] = pair_change[1];
  assign pair_swap[2] = 1'b0;
  assign pair_swap[3] = pair_change[2];
  assign pair_swap[4] = pair_change[2] | pair_change[3];

  assign pair_index[0] = lane_index;
  assign pair_alternate[0] = lane_alternate;

  genvar pair;
  generate
    for (pair = 1; pair <= WINDOW_PAIRS; pair = pair + 1) begin : g_pair
      assign pair_index[pair]     = window_index_reg[pair];
      assign pair_alternate[pair] = window_alternate_reg[pair];
    end

    for (pair = 0; pair <= WINDOW_PAIRS; pair = pair + 1) begin : g_pick
      assign pair_pick[pair] = pair_swap[pair] ? pair_alternate[pair] : pair_index[pair];
    end
  endgenerate

  // taps newest first, later sample of each pair ahead of the earlier
  wire [`HDFE_CPLX_W-1:0] tap_data [0:TAPS-1];
  wire [     INDEX_W-1:0] tap_index[0:TAPS-1];

  assign tap_data[0] = data_delay_reg[INDEX_DELAY][`HDFE_CPLX_W+:`HDFE_CPLX_W];
  assign tap_data[1] = data_delay_reg[INDEX_DELAY][0+:`HDFE_CPLX_W];

  generate
    for (pair = 1; pair < WINDOW_PAIRS; pair = pair + 1) begin : g_tap
      assign tap_data[2*pair]   = window_data_reg[pair][`HDFE_CPLX_W+:`HDFE_CPLX_W];
      assign tap_data[2*pair+1] = window_data_reg[pair][0+:`HDFE_CPLX_W];
    end

    for (pair = 0; pair < WINDOW_PAIRS; pair = pair + 1) begin : g_tap_index
      assign tap_index[2*pair]   = pair_pick[pair][INDEX_W+:INDEX_W];
      assign tap_index[2*pair+1] = pair_pick[pair][0+:INDEX_W];
    end
  endgenerate

  assign tap_data[TAPS-1]  = window_data_reg[WINDOW_PAIRS][`HDFE_CPLX_W+:`HDFE_CPLX_W];
  assign tap_index[TAPS-1] = pair_pick[WINDOW_PAIRS][INDEX_W+:INDEX_W];

  // delay working copy, loaded with the token at the centre pair
  wire centre_token = window_sb_reg[CENTRE_PAIR][`HDFE_SB_TOK];
  reg [NUM_LUT*DELAY_BYTE_W-1:0] delay_reg;
  wire [NUM_LUT*DELAY_BYTE_W-1:0] delay_use = centre_token ? act_grp[DELAY_LSB+:NUM_LUT*DELAY_BYTE_W] : delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg <= DELAY_DEFAULT;
    end else if (adv) begin
      delay_reg <= delay_use;
    end
  end

  // centre pair
  reg [`HDFE_DAC_W-1:0] data_out_reg;
  reg [ `HDFE_SB_W-1:0] sb_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_out_reg <= {`HDFE_DAC_W{1'b0}};
      sb_out_reg   <= {`HDFE_SB_W{1'b0}};
    end else if (adv) begin
      data_out_reg <= window_data_reg[CENTRE_PAIR];
      sb_out_reg   <= window_sb_reg[CENTRE_PAIR];
    end
  end

  // tap select per lut and lane
  genvar lut;
  generate
    for (lut = 0; lut < NUM_LUT; lut = lut + 1) begin : g_lut
      wire [`HDFE_DPD_DELAY_W-1:0] signal_delay = delay_use[lut*DELAY_BYTE_W+:`HDFE_DPD_DELAY_W];
      wire [`HDFE_DPD_DELAY_W-1:0] envelope_delay = delay_use[lut*DELAY_BYTE_W+ENVELOPE_LSB+:`HDFE_DPD_DELAY_W];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer SLOT = 2 * lut + lane;
        // the earlier sample sees every tap one sample further back
        localparam [3:0] LANE_OFFSET = (lane == 0) ? 4'd1 : 4'd0;

        wire [             3:0] signal_tap = {1'b0, signal_delay} + LANE_OFFSET;
        wire [             3:0] envelope_tap = {1'b0, envelope_delay} + LANE_OFFSET;
        reg  [`HDFE_CPLX_W-1:0] sig_reg;
        reg  [     INDEX_W-1:0] index_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            sig_reg   <= {`HDFE_CPLX_W{1'b0}};
            index_reg <= {INDEX_W{1'b0}};
          end else if (adv) begin
            sig_reg   <= tap_data[signal_tap];
            index_reg <= tap_index[envelope_tap];
          end
        end

        assign m_sig[SLOT*`HDFE_CPLX_W+:`HDFE_CPLX_W] = sig_reg;
        assign m_entry[SLOT*`HDFE_LUT_INDEX_W+:`HDFE_LUT_INDEX_W] = index_reg[INDEX_W-1-:`HDFE_LUT_INDEX_W];
        assign m_frac[SLOT*`HDFE_LUT_FRAC_W+:`HDFE_LUT_FRAC_W] = index_reg[0+:`HDFE_LUT_FRAC_W];
      end
    end
  endgenerate

  assign m_data = data_out_reg;
  assign m_sb   = sb_out_reg;

endmodule
