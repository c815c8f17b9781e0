# =============================================================================
# layout_report.tcl : routing and slack per corner after the layout
# =============================================================================
set report $::env(REPORTS_DIR)/6_units.rpt
set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]

proc box_area {box dbu} {
  expr {double([$box xMax] - [$box xMin]) * ([$box yMax] - [$box yMin]) / ($dbu * $dbu)}
}

# Cells, macros and areas, fill cells left out
set cells      0
set macros     0
set cell_area  0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master getType] eq "BLOCK"} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die_area  [box_area [$block getDieArea] $dbu]
set core_area [box_area [$block getCoreArea] $dbu]

# A net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set file [open $report w]
puts $file [format "%-32s %d" cells $cells]
puts $file [format "%-32s %d" macros $macros]
puts $file [format "%-32s %.1f" die_area_um2 $die_area]
puts $file [format "%-32s %.1f" core_area_um2 $core_area]
puts $file [format "%-32s %.1f" cell_area_um2 $cell_area]
puts $file [format "%-32s %.1f" macro_area_um2 $macro_area]
puts $file [format "%-32s %.1f" utilization_percent \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $file [format "%-32s %d" unrouted_nets $unrouted]

# Slack per check and corner
# Recovery and removal paths form the timer's asynchronous group, and setup
# and hold are read from every other constrained group. A check with no path
# at all stops the report, because every unit has reset pins and data pins.
set ::sta_recovery_removal_checks_enabled 1
set async_group   asynchronous
set timing_groups {}
foreach group [sta::path_group_names] {
  if {$group ni [list $async_group unconstrained]} {
    lappend timing_groups $group
  }
}

proc check_slack {corner delay groups} {
  set worst   {}
  set failing 0
  foreach group $groups {
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -path_group [list $group] \
        -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] {
      set slack [get_property $path slack]
      if {$worst eq {} || $slack < $worst} {
        set worst $slack
      }
    }
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -path_group [list $group] \
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      if {[get_property $path slack] < 0} {
        incr failing
      }
    }
  }
  if {$worst eq {}} {
    error "layout_report: no $delay path in groups {$groups} at the $corner corner"
  }
  return [list $worst $failing]
}

foreach corner $::env(CORNERS) {
  foreach {check delay groups} [list setup    max $timing_groups \
                                     hold     min $timing_groups \
                                     recovery max $async_group \
                                     removal  min $async_group] {
    lassign [check_slack $corner $delay $groups] worst failing
    puts $file [format "%-32s %.3f" ${corner}_${check}_worst_slack_ns $worst]
    puts $file [format "%-32s %d" ${corner}_${check}_failing_endpoints $failing]
  }
}
close $file

# Worst reset paths per corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay min_max -scenes $corner -path_group $async_group \
    -fields {fanout} -digits 3 > $::env(REPORTS_DIR)/6_${corner}_reset_paths.rpt
}
