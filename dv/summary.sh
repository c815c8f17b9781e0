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

# Build seconds include waiting for a build that another test of the same
# sources holds. The Verilator and C++ seconds are given by the test that built.
printf '%-40s %-6s %6s %6s %8s %6s  %s\n' "test" "result" "build" "sim" "verilate" "c++" "detail"
printf '%-40s %-6s %6s %6s %8s %6s  %s\n' "----" "------" "-----" "---" "--------" "---" "------"
for name in "$@"; do
  line=$(cat "$root/$name/status" 2>/dev/null || echo "FAIL $name: no status written")
  result=${line%% *}
  detail=${line#*: }
  [ "$result" = "PASS" ] && detail=""
  case $result in
    PASS)  passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *)     result=FAIL; failed=$((failed + 1)) ;;
  esac
  build=- sim=- verilate=- cxx=-
  [ -f "$root/$name/seconds" ] && read -r build sim verilate cxx < "$root/$name/seconds"
  for value in build sim verilate cxx; do
    [[ ${!value:-} =~ ^[0-9]+$ ]] || printf -v "$value" '%s' -
  done
  [ "$build" = - ] || build_total=$((build_total + build))
  [ "$sim" = - ] || sim_total=$((sim_total + sim))
  [ "$verilate" = - ] || verilate_total=$((verilate_total + verilate))
  [ "$cxx" = - ] || cxx_total=$((cxx_total + cxx))
  printf '%-40s %-6s %6s %6s %8s %6s  %s\n' "$name" "$result" "$build" "$sim" "$verilate" "$cxx" "$detail"
done

[ $# -gt 0 ] || { echo "test: no test manifests in dv/tests"; exit 1; }
printf '%-40s %-6s %6s %6s %8s %6s  %s\n' "total" "" "$build_total" "$sim_total" "$verilate_total" \
  "$cxx_total" "${wall:+wall $wall s}"
echo "known issues: $known"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ]
