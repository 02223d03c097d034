rtl/check/hdfe_adapt_check.sv
rtl/check/hdfe_align_check.sv
rtl/check/hdfe_apb_check.sv
rtl/check/hdfe_axi_check.sv
rtl/check/hdfe_axis_check.sv
rtl/check/hdfe_cfr_check.sv
rtl/check/hdfe_clip_check.sv
rtl/check/hdfe_commit_check.sv
rtl/check/hdfe_commit_rules_check.sv
rtl/check/hdfe_dpd_check.sv
rtl/check/hdfe_ingress_check.sv
rtl/check/hdfe_lut_builder_check.sv
rtl/check/hdfe_builder_ready_check.sv
rtl/check/hdfe_ne_accum_check.sv
rtl/check/hdfe_obs_check.sv
rtl/check/hdfe_out_check.sv
rtl/check/hdfe_regs_check.sv
rtl/check/hdfe_solver_check.sv
rtl/check/hdfe_cover_check.sv
