`include "hdfe_defs.vh"

module hdfe_tx_output (
    input  wire                                     clk,
    input  wire                                     hw_rst_n,
    input  wire                                     rst_n,
    input  wire                                     adv,
    input  wire [                  `HDFE_GRP_W-1:0] act_grp,
    input  wire [                  `HDFE_DAC_W-1:0] s_data,
    input  wire [                   `HDFE_SB_W-1:0] s_sb,
    output wire [                  `HDFE_DAC_W-1:0] m_axis_tdata,
    output wire                                     m_axis_tvalid,
    input  wire                                     m_axis_tready,
    output wire                                     room_q,
    output wire                                     exit_tok,
    output wire                                     exit_flip,
    output wire                                     out_quiet,
    input  wire                                     fault_clear,
    output wire                                     fault,
    output wire                                     ev_overpower,
    input  wire [                             31:0] meter_len,
    input  wire [`HDFE_CCDF_BINS*`HDFE_POWER_W-1:0] ccdf_thresh,
    input  wire                                     ready_clear,
    input  wire                                     overrun_clear,
    output wire                                     meter_ready,
    output wire                                     meter_overrun,
    output wire [           `HDFE_METER_SNAP_W-1:0] meter_snap,
    output wire                                     ev_meter
);

  wire [                31:0] act_trim = act_grp[`HDFE_GRP_TRIM*32+:32];
  wire                        act_mute = act_grp[`HDFE_GRP_OUT_CTRL*32+`HDFE_OUT_MUTE_BIT];
  wire [`HDFE_OUT_RAMP_W-1:0] act_ramp_len = act_grp[`HDFE_GRP_OUT_RAMP*32+:`HDFE_OUT_RAMP_W];

  wire [     `HDFE_DAC_W-1:0] trim_data;
  wire [      `HDFE_SB_W-1:0] trim_sb;
  wire [     `HDFE_DAC_W-1:0] ramp_data;
  wire [      `HDFE_SB_W-1:0] ramp_sb;
  wire [                32:0] ramp_step;
  wire                        ovp_fire;
  wire [   `HDFE_POWER_W-1:0] power_early;
  wire [   `HDFE_POWER_W-1:0] power_late;
  wire [     `HDFE_POWER_W:0] pair_sum;
  wire [   `HDFE_POWER_W-1:0] sum_early;
  wire [   `HDFE_POWER_W-1:0] sum_late;

  // ready only matters to the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        ramp_step_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  hdfe_out_trim u_trim (
      .clk     (clk),
      .rst_n   (rst_n),
      .adv     (adv),
      .act_trim(act_trim),
      .s_data  (s_data),
      .s_sb    (s_sb),
      .m_data  (trim_data),
      .m_sb    (trim_sb)
  );

  hdfe_out_step u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .adv       (adv),
      .ramp_len  (act_ramp_len),
      .step      (ramp_step),
      .step_ready(ramp_step_ready)
  );

  hdfe_out_ramp u_ramp (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .act_mute (act_mute),
      .act_step (ramp_step),
      .shut_set (ovp_fire),
      .fault    (fault),
      .s_data   (trim_data),
      .s_sb     (trim_sb),
      .m_data   (ramp_data),
      .m_sb     (ramp_sb),
      .out_quiet(out_quiet)
  );

  hdfe_out_egress u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .adv          (adv),
      .s_data       (ramp_data),
      .s_sb         (ramp_sb),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .room_q       (room_q),
      .exit_tok     (exit_tok),
      .exit_flip    (exit_flip)
  );

  // power of the DAC samples
  hdfe_out_power u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .adv        (adv),
      .s_data     (ramp_data),
      .power_early(power_early),
      .power_late (power_late),
      .pair_sum   (pair_sum),
      .sum_early  (sum_early),
      .sum_late   (sum_late)
  );

  hdfe_out_ovp u_ovp (
      .clk         (clk),
      .hw_rst_n    (hw_rst_n),
      .rst_n       (rst_n),
      .adv         (adv),
      .push_tok    (ramp_sb[`HDFE_SB_TOK]),
      .act_grp     (act_grp),
      .pair_sum    (pair_sum),
      .sum_early   (sum_early),
      .fault_clear (fault_clear),
      .fire        (ovp_fire),
      .fault       (fault),
      .ev_overpower(ev_overpower)
  );

  hdfe_out_meter u_meter (
      .clk          (clk),
      .hw_rst_n     (hw_rst_n),
      .rst_n        (rst_n),
      .adv          (adv),
      .power_early  (power_early),
      .power_late   (power_late),
      .pair_sum     (pair_sum),
      .sum_early    (sum_early),
      .sum_late     (sum_late),
      .meter_len    (meter_len),
      .ccdf_thresh  (ccdf_thresh),
      .ready_clear  (ready_clear),
      .overrun_clear(overrun_clear),
      .meter_ready  (meter_ready),
      .meter_overrun(meter_overrun),
      .meter_snap   (meter_snap),
      .ev_meter     (ev_meter)
  );

endmodule
