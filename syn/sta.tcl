# slow-corner timing of the synthesized netlist
set netlist $::env(HDFE_NETLIST)
set reports $::env(HDFE_REPORTS)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty [lindex [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] 0]
}
foreach macro $::env(HDFE_MACROS) {
  read_liberty $lib_dir/$macro.lib
}

read_verilog $netlist
link_design $::env(HDFE_DESIGN)
read_sdc $::env(HDFE_SDC)

# The reset tree is not buffered before placement, so its fanout of
# thousands of flops would dominate every report. Only data paths are timed
# here, and the reset is left to the placed design. The soft reset
# registers live in the top, which no unit run holds, so a unit register of
# the same name (the capture's copy of its antenna's path reset) is data
# and is timed.
set_false_path -from [get_ports rst_n]

# summary
set summary [open $reports/timing_summary.txt w]
puts $summary "clock_period [get_property [get_clocks clk] period]"
puts $summary "worst_slack [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $summary "total_negative_slack [sta::format_time [sta::total_negative_slack_cmd max] 1]"
close $summary

# worst path to every failing or nearly failing endpoint, or the worst path
# when no endpoint is that close
set limit [expr {0.1 * [get_property [get_clocks clk] period]}]
set path_ends [find_timing_paths -path_delay max -group_path_count 200000 \
                 -endpoint_path_count 1 -slack_max $limit -sort_by_slack]
if {[llength $path_ends] == 0} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 1]
}
set paths [open $reports/timing_paths.tsv w]
puts $paths "slack\tlevels\tstart\tend"
foreach path_end $path_ends {
  set points [get_property $path_end points]
  set levels 0
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
      incr levels
    }
  }
  # the launching register's output is not a logic level
  set start_pin [get_property $path_end startpoint]
  if {![get_property $start_pin is_port] && $levels > 0} {
    incr levels -1
  }
  set start [get_full_name $start_pin]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $paths "[format %.1f [get_property $path_end slack]]\t$levels\t$start\t$end"
}
close $paths

report_checks -path_delay max -group_path_count 20 -fields {fanout slew} -digits 1 \
  > $reports/timing_worst.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $reports/timing_drv.txt
