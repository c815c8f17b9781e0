# =============================================================================
# synth.tcl : Yosys synthesis of one unit to SG13G2 cells
# =============================================================================
yosys -import

set top     $::env(SYNTH_TOP)
set out     $::env(SYNTH_OUT)
set sources $::env(SYNTH_SOURCES)
set pdk     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set flow    $::env(FLOW_HOME)
set period  [expr {int($::env(SYNTH_PERIOD_NS) * 1000)}]

set cell_lib $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# Cells and SRAM macros as black boxes
read_liberty -lib $cell_lib
set macro_libs [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib]
set macro_args {}
foreach lib $macro_libs {
  read_liberty -lib $lib
  lappend macro_args -liberty $lib
}

# Elaboration
read_slang -D SYNTHESIS -D SN_IHP_SRAM --ignore-assertions --top $top {*}$sources
setattr -unset init
hierarchy -check -top $top

# Generic synthesis
# Adders are mapped to Kogge-Stone carry trees before ABC sees them, because
# ABC alone leaves them as ripple chains.
synth -flatten -top $top -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
opt -purge
yosys rename -wire

# Technology mapping
dfflibmap -liberty $cell_lib {*}$dont_use_args
opt
setundef -zero
set constr $out/abc.constr
set file [open $constr w]
puts $file "set_driving_cell sg13g2_buf_4"
puts $file "set_load 6.0"
close $file
abc -script $flow/scripts/abc_speed.script -liberty $cell_lib {*}$dont_use_args \
  -constr $constr -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO

# Reports and netlist
tee -o $out/check.txt check -assert -mapped
tee -o $out/stat.txt stat -top $top -liberty $cell_lib {*}$macro_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
