#!/usr/bin/env bash
# Deliberate test bug, run from the repository root: a copy of the tree under
# build/flat_compare/ gets a forward unit whose first compare level pairs the paths
# through different middle states, a flat four-way compare, and tb_siso runs there.
# Usage: dv/tb_siso/flat_compare.sh [<test>...], every tb_siso test by default. The
# script exits 0 when at least one test fails, so the bug is caught, and 1 otherwise.
set -uo pipefail

copy=build/flat_compare
fwd=rtl/kfec_siso_fwd.sv
grouped='metric_pick\(cand\[s2\]\[k2\]\[0\], cand\[s2\]\[k2\]\[1\],\s*first\[\{s2\[1\], s2\[0\], k2\[0\]\}\], logmap_q\.enable\)'
flat='metric_star(cand[s2][0][k2], cand[s2][1][k2], logmap_q)'

rm -rf "$copy"
mkdir -p "$copy"
cp -r Makefile rtl dv syn "$copy"/
perl -0777 -pe "s/$grouped/$flat/" "$fwd" > "$copy/$fwd"
if cmp -s "$fwd" "$copy/$fwd"; then
  echo "the grouped compare was not found in $fwd, so the bug was not applied"
  exit 2
fi
diff "$fwd" "$copy/$fwd"

# One run of every test, or one run per test named
if [[ $# -eq 0 ]]; then
  (cd "$copy" && dv/run_tests.sh siso) > "$copy/report.txt"
else
  for test in "$@"; do
    (cd "$copy" && dv/run_tests.sh siso "$test")
  done > "$copy/report.txt"
fi
if grep -q '^FAIL  tb_siso/build' "$copy/report.txt"; then
  echo "the copy did not build, see $copy/build/test/tb_siso/build.log"
  exit 2
fi
caught=$(sed -n 's|^FAIL  tb_siso/\([^ ]*\).*|\1|p' "$copy/report.txt" | tr '\n' ' ')
missed=$(sed -n 's|^PASS  tb_siso/\([^ ]*\).*|\1|p' "$copy/report.txt" | tr '\n' ' ')
echo "flat compare fails: ${caught:-none}"
echo "flat compare passes: ${missed:-none}"
[[ -n $caught ]]
