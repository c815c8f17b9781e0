#!/usr/bin/env bash
# =============================================================================
# summary.sh : table of test results from the status files
# =============================================================================
# usage: dv/summary.sh NAME...
set -u
root=build/tests
passed=0
failed=0
known=0

# Build seconds include waiting for a build that another test of the same sources holds
printf '%-40s %-6s %6s %6s  %s\n' "test" "result" "build" "sim" "detail"
printf '%-40s %-6s %6s %6s  %s\n' "----" "------" "-----" "---" "------"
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
  read -r build sim < "$root/$name/seconds" 2>/dev/null || { build=-; sim=-; }
  printf '%-40s %-6s %6s %6s  %s\n' "$name" "$result" "$build" "$sim" "$detail"
done

[ $# -gt 0 ] || { echo "test: no test manifests in dv/tests"; exit 1; }
echo "known issues: $known"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ]
