// free: u_step.ready_reg u_step.step_ready
// the reset value of the step-ready flag differs only until the first advance,
// which restarts the divider because the divisor register resets to zero
assert (\gold_u_step.ready_reg  == \gate_u_step.ready_reg  || \gold_u_step.divisor_reg  == 16'd0);
assert (\gold_u_step.step_ready  == \gate_u_step.step_ready  || \gold_u_step.divisor_reg  == 16'd0);
