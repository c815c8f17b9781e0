#!/usr/bin/env bash
# =============================================================================
# summary.sh : per-unit synthesis and setup table
# =============================================================================
set -uo pipefail

dir=$1
shift
table=$dir/summary.txt
format='%-6s %7s %9s %6s %9s %8s %8s %6s %8s %6s %7s  %s -> %s\n'

# Table
{
  printf "$format" unit cells area_mm2 macros macro_mm2 fail_end wns_ns depth reg_wns depth \
    repair start end
  for unit in "$@"; do
    row=$dir/$unit/row.txt
    if [ -s "$row" ]; then
      awk -F '\t' -v format="$format" -v dir="$dir" '
        NF != 13 || $6 !~ /^[0-9]+$/ || $7 !~ /^-?[0-9.]+$/ {
          printf "%-6s not synthesized or not timed, unparsed row in %s/%s\n", $1, dir, $1
          next
        }
        {
          printf format, $1, $2, sprintf("%.3f", $3 / 1e6), $4, sprintf("%.3f", $5 / 1e6), $6,
            $7, $8, $11, $12, $13, $9, $10
        }' "$row"
    else
      printf '%-6s not synthesized or not timed, see %s\n' "$unit" "$dir/$unit"
    fi
  done
} | tee "$table"

# Verdict
missing=$(grep -c 'not synthesized' "$table")
failing=$(awk 'NR > 1 && $6 ~ /^[0-9]+$/ && $6 > 0' "$table" | wc -l)
echo "synth: $missing units not run, $failing units with negative setup slack at the slow corner"
[ "$missing" -eq 0 ] && [ "$failing" -eq 0 ]
