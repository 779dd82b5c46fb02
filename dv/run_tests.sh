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
#   A test with +shards=<n> runs as n simulations <test>.0 to <test>.<n-1>, each
#   given +shard=<i>, and dv/merge_shards.py merges their logs into the test's
#   figure and verdict.
# Usage: dv/run_tests.sh [<name> [<test>]], with JOBS parallel tests, JOBS compile
# jobs for the testbench being built, and TEST_TIMEOUT seconds of wall clock per
# test. COVERAGE=1 builds with line, branch and user coverage and has each test
# write <test>.dat beside its log, apart from the tests of plain_tests below, which
# run from the plain build in PLAIN_ROOT. BUILD_ONLY=1 builds the testbenches and
# runs no test. A whole run leaves suite.stamp in BUILD_ROOT, a hash of the sources
# and build flags, and with REUSE=1 a whole run whose stamp still matches prints that
# run's report and verdict instead of running again.
set -uo pipefail

JOBS=${JOBS:-2}
TEST_TIMEOUT=${TEST_TIMEOUT:-1200}
BUILD_ROOT=${BUILD_ROOT:-build/test}
PLAIN_ROOT=${PLAIN_ROOT:-build/test}
KNOWN_FAILURES=dv/known_failures.txt
tb_filter=${1:-}
test_filter=${2:-}
[[ -n $tb_filter && $tb_filter != tb_* ]] && tb_filter=tb_$tb_filter

# The longest tests start first, and their testbenches build first, so that they
# do not set the wall time by starting last. The order has no other effect. It
# follows the simulation times of a run with COVERAGE=1, longest first, and a
# sharded test counts by its shards.
long_tests=(tb_top/fig_ldpc_et tb_top/fig_et tb_top/turbo_k_sweep tb_top/audit_c16
  tb_top/cover_walk_pairs tb_top/fig_et_logmap tb_top/tx_abort_cc_2 tb_top/tx_abort_cc
  tb_top/dec_k_sweep_odd tb_top/audit_min_e_even tb_top/dec_k_sweep_even tb_top/audit_min_e_odd
  tb_top/fig_ldpc_fer tb_top/fig_fer tb_top/fig_fer_logmap tb_top/cc_dec_sweep_all
  tb_top/tx_kill_sweep tb_top/fig_gain tb_ref/ref_channel_fer tb_top/stats_counts_1
  tb_top/audit_logmap_sq_head tb_top/turbo_random_1 tb_top/turbo_random_2 tb_top/stats_counts_2
  tb_top/turbo_random_3 tb_top/fig_throughput tb_ref/ref_decode_turbo tb_turbo_dec/noiseless_all_k
  tb_ref/ref_rate_match tb_turbo_dec/noiseless_all_k_one_at_a_time)

# Under COVERAGE=1 these testbenches and tests still run from the plain build, and
# the coverage report names them. tb_ref holds no RTL. The channel figures reach no
# RTL line, branch or cover point that the other tests miss, and coverage makes them
# about a third slower.
plain_tests=(tb_ref tb_top/fig_gain tb_top/fig_et tb_top/fig_et_logmap tb_top/fig_fer
  tb_top/fig_fer_logmap tb_top/fig_ldpc_fer tb_top/fig_ldpc_et)

# Sources are named relative to the repository root, and the C++ files go into a
# fixed number of compile units whatever -j is, so that a mutant's copy of the tree
# generates the same C++ as the tree and ccache can reuse the objects it leaves alone.
verilator_flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --timescale 1ns/1ps --x-assign unique --x-initial unique --output-groups 8)
if command -v ccache > /dev/null; then
  verilator_flags+=(-MAKEFLAGS OBJCACHE=ccache)
  CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$BUILD_ROOT/../ccache")}
  export CCACHE_DIR
fi
plain_flags=("${verilator_flags[@]}")
coverage=${COVERAGE:-0}
if [[ $coverage -eq 1 ]]; then
  verilator_flags+=(--coverage-line --coverage-user)
