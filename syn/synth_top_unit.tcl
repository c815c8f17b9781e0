# =============================================================================
# synth_top_unit.tcl : technology mapping of one split unit
# =============================================================================
yosys -import

set unit   $::env(SYNTH_UNIT)
set out    $::env(SYNTH_OUT)
set pdk    $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set flow   $::env(FLOW_HOME)
set period [expr {int($::env(SYNTH_PERIOD_NS) * 1000)}]

set cell_lib $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set dont_use_args {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use_args -dont_use $cell
}
read_liberty -lib $cell_lib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib] {
  read_liberty -lib $lib
}
read_rtlil $out/units/$unit.il
set module A:sn_unit=$unit
select -assert-mod-count 1 $module

# Same mapping as the per-unit runs
set constr $out/units/$unit.constr
set file [open $constr w]
puts $file "set_driving_cell sg13g2_buf_4"
puts $file "set_load 6.0"
close $file
abc -script $flow/scripts/abc_speed.script -liberty $cell_lib {*}$dont_use_args \
  -constr $constr -D $period $module
splitnets $module
opt_clean -purge $module
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO $module
select $module
write_verilog -selected -noattr -noexpr -nohex -nodec $out/units/$unit.v
