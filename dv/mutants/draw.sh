#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw one unit's share of mutant lines
# =============================================================================
# usage: dv/mutants/draw.sh UNIT SEED_NAME TEST
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1
seed=$2
test=$3
table=dv/mutants/table.csv

# Shares of the 30 rows, as total and control lines
declare -A total=([sn_fe]=2 [sn_im]=2 [sn_ring]=2 [sn_meas]=2 [sn_cs]=3 [sn_lane]=5
  [sn_sched]=3 [sn_ctx]=3 [sn_trk]=3 [sn_dma]=3 [sn_reg]=2 [sn_acq]=3)
declare -A control=([sn_fe]=1 [sn_im]=1 [sn_ring]=1 [sn_meas]=1 [sn_cs]=1 [sn_lane]=2
  [sn_sched]=2 [sn_ctx]=2 [sn_trk]=1 [sn_dma]=2 [sn_reg]=1 [sn_acq]=2)

[ -n "${total[$unit]:-}" ] || { echo "draw: unknown unit $unit"; exit 1; }
dir=rtl/${unit#sn_}
list=$dir/${unit#sn_}.f
[ -f "$list" ] || { echo "draw: no $list"; exit 1; }
[ -f "dv/tests/$test.test" ] || { echo "draw: no test $test"; exit 1; }
if cut -d, -f2 "$table" | grep -qx "$unit"; then
  echo "draw: $unit already has rows in $table"
  exit 1
fi

# Deterministic byte stream from a readable seed name
stream() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass "pass:$1" < /dev/zero 2> /dev/null
}

mkdir -p build
files=$(grep -v '^\s*[-+#/]' "$list" | grep "^$dir/.*\.sv$" | grep -v '_pkg\.sv$')
python3 dv/mutants/mutate.py candidates $files > "build/mutants-$unit.lines"

draw() {
  grep ":$1\$" "build/mutants-$unit.lines" | cut -d: -f1,2 \
    | shuf -n "$2" --random-source=<(stream "$seed/$1")
}

{
  draw control "${control[$unit]}"
  draw data $((total[$unit] - control[$unit]))
} | while IFS=: read -r file line; do
  operator=$(python3 dv/mutants/mutate.py ops "$file" "$line" \
    | shuf -n 1 --random-source=<(stream "$seed/$file/$line"))
  python3 dv/mutants/mutate.py row "$unit" "$file" "$line" "$operator" "$test" >> "$table"
done
rm -f "build/mutants-$unit.lines"
tail -n "${total[$unit]}" "$table"
