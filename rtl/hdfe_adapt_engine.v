`include "hdfe_defs.vh"

module hdfe_adapt_engine #(
    parameter integer NUM_ANT   = 4,
    parameter integer NUM_LUT   = 12,
    parameter integer NUM_COEF  = 40,
    parameter integer NUM_LANES = 64
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                eng_rst_n,
    input  wire [                 NUM_ANT-1:0] path_rst_n,
    input  wire [                 NUM_ANT-1:0] adapt_en,
    input  wire [                 NUM_ANT-1:0] eng_owner,
    input  wire [     NUM_ANT*`HDFE_GRP_W-1:0] act_grp,
    input  wire [              NUM_ANT*32-1:0] epoch,
    input  wire [                 NUM_ANT-1:0] act_bank,
    input  wire                                capture_done,
    input  wire [                         1:0] capture_ant,
    input  wire [                        31:0] capture_epoch,
    input  wire                                capture_bank,
    output wire                                processing,
    output wire                                cap_rd_en,
    output wire [        3*`HDFE_CAP_RD_W-1:0] cap_rd_addr,
    input  wire [     3*`HDFE_CAP_MACRO_W-1:0] cap_rd_data,
    input  wire                                reg_sel,
    input  wire                                reg_write,
    input  wire [        `HDFE_APB_ADDR_W-1:0] reg_addr,
    input  wire [        `HDFE_APB_DATA_W-1:0] reg_wdata,
    input  wire [        `HDFE_APB_DATA_W-1:0] reg_wmask,
    output wire [        `HDFE_APB_DATA_W-1:0] reg_rdata,
    output wire                                reg_mapped,
    output wire                                reg_wr_error,
    output wire [              `HDFE_EV_W-1:0] ev_engine,
    output wire [                 NUM_ANT-1:0] eng_idle,
    output wire [                 NUM_ANT-1:0] eng_flip_req,
    output wire [              NUM_ANT*32-1:0] eng_flip_epoch,
    output wire [                 NUM_ANT-1:0] eng_flip_bank,
    input  wire [                 NUM_ANT-1:0] eng_flip_done,
    input  wire [                 NUM_ANT-1:0] eng_flip_refused,
    output wire [                 NUM_ANT-1:0] bld_req_valid,
    input  wire [                 NUM_ANT-1:0] bld_req_ready,
    output wire                                bld_req_write,
    output wire [                         8:0] bld_req_addr,
    output wire [        `HDFE_AXI_DATA_W-1:0] bld_req_wdata,
    input  wire [                 NUM_ANT-1:0] bld_rsp_valid,
    input  wire [NUM_ANT*`HDFE_AXI_DATA_W-1:0] bld_rsp_rdata,
    input  wire [                 NUM_ANT-1:0] bld_rsp_err,
    input  wire [                 NUM_ANT-1:0] bld_work_bank,
    input  wire                                s_mat_req_valid,
    output wire                                s_mat_req_ready,
    input  wire                                s_mat_req_write,
    input  wire [        `HDFE_TGT_ADDR_W-1:0] s_mat_req_addr,
    input  wire [        `HDFE_AXI_DATA_W-1:0] s_mat_req_wdata,
    input  wire [                         3:0] s_mat_req_wen,
    output wire                                s_mat_rsp_valid,
    output wire [        `HDFE_AXI_DATA_W-1:0] s_mat_rsp_rdata,
    output wire                                s_mat_rsp_err
);

  localparam FP_W = `HDFE_FP_W;
  localparam MAP_W = `HDFE_COEF_MAP_W;
  localparam PAIR_W = `HDFE_DELAY_PAIR_W;
  localparam ADDR_W = `HDFE_MAT_ADDR_W;
  localparam ENTRY_W = `HDFE_MAT_ENTRY_W;
  localparam STAT_W = NUM_ANT * `HDFE_ADAPT_STAT_REGS * 32;

  // controller and register signals
  wire                              matrix_only;
  wire [            `HDFE_MU_W-1:0] mu;
  wire [                  FP_W-1:0] delta;
  wire [                  FP_W-1:0] pivot;
  wire [                  FP_W-1:0] margin;
  wire [                  FP_W-1:0] ceiling;
  wire [      `HDFE_APB_DATA_W-1:0] limits;
  wire [                  FP_W-1:0] min_energy;
  wire [         `HDFE_MIN_N_W-1:0] min_valid;
  wire [NUM_ANT*NUM_COEF*MAP_W-1:0] coef_maps;
  wire [                       1:0] proc_ant;
  wire [         `HDFE_PHASE_W-1:0] phase;
  wire                              abort;
  wire [               NUM_ANT-1:0] busy_ant;
  wire [      `HDFE_APB_DATA_W-1:0] eng_status;
  wire [                      31:0] mat_cycles;
  wire                              align_latch;
  wire                              acc_latch;
  wire                              abort_seen;
  wire [                STAT_W-1:0] adapt_stat;

  // unit handshakes
  wire                              align_start;
  wire                              align_done;
  wire                              align_fail;
  wire                              acc_start;
  wire                              acc_done;
  wire                              pass_req;
  wire                              str_valid;
  wire [           2*`HDFE_Z_W-1:0] str_z;
  wire [          `HDFE_CPLX_W-1:0] str_u;
  wire                              str_last;
  wire [                       7:0] align_lag;
  wire [                  FP_W-1:0] align_frac;
  wire [                  FP_W-1:0] align_gain_i;
  wire [                  FP_W-1:0] align_gain_q;
  wire [                  FP_W-1:0] align_err;
  wire [                  FP_W-1:0] z_peak;
  wire                              acc_we;
  wire [                ADDR_W-1:0] acc_waddr;
  wire [               ENTRY_W-1:0] acc_wdata;
  wire [                       7:0] acc_passes;
  wire [                      31:0] acc_cycles;
  wire [                      31:0] acc_valid;

  wire                              solve_start;
  wire                              solve_done;
  wire                              solve_refused;
  wire [  `HDFE_SOLVE_REASON_W-1:0] solve_reason;
  wire                              solve_re;
  wire [                ADDR_W-1:0] solve_raddr;
  wire                              solve_we;
  wire [                ADDR_W-1:0] solve_waddr;
  wire [               ENTRY_W-1:0] solve_wdata;
  wire [                      31:0] solve_cycles;
  wire                              build_start;
  wire                              build_done;
  wire                              build_busy;
  wire                              build_built;
  wire                              build_stale;
  wire                              build_saturated;
  wire [                      31:0] build_sat;
  wire [                      31:0] build_cycles;
  wire                              build_claim;
  wire [                      31:0] build_epoch;
  wire                              build_bank;
  wire                              build_re;
  wire [                ADDR_W-1:0] build_raddr;
  wire [               NUM_ANT-1:0] bld_flip_req;
  wire [                      31:0] bld_flip_epoch;
  wire                              bld_flip_bank;

  // matrix memory ports
  wire                              mat_we;
  wire [                ADDR_W-1:0] mat_waddr;
  wire [               ENTRY_W-1:0] mat_wdata;
  wire                              mat_re;
  wire [                ADDR_W-1:0] mat_raddr;
  wire [               ENTRY_W-1:0] mat_rdata;

  hdfe_adapt_regs #(
      .NUM_ANT (NUM_ANT),
      .NUM_COEF(NUM_COEF)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_sel     (reg_sel),
      .reg_write   (reg_write),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .reg_wmask   (reg_wmask),
      .reg_rdata   (reg_rdata),
      .reg_mapped  (reg_mapped),
      .reg_wr_error(reg_wr_error),
      .eng_owner   (eng_owner),
      .busy_ant    (busy_ant),
      .matrix_only (matrix_only),
      .mu          (mu),
      .delta       (delta),
      .pivot       (pivot),
      .margin      (margin),
      .ceiling     (ceiling),
      .limits      (limits),
      .min_energy  (min_energy),
      .min_valid   (min_valid),
      .coef_map    (coef_maps),
      .eng_status  (eng_status),
      .mat_cycles  (mat_cycles),
      .align_done  (align_latch),
      .align_lag   (align_lag),
      .align_frac  (align_frac),
      .align_gain_i(align_gain_i),
      .align_gain_q(align_gain_q),
      .align_err   (align_err),
      .align_peak  (z_peak),
      .acc_done    (acc_latch),
      .acc_cycles  (acc_cycles),
      .acc_passes  (acc_passes),
      .acc_valid   (acc_valid),
      .abort_seen  (abort_seen),
      .adapt_stat  (adapt_stat)
  );

  hdfe_adapt_ctrl #(
      .NUM_ANT(NUM_ANT)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (eng_rst_n),
      .hw_rst_n        (rst_n),
      .matrix_only     (matrix_only),
      .margin          (margin),
      .ceiling         (ceiling),
      .limits          (limits),
      .adapt_en        (adapt_en),
      .eng_owner       (eng_owner),
      .path_rst_n      (path_rst_n),
      .epoch           (epoch),
      .act_bank        (act_bank),
      .work_bank       (bld_work_bank),
      .capture_done    (capture_done),
      .capture_ant     (capture_ant),
      .capture_epoch   (capture_epoch),
      .capture_bank    (capture_bank),
      .processing      (processing),
      .proc_ant        (proc_ant),
      .phase           (phase),
      .abort           (abort),
      .align_start     (align_start),
      .align_done      (align_done),
      .align_fail      (align_fail),
      .align_err       (align_err),
      .acc_start       (acc_start),
      .acc_done        (acc_done),
      .solve_start     (solve_start),
      .solve_done      (solve_done),
      .solve_refused   (solve_refused),
      .solve_reason    (solve_reason),
      .build_start     (build_start),
      .build_done      (build_done),
      .build_busy      (build_busy),
      .build_sat       (build_sat),
      .build_built     (build_built),
      .build_stale     (build_stale),
      .build_saturated (build_saturated),
      .bld_flip_req    (bld_flip_req),
      .bld_flip_epoch  (bld_flip_epoch),
      .bld_flip_bank   (bld_flip_bank),
      .build_epoch     (build_epoch),
      .build_bank      (build_bank),
      .eng_flip_req    (eng_flip_req),
      .eng_flip_epoch  (eng_flip_epoch),
      .eng_flip_bank   (eng_flip_bank),
      .eng_flip_done   (eng_flip_done),
      .eng_flip_refused(eng_flip_refused),
      .busy_ant        (busy_ant),
      .eng_idle        (eng_idle),
      .eng_status      (eng_status),
      .mat_cycles      (mat_cycles),
      .align_latch     (align_latch),
      .acc_latch       (acc_latch),
      .abort_seen      (abort_seen),
      .adapt_stat      (adapt_stat),
      .ev_engine       (ev_engine)
  );

  // tables of the antenna being processed
  localparam integer DELAY_BIT = `HDFE_GRP_DPD_DELAY0 * 32;
  localparam integer DELAY_W = 8 * NUM_LUT;
  localparam integer SCALE_BIT = `HDFE_GRP_DPD_CTRL * 32 + `HDFE_DPD_SCALE_LSB;

  reg     [   NUM_COEF*MAP_W-1:0] proc_map;
  reg     [          DELAY_W-1:0] proc_delay_bytes;
  reg     [`HDFE_DPD_SCALE_W-1:0] proc_scale;
  wire    [   NUM_LUT*PAIR_W-1:0] proc_delay;
  integer                         ant;

  always @* begin
    proc_map         = {NUM_COEF * MAP_W{1'b0}};
    proc_delay_bytes = {DELAY_W{1'b0}};
    proc_scale       = {`HDFE_DPD_SCALE_W{1'b0}};
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin
      if (proc_ant == ant[1:0]) begin
        proc_map         = coef_maps[ant*NUM_COEF*MAP_W+:NUM_COEF*MAP_W];
        proc_delay_bytes = act_grp[ant*`HDFE_GRP_W+DELAY_BIT+:DELAY_W];
        proc_scale       = act_grp[ant*`HDFE_GRP_W+SCALE_BIT+:`HDFE_DPD_SCALE_W];
      end
    end
  end

  // one byte a LUT: delay m in bits 2:0, delay e in bits 6:4
  genvar lut;
  generate
    for (lut = 0; lut < NUM_LUT; lut = lut + 1) begin : g_delay
      assign proc_delay[lut*PAIR_W+:PAIR_W] = {
        proc_delay_bytes[8*lut+4+:3], proc_delay_bytes[8*lut+:3]
      };
    end
  endgenerate

  hdfe_align u_align (
      .clk        (clk),
      .rst_n      (eng_rst_n),
      .abort      (abort),
      .start      (align_start),
      .done       (align_done),
      .fail       (align_fail),
      .cap_rd_en  (cap_rd_en),
      .cap_rd_addr(cap_rd_addr),
      .cap_rd_data(cap_rd_data),
      .pass_req   (pass_req),
      .str_valid  (str_valid),
      .str_z      (str_z),
      .str_u      (str_u),
      .str_last   (str_last),
      .lag        (align_lag),
      .frac       (align_frac),
      .gain_i     (align_gain_i),
      .gain_q     (align_gain_q),
      .err        (align_err),
      .z_peak     (z_peak)
  );

  hdfe_ne_accum #(
      .NUM_COEF (NUM_COEF),
      .NUM_LUT  (NUM_LUT),
      .NUM_LANES(NUM_LANES)
  ) u_accum (
      .clk        (clk),
      .rst_n      (eng_rst_n),
      .abort      (abort),
      .start      (acc_start),
      .done       (acc_done),
      .coef_map   (proc_map),
      .dpd_delay  (proc_delay),
      .z_peak     (z_peak),
      .pass_req   (pass_req),
      .str_valid  (str_valid),
      .str_z      (str_z),
      .str_u      (str_u),
      .str_last   (str_last),
      .mat_we     (acc_we),
      .mat_waddr  (acc_waddr),
      .mat_wdata  (acc_wdata),
      .passes     (acc_passes),
      .cycles     (acc_cycles),
      .valid_count(acc_valid)
  );

  hdfe_solver #(
      .NUM_COEF(NUM_COEF)
  ) u_solver (
      .clk(clk),
      .rst_n(eng_rst_n),
      .abort(abort),
      .start(solve_start),
      .done(solve_done),
      .refused(solve_refused),
      .reason(solve_reason),
      .delta(delta),
      .pivot(pivot),
      .min_energy(min_energy),
      .min_valid(min_valid),
      .mat_re(solve_re),
      .mat_raddr(solve_raddr),
      .mat_rdata(mat_rdata),
      .mat_we(solve_we),
      .mat_waddr(solve_waddr),
      .mat_wdata(solve_wdata),
      .cycles(solve_cycles)
  );

  hdfe_lut_builder #(
      .NUM_ANT (NUM_ANT),
      .NUM_LUT (NUM_LUT),
      .NUM_COEF(NUM_COEF)
  ) u_builder (
      .clk(clk),
      .rst_n(eng_rst_n),
      .abort(abort),
      .start(build_start),
      .ant(proc_ant),
      .tag_epoch(build_epoch),
      .tag_bank(build_bank),
      .scale(proc_scale),
      .mu(mu),
      .sat_limit(limits[`HDFE_LIM_SAT_LSB+:`HDFE_LIM_SAT_W]),
      .coef_map(proc_map),
      .epoch(epoch),
      .act_bank(act_bank),
      .mat_re(build_re),
      .mat_raddr(build_raddr),
      .mat_rdata(mat_rdata),
      .m_lut_req_valid(bld_req_valid),
      .m_lut_req_ready(bld_req_ready),
      .m_lut_req_write(bld_req_write),
      .m_lut_req_addr(bld_req_addr),
      .m_lut_req_wdata(bld_req_wdata),
      .m_lut_rsp_valid(bld_rsp_valid),
      .m_lut_rsp_rdata(bld_rsp_rdata),
      .m_lut_rsp_err(bld_rsp_err),
      .flip_req(bld_flip_req),
      .flip_epoch(bld_flip_epoch),
      .flip_bank(bld_flip_bank),
      .done(build_done),
      .built(build_built),
      .stale(build_stale),
      .saturated(build_saturated),
      .sat_count(build_sat),
      .cycles(build_cycles),
      .busy(build_busy),
      .claim(build_claim)
  );

  hdfe_adapt_ctrl_mem u_mem (
      .clk            (clk),
      .hw_rst_n       (rst_n),
      .processing     (processing),
      .phase          (phase),
      .acc_we         (acc_we),
      .acc_waddr      (acc_waddr),
      .acc_wdata      (acc_wdata),
      .solve_re       (solve_re),
      .solve_raddr    (solve_raddr),
      .solve_we       (solve_we),
      .solve_waddr    (solve_waddr),
      .solve_wdata    (solve_wdata),
      .build_re       (build_re),
      .build_raddr    (build_raddr),
      .mat_we         (mat_we),
      .mat_waddr      (mat_waddr),
      .mat_wdata      (mat_wdata),
      .mat_re         (mat_re),
      .mat_raddr      (mat_raddr),
      .mat_rdata      (mat_rdata),
      .s_mat_req_valid(s_mat_req_valid),
      .s_mat_req_ready(s_mat_req_ready),
      .s_mat_req_write(s_mat_req_write),
      .s_mat_req_addr (s_mat_req_addr),
      .s_mat_req_wdata(s_mat_req_wdata),
      .s_mat_req_wen  (s_mat_req_wen),
      .s_mat_rsp_valid(s_mat_rsp_valid),
      .s_mat_rsp_rdata(s_mat_rsp_rdata),
      .s_mat_rsp_err  (s_mat_rsp_err)
  );

  hdfe_adapt_mat #(
      .NUM_COEF(NUM_COEF)
  ) u_mat (
      .clk  (clk),
      .rst_n(eng_rst_n),
      .we   (mat_we),
      .waddr(mat_waddr),
      .wdata(mat_wdata),
      .re   (mat_re),
      .raddr(mat_raddr),
      .rdata(mat_rdata)
  );

  // unit cycle counts and the claim have no register, and the delay bytes
  // carry two spare bits each
  wire unused_ok = &{1'b0, solve_cycles, build_cycles, build_claim, proc_delay_bytes};

endmodule