fi

# tb_top holds nearly all of the simulation time, so it is compiled at -O3 in place of
# Verilator's default -Os. That takes about a third off its simulation times, for about
# 90 s more compile time.
declare -A make_options=([tb_top]="OPT_FAST=-O3 OPT_GLOBAL=-O2")

# STAMP
# The sources and the build flags, apart from -j. Python caches are left out, since a
# test that runs a script of dv/ can write them there.
suite_stamp() {
  {
    verilator --version
    printf '%s\n' "${verilator_flags[@]}" "${plain_flags[@]}"
    find rtl dv syn Makefile -type f ! -path '*/__pycache__/*' ! -name '*.pyc' -print0 \
      | LC_ALL=C sort -z | xargs -0 sha256sum
  } | sha256sum | cut -d ' ' -f 1
}

whole_run=0
[[ -z $tb_filter && -z $test_filter ]] && whole_run=1
stamp_file=$BUILD_ROOT/suite.stamp
if [[ $whole_run -eq 1 && ${REUSE:-0} -eq 1 && -f $stamp_file ]]; then
  { read -r stamp; read -r status; } < "$stamp_file"
  if [[ $stamp == "$(suite_stamp)" && $status =~ ^[01]$ && -f $BUILD_ROOT/suite.report ]]; then
    echo "The whole run in $BUILD_ROOT was made from these sources and flags, so its results stand."
    cat "$BUILD_ROOT/suite.report"
    exit "$status"
  fi
fi
mkdir -p "$BUILD_ROOT"
rm -f "$stamp_file" "$BUILD_ROOT/suite.report"
[[ $whole_run -eq 1 ]] && start_stamp=$(suite_stamp)

# TESTBENCHES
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

# A test runs as one simulation, or as one per shard.
setup_failures=()
tests=()
declare -A test_args shard_count plain
for tb in "${testbenches[@]}"; do
  rm -f "$BUILD_ROOT/$tb/build.status" "$BUILD_ROOT/$tb/plain_build.status"
  if [[ ! -f dv/$tb/tests.txt ]]; then
    setup_failures+=("$tb/tests.txt is missing")
    continue
  fi
  while read -r test args; do
    [[ -n $test_filter && $test != "$test_filter" ]] && continue
    tests+=("$tb/$test")
    if [[ $coverage -eq 1 ]] \
      && [[ " ${plain_tests[*]} " == *" $tb "* || " ${plain_tests[*]} " == *" $tb/$test "* ]]; then
      plain[$tb/$test]=1
    fi
    shards=$(sed -n 's/.*+shards=\([0-9]*\).*/\1/p' <<< "$args")
    if [[ -n $shards && $shards -gt 1 ]]; then
      shard_count[$tb/$test]=$shards
      for ((shard = 0; shard < shards; shard++)); do
        test_args[$tb/$test.$shard]="$args +shard=$shard"
        [[ -v plain[$tb/$test] ]] && plain[$tb/$test.$shard]=1
        rm -f "$BUILD_ROOT/$tb/$test.$shard.result"
      done
    else
      test_args[$tb/$test]=$args
    fi
    rm -f "$BUILD_ROOT/$tb/$test.result"
  done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "dv/$tb/tests.txt")
done

simulations() {
  local name=$1 shard count
  if [[ -v shard_count[$name] ]]; then
    count=${shard_count[$name]}
    for ((shard = 0; shard < count; shard++)); do echo "$name.$shard"; done
  else
    echo "$name"
  fi
}

queue=()
for name in "${long_tests[@]}"; do
  [[ " ${tests[*]} " == *" $name "* ]] && mapfile -t -O "${#queue[@]}" queue < <(simulations "$name")
done
for name in "${tests[@]}"; do
  [[ " ${long_tests[*]} " == *" $name "* ]] || mapfile -t -O "${#queue[@]}" queue < <(simulations "$name")
