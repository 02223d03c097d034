`include "hdfe_defs.vh"

module hdfe_apb_regs #(
    parameter NUM_ANT   = 4,
    parameter NUM_LUT   = 12,
    parameter NUM_COEF  = 40,
    parameter NUM_LANES = 64
) (
    input  wire                                                   clk,
    input  wire                                                   rst_n,
    input  wire [                           `HDFE_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                                                   s_apb_psel,
    input  wire                                                   s_apb_penable,
    input  wire                                                   s_apb_pwrite,
    input  wire [                           `HDFE_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                         `HDFE_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                                            2:0] s_apb_pprot,
    output wire                                                   s_apb_pready,
    output wire [                           `HDFE_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                                   s_apb_pslverr,
    input  wire [                               `HDFE_TIME_W-1:0] time_count,
    output wire [                                    NUM_ANT-1:0] soft_path_rst,
    output wire                                                   soft_engine_rst,
    output wire [                        NUM_ANT*`HDFE_GRP_W-1:0] act_grp,
    output wire [                                    NUM_ANT-1:0] req_valid,
    output wire [                       NUM_ANT*`HDFE_MODE_W-1:0] req_mode,
    output wire [                                    NUM_ANT-1:0] req_flip,
    output wire [                       NUM_ANT*`HDFE_TIME_W-1:0] req_tag,
    output wire [                                    NUM_ANT-1:0] req_cancel,
    input  wire [                                    NUM_ANT-1:0] sw_busy,
    input  wire [                                    NUM_ANT-1:0] eng_owner,
    input  wire [                                    NUM_ANT-1:0] lut_busy,
    input  wire [                                    NUM_ANT-1:0] land_copy,
    input  wire [                   NUM_ANT*`HDFE_APB_DATA_W-1:0] commit_status,
    input  wire [                                 NUM_ANT*32-1:0] epoch,
    input  wire [                                    NUM_ANT-1:0] ev_reject,
    input  wire [                                    NUM_ANT-1:0] ev_flipref,
    input  wire [                                    NUM_ANT-1:0] ev_landed,
    output wire [                                    NUM_ANT-1:0] adapt_en,
    output wire [                   NUM_ANT*`HDFE_APB_DATA_W-1:0] obs_ant_ctrl,
    input  wire [NUM_ANT*`HDFE_ANT_COUNTERS*`HDFE_APB_DATA_W-1:0] counters,
    output wire [                           `HDFE_APB_DATA_W-1:0] obs_ctrl,
    output wire                                                   obs_single,
    input  wire                                                   ev_label_lost,
    output wire [                                           15:0] obs_settle,
    output wire [                                            5:0] tdd_slots,
    output wire [                               `HDFE_TIME_W-1:0] tdd_t0,
    output wire [      `HDFE_DL_SLOTS*`HDFE_SYMBOLS_PER_SLOT-1:0] dl_pattern,
    input  wire [                           `HDFE_APB_DATA_W-1:0] obs_status,
    input  wire [                           `HDFE_APB_DATA_W-1:0] cap_tag,
    input  wire [                               `HDFE_TIME_W-1:0] cap_time,
    input  wire [                             `HDFE_REASON_W-1:0] cap_reason,
    input  wire [                           `HDFE_APB_DATA_W-1:0] cap_done_count,
    input  wire [                           `HDFE_APB_DATA_W-1:0] cap_discard_count,
    input  wire                                                   ev_cap_done,
    input  wire                                                   ev_cap_discard,
    output wire                                                   eng_reg_sel,
    output wire                                                   eng_reg_write,
    output wire [                           `HDFE_APB_ADDR_W-1:0] eng_reg_addr,
    output wire [                           `HDFE_APB_DATA_W-1:0] eng_reg_wdata,
    output wire [                           `HDFE_APB_DATA_W-1:0] eng_reg_wmask,
    input  wire [                           `HDFE_APB_DATA_W-1:0] eng_reg_rdata,
    input  wire                                                   eng_reg_mapped,
    input  wire                                                   eng_reg_wr_error,
    input  wire [                                            3:0] ev_engine,
    output wire [                                    NUM_ANT-1:0] ovp_clear,
    input  wire [                                    NUM_ANT-1:0] ovp_fault,
    input  wire [                                    NUM_ANT-1:0] ev_overpower,
    output wire [                                 NUM_ANT*32-1:0] meter_len,
    output wire [      NUM_ANT*`HDFE_CCDF_BINS*`HDFE_POWER_W-1:0] ccdf_thresh,
    output wire [                                    NUM_ANT-1:0] meter_ready_clear,
    output wire [                                    NUM_ANT-1:0] meter_overrun_clear,
    input  wire [                                    NUM_ANT-1:0] meter_ready,
    input  wire [                                    NUM_ANT-1:0] meter_overrun,
    input  wire [                 NUM_ANT*`HDFE_METER_SNAP_W-1:0] meter_snap,
    input  wire [                                    NUM_ANT-1:0] ev_meter,
    output wire                                                   irq
);

  localparam DATA_W = `HDFE_APB_DATA_W;
  localparam GRP_USED = `HDFE_GRP_PROT_MAPPED;
  localparam GRP_USED_W = GRP_USED * DATA_W;
  localparam ANT_SLOTS = 4;
  localparam ANT_SHIFT = 10;
  localparam SLOT_W = `HDFE_SYMBOLS_PER_SLOT;
  localparam BINS = `HDFE_CCDF_BINS;
  localparam COUNTER_LAST = `HDFE_ANT_STALL_CNT + 4 * (`HDFE_ANT_COUNTERS - 1);
  localparam [`HDFE_APB_ADDR_W-1:0] ANT_BASE = `HDFE_REG_ANT_BASE;
  localparam [ANT_SHIFT-1:0] SHADOW_OFF = `HDFE_ANT_SHADOW;
  localparam [ANT_SHIFT-1:0] ACTIVE_OFF = `HDFE_ANT_ACTIVE;

  // the small build has no LUTs 8 to 11, so DPD_DELAY2 is not stored
  localparam HAS_DELAY2 = NUM_LUT > 8;
  localparam [DATA_W-1:0] DEF_DELAY0 = HAS_DELAY2 ? `HDFE_DEF_DPD_DELAY0_LARGE :
      `HDFE_DEF_DPD_DELAY0_SMALL;
  localparam [DATA_W-1:0] DEF_DELAY1 = HAS_DELAY2 ? `HDFE_DEF_DPD_DELAY1_LARGE :
      `HDFE_DEF_DPD_DELAY1_SMALL;
  localparam [DATA_W-1:0] DEF_DELAY2 = HAS_DELAY2 ? `HDFE_DEF_DPD_DELAY2_LARGE : {DATA_W{1'b0}};
  localparam [GRP_USED_W-1:0] GRP_RESET = {
    `HDFE_DEF_OVP_CTRL,
    `HDFE_DEF_OVP_THRESH,
    `HDFE_DEF_OUT_RAMP,
    `HDFE_DEF_OUT_CTRL,
    `HDFE_DEF_TRIM,
    DEF_DELAY2,
    DEF_DELAY1,
    DEF_DELAY0,
    `HDFE_DEF_DPD_CTRL,
    `HDFE_DEF_CLIP_CEIL,
    `HDFE_DEF_CFR_CTRL,
    `HDFE_DEF_CFR_THRESH,
    `HDFE_DEF_CFR_CTRL,
    `HDFE_DEF_CFR_THRESH
  };
  localparam [DATA_W-1:0] KEEP_DELAY2 = HAS_DELAY2 ? `HDFE_KEEP_DPD_DELAY : {DATA_W{1'b0}};
  localparam [GRP_USED_W-1:0] GRP_KEEP = {
    `HDFE_KEEP_OVP_CTRL,
    `HDFE_KEEP_OVP_THRESH,
    `HDFE_KEEP_OUT_RAMP,
    `HDFE_KEEP_OUT_CTRL,
    `HDFE_KEEP_TRIM,
    KEEP_DELAY2,
    `HDFE_KEEP_DPD_DELAY,
    `HDFE_KEEP_DPD_DELAY,
    `HDFE_KEEP_DPD_CTRL,
    `HDFE_KEEP_CLIP_CEIL,
    `HDFE_KEEP_CFR_CTRL,
    `HDFE_KEEP_CFR_THRESH,
    `HDFE_KEEP_CFR_CTRL,
    `HDFE_KEEP_CFR_THRESH
  };

  // implemented bits
  localparam [DATA_W-1:0] ANT_BITS = (1 << NUM_ANT) - 1;
  localparam [DATA_W-1:0] SOFT_RESET_MASK = ANT_BITS | (1 << `HDFE_SOFT_ENGINE_BIT);
  localparam [DATA_W-1:0] IRQ_MASK = (ANT_BITS << `HDFE_IRQ_REJECT_LSB) |
      (ANT_BITS << `HDFE_IRQ_REFUSE_LSB) | (ANT_BITS << `HDFE_IRQ_FLIPREF_LSB) |
      (ANT_BITS << `HDFE_IRQ_LANDED_LSB) | (ANT_BITS << `HDFE_IRQ_OVERPWR_LSB) |
      (ANT_BITS << `HDFE_IRQ_METER_LSB) | (1 << `HDFE_IRQ_CAP_DONE) |
      (1 << `HDFE_IRQ_CAP_DISCARD) | (32'hf << `HDFE_IRQ_ADAPT_HALT) | (1 << `HDFE_IRQ_LABEL_OVF);
  localparam [DATA_W-1:0] OBS_CTRL_MASK = (1 << `HDFE_OBS_CONT_BIT) | (1 << `HDFE_OBS_HOLD_BIT);
  localparam [DATA_W-1:0] OBS_ANT_MASK = (1 << `HDFE_OBS_EN_BIT) |
      (((1 << `HDFE_OBS_DELAY_W) - 1) << `HDFE_OBS_DELAY_LSB);
  localparam [DATA_W-1:0] BUILD_VALUE = NUM_ANT | (NUM_LUT << 8) | (NUM_COEF << 16) |
      (NUM_LANES << 24);

  integer slot_write;
  integer slot_read;

  // bus decode
  // only the first cycle of an access acts, so a write, the TIME_HI latch and
  // the engine select happen once although every access takes a wait state
  // (the engine select and the clear strobes come from setup phase flops
  // below, one in the first access cycle only)
  reg ready_reg;
  wire apb_access = s_apb_psel & s_apb_penable & ~ready_reg;
  wire apb_write = apb_access & s_apb_pwrite;
  wire apb_read = apb_access & ~s_apb_pwrite;
  wire [`HDFE_APB_ADDR_W-1:0] addr = {s_apb_paddr[`HDFE_APB_ADDR_W-1:2], 2'b00};
  wire wr_bytes = |s_apb_pstrb;
  wire wr_en = apb_write & wr_bytes;
  wire [DATA_W-1:0] wr_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [DATA_W-1:0] wr_data = s_apb_pwdata & wr_mask;

  wire ant_space = addr[`HDFE_APB_ADDR_W-1:ANT_SHIFT+2] == ANT_BASE[`HDFE_APB_ADDR_W-1:ANT_SHIFT+2];
  wire [1:0] ant_sel = addr[ANT_SHIFT+1:ANT_SHIFT];
  wire [ANT_SHIFT-1:0] ant_off = addr[ANT_SHIFT-1:0];
  wire                    dl_space = (addr >= `HDFE_REG_DL_PATTERN) &
                                     (addr < `HDFE_REG_DL_PATTERN + 4 * `HDFE_DL_SLOTS);
  wire [5:0] dl_index = addr[7:2];

  // engine ranges, answered by the adaptation engine
  wire eng_global = (addr >= `HDFE_REG_ENG_BASE) & (addr <= `HDFE_REG_ENG_LAST);
  wire eng_ant = ant_space & ({30'd0, ant_sel} < NUM_ANT) & (ant_off >= `HDFE_ANT_COEF_MAP) &
      (ant_off <= `HDFE_ANT_ADAPT_LAST);
  wire eng_space = eng_global | eng_ant;

  // commit control fields, taken in the setup phase
  // APB4 holds the address, data and strobes from the setup phase through the
  // access phase, so the commit control write is decoded from the setup phase.
  // The request outputs then come from flops and the busy and owner inputs,
  // and no bus input reaches the commit engine in the same cycle.
  wire setup_write = s_apb_psel & ~s_apb_penable & s_apb_pwrite & wr_bytes;
  wire setup_ctrl = setup_write & ant_space & (ant_off == `HDFE_ANT_COMMIT_CTRL);

  reg ctrl_request_reg;
  reg ctrl_cancel_reg;
  reg [`HDFE_MODE_W-1:0] ctrl_mode_reg;
  reg ctrl_flip_reg;
  reg ctrl_byte0_reg;

  // The engine register port, the fault clear and the meter clears are
  // decoded from the setup phase in the same way, so in the access cycle the
  // engine select and address and the clear strobes come from flops. Each
  // strobe flop is loaded in every cycle and is one only in the cycle after
  // a setup phase, the first access cycle.
  wire setup_phase = s_apb_psel & ~s_apb_penable;

  // A setup phase taken in reset acts only if its access phase follows,
  // because a requester that is reset with the block drops psel.
  wire in_access = s_apb_psel & s_apb_penable;

  reg eng_sel_reg;
  reg eng_write_reg;
  reg [`HDFE_APB_ADDR_W-1:2] eng_addr_reg;

  // A setup phase is taken in reset as well, so an access whose setup phase
  // falls in the last reset cycle acts like any other access.
  always @(posedge clk) begin
    eng_sel_reg <= setup_phase & eng_space;
    if (setup_phase) begin
      eng_write_reg <= s_apb_pwrite;
      eng_addr_reg  <= s_apb_paddr[`HDFE_APB_ADDR_W-1:2];
    end else if (~rst_n) begin
      eng_write_reg <= 1'b0;
      eng_addr_reg  <= {(`HDFE_APB_ADDR_W - 2) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (setup_ctrl) begin
      ctrl_request_reg <= wr_data[`HDFE_CC_REQUEST_BIT];
      ctrl_cancel_reg <= wr_data[`HDFE_CC_CANCEL_BIT];
      ctrl_mode_reg <= wr_data[`HDFE_CC_MODE_LSB+:`HDFE_MODE_W];
      ctrl_flip_reg <= wr_data[`HDFE_CC_FLIP_BIT];
      ctrl_byte0_reg <= s_apb_pstrb[0];
    end else if (~rst_n) begin
      ctrl_request_reg <= 1'b0;
      ctrl_cancel_reg <= 1'b0;
      ctrl_mode_reg <= {`HDFE_MODE_W{1'b0}};
      ctrl_flip_reg <= 1'b0;
      ctrl_byte0_reg <= 1'b0;
    end
  end

  `include "hdfe_merge.vh"

  // per-antenna blocks
  wire [ANT_SLOTS*DATA_W-1:0] ant_rdata;
  wire [       ANT_SLOTS-1:0] ant_mapped;
  wire [       ANT_SLOTS-1:0] ant_wr_error;
  wire [         NUM_ANT-1:0] ant_refused;
  wire [         NUM_ANT-1:0] ant_flip_refused;

  genvar a;
  generate
    for (a = 0; a < ANT_SLOTS; a = a + 1) begin : g_ant
      if (a < NUM_ANT) begin : g_on
        reg [GRP_USED_W-1:0] shadow_reg;
        reg [GRP_USED_W-1:0] shadow_next;
        reg [GRP_USED_W-1:0] active_reg;
        reg [`HDFE_TIME_W-1:0] tag_reg;
        reg adapt_reg;
        reg [DATA_W-1:0] obs_ant_reg;
        reg [DATA_W-1:0] meter_len_reg;
        reg [BINS*DATA_W-1:0] ccdf_reg;
        reg [DATA_W-1:0] rdata;
        reg mapped;
        reg read_only;
        reg ctrl_write_reg;
        wire ctrl_write = ctrl_write_reg & in_access;
        integer write_word;
        integer read_word;

        wire sel = ant_space & (ant_sel == a);
        wire ant_write = wr_en & sel;
        wire [3:0] word = ant_off[5:2];
        wire in_shadow = (ant_off[ANT_SHIFT-1:6] == SHADOW_OFF[ANT_SHIFT-1:6]) & (word < GRP_USED);
        wire in_active = (ant_off[ANT_SHIFT-1:6] == ACTIVE_OFF[ANT_SHIFT-1:6]) & (word < GRP_USED);
        wire in_counter = (ant_off >= `HDFE_ANT_STALL_CNT) & (ant_off <= COUNTER_LAST);
        wire [2:0] counter_index = ant_off[4:2];
        wire in_ccdf_thresh = (ant_off >= `HDFE_ANT_CCDF_THRESH) & (ant_off < `HDFE_ANT_CCDF_COUNT);
        wire in_ccdf_count = (ant_off >= `HDFE_ANT_CCDF_COUNT) & (ant_off <= `HDFE_ANT_CCDF_LAST);
        wire [2:0] bin_index = ant_off[4:2];
        wire [`HDFE_METER_SNAP_W-1:0] snap = meter_snap[a*`HDFE_METER_SNAP_W+:`HDFE_METER_SNAP_W];
        wire [DATA_W-1:0] status = commit_status[a*DATA_W+:DATA_W];
        wire busy = sw_busy[a];

        // commit control write, in the first access cycle
        wire ctrl_bad = ctrl_request_reg &
            (ctrl_cancel_reg | (&ctrl_mode_reg) | busy | ~ctrl_byte0_reg);
        wire ctrl_flip_bad = ctrl_request_reg & ctrl_flip_reg & (eng_owner[a] | lut_busy[a]);
        wire tag_write = ant_write & ((ant_off == `HDFE_ANT_TAG_LO) | (ant_off == `HDFE_ANT_TAG_HI));
        wire shadow_write = ant_write & in_shadow;

        // fault clear, refused while a commit could still unmute under the fault
        // The fault and meter status writes are decoded in the setup phase and
        // act in the first access cycle, from flops.
        wire setup_sel = setup_write & sel;
        reg fault_write_reg;
        reg ready_clear_reg;
        reg overrun_clear_reg;

        always @(posedge clk) begin
          fault_write_reg <= setup_sel & (ant_off == `HDFE_ANT_OVP_STATUS) &
              wr_data[`HDFE_OVP_FAULT_BIT];
          ready_clear_reg <= setup_sel & (ant_off == `HDFE_ANT_METER_STATUS) &
              wr_data[`HDFE_METER_READY_BIT];
          overrun_clear_reg <= setup_sel & (ant_off == `HDFE_ANT_METER_STATUS) &
              wr_data[`HDFE_METER_OVERRUN_BIT];
        end

        wire fault_write = fault_write_reg & in_access;
        wire fault_refused = fault_write & (status[`HDFE_CS_FLIGHT_BIT] | land_copy[a]);

        assign ovp_clear[a] = fault_write & ~fault_refused;
        assign meter_ready_clear[a] = ready_clear_reg & in_access;
        assign meter_overrun_clear[a] = overrun_clear_reg & in_access;

        assign req_valid[a] = ctrl_write & ctrl_request_reg & ~ctrl_bad & ~ctrl_flip_bad;
        assign req_cancel[a] = ctrl_write & ctrl_cancel_reg & ~ctrl_request_reg;
        assign req_mode[a*`HDFE_MODE_W+:`HDFE_MODE_W] = ctrl_mode_reg;
        assign req_flip[a] = ctrl_flip_reg;
        assign req_tag[a*`HDFE_TIME_W+:`HDFE_TIME_W] = tag_reg;
        assign ant_refused[a] = ctrl_write & ctrl_bad;
        assign ant_flip_refused[a] = ctrl_write & ctrl_flip_bad;
        assign ant_wr_error[a] = (ctrl_write & (ctrl_bad | ctrl_flip_bad)) |
                                 ((tag_write | shadow_write) & busy) | (ant_write & read_only) |
                                 fault_refused;

        // shadow write, one word
        always @* begin
          shadow_next = shadow_reg;
          for (write_word = 0; write_word < GRP_USED; write_word = write_word + 1) begin
            if (word == write_word[3:0]) begin
              shadow_next[write_word*DATA_W+:DATA_W] = merge(
                shadow_reg[write_word*DATA_W+:DATA_W],
                s_apb_pwdata,
                wr_mask,
                GRP_KEEP[write_word*DATA_W+:DATA_W]
              );
            end
          end
        end

        always @(posedge clk) begin
          ctrl_write_reg <= setup_ctrl & (ant_sel == a);
        end

        always @(posedge clk) begin
          if (~rst_n) begin
            shadow_reg <= GRP_RESET;
            active_reg <= GRP_RESET;
            tag_reg <= {`HDFE_TIME_W{1'b0}};
            adapt_reg <= 1'b0;
            obs_ant_reg <= {DATA_W{1'b0}};
            meter_len_reg <= `HDFE_DEF_METER_LEN;
            ccdf_reg <= {(BINS * DATA_W) {1'b0}};
          end else begin
            if (shadow_write & ~busy) shadow_reg <= shadow_next;
            if (land_copy[a]) active_reg <= shadow_reg;
            if (tag_write & ~busy) begin
              if (ant_off == `HDFE_ANT_TAG_LO)
                tag_reg[DATA_W-1:0] <= merge(
                    tag_reg[DATA_W-1:0], s_apb_pwdata, wr_mask, {DATA_W{1'b1}}
                );
              else
                tag_reg[`HDFE_TIME_W-1:DATA_W] <= merge(
                    tag_reg[`HDFE_TIME_W-1:DATA_W], s_apb_pwdata, wr_mask, {DATA_W{1'b1}}
                );
            end
            if (ant_write & (ant_off == `HDFE_ANT_ADAPT_CTRL) & s_apb_pstrb[0])
              adapt_reg <= s_apb_pwdata[0];
            if (ant_write & (ant_off == `HDFE_ANT_OBS_CTRL))
              obs_ant_reg <= merge(obs_ant_reg, s_apb_pwdata, wr_mask, OBS_ANT_MASK);
            if (ant_write & (ant_off == `HDFE_ANT_METER_LEN))
              meter_len_reg <= merge(meter_len_reg, s_apb_pwdata, wr_mask, {DATA_W{1'b1}});
            for (write_word = 0; write_word < BINS; write_word = write_word + 1)
            if (ant_write && in_ccdf_thresh && (bin_index == write_word[2:0]))
              ccdf_reg[write_word*DATA_W+:DATA_W] <= merge(
                  ccdf_reg[write_word*DATA_W+:DATA_W], s_apb_pwdata, wr_mask, {DATA_W{1'b1}}
              );
          end
        end

        // read mux
        always @* begin
          rdata = {DATA_W{1'b0}};
          mapped = 1'b1;
          read_only = 1'b0;
          read_word = 0;
          if (in_shadow) begin
            for (read_word = 0; read_word < GRP_USED; read_word = read_word + 1)
            if (word == read_word[3:0]) rdata = shadow_reg[read_word*DATA_W+:DATA_W];
          end else if (in_active) begin
            read_only = 1'b1;
            for (read_word = 0; read_word < GRP_USED; read_word = read_word + 1)
            if (word == read_word[3:0]) rdata = active_reg[read_word*DATA_W+:DATA_W];
          end else if (in_ccdf_thresh) begin
            for (read_word = 0; read_word < BINS; read_word = read_word + 1)
            if (bin_index == read_word[2:0]) rdata = ccdf_reg[read_word*DATA_W+:DATA_W];
          end else if (in_ccdf_count) begin
            read_only = 1'b1;
            for (read_word = 0; read_word < BINS; read_word = read_word + 1)
            if (bin_index == read_word[2:0]) rdata = snap[(4+read_word)*DATA_W+:DATA_W];
          end else if (in_counter) begin
            read_only = 1'b1;
            for (read_word = 0; read_word < `HDFE_ANT_COUNTERS; read_word = read_word + 1)
            if (counter_index == read_word[2:0])
              rdata = counters[(a*`HDFE_ANT_COUNTERS+read_word)*DATA_W+:DATA_W];
          end else begin
            case (ant_off)
              `HDFE_ANT_COMMIT_CTRL: begin
                rdata[`HDFE_CC_MODE_LSB+:`HDFE_MODE_W] = status[`HDFE_CS_MODE_LSB+:`HDFE_MODE_W] &
                                                        {`HDFE_MODE_W{status[`HDFE_CS_PENDING_BIT]}};
                rdata[`HDFE_CC_FLIP_BIT] = status[`HDFE_CS_PENDING_BIT] &
                                           status[`HDFE_CS_FLIPPEND_BIT];
              end
              `HDFE_ANT_TAG_LO: rdata = tag_reg[DATA_W-1:0];
              `HDFE_ANT_TAG_HI: rdata = tag_reg[`HDFE_TIME_W-1:DATA_W];
              `HDFE_ANT_COMMIT_STAT: begin
                rdata = status;
                read_only = 1'b1;
              end
              `HDFE_ANT_EPOCH: begin
                rdata = epoch[a*32+:32];
                read_only = 1'b1;
              end
              `HDFE_ANT_ADAPT_CTRL: rdata[0] = adapt_reg;
              `HDFE_ANT_OBS_CTRL: rdata = obs_ant_reg;
              `HDFE_ANT_OVP_STATUS: rdata[`HDFE_OVP_FAULT_BIT] = ovp_fault[a];
              `HDFE_ANT_METER_STATUS: begin
                rdata[`HDFE_METER_READY_BIT]   = meter_ready[a];
                rdata[`HDFE_METER_OVERRUN_BIT] = meter_overrun[a];
              end
              `HDFE_ANT_METER_LEN: rdata = meter_len_reg;
              `HDFE_ANT_METER_WINDOW: begin
                rdata = snap[0+:DATA_W];
                read_only = 1'b1;
              end
              `HDFE_ANT_POWER_SUM_LO: begin
                rdata = snap[DATA_W+:DATA_W];
                read_only = 1'b1;
              end
              `HDFE_ANT_POWER_SUM_HI: begin
                rdata = snap[2*DATA_W+:DATA_W];
                read_only = 1'b1;
              end
              `HDFE_ANT_POWER_PEAK: begin
                rdata = snap[3*DATA_W+:DATA_W];
                read_only = 1'b1;
              end
              default: mapped = 1'b0;
            endcase
          end
        end

        assign ant_rdata[a*DATA_W+:DATA_W] = rdata;
        assign ant_mapped[a] = mapped;
        assign act_grp[a*`HDFE_GRP_W+:`HDFE_GRP_W] = {
          {(`HDFE_GRP_W - GRP_USED_W) {1'b0}}, active_reg
        };
        assign adapt_en[a] = adapt_reg;
        assign obs_ant_ctrl[a*DATA_W+:DATA_W] = obs_ant_reg;
        assign meter_len[a*DATA_W+:DATA_W] = meter_len_reg;
        assign ccdf_thresh[a*BINS*DATA_W+:BINS*DATA_W] = ccdf_reg;
      end else begin : g_off
        assign ant_rdata[a*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign ant_mapped[a] = 1'b0;
        assign ant_wr_error[a] = 1'b0;
      end
    end
  endgenerate

  // global and observation registers
  reg [DATA_W-1:0] soft_reset_reg;
  reg [DATA_W-1:0] time_hi_reg;
  reg [DATA_W-1:0] irq_status_reg;
  reg [DATA_W-1:0] irq_status_next;
  reg [DATA_W-1:0] irq_enable_reg;
  reg [DATA_W-1:0] irq_enable_next;
  reg irq_reg;
  reg [DATA_W-1:0] obs_ctrl_reg;
  reg obs_single_reg;
  reg label_lost_reg;
  reg [15:0] obs_settle_reg;
  reg [5:0] tdd_slots_reg;
  reg [`HDFE_TIME_W-1:0] tdd_t0_reg;
  reg [`HDFE_DL_SLOTS*SLOT_W-1:0] dl_pattern_reg;
  reg [DATA_W-1:0] global_rdata;
  reg global_mapped;
  reg global_read_only;
  reg [DATA_W-1:0] dl_word;

  wire global_wr = wr_en & ~ant_space;
  wire time_lo_read = apb_read & (addr == `HDFE_REG_TIME_LO);
  wire irq_status_write = global_wr & (addr == `HDFE_REG_IRQ_STATUS);
  wire irq_enable_write = global_wr & (addr == `HDFE_REG_IRQ_ENABLE);
  wire obs_ctrl_write = global_wr & (addr == `HDFE_REG_OBS_CTRL);
  wire lost_clear = obs_ctrl_write & wr_data[`HDFE_OBS_LOST_CLEAR_BIT];
  wire [DATA_W-1:0] settle_merged = merge(
      {16'd0, obs_settle_reg}, s_apb_pwdata, wr_mask, 32'h0000_ffff
  );
  wire [DATA_W-1:0] slots_merged = merge(
      {26'd0, tdd_slots_reg}, s_apb_pwdata, wr_mask, 32'h0000_003f
  );
  wire [DATA_W-1:0] dl_merged = merge(dl_word, s_apb_pwdata, wr_mask, (1 << SLOT_W) - 1);

  // interrupt events
  wire [DATA_W-1:0] irq_events = (({{(DATA_W - NUM_ANT) {1'b0}}, ev_reject}) << `HDFE_IRQ_REJECT_LSB) |
      (({{(DATA_W - NUM_ANT) {1'b0}}, ant_refused}) << `HDFE_IRQ_REFUSE_LSB) |
      (({{(DATA_W - NUM_ANT) {1'b0}}, ev_flipref | ant_flip_refused}) << `HDFE_IRQ_FLIPREF_LSB) |
      (({{(DATA_W - NUM_ANT) {1'b0}}, ev_landed}) << `HDFE_IRQ_LANDED_LSB) |
      ({{(DATA_W - 1) {1'b0}}, ev_cap_done} << `HDFE_IRQ_CAP_DONE) |
      ({{(DATA_W - 1) {1'b0}}, ev_cap_discard} << `HDFE_IRQ_CAP_DISCARD) |
      ({{(DATA_W - 4) {1'b0}}, ev_engine} << `HDFE_IRQ_ADAPT_HALT) |
      ({{(DATA_W - 1) {1'b0}}, ev_label_lost} << `HDFE_IRQ_LABEL_OVF) |
      (({{(DATA_W - NUM_ANT) {1'b0}}, ev_overpower}) << `HDFE_IRQ_OVERPWR_LSB) |
      (({{(DATA_W - NUM_ANT) {1'b0}}, ev_meter}) << `HDFE_IRQ_METER_LSB);

  always @* begin
    irq_status_next = irq_status_reg;
    if (irq_status_write) irq_status_next = irq_status_reg & ~wr_data;
    irq_status_next = (irq_status_next | irq_events) & IRQ_MASK;

    irq_enable_next = irq_enable_reg;
    if (irq_enable_write) irq_enable_next = merge(irq_enable_reg, s_apb_pwdata, wr_mask, IRQ_MASK);
  end

  always @(posedge clk) begin
    if (~rst_n) begin
      soft_reset_reg <= {DATA_W{1'b0}};
      time_hi_reg <= {DATA_W{1'b0}};
      irq_status_reg <= {DATA_W{1'b0}};
      irq_enable_reg <= {DATA_W{1'b0}};
      irq_reg <= 1'b0;
      obs_ctrl_reg <= {DATA_W{1'b0}};
      obs_single_reg <= 1'b0;
      label_lost_reg <= 1'b0;
      obs_settle_reg <= 16'd0;
      tdd_slots_reg <= 6'd0;
      tdd_t0_reg <= {`HDFE_TIME_W{1'b0}};
      dl_pattern_reg <= {(`HDFE_DL_SLOTS * SLOT_W) {1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg <= |(irq_status_next & irq_enable_next);
      obs_single_reg <= obs_ctrl_write & wr_data[`HDFE_OBS_SINGLE_BIT];
      if (ev_label_lost) label_lost_reg <= 1'b1;
      else if (lost_clear) label_lost_reg <= 1'b0;
      if (time_lo_read) time_hi_reg <= time_count[`HDFE_TIME_W-1:DATA_W];
      if (obs_ctrl_write) obs_ctrl_reg <= merge(obs_ctrl_reg, s_apb_pwdata, wr_mask, OBS_CTRL_MASK);
      if (global_wr) begin
        case (addr)
          `HDFE_REG_SOFT_RESET:
          soft_reset_reg <= merge(soft_reset_reg, s_apb_pwdata, wr_mask, SOFT_RESET_MASK);
          `HDFE_REG_OBS_SETTLE: obs_settle_reg <= settle_merged[15:0];
          `HDFE_REG_TDD_CTRL: tdd_slots_reg <= slots_merged[5:0];
          `HDFE_REG_TDD_T0_LO:
          tdd_t0_reg[DATA_W-1:0] <= merge(
              tdd_t0_reg[DATA_W-1:0], s_apb_pwdata, wr_mask, {DATA_W{1'b1}}
          );
          `HDFE_REG_TDD_T0_HI:
          tdd_t0_reg[`HDFE_TIME_W-1:DATA_W] <= merge(
              tdd_t0_reg[`HDFE_TIME_W-1:DATA_W], s_apb_pwdata, wr_mask, {DATA_W{1'b1}}
          );
          default: ;
        endcase
        for (slot_write = 0; slot_write < `HDFE_DL_SLOTS; slot_write = slot_write + 1)
        if (dl_space && (dl_index == slot_write[5:0]))
          dl_pattern_reg[slot_write*SLOT_W+:SLOT_W] <= dl_merged[SLOT_W-1:0];
      end
    end
  end

  // global read mux
  always @* begin
    dl_word = {DATA_W{1'b0}};
    for (slot_read = 0; slot_read < `HDFE_DL_SLOTS; slot_read = slot_read + 1)
    if (dl_index == slot_read[5:0]) dl_word[SLOT_W-1:0] = dl_pattern_reg[slot_read*SLOT_W+:SLOT_W];

    global_rdata = {DATA_W{1'b0}};
    global_mapped = 1'b1;
    global_read_only = 1'b1;
    if (dl_space) begin
      global_read_only = 1'b0;
      global_rdata = dl_word;
    end else begin
      case (addr)
        `HDFE_REG_ID: global_rdata = `HDFE_ID_VALUE;
        `HDFE_REG_BUILD: global_rdata = BUILD_VALUE;
        `HDFE_REG_SOFT_RESET: begin
          global_rdata = soft_reset_reg;
          global_read_only = 1'b0;
        end
        `HDFE_REG_TIME_LO: global_rdata = time_count[DATA_W-1:0];
        `HDFE_REG_TIME_HI: global_rdata = time_hi_reg;
        `HDFE_REG_IRQ_STATUS: begin
          global_rdata = irq_status_reg;
          global_read_only = 1'b0;
        end
        `HDFE_REG_IRQ_ENABLE: begin
          global_rdata = irq_enable_reg;
          global_read_only = 1'b0;
        end
        `HDFE_REG_IRQ_PENDING: global_rdata = irq_status_reg & irq_enable_reg;
        `HDFE_REG_OBS_CTRL: begin
          global_rdata = obs_ctrl_reg;
          global_read_only = 1'b0;
        end
        `HDFE_REG_OBS_SETTLE: begin
          global_rdata[15:0] = obs_settle_reg;
          global_read_only   = 1'b0;
        end
        `HDFE_REG_OBS_STATUS: begin
          global_rdata = obs_status;
          global_rdata[`HDFE_OBS_ST_LOST_BIT] = label_lost_reg;
        end
        `HDFE_REG_CAP_TAG: global_rdata = cap_tag;
        `HDFE_REG_CAP_TIME_LO: global_rdata = cap_time[DATA_W-1:0];
        `HDFE_REG_CAP_TIME_HI: global_rdata = cap_time[`HDFE_TIME_W-1:DATA_W];
        `HDFE_REG_CAP_REASON: global_rdata[`HDFE_REASON_W-1:0] = cap_reason;
        `HDFE_REG_CAP_DONE: global_rdata = cap_done_count;
        `HDFE_REG_CAP_DISCARD: global_rdata = cap_discard_count;
        `HDFE_REG_TDD_CTRL: begin
          global_rdata[5:0] = tdd_slots_reg;
          global_read_only  = 1'b0;
        end
        `HDFE_REG_TDD_T0_LO: begin
          global_rdata = tdd_t0_reg[DATA_W-1:0];
          global_read_only = 1'b0;
        end
        `HDFE_REG_TDD_T0_HI: begin
          global_rdata = tdd_t0_reg[`HDFE_TIME_W-1:DATA_W];
          global_read_only = 1'b0;
        end
        default: global_mapped = 1'b0;
      endcase
    end
  end

  // pprot is ignored, and the narrow registers drop the upper merge bits
  wire unused_bits = &{
    1'b0,
    s_apb_pprot,
    s_apb_paddr[1:0],
    settle_merged[DATA_W-1:16],
    slots_merged[DATA_W-1:6],
    dl_merged[DATA_W-1:SLOT_W]
  };

  // response
  wire [DATA_W-1:0] sel_ant_rdata = ant_rdata[ant_sel*DATA_W+:DATA_W];
  wire [DATA_W-1:0] sel_rdata = eng_space ? eng_reg_rdata :
      (ant_space ? sel_ant_rdata : global_rdata);
  wire sel_mapped = eng_space ? eng_reg_mapped : (ant_space ? ant_mapped[ant_sel] : global_mapped);
  wire sel_wr_error = eng_space ? eng_reg_wr_error :
      (ant_space ? ant_wr_error[ant_sel] : global_read_only);

  reg [DATA_W-1:0] rdata_reg;
  reg slverr_reg;

  // response registers, presented in the second access cycle
  always @(posedge clk) begin
    if (~rst_n) begin
      ready_reg  <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
      slverr_reg <= 1'b0;
    end else begin
      ready_reg  <= apb_access;
      rdata_reg  <= apb_read ? sel_rdata : {DATA_W{1'b0}};
      slverr_reg <= apb_access & (~sel_mapped | (wr_en & sel_wr_error));
    end
  end

  assign s_apb_pready = ready_reg;
  assign s_apb_prdata = rdata_reg;
  assign s_apb_pslverr = slverr_reg;

  assign eng_reg_sel = eng_sel_reg & in_access;
  assign eng_reg_write = eng_write_reg;
  assign eng_reg_addr = {eng_addr_reg, 2'b00};
  assign eng_reg_wdata = s_apb_pwdata;
  assign eng_reg_wmask = wr_mask;

  assign soft_path_rst = soft_reset_reg[NUM_ANT-1:0];
  assign soft_engine_rst = soft_reset_reg[`HDFE_SOFT_ENGINE_BIT];
  assign irq = irq_reg;
  assign obs_ctrl = obs_ctrl_reg;
  assign obs_single = obs_single_reg;
  assign obs_settle = obs_settle_reg;
  assign tdd_slots = tdd_slots_reg;
  assign tdd_t0 = tdd_t0_reg;
  assign dl_pattern = dl_pattern_reg;

endmodule
