# =============================================================================
# breakdown_gates.tcl : standard cells per module of one unit
# =============================================================================
yosys -import

set top     $::env(SYNTH_TOP)
set out     $::env(SYNTH_OUT)
set sources $::env(SYNTH_SOURCES)
set pdk     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set flow    $::env(FLOW_HOME)

set cell_lib $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# Cells and SRAM macros as black boxes
read_liberty -lib $cell_lib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib] {
  read_liberty -lib $lib
}

# Elaboration with one module per instance
read_slang --keep-hierarchy -D SYNTHESIS -D SN_IHP_SRAM --ignore-assertions --top $top {*}$sources
setattr -unset init
hierarchy -check -top $top

# The adders of make synth, then ABC's default area mapping with no delay
# target, so that no buffer is counted
synth -top $top -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
opt -purge
dfflibmap -liberty $cell_lib
opt
setundef -zero
abc -liberty $cell_lib
opt_clean -purge

tee -o $out/breakdown_gates.txt stat -liberty $cell_lib
