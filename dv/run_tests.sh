#!/usr/bin/env bash
# Test convention, run from the repository root:
#   A testbench is a folder dv/tb_<name>/ with a top module tb_<name>, a file list
#   tb.f (paths from the repository root; it may -f the rtl lists and
#   dv/models/models.f) and tests.txt, one test per line: <test> <plusargs...>,
#   with # starting a comment. +seed=<n> also seeds the simulator's random
#   initial state. A test passes when the simulation exits 0 and prints a line
#   "TEST PASSED" and no line starting with "TEST FAILED" or "%Error".
#   dv/known_failures.txt holds "tb_<name>/<test> <reason>" lines: those tests
#   run and are reported, but do not fail the run.
# Usage: dv/run_tests.sh [<name> [<test>]], with JOBS parallel builds and tests
# and TEST_TIMEOUT seconds of wall clock per test. COVERAGE=1 builds with line,
# branch and user coverage and has each test write <test>.dat beside its log.
set -uo pipefail

JOBS=${JOBS:-2}
TEST_TIMEOUT=${TEST_TIMEOUT:-1200}
BUILD_ROOT=${BUILD_ROOT:-build/test}
KNOWN_FAILURES=dv/known_failures.txt
tb_filter=${1:-}
test_filter=${2:-}
[[ -n $tb_filter && $tb_filter != tb_* ]] && tb_filter=tb_$tb_filter

verilator_flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --timescale 1ns/1ps --x-assign unique --x-initial unique -j "$JOBS")
if command -v ccache > /dev/null; then
  verilator_flags+=(-MAKEFLAGS OBJCACHE=ccache)
fi
coverage=${COVERAGE:-0}
if [[ $coverage -eq 1 ]]; then
  verilator_flags+=(--coverage-line --coverage-user)
fi

# BUILD
testbenches=()
for dir in dv/tb_*/; do
  tb=$(basename "$dir")
  [[ -n $tb_filter && $tb != "$tb_filter" ]] && continue
  testbenches+=("$tb")
done
if [[ ${#testbenches[@]} -eq 0 ]]; then
  echo "no testbench matches '${tb_filter}'"
  echo "0 passed, 1 failed"
  exit 1
fi

declare -A build_ok
setup_failures=()
for tb in "${testbenches[@]}"; do
  mkdir -p "$BUILD_ROOT/$tb"
  # Nested lists reach some checker files more than once, and a bind must be read once.
  if syn/filelist.sh "dv/$tb/tb.f" > "$BUILD_ROOT/$tb/files.f" 2> "$BUILD_ROOT/$tb/build.log" \
    && verilator "${verilator_flags[@]}" --top-module "$tb" -f "$BUILD_ROOT/$tb/files.f" \
      --Mdir "$BUILD_ROOT/$tb" -o sim >> "$BUILD_ROOT/$tb/build.log" 2>&1; then
    build_ok[$tb]=1
  else
    build_ok[$tb]=0
    setup_failures+=("$tb/build, see $BUILD_ROOT/$tb/build.log")
  fi
  if [[ ! -f dv/$tb/tests.txt ]]; then
    setup_failures+=("$tb/tests.txt is missing")
  fi
done

# RUN
run_test() {
  local tb=$1 test=$2
  shift 2
  local log=$BUILD_ROOT/$tb/$test.log seed=1 start=$SECONDS verdict=PASS status
  local coverage_args=()
  if [[ $coverage -eq 1 ]]; then
    rm -f "$BUILD_ROOT/$tb/$test.dat"
    coverage_args=("+verilator+coverage+file+$BUILD_ROOT/$tb/$test.dat")
  fi
  for arg in "$@"; do
    [[ $arg == +seed=* ]] && seed=${arg#+seed=}
  done
  if [[ ${build_ok[$tb]} -ne 1 ]]; then
    echo "FAIL not run, the build failed" > "$BUILD_ROOT/$tb/$test.result"
    return
  fi
  timeout --kill-after=10 "$TEST_TIMEOUT" "$BUILD_ROOT/$tb/sim" "$@" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" "${coverage_args[@]}" > "$log" 2>&1
  status=$?
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    verdict="FAIL timeout after ${TEST_TIMEOUT} s"
  elif [[ $status -ne 0 ]]; then
    verdict="FAIL exit status $status"
  elif grep -qE '^(TEST FAILED|%Error)' "$log"; then
    verdict="FAIL error in log"
  elif ! grep -q '^TEST PASSED' "$log"; then
    verdict="FAIL no TEST PASSED line"
  fi
  echo "$verdict ($((SECONDS - start)) s)" > "$BUILD_ROOT/$tb/$test.result"
}

tests=()
running=0
for tb in "${testbenches[@]}"; do
  while read -r test args; do
    [[ -n $test_filter && $test != "$test_filter" ]] && continue
    tests+=("$tb/$test")
    rm -f "$BUILD_ROOT/$tb/$test.result"
    # shellcheck disable=SC2086
    run_test "$tb" "$test" $args &
    running=$((running + 1))
    if [[ $running -ge $JOBS ]]; then
      wait -n
      running=$((running - 1))
    fi
  done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "dv/$tb/tests.txt" 2> /dev/null)
done
wait

# REPORT
passed=0
failed=${#setup_failures[@]}
known=0
for failure in "${setup_failures[@]}"; do
  echo "FAIL  $failure"
done
for name in "${tests[@]}"; do
  result=$(cat "$BUILD_ROOT/$name.result" 2> /dev/null || echo "FAIL no result")
  reason=$(awk -v name="$name" '$1 == name { $1 = ""; sub(/^ /, ""); print }' \
    "$KNOWN_FAILURES" 2> /dev/null)
  if [[ $result == PASS* ]]; then
    passed=$((passed + 1))
    echo "PASS  $name ${result#PASS }"
    [[ -n $reason ]] && echo "      $name is listed as a known failure but passed"
  elif [[ -n $reason ]]; then
    known=$((known + 1))
    echo "KNOWN $name ${result#FAIL } (known failure: $reason)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name ${result#FAIL }"
  fi
done

if [[ ${#tests[@]} -eq 0 && $failed -eq 0 ]]; then
  echo "no test matches '${test_filter}'"
  failed=1
fi
[[ $known -gt 0 ]] && echo "$known known failures"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
