#!/usr/bin/env bash
# =============================================================================
# run_test.sh : build and run one test manifest under Verilator
# =============================================================================
# usage: dv/run_test.sh dv/tests/NAME.test [BUILD_ROOT]
set -u
[ $# -ge 1 ] && [ -f "$1" ] || { echo "usage: dv/run_test.sh dv/tests/NAME.test [BUILD_ROOT]" >&2; exit 2; }
manifest=$(cd "$(dirname "$1")" && pwd)/$(basename "$1")
name=$(basename "$manifest" .test)

# Paths in manifests and file lists are relative to the repository root
cd "$(dirname "$0")/.." || exit 2
root=${2:-build/tests}
out=$root/$name
mkdir -p "$out"

TOP= BUILD=large FLISTS= SRCS= INCDIRS= CSRCS= GEN= ARGS= TIMEOUT=600 VFLAGS=
KNOWN_ISSUE= KNOWN_CHECK= KNOWN_VALUE=
BUILD_TIMEOUT=1800
# Generated files of a bench process at least this large are compiled plain.
# The root file also samples the assertions' values at every time step, so a
# smaller one stays optimized (plain, the 7.7 MB root of tb_top cost 38% more
# simulation time).
PLAIN_BYTES=10000000
# Jobs of one build and the optimization of its C++
BUILD_JOBS=${BUILD_JOBS:-2}
CXX_OPT=${CXX_OPT:--O1}
# The compiler cache, where installed
command -v ccache > /dev/null && export OBJCACHE=ccache
# shellcheck disable=SC1090
. "$manifest"
[ -n "$FLISTS" ] || FLISTS=rtl/sn_$BUILD.f

# Line and branch coverage, written by the simulation to coverage.dat
[ -n "${COVERAGE:-}" ] && VFLAGS="$VFLAGS --coverage-line --coverage-user dv/coverage/bench.vlt"

log=$out/run.log
[ -n "${BUILD_ONLY:-}" ] && log=$out/build.log
status=$out/status
: > "$log"
rm -f "$out/coverage.dat" "$out/seconds" "$out/gen.log"
[ -n "${BUILD_ONLY:-}" ] && rm -f "$out/build_seconds"

# A marked test that failed otherwise says why the mark did not apply
known_miss=
fail() {
  echo "FAIL $name: $1${known_miss:+ ($known_miss)}" | tee -a "$log" | tee "$status"
  exit 1
}

# -----------------------------------------------------------------------------
# Known-issue mark
# -----------------------------------------------------------------------------
# A mark excuses one check only. KNOWN_CHECK is the extended regular expression
# of the line that the check prints when it fails, and KNOWN_VALUE ('name lo hi')
# bounds the number printed after name in that line.
[ -z "$KNOWN_ISSUE" ] && [ -z "$KNOWN_CHECK$KNOWN_VALUE" ] || {
  [ -n "$KNOWN_ISSUE" ] && [ -n "$KNOWN_CHECK" ] ||
    fail "a known-issue mark needs both KNOWN_ISSUE and KNOWN_CHECK"
  grep -qE -- "$KNOWN_CHECK" /dev/null; [ $? -eq 1 ] || fail "KNOWN_CHECK is not a valid pattern"
  [ -z "$KNOWN_VALUE" ] || [[ $KNOWN_VALUE =~ ^[^\ ].*\ -?[0-9.]+\ -?[0-9.]+$ ]] ||
    fail "KNOWN_VALUE '$KNOWN_VALUE' is not 'name lo hi'"
}

# Measured value in the matched lines: every one that names it within range,
# and at least one naming it. Prints the values found.
known_value() {
  awk -v spec="$KNOWN_VALUE" '
    BEGIN {
      n = split(spec, field, " ")
      lo = field[n - 1] + 0
      hi = field[n] + 0
      label = field[1]
      for (i = 2; i <= n - 2; i++) label = label " " field[i]
    }
    {
      at = index($0, label " ")
      if (!at) next
      rest = substr($0, at + length(label) + 1)
      if (!match(rest, /^-?[0-9]+(\.[0-9]+)?/)) { bad = 1; next }
      value = substr(rest, 1, RLENGTH)
      seen = seen (seen == "" ? "" : ", ") value
      if (value + 0 < lo || value + 0 > hi) bad = 1
    }
    END {
      printf "%s %s, known range %s to %s", label, (seen == "" ? "not printed" : seen), field[n - 1], field[n]
      exit (seen != "" && !bad) ? 0 : 1
    }'
}

# Writes KNOWN when the failure seen by one stage is exactly the marked check
known() {
  local stage=$1 lines=$2 value=
  local text
  text=$(head -n1 <<< "$lines" | sed -e 's/^.*Assertion failed in [^:]*: //' -e 's/^[[:space:]]*//')
  if [ -n "$KNOWN_VALUE" ]; then
    value=$(known_value <<< "$lines") || { known_miss="marked check with $value"; return 1; }
    value="; $value"
  fi
  echo "KNOWN $name: $text$value; $stage" | tee -a "$log" | tee "$status"
  exit 0
}

# The generator stopped at the marked check: its exit code is 1 and its last
# line is the check's. The build and simulation are then not run.
known_generator() {
  local last
  [ -n "$KNOWN_CHECK" ] || return 0
  known_miss="not the marked check"
  [ "$1" -eq 1 ] || return 0
  grep -q "Traceback" "$out/gen.log" && return 0
  last=$(grep -v '^[[:space:]]*$' "$out/gen.log" | tail -n1)
  grep -qE -- "$KNOWN_CHECK" <<< "$last" || return 0
  known "generator check, not built or simulated" "$(grep -E -- "$KNOWN_CHECK" "$out/gen.log")"
}

# The simulation ended normally and every error line of the log is the marked
# check, apart from one closing TEST FAILED line that counts exactly those.
# Only an error line counts as the marked check.
errors='%Error|%Fatal|Assertion failed|MISMATCH|TEST FAILED'
known_log() {
  local lines summary
  [ -n "$KNOWN_CHECK" ] || return 0
  known_miss="not the marked check"
  grep -q "^TEST PASSED" "$log" && return 0
  lines=$(grep -E -- "$KNOWN_CHECK" "$log" | grep -E "$errors" | grep -v "TEST FAILED")
  [ -n "$lines" ] || return 0
  summary=$(grep -E "$errors" "$log" | grep -vE -- "$KNOWN_CHECK")
  [ "$(wc -l <<< "$summary")" -eq 1 ] || return 0
  [[ $summary =~ TEST\ FAILED\ ([0-9]+)\ errors ]] || return 0
  [ "${BASH_REMATCH[1]}" -eq "$(wc -l <<< "$lines")" ] || return 0
  known "simulation" "$lines"
}

# Processor seconds of this script's finished children
cpu() {
  local stat
  read -r -a stat < "/proc/$$/stat"
  echo $(((stat[13] + stat[14] + stat[15] + stat[16]) / $(getconf CLK_TCK)))
}

# Stimulus generated at test time into the test's own folder
gen_start=$(date +%s)
if [ -n "$GEN" ] && [ -z "${BUILD_ONLY:-}" ]; then
  (export OUT=$out; eval "$GEN") > "$out/gen.log" 2>&1
  rc=$?
  cat "$out/gen.log" >> "$log"
  if [ $rc -ne 0 ]; then
    known_generator $rc
    fail "generator failed"
  fi
fi
gen_seconds=$(($(date +%s) - gen_start))

command -v verilator > /dev/null || fail "verilator not found"

fargs=()
for f in $FLISTS; do fargs+=(-f "$f"); done
iargs=()
for d in $INCDIRS; do iargs+=("+incdir+$d"); done

# Source files named by a file list, with the headers of its include folders
expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%"${line##*[![:space:]]}"}
    case $line in
      "" | "#"*) ;;
      -f\ *)     expand "${line#-f }" ;;
      +incdir+*) find "${line#+incdir+}" -maxdepth 1 -type f ;;
      [-+]*)     ;;
      *)         echo "$line" ;;
    esac
  done < "$1"
}

