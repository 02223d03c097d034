# slow-corner timing of the paths between the units of the whole top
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
link_design hdfe_top
read_sdc $::env(HDFE_SDC)

# Only data paths are timed before placement, as in syn/sta.tcl. The
# netlist names its flops after their nets, so the reset registers are
# found by the nets they drive.
set reset_starts [get_ports rst_n]
foreach pattern {path_rst_n_reg* engine_rst_n_reg*} {
  foreach pin [get_pins -quiet -of_objects [get_nets -quiet $pattern] -filter "direction == output"] {
    lappend reset_starts [get_cells -of_objects $pin]
  }
}
set_false_path -from $reset_starts
puts "reset starts: [llength $reset_starts]"

# fanout trees
# The netlist has no buffers, and a net such as the transmit path's advance
# strobe drives thousands of pins from one gate, which makes its delay tens
# of nanoseconds. Every net with more than 16 loads at one level of the
# hierarchy is given a tree of BUFx4f at that level before timing, close
# to what the flow's repair builds after placement.
set fanout_limit 16
set buffer_cell [get_lib_cells */BUFx4f_ASAP7_75t_R]
set buffer_count 0

proc net_segments {net} {
  global segment_seen
  if {[info exists segment_seen($net)]} {
    return {}
  }
  set segment_seen($net) 1
  set nets [list $net]
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_hierarchical] && [$pin term] ne "NULL" && [[$pin term] net] ne "NULL"} {
      set nets [concat $nets [net_segments [[$pin term] net]]]
    }
  }
  $iterator finish
  set iterator [$net term_iterator]
  while {[$iterator has_next]} {
    set pin [[$iterator next] pin]
    if {$pin ne "NULL" && [$pin net] ne "NULL"} {
      set nets [concat $nets [net_segments [$pin net]]]
    }
  }
  $iterator finish
  return $nets
}

proc buffer_tree {net} {
  global fanout_limit buffer_cell buffer_count
  set loads {}
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_load] || ([$pin is_hierarchical] && [get_property $pin direction] eq "input")} {
      lappend loads $pin
    }
  }
  $iterator finish
  set parent [$net instance]
  set cell [$buffer_cell cell]
  while {[llength $loads] > $fanout_limit} {
    set next {}
    for {set first 0} {$first < [llength $loads]} {incr first $fanout_limit} {
      incr buffer_count
      set buffer [sta::make_instance_cmd hdfe_fanout_$buffer_count $buffer_cell $parent]
      set branch [sta::make_net_cmd hdfe_fanout_$buffer_count $parent]
      foreach load [lrange $loads $first [expr {$first + $fanout_limit - 1}]] {
        set instance [$load instance]
        set port [$load port]
        sta::disconnect_pin_cmd $load
        sta::connect_pin_cmd $instance $port $branch
      }
      sta::connect_pin_cmd $buffer [$cell find_port A] $net
      sta::connect_pin_cmd $buffer [$cell find_port Y] $branch
      lappend next [$buffer find_pin A]
    }
    set loads $next
  }
}

set_max_fanout $fanout_limit [current_design]
sta::redirect_string_begin
report_check_types -max_fanout -violators
set violators [sta::redirect_string_end]
set high_fanout 0
foreach line [split $violators "\n"] {
  if {[regexp {^(\S+)\s+\d+\s+\d+\s+-\d+} $line ignore name] && $name ne "clk"} {
    incr high_fanout
    set pin [sta::find_pin $name]
    if {[$pin is_top_level_port]} {
      set net [[$pin term] net]
    } else {
      set net [$pin net]
    }
    foreach net [net_segments $net] {
      buffer_tree $net
    }
  }
}
puts "high-fanout drivers: $high_fanout, buffers: $buffer_count"

# unit instances
foreach module $::env(HDFE_UNITS) {
  set unit_modules($module) 1
}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    set module [lindex [split [get_property $cell ref_name] \$] 0]
    if {[info exists unit_modules($module)]} {
      set units([get_full_name $cell]) $module
    }
  }
}
puts "unit instances: [array size units]"

proc unit_of {pin} {
  global units
  if {[$pin is_top_level_port]} {
    return port
  }
  set name [get_full_name [$pin instance]]
  while {$name ne ""} {
    if {[info exists units($name)]} {
      return $name
    }
    set name [string range $name 0 [expr {[string last / $name] - 1}]]
  }
  return hdfe_top
}

proc leaf_pins_below {net} {
  set leaves {}
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_leaf]} {
      lappend leaves $pin
    } elseif {[$pin term] ne "NULL" && [[$pin term] net] ne "NULL"} {
      set leaves [concat $leaves [leaf_pins_below [[$pin term] net]]]
    }
  }
  $iterator finish
  return $leaves
}

set edges [open $reports/cross_edges.tsv w]
puts $edges "slack\tclass\tdriver\tload\tfrom\tto"
set edge_count 0
set unconstrained 0

# A port wired straight to the same-named port of one unit has the same
# budget in that unit's own run, so its paths within that unit are signed
# off there. Any path of such a port that reaches a second unit also
# crosses a wire between units, which is timed here.
foreach port [get_ports -quiet *] {
  set name [get_full_name $port]
  set net [[[sta::find_pin $name] term] net]
  set same 1
  set count 0
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    incr count
    set pin_name [get_full_name $pin]
    if {![$pin is_hierarchical] || [string range $pin_name [expr {[string last / $pin_name] + 1}] end] ne $name} {
      set same 0
    }
  }
  $iterator finish
  if {$same && $count == 1} {
    set direct_ports($name) [unit_of $pin]
  }
}

