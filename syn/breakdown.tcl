# =============================================================================
# breakdown.tcl : word-level cells and bits per module of one unit
# =============================================================================
yosys -import

set top     $::env(SYNTH_TOP)
set out     $::env(SYNTH_OUT)
set sources $::env(SYNTH_SOURCES)
set pdk     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# SRAM macros as black boxes
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib] {
  read_liberty -lib $lib
}

# Elaboration with one module per instance, then word-level clean-up only
read_slang --keep-hierarchy -D SYNTHESIS -D SN_IHP_SRAM --ignore-assertions --top $top {*}$sources
setattr -unset init
hierarchy -check -top $top
yosys proc
opt
wreduce
opt_clean
tee -o $out/breakdown.txt stat -width
