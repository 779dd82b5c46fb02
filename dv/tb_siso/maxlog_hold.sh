#!/usr/bin/env bash
# Deliberate test bug, run from the repository root: a copy of the tree under
# build/maxlog_hold/ gets max* winner copies that are no longer held at zero in
# max-log mode, so every adder and compare that serves only the log-MAP correction
# switches again, while the selected results stay the same. tb_siso runs there, and
# only the hold assertion of the engine checker can see the bug.
# Usage: dv/tb_siso/maxlog_hold.sh [<test>...], the max-log tests of tb_siso by
# default. The script exits 0 when a test fails on the hold assertion, so the bug is
# caught, and 1 otherwise.
set -uo pipefail

copy=build/maxlog_hold
package=rtl/kfec_turbo_pkg.sv
message='log-MAP correction operands move in max-log mode'
tests=("$@")
if [[ ${#tests[@]} -eq 0 ]]; then
  tests=(small_k random_k random_k_gaps codes extreme clear spread reset)
fi

rm -rf "$copy"
mkdir -p "$copy"
cp -r Makefile rtl dv syn "$copy"/
sed -e 's/ & {METRIC_W{logmap_enable}}//g' -e 's/ & {SUM_W{logmap.enable}}//g' \
  "$package" > "$copy/$package"
if cmp -s "$package" "$copy/$package" \
  || grep -q 'METRIC_W{logmap_enable}}\|SUM_W{logmap.enable}}' "$copy/$package"; then
  echo "the holds were not all found in $package, so the bug was not applied"
  exit 2
fi
diff "$package" "$copy/$package"

for test in "${tests[@]}"; do
  (cd "$copy" && dv/run_tests.sh siso "$test")
done > "$copy/report.txt"
if grep -q '^FAIL  tb_siso/build' "$copy/report.txt"; then
  echo "the copy did not build, see $copy/build/test/tb_siso/build.log"
  exit 2
fi
caught=""
missed=""
for test in "${tests[@]}"; do
  if grep -q "$message" "$copy/build/test/tb_siso/$test.log"; then
    caught+="$test "
  else
    missed+="$test "
  fi
done
echo "hold removed, assertion fires: ${caught:-none}"
echo "hold removed, assertion silent: ${missed:-none}"
[[ -n $caught ]]