proc add_edge {driver load from to} {
  global edges edge_count unconstrained worst direct_ports
  incr edge_count
  set slack [get_property $load slack_max]
  if {$slack eq "INF" || $slack > 1e20} {
    incr unconstrained
    return
  }
  set class cross
  foreach pin [list $driver $load] other [list $to $from] {
    set name [get_full_name $pin]
    if {[$pin is_top_level_port] && [info exists direct_ports($name)] && $direct_ports($name) eq $other} {
      set class port
    }
  }
  puts $edges "[format %.1f $slack]\t$class\t[get_full_name $driver]\t[get_full_name $load]\t$from\t$to"
  set key [list $from $to $class]
  if {![info exists worst($key)] || $slack < [lindex $worst($key) 0]} {
    set worst($key) [list $slack $load]
  }
}

# nets that reach a unit boundary or a port
set nets {}
foreach name [array names units] {
  foreach pin [get_pins -quiet $name/*] {
    set net [$pin net]
    if {$net ne "NULL"} {
      lappend nets [$net highest_connected_net]
      lappend unit_pins($name,$net) $pin
    }
  }
}
foreach port [get_ports -quiet *] {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net ne ""} {
    lappend nets [$net highest_connected_net]
  }
}
set nets [lsort -unique $nets]
puts "boundary nets: [llength $nets]"

# Every path between units leaves one unit on a wire edge, and the slack
# of the load pin is the worst slack of all paths through that edge.
foreach net $nets {
  set drivers {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_driver] && ([$pin is_leaf] || [$pin is_top_level_port])} {
      lappend drivers $pin
    }
  }
  $iterator finish
  foreach driver $drivers {
    if {[$driver is_top_level_port] && [get_full_name $driver] eq "clk"} {
      continue
    }
    set from [unit_of $driver]
    set edge_iterator [[lindex [$driver vertices] 0] out_edge_iterator]
    while {[$edge_iterator has_next]} {
      set load [[$edge_iterator next] to_pin]
      set to [unit_of $load]
      if {$from ne $to || $from eq "port"} {
        add_edge $driver $load $from $to
      }
    }
    $edge_iterator finish
  }
}

# A unit output wired straight back to an input of the same unit leaves
# and enters it on one net, which the unit's own timing cuts in two.
set loopbacks 0
foreach key [array names unit_pins] {
  set name [lindex [split $key ,] 0]
  set directions {}
  foreach pin $unit_pins($key) {
    lappend directions [get_property $pin direction]
  }
  set directions [lsort -unique $directions]
  if {[llength $unit_pins($key)] < 2 || [llength $directions] < 2} {
    continue
  }
  set drivers {}
  set loads {}
  foreach pin $unit_pins($key) {
    foreach leaf [leaf_pins_below [[$pin term] net]] {
      if {[get_property $pin direction] eq "output" && [$leaf is_driver]} {
        lappend drivers $leaf
      } elseif {[get_property $pin direction] eq "input" && [$leaf is_load]} {
        lappend loads $leaf
      }
    }
  }
  foreach driver $drivers {
    foreach load $loads {
      incr loopbacks
      add_edge $driver $load $name $name
    }
  }
}
close $edges

# worst path of every pair of units, with the delay spent in each unit
set paths [open $reports/cross_paths.tsv w]
puts $paths "slack\tfrom\tto\tclass\tstart\tend\tunits"
foreach key [array names worst] {
  lassign $worst($key) slack load
  set path_end [find_timing_paths -path_delay max -through $load -group_path_count 1]
  set spent {}
  set previous ""
  set last 0.0
  foreach point [get_property $path_end points] {
    set unit [unit_of [get_property $point pin]]
    set arrival [get_property $point arrival]
    if {$unit ne $previous} {
      lappend spent $unit 0.0
      set previous $unit
    }
    lset spent end [expr {[lindex $spent end] + $arrival - $last}]
    set last $arrival
  }
  set crossed {}
  foreach {unit delay} $spent {
    lappend crossed "$unit [format %.0f $delay]"
  }
  puts $paths "[format %.1f [get_property $path_end slack]]\t[join $key \t]\t[get_full_name [get_property $path_end startpoint]]\t[get_full_name [get_property $path_end endpoint]]\t[join $crossed {, }]"
}
close $paths

# Registers of the glue modules are in no unit's own run, so the worst
# path to each glue module's own registers is reported as well.
foreach pin [all_registers -data_pins] {
  set unit [unit_of $pin]
  set module [expr {$unit eq "hdfe_top" ? "hdfe_top" : $units($unit)}]
  if {[lsearch $::env(HDFE_GLUE) $module] >= 0} {
    lappend glue_pins($unit) $pin
  }
}
set glue_worst {}
foreach unit [lsort [array names glue_pins]] {
  set path_end [find_timing_paths -path_delay max -to $glue_pins($unit) -group_path_count 1]
  set slack [expr {[llength $path_end] ? [format %.1f [get_property $path_end slack]] : "INF"}]
  lappend glue_worst "$unit [llength $glue_pins($unit)] $slack"
}

set summary [open $reports/timing_summary.txt w]
puts $summary "clock_period [get_property [get_clocks clk] period]"
puts $summary "unit_instances [array size units]"
puts $summary "cross_edges $edge_count"
puts $summary "loopback_edges $loopbacks"
puts $summary "cross_edges_unconstrained $unconstrained"
foreach line $glue_worst {
  puts $summary "glue_registers $line"
}
puts $summary "worst_slack [sta::format_time [sta::worst_slack_cmd max] 1]"
close $summary

report_checks -path_delay max -group_path_count 5 -digits 1 > $reports/timing_worst.txt
