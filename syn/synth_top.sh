#!/usr/bin/env bash
# =============================================================================
# synth_top.sh : whole-top synthesis with units mapped in parallel
# =============================================================================
set -euo pipefail

out=$1
sources=$2
jobs=${SYNTH_JOBS:-4}
pdk=$PDK_ROOT/ihp-sg13g2/libs.ref
cell_lib=$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export SYNTH_OUT=$out SYNTH_TOP=sn_top

# Elaboration and split
rm -rf "$out"
mkdir -p "$out/units"
SYNTH_SOURCES=$sources yosys -q -l "$out/prep.log" -c syn/synth_top_prep.tcl
[ -s "$out/units.txt" ] || { echo "synth-top: no unit list in $out/units.txt"; exit 1; }

# Mapping, largest unit first
for unit in $(cat "$out/units.txt"); do
  echo "$(stat -c %s "$out/units/$unit.il") $unit"
done | sort -rn | awk '{ print $2 }' > "$out/order.txt"
if ! xargs -P "$jobs" -I {} sh -c \
    'SYNTH_UNIT={} yosys -q -l "$SYNTH_OUT/units/{}.log" -c syn/synth_top_unit.tcl || 
     { echo "synth-top: mapping of {} failed, see $SYNTH_OUT/units/{}.log"; exit 255; }' \
    < "$out/order.txt"; then
  exit 1
fi

# Whole netlist, its check and its cell count
for unit in $(cat "$out/units.txt"); do
  [ -s "$out/units/$unit.v" ] || { echo "synth-top: no netlist for $unit"; exit 1; }
  cat "$out/units/$unit.v"
done > "$out/netlist.v"
macro_libs=""
for lib in "$pdk"/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib; do
  macro_libs="$macro_libs read_liberty -lib $lib;"
done
stat_libs=""
for lib in "$pdk"/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib; do
  stat_libs="$stat_libs -liberty $lib"
done
yosys -q -l "$out/count.log" -p "read_liberty -lib $cell_lib; $macro_libs
  read_verilog $out/netlist.v; hierarchy -check -top sn_top;
  tee -o $out/check.txt check -assert -mapped;
  tee -o $out/stat.txt stat -top sn_top -liberty $cell_lib $stat_libs"

# Timing
SYNTH_UNIT=top openroad -no_init -no_splash -exit syn/sta.tcl > "$out/sta.log"
tail -1 "$out/sta.log"
