`include "hdfe_defs.vh"

module hdfe_adapt_regs #(
    parameter integer NUM_ANT  = 4,
    parameter integer NUM_COEF = 40
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         reg_sel,
    input  wire                                         reg_write,
    input  wire [                 `HDFE_APB_ADDR_W-1:0] reg_addr,
    input  wire [                 `HDFE_APB_DATA_W-1:0] reg_wdata,
    input  wire [                 `HDFE_APB_DATA_W-1:0] reg_wmask,
    output reg  [                 `HDFE_APB_DATA_W-1:0] reg_rdata,
    output reg                                          reg_mapped,
    output reg                                          reg_wr_error,
    input  wire [                          NUM_ANT-1:0] eng_owner,
    input  wire [                          NUM_ANT-1:0] busy_ant,
    output wire                                         matrix_only,
    output wire [                       `HDFE_MU_W-1:0] mu,
    output wire [                       `HDFE_FP_W-1:0] delta,
    output wire [                       `HDFE_FP_W-1:0] pivot,
    output wire [                       `HDFE_FP_W-1:0] margin,
    output wire [                       `HDFE_FP_W-1:0] ceiling,
    output wire [                 `HDFE_APB_DATA_W-1:0] limits,
    output wire [                       `HDFE_FP_W-1:0] min_energy,
    output wire [                    `HDFE_MIN_N_W-1:0] min_valid,
    output wire [NUM_ANT*NUM_COEF*`HDFE_COEF_MAP_W-1:0] coef_map,
    input  wire [                 `HDFE_APB_DATA_W-1:0] eng_status,
    input  wire [                                 31:0] mat_cycles,
    input  wire                                         align_done,
    input  wire [                                  7:0] align_lag,
    input  wire [                       `HDFE_FP_W-1:0] align_frac,
    input  wire [                       `HDFE_FP_W-1:0] align_gain_i,
    input  wire [                       `HDFE_FP_W-1:0] align_gain_q,
    input  wire [                       `HDFE_FP_W-1:0] align_err,
    input  wire [                       `HDFE_FP_W-1:0] align_peak,
    input  wire                                         acc_done,
    input  wire [                                 31:0] acc_cycles,
    input  wire [                                  7:0] acc_passes,
    input  wire [                                 31:0] acc_valid,
    input  wire                                         abort_seen,
    input  wire [ NUM_ANT*`HDFE_ADAPT_STAT_REGS*32-1:0] adapt_stat
);

  localparam DATA_W = `HDFE_APB_DATA_W;
  localparam FP_W = `HDFE_FP_W;
  localparam MAP_W = `HDFE_COEF_MAP_W;
  localparam MAP_WORDS = 16;
  localparam MAP_USED = (NUM_COEF + 3) / 4;
  localparam STAT_REGS = `HDFE_ADAPT_STAT_REGS;
  localparam [DATA_W-1:0] MU_MASK = (1 << `HDFE_MU_W) - 1;
  localparam [DATA_W-1:0] MIN_N_MASK = (1 << `HDFE_MIN_N_W) - 1;
  localparam [DATA_W-1:0] LIMITS_MASK = (((1 << `HDFE_LIM_SAT_W) - 1) << `HDFE_LIM_SAT_LSB) |
      (((1 << `HDFE_LIM_COUNT_W) - 1) << `HDFE_LIM_REFUSE_LSB) |
      (((1 << `HDFE_LIM_COUNT_W) - 1) << `HDFE_LIM_ROLLBK_LSB);
  localparam [DATA_W-1:0] MAP_MASK = 32'h7f7f_7f7f;
  localparam [MAP_WORDS*DATA_W-1:0] MAP_LARGE = {
    {(6 * DATA_W) {1'b0}},
    `HDFE_DEF_COEF_MAP9_LARGE,
    `HDFE_DEF_COEF_MAP8_LARGE,
    `HDFE_DEF_COEF_MAP7_LARGE,
    `HDFE_DEF_COEF_MAP6_LARGE,
    `HDFE_DEF_COEF_MAP5_LARGE,
    `HDFE_DEF_COEF_MAP4_LARGE,
    `HDFE_DEF_COEF_MAP3_LARGE,
    `HDFE_DEF_COEF_MAP2_LARGE,
    `HDFE_DEF_COEF_MAP1_LARGE,
    `HDFE_DEF_COEF_MAP0_LARGE
  };
  localparam [MAP_WORDS*DATA_W-1:0] MAP_SMALL = {
    {(10 * DATA_W) {1'b0}},
    `HDFE_DEF_COEF_MAP5_SMALL,
    `HDFE_DEF_COEF_MAP4_SMALL,
    `HDFE_DEF_COEF_MAP3_SMALL,
    `HDFE_DEF_COEF_MAP2_SMALL,
    `HDFE_DEF_COEF_MAP1_SMALL,
    `HDFE_DEF_COEF_MAP0_SMALL
  };
  localparam [MAP_WORDS*DATA_W-1:0] MAP_RESET = (NUM_COEF > 24) ? MAP_LARGE : MAP_SMALL;

  // access decode
  wire ant_space = reg_addr[15:12] == 4'h1;
  wire [1:0] ant_sel = reg_addr[11:10];
  wire [9:0] ant_off = reg_addr[9:0];
  wire map_space = ant_space & (ant_off >= `HDFE_ANT_COEF_MAP) & (ant_off <= `HDFE_ANT_COEF_LAST);
  wire [3:0] map_word = ant_off[5:2];
  wire       stat_space = ant_space & (ant_off >= `HDFE_ANT_ADAPT_STAT) &
      (ant_off <= `HDFE_ANT_ADAPT_STALE);
  wire [3:0] stat_word = ant_off[5:2];
  wire write_en = reg_sel & reg_write;

  `include "hdfe_merge.vh"

  // global settings
  reg  [DATA_W-1:0] eng_ctrl_reg;
  reg  [DATA_W-1:0] mu_reg;
  reg  [DATA_W-1:0] delta_reg;
  reg  [DATA_W-1:0] pivot_reg;
  reg  [DATA_W-1:0] margin_reg;
  reg  [DATA_W-1:0] ceiling_reg;
  reg  [DATA_W-1:0] limits_reg;
  reg  [DATA_W-1:0] min_energy_reg;
  reg  [DATA_W-1:0] min_valid_reg;

  wire [DATA_W-1:0] all_bits = {DATA_W{1'b1}};
  wire [DATA_W-1:0] ctrl_mask = 1 << `HDFE_ENG_MATRIX_ONLY_BIT;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_ctrl_reg   <= {DATA_W{1'b0}};
      mu_reg         <= `HDFE_DEF_ADAPT_MU;
      delta_reg      <= `HDFE_DEF_ADAPT_DELTA;
      pivot_reg      <= `HDFE_DEF_ADAPT_PIVOT;
      margin_reg     <= `HDFE_DEF_ADAPT_MARGIN;
      ceiling_reg    <= `HDFE_DEF_ADAPT_CEIL;
      limits_reg     <= `HDFE_DEF_ADAPT_LIMITS;
      min_energy_reg <= `HDFE_DEF_ADAPT_MIN_E;
      min_valid_reg  <= `HDFE_DEF_ADAPT_MIN_N;
    end else if (write_en) begin
      case (reg_addr)
        `HDFE_REG_ENG_CTRL: eng_ctrl_reg <= merge(eng_ctrl_reg, reg_wdata, reg_wmask, ctrl_mask);
        `HDFE_REG_ADAPT_MU: mu_reg <= merge(mu_reg, reg_wdata, reg_wmask, MU_MASK);
        `HDFE_REG_ADAPT_DELTA: delta_reg <= merge(delta_reg, reg_wdata, reg_wmask, all_bits);
        `HDFE_REG_ADAPT_PIVOT: pivot_reg <= merge(pivot_reg, reg_wdata, reg_wmask, all_bits);
        `HDFE_REG_ADAPT_MARGIN: margin_reg <= merge(margin_reg, reg_wdata, reg_wmask, all_bits);
        `HDFE_REG_ADAPT_CEIL: ceiling_reg <= merge(ceiling_reg, reg_wdata, reg_wmask, all_bits);
        `HDFE_REG_ADAPT_LIMITS: limits_reg <= merge(limits_reg, reg_wdata, reg_wmask, LIMITS_MASK);
        `HDFE_REG_ADAPT_MIN_E:
        min_energy_reg <= merge(min_energy_reg, reg_wdata, reg_wmask, all_bits);
        `HDFE_REG_ADAPT_MIN_N:
        min_valid_reg <= merge(min_valid_reg, reg_wdata, reg_wmask, MIN_N_MASK);
        default: ;
      endcase
    end
  end

  // results of the last alignment and accumulation
  reg [     7:0] lag_reg;
  reg [FP_W-1:0] frac_reg;
  reg [FP_W-1:0] gain_i_reg;
  reg [FP_W-1:0] gain_q_reg;
  reg [FP_W-1:0] err_reg;
  reg [FP_W-1:0] peak_reg;
  reg [    31:0] mat_cycles_reg;
  reg [    31:0] acc_cycles_reg;
  reg [     7:0] passes_reg;
  reg [    31:0] valid_reg;
  reg [    31:0] aborts_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lag_reg        <= 8'd0;
      frac_reg       <= {FP_W{1'b0}};
      gain_i_reg     <= {FP_W{1'b0}};
      gain_q_reg     <= {FP_W{1'b0}};
      err_reg        <= {FP_W{1'b0}};
      peak_reg       <= {FP_W{1'b0}};
      mat_cycles_reg <= 32'd0;
      acc_cycles_reg <= 32'd0;
      passes_reg     <= 8'd0;
      valid_reg      <= 32'd0;
      aborts_reg     <= 32'd0;
    end else begin
      if (align_done) begin
        lag_reg    <= align_lag;
        frac_reg   <= align_frac;
        gain_i_reg <= align_gain_i;
        gain_q_reg <= align_gain_q;
        err_reg    <= align_err;
        peak_reg   <= align_peak;
      end
      if (acc_done) begin
        mat_cycles_reg <= mat_cycles;
        acc_cycles_reg <= acc_cycles;
        passes_reg     <= acc_passes;
        valid_reg      <= acc_valid;
      end
      if (abort_seen && aborts_reg != 32'hffff_ffff) aborts_reg <= aborts_reg + 1'b1;
    end
  end

  // coefficient tables
  wire [NUM_ANT*MAP_WORDS*DATA_W-1:0] map_words;

  genvar ant;
  genvar word;
  generate
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin : g_ant
      for (word = 0; word < MAP_WORDS; word = word + 1) begin : g_word
        localparam integer INDEX = ant * MAP_WORDS + word;
        if (word < MAP_USED) begin : g_used
          reg  [DATA_W-1:0] map_reg;
          wire              hit = write_en & map_space & (ant_sel == ant) & (map_word == word);

          always @(posedge clk) begin
            if (!rst_n) begin
              map_reg <= MAP_RESET[word*DATA_W+:DATA_W];
            end else if (hit && !eng_owner[ant] && !busy_ant[ant]) begin
              map_reg <= merge(map_reg, reg_wdata, reg_wmask, MAP_MASK);
            end
          end

          assign map_words[INDEX*DATA_W+:DATA_W] = map_reg;
        end else begin : g_unused
          assign map_words[INDEX*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        end
      end
    end
  endgenerate

  // one 7-bit entry per coefficient
  genvar coef;
  generate
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin : g_map_ant
      for (coef = 0; coef < NUM_COEF; coef = coef + 1) begin : g_coef
        localparam integer BIT = (ant * MAP_WORDS + coef / 4) * DATA_W + 8 * (coef % 4);
        assign coef_map[(ant*NUM_COEF+coef)*MAP_W+:MAP_W] = map_words[BIT+:MAP_W];
      end
    end
  endgenerate

  // read and response
  reg     [DATA_W-1:0] map_rdata;
  reg     [DATA_W-1:0] stat_rdata;
  reg                  map_locked;
  integer              slot;
  integer              index;

  // every loop runs to its end on every path, so no loop index is held
  always @* begin
    map_rdata  = {DATA_W{1'b0}};
    stat_rdata = {DATA_W{1'b0}};
    map_locked = 1'b0;
    for (slot = 0; slot < NUM_ANT; slot = slot + 1) begin
      for (index = 0; index < MAP_WORDS; index = index + 1) begin
        if (ant_sel == slot[1:0] && map_word == index[3:0])
          map_rdata = map_words[(slot*MAP_WORDS+index)*DATA_W+:DATA_W];
      end
      for (index = 0; index < STAT_REGS; index = index + 1) begin
        if (ant_sel == slot[1:0] && stat_word == index[3:0])
          stat_rdata = adapt_stat[(slot*STAT_REGS+index)*DATA_W+:DATA_W];
      end
      if (ant_sel == slot[1:0]) map_locked = eng_owner[slot] | busy_ant[slot];
    end
  end

  always @* begin
    reg_rdata    = {DATA_W{1'b0}};
    reg_mapped   = 1'b1;
    reg_wr_error = 1'b1;
    if (map_space) begin
      reg_rdata    = map_rdata;
      reg_wr_error = map_locked;
    end else if (stat_space) begin
      reg_rdata = stat_rdata;
    end else if (ant_space) begin
      reg_mapped = 1'b0;
    end else begin
      case (reg_addr)
        `HDFE_REG_ENG_CTRL: begin
          reg_rdata    = eng_ctrl_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ADAPT_MU: begin
          reg_rdata    = mu_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ADAPT_DELTA: begin
          reg_rdata    = delta_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ADAPT_PIVOT: begin
          reg_rdata    = pivot_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ADAPT_MARGIN: begin
          reg_rdata    = margin_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ADAPT_CEIL: begin
          reg_rdata    = ceiling_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ADAPT_LIMITS: begin
          reg_rdata    = limits_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ADAPT_MIN_E: begin
          reg_rdata    = min_energy_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ADAPT_MIN_N: begin
          reg_rdata    = min_valid_reg;
          reg_wr_error = 1'b0;
        end
        `HDFE_REG_ENG_STATUS: reg_rdata = eng_status;
        `HDFE_REG_ENG_MAT_CYC: reg_rdata = mat_cycles_reg;
        `HDFE_REG_ENG_ACC_CYC: reg_rdata = acc_cycles_reg;
        `HDFE_REG_ENG_PASSES: reg_rdata = {24'd0, passes_reg};
        `HDFE_REG_ALIGN_LAG: reg_rdata = {24'd0, lag_reg};
        `HDFE_REG_ALIGN_FRAC: reg_rdata = frac_reg;
        `HDFE_REG_ALIGN_GAIN_I: reg_rdata = gain_i_reg;
        `HDFE_REG_ALIGN_GAIN_Q: reg_rdata = gain_q_reg;
        `HDFE_REG_ALIGN_ERR: reg_rdata = err_reg;
        `HDFE_REG_ALIGN_PEAK: reg_rdata = peak_reg;
        `HDFE_REG_ENG_VALID: reg_rdata = valid_reg;
        `HDFE_REG_ENG_ABORTS: reg_rdata = aborts_reg;
        default: reg_mapped = 1'b0;
      endcase
    end
  end

  assign matrix_only = eng_ctrl_reg[`HDFE_ENG_MATRIX_ONLY_BIT];
  assign mu          = mu_reg[`HDFE_MU_W-1:0];
  assign delta       = delta_reg;
  assign pivot       = pivot_reg;
  assign margin      = margin_reg;
  assign ceiling     = ceiling_reg;
  assign limits      = limits_reg;
  assign min_energy  = min_energy_reg;
  assign min_valid   = min_valid_reg[`HDFE_MIN_N_W-1:0];

endmodule
