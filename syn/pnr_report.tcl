define_corners WC BC
foreach library $::env(SVL2_WC_LIBS) {
  read_liberty -corner WC $library
}
foreach library $::env(SVL2_BC_LIBS) {
  read_liberty -corner BC $library
}
read_db $::env(SVL2_RESULTS)/6_final.odb
read_sdc $::env(SVL2_RESULTS)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(SVL2_RESULTS)/6_final.spef

set report [open $::env(SVL2_REPORT) w]
set block [ord::get_db_block]

# signal nets with a driver and a load must carry wires
set connected 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr connected
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}

# violations left by the detailed router
set violations 0
set channel [open $::env(SVL2_REPORTS)/5_route_drc.rpt r]
foreach line [split [read $channel] "\n"] {
  if {[string match {violation type:*} [string trim $line]]} {
    incr violations
  }
}
close $channel

# run time, the sum of the elapsed times that the flow steps log
set seconds 0.0
set steps 0
foreach log [glob $::env(SVL2_LOGS)/*.log] {
  set channel [open $log r]
  set text [read $channel]
  close $channel
  if {[regexp {Elapsed time: ([0-9:.]+)\[h:\]min:sec} $text -> elapsed]} {
    set step_seconds 0.0
    foreach field [split $elapsed :] {
      set step_seconds [expr {$step_seconds * 60 + [scan $field %f]}]
    }
    set seconds [expr {$seconds + $step_seconds}]
    incr steps
  }
}
if {$steps == 0} {
  error "no elapsed time in the logs of $::env(SVL2_LOGS)"
}

set standard_cells 0
set physical_cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP} || [$master isEndCap]} {
    incr physical_cells
  } elseif {[$master isCore]} {
    incr standard_cells
  }
}

puts $report "$::env(SVL2_TOP) layout, pnr build, after detailed routing"
puts $report [format "%-34s %12d" "standard cells" $standard_cells]
puts $report [format "%-34s %12d" "fill and tap cells" $physical_cells]
puts $report [format "%-34s %12d" "macros" $macros]
puts $report [format "%-34s %12d" "signal nets" $connected]
puts $report [format "%-34s %12d" "routed signal nets" $routed]
puts $report [format "%-34s %12d" "router DRC violations" $violations]
puts $report [format "%-34s %12.0f" "flow run time (s)" $seconds]
puts $report ""

puts $report [format "%-8s %-6s %14s %14s %10s" "corner" "check" "worst (ps)" "TNS (ps)" "failing"]
set clean [expr {$routed == $connected && $violations == 0}]
foreach corner {WC BC} {
  foreach check {max min} {
    # a search frees the paths of the one before, so each result is read at once
    set worst_paths [find_timing_paths -path_delay $check -corner $corner -group_path_count 1 \
      -sort_by_slack]
    set worst inf
    if {[llength $worst_paths] > 0} {
      set worst [sta::time_sta_ui [[lindex $worst_paths 0] slack]]
    }
    set failing [find_timing_paths -path_delay $check -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
    set total 0.0
    foreach path_end $failing {
      set total [expr {$total + [sta::time_sta_ui [$path_end slack]]}]
    }
    if {[llength $failing] > 0} {
      set clean 0
    }
    set name [dict get {max setup min hold} $check]
    puts $report [format "%-8s %-6s %14.1f %14.1f %10d" $corner $name $worst $total \
      [llength $failing]]
  }
}
puts $report ""
puts $report [expr {$clean ? "layout clean" : "layout NOT clean"}]
close $report

sta::redirect_file_begin $::env(SVL2_PATHS)
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 5 -digits 1
  report_checks -path_delay min -corner $corner -group_path_count 5 -digits 1
}
sta::redirect_file_end

# a layout that is not clean fails the step, after both reports are written
if {!$clean} {
  exit 1
}
