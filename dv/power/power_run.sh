#!/usr/bin/env bash
set -uo pipefail

# One run of make power: the netlist simulation over its window, the SAIF brought to the
# window, and OpenSTA's report. The environment carries the settings of the Makefile.
run=$1
shift
work=$POWER_WORK
log=$work/power_${run}_sim.log

start=$SECONDS
timeout --kill-after=10 "$POWER_TIMEOUT" "$POWER_SIM" "$@" +seed=301 +dump="$work/$run.raw.saif" \
  +dump_cycles="$POWER_CYCLES" +verilator+rand+reset+2 +verilator+seed+301 > "$log" 2>&1
status=$?
if [[ $status -ne 0 ]] || ! grep -q "^activity of $POWER_CYCLES cycles" "$log"; then
  echo "power $run: FAILED, the simulation ended with status $status, see $log"
  exit 1
fi
echo "power $run: netlist simulated in $((SECONDS - start)) s"
grep -E '^(window|block interval|root clock|replay)' "$log" | sed "s/^/power $run: /"

window_options=()
[[ ${KFEC_GATED_CLOCK:-0} == 1 ]] && window_options+=(--gated-clock)
python3 dv/power/saif_window.py "${window_options[@]}" "$work/$run.raw.saif" "$KFEC_SCOPE" "$work/$run.saif" \
  "$work/$run" $KFEC_POWER_LIBS | sed "s/^/power $run: /" || exit 1
rm -f "$work/$run.raw.saif"

KFEC_ACTIVITY=$work/$run.saif KFEC_PINS=$work/$run.pins KFEC_INSTANCE_POWER=$work/${run}_instances.txt \
  sta -no_init -exit syn/power.tcl > "$work/power_$run.rpt" 2>&1 \
  || { echo "power $run: FAILED, OpenSTA stopped, see $work/power_$run.rpt"; exit 1; }
echo "power $run: OpenSTA report in $work/power_$run.rpt"