# Tests with identical sources and options share one build
key=$({
  printf '%s\n' "$TOP" "$FLISTS" "$SRCS" "$INCDIRS" "$CSRCS" "$VFLAGS" "$CXX_OPT" "$PLAIN_BYTES"
  [ -n "${COVERAGE:-}" ] && cat dv/coverage/bench.vlt
  for f in $FLISTS; do expand "$f"; done | sort -u | xargs cat
  # shellcheck disable=SC2086
  for d in $INCDIRS; do find "$d" -maxdepth 1 -type f | sort | xargs cat; done
  # shellcheck disable=SC2086
  cat $SRCS $CSRCS
  # Headers that the sources include, found from the root or an include folder
  # shellcheck disable=SC2086
  for h in $(sed -n 's/^[[:space:]]*`include "\([^"]*\)".*/\1/p' $SRCS | sort -u); do
    for d in . $INCDIRS; do [ -f "$d/$h" ] && cat "$d/$h"; done
  done
} 2> /dev/null | sha1sum | cut -c1-16)
cache=$root/.cache
obj=$cache/$key
mkdir -p "$cache"

# The Verilator and C++ phases are timed apart, within one build time limit
build_start=$(date +%s)
build_cpu=$(cpu)
(
  flock 9
  if [ -x "$obj/V$TOP" ]; then
    touch "$obj"
    echo "build reused from $obj"
  else
    rm -rf "$obj"
    start=$(date +%s)
    # shellcheck disable=SC2086
    timeout "$BUILD_TIMEOUT" verilator --main --exe --cc --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --timescale 1ns/1ps -O2 -j "$BUILD_JOBS" \
      -CFLAGS "$CXX_OPT" --Mdir "$obj" --top-module "$TOP" -o "V$TOP" \
      "${fargs[@]}" "${iargs[@]}" $SRCS $CSRCS $VFLAGS || { rc=$?; rm -rf "$obj"; exit $rc; }
    middle=$(date +%s)
    left=$((BUILD_TIMEOUT - (middle - start)))
    [ $left -gt 0 ] || { rm -rf "$obj"; exit 124; }
    # A bench keeps its scenario tasks inlined into one process of 100,000 to
    # 240,000 lines, which took the compiler over 14 minutes (channel bench) and
    # about 40 minutes (end-to-end bench) to optimize, and a minute or two plain.
    # The objects of a bench module below the top (tb_e2e under tb_top), and any
    # generated file of a bench process past PLAIN_BYTES, are therefore built
    # without optimization and without the precompiled header, which holds only
    # for the optimized flags.
    printf 'V%s_tb_%%.o: %s\n' "$TOP" 'CPPFLAGS += -O0' "$TOP" 'VK_PCH_I_FAST =' "$TOP" 'VK_PCH_I_SLOW =' \
      > "$obj/bench_objects.mk"
    # With coverage, the static set-up code of the channel bench took the compiler
    # over 35 minutes optimized at a load of 30, so it is compiled plain.
    if [ -n "${COVERAGE:-}" ]; then
      printf '%s: %s\n' "V${TOP}%Slow.o" 'CPPFLAGS += -O0' "V${TOP}%Slow.o" 'VK_PCH_I_SLOW =' \
        "V${TOP}_vm_classes_Slow_%.o" 'CPPFLAGS += -O0' "V${TOP}_vm_classes_Slow_%.o" 'VK_PCH_I_SLOW =' \
        >> "$obj/bench_objects.mk"
    fi
    find "$obj" -name "V${TOP}___024root__*.cpp" -size +"$((PLAIN_BYTES / 1024))"k \
      -exec grep -l "eval_initial__TOP__Vtiming" {} + | while read -r file; do
      file=$(basename "$file" .cpp)
      printf '%s.o: %s\n' "$file" 'CPPFLAGS += -O0' "$file" 'VK_PCH_I_FAST =' "$file" 'VK_PCH_I_SLOW ='
    done >> "$obj/bench_objects.mk"
    timeout "$left" make -C "$obj" -f "V$TOP.mk" -f bench_objects.mk -j "$BUILD_JOBS" "V$TOP" \
      || { rc=$?; rm -rf "$obj"; exit $rc; }
    echo "$((middle - start)) $(($(date +%s) - middle))" > "$obj/phases"
    echo "build: verilator $((middle - start)) s, C++ $(($(date +%s) - middle)) s"
  fi
) 9> "$obj.lock" >> "$log" 2>&1
rc=$?
build_seconds=$(($(date +%s) - build_start))
build_cpu=$(($(cpu) - build_cpu))
phases="- -"
grep -q "^build: verilator" "$log" && [ -f "$obj/phases" ] && phases=$(cat "$obj/phases")
[ $rc -eq 124 ] && fail "build time-out after $BUILD_TIMEOUT s"
[ $rc -eq 0 ] || fail "build failed"
binary=$(cd "$obj" && pwd)/V$TOP

