#!/usr/bin/env bash
# =============================================================================
# equiv.sh : sequential equivalence of one mutant with the source
# =============================================================================
# usage: dv/mutants/equiv.sh ID
set -uo pipefail
cd "$(dirname "$0")/../.."
[ $# -eq 1 ] || { echo "usage: dv/mutants/equiv.sh ID" >&2; exit 2; }
id=$1
table=dv/mutants/table.csv
work=build/mutants/equiv/$id
command -v yosys > /dev/null || { echo "$id: yosys not found, nothing was proved"; exit 1; }

file=$(awk -F, -v id="$id" '$1 == id {print $3}' "$table")
[ -n "$file" ] || { echo "$id: no row in $table"; exit 1; }
module=$(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$file" | head -n 1)
[ -n "$module" ] || { echo "$id: no module in $file"; exit 1; }

# Source and mutant, each read in its own copy of the RTL
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
tar -cf - rtl | tar -C "$work/gold" -xf -
tar -cf - rtl | tar -C "$work/gate" -xf -
mkdir -p "$work/gate/dv/mutants"
python3 dv/mutants/mutate.py apply "$table" "$id" "$work/gate" > "$work/apply.log" || {
  echo "$id: line gone, nothing was proved"
  exit 1
}
operator=$(awk -F, -v id="$id" '$1 == id {print $5}' "$table")

# SRAM macros stay black boxes, identical on both sides
macros=$(ls "$PDK_ROOT"/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib 2> /dev/null)
[ -n "$macros" ] || { echo "$id: no SRAM Liberty files in \$PDK_ROOT, nothing was proved"; exit 1; }
libs=$(for lib in $macros; do printf 'read_liberty -lib %s; ' "$lib"; done)
for side in gold gate; do
  (cd "$work/$side" && yosys -q -l ../$side.log -p "$libs read_slang -D SYNTHESIS -D SN_IHP_SRAM \
    -f rtl/sn_large.f --top $module; hierarchy -top $module; proc; flatten; memory; opt_clean; \
    rename $module $side; write_rtlil ../$side.il") || { echo "$id: $side did not elaborate"; exit 1; }
done

# A fault in logic that elaboration removes, such as a flop read only by an assertion
if cmp -s <(sed 's/\bgold\b/side/g' "$work/gold.il") <(sed 's/\bgate\b/side/g' "$work/gate.il"); then
  echo "$id: equivalent to $module (identical after elaboration)"
  exit 0
fi

invariants=dv/mutants/invariants/$id.sv
if [ "$operator" = drop-reset ] && [ -f "$invariants" ]; then
  # Induction from undefined flops cannot relate the dropped register on both
  # sides, so the row's invariants and the equality of every other register
  # are proved together with the miter by k-induction
  command -v sby > /dev/null || { echo "$id: sby not found, nothing was proved"; exit 1; }
  register=$(awk -F, -v id="$id" '$1 == id {print $6}' "$table" | sed 's/^[[:space:]]*\([A-Za-z0-9_]*\).*/\1/')
  method="a miter from reset, k-induction with the invariants in $invariants"
  (cd "$work" && yosys -q -l expose.log -p "read_rtlil gold.il; read_rtlil gate.il; \
    miter -equiv -flatten -make_outputs gold gate miter; hierarchy -top miter; \
    expose miter/w:gold.*_q miter/w:gate.*_q; opt_clean; write_rtlil miter.il") > /dev/null 2>&1 || {
    echo "$id: miter did not build, nothing was proved"
    exit 1
  }
  python3 dv/mutants/miter.py "$work/miter.il" "$register" "$invariants" > "$work/miter_top.sv" || {
    echo "$id: no wrapper for register $register, nothing was proved"
    exit 1
  }
  printf '%s\n' "[options]" "mode prove" "depth ${EQUIV_STEPS:-12}" "" "[engines]" "smtbmc yices" "" \
    "[script]" "read_rtlil miter.il" "read_verilog -formal miter_top.sv" "prep -top miter_top" "" \
    "[files]" "miter.il" "miter_top.sv" > "$work/proof.sby"
  (cd "$work" && timeout "${EQUIV_TIMEOUT:-600}" sby -f proof.sby > proof.log 2>&1)
  rc=$?
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$work/proof.log"; then
    echo "$id: equivalent to $module ($method)"
    exit 0
  fi
  [ $rc -eq 124 ] && { echo "$id: time-out, undecided"; exit 1; }
  grep -q "returned FAIL for basecase" "$work/proof.log" && {
    echo "$id: not equivalent, the outputs or invariants of $module differ from reset"
    exit 1
  }
  echo "$id: not proved in ${EQUIV_STEPS:-12} steps"
  exit 1
fi

if [ "$operator" = drop-reset ]; then
  # A dropped reset changes the state after reset, so both sides start from one
  # reset with every other flop undefined, and a miter is proved by induction
  method="a miter from reset, temporal induction"
  script="read_rtlil gold.il; read_rtlil gate.il; async2sync; \
    miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter; hierarchy -top miter; \
    opt -fast; sat -verify -tempinduct -prove-asserts -set-at 1 in_rst_ni 0 -set-init-undef \
    -maxsteps ${EQUIV_STEPS:-12} miter"
  proved="Induction step proven: SUCCESS"
else
  # Any other fault leaves the reset state alone, so signals are matched by name
  method="signals matched by name, induction over the matched pairs"
  script="$libs read_rtlil gold.il; read_rtlil gate.il; equiv_make gold gate equiv; \
    hierarchy -top equiv; async2sync; equiv_simple -seq 2; equiv_induct -seq 2; equiv_status -assert"
  proved="Equivalence successfully proven"
fi
(cd "$work" && timeout "${EQUIV_TIMEOUT:-600}" yosys -l proof.log -p "$script") > /dev/null 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "$proved" "$work/proof.log"; then
  echo "$id: equivalent to $module ($method)"
  exit 0
fi
[ $rc -eq 124 ] && { echo "$id: time-out, undecided"; exit 1; }
grep -q "model found for base case: FAIL" "$work/proof.log" && {
  echo "$id: not equivalent, the outputs of $module differ from reset"
  exit 1
}
grep -q "unproven \$equiv cells" "$work/proof.log" && {
  echo "$id: not proved, signal pairs remain unproven"
  exit 1
}
echo "$id: not proved in ${EQUIV_STEPS:-12} steps"
exit 1
