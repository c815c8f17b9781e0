#!/usr/bin/env bash
# =============================================================================
# run.sh : gate-level checks of one synthesized unit
# =============================================================================
# usage: dv/gate/run.sh UNIT SYNTH_DIR
set -u
[ $# -eq 2 ] || { echo "usage: dv/gate/run.sh UNIT SYNTH_DIR" >&2; exit 2; }
unit=$1
cd "$(dirname "$0")/../.." || exit 2
synth=$(cd "$2" 2> /dev/null && pwd) || { echo "gate $unit: no synthesis folder $2" >&2; exit 1; }
out=build/gate/$unit
mkdir -p "$out"
out=$(cd "$out" && pwd)

library=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
netlist=$synth/results/ihp-sg13g2/$unit/base/1_2_yosys.v
[ -f "$netlist" ] || { echo "FAIL gate $unit: no netlist $netlist, run make synth-$unit first"; exit 1; }

# Control outputs and gate-level tests of the unit
line=$(grep "^$unit " dv/gate/units.txt) || { echo "FAIL gate $unit: not in dv/gate/units.txt"; exit 1; }
read -r _ top controls <<< "${line%%|*}"
tests=${line#*|}

# Macro models named by the netlist
macros=$(grep -o '^ *RM_IHPSG13_[A-Za-z0-9_]*' "$netlist" | sort -u | tr -d ' ')
models=()
for macro in $macros; do models+=("$library/sg13g2_sram/verilog/$macro.v"); done
[ ${#models[@]} -eq 0 ] || models+=("$library/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v")

failed=0

# Reset from X in Icarus, with the library's own cell models
command -v iverilog > /dev/null || { echo "FAIL gate $unit: iverilog not found"; exit 1; }
# shellcheck disable=SC2086
python3 dv/gate/xbench.py --netlist "$netlist" --top "$top" --out "$out/tb_gate_x.v" $controls || exit 1
iverilog -g2012 -DFUNCTIONAL -o "$out/gate_x.vvp" "$out/tb_gate_x.v" "$netlist" \
  "$library/sg13g2_stdcell/verilog/sg13g2_stdcell.v" "$library/sg13g2_stdcell/verilog/sg13g2_udp.v" \
  "${models[@]}" > "$out/gate_x_build.log" 2>&1 || { echo "FAIL gate $unit: Icarus build, see $out/gate_x_build.log"; exit 1; }
vvp -n "$out/gate_x.vvp" > "$out/gate_x.log" 2>&1
if grep -q "^TEST PASSED" "$out/gate_x.log"; then
  echo "PASS gate_x_$unit"
else
  echo "FAIL gate_x_$unit: see $out/gate_x.log"
  failed=1
fi

# Unit tests on the netlist in Verilator, with cell models from the Liberty file
python3 dv/gate/cells.py --liberty "$library/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib" \
  --netlist "$netlist" --out "$out/cells.v" > /dev/null || exit 1
export GATE_NETLIST=$netlist GATE_CELLS=$out/cells.v GATE_MACROS="${models[*]}"
for test in $tests; do
  dv/run_test.sh "dv/gate/$test.test" build/gate/tests > /dev/null
  cat "build/gate/tests/$test/status" 2> /dev/null || { echo "FAIL $test: no status"; failed=1; continue; }
  grep -q "^PASS" "build/gate/tests/$test/status" || failed=1
done
exit $failed
