# =============================================================================
# synth.tcl : Yosys synthesis of one build
# =============================================================================
yosys -import

set build $::env(BUILD)
set sram  $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

# Macros as black boxes
foreach model [glob $sram/RM_IHPSG13_1P_*_bm_bist.v] {
  if {![string match *core_behavioral* $model]} {
    read_verilog -lib -D FUNCTIONAL $model
  }
}

read_slang -D SYNTHESIS -D SN_IHP_SRAM -f rtl/sn_${build}.f --top sn_top
hierarchy -check -top sn_top
synth -top sn_top -flatten
tee -o build/synth/${build}_stat.txt stat
