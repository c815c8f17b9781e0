# =============================================================================
# layout_report.tcl : routing and slack per corner after the layout
# =============================================================================
set report $::env(REPORTS_DIR)/6_units.rpt
set block  [ord::get_db_block]

# Cells and unrouted nets
set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller]} {
    incr cells
  }
}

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
puts $file [format "%-32s %d" unrouted_nets $unrouted]

# Setup and hold slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -scenes $corner \
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      if {[get_property $path slack] < 0} {
        incr failing
      }
    }
    puts $file [format "%-32s %.3f" ${corner}_${check}_worst_slack_ns \
      [worst_slack -$delay -corner $corner]]
    puts $file [format "%-32s %d" ${corner}_${check}_failing_endpoints $failing]
  }
}
close $file
