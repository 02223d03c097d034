`include "hdfe_defs.vh"

module hdfe_tx_output (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   adv,
    // only the TRIM, OUT_CTRL and OUT_RAMP words are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`HDFE_GRP_W-1:0] act_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`HDFE_DAC_W-1:0] s_data,
    input  wire [ `HDFE_SB_W-1:0] s_sb,
    output wire [`HDFE_DAC_W-1:0] m_axis_tdata,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire                   room_q,
    output wire                   exit_tok,
    output wire                   exit_flip,
    output wire                   out_quiet
);

  wire [                31:0] act_trim = act_grp[`HDFE_GRP_TRIM*32+:32];
  wire                        act_mute = act_grp[`HDFE_GRP_OUT_CTRL*32+`HDFE_OUT_MUTE_BIT];
  wire [`HDFE_OUT_RAMP_W-1:0] act_ramp_len = act_grp[`HDFE_GRP_OUT_RAMP*32+:`HDFE_OUT_RAMP_W];

  wire [     `HDFE_DAC_W-1:0] trim_data;
  wire [      `HDFE_SB_W-1:0] trim_sb;
  wire [     `HDFE_DAC_W-1:0] ramp_data;
  wire [      `HDFE_SB_W-1:0] ramp_sb;
  wire [                32:0] ramp_step;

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

endmodule
