`include "hdfe_defs.vh"

module hdfe_tx_path #(
    parameter integer NUM_LUT = 12
) (
    input  wire                        clk,
    input  wire                        hw_rst_n,
    input  wire                        rst_n,
    input  wire [    `HDFE_CPLX_W-1:0] s_axis_tdata,
    input  wire                        s_axis_tuser,
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    output wire [     `HDFE_DAC_W-1:0] m_axis_tdata,
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    input  wire                        slot_strobe,
    input  wire [     `HDFE_GRP_W-1:0] act_grp,
    input  wire                        act_bank,
    input  wire                        eng_owner,
    output wire                        accept,
    output wire                        accept_sos,
    input  wire                        land_tok,
    input  wire                        land_flip,
    output wire                        exit_tok,
    output wire                        exit_flip,
    output wire                        tok_busy,
    input  wire                        sw_flip_busy,
    output wire                        lut_busy,
    input  wire                        s_pulse_req_valid,
    output wire                        s_pulse_req_ready,
    input  wire                        s_pulse_req_write,
    input  wire [                 7:0] s_pulse_req_addr,
    input  wire [`HDFE_AXI_DATA_W-1:0] s_pulse_req_wdata,
    input  wire [                 3:0] s_pulse_req_wen,
    output wire                        s_pulse_rsp_valid,
    output wire [`HDFE_AXI_DATA_W-1:0] s_pulse_rsp_rdata,
    output wire                        s_pulse_rsp_err,
    input  wire                        s_lut_req_valid,
    output wire                        s_lut_req_ready,
    input  wire                        s_lut_req_write,
    input  wire [                 8:0] s_lut_req_addr,
    input  wire [`HDFE_AXI_DATA_W-1:0] s_lut_req_wdata,
    input  wire [                 3:0] s_lut_req_wen,
    output wire                        s_lut_rsp_valid,
    output wire [`HDFE_AXI_DATA_W-1:0] s_lut_rsp_rdata,
    output wire                        s_lut_rsp_err,
    input  wire                        s_bld_req_valid,
    output wire                        s_bld_req_ready,
    input  wire                        s_bld_req_write,
    input  wire [                 8:0] s_bld_req_addr,
    input  wire [`HDFE_AXI_DATA_W-1:0] s_bld_req_wdata,
    output wire                        s_bld_rsp_valid,
    output wire [`HDFE_AXI_DATA_W-1:0] s_bld_rsp_rdata,
    output wire                        s_bld_rsp_err,
    output wire                        bld_work_bank,
    output wire [     `HDFE_DAC_W-1:0] cap_x,
    output wire [     `HDFE_DAC_W-1:0] cap_u,
    output wire [      `HDFE_SB_W-1:0] cap_sb,
    output wire                        cap_valid,
    output wire                        out_quiet,
    output wire [ `HDFE_ANT_COUNTERS*32-1:0] counters,
    input  wire                        ovp_clear,
    output wire                        ovp_fault,
    output wire                        ev_overpower,
    input  wire [                31:0] meter_len,
    input  wire [`HDFE_CCDF_BINS*`HDFE_POWER_W-1:0] ccdf_thresh,
    input  wire                        meter_ready_clear,
    input  wire                        meter_overrun_clear,
    output wire                        meter_ready,
    output wire                        meter_overrun,
    output wire [`HDFE_METER_SNAP_W-1:0] meter_snap,
    output wire                        ev_meter
);

  localparam integer STAGE_COUNT = 2;
  localparam integer FLIGHT_W = 3;
  localparam integer ADV_COPIES = 8;

  wire                         ingress_ready_q;
  wire                         egress_room_q;
  wire                         mark_enter;
  wire [     `HDFE_CPLX_W-1:0] ingress_data;
  wire [       `HDFE_SB_W-1:0] ingress_sb;
  wire [     `HDFE_CPLX_W-1:0] cfr1_data;
  wire [       `HDFE_SB_W-1:0] cfr1_sb;
  wire [     `HDFE_CPLX_W-1:0] cfr2_data;
  wire [       `HDFE_SB_W-1:0] cfr2_sb;
  wire [      `HDFE_DAC_W-1:0] interp_data;
  wire [       `HDFE_SB_W-1:0] interp_sb;
  wire [      `HDFE_DAC_W-1:0] clip_data;
  wire [       `HDFE_SB_W-1:0] clip_sb;
  wire [      `HDFE_DAC_W-1:0] basis_data;
  wire [       `HDFE_SB_W-1:0] basis_sb;
  wire [2*NUM_LUT*`HDFE_LUT_INDEX_W-1:0] basis_entry;
  wire [ 2*NUM_LUT*`HDFE_LUT_FRAC_W-1:0] basis_frac;
  wire [     2*NUM_LUT*`HDFE_CPLX_W-1:0] basis_sig;
  wire [      `HDFE_DAC_W-1:0] dpd_data;
  wire [       `HDFE_SB_W-1:0] dpd_sb;
  wire [                 31:0] stall_count;
  wire [                 31:0] gap_count;
  wire [                 31:0] cfr1_miss;
  wire [                 31:0] cfr2_miss;
  wire [                 31:0] clip_count;
  wire [                 31:0] sat_count;

  // advance enable, one copy per stage
  wire [ADV_COPIES-1:0] adv;

  genvar copy;
  generate
    for (copy = 0; copy < ADV_COPIES; copy = copy + 1) begin : g_adv
      assign adv[copy] = ingress_ready_q & egress_room_q;
    end
  endgenerate

  // tokens in flight
  reg  [FLIGHT_W-1:0] flight_reg;
  wire [FLIGHT_W-1:0] flight_next;
  wire                token_exit;

  assign token_exit  = exit_tok | exit_flip;
  assign flight_next = flight_reg + {{(FLIGHT_W - 1) {1'b0}}, mark_enter}
                     - {{(FLIGHT_W - 1) {1'b0}}, token_exit};

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_reg <= flight_next;
    end
  end

  // the landing cycle counts as busy, so a bus access that meets a landing is refused
  assign tok_busy = (flight_reg != {FLIGHT_W{1'b0}}) | mark_enter;

  // pulse port split by stage, one request outstanding
  reg                        pulse_wait_reg;
  reg                        pulse_stage_reg;
  wire [    STAGE_COUNT-1:0] pulse_req_valid;
  wire [    STAGE_COUNT-1:0] pulse_req_ready;
  wire [    STAGE_COUNT-1:0] pulse_rsp_valid;
  wire [    STAGE_COUNT-1:0] pulse_rsp_err;
  wire [`HDFE_AXI_DATA_W-1:0] pulse_rsp_rdata[0:STAGE_COUNT-1];
  wire                        pulse_stage;
  wire                        pulse_fire;

  assign pulse_stage        = s_pulse_req_addr[7];
  assign pulse_req_valid[0] = s_pulse_req_valid & !pulse_wait_reg & !pulse_stage;
  assign pulse_req_valid[1] = s_pulse_req_valid & !pulse_wait_reg & pulse_stage;
  assign s_pulse_req_ready  = !pulse_wait_reg & pulse_req_ready[pulse_stage];
  assign pulse_fire         = s_pulse_req_valid & s_pulse_req_ready;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      pulse_wait_reg  <= 1'b0;
      pulse_stage_reg <= 1'b0;
    end else if (pulse_fire) begin
      pulse_wait_reg  <= 1'b1;
      pulse_stage_reg <= pulse_stage;
    end else if (pulse_rsp_valid[pulse_stage_reg]) begin
      pulse_wait_reg <= 1'b0;
    end
  end

  assign s_pulse_rsp_valid = pulse_wait_reg & pulse_rsp_valid[pulse_stage_reg];
  assign s_pulse_rsp_rdata = pulse_rsp_rdata[pulse_stage_reg];
  assign s_pulse_rsp_err   = pulse_rsp_err[pulse_stage_reg];

  // ingress
  hdfe_tx_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .hw_rst_n     (hw_rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .slot_strobe  (slot_strobe),
      .accept       (accept),
      .accept_sos   (accept_sos),
      .land_tok     (land_tok),
      .land_flip    (land_flip),
      .adv          (adv[0]),
      .ready_q      (ingress_ready_q),
      .m_data       (ingress_data),
      .m_sb         (ingress_sb),
      .mark_enter   (mark_enter),
      .stall_count  (stall_count),
      .gap_count    (gap_count)
  );

  // crest factor reduction
  hdfe_cfr_stage #(
      .STAGE(0)
  ) u_cfr1 (
      .clk              (clk),
      .rst_n            (rst_n),
      .hw_rst_n         (hw_rst_n),
      .adv              (adv[1]),
      .act_grp          (act_grp),
      .tok_busy         (tok_busy),
      .s_data           (ingress_data),
      .s_sb             (ingress_sb),
      .m_data           (cfr1_data),
      .m_sb             (cfr1_sb),
      .s_pulse_req_valid(pulse_req_valid[0]),
      .s_pulse_req_ready(pulse_req_ready[0]),
      .s_pulse_req_write(s_pulse_req_write),
      .s_pulse_req_addr (s_pulse_req_addr[6:0]),
      .s_pulse_req_wdata(s_pulse_req_wdata),
      .s_pulse_req_wen  (s_pulse_req_wen),
      .s_pulse_rsp_valid(pulse_rsp_valid[0]),
      .s_pulse_rsp_rdata(pulse_rsp_rdata[0]),
      .s_pulse_rsp_err  (pulse_rsp_err[0]),
      .miss_count       (cfr1_miss)
  );

  hdfe_cfr_stage #(
      .STAGE(1)
  ) u_cfr2 (
      .clk              (clk),
      .rst_n            (rst_n),
      .hw_rst_n         (hw_rst_n),
      .adv              (adv[2]),
      .act_grp          (act_grp),
      .tok_busy         (tok_busy),
      .s_data           (cfr1_data),
      .s_sb             (cfr1_sb),
      .m_data           (cfr2_data),
      .m_sb             (cfr2_sb),
      .s_pulse_req_valid(pulse_req_valid[1]),
      .s_pulse_req_ready(pulse_req_ready[1]),
      .s_pulse_req_write(s_pulse_req_write),
      .s_pulse_req_addr (s_pulse_req_addr[6:0]),
      .s_pulse_req_wdata(s_pulse_req_wdata),
      .s_pulse_req_wen  (s_pulse_req_wen),
      .s_pulse_rsp_valid(pulse_rsp_valid[1]),
      .s_pulse_rsp_rdata(pulse_rsp_rdata[1]),
      .s_pulse_rsp_err  (pulse_rsp_err[1]),
      .miss_count       (cfr2_miss)
  );

  // interpolation and clip
  hdfe_hb_interp u_interp (
      .clk   (clk),
      .rst_n (rst_n),
      .adv   (adv[3]),
      .s_data(cfr2_data),
      .s_sb  (cfr2_sb),
      .m_data(interp_data),
      .m_sb  (interp_sb)
  );

  hdfe_polar_clip u_clip (
      .clk       (clk),
      .rst_n     (rst_n),
      .hw_rst_n  (hw_rst_n),
      .adv       (adv[4]),
      .act_grp   (act_grp),
      .s_data    (interp_data),
      .s_sb      (interp_sb),
      .m_data    (clip_data),
      .m_sb      (clip_sb),
      .clip_count(clip_count)
  );

  // predistortion
  hdfe_dpd_basis #(
      .NUM_LUT(NUM_LUT)
  ) u_basis (
      .clk    (clk),
      .rst_n  (rst_n),
      .adv    (adv[5]),
      .act_grp(act_grp),
      .s_data (clip_data),
      .s_sb   (clip_sb),
      .m_entry(basis_entry),
      .m_frac (basis_frac),
      .m_sig  (basis_sig),
      .m_data (basis_data),
      .m_sb   (basis_sb)
  );

  hdfe_dpd_actuator #(
      .NUM_LUT(NUM_LUT)
  ) u_actuator (
      .clk            (clk),
      .rst_n          (rst_n),
      .hw_rst_n       (hw_rst_n),
      .adv            (adv[6]),
      .act_grp        (act_grp),
      .act_bank       (act_bank),
      .eng_owner      (eng_owner),
      .tok_busy       (tok_busy),
      .sw_flip_busy   (sw_flip_busy),
      .s_entry        (basis_entry),
      .s_frac         (basis_frac),
      .s_sig          (basis_sig),
      .s_data         (basis_data),
      .s_sb           (basis_sb),
      .m_data         (dpd_data),
      .m_sb           (dpd_sb),
      .cap_x          (cap_x),
      .cap_u          (cap_u),
      .cap_sb         (cap_sb),
      .sat_count      (sat_count),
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
      .lut_busy       (lut_busy)
  );

  assign cap_valid = adv[6];

  // output stage
  hdfe_tx_output u_output (
      .clk          (clk),
      .hw_rst_n     (hw_rst_n),
      .rst_n        (rst_n),
      .adv          (adv[7]),
      .act_grp      (act_grp),
      .s_data       (dpd_data),
      .s_sb         (dpd_sb),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .room_q       (egress_room_q),
      .exit_tok     (exit_tok),
      .exit_flip    (exit_flip),
      .out_quiet    (out_quiet),
      .fault_clear  (ovp_clear),
      .fault        (ovp_fault),
      .ev_overpower (ev_overpower),
      .meter_len    (meter_len),
      .ccdf_thresh  (ccdf_thresh),
      .ready_clear  (meter_ready_clear),
      .overrun_clear(meter_overrun_clear),
      .meter_ready  (meter_ready),
      .meter_overrun(meter_overrun),
      .meter_snap   (meter_snap),
      .ev_meter     (ev_meter)
  );

  assign counters = {sat_count, clip_count, cfr2_miss, cfr1_miss, gap_count, stall_count};

endmodule
