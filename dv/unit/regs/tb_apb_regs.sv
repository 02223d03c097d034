`include "hdfe_defs.vh"

// bench arithmetic mixes int and vectors on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off CASEINCOMPLETE
// verilator lint_off BLKSEQ
// verilator lint_off MULTIDRIVEN

module tb_apb_regs #(
    parameter int NUM_ANT   = 4,
    parameter int NUM_LUT   = 12,
    parameter int NUM_COEF  = 40,
    parameter int NUM_LANES = 64
);

  localparam int GRP_W = `HDFE_GRP_W;
  localparam int CNT_W = `HDFE_ANT_COUNTERS * 32;
  localparam int SNAP_W = `HDFE_METER_SNAP_W;
  localparam int CCDF_W = `HDFE_CCDF_BINS * `HDFE_POWER_W;
  localparam int DL_W = `HDFE_DL_SLOTS * `HDFE_SYMBOLS_PER_SLOT;
  localparam int MAX_WAITS_ABORT = 16;
  localparam logic [31:0] BUILD_VALUE = NUM_ANT | (NUM_LUT << 8) | (NUM_COEF << 16) |
      (NUM_LANES << 24);

  // register identifiers
  typedef enum int {
    R_HOLE,
    R_ID,
    R_BUILD,
    R_SOFT,
    R_TIME_LO,
    R_TIME_HI,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_IRQ_PENDING,
    R_OBS_CTRL,
    R_OBS_SETTLE,
    R_OBS_STATUS,
    R_CAP_TAG,
    R_CAP_TIME_LO,
    R_CAP_TIME_HI,
    R_CAP_REASON,
    R_CAP_DONE,
    R_CAP_DISCARD,
    R_TDD_CTRL,
    R_TDD_T0_LO,
    R_TDD_T0_HI,
    R_DL_PATTERN,
    R_ENGINE,
    R_SHADOW,
    R_ACTIVE,
    R_COMMIT_CTRL,
    R_TAG_LO,
    R_TAG_HI,
    R_COMMIT_STATUS,
    R_EPOCH,
    R_ADAPT_CTRL,
    R_OBS_ANT_CTRL,
    R_COUNTER,
    R_OVP_STATUS,
    R_METER_STATUS,
    R_METER_LEN,
    R_SNAPSHOT,
    R_CCDF_THRESH
  } reg_id_t;

  typedef enum int {
    A_NONE,
    A_RW,
    A_RO,
    A_W1C,
    A_CTRL,
    A_ENG
  } access_t;

  typedef struct {
    reg_id_t         id;
    access_t access;
    int              ant;
    int              index;
    logic [31:0]     mask;
    logic [31:0]     reset;
    logic [31:0]     care;
    bit              beyond;
  } reg_t;

  // clock, reset, cycle count
  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int seed;
  longint watchdog_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // apb requester
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;

  // bench models towards the unit
  logic [63:0] time_count;
  logic [NUM_ANT-1:0] sw_busy;
  logic [NUM_ANT-1:0] eng_owner;
  logic [NUM_ANT-1:0] lut_busy = '0;
  logic [NUM_ANT-1:0] land_copy;
  logic [NUM_ANT*32-1:0] commit_status;
  logic [NUM_ANT*32-1:0] epoch;
  logic [NUM_ANT-1:0] ev_reject;
  logic [NUM_ANT-1:0] ev_flipref;
  logic [NUM_ANT-1:0] ev_landed;
  logic [NUM_ANT*CNT_W-1:0] counters;
  logic [31:0] obs_status;
  logic [31:0] cap_tag;
  logic [63:0] cap_time;
  logic [3:0] cap_reason;
  logic [31:0] cap_done_count;
  logic [31:0] cap_discard_count;
  logic ev_cap_done;
  logic ev_label_lost;
  logic ev_cap_discard;
  logic [31:0] eng_reg_rdata;
  logic eng_reg_mapped;
  logic eng_reg_wr_error;
  logic [3:0] ev_engine;
  logic [NUM_ANT-1:0] ovp_fault;
  logic [NUM_ANT-1:0] ev_overpower;
  logic [NUM_ANT-1:0] meter_ready;
  logic [NUM_ANT-1:0] meter_overrun;
  logic [NUM_ANT*SNAP_W-1:0] meter_snap;
  logic [NUM_ANT-1:0] ev_meter;

  // unit outputs
  wire [NUM_ANT-1:0] soft_path_rst;
  wire soft_engine_rst;
  wire [NUM_ANT*GRP_W-1:0] act_grp;
  wire [NUM_ANT-1:0] req_valid;
  wire [NUM_ANT*2-1:0] req_mode;
  wire [NUM_ANT-1:0] req_flip;
  wire [NUM_ANT*64-1:0] req_tag;
  wire [NUM_ANT-1:0] req_cancel;
  wire [NUM_ANT-1:0] adapt_en;
  wire [NUM_ANT*32-1:0] obs_ant_ctrl;
  wire [31:0] obs_ctrl;
  wire obs_single;
  wire [15:0] obs_settle;
  wire [5:0] tdd_slots;
  wire [63:0] tdd_t0;
  wire [DL_W-1:0] dl_pattern;
  wire eng_reg_sel;
  wire eng_reg_write;
  wire [15:0] eng_reg_addr;
  wire [31:0] eng_reg_wdata;
  wire [31:0] eng_reg_wmask;
  wire [NUM_ANT-1:0] ovp_clear;
  wire [NUM_ANT*32-1:0] meter_len;
  wire [NUM_ANT*CCDF_W-1:0] ccdf_thresh;
  wire [NUM_ANT-1:0] meter_ready_clear;
  wire [NUM_ANT-1:0] meter_overrun_clear;
  wire irq;

  hdfe_apb_regs #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LUT  (NUM_LUT),
      .NUM_COEF (NUM_COEF),
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_paddr        (paddr),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pstrb),
      .s_apb_pprot        (pprot),
      .s_apb_pready       (pready),
      .s_apb_prdata       (prdata),
      .s_apb_pslverr      (pslverr),
      .time_count         (time_count),
      .soft_path_rst      (soft_path_rst),
      .soft_engine_rst    (soft_engine_rst),
      .act_grp            (act_grp),
      .req_valid          (req_valid),
      .req_mode           (req_mode),
      .req_flip           (req_flip),
      .req_tag            (req_tag),
      .req_cancel         (req_cancel),
      .sw_busy            (sw_busy),
      .eng_owner          (eng_owner),
      .lut_busy           (lut_busy),
      .land_copy          (land_copy),
      .commit_status      (commit_status),
      .epoch              (epoch),
      .ev_reject          (ev_reject),
      .ev_flipref         (ev_flipref),
      .ev_landed          (ev_landed),
      .adapt_en           (adapt_en),
      .obs_ant_ctrl       (obs_ant_ctrl),
      .counters           (counters),
      .obs_ctrl           (obs_ctrl),
      .obs_single         (obs_single),
      .ev_label_lost      (ev_label_lost),
      .obs_settle         (obs_settle),
      .tdd_slots          (tdd_slots),
      .tdd_t0             (tdd_t0),
      .dl_pattern         (dl_pattern),
      .obs_status         (obs_status),
      .cap_tag            (cap_tag),
      .cap_time           (cap_time),
      .cap_reason         (cap_reason),
      .cap_done_count     (cap_done_count),
      .cap_discard_count  (cap_discard_count),
      .ev_cap_done        (ev_cap_done),
      .ev_cap_discard     (ev_cap_discard),
      .eng_reg_sel        (eng_reg_sel),
      .eng_reg_write      (eng_reg_write),
      .eng_reg_addr       (eng_reg_addr),
      .eng_reg_wdata      (eng_reg_wdata),
      .eng_reg_wmask      (eng_reg_wmask),
      .eng_reg_rdata      (eng_reg_rdata),
      .eng_reg_mapped     (eng_reg_mapped),
      .eng_reg_wr_error   (eng_reg_wr_error),
      .ev_engine          (ev_engine),
      .ovp_clear          (ovp_clear),
      .ovp_fault          (ovp_fault),
      .ev_overpower       (ev_overpower),
      .meter_len          (meter_len),
      .ccdf_thresh        (ccdf_thresh),
      .meter_ready_clear  (meter_ready_clear),
      .meter_overrun_clear(meter_overrun_clear),
      .meter_ready        (meter_ready),
      .meter_overrun      (meter_overrun),
      .meter_snap         (meter_snap),
      .ev_meter           (ev_meter),
      .irq                (irq)
  );

  task automatic fail(input string text);
    errors++;
    if (errors <= 60) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // register table

  function automatic logic [31:0] group_mask(input int word);
    case (word)
      `HDFE_GRP_CFR1_THRESH, `HDFE_GRP_CFR2_THRESH, `HDFE_GRP_CLIP_CEIL: return 32'h0000_ffff;
      `HDFE_GRP_CFR1_CTRL, `HDFE_GRP_CFR2_CTRL: return 32'h0000_ff03;
      `HDFE_GRP_DPD_CTRL: return 32'hffff_0001;
      `HDFE_GRP_DPD_DELAY0, `HDFE_GRP_DPD_DELAY1: return 32'h7777_7777;
      `HDFE_GRP_DPD_DELAY2: return NUM_LUT > 8 ? 32'h7777_7777 : 32'h0;
      `HDFE_GRP_TRIM: return 32'hffff_ffff;
      `HDFE_GRP_OUT_CTRL: return 32'h0000_0001;
      `HDFE_GRP_OUT_RAMP: return 32'h0000_ffff;
      `HDFE_GRP_OVP_THRESH: return 32'hffff_ffff;
      `HDFE_GRP_OVP_CTRL: return 32'h0000_0007;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] group_default(input int word);
    case (word)
      `HDFE_GRP_CFR1_THRESH, `HDFE_GRP_CFR2_THRESH: return `HDFE_DEF_CFR_THRESH;
      `HDFE_GRP_CFR1_CTRL, `HDFE_GRP_CFR2_CTRL: return `HDFE_DEF_CFR_CTRL;
      `HDFE_GRP_CLIP_CEIL: return `HDFE_DEF_CLIP_CEIL;
      `HDFE_GRP_DPD_CTRL: return `HDFE_DEF_DPD_CTRL;
      `HDFE_GRP_DPD_DELAY0: return NUM_LUT > 8 ? `HDFE_DEF_DPD_DELAY0_LARGE : `HDFE_DEF_DPD_DELAY0_SMALL;
      `HDFE_GRP_DPD_DELAY1: return NUM_LUT > 8 ? `HDFE_DEF_DPD_DELAY1_LARGE : `HDFE_DEF_DPD_DELAY1_SMALL;
      `HDFE_GRP_DPD_DELAY2: return NUM_LUT > 8 ? `HDFE_DEF_DPD_DELAY2_LARGE : 32'h0;
      `HDFE_GRP_TRIM: return `HDFE_DEF_TRIM;
      `HDFE_GRP_OUT_CTRL: return `HDFE_DEF_OUT_CTRL;
      `HDFE_GRP_OUT_RAMP: return `HDFE_DEF_OUT_RAMP;
      `HDFE_GRP_OVP_THRESH: return `HDFE_DEF_OVP_THRESH;
      `HDFE_GRP_OVP_CTRL: return `HDFE_DEF_OVP_CTRL;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] irq_valid_mask();
    logic [31:0] mask;
    mask = 32'h7f00_0000;
    for (int a = 0; a < NUM_ANT; a++) mask |= 32'h0011_1111 << a;
    return mask;
  endfunction

  function automatic logic [31:0] soft_mask();
    return ((1 << NUM_ANT) - 1) | (1 << `HDFE_SOFT_ENGINE_BIT);
  endfunction

  function automatic reg_t make_reg(input reg_id_t id, input access_t access, input int ant,
                                    input int index, input logic [31:0] mask,
                                    input logic [31:0] reset);
    reg_t r;
    r.id = id;
    r.access = access;
    r.ant = ant;
    r.index = index;
    r.mask = mask;
    r.reset = reset;
    r.beyond = 0;
    // unlisted bits of a writable register read back as stored or as zero,
    // the specification says zero only for the interrupt registers and the
    // settings group
    r.care = access == A_RW && id != R_IRQ_ENABLE && id != R_SHADOW && mask != 0 ? mask : 32'hffff_ffff;
    if (id == R_OBS_CTRL) r.care = 32'h7;
    return r;
  endfunction

  function automatic reg_t decode(input logic [15:0] addr);
    reg_t r;
    int   ant;
    int   off;
    r = make_reg(R_HOLE, A_NONE, 0, 0, 0, 0);
    addr[1:0] = 2'b00;
    case (addr)
      `HDFE_REG_ID: return make_reg(R_ID, A_RO, 0, 0, 0, `HDFE_ID_VALUE);
      `HDFE_REG_BUILD: return make_reg(R_BUILD, A_RO, 0, 0, 0, BUILD_VALUE);
      `HDFE_REG_SOFT_RESET: return make_reg(R_SOFT, A_RW, 0, 0, soft_mask(), 0);
      `HDFE_REG_TIME_LO: return make_reg(R_TIME_LO, A_RO, 0, 0, 0, 0);
      `HDFE_REG_TIME_HI: return make_reg(R_TIME_HI, A_RO, 0, 0, 0, 0);
      `HDFE_REG_IRQ_STATUS: return make_reg(R_IRQ_STATUS, A_W1C, 0, 0, irq_valid_mask(), 0);
      `HDFE_REG_IRQ_ENABLE: return make_reg(R_IRQ_ENABLE, A_RW, 0, 0, irq_valid_mask(), 0);
      `HDFE_REG_IRQ_PENDING: return make_reg(R_IRQ_PENDING, A_RO, 0, 0, 0, 0);
      `HDFE_REG_OBS_CTRL: return make_reg(R_OBS_CTRL, A_RW, 0, 0, 32'h5, 0);
      `HDFE_REG_OBS_SETTLE: return make_reg(R_OBS_SETTLE, A_RW, 0, 0, 32'hffff, 0);
      `HDFE_REG_OBS_STATUS: return make_reg(R_OBS_STATUS, A_RO, 0, 0, 0, 0);
      `HDFE_REG_CAP_TAG: return make_reg(R_CAP_TAG, A_RO, 0, 0, 0, 0);
      `HDFE_REG_CAP_TIME_LO: return make_reg(R_CAP_TIME_LO, A_RO, 0, 0, 0, 0);
      `HDFE_REG_CAP_TIME_HI: return make_reg(R_CAP_TIME_HI, A_RO, 0, 0, 0, 0);
      `HDFE_REG_CAP_REASON: return make_reg(R_CAP_REASON, A_RO, 0, 0, 0, 0);
      `HDFE_REG_CAP_DONE: return make_reg(R_CAP_DONE, A_RO, 0, 0, 0, 0);
      `HDFE_REG_CAP_DISCARD: return make_reg(R_CAP_DISCARD, A_RO, 0, 0, 0, 0);
      `HDFE_REG_TDD_CTRL: return make_reg(R_TDD_CTRL, A_RW, 0, 0, 32'h3f, 0);
      `HDFE_REG_TDD_T0_LO: return make_reg(R_TDD_T0_LO, A_RW, 0, 0, 32'hffff_ffff, 0);
      `HDFE_REG_TDD_T0_HI: return make_reg(R_TDD_T0_HI, A_RW, 0, 0, 32'hffff_ffff, 0);
      default: ;
    endcase
    if (addr >= `HDFE_REG_DL_PATTERN && addr < `HDFE_REG_DL_PATTERN + 4 * `HDFE_DL_SLOTS)
      return make_reg(
          R_DL_PATTERN,
          A_RW,
          0,
          (addr - `HDFE_REG_DL_PATTERN) >> 2,
          (1 << `HDFE_SYMBOLS_PER_SLOT) - 1,
          0
      );
    if (addr >= `HDFE_REG_ENG_BASE && addr <= `HDFE_REG_ENG_LAST)
      return make_reg(R_ENGINE, A_ENG, 0, 0, 0, 0);
    if (addr < `HDFE_REG_ANT_BASE || addr >= `HDFE_REG_ANT_BASE + 4 * `HDFE_REG_ANT_STRIDE)
      return r;
    ant = (addr - `HDFE_REG_ANT_BASE) / `HDFE_REG_ANT_STRIDE;
    off = addr % `HDFE_REG_ANT_STRIDE;
    if (ant >= NUM_ANT) begin
      r.ant = ant;
      r.beyond = 1;
      return r;
    end
    if (off < 4 * 14)
      return make_reg(R_SHADOW, A_RW, ant, off >> 2, group_mask(off >> 2), group_default(off >> 2));
    if (off >= `HDFE_ANT_ACTIVE && off < `HDFE_ANT_ACTIVE + 4 * 14)
      return make_reg(
          R_ACTIVE,
          A_RO,
          ant,
          (off - `HDFE_ANT_ACTIVE) >> 2,
          0,
          group_default(
              (off - `HDFE_ANT_ACTIVE) >> 2)
      );
    case (off)
      `HDFE_ANT_COMMIT_CTRL: return make_reg(R_COMMIT_CTRL, A_CTRL, ant, 0, 0, 0);
      `HDFE_ANT_TAG_LO: return make_reg(R_TAG_LO, A_RW, ant, 0, 32'hffff_ffff, 0);
      `HDFE_ANT_TAG_HI: return make_reg(R_TAG_HI, A_RW, ant, 0, 32'hffff_ffff, 0);
      `HDFE_ANT_COMMIT_STAT: return make_reg(R_COMMIT_STATUS, A_RO, ant, 0, 0, 0);
      `HDFE_ANT_EPOCH: return make_reg(R_EPOCH, A_RO, ant, 0, 0, 0);
      `HDFE_ANT_ADAPT_CTRL: return make_reg(R_ADAPT_CTRL, A_RW, ant, 0, 32'h1, 0);
      `HDFE_ANT_OBS_CTRL: return make_reg(R_OBS_ANT_CTRL, A_RW, ant, 0, 32'h03ff_0001, 0);
      `HDFE_ANT_OVP_STATUS: return make_reg(R_OVP_STATUS, A_W1C, ant, 0, 32'h1, 0);
      `HDFE_ANT_METER_STATUS: return make_reg(R_METER_STATUS, A_W1C, ant, 0, 32'h3, 0);
      `HDFE_ANT_METER_LEN:
      return make_reg(R_METER_LEN, A_RW, ant, 0, 32'hffff_ffff, `HDFE_DEF_METER_LEN);
      `HDFE_ANT_METER_WINDOW: return make_reg(R_SNAPSHOT, A_RO, ant, 0, 0, 0);
      `HDFE_ANT_POWER_SUM_LO: return make_reg(R_SNAPSHOT, A_RO, ant, 1, 0, 0);
      `HDFE_ANT_POWER_SUM_HI: return make_reg(R_SNAPSHOT, A_RO, ant, 2, 0, 0);
      `HDFE_ANT_POWER_PEAK: return make_reg(R_SNAPSHOT, A_RO, ant, 3, 0, 0);
      default: ;
    endcase
    if (off >= `HDFE_ANT_STALL_CNT && off < `HDFE_ANT_STALL_CNT + 4 * `HDFE_ANT_COUNTERS)
      return make_reg(R_COUNTER, A_RO, ant, (off - `HDFE_ANT_STALL_CNT) >> 2, 0, 0);
    if (off >= `HDFE_ANT_COEF_MAP && off <= `HDFE_ANT_ADAPT_LAST)
      return make_reg(R_ENGINE, A_ENG, ant, 0, 0, 0);
    if (off >= `HDFE_ANT_CCDF_THRESH && off < `HDFE_ANT_CCDF_THRESH + 4 * `HDFE_CCDF_BINS)
      return make_reg(
          R_CCDF_THRESH, A_RW, ant, (off - `HDFE_ANT_CCDF_THRESH) >> 2, 32'hffff_ffff, 0
      );
    if (off >= `HDFE_ANT_CCDF_COUNT && off < `HDFE_ANT_CCDF_COUNT + 4 * `HDFE_CCDF_BINS)
      return make_reg(R_SNAPSHOT, A_RO, ant, 4 + ((off - `HDFE_ANT_CCDF_COUNT) >> 2), 0, 0);
    return r;
  endfunction

  function automatic logic [15:0] word_addr(input logic [15:0] addr);
    return {addr[15:2], 2'b00};
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // engine register port model: its own class table and array

  localparam int ENG_WORDS = 512 + 4 * 32;
  logic [31:0] eng_mem[ENG_WORDS];
  logic [31:0] eng_rw_mask[ENG_WORDS];
  logic [1:0] eng_class[ENG_WORDS];  // 0 unmapped, 1 read and write, 2 read only
  bit eng_locked;

  function automatic int eng_index(input logic [15:0] addr);
    int ant;
    int off;
    addr[1:0] = 2'b00;
    if (addr >= `HDFE_REG_ENG_BASE && addr <= `HDFE_REG_ENG_LAST)
      return (addr - `HDFE_REG_ENG_BASE) >> 2;
    if (addr < `HDFE_REG_ANT_BASE || addr >= `HDFE_REG_ANT_BASE + 4 * `HDFE_REG_ANT_STRIDE)
      return -1;
    ant = (addr - `HDFE_REG_ANT_BASE) / `HDFE_REG_ANT_STRIDE;
    off = addr % `HDFE_REG_ANT_STRIDE;
    if (off < `HDFE_ANT_COEF_MAP || off > `HDFE_ANT_ADAPT_LAST) return -1;
    return 512 + ant * 32 + ((off - `HDFE_ANT_COEF_MAP) >> 2);
  endfunction

  function automatic bit eng_is_map(input int index);
    return index >= 512 && ((index - 512) % 32) < 16;
  endfunction

  function automatic bit eng_mapped_at(input logic [15:0] addr);
    int index;
    index = eng_index(addr);
    return index >= 0 && eng_class[index] != 0;
  endfunction

  function automatic bit eng_wr_error_at(input logic [15:0] addr);
    int index;
    index = eng_index(addr);
    if (index < 0 || eng_class[index] == 0) return 1;
    return eng_class[index] == 2 || (eng_locked && eng_is_map(index));
  endfunction

  always @* begin
    int index;
    index = eng_index(eng_reg_addr);
    eng_reg_mapped = eng_mapped_at(eng_reg_addr);
    eng_reg_wr_error = eng_wr_error_at(eng_reg_addr);
    eng_reg_rdata = index >= 0 ? eng_mem[index] : 32'hdead_0000 ^ eng_reg_addr;
  end

  always @(posedge clk) begin
    int index;
    index = eng_index(eng_reg_addr);
    if (rst_n && eng_reg_sel && eng_reg_write && index >= 0 && eng_class[index] == 1 &&
        !(eng_locked && eng_is_map(
            index
        )))
      eng_mem[index] <= (eng_mem[index] & ~(eng_reg_wmask & eng_rw_mask[index])) |
          (eng_reg_wdata & eng_reg_wmask & eng_rw_mask[index]);
  end

  task automatic eng_init();
    for (int i = 0; i < ENG_WORDS; i++) begin
      int pick;
      pick = $urandom_range(9);
      eng_class[i] = pick < 4 ? 2'd0 : (pick < 8 ? 2'd1 : 2'd2);
      if (i >= 512 && (i - 512) / 32 >= NUM_ANT) eng_class[i] = 2'd0;
      eng_rw_mask[i] = $urandom();
      eng_mem[i] = $urandom();
    end
  endtask

  // commit engine model, one software slot per antenna

  localparam int C_IDLE = 0;
  localparam int C_PEND = 1;
  localparam int C_FLIGHT = 2;

  int c_state[NUM_ANT];
  logic [1:0] c_mode[NUM_ANT];
  logic c_flip[NUM_ANT];
  logic c_bank[NUM_ANT];
  logic [31:0] c_epoch[NUM_ANT];
  logic [1:0] c_eng_bits[NUM_ANT];
  logic [NUM_ANT-1:0] c_soft_prev;
  logic [NUM_ANT-1:0] c_done;
  bit [NUM_ANT-1:0] commit_hold;
  bit [NUM_ANT-1:0] land_at_access;
  int land_pct;
  int done_pct;
  int reject_pct;
  int owner_pct;
  int event_per_mille;
  int input_pct;
  bit race_irq;
  logic [31:0] race_bits;
  logic [31:0] inject_bits;

  always @* begin
    for (int a = 0; a < NUM_ANT; a++) begin
      logic [31:0] status;
      status = '0;
      status[`HDFE_CS_PENDING_BIT] = c_state[a] == C_PEND;
      status[`HDFE_CS_FLIGHT_BIT] = c_state[a] == C_FLIGHT;
      status[`HDFE_CS_EPEND_BIT] = c_eng_bits[a][0];
      status[`HDFE_CS_EFLIGHT_BIT] = c_eng_bits[a][1];
      status[`HDFE_CS_BANK_BIT] = c_bank[a];
      status[`HDFE_CS_OWNER_BIT] = eng_owner[a];
      status[`HDFE_CS_FLIPPEND_BIT] = c_state[a] != C_IDLE && c_flip[a];
      if (c_state[a] == C_PEND) status[`HDFE_CS_MODE_LSB+:2] = c_mode[a];
      commit_status[a*32+:32] = status;
      sw_busy[a] = c_state[a] != C_IDLE;
      epoch[a*32+:32] = c_epoch[a];
    end
  end

  always @(posedge clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      if (!rst_n) begin
        c_state[a] <= C_IDLE;
        c_mode[a] <= 0;
        c_flip[a] <= 0;
        c_bank[a] <= 0;
        c_epoch[a] <= 0;
        c_soft_prev[a] <= 0;
      end else begin
        c_soft_prev[a] <= soft_path_rst[a];
        if (soft_path_rst[a]) begin
          c_state[a] <= C_IDLE;
          if (!c_soft_prev[a]) c_epoch[a] <= c_epoch[a] + 1;
        end else if (req_valid[a]) begin
          if (c_state[a] != C_IDLE) fail($sformatf("antenna %0d request while busy", a));
          c_state[a] <= C_PEND;
          c_mode[a]  <= req_mode[2*a+:2];
          c_flip[a]  <= req_flip[a];
        end else if (land_copy[a]) begin
          c_state[a] <= C_FLIGHT;
          c_epoch[a] <= c_epoch[a] + 1;
          if (c_flip[a] && !eng_owner[a]) c_bank[a] <= !c_bank[a];
        end else if (req_cancel[a] && c_state[a] == C_PEND) c_state[a] <= C_IDLE;
        else if (ev_reject[a] && c_state[a] == C_PEND) c_state[a] <= C_IDLE;
        else if (c_done[a] && c_state[a] == C_FLIGHT) c_state[a] <= C_IDLE;
      end
    end
  end

  function automatic bit chance(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  // with exact timing the bench models change state in any cycle, otherwise
  // only while the bus is idle, so that every access phase sees one commit
  // state; events may come at any time
  bit access_first;
  always @(negedge clk) begin
    bit idle;
    bit irq_write_open;
    idle = exact || !psel;
    irq_write_open = !exact && psel && penable && !pready && pwrite &&
        word_addr(paddr) == `HDFE_REG_IRQ_STATUS;
    land_copy = '0;
    ev_landed = '0;
    ev_reject = '0;
    c_done = '0;
    ev_flipref = '0;
    ev_overpower = '0;
    ev_meter = '0;
    ev_cap_done = 0;
    ev_cap_discard = 0;
    ev_label_lost = 0;
    ev_engine = '0;
    time_count = time_count + 1;
    if ($urandom_range(999) == 0)
      time_count = {$urandom(), 32'hffff_fff0 | 32'($urandom_range(15))};
    if (!rst_n) begin
      eng_owner = '0;
      for (int a = 0; a < NUM_ANT; a++) c_eng_bits[a] = 0;
    end else begin
      for (int a = 0; a < NUM_ANT; a++) begin
        if (land_at_access[a] && psel && penable && access_first && c_state[a] == C_PEND &&
            !soft_path_rst[a]) begin
          land_copy[a] = 1;
          ev_landed[a] = 1;
          land_at_access[a] = 0;
        end
        if (idle && !commit_hold[a] && !soft_path_rst[a]) begin
          if (c_state[a] == C_PEND && c_mode[a] == 0 && chance(reject_pct)) ev_reject[a] = 1;
          else if (c_state[a] == C_PEND && chance(land_pct)) begin
            land_copy[a] = 1;
            ev_landed[a] = 1;
          end else if (c_state[a] == C_FLIGHT && chance(done_pct)) c_done[a] = 1;
        end
        if (idle && !commit_hold[a] && chance(owner_pct)) eng_owner[a] = !eng_owner[a];
        if (idle && chance(owner_pct)) c_eng_bits[a] = $urandom();
      end
      if (idle && chance(owner_pct)) eng_locked = !eng_locked;
      if (!irq_write_open && $urandom_range(999) < event_per_mille) begin
        int pick;
        pick = $urandom_range(5);
        case (pick)
          0: ev_flipref[$urandom_range(NUM_ANT-1)] = 1;
          1: ev_overpower[$urandom_range(NUM_ANT-1)] = 1;
          2: ev_meter[$urandom_range(NUM_ANT-1)] = 1;
          3: ev_cap_done = 1;
          4: ev_cap_discard = 1;
          5: ev_engine[$urandom_range(3)] = 1;
        endcase
      end
      drive_events(inject_bits);
      inject_bits = 0;
      if (race_irq && psel && penable && (exact ? access_first : pready) && pwrite &&
          word_addr(paddr) == `HDFE_REG_IRQ_STATUS)
        drive_events(race_bits);
      if (chance(input_pct)) randomize_input();
    end
  end

  task automatic drive_events(input logic [31:0] bits);
    for (int a = 0; a < NUM_ANT; a++) begin
      if (bits[`HDFE_IRQ_FLIPREF_LSB+a]) ev_flipref[a] = 1;
      if (bits[`HDFE_IRQ_OVERPWR_LSB+a]) ev_overpower[a] = 1;
      if (bits[`HDFE_IRQ_METER_LSB+a]) ev_meter[a] = 1;
      if (bits[`HDFE_IRQ_REJECT_LSB+a]) ev_reject[a] = 1;
      if (bits[`HDFE_IRQ_LANDED_LSB+a]) ev_landed[a] = 1;
    end
    if (bits[`HDFE_IRQ_CAP_DONE]) ev_cap_done = 1;
    if (bits[`HDFE_IRQ_LABEL_OVF]) ev_label_lost = 1;
    if (bits[`HDFE_IRQ_CAP_DISCARD]) ev_cap_discard = 1;
    for (int e = 0; e < 4; e++) if (bits[`HDFE_IRQ_ADAPT_HALT+e]) ev_engine[e] = 1;
  endtask

  task automatic randomize_input();
    int pick;
    int a;
    pick = $urandom_range(9);
    a = $urandom_range(NUM_ANT - 1);
    case (pick)
      0: counters[a*CNT_W+32*$urandom_range(`HDFE_ANT_COUNTERS-1)+:32] = $urandom();
      1: meter_snap[a*SNAP_W+32*$urandom_range(11)+:32] = $urandom();
      2: obs_status = $urandom() & 32'h3f;
      3: cap_tag = $urandom() & 32'hffff_0013;
      4: cap_time = {$urandom(), $urandom()};
      5: cap_reason = $urandom();
      6: begin
        cap_done_count = $urandom();
        cap_discard_count = $urandom();
      end
      7: ovp_fault[a] = $urandom();
      8: meter_ready[a] = $urandom();
      9: meter_overrun[a] = $urandom();
    endcase
  endtask

  task automatic inputs_init();
    time_count = {$urandom(), $urandom()};
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int i = 0; i < `HDFE_ANT_COUNTERS; i++) counters[a*CNT_W+32*i+:32] = $urandom();
      for (int i = 0; i < 12; i++) meter_snap[a*SNAP_W+32*i+:32] = $urandom();
      c_eng_bits[a] = 0;
    end
    obs_status = $urandom() & 32'h3f;
    cap_tag = $urandom() & 32'hffff_0013;
    cap_time = {$urandom(), $urandom()};
    cap_reason = $urandom();
    cap_done_count = $urandom();
    cap_discard_count = $urandom();
    ovp_fault = $urandom();
    meter_ready = $urandom();
    meter_overrun = $urandom();
    eng_owner = '0;
    eng_locked = 0;
    land_copy = '0;
    ev_landed = '0;
    ev_reject = '0;
    ev_flipref = '0;
    ev_overpower = '0;
    ev_meter = '0;
    ev_cap_done = 0;
    ev_cap_discard = 0;
    ev_label_lost = 0;
    ev_engine = '0;
    c_done = '0;
  endtask

  // reference model of the register file

  logic [31:0] m_soft;
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic [31:0] m_irq_unknown;
  logic [31:0] m_time_hi;
  logic [31:0] m_obs_ctrl;
  logic m_label_lost;
  logic [31:0] m_obs_settle;
  logic [31:0] m_tdd_ctrl;
  logic [63:0] m_tdd_t0;
  logic [31:0] m_dl[`HDFE_DL_SLOTS];
  logic [31:0] m_shadow[NUM_ANT][14];
  logic [31:0] m_active[NUM_ANT][14];
  logic [63:0] m_tag[NUM_ANT];
  logic [31:0] m_adapt[NUM_ANT];
  logic [31:0] m_obs_ant[NUM_ANT];
  logic [31:0] m_meter_len[NUM_ANT];
  logic [31:0] m_ccdf[NUM_ANT][`HDFE_CCDF_BINS];

  task automatic model_reset();
    m_soft = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_irq_unknown = 0;
    m_time_hi = 0;
    m_obs_ctrl = 0;
    m_label_lost = 0;
    m_obs_settle = 0;
    m_tdd_ctrl = 0;
    m_tdd_t0 = 0;
    for (int s = 0; s < `HDFE_DL_SLOTS; s++) m_dl[s] = 0;
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int w = 0; w < 14; w++) begin
        m_shadow[a][w] = group_default(w);
        m_active[a][w] = group_default(w);
      end
      m_tag[a] = 0;
      m_adapt[a] = 0;
      m_obs_ant[a] = 0;
      m_meter_len[a] = `HDFE_DEF_METER_LEN;
      for (int i = 0; i < `HDFE_CCDF_BINS; i++) m_ccdf[a][i] = 0;
    end
  endtask

  // value a read returns in the current cycle
  function automatic logic [31:0] model_read(input logic [15:0] addr);
    reg_t r;
    int   a;
    r = decode(addr);
    a = r.ant;
    case (r.id)
      R_ID: return `HDFE_ID_VALUE;
      R_BUILD: return BUILD_VALUE;
      R_SOFT: return m_soft;
      R_TIME_LO: return time_count[31:0];
      R_TIME_HI: return m_time_hi;
      R_IRQ_STATUS: return m_irq_status;
      R_IRQ_ENABLE: return m_irq_enable;
      R_IRQ_PENDING: return m_irq_status & m_irq_enable;
      R_OBS_CTRL: return m_obs_ctrl;
      R_OBS_SETTLE: return m_obs_settle;
      R_OBS_STATUS: return obs_status | (32'(m_label_lost) << `HDFE_OBS_ST_LOST_BIT);
      R_CAP_TAG: return cap_tag;
      R_CAP_TIME_LO: return cap_time[31:0];
      R_CAP_TIME_HI: return cap_time[63:32];
      R_CAP_REASON: return {28'h0, cap_reason};
      R_CAP_DONE: return cap_done_count;
      R_CAP_DISCARD: return cap_discard_count;
      R_TDD_CTRL: return m_tdd_ctrl;
      R_TDD_T0_LO: return m_tdd_t0[31:0];
      R_TDD_T0_HI: return m_tdd_t0[63:32];
      R_DL_PATTERN: return m_dl[r.index];
      R_ENGINE: return eng_mem[eng_index(addr)];
      R_SHADOW: return m_shadow[a][r.index];
      R_ACTIVE: return m_active[a][r.index];
      R_COMMIT_CTRL: begin
        logic [31:0] value;
        value = 0;
        if (c_state[a] == C_PEND) begin
          value[1:0] = c_mode[a];
          value[`HDFE_CC_FLIP_BIT] = c_flip[a];
        end
        return value;
      end
      R_TAG_LO: return m_tag[a][31:0];
      R_TAG_HI: return m_tag[a][63:32];
      R_COMMIT_STATUS: return commit_status[a*32+:32];
      R_EPOCH: return epoch[a*32+:32];
      R_ADAPT_CTRL: return m_adapt[a];
      R_OBS_ANT_CTRL: return m_obs_ant[a];
      R_COUNTER: return counters[a*CNT_W+32*r.index+:32];
      R_OVP_STATUS: return {31'h0, ovp_fault[a]};
      R_METER_STATUS: return {30'h0, meter_overrun[a], meter_ready[a]};
      R_METER_LEN: return m_meter_len[a];
      R_SNAPSHOT: return meter_snap[a*SNAP_W+32*r.index+:32];
      R_CCDF_THRESH: return m_ccdf[a][r.index];
      default: return 0;
    endcase
  endfunction

  // monitor: one access at a time, every check against the model

  typedef struct {
    bit          open;
    bit          in_access;
    logic [15:0] addr;
    bit          write;
    logic [31:0] data;
    logic [3:0]  strb;
    int          waits;
    int          access_cycles;
    int          busy_count;
    int          owner_count;
    int          ovp_block_count;
    int          pend_count;
    int          req_count;
    bit          req_bad;
    int          cancel_count;
    int          sel_count;
    bit          sel_bad;
    bit          sel_late;
    int          sel_wmask_zero;
    bit          sel_mapped;
    bit          sel_wr_error;
    int          single_count;
    int          ovp_count;
    int          ready_clear_count;
    int          overrun_clear_count;
    logic [3:0]  other_pulses;
  } tr_t;

  tr_t tr;
  logic [31:0] tr_cand[$];
  logic [63:0] tr_times[$];
  bit slack_open;
  tr_t slack_tr;
  bit slack_exp_single;
  bit slack_exp_ovp;
  bit slack_exp_ready;
  bit slack_exp_overrun;
  bit slack_any_ok;
  bit after_completion;
  int wait_min;
  int wait_max;
  bit exact;
  bit checking;

  // statistics for the report
  int n_access;
  int n_read;
  int n_write;
  int n_err;
  int n_waits[3];
  int n_req;
  int n_refused;
  int n_eng;
  int n_zero_strb_hole_err;
  int n_zero_strb_hole_ok;
  int n_ambiguous;
  int n_irq_race;
  int n_single_late;
  int n_busy_refused;
  int n_ovp_refused;
  int n_ovp_cleared;
  int n_flip_refused;
  int n_cancel_pending;
  int n_landed;
  int n_eng_wr_error;
  int n_resets;
  int n_unaligned;
  int n_eng_low_bits;
  bit rst_prev;

  function automatic tr_t new_tr();
    tr_t t;
    t.open = 0;
    t.in_access = 0;
    t.waits = 0;
    t.access_cycles = 0;
    t.busy_count = 0;
    t.owner_count = 0;
    t.ovp_block_count = 0;
    t.pend_count = 0;
    t.req_count = 0;
    t.req_bad = 0;
    t.cancel_count = 0;
    t.sel_count = 0;
    t.sel_bad = 0;
    t.sel_late = 0;
    t.sel_wmask_zero = 0;
    t.sel_mapped = 0;
    t.sel_wr_error = 0;
    t.single_count = 0;
    t.ovp_count = 0;
    t.ready_clear_count = 0;
    t.overrun_clear_count = 0;
    t.other_pulses = 0;
    return t;
  endfunction

  function automatic string describe(input tr_t t);
    return $sformatf("%s 0x%04h data 0x%08h strb 0x%h", t.write ? "write" : "read", t.addr, t.data,
                     t.strb);
  endfunction

  // events of this edge into IRQ_STATUS
  function automatic logic [31:0] event_bits();
    logic [31:0] bits;
    bits = 0;
    for (int a = 0; a < NUM_ANT; a++) begin
      bits[`HDFE_IRQ_REJECT_LSB+a]  = ev_reject[a];
      bits[`HDFE_IRQ_FLIPREF_LSB+a] = ev_flipref[a];
      bits[`HDFE_IRQ_LANDED_LSB+a]  = ev_landed[a];
      bits[`HDFE_IRQ_OVERPWR_LSB+a] = ev_overpower[a];
      bits[`HDFE_IRQ_METER_LSB+a]   = ev_meter[a];
    end
    bits[`HDFE_IRQ_CAP_DONE] = ev_cap_done;
    bits[`HDFE_IRQ_CAP_DISCARD] = ev_cap_discard;
    bits[`HDFE_IRQ_ADAPT_HALT+:4] = ev_engine;
    bits[`HDFE_IRQ_LABEL_OVF] = ev_label_lost;
    return bits;
  endfunction

  // expected error: 0 must be clear, 1 must be set, 2 either
  function automatic int majority(input int count, input int total);
    if (count == 0) return 0;
    if (count == total) return 1;
    return 2;
  endfunction

  task automatic check_err(input tr_t t, input int expected, input bit seen);
    if (expected == 2) n_ambiguous++;
    else if (seen != expected)
      fail($sformatf("%s: pslverr %0d, expected %0d", describe(t), seen, expected));
  endtask

  // expectations of the open access, decided in the cycle in which it acts
  int x_err;
  int x_req;
  int x_cancel_min;
  int x_cancel_max;
  int x_sel_min;
  int x_sel_max;
  bit x_single;
  bit x_ovp;
  bit x_ready;
  bit x_overrun;
  bit x_rw_deferred;
  logic [31:0] x_unknown_if_err;
  logic [31:0] x_care;

  // the access acts: expected answer, register effects, interrupt bits
  task automatic act(input tr_t t, output logic [31:0] set_bits, output logic [31:0] clear_bits);
    reg_t r;
    logic [31:0] bm;
    int a;
    int ac;

    r = decode(t.addr);
    a = r.ant;
    bm = t.write ? byte_mask(t.strb) : 32'h0;
    ac = t.access_cycles;
    set_bits = 0;
    clear_bits = 0;
    x_err = 0;
    x_req = 0;
    x_cancel_min = 0;
    x_cancel_max = 0;
    x_sel_min = 0;
    x_sel_max = 0;
    x_single = 0;
    x_ovp = 0;
    x_ready = 0;
    x_overrun = 0;
    x_rw_deferred = 0;
    x_unknown_if_err = 0;
    x_care = 32'hffff_ffff;

    if (!t.write) begin
      x_err = r.access == A_NONE ? 1 : 0;
      if (r.access == A_ENG) begin
        x_sel_min = 1;
        x_sel_max = 1;
        x_err = eng_mapped_at(t.addr) ? 0 : 1;
      end
      if (r.beyond && eng_index(t.addr) >= 0) x_sel_max = 1;
      x_care = r.care;
      if (r.id == R_IRQ_STATUS) x_care = ~m_irq_unknown;
      if (r.id == R_IRQ_PENDING) x_care = ~(m_irq_unknown & m_irq_enable);
      return;
    end

    case (r.access)
      A_NONE, A_RO: begin
        x_err = (t.strb == 0 && r.access == A_RO) ? 0 : 1;
        if (r.beyond && eng_index(t.addr) >= 0) x_sel_max = 1;
      end
      A_ENG: begin
        x_sel_min = t.strb != 0 ? 1 : 0;
        x_sel_max = 1;
        if (!eng_mapped_at(t.addr)) x_err = 1;
        else if (t.strb == 0) x_err = 0;
        else x_err = eng_wr_error_at(t.addr) ? 1 : 0;
        if (x_err == 1 && eng_mapped_at(t.addr)) n_eng_wr_error++;
      end
      A_W1C: begin
        case (r.id)
          R_IRQ_STATUS: clear_bits = t.data & bm & r.mask;
          R_METER_STATUS: begin
            x_ready   = bm[0] && t.data[`HDFE_METER_READY_BIT];
            x_overrun = bm[0] && t.data[`HDFE_METER_OVERRUN_BIT];
          end
          R_OVP_STATUS:
          // a clear is refused while a software commit is in flight or lands
          if (bm[0] && t.data[`HDFE_OVP_FAULT_BIT]) begin
            x_err = majority(t.ovp_block_count, ac);
            x_ovp = x_err == 0;
            if (x_err == 1) n_ovp_refused++;
            if (x_err == 0) n_ovp_cleared++;
          end
        endcase
      end
      A_RW: begin
        bit busy_rule;
        busy_rule = r.id == R_SHADOW || r.id == R_TAG_LO || r.id == R_TAG_HI;
        if (busy_rule && t.strb != 0) x_err = majority(t.busy_count, ac);
        if (x_err == 2) x_rw_deferred = 1;
        else if (x_err == 0) rw_effect(t, r, bm);
        else n_busy_refused++;
      end
      A_CTRL: begin
        bit request;
        bit cancel;
        bit mode_bad;
        bit flip;
        int busy;
        int owner;
        logic [31:0] both;
        request = bm[`HDFE_CC_REQUEST_BIT] && t.data[`HDFE_CC_REQUEST_BIT];
        cancel = bm[`HDFE_CC_CANCEL_BIT] && t.data[`HDFE_CC_CANCEL_BIT];
        mode_bad = t.data[1:0] == 2'd3;
        flip = t.data[`HDFE_CC_FLIP_BIT];
        busy = majority(t.busy_count, ac);
        owner = majority(t.owner_count, ac);
        both = (32'h1 << (`HDFE_IRQ_REFUSE_LSB + a)) | (32'h1 << (`HDFE_IRQ_FLIPREF_LSB + a));
        if (request && !bm[0]) begin
          x_err = 1;
          x_req = 0;
          set_bits[`HDFE_IRQ_REFUSE_LSB+a] = 1;
          n_refused++;
        end else if (request && cancel) begin
          x_err = 1;
          set_bits[`HDFE_IRQ_REFUSE_LSB+a] = 1;
          if (flip && owner == 1) set_bits[`HDFE_IRQ_FLIPREF_LSB+a] = 1;
          else if (flip && owner == 2) m_irq_unknown[`HDFE_IRQ_FLIPREF_LSB+a] = 1;
          n_refused++;
        end else if (request) begin
          if (busy == 2 || (flip && owner == 2)) begin
            x_err = 2;
            x_req = -1;
            x_unknown_if_err = both;
          end else begin
            bit refuse_busy;
            bit refuse_flip;
            refuse_busy = busy == 1 || mode_bad;
            refuse_flip = flip && owner == 1;
            x_err = refuse_busy || refuse_flip;
            if (refuse_busy) set_bits[`HDFE_IRQ_REFUSE_LSB+a] = 1;
            if (refuse_flip) set_bits[`HDFE_IRQ_FLIPREF_LSB+a] = 1;
            if (refuse_flip) n_flip_refused++;
            x_req = !(refuse_busy || refuse_flip);
            if (x_req == 0) n_refused++;
            else n_req++;
          end
        end else if (cancel) begin
          x_cancel_max = 1;
          if (t.pend_count == ac) begin
            x_cancel_min = 1;
            n_cancel_pending++;
          end
        end
      end
    endcase
  endtask

  task automatic rw_effect(input tr_t t, input reg_t r, input logic [31:0] bm);
    logic [31:0] keep;
    logic [31:0] put;
    int a;
    a = r.ant;
    keep = ~(bm & r.mask);
    put = t.data & bm & r.mask;
    case (r.id)
      R_SOFT: m_soft = (m_soft & keep) | put;
      R_IRQ_ENABLE: m_irq_enable = (m_irq_enable & keep) | put;
      R_OBS_CTRL: begin
        m_obs_ctrl = (m_obs_ctrl & keep) | put;
        x_single   = bm[0] && t.data[`HDFE_OBS_SINGLE_BIT];
        if (bm[0] && t.data[`HDFE_OBS_LOST_CLEAR_BIT]) m_label_lost = 0;
      end
      R_OBS_SETTLE: m_obs_settle = (m_obs_settle & keep) | put;
      R_TDD_CTRL: m_tdd_ctrl = (m_tdd_ctrl & keep) | put;
      R_TDD_T0_LO: m_tdd_t0[31:0] = (m_tdd_t0[31:0] & keep) | put;
      R_TDD_T0_HI: m_tdd_t0[63:32] = (m_tdd_t0[63:32] & keep) | put;
      R_DL_PATTERN: m_dl[r.index] = (m_dl[r.index] & keep) | put;
      R_SHADOW: m_shadow[a][r.index] = (m_shadow[a][r.index] & keep) | put;
      R_TAG_LO: m_tag[a][31:0] = (m_tag[a][31:0] & keep) | put;
      R_TAG_HI: m_tag[a][63:32] = (m_tag[a][63:32] & keep) | put;
      R_ADAPT_CTRL: m_adapt[a] = (m_adapt[a] & keep) | put;
      R_OBS_ANT_CTRL: m_obs_ant[a] = (m_obs_ant[a] & keep) | put;
      R_METER_LEN: m_meter_len[a] = (m_meter_len[a] & keep) | put;
      R_CCDF_THRESH: m_ccdf[a][r.index] = (m_ccdf[a][r.index] & keep) | put;
    endcase
  endtask

  // the response: pslverr, read data, pulses
  task automatic respond(input tr_t t, input logic [31:0] rdata, input bit err);
    reg_t r;
    int   a;
    int   exp_req;
    int   first;
    int   last;
    r = decode(t.addr);
    a = r.ant;
    n_access++;
    if (t.write) n_write++;
    else n_read++;
    if (err) n_err++;
    if (t.write && t.strb == 0 && r.access == A_NONE) begin
      if (err) n_zero_strb_hole_err++;
      else n_zero_strb_hole_ok++;
    end
    if (r.access == A_ENG) n_eng++;
    if (t.addr[1:0] != 2'b00) n_unaligned++;

    if (x_err == 2) n_ambiguous++;
    else if (err != x_err)
      fail($sformatf("%s: pslverr %0d, expected %0d", describe(t), err, x_err));
    if (x_rw_deferred && !err) rw_effect(t, r, byte_mask(t.strb));
    exp_req = x_req;
    if (x_req < 0) begin
      exp_req = err ? 0 : 1;
      if (err) m_irq_unknown |= x_unknown_if_err;
    end

    // read data, from the acting cycle only when the timing is exact
    if (!t.write && !err && x_err == 0) begin
      bit found;
      found = 0;
      first = exact ? 1 : 0;
      last  = exact ? 1 : tr_cand.size() - 1;
      for (int i = first; i <= last && i < tr_cand.size(); i++) begin
        if (((rdata ^ tr_cand[i]) & x_care) == 0) begin
          found = 1;
          if (r.id == R_TIME_LO) m_time_hi = tr_times[i][63:32];
        end
      end
      if (!found) begin
        string list;
        list = "";
        for (int i = first; i <= last && i < tr_cand.size(); i++)
        list = {list, $sformatf(" 0x%08h", tr_cand[i])};
        fail($sformatf(
             "%s: prdata 0x%08h, expected%s (care 0x%08h)", describe(t), rdata, list, x_care));
      end
      if (r.id == R_IRQ_STATUS) begin
        m_irq_status  = (m_irq_status & ~m_irq_unknown) | (rdata & m_irq_unknown);
        m_irq_unknown = 0;
      end
    end

    if (t.req_count != exp_req)
      fail($sformatf("%s: %0d commit requests, expected %0d", describe(t), t.req_count, exp_req));
    if (t.req_bad) fail($sformatf("%s: request carries wrong mode, flip or tag", describe(t)));
    if (t.cancel_count < x_cancel_min || t.cancel_count > x_cancel_max)
      fail($sformatf(
           "%s: %0d cancels, expected %0d to %0d",
           describe(
               t
           ),
           t.cancel_count,
           x_cancel_min,
           x_cancel_max
           ));
    if (t.sel_count < x_sel_min || t.sel_count > x_sel_max)
      fail($sformatf(
           "%s: %0d engine selects, expected %0d to %0d",
           describe(
               t
           ),
           t.sel_count,
           x_sel_min,
           x_sel_max
           ));
    if (t.sel_bad)
      fail($sformatf("%s: engine select with wrong address, data or mask", describe(t)));
    if (t.sel_late) fail($sformatf("%s: engine select outside the acting cycle", describe(t)));
    if (t.other_pulses != 0)
      fail($sformatf(
           "%s: pulse 0x%h for another register or outside the acting cycle",
           describe(
               t
           ),
           t.other_pulses
           ));

    slack_open = 1;
    slack_tr = t;
    slack_exp_single = x_single;
    slack_exp_ovp = x_ovp;
    slack_exp_ready = x_ready;
    slack_exp_overrun = x_overrun;
    if (exact) close_slack();
  endtask

  task automatic close_slack();
    if (slack_tr.single_count != slack_exp_single)
      fail($sformatf(
           "%s: %0d single-shot pulses, expected %0d",
           describe(
               slack_tr
           ),
           slack_tr.single_count,
           slack_exp_single
           ));
    if (slack_tr.ovp_count != slack_exp_ovp)
      fail($sformatf(
           "%s: %0d overpower clears, expected %0d",
           describe(
               slack_tr
           ),
           slack_tr.ovp_count,
           slack_exp_ovp
           ));
    if (slack_tr.ready_clear_count != slack_exp_ready)
      fail($sformatf(
           "%s: %0d meter ready clears, expected %0d",
           describe(
               slack_tr
           ),
           slack_tr.ready_clear_count,
           slack_exp_ready
           ));
    if (slack_tr.overrun_clear_count != slack_exp_overrun)
      fail($sformatf(
           "%s: %0d meter overrun clears, expected %0d",
           describe(
               slack_tr
           ),
           slack_tr.overrun_clear_count,
           slack_exp_overrun
           ));
    slack_open = 0;
  endtask

  // outputs that follow the registers
  task automatic check_outputs();
    logic [31:0] pending;
    if (soft_path_rst !== m_soft[NUM_ANT-1:0])
      fail($sformatf("soft_path_rst 0x%h, expected 0x%h", soft_path_rst, m_soft[NUM_ANT-1:0]));
    if (soft_engine_rst !== m_soft[`HDFE_SOFT_ENGINE_BIT])
      fail($sformatf(
           "soft_engine_rst %0d, expected %0d", soft_engine_rst, m_soft[`HDFE_SOFT_ENGINE_BIT]));
    if (m_irq_unknown == 0) begin
      pending = m_irq_status & m_irq_enable;
      if (irq !== (pending != 0)) fail($sformatf("irq %0d with IRQ_PENDING 0x%08h", irq, pending));
    end
    if ((obs_ctrl & 32'h5) !== (m_obs_ctrl & 32'h5))
      fail($sformatf("obs_ctrl 0x%08h, expected 0x%08h", obs_ctrl, m_obs_ctrl));
    if (obs_settle !== m_obs_settle[15:0])
      fail($sformatf("obs_settle 0x%h, expected 0x%h", obs_settle, m_obs_settle[15:0]));
    if (tdd_slots !== m_tdd_ctrl[5:0])
      fail($sformatf("tdd_slots 0x%h, expected 0x%h", tdd_slots, m_tdd_ctrl[5:0]));
    if (tdd_t0 !== m_tdd_t0) fail($sformatf("tdd_t0 0x%h, expected 0x%h", tdd_t0, m_tdd_t0));
    for (int s = 0; s < `HDFE_DL_SLOTS; s++)
      if (dl_pattern[s*`HDFE_SYMBOLS_PER_SLOT+:`HDFE_SYMBOLS_PER_SLOT] !==
          m_dl[s][`HDFE_SYMBOLS_PER_SLOT-1:0])
        fail($sformatf(
             "dl_pattern slot %0d 0x%h, expected 0x%h",
             s,
             dl_pattern[s*`HDFE_SYMBOLS_PER_SLOT+:`HDFE_SYMBOLS_PER_SLOT],
             m_dl[s][`HDFE_SYMBOLS_PER_SLOT-1:0]
             ));
    for (int a = 0; a < NUM_ANT; a++) begin
      if (adapt_en[a] !== m_adapt[a][0])
        fail($sformatf("adapt_en[%0d] %0d, expected %0d", a, adapt_en[a], m_adapt[a][0]));
      if ((obs_ant_ctrl[a*32+:32] & 32'h03ff_0001) !== m_obs_ant[a])
        fail($sformatf(
             "obs_ant_ctrl[%0d] 0x%08h, expected 0x%08h", a, obs_ant_ctrl[a*32+:32], m_obs_ant[a]));
      if (meter_len[a*32+:32] !== m_meter_len[a])
        fail($sformatf(
             "meter_len[%0d] 0x%08h, expected 0x%08h", a, meter_len[a*32+:32], m_meter_len[a]));
      for (int i = 0; i < `HDFE_CCDF_BINS; i++)
      if (ccdf_thresh[a*CCDF_W+32*i+:32] !== m_ccdf[a][i])
        fail($sformatf(
             "ccdf_thresh[%0d][%0d] 0x%08h, expected 0x%08h",
             a,
             i,
             ccdf_thresh[a*CCDF_W+32*i+:32],
             m_ccdf[a][i]
             ));
      for (int w = 0; w < 14; w++)
      if (act_grp[a*GRP_W+32*w+:32] !== m_active[a][w])
        fail($sformatf(
             "act_grp[%0d] word %0d 0x%08h, expected 0x%08h",
             a,
             w,
             act_grp[a*GRP_W+32*w+:32],
             m_active[a][w]
             ));
    end
  endtask

  always @(posedge clk) begin
    logic [31:0] set_bits;
    logic [31:0] clear_bits;
    logic [31:0] events;
    bit setup;
    bit access;
    bit counting;
    bit completes;
    set_bits   = 0;
    clear_bits = 0;
    if (!rst_n && rst_prev) n_resets++;
    rst_prev = rst_n;
    if (rst_n) n_landed += $countones(land_copy);
    if (!rst_n) begin
      model_reset();
      tr = new_tr();
      slack_open = 0;
      after_completion = 0;
    end else if (checking) begin
      setup = psel && !penable;
      access = psel && penable;
      completes = access && pready;

      // controls that may follow one cycle after the response
      if (slack_open) begin
        if (obs_single) slack_tr.single_count++;
        slack_tr.ovp_count += $countones(ovp_clear);
        slack_tr.ready_clear_count += $countones(meter_ready_clear);
        slack_tr.overrun_clear_count += $countones(meter_overrun_clear);
        close_slack();
      end else if (!access &&
                   (obs_single || ovp_clear != 0 || meter_ready_clear != 0 ||
                    meter_overrun_clear != 0))
        fail("control pulse without an access");

      // outputs, every cycle when the timing is exact
      if (exact || (!access && !after_completion)) check_outputs();
      if (exact && !completes && (prdata !== 0 || pslverr !== 0))
        fail($sformatf("prdata 0x%08h pslverr %0d without pready", prdata, pslverr));

      if (setup) begin
        if (tr.open && tr.in_access) fail("setup phase inside an open access");
        tr = new_tr();
        tr.open = 1;
        tr.addr = paddr;
        tr.write = pwrite;
        tr.data = pwdata;
        tr.strb = pstrb;
        tr_cand.delete();
        tr_times.delete();
      end
      if (!psel && (req_valid != 0 || req_cancel != 0 || eng_reg_sel))
        fail($sformatf(
             "request 0x%h, cancel 0x%h or engine select %0d on an idle bus",
             req_valid,
             req_cancel,
             eng_reg_sel
             ));
      if (access && !tr.open) fail("access phase without a setup phase");

      if (tr.open) begin
        reg_t r;
        r = decode(tr.addr);
        tr_cand.push_back(model_read(tr.addr));
        tr_times.push_back(time_count);
        if (setup) begin
          if (req_valid != 0 || req_cancel != 0) tr.other_pulses[0] = 1;
          if (eng_reg_sel) tr.sel_late = 1;
          if (obs_single || ovp_clear != 0 || meter_ready_clear != 0 || meter_overrun_clear != 0)
            tr.other_pulses[1] = 1;
        end
        if (access) begin
          tr.in_access = 1;
          tr.access_cycles++;
          counting = !exact || tr.access_cycles == 1;
          if (!counting && obs_single) begin
            tr.single_count++;
            n_single_late++;
          end
          if (!counting) begin
            if (req_valid != 0 || req_cancel != 0 || ovp_clear != 0 ||
                meter_ready_clear != 0 || meter_overrun_clear != 0)
              tr.other_pulses[1] = 1;
            if (eng_reg_sel) tr.sel_late = 1;
          end else begin
            if (sw_busy[r.ant]) tr.busy_count++;
            if (eng_owner[r.ant]) tr.owner_count++;
            if (commit_status[r.ant*32+`HDFE_CS_FLIGHT_BIT] || land_copy[r.ant])
              tr.ovp_block_count++;
            if (c_state[r.ant] == C_PEND) tr.pend_count++;
            for (int a = 0; a < NUM_ANT; a++) begin
              if ((req_valid[a] || req_cancel[a]) && (a != r.ant || r.id != R_COMMIT_CTRL))
                tr.other_pulses[2] = 1;
              if (ovp_clear[a] && (a != r.ant || r.id != R_OVP_STATUS)) tr.other_pulses[3] = 1;
              if ((meter_ready_clear[a] || meter_overrun_clear[a]) &&
                  (a != r.ant || r.id != R_METER_STATUS))
                tr.other_pulses[3] = 1;
            end
            if (req_valid[r.ant] && r.id == R_COMMIT_CTRL) begin
              tr.req_count++;
              if (req_mode[2*r.ant+:2] !== tr.data[1:0] ||
                  req_flip[r.ant] !== tr.data[`HDFE_CC_FLIP_BIT] ||
                  (tr.data[1:0] == `HDFE_MODE_TAG && req_tag[64*r.ant+:64] !== m_tag[r.ant]))
                tr.req_bad = 1;
            end
            if (req_cancel[r.ant] && r.id == R_COMMIT_CTRL) tr.cancel_count++;
            if (eng_reg_sel) begin
              tr.sel_count++;
              // bits 1:0 of the engine port address are not specified, so either
              // those of paddr or zero is taken
              if (word_addr(eng_reg_addr) !== word_addr(tr.addr) || eng_reg_write !== tr.write ||
                  (eng_reg_addr[1:0] !== 2'b00 && eng_reg_addr[1:0] !== tr.addr[1:0]))
                tr.sel_bad = 1;
              if (tr.addr[1:0] != 2'b00 && eng_reg_addr[1:0] != 2'b00) n_eng_low_bits++;
              if (tr.write && tr.strb != 0 &&
                  (eng_reg_wdata !== tr.data || eng_reg_wmask !== byte_mask(
                      tr.strb
                  )))
                tr.sel_bad = 1;
              if (tr.write && tr.strb == 0 && eng_reg_wmask != 0) tr.sel_bad = 1;
            end
            if (obs_single) tr.single_count++;
            tr.ovp_count += $countones(ovp_clear);
            tr.ready_clear_count += $countones(meter_ready_clear);
            tr.overrun_clear_count += $countones(meter_overrun_clear);
          end
          if (!pready) begin
            tr.waits++;
            if (tr.waits == wait_max + 1)
              fail($sformatf("%s: more than %0d wait states", describe(tr), wait_max));
          end
          if (exact && tr.access_cycles == 1) act(tr, set_bits, clear_bits);
          if (completes) begin
            if (tr.waits < wait_min)
              fail($sformatf("%s: %0d wait states, expected %0d", describe(tr), tr.waits, wait_min
                   ));
            n_waits[tr.waits>2?2 : tr.waits]++;
            if (!exact) act(tr, set_bits, clear_bits);
            respond(tr, prdata, pslverr);
            tr = new_tr();
          end
        end
      end
      after_completion = completes;

      // interrupt status at this edge: clear, then set, events win
      events = event_bits();
      if ((events & clear_bits) != 0) n_irq_race++;
      m_irq_unknown &= ~(clear_bits | events | set_bits);
      m_irq_status = ((m_irq_status & ~clear_bits) | events | set_bits) & irq_valid_mask();
      if (events[`HDFE_IRQ_LABEL_OVF]) m_label_lost = 1;

      // the active group takes the shadow group on a landing
      for (int a = 0; a < NUM_ANT; a++)
      if (land_copy[a]) for (int w = 0; w < 14; w++) m_active[a][w] = m_shadow[a][w];
    end
  end

  always @(posedge clk) begin
    if (cycle >= watchdog_cycles) begin
      $display("ERROR cycle %0d: watchdog, the run did not finish", cycle);
      $display("TB FAIL %0d errors", errors + 1);
      $finish;
    end
  end

  // requester

  int gap_pct;
  int gap_max;
  bit aborted;

  task automatic idle_cycles(input int n);
    for (int i = 0; i < n; i++) begin
      psel <= 0;
      penable <= 0;
      paddr <= $urandom();
      pwrite <= $urandom();
      pwdata <= $urandom();
      pstrb <= $urandom();
      pprot <= $urandom();
      @(posedge clk);
    end
  endtask

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    bit ready;
    aborted = 0;
    if (chance(gap_pct)) idle_cycles($urandom_range(1, gap_max));
    paddr <= addr;
    pwrite <= write;
    pwdata <= write ? data : $urandom();
    pstrb <= write ? strb : 4'h0;
    pprot <= $urandom();
    psel <= 1;
    penable <= 0;
    access_first = 1;
    @(posedge clk);
    if (!rst_n) aborted = 1;
    penable <= 1;
    waits = 0;
    rdata = 0;
    err   = 0;
    // the response is sampled just before the edge, after every input has settled
    while (!aborted) begin
      @(negedge clk);
      #4;
      ready = pready;
      rdata = prdata;
      err   = pslverr;
      @(posedge clk);
      access_first = 0;
      if (!rst_n) aborted = 1;
      else if (ready) break;
      else begin
        waits++;
        if (waits > MAX_WAITS_ABORT) begin
          fail($sformatf("access to 0x%04h: no pready after %0d cycles", addr, waits));
          break;
        end
      end
    end
    // psel stays high here and the next access or idle cycle decides it,
    // because two nonblocking writes of one variable in one step were seen
    // to land out of order
    penable <= 0;
    access_first = 0;
    if (aborted) begin
      psel <= 0;
      while (!rst_n) @(posedge clk);
    end
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input int exp_err = 0,
                    input logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    bit err;
    apb(1, addr, data, strb, rdata, err);
    if (!aborted && exp_err != 2 && err != exp_err)
      fail($sformatf("directed write 0x%04h: pslverr %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic rd(input logic [15:0] addr, input logic [31:0] expected,
                    input logic [31:0] mask = 32'hffff_ffff, input int exp_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(0, addr, 0, 0, rdata, err);
    if (aborted) return;
    if (exp_err != 2 && err != exp_err)
      fail($sformatf("directed read 0x%04h: pslverr %0d, expected %0d", addr, err, exp_err));
    if (!err && ((rdata ^ expected) & mask) != 0)
      fail($sformatf(
           "directed read 0x%04h: 0x%08h, expected 0x%08h under 0x%08h", addr, rdata, expected, mask
           ));
  endtask

  function automatic logic [15:0] ant_addr(input int ant, input int offset);
    return `HDFE_REG_ANT_BASE + `HDFE_REG_ANT_STRIDE * ant + offset;
  endfunction

  task automatic hw_reset(input int cycles);
    psel <= 0;
    penable <= 0;
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic quiet_models();
    land_pct = 0;
    done_pct = 0;
    reject_pct = 0;
    owner_pct = 0;
    event_per_mille = 0;
    input_pct = 0;
  endtask

  task automatic busy_models();
    land_pct = 5;
    done_pct = 3;
    reject_pct = 2;
    owner_pct = 1;
    event_per_mille = 30;
    input_pct = 20;
  endtask

  // wait in idle cycles until the commit model reaches a state
  task automatic wait_state(input int ant, input int state);
    int guard;
    guard = 0;
    while (c_state[ant] != state && guard < 2000) begin
      idle_cycles(1);
      guard++;
    end
    if (c_state[ant] != state) fail($sformatf("antenna %0d never reached state %0d", ant, state));
  endtask

  // tests

  // every word address: read, write, read, write with random strobes, read,
  // then a write with random strobes and a read at one of the unaligned
  // addresses of the word
  task automatic test_sweep();
    logic [31:0] rdata;
    bit err;
    busy_models();
    for (int addr = 0; addr < 65536; addr += 4) begin
      logic [15:0] unaligned;
      unaligned = addr | (1 + (addr >> 2) % 3);
      apb(0, addr, 0, 0, rdata, err);
      apb(1, addr, $urandom(), 4'hf, rdata, err);
      apb(0, addr, 0, 0, rdata, err);
      apb(1, addr, $urandom(), $urandom(), rdata, err);
      apb(0, addr, 0, 0, rdata, err);
      apb(1, addr, $urandom(), 4'h0, rdata, err);
      apb(0, addr, 0, 0, rdata, err);
      apb(1, unaligned, $urandom(), $urandom(), rdata, err);
      apb(0, unaligned, 0, 0, rdata, err);
    end
  endtask

  // every mapped register right after the hardware reset, against the table
  task automatic test_reset_values();
    quiet_models();
    rd(`HDFE_REG_TIME_HI, 0);
    rd(`HDFE_REG_ID, `HDFE_ID_VALUE);
    rd(`HDFE_REG_BUILD, BUILD_VALUE);
    for (int addr = 0; addr < 65536; addr += 4) begin
      reg_t r;
      r = decode(addr);
      case (r.access)
        A_NONE: rd(addr, 0, 0, 1);
        A_RW, A_W1C, A_CTRL: if (r.id != R_OVP_STATUS && r.id != R_METER_STATUS) rd(addr, r.reset);
        A_RO: begin
          logic [31:0] rdata;
          bit err;
          apb(0, addr, 0, 0, rdata, err);
          if (err) fail($sformatf("read of 0x%04h answers pslverr", addr));
        end
        A_ENG: begin
          logic [31:0] rdata;
          bit err;
          apb(0, addr, 0, 0, rdata, err);
        end
      endcase
    end
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int w = 0; w < 14; w++) rd(ant_addr(a, `HDFE_ANT_ACTIVE + 4 * w), group_default(w));
      rd(ant_addr(a, `HDFE_ANT_EPOCH), 0);
      rd(ant_addr(a, `HDFE_ANT_COMMIT_STAT), 0, 32'h37f);
    end
    rd(`HDFE_REG_IRQ_STATUS, 0);
  endtask

  task automatic test_strobes();
    logic [15:0] tag;
    logic [15:0] trim;
    quiet_models();
    tag = ant_addr(0, `HDFE_ANT_TAG_LO);
    wr(tag, 32'h1122_3344);
    wr(tag, 32'haabb_ccdd, 0, 4'h5);
    rd(tag, 32'h11bb_33dd);
    wr(tag, 32'h5566_7788, 0, 4'h0);
    rd(tag, 32'h11bb_33dd);
    wr(tag, 32'h5566_7788, 0, 4'h8);
    rd(tag, 32'h55bb_33dd);
    trim = ant_addr(NUM_ANT - 1, 4 * `HDFE_GRP_TRIM);
    wr(trim, 32'h0123_4567, 0, 4'h6);
    rd(trim, 32'h0023_4500);
    wr(trim, `HDFE_DEF_TRIM);
    // pstrb zero on every kind of register
    wr(`HDFE_REG_SOFT_RESET, 32'hffff_ffff, 0, 4'h0);
    rd(`HDFE_REG_SOFT_RESET, 0);
    wr(`HDFE_REG_IRQ_ENABLE, 32'hffff_ffff, 0, 4'h0);
    rd(`HDFE_REG_IRQ_ENABLE, 0);
    wr(ant_addr(0, `HDFE_ANT_COMMIT_CTRL), 32'h102, 0, 4'h0);
    rd(ant_addr(0, `HDFE_ANT_COMMIT_STAT), 0, 32'h3);
    wr(ant_addr(0, `HDFE_ANT_OVP_STATUS), 32'h1, 0, 4'h0);
    wr(ant_addr(0, `HDFE_ANT_METER_STATUS), 32'h3, 0, 4'h0);
    wr(`HDFE_REG_OBS_CTRL, 32'h7, 0, 4'h0);
    rd(`HDFE_REG_OBS_CTRL, 0);
    wr(`HDFE_REG_ID, 32'hffff_ffff, 0, 4'h0);
    wr(ant_addr(0, `HDFE_ANT_ACTIVE), 32'hffff_ffff, 0, 4'h0);
    rd(ant_addr(0, `HDFE_ANT_ACTIVE), group_default(0));
    wr(ant_addr(0, `HDFE_ANT_EPOCH), 32'hffff_ffff, 0, 4'h0);
    wr(16'h0014, 32'hffff_ffff, 1, 4'h0);
    wr(ant_addr(0, `HDFE_ANT_ACTIVE - 4), 32'hffff_ffff, 1, 4'h0);
    if (NUM_ANT < 4) wr(ant_addr(NUM_ANT, 0), 32'hffff_ffff, 1, 4'h0);
    wr(`HDFE_REG_IRQ_ENABLE, 32'hffff_ffff, 0, 4'h2);
    rd(`HDFE_REG_IRQ_ENABLE, irq_valid_mask() & 32'h0000_ff00);
    wr(`HDFE_REG_IRQ_ENABLE, 0);
    // the downlink pattern, every slot
    for (int s = 0; s < `HDFE_DL_SLOTS; s++)
      wr(`HDFE_REG_DL_PATTERN + 4 * s, 32'hffff_0000 | (32'h2a5f ^ (s * 32'h101)));
    for (int s = 0; s < `HDFE_DL_SLOTS; s++)
      rd(`HDFE_REG_DL_PATTERN + 4 * s, (32'h2a5f ^ (s * 32'h101)) & 32'h3fff);
    rd(`HDFE_REG_DL_PATTERN + 4 * `HDFE_DL_SLOTS, 0, 0, 1);
    // the third delay word exists only in the large build
    for (int a = 0; a < NUM_ANT; a++) begin
      wr(ant_addr(a, 4 * `HDFE_GRP_DPD_DELAY2), 32'h1234_5670);
      rd(ant_addr(a, 4 * `HDFE_GRP_DPD_DELAY2), NUM_LUT > 8 ? 32'h1234_5670 : 32'h0);
      wr(ant_addr(a, 4 * `HDFE_GRP_DPD_DELAY2), group_default(`HDFE_GRP_DPD_DELAY2));
      wr(ant_addr(a, 4 * 14), 32'h1, 1);
      wr(ant_addr(a, 4 * 15), 32'h1, 1);
    end
  endtask

  // addresses with bits 1:0 set, every strobe case of the interface
  task automatic test_unaligned();
    logic [15:0] tag;
    logic [15:0] trim;
    logic [15:0] ctrl;
    logic [15:0] status;
    logic [31:0] events;
    quiet_models();
    commit_hold = '1;
    tag = ant_addr(0, `HDFE_ANT_TAG_LO);
    trim = ant_addr(0, 4 * `HDFE_GRP_TRIM);
    ctrl = ant_addr(0, `HDFE_ANT_COMMIT_CTRL);
    status = ant_addr(0, `HDFE_ANT_COMMIT_STAT);
    events = irq_valid_mask() & ~(32'hf << `HDFE_IRQ_REFUSE_LSB);
    for (int off = 1; off < 4; off++) begin
      // reads of listed words, holes and missing antennas
      rd(`HDFE_REG_ID | off, `HDFE_ID_VALUE);
      rd(`HDFE_REG_BUILD | off, BUILD_VALUE);
      rd(ant_addr(0, `HDFE_ANT_ACTIVE + 4 * `HDFE_GRP_DPD_CTRL) | off, `HDFE_DEF_DPD_CTRL);
      rd(ant_addr(0, `HDFE_ANT_CCDF_THRESH) | off, 0);
      rd(16'h0014 | off, 0, 0, 1);
      rd(ant_addr(0, `HDFE_ANT_ACTIVE - 4) | off, 0, 0, 1);
      rd(`HDFE_REG_DL_PATTERN + 4 * `HDFE_DL_SLOTS | off, 0, 0, 1);
      if (NUM_ANT < 4) rd(ant_addr(NUM_ANT, `HDFE_ANT_TAG_LO) | off, 0, 0, 1);
      rd(`HDFE_REG_TIME_LO | off, 0, 0);
      rd(`HDFE_REG_TIME_HI | off, 0, 0);

      // full, partial and zero strobes
      wr(tag | off, 32'h1122_3344);
      rd(tag, 32'h1122_3344);
      wr(tag | off, 32'haabb_ccdd, 0, 4'h5);
      rd(tag | off, 32'h11bb_33dd);
      wr(tag | off, 32'h5566_7788, 0, 4'h0);
      rd(tag | (off ^ 2'b11), 32'h11bb_33dd);
      wr(tag | off, 32'h5566_7788, 0, 4'h8);
      rd(tag, 32'h55bb_33dd);
      wr(trim | off, `HDFE_DEF_TRIM);
      wr(trim | off, 32'h0123_4567, 0, 4'h6);
      rd(trim | off, 32'h0023_4500);
      wr(trim | off, `HDFE_DEF_TRIM);
      rd(trim, `HDFE_DEF_TRIM);

      // read-only words and holes
      wr(`HDFE_REG_ID | off, 32'hffff_ffff, 0, 4'h0);
      wr(`HDFE_REG_ID | off, 32'hffff_ffff, 1);
      wr(ant_addr(0, `HDFE_ANT_EPOCH) | off, 32'hffff_ffff, 0, 4'h0);
      wr(ant_addr(0, `HDFE_ANT_ACTIVE) | off, 32'hffff_ffff, 1, 4'h1);
      rd(ant_addr(0, `HDFE_ANT_ACTIVE), group_default(0));
      wr(16'h0014 | off, 32'hffff_ffff, 1, 4'h0);
      wr(16'h0014 | off, 32'hffff_ffff, 1);
      if (NUM_ANT < 4) wr(ant_addr(NUM_ANT, `HDFE_ANT_TAG_LO) | off, 32'hffff_ffff, 1, 4'h0);

      // byte lanes of the interrupt registers
      wr(`HDFE_REG_IRQ_ENABLE | off, 32'hffff_ffff, 0, 4'h2);
      rd(`HDFE_REG_IRQ_ENABLE | off, irq_valid_mask() & 32'h0000_ff00);
      wr(`HDFE_REG_IRQ_ENABLE | off, 32'hffff_ffff, 0, 4'h0);
      rd(`HDFE_REG_IRQ_ENABLE, irq_valid_mask() & 32'h0000_ff00);
      wr(`HDFE_REG_IRQ_ENABLE | off, 0);
      inject_bits = irq_valid_mask();
      idle_cycles(3);
      wr(`HDFE_REG_IRQ_STATUS | off, 32'hffff_ffff, 0, 4'h0);
      rd(`HDFE_REG_IRQ_STATUS | off, events);
      wr(`HDFE_REG_IRQ_STATUS | off, 32'hffff_ffff, 0, 4'h1);
      rd(`HDFE_REG_IRQ_STATUS, events & 32'hffff_ff00);
      wr(`HDFE_REG_IRQ_STATUS | off, 32'hffff_ffff, 0, 4'he);
      rd(`HDFE_REG_IRQ_STATUS | off, 0);

      // soft reset
      wr(`HDFE_REG_SOFT_RESET | off, 32'hffff_ffff, 0, 4'h0);
      rd(`HDFE_REG_SOFT_RESET | off, 0);
      wr(`HDFE_REG_SOFT_RESET | off, 32'h1, 0, 4'h1);
      rd(`HDFE_REG_SOFT_RESET, 32'h1);
      wr(`HDFE_REG_SOFT_RESET | off, 32'h0);

      // single shot and label clear act only with byte 0
      wr(`HDFE_REG_OBS_CTRL | off, 32'h0000_000e, 0, 4'he);
      rd(`HDFE_REG_OBS_CTRL | off, 0, 32'h7);
      wr(`HDFE_REG_OBS_CTRL | off, 32'h0000_000e, 0, 4'h0);
      wr(`HDFE_REG_OBS_CTRL | off, 32'h0000_000e, 0, 4'h1);
      rd(`HDFE_REG_OBS_CTRL | off, 32'h4, 32'h7);
      wr(`HDFE_REG_OBS_CTRL | off, 32'h0);

      // commit control: request without byte 0, byte 0 alone, a request,
      // then a cancel with byte 1 alone
      wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
      wr(ctrl | off, 32'h0000_0102, 1, 4'h2);
      rd(`HDFE_REG_IRQ_STATUS | off, 32'h1 << `HDFE_IRQ_REFUSE_LSB);
      rd(status | off, 0, 32'h3);
      wr(ctrl | off, 32'h0000_0112, 0, 4'h1);
      rd(status, 0, 32'h3);
      wr(ctrl | off, 32'h0000_0302, 0, 4'h0);
      rd(status, 0, 32'h3);
      wr(ctrl | off, 32'h0000_0102, 0, 4'h3);
      rd(ctrl | off, 32'h2, 32'h0000_0313);
      rd(status | off, 32'h201, 32'h0000_0303);
      wr(ctrl | off, 32'h0000_0200, 0, 4'h2);
      wait_state(0, C_IDLE);
      rd(status | off, 0, 32'h3);
      wr(`HDFE_REG_IRQ_STATUS | off, 32'hffff_ffff);

      // the status clears need byte 0
      wr(ant_addr(0, `HDFE_ANT_OVP_STATUS) | off, 32'h1, 0, 4'he);
      wr(ant_addr(0, `HDFE_ANT_OVP_STATUS) | off, 32'h1, 0, 4'h0);
      wr(ant_addr(0, `HDFE_ANT_OVP_STATUS) | off, 32'h1, 0, 4'h1);
      wr(ant_addr(0, `HDFE_ANT_METER_STATUS) | off, 32'h3, 0, 4'h2);
      wr(ant_addr(0, `HDFE_ANT_METER_STATUS) | off, 32'h3, 0, 4'h1);

      // engine words go to the engine port
      rd(`HDFE_REG_ENG_BASE + 4 * off | off, 0, 0, 2);
      wr(`HDFE_REG_ENG_BASE + 4 * off | off, $urandom(), 2, 4'h3);
      wr(`HDFE_REG_ENG_BASE + 4 * off | off, $urandom(), 2, 4'h0);
      rd(ant_addr(0, `HDFE_ANT_COEF_MAP) | off, 0, 0, 2);
      wr(ant_addr(0, `HDFE_ANT_COEF_MAP) | off, $urandom(), 2, 4'h8);
    end
    commit_hold = '0;
  endtask

  task automatic test_commit();
    int a;
    logic [15:0] ctrl;
    quiet_models();
    commit_hold = '1;
    wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
    for (a = 0; a < NUM_ANT; a++) begin
      ctrl = ant_addr(a, `HDFE_ANT_COMMIT_CTRL);
      // tag halves reach the request
      wr(ant_addr(a, `HDFE_ANT_TAG_LO), 32'hcafe_0000 + a);
      wr(ant_addr(a, `HDFE_ANT_TAG_HI), 32'h0000_0100 + a);
      rd(ant_addr(a, `HDFE_ANT_TAG_LO), 32'hcafe_0000 + a);
      rd(ant_addr(a, `HDFE_ANT_TAG_HI), 32'h0000_0100 + a);
      // mode 3 and request with cancel are refused
      wr(ctrl, 32'h103, 1);
      wr(ctrl, 32'h300, 1);
      rd(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_REFUSE_LSB + a), 32'hffff_ffff);
      wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
      rd(`HDFE_REG_IRQ_STATUS, 0);
      // cancel with nothing pending and a write without request are harmless
      wr(ctrl, 32'h200, 0);
      wr(ctrl, 32'h013, 0);
      rd(ctrl, 0, 32'h0000_0300);
      // a tag request, then everything the busy rule refuses
      wr(ctrl, 32'h100, 0);
      rd(ctrl, 32'h0, 32'h0000_0313);
      rd(ant_addr(a, `HDFE_ANT_COMMIT_STAT), 32'h1, 32'h301);
      wr(ant_addr(a, 4 * `HDFE_GRP_TRIM), 32'h1111_2222, 1);
      wr(ant_addr(a, `HDFE_ANT_TAG_LO), 32'h0, 1);
      wr(ant_addr(a, `HDFE_ANT_TAG_HI), 32'h0, 1);
      wr(ant_addr(a, 4 * `HDFE_GRP_TRIM), 32'h1111_2222, 0, 4'h0);
      rd(ant_addr(a, 4 * `HDFE_GRP_TRIM), `HDFE_DEF_TRIM);
      rd(ant_addr(a, `HDFE_ANT_TAG_LO), 32'hcafe_0000 + a);
      wr(ctrl, 32'h102, 1);
      rd(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_REFUSE_LSB + a));
      wr(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_REFUSE_LSB + a));
      // other registers stay writable while busy
      wr(ant_addr(a, `HDFE_ANT_METER_LEN), 32'h100 + a);
      wr(ant_addr(a, `HDFE_ANT_ADAPT_CTRL), 1);
      wr(ant_addr(a, `HDFE_ANT_ADAPT_CTRL), 0);
      // cancel drops the pending commit, then a sample commit with flip
      wr(ctrl, 32'h200, 0);
      wait_state(a, C_IDLE);
      wr(ant_addr(a, 4 * `HDFE_GRP_TRIM), 32'h3333_4444);
      wr(ctrl, 32'h112, 0);
      rd(ctrl, 32'h12, 32'h0000_0313);
      // the landing copies the shadow group
      commit_hold[a] = 0;
      land_pct = 100;
      wait_state(a, C_FLIGHT);
      land_pct = 0;
      commit_hold[a] = 1;
      rd(ant_addr(a, `HDFE_ANT_ACTIVE + 4 * `HDFE_GRP_TRIM), 32'h3333_4444);
      rd(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_LANDED_LSB + a));
      wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
      // an overpower clear is refused while the commit is in flight
      wr(ant_addr(a, `HDFE_ANT_OVP_STATUS), 32'h1, 1);
      wr(ant_addr(a, `HDFE_ANT_OVP_STATUS), 32'h0, 0);
      wr(ant_addr(a, 4 * `HDFE_GRP_OUT_CTRL), 32'h0, 1);
      commit_hold[a] = 0;
      done_pct = 100;
      wait_state(a, C_IDLE);
      done_pct = 0;
      commit_hold[a] = 1;
      wr(ant_addr(a, `HDFE_ANT_OVP_STATUS), 32'h1, 0);
      // a clear in the cycle a commit lands is refused
      wr(ctrl, 32'h102, 0);
      land_at_access[a] = 1;
      wr(ant_addr(a, `HDFE_ANT_OVP_STATUS), 32'h1, 1);
      if (land_at_access[a]) fail("the landing in the access cycle did not happen");
      land_at_access[a] = 0;
      commit_hold[a] = 0;
      done_pct = 100;
      wait_state(a, C_IDLE);
      done_pct = 0;
      commit_hold[a] = 1;
      // flip while the engine owns the banks
      wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
      eng_owner[a] = 1;
      idle_cycles(2);
      wr(ctrl, 32'h111, 1);
      rd(`HDFE_REG_IRQ_STATUS, 32'h1 << (`HDFE_IRQ_FLIPREF_LSB + a), 32'h0000_ffff);
      wr(ctrl, 32'h101, 0);
      rd(ctrl, 32'h1, 32'h0000_0313);
      wr(ctrl, 32'h200, 0);
      wait_state(a, C_IDLE);
      eng_owner[a] = 0;
      idle_cycles(2);
      wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
    end
    commit_hold = '0;
  endtask

  task automatic check_irq(input bit expected);
    idle_cycles(1);
    @(negedge clk);
    #1;
    if (irq !== expected) fail($sformatf("irq %0d, expected %0d", irq, expected));
  endtask

  task automatic test_irq();
    logic [31:0] valid;
    logic [31:0] events;
    quiet_models();
    valid  = irq_valid_mask();
    // the refused bits have no event input, the register file sets them itself
    events = valid & ~(32'hf << `HDFE_IRQ_REFUSE_LSB);
    wr(`HDFE_REG_IRQ_ENABLE, 32'hffff_ffff);
    rd(`HDFE_REG_IRQ_ENABLE, valid);
    wr(`HDFE_REG_IRQ_ENABLE, 0);
    // every event input reaches its status bit
    inject_bits = valid;
    idle_cycles(3);
    rd(`HDFE_REG_IRQ_STATUS, events);
    rd(`HDFE_REG_IRQ_PENDING, 0);
    check_irq(0);
    wr(`HDFE_REG_IRQ_ENABLE, 32'h1 << `HDFE_IRQ_CAP_DONE);
    rd(`HDFE_REG_IRQ_PENDING, 32'h1 << `HDFE_IRQ_CAP_DONE);
    check_irq(1);
    // write one clears, zero keeps, bytes follow pstrb
    wr(`HDFE_REG_IRQ_STATUS, 32'h0000_00ff, 0, 4'h1);
    rd(`HDFE_REG_IRQ_STATUS, events & 32'hffff_ff00);
    wr(`HDFE_REG_IRQ_STATUS, 32'h0000_0000);
    rd(`HDFE_REG_IRQ_STATUS, events & 32'hffff_ff00);
    wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff, 0, 4'h0);
    rd(`HDFE_REG_IRQ_STATUS, events & 32'hffff_ff00);
    wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
    rd(`HDFE_REG_IRQ_STATUS, 0);
    check_irq(0);
    // an event in the cycle of the clear keeps its bit
    race_bits = valid;
    race_irq  = 1;
    wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
    race_irq = 0;
    rd(`HDFE_REG_IRQ_STATUS, events);
    wr(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
    rd(`HDFE_REG_IRQ_STATUS, 0);
    wr(`HDFE_REG_IRQ_ENABLE, 0);
    // pending follows status and enable bit for bit
    for (int i = 0; i < 32; i++) begin
      logic [31:0] bit_mask;
      bit_mask = 32'h1 << i;
      inject_bits = bit_mask;
      idle_cycles(2);
      wr(`HDFE_REG_IRQ_ENABLE, bit_mask);
      rd(`HDFE_REG_IRQ_PENDING, events & bit_mask);
      check_irq((events & bit_mask) != 0);
      wr(`HDFE_REG_IRQ_STATUS, bit_mask);
      wr(`HDFE_REG_IRQ_ENABLE, 0);
    end
  endtask

  task automatic test_soft_reset();
    quiet_models();
    for (int a = 0; a < NUM_ANT; a++) begin
      wr(`HDFE_REG_SOFT_RESET, 32'h1 << a);
      idle_cycles(2);
      @(negedge clk);
      if (soft_path_rst !== (1 << a) || soft_engine_rst)
        fail($sformatf("soft reset outputs 0x%h %0d for bit %0d", soft_path_rst, soft_engine_rst, a
             ));
    end
    wr(`HDFE_REG_SOFT_RESET, 32'hffff_ffff);
    rd(`HDFE_REG_SOFT_RESET, soft_mask());
    idle_cycles(2);
    @(negedge clk);
    if (soft_path_rst !== {NUM_ANT{1'b1}} || !soft_engine_rst)
      fail("soft reset outputs not all set");
    // the register file itself keeps its contents
    wr(ant_addr(0, 4 * `HDFE_GRP_TRIM), 32'h0bad_cafe);
    rd(ant_addr(0, 4 * `HDFE_GRP_TRIM), 32'h0bad_cafe);
    wr(`HDFE_REG_SOFT_RESET, 0);
    rd(ant_addr(0, 4 * `HDFE_GRP_TRIM), 32'h0bad_cafe);
    wr(ant_addr(0, 4 * `HDFE_GRP_TRIM), `HDFE_DEF_TRIM);
  endtask

  // antenna blocks at and beyond NUM_ANT, the holes of a block
  task automatic test_antennas();
    quiet_models();
    for (int a = 0; a < 4; a++) begin
      for (int off = 0; off < `HDFE_REG_ANT_STRIDE; off += 4) begin
        reg_t r;
        logic [31:0] rdata;
        bit err;
        r = decode(ant_addr(a, off));
        if (a >= NUM_ANT) begin
          rd(ant_addr(a, off), 0, 0, 1);
          wr(ant_addr(a, off), 32'hffff_ffff, 1);
        end else if (r.access == A_NONE) begin
          rd(ant_addr(a, off), 0, 0, 1);
          wr(ant_addr(a, off), 32'hffff_ffff, 1);
        end
      end
    end
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int w = 0; w < 14; w++) begin
        rd(ant_addr(a, 4 * w), group_default(w));
        wr(ant_addr(a, `HDFE_ANT_ACTIVE + 4 * w), 32'hffff_ffff, 1);
      end
    end
    rd(`HDFE_REG_SOFT_RESET, 0);
  endtask

  // reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_traffic(input int rounds);
    busy_models();
    for (int round = 0; round < rounds; round++) begin
      fork
        random_traffic(200 + $urandom_range(300));
        begin
          repeat ($urandom_range(50, 600)) @(negedge clk);
          rst_n = 0;
          repeat ($urandom_range(1, 4)) @(negedge clk);
          rst_n = 1;
        end
      join
      gap_pct = 0;
      hw_reset($urandom_range(1, 3));
      rd(`HDFE_REG_ID, `HDFE_ID_VALUE);
      rd(ant_addr(0, `HDFE_ANT_METER_LEN), `HDFE_DEF_METER_LEN);
      hw_reset(2);
      wr(`HDFE_REG_IRQ_ENABLE, 32'h1);
      rd(`HDFE_REG_IRQ_ENABLE, 32'h1);
      gap_pct = 40;
    end
  endtask

  function automatic logic [15:0] random_addr();
    logic [15:0] word;
    word = random_word();
    if ($urandom_range(3) == 0) word[1:0] = 2'($urandom_range(1, 3));
    return word;
  endfunction

  function automatic logic [15:0] random_word();
    int pick;
    int a;
    pick = $urandom_range(99);
    a = $urandom_range(3);
    if (pick < 18) return ant_addr(a, 4 * $urandom_range(15));
    if (pick < 28) return ant_addr(a, `HDFE_ANT_COMMIT_CTRL);
    if (pick < 34) return ant_addr(a, `HDFE_ANT_COMMIT_CTRL + 4 * $urandom_range(7));
    if (pick < 38) return ant_addr(a, `HDFE_ANT_OVP_STATUS);
    if (pick < 42) return ant_addr(a, `HDFE_ANT_OVP_STATUS + 4 * $urandom_range(7));
    if (pick < 50) return 4 * $urandom_range(11);
    if (pick < 56) return `HDFE_REG_OBS_CTRL + 4 * $urandom_range(11);
    if (pick < 60) return `HDFE_REG_DL_PATTERN + 4 * $urandom_range(41);
    if (pick < 70) return `HDFE_REG_ENG_BASE + 4 * $urandom_range(40);
    if (pick < 78) return ant_addr(a, `HDFE_ANT_COEF_MAP + 4 * $urandom_range(31));
    if (pick < 85) return ant_addr(a, `HDFE_ANT_ACTIVE + 4 * $urandom_range(15));
    if (pick < 92) return ant_addr(a, `HDFE_ANT_CCDF_THRESH + 4 * $urandom_range(17));
    return 4 * $urandom_range(16383);
  endfunction

  function automatic logic [31:0] random_data(input logic [15:0] addr);
    reg_t r;
    logic [31:0] data;
    r = decode(addr);
    data = $urandom();
    if (r.id == R_COMMIT_CTRL) begin
      data = data & 32'h0000_0313;
      if ($urandom_range(3) != 0) data[9] = 0;
      if ($urandom_range(3) != 0) data[8] = 1;
      if ($urandom_range(3) != 0 && data[1:0] == 2'd3) data[1:0] = $urandom_range(2);
      if ($urandom_range(4) == 0) data = 32'h0000_0200;
    end
    if (r.id == R_SOFT && $urandom_range(3) != 0) data = 0;
    if (r.id == R_OVP_STATUS && $urandom_range(3) != 0) data[0] = 1;
    return data;
  endfunction

  task automatic random_traffic(input int count);
    for (int i = 0; i < count; i++) begin
      logic [15:0] addr;
      logic [31:0] rdata;
      logic [3:0] strb;
      bit err;
      reg_t r;
      int pending;
      addr = random_addr();
      strb = $urandom_range(3) == 0 ? 4'($urandom()) : 4'hf;
      r = decode(addr);
      if (r.id == R_COMMIT_CTRL && strb[1] && !strb[0]) strb[0] = 1;
      // now and then a cancel aimed at a pending commit
      pending = -1;
      for (int a = 0; a < NUM_ANT; a++) if (c_state[a] == C_PEND) pending = a;
      if (pending >= 0 && $urandom_range(19) == 0)
        apb(1, ant_addr(pending, `HDFE_ANT_COMMIT_CTRL), 32'h0000_0200, 4'hf, rdata, err);
      else apb($urandom_range(1), addr, random_data(addr), strb, rdata, err);
      if (aborted) return;
    end
  endtask

  task automatic test_random(input int count);
    busy_models();
    random_traffic(count);
  endtask

  // a random run that never reached a rule has not checked it
  task automatic random_coverage();
    if (n_req == 0 && exact) fail("coverage: no commit request accepted");
    if (n_refused == 0) fail("coverage: no commit request refused");
    if (n_flip_refused == 0) fail("coverage: no flip refused while the engine owns the banks");
    if (n_busy_refused == 0) fail("coverage: no shadow or tag write refused while busy");
    if (n_ovp_refused == 0) fail("coverage: no overpower clear refused");
    if (n_ovp_cleared == 0) fail("coverage: no overpower clear accepted");
    if (n_cancel_pending == 0 && exact) fail("coverage: no pending commit cancelled");
    if (n_landed == 0) fail("coverage: no landing");
    if (n_eng_wr_error == 0) fail("coverage: no engine write error");
    if (n_unaligned == 0) fail("coverage: no unaligned access");
    if (n_resets == 0) fail("coverage: no reset under traffic");
    if (n_waits[1] == 0 && wait_max > 0) fail("coverage: no access with a wait state");
  endtask

  // run

  initial begin
    string test;
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (!$value$plusargs("COUNT=%d", count)) count = 20000;
    if (!$value$plusargs("WAIT_MIN=%d", wait_min)) wait_min = 0;
    if (!$value$plusargs("WAIT_MAX=%d", wait_max)) wait_max = 1;
    exact = $test$plusargs("EXACT");
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    checking = 1;
    gap_pct = 50;
    gap_max = 4;
    commit_hold = '0;
    land_at_access = '0;
    race_irq = 0;
    race_bits = 0;
    inject_bits = 0;
    access_first = 0;
    rst_prev = 0;
    quiet_models();
    eng_init();
    inputs_init();
    psel = 0;
    penable = 0;
    paddr = 0;
    pwrite = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    $display("tb_apb_regs: build %0d/%0d/%0d/%0d test %s seed %0d wait states %0d to %0d", NUM_ANT,
             NUM_LUT, NUM_COEF, NUM_LANES, test, seed, wait_min, wait_max);

    if (test == "reset" || test == "all") test_reset_values();
    if (test == "directed" || test == "all") begin
      test_strobes();
      test_irq();
      test_soft_reset();
      test_antennas();
      test_commit();
      test_unaligned();
    end
    if (test == "sweep" || test == "all") test_sweep();
    if (test == "random" || test == "all") begin
      gap_pct = 40;
      test_random(count);
      gap_pct = 0;
      test_random(count / 4);
      gap_pct = 40;
      test_reset_traffic(6);
      test_random(count / 4);
      random_coverage();
    end
    idle_cycles(4);

    $display("accesses %0d (reads %0d, writes %0d, pslverr %0d), wait states 0/1/more %0d/%0d/%0d",
             n_access, n_read, n_write, n_err, n_waits[0], n_waits[1], n_waits[2]);
    $display("requests %0d, refused %0d, engine accesses %0d, unspecified outcomes %0d", n_req,
             n_refused, n_eng, n_ambiguous);
    $display("pstrb zero writes to holes: pslverr %0d, no pslverr %0d; irq races %0d",
             n_zero_strb_hole_err, n_zero_strb_hole_ok, n_irq_race);
    $display("single-shot pulses in the response cycle instead of the acting cycle: %0d",
             n_single_late);
    $display("unaligned accesses %0d, engine selects that keep paddr bits 1:0 %0d", n_unaligned,
             n_eng_low_bits);
    $display(
        "landed %0d, busy refusals %0d, flip refusals %0d, cancels %0d, overpower clears %0d refused %0d, engine write errors %0d, resets %0d",
        n_landed, n_busy_refused, n_flip_refused, n_cancel_pending, n_ovp_cleared, n_ovp_refused,
        n_eng_wr_error, n_resets);
    if (n_access == 0) fail("no access completed");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL %0d errors", errors);
    $finish;
  end

endmodule