# A build made ahead of the test by BUILD_ONLY=1 is reported by the test
if [ -n "${BUILD_ONLY:-}" ]; then
  echo "$build_seconds $phases $build_cpu" > "$out/build_seconds"
  exit 0
fi
if [ -f "$out/build_seconds" ] && grep -q "^build reused" "$log"; then
  read -r ahead verilate cxx ahead_cpu < "$out/build_seconds"
  build_seconds=$((build_seconds + ahead))
  build_cpu=$((build_cpu + ahead_cpu))
  phases="$verilate $cxx"
fi
rm -f "$out/build_seconds"

# Builds unused for two hours are removed
find "$cache" -mindepth 1 -maxdepth 1 -type d -mmin +120 -exec rm -rf {} + 2> /dev/null
find "$cache" -mindepth 1 -maxdepth 1 -name '*.lock' -mmin +120 -delete 2> /dev/null

# Flops that reset leaves alone start from random values
sim_start=$(date +%s)
sim_cpu=$(cpu)
# A marked test runs every check to the end instead of stopping at the first
# failed one, so that its log shows any failure besides the marked one.
limit=
[ -n "$KNOWN_CHECK" ] && limit=+verilator+error+limit+1000000
# shellcheck disable=SC2086
(cd "$out" && timeout "$TIMEOUT" "$binary" +verilator+rand+reset+2 +verilator+seed+1 $limit \
  +out=. $ARGS) >> "$log" 2>&1
rc=$?
echo "$build_seconds $(($(date +%s) - sim_start)) $phases $gen_seconds $build_cpu $(($(cpu) - sim_cpu))" \
  > "$out/seconds"
[ $rc -eq 124 ] && fail "wall-clock time-out"
[ $rc -eq 0 ] || fail "simulation exit code $rc"
if grep -q "%Error\|%Fatal\|Assertion failed" "$log" || ! grep -q "^TEST PASSED" "$log"; then
  known_log
  grep -q "%Error\|%Fatal\|Assertion failed" "$log" && fail "error in log"
  fail "no TEST PASSED line"
fi
echo "PASS $name" | tee "$status"
