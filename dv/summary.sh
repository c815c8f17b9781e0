#!/usr/bin/env bash
# =============================================================================
# summary.sh : table of test results from the status files
# =============================================================================
# usage: dv/summary.sh [--wall SECONDS] NAME...
set -u
root=build/tests
wall=
if [ "${1:-}" = "--wall" ]; then
  wall=$2
  shift 2
fi
passed=0
failed=0
known=0
build_total=0
sim_total=0
verilate_total=0
cxx_total=0
gen_total=0
build_cpu_total=0
sim_cpu_total=0

# Build seconds include waiting for a build that another test of the same
# sources holds. The Verilator and C++ seconds and the build's processor
# seconds are given by the test that built.
row='%-40s %-6s %6s %6s %8s %6s %5s %7s %7s  %s\n'
# shellcheck disable=SC2059
printf "$row" "test" "result" "build" "sim" "verilate" "c++" "gen" "cpu-bld" "cpu-sim" "detail"
# shellcheck disable=SC2059
printf "$row" "----" "------" "-----" "---" "--------" "---" "---" "-------" "-------" "------"
for name in "$@"; do
  line=$(cat "$root/$name/status" 2>/dev/null || echo "FAIL $name: no status written")
  result=${line%% *}
  detail=${line#*: }
  [ "$result" = "PASS" ] && detail=""
  # A known result names the check that it excuses, its measured value and the
  # stage that saw it, as dv/run_test.sh writes it
  if [ "$result" = KNOWN ] && ! [[ $detail =~ \;\ (simulation|generator\ check,\ not\ built\ or\ simulated)$ ]]; then
    result=FAIL
    detail="known result without its check: $detail"
  fi
  case $result in
    PASS)  passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *)     result=FAIL; failed=$((failed + 1)) ;;
  esac
  build=- sim=- verilate=- cxx=- gen=- build_cpu=- sim_cpu=-
  [ -f "$root/$name/seconds" ] &&
    read -r build sim verilate cxx gen build_cpu sim_cpu < "$root/$name/seconds"
  for value in build sim verilate cxx gen build_cpu sim_cpu; do
    [[ ${!value:-} =~ ^[0-9]+$ ]] || printf -v "$value" '%s' -
    total=${value}_total
    [ "${!value}" = - ] || printf -v "$total" '%s' $((${!total} + ${!value}))
  done
  # shellcheck disable=SC2059
  printf "$row" "$name" "$result" "$build" "$sim" "$verilate" "$cxx" "$gen" "$build_cpu" "$sim_cpu" \
    "$detail"
done

[ $# -gt 0 ] || { echo "test: no test manifests in dv/tests"; exit 1; }
# shellcheck disable=SC2059
printf "$row" "total" "" "$build_total" "$sim_total" "$verilate_total" "$cxx_total" "$gen_total" \
  "$build_cpu_total" "$sim_cpu_total" "${wall:+wall $wall s}"
echo "known issues: $known"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ]