done

# A build is a testbench in BUILD_ROOT, or plain/<testbench> in PLAIN_ROOT for the
# tests of plain_tests. Its status file is kept in BUILD_ROOT either way.
build_folder() {
  if [[ $1 == plain/* ]]; then echo "$PLAIN_ROOT/${1#plain/}"; else echo "$BUILD_ROOT/$1"; fi
}

build_status() {
  if [[ $1 == plain/* ]]; then
    echo "$BUILD_ROOT/${1#plain/}/plain_build.status"
  else
    echo "$BUILD_ROOT/$1/build.status"
  fi
}

declare -A build_for status_for
for name in "${queue[@]}"; do
  tb=${name%%/*}
  if [[ -v plain[$name] ]]; then
    build_for[$name]=plain/$tb
    status_for[$name]=$BUILD_ROOT/$tb/plain_build.status
  else
    build_for[$name]=$tb
    status_for[$name]=$BUILD_ROOT/$tb/build.status
  fi
done

# Every testbench selected is built, unless a test is named, and then only those
# that hold it.
build_order=()
for name in "${queue[@]}"; do
  build=${build_for[$name]}
  [[ " ${build_order[*]} " == *" $build "* ]] || build_order+=("$build")
done
if [[ -z $test_filter ]]; then
  for tb in "${testbenches[@]}"; do
    [[ " ${build_order[*]} " == *" $tb "* || " ${build_order[*]} " == *" plain/$tb "* ]] \
      || build_order+=("$tb")
  done
fi

# BUILD
# Testbenches build one at a time in the background, and each one's tests start
# as soon as it is built.
root=$(pwd -P)/
build_testbench() {
  local build=$1 tb=${1#plain/} folder status
  local flags=("${verilator_flags[@]}")
  [[ $build == plain/* ]] && flags=("${plain_flags[@]}")
  [[ -v make_options[$tb] ]] && flags+=(-MAKEFLAGS "${make_options[$tb]}")
  folder=$(build_folder "$build")
  status=$(build_status "$build")
  mkdir -p "$folder" "$BUILD_ROOT/$tb"
  # Nested lists reach some checker files more than once, and a bind must be read once.
  if syn/filelist.sh "dv/$tb/tb.f" 2> "$folder/build.log" \
      | awk -v root="$root" '{ at = index($0, root); if (at) $0 = substr($0, 1, at - 1) substr($0, at + length(root)); print }' \
      > "$folder/files.f" \
    && verilator "${flags[@]}" -j "$JOBS" --top-module "$tb" -f "$folder/files.f" \
      --Mdir "$folder" -o sim >> "$folder/build.log" 2>&1; then
    echo ok > "$status"
  else
    echo failed > "$status"
  fi
}

if [[ ${BUILD_ONLY:-0} -eq 1 ]]; then
  failed=0
  for build in "${build_order[@]}"; do
    build_testbench "$build"
    if [[ $(< "$(build_status "$build")") == ok ]]; then
      echo "built $build"
    else
      echo "FAIL  $build/build, see $(build_folder "$build")/build.log"
      failed=1
    fi
  done
  exit $failed
fi

(
  for build in "${build_order[@]}"; do
    build_testbench "$build"
  done
) &
builder=$!

# RUN
run_test() {
  local tb=$1 test=$2
  shift 2
  local log=$BUILD_ROOT/$tb/$test.log seed=1 start=$SECONDS verdict=PASS status note=""
  local build=${build_for[$tb/$test]} coverage_args=()
  rm -f "$BUILD_ROOT/$tb/$test.dat"
  if [[ $build == plain/* ]]; then
    note=", without coverage"
  elif [[ $coverage -eq 1 ]]; then
    coverage_args=("+verilator+coverage+file+$BUILD_ROOT/$tb/$test.dat")
  fi
  for arg in "$@"; do
    [[ $arg == +seed=* ]] && seed=${arg#+seed=}
  done
  if [[ $(< "${status_for[$tb/$test]}") != ok ]]; then
    echo "FAIL not run, the build failed" > "$BUILD_ROOT/$tb/$test.result"
    return
  fi
  timeout --kill-after=10 "$TEST_TIMEOUT" "$(build_folder "$build")/sim" "$@" \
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
  echo "$verdict ($((SECONDS - start)) s$note)" > "$BUILD_ROOT/$tb/$test.result"
}

# The first queued test whose testbench is built starts whenever fewer than JOBS run.
while [[ ${#queue[@]} -gt 0 ]]; do
  running=$(jobs -rp | grep -cvx "$builder")
  if [[ $running -ge $JOBS ]]; then
    wait -n
    continue
  fi
  next=-1
  for index in "${!queue[@]}"; do
    if [[ -f ${status_for[${queue[index]}]} ]]; then
      next=$index
      break
    fi
  done
  if [[ $next -lt 0 ]]; then
    sleep 1
    continue
  fi
  name=${queue[next]}
  unset 'queue[next]'
  queue=("${queue[@]}")
  # shellcheck disable=SC2086
  run_test "${name%%/*}" "${name#*/}" ${test_args[$name]} &
done
wait

# SHARDS
# A sharded test passes when every shard passes and the merged figure meets its target.
for name in "${!shard_count[@]}"; do
  count=${shard_count[$name]}
  logs=()
  longest=0
  failures=()
  for ((shard = 0; shard < count; shard++)); do
    logs+=("$BUILD_ROOT/$name.$shard.log")
    result=$(cat "$BUILD_ROOT/$name.$shard.result" 2> /dev/null || echo "FAIL no result")
    seconds=$(sed -n 's/.*(\([0-9]*\) s[,)].*/\1/p' <<< "$result")
    [[ ${seconds:-0} -gt $longest ]] && longest=$seconds
    [[ $result == PASS* ]] || failures+=("shard $shard ${result#FAIL }")
  done
  dv/merge_shards.py "$count" "${logs[@]}" > "$BUILD_ROOT/$name.log" 2>&1
  merge=$?
  if [[ ${#failures[@]} -gt 0 ]]; then
    verdict="FAIL ${failures[*]}"
  elif [[ $merge -ne 0 ]]; then
    verdict="FAIL merge, see $BUILD_ROOT/$name.log"
  else
    verdict=PASS
  fi
  note=""
  [[ -v plain[$name] ]] && note=", without coverage"
  echo "$verdict ($count shards, longest $longest s$note)" > "$BUILD_ROOT/$name.result"
done

# REPORT
# The report is kept in suite.report for REUSE=1.
exec 3>&1 > "$BUILD_ROOT/suite.report"
passed=0
known=0
for build in "${build_order[@]}"; do
  if [[ -f dv/${build#plain/}/tests.txt && $(cat "$(build_status "$build")" 2> /dev/null) != ok ]]; then
    setup_failures+=("$build/build, see $(build_folder "$build")/build.log")
  fi
done
failed=${#setup_failures[@]}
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
  if [[ -v shard_count[$name] ]]; then
    grep -E '^(FIGURE|merge:) ' "$BUILD_ROOT/$name.log" | sed 's/^/      /'
  fi
done

if [[ ${#tests[@]} -eq 0 && $failed -eq 0 ]]; then
  echo "no test matches '${test_filter}'"
  failed=1
fi
[[ $known -gt 0 ]] && echo "$known known failures"
echo "$passed passed, $failed failed"
exec 1>&3 3>&-
cat "$BUILD_ROOT/suite.report"
status=0
[[ $failed -eq 0 ]] || status=1
if [[ $whole_run -eq 1 && $start_stamp == "$(suite_stamp)" ]]; then
  printf '%s\n%s\n' "$start_stamp" "$status" > "$stamp_file"
fi
exit "$status"
