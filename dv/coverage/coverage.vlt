`verilator_config

// line and branch counters go on the shipped RTL only, while the cover
// points of the bound checkers stay
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/check/*"
coverage_off -file "*/verilated_std.sv"
