# routed-design figures at the slow and fast corners
set results $::env(HDFE_RESULTS)
set reports $::env(HDFE_REPORTS)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file delete $reports/pnr_summary.txt

proc read_file {path} {
  set file [open $path]
  set text [read $file]
  close $file
  return $text
}

# the library versions the platform configuration names
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach {group version} {AO 211120 INVBUF 220122 OA 211120 SEQ 220123 SIMPLE 211120} {
    read_liberty -corner $corner [glob $lib_dir/asap7sc7p5t_${group}_RVT_${process}_nldm_${version}.lib*]
  }
  foreach macro $::env(HDFE_MACROS) {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}

read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# cells without fill, tap and other physical-only masters
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  }
}

# a net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# slew and load limits, one violator per line of each report
foreach check {slew capacitance} {
  set found 0
  foreach corner {WC BC} {
    set report $reports/pnr_max_${check}_$corner.txt
    report_check_types -max_$check -violators -scenes $corner > $report
    set violations($check,$corner) [regexp -all {\(VIOLATED\)} [read_file $report]]
    incr found $violations($check,$corner)
  }

  # the reports must agree with the count over both corners
  if {($found == 0) != ([sta::max_${check}_violation_count] == 0)} {
    puts "max $check violators in the reports do not match the count"
    exit 1
  }
}

set summary [open $reports/pnr_summary.txt w]
puts $summary "clock_period [get_property [get_clocks clk] period]"
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "unrouted_nets $unrouted"
lassign [ord::get_core_area] x_min y_min x_max y_max
puts $summary "core_area [format %.1f [expr {($x_max - $x_min) * ($y_max - $y_min)}]]"
puts $summary "design_area [format %.1f [expr {[rsz::design_area] * 1e12}]]"
foreach corner {WC BC} {
  puts $summary "setup_slack_$corner [format %.1f [sta::worst_slack -corner $corner -max]]"
  puts $summary "hold_slack_$corner [format %.1f [sta::worst_slack -corner $corner -min]]"
}
foreach check {slew capacitance} {
  foreach corner {WC BC} {
    puts $summary "max_${check}_violations_$corner $violations($check,$corner)"
  }
}
close $summary

foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -digits 1 > $reports/pnr_setup_$corner.txt
  report_checks -corner $corner -path_delay min -digits 1 > $reports/pnr_hold_$corner.txt
}
