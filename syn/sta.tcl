# =============================================================================
# sta.tcl : pre-placement repair and setup check of one unit
# =============================================================================
set unit $::env(SYNTH_UNIT)
set top  $::env(SYNTH_TOP)
set out  $::env(SYNTH_OUT)
set pdk  $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# Slow corner
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib] {
  read_lef [string map {/lib/ /lef/ _slow_1p08V_125C.lib .lef} $lib]
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/sn_top.sdc

# Pre-placement repair
# Yosys leaves every flop at drive strength 1 with its full fanout, so the
# netlist is buffered and sized before timing. Wires are zero length because
# nothing is placed yet.
source $::env(FLOW_HOME)/platforms/ihp-sg13g2/setRC.tcl
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
repair_design

# A unit short by more than a clock period is left unsized, because sizing
# cannot close it and takes hours on such a netlist.
set repair sized
if {[worst_slack -max] < -[get_property [get_clocks core_clk] period]} {
  set repair skipped
  puts "sta $unit: repair_timing skipped, worst slack [worst_slack -max] ns"
} else {
  repair_timing -setup -skip_last_gasp
}

# Path summary
# Depth counts the combinational cells between the launching and capturing
# register or port.
proc path_row {path_end} {
  set start [get_property $path_end startpoint]
  set end   [get_property $path_end endpoint]
  set driven {}
  foreach point [get_property $path_end points] {
    set point_pin [get_property $point pin]
    if {[get_property $point_pin direction] eq "output" && ![get_property $point_pin is_port]} {
      lappend driven [regsub {/[^/]+$} [get_full_name $point_pin] {}]
    }
  }
  if {![get_property $start is_port]} {
    set launch [regsub {/[^/]+$} [get_full_name $start] {}]
    set driven [lsearch -all -inline -not -exact $driven $launch]
  }
  return [list [format %.3f [get_property $path_end slack]] [llength [lsort -unique $driven]] \
    [get_full_name $start] [get_full_name $end]]
}

# Worst path and worst register to register path
# A netlist can hold more than one path group, so the worst of each is sorted
set worst [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if {[llength $worst] == 0} {
  puts "sta $unit: no constrained path found"
  exit 1
}
set worst_row [path_row [lindex $worst 0]]
set internal [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if {[llength $internal] == 0} {
  puts "sta $unit: no register to register path found"
  exit 1
}
set internal_row [path_row [lindex $internal 0]]

# The whole top also reports its worst path launched by any register other
# than the reset synchronizer, whose fanout is left to the reset tree of the
# layout
if {$top eq "sn_top"} {
  set launch {}
  foreach pin [all_registers -clock_pins] {
    if {![string match u_rst_sync/* [get_full_name $pin]]} {
      lappend launch $pin
    }
  }
  set other [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack -from $launch]
  if {[llength $other] == 0} {
    puts "sta $unit: no path outside the reset synchronizer found"
    exit 1
  }
  set file [open $out/other.txt w]
  puts $file [join [path_row [lindex $other 0]] "\t"]
  close $file
  report_checks -path_delay max -digits 3 -from $launch > $out/other_path.txt
}

# Cell count and area from Yosys
set file [open $out/stat.txt r]
set stat [read $file]
close $file
# A netlist with its hierarchy kept is counted from the totals of the top
set hierarchy [string first "=== design hierarchy ===" $stat]
if {$hierarchy >= 0} {
  set stat [string range $stat $hierarchy end]
}
if {![regexp -line {^\s*(\d+)\s+\S+\s+cells$} $stat -> cells] ||
    ![regexp {Chip area for (?:top )?module '\\[^']+': ([0-9.]+)} $stat -> area]} {
  puts "sta $unit: cell count or area missing from $out/stat.txt"
  exit 1
}
set macros 0
set macro_area 0.0
foreach {-> count macro_cell_area} [regexp -all -inline -line \
    {^\s*(\d+)\s+(\S+)\s+RM_IHPSG13_\S+$} $stat] {
  incr macros $count
  set macro_area [expr {$macro_area + $macro_cell_area}]
}

# Reports
set violations [sta::endpoint_violation_count max]
report_checks -path_delay max -group_path_count 5 -digits 3 > $out/setup.txt
report_checks -path_delay max -digits 3 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] >> $out/setup.txt
report_tns -digits 3 >> $out/setup.txt
report_wns -digits 3 >> $out/setup.txt
report_checks -path_delay max -group_path_count 10000 -endpoint_path_count 1 -slack_max 0 \
  -format end -digits 3 > $out/violators.txt

# Worst path into each failing register or port group
set groups {}
set file [open $out/groups.txt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count 10000 -slack_max 0] {
  set group [regsub -all {\[[0-9]+\]|\$_[A-Z0-9_]+|/[A-Z]+$} \
    [get_full_name [get_property $path_end endpoint]] {}]
  if {[lsearch -exact $groups $group] < 0} {
    lappend groups $group
    puts $file [join [path_row $path_end] "\t"]
  }
}
close $file

# Summary row
set row [list $unit $cells [format %.0f $area] $macros [format %.0f $macro_area] $violations \
  {*}$worst_row]
lappend row {*}[lrange $internal_row 0 1] $repair
set file [open $out/row.txt w]
puts $file [join $row "\t"]
close $file
puts "sta $unit: [join $row { }]"
exit 0
