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

jobs=${FORMAL_JOBS:-$(nproc)}
[[ $jobs =~ ^[1-9][0-9]*$ ]] || { echo "formal: FORMAL_JOBS must be a positive count, not '$jobs'"; exit 1; }

# Failures known today, one line each: proof, task, failure and reason
known=dv/formal/known_issues.txt
# Tasks that run for longer than the target allows, run only with FORMAL_LONG=1
long=dv/formal/long_tasks.txt

# -----------------------------------------------------------------------------
# One task
# -----------------------------------------------------------------------------
# Writes the task's result and detail, tab separated, to its .result file
run_task() {
  local proof=$1 task=$2
  local log=$out/${proof}_$task.log
  local result detail reason rc child

  # timeout puts sby in a process group of its own, out of reach of an
  # interrupt at the terminal, so a stop of this script passes on by pid
  (cd dv/formal && exec timeout "${FORMAL_TIMEOUT:-1200}" sby -f -d "../../$out/${proof}_$task" \
    "$proof.sby" "$task") > "$log" 2>&1 &
  child=$!
  trap 'kill -TERM $child 2> /dev/null; exit 143' TERM
  wait $child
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
  [ "$result" = PASS ] || known_task "$proof" "$task" "$log" $rc
  printf '%s\t%s\n' "$result" "$detail" > "$out/${proof}_$task.result"
}

# A failed task is KNOWN when every one of its failures has a line of its own in
# the known list: a failed assertion or unreached cover by name or by file:line,
# or undecided for a time-out or an UNKNOWN result. An error, or a failure whose
# property the log does not name, leaves it FAIL.
known_task() {
  local proof=$1 task=$2 log=$3 rc=$4
  local failures entries failure name where line reasons=
  [ -f "$known" ] || return 0
  entries=$(awk -v p="$proof" -v t="$task" '$1 == p && $2 == t && NF >= 4 {print $3}' "$known")
  [ -n "$entries" ] || return 0
  grep -qE "DONE \((ERROR|FAIL|UNKNOWN|TIMEOUT)|time-out" "$log" || [ "$rc" -eq 124 ] || return 0
  if grep -qE "DONE \(ERROR|ERROR:|further (assertion|propert)" "$log"; then
    detail="$detail; not a known failure, the log holds an error or more failures than it names"
    return 0
  fi

  # Failed assertions and unreached covers as name and file:line
  failures=$(awk '
    /Assert failed in [^:]+: / || /Unreached cover statement at [^:]+: / {
      sub(/.*(Assert failed in|Unreached cover statement at) [^:]+: /, "")
      where = $1
      name = ($2 ~ /^\(.*\)$/) ? substr($2, 2, length($2) - 2) : where
      print name, where
    }' "$log" | sort -u)
  if [ "$rc" -eq 124 ] || grep -qE "DONE \((UNKNOWN|TIMEOUT)" "$log"; then
    failures=$(printf '%s\n%s\n' "$failures" "undecided")
  fi
  failures=$(grep -v '^$' <<< "$failures")
  if [ -z "$failures" ]; then
    detail="$detail; not a known failure, the log names no failed property"
    return 0
  fi
  while read -r name where; do
    line=$where
    [[ $where =~ ^([^:]+:[0-9]+) ]] && line=${BASH_REMATCH[1]}
    failure=$(grep -Fx -m1 -e "$name" -e "$line" -e "$where" <<< "$entries") || {
      detail="$detail; not a known failure: $name${where:+ at $where}"
      return 0
    }
    reasons="$reasons; known issue $failure: $(awk -v p="$proof" -v t="$task" -v f="$failure" \
      '$1 == p && $2 == t && $3 == f {$1 = $2 = $3 = ""; sub(/^ +/, ""); print; exit}' "$known")"
  done <<< "$failures"
  result=KNOWN
  detail="$detail$reasons"
}

# -----------------------------------------------------------------------------
# Start the tasks
# -----------------------------------------------------------------------------
trap 'kill -TERM $(jobs -pr) 2> /dev/null; wait; echo "formal: stopped"; exit 130' INT TERM

order=()
for proof in $proofs; do
  [ -f "dv/formal/$proof.sby" ] || { echo "formal: no proof file dv/formal/$proof.sby"; exit 1; }
  tasks=$(awk '/^\[tasks\]/{on=1; next} /^\[/{on=0} on && NF {print $1}' "dv/formal/$proof.sby")
  for task in $tasks; do
    order+=("$proof $task")
    rm -f "$out/${proof}_$task.result"
    if [ -z "${FORMAL_LONG:-}" ] && [ -f "$long" ] && awk -v p="$proof" -v t="$task" \
      '$1 == p && $2 == t {found = 1} END {exit !found}' "$long"; then
      printf 'SKIPPED\t%s\n' "long task, FORMAL_LONG=1 runs it" > "$out/${proof}_$task.result"
      continue
    fi
    while [ "$(jobs -pr | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_task "$proof" "$task" &
  done
done
wait

# -----------------------------------------------------------------------------
# Table in the order of the proof files
# -----------------------------------------------------------------------------
failed=0
printf '%-24s %-14s %-8s %s\n' "proof" "task" "result" "detail"
for entry in "${order[@]}"; do
  read -r proof task <<< "$entry"
  if [ -f "$out/${proof}_$task.result" ]; then
    IFS=$'\t' read -r result detail < "$out/${proof}_$task.result"
  else
    result=FAIL; detail="no result, the task's runner stopped"
  fi
  case $result in
    PASS | KNOWN | SKIPPED) ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%-24s %-14s %-8s %s\n' "$proof" "$task" "$result" "$detail"
done
echo "formal: $failed failed"
[ $failed -eq 0 ]
