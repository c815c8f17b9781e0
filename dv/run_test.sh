#!/usr/bin/env bash
# =============================================================================
# run_test.sh : build and run one test manifest under Verilator
# =============================================================================
# usage: dv/run_test.sh dv/tests/NAME.test [BUILD_ROOT]
set -u
manifest=$1
name=$(basename "$manifest" .test)
root=${2:-build/tests}
out=$root/$name
mkdir -p "$out"

TOP= BUILD=large FLISTS= SRCS= INCDIRS= CSRCS= GEN= ARGS= KNOWN_ISSUE= TIMEOUT=600 VFLAGS=
# shellcheck disable=SC1090
. "$manifest"
[ -n "$FLISTS" ] || FLISTS=rtl/sn_$BUILD.f

log=$out/run.log
status=$out/status
: > "$log"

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

fargs=()
for f in $FLISTS; do fargs+=(-f "$f"); done
iargs=()
for d in $INCDIRS; do iargs+=("+incdir+$d"); done

# shellcheck disable=SC2086
timeout "$TIMEOUT" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -j 2 \
  -CFLAGS "-O1" --Mdir "$out/obj" --top-module "$TOP" -o "V$TOP" \
  "${fargs[@]}" "${iargs[@]}" $SRCS $CSRCS $VFLAGS >> "$log" 2>&1 || fail "build failed"

# Flops that reset leaves alone start from random values
# shellcheck disable=SC2086
(cd "$out" && timeout "$TIMEOUT" "./obj/V$TOP" +verilator+rand+reset+2 +verilator+seed+1 \
  +out=. $ARGS) >> "$log" 2>&1
rc=$?
[ $rc -eq 124 ] && fail "wall-clock time-out"
[ $rc -eq 0 ] || fail "simulation exit code $rc"
grep -q "%Error\|%Fatal\|Assertion failed" "$log" && fail "error in log"
grep -q "^TEST PASSED" "$log" || fail "no TEST PASSED line"
echo "PASS $name" | tee "$status"
