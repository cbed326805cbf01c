foreach library $::env(SVL2_LIBS) {
  read_liberty $library
}
read_verilog $::env(SVL2_NETLIST)
link_design $::env(SVL2_TOP)
read_sdc $::env(SVL2_SDC)

set path_count 10
set report [open $::env(SVL2_REPORT) w]

# flattening keeps the hierarchy in dotted names, for example
# g_bank[0].u_bank.u_tagpipe.s2_valid_q; a unit is the first level below the top, or the
# level below the block inside a generate scope, with the scope index folded
proc unit_of_instance {name} {
  set scopes [lrange [split [string map {\\ {}} $name] .] 0 end-1]
  if {[llength $scopes] == 0} {
    return $::env(SVL2_TOP)
  }
  if {[string match {g_*} [lindex $scopes 0]]} {
    regsub {\[[0-9]+\]$} [lindex $scopes 0] {[*]} first
    return [join [concat [list $first] [lrange $scopes 1 2]] .]
  }
  return [lindex $scopes 0]
}

proc unit_of {pin} {
  if {[get_property $pin is_port]} {
    return "(port)"
  }
  return [unit_of_instance [get_full_name [get_cells -of_objects $pin]]]
}

# flop names carry the yosys cell type ($_DFF_PN0_), which is dropped
proc clean_name {pin} {
  regsub {\$_[A-Z0-9_]+_/} [string map {\\ {}} [get_full_name $pin]] {/} name
  return $name
}

# cells between the launching and the capturing flop, macro or port; the pin list runs
# from the endpoint back through the ideal clock network, which is cut at the startpoint
proc logic_depth {path_end} {
  set start [get_property $path_end startpoint]
  set pins [[$path_end path] pins]
  set start_index [lsearch -exact $pins $start]
  if {$start_index >= 0} {
    set pins [lrange $pins 0 $start_index]
  }
  set instances {}
  foreach pin $pins {
    if {![get_property $pin is_port]} {
      set instance [get_full_name [get_cells -of_objects $pin]]
      if {[lsearch -exact $instances $instance] < 0} {
        lappend instances $instance
      }
    }
  }
  set ends 0
  foreach pin [list $start [$path_end pin]] {
    if {![get_property $pin is_port]} {
      incr ends
    }
  }
  return [expr {max(0, [llength $instances] - $ends)}]
}

# cells
set standard_cells 0
set standard_area 0.0
array set macros {}
foreach cell [get_cells *] {
  set library_cell [get_lib_cells -of_objects $cell]
  if {[get_property $library_cell is_memory]} {
    incr macros([get_property $library_cell name])
  } else {
    incr standard_cells
    set standard_area [expr {$standard_area + [get_property $library_cell area]}]
  }
}

puts $report "$::env(SVL2_TOP) synthesis, slow corner, data pins only"
puts $report "netlist $::env(SVL2_NETLIST)"
if {$::env(SVL2_SECONDS) ne ""} {
  puts $report "synthesis run time $::env(SVL2_SECONDS) s"
}
puts $report ""
puts $report [format "%-28s %10s" "cells" "count"]
puts $report [format "%-28s %10d" "standard cells" $standard_cells]
set macro_total 0
foreach name [lsort [array names macros]] {
  puts $report [format "%-28s %10d" $name $macros($name)]
  incr macro_total $macros($name)
}
puts $report [format "%-28s %10d" "macros" $macro_total]
puts $report [format "%-28s %10.1f" "standard cell area (um2)" $standard_area]
puts $report ""

