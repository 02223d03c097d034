+incdir+rtl/include
rtl/hdfe_adapt_ctrl.v
rtl/hdfe_adapt_ctrl_ant.v
rtl/hdfe_adapt_ctrl_mem.v
rtl/hdfe_adapt_engine.v
rtl/hdfe_adapt_mat.v
rtl/hdfe_adapt_regs.v
rtl/hdfe_align.v
rtl/hdfe_align_corr.v
rtl/hdfe_align_farrow.v
rtl/hdfe_align_fit.v
rtl/hdfe_align_fpu.v
rtl/hdfe_align_peak.v
rtl/hdfe_align_slope.v
rtl/hdfe_align_solve.v
rtl/hdfe_align_square.v
rtl/hdfe_align_window.v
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
rtl/hdfe_fp_add.v
rtl/hdfe_fp_mul.v
rtl/hdfe_hb_interp.v
rtl/hdfe_lut_builder.v
rtl/hdfe_lut_builder_dp.v
rtl/hdfe_lut_builder_pow.v
rtl/hdfe_ne_accum.v
rtl/hdfe_ne_basis.v
rtl/hdfe_ne_fp32.v
rtl/hdfe_ne_front.v
rtl/hdfe_ne_grid.v
rtl/hdfe_ne_lane.v
rtl/hdfe_ne_mat_word.v
rtl/hdfe_ne_mul.v
rtl/hdfe_obs_capbuf.v
rtl/hdfe_obs_capture.v
rtl/hdfe_obs_sched.v
rtl/hdfe_obs_tdd.v
rtl/hdfe_out_egress.v
rtl/hdfe_out_meter.v
rtl/hdfe_out_ovp.v
rtl/hdfe_out_power.v
rtl/hdfe_out_ramp.v
rtl/hdfe_out_step.v
rtl/hdfe_out_trim.v
rtl/hdfe_polar_clip.v
rtl/hdfe_ram_1r1w.v
rtl/hdfe_ram_sp.v
rtl/hdfe_solver.v
rtl/hdfe_solver_cmac.v
rtl/hdfe_solver_dp.v
rtl/hdfe_solver_factor.v
rtl/hdfe_solver_mem.v
rtl/hdfe_solver_prep.v
rtl/hdfe_solver_rsqrt.v
rtl/hdfe_solver_subst.v
rtl/hdfe_sqrt.v
rtl/hdfe_top.v
rtl/hdfe_tx_ingress.v
rtl/hdfe_tx_output.v
rtl/hdfe_tx_path.v
