+incdir+rtl/include
rtl/hdfe_apb_regs.v
rtl/hdfe_axi_window.v
rtl/hdfe_axi_window_arb.v
rtl/hdfe_axi_window_decode.v
rtl/hdfe_axi_window_rd.v
rtl/hdfe_axi_window_slots.v
rtl/hdfe_axi_window_wr.v
rtl/hdfe_cfr_delay.v
rtl/hdfe_cfr_detect.v
rtl/hdfe_cfr_excess.v
rtl/hdfe_cfr_gen.v
rtl/hdfe_cfr_newton.v
rtl/hdfe_cfr_pulse_mem.v
rtl/hdfe_cfr_rsqrt.v
rtl/hdfe_cfr_stage.v
rtl/hdfe_clip_rsqrt.v
rtl/hdfe_commit_engine.v
rtl/hdfe_dpd_actuator.v
rtl/hdfe_dpd_basis.v
rtl/hdfe_dpd_basis_index.v
rtl/hdfe_dpd_lut_lane.v
rtl/hdfe_dpd_lut_port.v
rtl/hdfe_dpd_lut_tree.v
rtl/hdfe_dpd_mag.v
rtl/hdfe_hb_interp.v
rtl/hdfe_obs_capbuf.v
rtl/hdfe_obs_capture.v
rtl/hdfe_obs_sched.v
rtl/hdfe_obs_tdd.v
rtl/hdfe_out_egress.v
rtl/hdfe_out_ramp.v
rtl/hdfe_out_step.v
rtl/hdfe_out_trim.v
rtl/hdfe_polar_clip.v
rtl/hdfe_ram_1r1w.v
rtl/hdfe_ram_sp.v
rtl/hdfe_top.v
rtl/hdfe_tx_ingress.v
rtl/hdfe_tx_output.v
rtl/hdfe_tx_path.v