# cells and flops by unit, banks summed. Flattening names only flops and macros, so a logic
# cell is counted for the unit whose flop, macro or output port inputs it reaches, or as shared
# when it reaches several units.
array set unit_ends {}
array set unit_flops {}
array set owner {}
array set fixed {}
foreach cell [all_registers -cells] {
  set fixed([get_full_name $cell]) flop
}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[get_property [get_lib_cells -of_objects $cell] is_memory]} {
    set fixed($name) macro
  }
  if {[info exists fixed($name)]} {
    set unit [unit_of_instance $name]
    lappend unit_ends($unit) $cell
    set owner($name) $unit
    if {![info exists unit_flops($unit)]} {
      set unit_flops($unit) 0
    }
    if {$fixed($name) eq "flop"} {
      incr unit_flops($unit)
    }
  }
}
set unit_ends((port)) {}
set unit_flops((port)) 0
foreach unit [array names unit_ends] {
  if {$unit eq "(port)"} {
    set pins [all_outputs]
  } else {
    set pins [get_pins -of_objects $unit_ends($unit) -filter "direction == input"]
  }
  foreach cell [get_fanin -to $pins -flat -only_cells] {
    set name [get_full_name $cell]
    if {![info exists owner($name)]} {
      set owner($name) $unit
    } elseif {$owner($name) ne $unit && ![info exists fixed($name)]} {
      set owner($name) "(shared)"
    }
  }
}
array set unit_cells {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [expr {[info exists owner($name)] ? $owner($name) : "(unconnected)"}]
  incr unit_cells($unit)
  if {![info exists unit_flops($unit)]} {
    set unit_flops($unit) 0
  }
}
puts $report "cells and flops by unit, banks summed"
puts $report [format "%-34s %10s %10s" "unit" "cells" "flops"]
foreach unit [lsort [array names unit_cells]] {
  puts $report [format "%-34s %10d %10d" $unit $unit_cells($unit) $unit_flops($unit)]
}
puts $report ""

# macro input pins by driver, clocks left out: a flop with no logic in between, a tie cell, or
# logic. A pin driven by logic fails the run after the reports are written. A macro is named by
# its RAM, the instance path above the wrapper's generate scope with indices folded.
array set pin_total {}
array set pin_from_flop {}
array set pin_tied {}
array set pin_logic {}
array set flop_macros {}
set logic_examples {}
foreach cell [get_cells *] {
  set library_cell [get_lib_cells -of_objects $cell]
  if {![get_property $library_cell is_memory]} {
    continue
  }
  regsub {\.gen_macro\..*$} [string map {\\ {}} [get_full_name $cell]] {} ram
  regsub -all {\[[0-9]+\]} $ram {[*]} ram
  set kind "$ram [get_property $library_cell name]"
  foreach kind_count {pin_total pin_from_flop pin_tied pin_logic} {
    if {![info exists ${kind_count}($kind)]} {
      set ${kind_count}($kind) 0
    }
  }
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[get_property $pin is_clock]} {
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      continue
    }
    incr pin_total($kind)
    set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
    set driver ""
    if {[llength $drivers] == 1} {
      set driver [get_full_name [get_cells -of_objects [lindex $drivers 0]]]
    }
    if {$driver ne "" && [llength [get_pins -quiet -of_objects [get_cells $driver] \
      -filter "direction == input"]] == 0} {
      incr pin_tied($kind)
    } elseif {$driver ne "" && [info exists fixed($driver)] && $fixed($driver) eq "flop"} {
      incr pin_from_flop($kind)
      lappend flop_macros([list $kind $driver [get_full_name $net]]) [get_full_name $cell]
    } else {
      incr pin_logic($kind)
      if {[llength $logic_examples] < 6} {
        lappend logic_examples "[clean_name $pin] from [expr {$driver eq {} ? {a port} : $driver}]"
      }
    }
  }
}

# a flop that drives more macros than one column group shows that synthesis merged its copies
array set widest {}
foreach key [array names flop_macros] {
  set kind [lindex $key 0]
  set count [llength [lsort -unique $flop_macros($key)]]
  if {![info exists widest($kind)] || $count > $widest($kind)} {
    set widest($kind) $count
  }
}

set logic_pins 0
puts $report "macro input pins by driver, clocks left out"
puts $report [format "%-64s %7s %7s %7s %7s %7s" "ram and macro" "pins" "flop" "tied" "logic" \
  "fanout"]
foreach kind [lsort [array names pin_total]] {
  set fanout [expr {[info exists widest($kind)] ? $widest($kind) : 0}]
  puts $report [format "%-64s %7d %7d %7d %7d %7d" $kind $pin_total($kind) \
    $pin_from_flop($kind) $pin_tied($kind) $pin_logic($kind) $fanout]
  incr logic_pins $pin_logic($kind)
}
if {[array size pin_total] == 0} {
  puts $report "no macros"
}
puts $report "fanout is the most macros on the net of one flop"
foreach example $logic_examples {
  puts $report "      logic: $example"
}
puts $report ""

