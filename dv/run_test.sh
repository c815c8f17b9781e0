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

TOP= BUILD=large FLISTS= SRCS= INCDIRS= CSRCS= GEN= ARGS= KNOWN_ISSUE= TIMEOUT=600 VFLAGS=
BUILD_TIMEOUT=1800
# Jobs of one build and the optimization of its C++
BUILD_JOBS=${BUILD_JOBS:-2}
CXX_OPT=${CXX_OPT:--O1}
# The compiler cache, where installed
command -v ccache > /dev/null && export OBJCACHE=ccache
# shellcheck disable=SC1090
. "$manifest"
[ -n "$FLISTS" ] || FLISTS=rtl/sn_$BUILD.f

# Line and branch coverage, written by the simulation to coverage.dat
[ -n "${COVERAGE:-}" ] && VFLAGS="$VFLAGS --coverage-line --coverage-user"

log=$out/run.log
status=$out/status
: > "$log"
rm -f "$out/coverage.dat" "$out/seconds"

fail() {
  echo "FAIL $name: $1" | tee -a "$log"
  if [ -n "$KNOWN_ISSUE" ]; then
    echo "KNOWN $name: $KNOWN_ISSUE" | tee "$status"
    exit 0
  fi
  echo "FAIL $name: $1" > "$status"
  exit 1
}

# Stimulus generated at test time into the test's own folder
if [ -n "$GEN" ]; then
  (export OUT=$out; eval "$GEN") >> "$log" 2>&1 || fail "generator failed"
fi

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
  printf '%s\n' "$TOP" "$FLISTS" "$SRCS" "$INCDIRS" "$CSRCS" "$VFLAGS" "$CXX_OPT"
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
    # A bench module below the top (tb_e2e under tb_top) keeps its scenario tasks
    # inlined into one process of about 100,000 lines, which the compiler takes
    # some 40 minutes to optimize and about a minute to compile plain. Its objects
    # are therefore built without optimization, at about 15% more simulation time,
    # and without the precompiled header, which holds only for the optimized flags.
    printf 'V%s_tb_%%.o: %s\n' "$TOP" 'CPPFLAGS += -O0' "$TOP" 'VK_PCH_I_FAST =' "$TOP" 'VK_PCH_I_SLOW =' \
      > "$obj/bench_objects.mk"
    timeout "$left" make -C "$obj" -f "V$TOP.mk" -f bench_objects.mk -j "$BUILD_JOBS" "V$TOP" \
      || { rc=$?; rm -rf "$obj"; exit $rc; }
    echo "$((middle - start)) $(($(date +%s) - middle))" > "$obj/phases"
    echo "build: verilator $((middle - start)) s, C++ $(($(date +%s) - middle)) s"
  fi
) 9> "$obj.lock" >> "$log" 2>&1
rc=$?
build_seconds=$(($(date +%s) - build_start))
phases="- -"
grep -q "^build: verilator" "$log" && [ -f "$obj/phases" ] && phases=$(cat "$obj/phases")
[ $rc -eq 124 ] && fail "build time-out after $BUILD_TIMEOUT s"
[ $rc -eq 0 ] || fail "build failed"
binary=$(cd "$obj" && pwd)/V$TOP

# Builds unused for two hours are removed
find "$cache" -mindepth 1 -maxdepth 1 -type d -mmin +120 -exec rm -rf {} + 2> /dev/null
find "$cache" -mindepth 1 -maxdepth 1 -name '*.lock' -mmin +120 -delete 2> /dev/null

# Flops that reset leaves alone start from random values
sim_start=$(date +%s)
# shellcheck disable=SC2086
(cd "$out" && timeout "$TIMEOUT" "$binary" +verilator+rand+reset+2 +verilator+seed+1 \
  +out=. $ARGS) >> "$log" 2>&1
rc=$?
echo "$build_seconds $(($(date +%s) - sim_start)) $phases" > "$out/seconds"
[ $rc -eq 124 ] && fail "wall-clock time-out"
[ $rc -eq 0 ] || fail "simulation exit code $rc"
grep -q "%Error\|%Fatal\|Assertion failed" "$log" && fail "error in log"
grep -q "^TEST PASSED" "$log" || fail "no TEST PASSED line"
echo "PASS $name" | tee "$status"
