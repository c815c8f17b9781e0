# =============================================================================
# synth_top_prep.tcl : whole-top elaboration, split into units
# =============================================================================
yosys -import

set top     $::env(SYNTH_TOP)
set out     $::env(SYNTH_OUT)
set sources $::env(SYNTH_SOURCES)
set pdk     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set flow    $::env(FLOW_HOME)

set cell_lib $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set dont_use_args {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use_args -dont_use $cell
}

# Cells and SRAM macros as black boxes
read_liberty -lib $cell_lib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib] {
  read_liberty -lib $lib
}

# Elaboration
read_slang --keep-hierarchy -D SYNTHESIS -D SN_IHP_SRAM --ignore-assertions --top $top \
  {*}$sources
setattr -unset init
hierarchy -check -top $top

# Unit instances
# Every instance placed directly in the top, generate blocks included, keeps
# its module and is tagged with a short name. Everything below a unit is
# flattened into it, as in the per-unit runs. Brackets of a module name are
# matched by ? because a selection reads them as a character class.
tee -q -o $out/modules.txt ls
set units {}
set file [open $out/modules.txt r]
set pattern [string map [list TOP $top] \
  {^(sn_[a-z0-9_]+)\$TOP((?:\.g_[a-z0-9_]+\[\d+\])*)\.u_[a-z0-9_]+$}]
foreach line [split [read $file] "\n"] {
  set name [string trim $line]
  if {[regexp $pattern $name -> type blocks]} {
    set index [join [regexp -all -inline {\d+} $blocks] _]
    set short [expr {$index eq "" ? $type : "${type}_$index"}]
    set match [string map {[ ? ] ?} $name]
    setattr -mod -set keep_hierarchy 1 $match
    setattr -mod -set sn_unit "\"$short\"" $match
    lappend units $short
  }
}
close $file

# Generic synthesis and flop mapping
synth -flatten -top $top -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
opt -purge
yosys rename -wire
dfflibmap -liberty $cell_lib {*}$dont_use_args
opt
setundef -zero

# One netlist per unit, the top's own logic last
setattr -mod -set sn_unit "\"$top\"" $top
foreach unit [concat $units $top] {
  select -none
  select -assert-mod-count 1 A:sn_unit=$unit
  select A:sn_unit=$unit
  write_rtlil -selected $out/units/$unit.il
}
select -clear
set file [open $out/units.txt w]
puts $file [join [concat $units $top] "\n"]
close $file