# the largest delay of one cell on the path; before placement a net to many macro pins is
# unbuffered and shows here as one step of a nanosecond or more
proc largest_step {path_end} {
  set largest 0.0
  set previous {}
  foreach point [get_property $path_end points] {
    set arrival [sta::time_sta_ui [$point arrival]]
    if {$previous ne ""} {
      set largest [expr {max($largest, abs($previous - $arrival))}]
    }
    set previous $arrival
  }
  return $largest
}

# setup
set worst [sta::time_sta_ui [sta::worst_slack_cmd max]]
set total [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
puts $report [format "clock clk_i %.0f ps" [get_property [get_clocks clk_i] period]]
puts $report [format "WNS %.1f ps" [expr {min(0.0, $worst)}]]
puts $report [format "worst setup slack %.1f ps" $worst]
puts $report [format "TNS %.1f ps" $total]

# a register is its endpoint name with bit and scope indices folded, so a bus counts once
proc register_of {pin} {
  regsub -all {\[[0-9]+\]} [clean_name $pin] {[*]} name
  return $name
}

# a search frees the paths of the one before, so each result is used before the next
set failing 0
array set unit_count {}
array set unit_worst {}
array set unit_total {}
array set unit_path {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack -slack_max 0] {
  set end [$path_end pin]
  set slack [sta::time_sta_ui [$path_end slack]]
  set unit [unit_of $end]
  incr failing
  incr unit_count($unit)
  if {![info exists unit_worst($unit)]} {
    set unit_worst($unit) $slack
    set unit_total($unit) 0.0
    set unit_path($unit) [list [clean_name [get_property $path_end startpoint]] \
      [clean_name $end] [logic_depth $path_end] [largest_step $path_end] $end]
  }
  set unit_total($unit) [expr {$unit_total($unit) + $slack}]
}

set worst_rows {}
array set registers_seen {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 5000 \
  -endpoint_path_count 1 -sort_by_slack] {
  set end [$path_end pin]
  set register [register_of $end]
  if {[llength $worst_rows] < $path_count && ![info exists registers_seen($register)]} {
    set registers_seen($register) 1
    set start [get_property $path_end startpoint]
    lappend worst_rows [list [sta::time_sta_ui [$path_end slack]] [logic_depth $path_end] \
      [largest_step $path_end] $start $end]
  }
}
puts $report "failing endpoints $failing"
puts $report ""

set unit_end_pins {}
if {$failing > 0} {
  puts $report "failing endpoints by unit, with the worst path of each"
  puts $report [format "%-34s %9s %10s %12s %6s %8s" "unit" "endpoints" "worst (ps)" "TNS (ps)" \
    "depth" "step"]
  foreach unit [lsort [array names unit_count]] {
    lassign $unit_path($unit) start end depth step end_pin
    lappend unit_end_pins $end_pin
    puts $report [format "%-34s %9d %10.1f %12.1f %6d %8.1f" $unit $unit_count($unit) \
      $unit_worst($unit) $unit_total($unit) $depth $step]
    puts $report "      from $start"
    puts $report "      to   $end"
  }
  puts $report ""
}

puts $report "worst $path_count paths, one per register"
puts $report [format "%3s %9s %6s %8s  %-34s %-34s" "" "slack" "depth" "step" "start unit" \
  "end unit"]
set rank 0
set end_pins {}
foreach row $worst_rows {
  lassign $row slack depth step start end
  incr rank
  lappend end_pins $end
  puts $report [format "%3d %9.1f %6d %8.1f  %-34s %-34s" $rank $slack $depth $step \
    [unit_of $start] [unit_of $end]]
  puts $report "      from [clean_name $start]"
  puts $report "      to   [clean_name $end]"
}
close $report

# the worst paths first, then the worst path of each failing unit
sta::redirect_file_begin $::env(SVL2_PATHS)
foreach end [concat $end_pins $unit_end_pins] {
  report_checks -path_delay max -to $end -fields {fanout capacitance slew} -digits 1
}
sta::redirect_file_end

if {$logic_pins > 0} {
  puts "macro input pins driven by logic: $logic_pins, see $::env(SVL2_REPORT)"
  exit 1
}
