#!/usr/bin/env bash
# =============================================================================
# run.sh : run every proof task and report its result
# =============================================================================
# usage: dv/formal/run.sh [NAME]
set -uo pipefail
cd "$(dirname "$0")/../.."

out=build/formal
mkdir -p "$out"
command -v sby > /dev/null || { echo "formal: sby not found, nothing was proved"; exit 1; }

proofs=${1:-$(cd dv/formal && ls *.sby | sed 's/\.sby$//')}
[ -n "$proofs" ] || { echo "formal: no proof files in dv/formal"; exit 1; }

# Tasks that fail today, one line each: proof, task and reason
known=dv/formal/known_issues.txt
# Tasks that run for longer than the target allows, run only with FORMAL_LONG=1
long=dv/formal/long_tasks.txt

failed=0
printf '%-24s %-8s %-8s %s\n' "proof" "task" "result" "detail"
for proof in $proofs; do
  tasks=$(awk '/^\[tasks\]/{on=1; next} /^\[/{on=0} on && NF {print $1}' "dv/formal/$proof.sby")
  for task in $tasks; do
    log=$out/${proof}_$task.log
    if [ -z "${FORMAL_LONG:-}" ] && [ -f "$long" ] && awk -v p="$proof" -v t="$task" \
      '$1 == p && $2 == t {found = 1} END {exit !found}' "$long"; then
      printf '%-24s %-8s %-8s %s\n' "$proof" "$task" "SKIPPED" "long task, FORMAL_LONG=1 runs it"
      continue
    fi
    (cd dv/formal && timeout "${FORMAL_TIMEOUT:-1200}" sby -f -d "../../$out/${proof}_$task" \
      "$proof.sby" "$task") > "$log" 2>&1
    rc=$?
    if grep -q "DONE (PASS" "$log" && [ $rc -eq 0 ]; then
      result=PASS
      detail=$(awk '/mode/ {m=$NF} /depth/ {d=$NF}
        END {
          if (m == "bmc") print "bounded, depth " d
          else if (m == "cover") print "covered within depth " d
          else print "unbounded"
        }' <(sed -n "/^\[options\]/,/^\[/p" "dv/formal/$proof.sby" | grep -E "^($task: )?(mode|depth)"))
    elif [ $rc -eq 124 ]; then
      result=FAIL; detail="time-out, undecided"
    else
      result=FAIL; detail=$(grep -m1 -E "Assert failed|ERROR|DONE" "$log" | sed 's/^SBY [0-9:]* //')
    fi
    reason=$([ -f "$known" ] && awk -v p="$proof" -v t="$task" \
      '$1 == p && $2 == t {$1 = ""; $2 = ""; sub(/^ +/, ""); print; exit}' "$known")
    if [ "$result" != PASS ] && [ -n "$reason" ]; then
      result=KNOWN; detail="$detail; known issue: $reason"
    elif [ "$result" != PASS ]; then
      failed=$((failed + 1))
    fi
    printf '%-24s %-8s %-8s %s\n' "$proof" "$task" "$result" "$detail"
  done
done
echo "formal: $failed failed"
[ $failed -eq 0 ]
