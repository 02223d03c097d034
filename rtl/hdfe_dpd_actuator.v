`include "hdfe_defs.vh"

module hdfe_dpd_actuator #(
    parameter integer NUM_LUT = 12
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   hw_rst_n,
    input  wire                                   adv,
    input  wire [                `HDFE_GRP_W-1:0] act_grp,
    input  wire                                   act_bank,
    input  wire                                   eng_owner,
    input  wire                                   tok_busy,
    input  wire                                   sw_flip_busy,
    input  wire [2*NUM_LUT*`HDFE_LUT_INDEX_W-1:0] s_entry,
    input  wire [ 2*NUM_LUT*`HDFE_LUT_FRAC_W-1:0] s_frac,
    input  wire [     2*NUM_LUT*`HDFE_CPLX_W-1:0] s_sig,
    input  wire [                `HDFE_DAC_W-1:0] s_data,
    input  wire [                 `HDFE_SB_W-1:0] s_sb,
    output wire [                `HDFE_DAC_W-1:0] m_data,
    output wire [                 `HDFE_SB_W-1:0] m_sb,
    output wire [                `HDFE_DAC_W-1:0] cap_x,
    output wire [                `HDFE_DAC_W-1:0] cap_u,
    output wire [                 `HDFE_SB_W-1:0] cap_sb,
    output wire [                           31:0] sat_count,
    input  wire                                   s_lut_req_valid,
    output wire                                   s_lut_req_ready,
    input  wire                                   s_lut_req_write,
    input  wire [                            8:0] s_lut_req_addr,
    input  wire [           `HDFE_AXI_DATA_W-1:0] s_lut_req_wdata,
    input  wire [                            3:0] s_lut_req_wen,
    output wire                                   s_lut_rsp_valid,
    output wire [           `HDFE_AXI_DATA_W-1:0] s_lut_rsp_rdata,
    output wire                                   s_lut_rsp_err,
    input  wire                                   s_bld_req_valid,
    output wire                                   s_bld_req_ready,
    input  wire                                   s_bld_req_write,
    input  wire [                            8:0] s_bld_req_addr,
    input  wire [           `HDFE_AXI_DATA_W-1:0] s_bld_req_wdata,
    output wire                                   s_bld_rsp_valid,
    output wire [           `HDFE_AXI_DATA_W-1:0] s_bld_rsp_rdata,
    output wire                                   s_bld_rsp_err,
    output wire                                   bld_work_bank,
    output wire                                   lut_busy
);

  localparam integer LANES = 2;
  localparam integer SW = `HDFE_SAMPLE_W;
  localparam integer ADDR_W = 7;
  localparam integer WORD_W = 64;
  localparam integer LEAF_W = 33;
  localparam integer TREE_LEVELS = 4;
  localparam integer LEAVES = 1 << TREE_LEVELS;
  localparam integer SUM_W = LEAF_W + TREE_LEVELS;
  localparam integer OUT_SHIFT = 14;
  localparam integer ROUNDED_W = SUM_W - OUT_SHIFT;
  localparam integer LANE_LATENCY = 6;
  localparam integer DELAY = LANE_LATENCY + TREE_LEVELS + 2;
  localparam integer BYPASS_BIT = `HDFE_GRP_DPD_CTRL * `HDFE_APB_DATA_W + `HDFE_DPD_BYPASS_BIT;
  localparam [`HDFE_APB_DATA_W-1:0] CTRL_DEFAULT = `HDFE_DEF_DPD_CTRL;

  // bank select, loaded as the flip pair is read
  // It follows act_bank during a path reset, so that the bank left idle by
  // the active select stays writable from the bus before the forced token.
  reg  bank_reg;
  wire bank_use = s_sb[`HDFE_SB_FLIP] ? act_bank : bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg <= act_bank;
    end else if (adv) begin
      bank_reg <= bank_use;
    end
  end

  // bus port and mirror
  wire [NUM_LUT-1:0] dp_wr_en;
  wire [ ADDR_W-1:0] dp_wr_addr;
  wire [ WORD_W-1:0] dp_wr_data;

  hdfe_dpd_lut_port #(
      .NUM_LUT(NUM_LUT)
  ) u_port (
      .clk            (clk),
      .hw_rst_n       (hw_rst_n),
      .path_rst_n     (rst_n),
      .eng_owner      (eng_owner),
      .tok_busy       (tok_busy),
      .sw_flip_busy   (sw_flip_busy),
      .act_bank       (act_bank),
      .work_bank      (bank_reg),
      .s_lut_req_valid(s_lut_req_valid),
      .s_lut_req_ready(s_lut_req_ready),
      .s_lut_req_write(s_lut_req_write),
      .s_lut_req_addr (s_lut_req_addr),
      .s_lut_req_wdata(s_lut_req_wdata),
      .s_lut_req_wen  (s_lut_req_wen),
      .s_lut_rsp_valid(s_lut_rsp_valid),
      .s_lut_rsp_rdata(s_lut_rsp_rdata),
      .s_lut_rsp_err  (s_lut_rsp_err),
      .s_bld_req_valid(s_bld_req_valid),
      .s_bld_req_ready(s_bld_req_ready),
      .s_bld_req_write(s_bld_req_write),
      .s_bld_req_addr (s_bld_req_addr),
      .s_bld_req_wdata(s_bld_req_wdata),
      .s_bld_rsp_valid(s_bld_rsp_valid),
      .s_bld_rsp_rdata(s_bld_rsp_rdata),
      .s_bld_rsp_err  (s_bld_rsp_err),
      .bld_work_bank  (bld_work_bank),
      .write_busy     (lut_busy),
      .dp_wr_en       (dp_wr_en),
      .dp_wr_addr     (dp_wr_addr),
      .dp_wr_data     (dp_wr_data)
  );

  // lut lanes, unused tree leaves tied to zero
  wire [LEAVES*LANES*2*LEAF_W-1:0] leaf;
  wire [2*NUM_LUT*ADDR_W-1:0] lane_rd_addr;

  genvar lut;
  genvar lane;
  generate
    for (lut = 0; lut < LEAVES; lut = lut + 1) begin : g_lut
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer SLOT = 2 * lut + lane;
        wire [LEAF_W-1:0] real_part;
        wire [LEAF_W-1:0] imag_part;

        if (lut < NUM_LUT) begin : g_used
          assign lane_rd_addr[SLOT*ADDR_W+:ADDR_W] = {
            bank_use, s_entry[SLOT*`HDFE_LUT_INDEX_W+:`HDFE_LUT_INDEX_W]
          };

          hdfe_dpd_lut_lane #(
              .ADDR_W(ADDR_W),
              .WORD_W(WORD_W),
              .SUM_W (LEAF_W)
          ) u_lane (
              .clk    (clk),
              .adv    (adv),
              .rd_addr(lane_rd_addr[SLOT*ADDR_W+:ADDR_W]),
              .s_frac (s_frac[SLOT*`HDFE_LUT_FRAC_W+:`HDFE_LUT_FRAC_W]),
              .s_sig  (s_sig[SLOT*`HDFE_CPLX_W+:`HDFE_CPLX_W]),
              .wr_en  (dp_wr_en[lut]),
              .wr_addr(dp_wr_addr),
              .wr_data(dp_wr_data),
              .m_real (real_part),
              .m_imag (imag_part)
          );
        end else begin : g_unused
          assign real_part = {LEAF_W{1'b0}};
          assign imag_part = {LEAF_W{1'b0}};
        end

        assign leaf[(lane*LEAVES+lut)*2*LEAF_W+:2*LEAF_W] = {imag_part, real_part};
      end
    end
  endgenerate

  // sum over luts, one level a stage
  wire [2*LANES*SUM_W-1:0] total;

  genvar part;
  genvar leaf_index;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sum
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [LEAVES*LEAF_W-1:0] tree_leaf;

        for (leaf_index = 0; leaf_index < LEAVES; leaf_index = leaf_index + 1) begin : g_leaf
          assign tree_leaf[leaf_index*LEAF_W+:LEAF_W] = leaf[((lane*LEAVES+leaf_index)*2+part)*LEAF_W+:LEAF_W];
        end

        hdfe_dpd_lut_tree #(
            .LEVELS(TREE_LEVELS),
            .LEAF_W(LEAF_W)
        ) u_tree (
            .clk   (clk),
            .adv   (adv),
            .s_leaf(tree_leaf),
            .m_sum (total[(2*lane+part)*SUM_W+:SUM_W])
        );
      end
    end
  endgenerate

  // centre pair and sideband beside the lut pipeline
  reg [`HDFE_DAC_W-1:0] data_delay_reg[1:DELAY];
  reg [`HDFE_SB_W-1:0] sb_delay_reg[1:DELAY];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DELAY; stage = stage + 1) begin
        data_delay_reg[stage] <= {`HDFE_DAC_W{1'b0}};
        sb_delay_reg[stage]   <= {`HDFE_SB_W{1'b0}};
      end
    end else if (adv) begin
      data_delay_reg[1] <= s_data;
      sb_delay_reg[1]   <= s_sb;
      for (stage = 2; stage <= DELAY; stage = stage + 1) begin
        data_delay_reg[stage] <= data_delay_reg[stage-1];
        sb_delay_reg[stage]   <= sb_delay_reg[stage-1];
      end
    end
  end

  // round, saturate and bypass
  reg bypass_reg;
  wire bypass_use = sb_delay_reg[DELAY-1][`HDFE_SB_TOK] ? act_grp[BYPASS_BIT] : bypass_reg;
  reg [ROUNDED_W-1:0] rounded_reg[0:2*LANES-1];
  reg [`HDFE_DAC_W-1:0] out_next;
  reg [LANES-1:0] clipped;

  integer slot;

  always @(posedge clk) begin
    if (adv) begin
      for (slot = 0; slot < 2 * LANES; slot = slot + 1) begin
        rounded_reg[slot] <= total[slot*SUM_W+OUT_SHIFT+:ROUNDED_W] + {{(ROUNDED_W - 1) {1'b0}}, total[slot*SUM_W+OUT_SHIFT-1]};
      end
    end
  end

  always @(*) begin
    clipped = {LANES{1'b0}};
    for (slot = 0; slot < 2 * LANES; slot = slot + 1) begin
      if (rounded_reg[slot][ROUNDED_W-1:SW-1] == {(ROUNDED_W - SW + 1) {rounded_reg[slot][ROUNDED_W-1]}}) begin
        out_next[slot*SW+:SW] = rounded_reg[slot][SW-1:0];
      end else begin
        out_next[slot*SW+:SW] = {
          rounded_reg[slot][ROUNDED_W-1], {(SW - 1) {~rounded_reg[slot][ROUNDED_W-1]}}
        };
        clipped[slot/2] = 1'b1;
      end
    end
  end

  reg [`HDFE_DAC_W-1:0] out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_reg <= CTRL_DEFAULT[`HDFE_DPD_BYPASS_BIT];
      out_reg    <= {`HDFE_DAC_W{1'b0}};
    end else if (adv) begin
      bypass_reg <= bypass_use;
      out_reg    <= bypass_use ? data_delay_reg[DELAY-1] : out_next;
    end
  end

  // saturated samples, cleared by the hardware reset only
  // A pair advanced in the first cycle of a path reset never reaches out_reg,
  // so it is not counted.
  reg  [31:0] sat_count_reg;
  reg  [ 1:0] sat_events_reg;
  wire        sat_step = rst_n & adv & ~bypass_use;
  wire [32:0] sat_sum = {1'b0, sat_count_reg} + {31'd0, sat_events_reg};

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      sat_events_reg <= 2'd0;
      sat_count_reg  <= 32'd0;
    end else begin
      sat_events_reg <= sat_step ? {1'b0, clipped[0]} + {1'b0, clipped[1]} : 2'd0;
      sat_count_reg  <= sat_sum[32] ? 32'hffff_ffff : sat_sum[31:0];
    end
  end

  assign m_data    = out_reg;
  assign m_sb      = sb_delay_reg[DELAY];
  assign cap_x     = data_delay_reg[DELAY];
  assign cap_u     = out_reg;
  assign cap_sb    = sb_delay_reg[DELAY];
  assign sat_count = sat_count_reg;

endmodule
