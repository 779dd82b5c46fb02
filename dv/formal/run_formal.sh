#!/usr/bin/env bash
# Proof convention, run from the repository root:
#   A proof is a folder dv/formal/<proof>/ with <proof>.sby and its harness. Its tasks run
#   in <BUILD_ROOT>/<proof>_<task>, so a harness reads the design through
#   ../../lists/<list>.f, the expanded rtl/<list>.f. A prove task that passes is a full
#   proof, a bmc task that passes is bounded at its depth, and a cover task passes when
#   every cover statement is reached. Anything else fails, a time-out included.
# Usage: dv/formal/run_formal.sh [<proof>|<proof>/<task>...], with JOBS tasks at a time
# and FORMAL_TIMEOUT seconds of wall clock per task.
set -uo pipefail

JOBS=${JOBS:-2}
FORMAL_TIMEOUT=${FORMAL_TIMEOUT:-660}
BUILD_ROOT=$(realpath -m "${BUILD_ROOT:-build/formal}")
export TMPDIR=/tmp FORMAL_TIMEOUT BUILD_ROOT

# DESIGN LISTS
mkdir -p "$BUILD_ROOT/lists" "$BUILD_ROOT/verdicts"
rm -f "$BUILD_ROOT"/verdicts/*
for list in rtl/*.f; do
  syn/filelist.sh "$list" > "$BUILD_ROOT/lists/$(basename "$list")" || {
    echo "formal: cannot expand $list"
    exit 1
  }
done

# Prints the value of an option for a task, from "<option> <value>" or "<name>: <option>
# <value>", where a name is the task or one of its tags.
option() {
  awk -v task="$2" -v key="$3" '
    /^\[/ { section = $0; next }
    section == "[tasks]" && $1 == task {
      names[task ":"] = 1
      for (i = 2; i <= NF; i++) if ($i != ":") names[$i ":"] = 1
    }
    section != "[options]" { next }
    $1 == key { value = $2 }
    ($1 in names) && $2 == key { value = $3 }
    END { print value }' "$1"
}
export -f option

# TASKS
# Proofs start before covers, which are short, so that the long tasks are not left last.
entries=()
covers=()
for sby in dv/formal/*/*.sby; do
  proof=$(basename "$(dirname "$sby")")
  tasks=$(awk '/^\[/ { section = $0; next } section == "[tasks]" && NF { print $1 }' "$sby")
  for task in ${tasks:-default}; do
    [[ $# -gt 0 && " $* " != *" $proof "* && " $* " != *" $proof/$task "* ]] && continue
    if [[ $(option "$sby" "$task" mode) == cover ]]; then
      covers+=("$sby $task")
    else
      entries+=("$sby $task")
    fi
  done
done
entries+=("${covers[@]}")
if [[ ${#entries[@]} -eq 0 ]]; then
  echo "formal: no proof matches '$*'"
  exit 1
fi

run_task() {
  local sby=$1 task=$2
  local proof dir work mode depth status verdict
  proof=$(basename "$(dirname "$sby")")
  dir=$(dirname "$sby")
  work=$BUILD_ROOT/${proof}_$task
  mode=$(option "$sby" "$task" mode)
  depth=$(option "$sby" "$task" depth)
  local args=(-f -d "$work" "$(basename "$sby")")
  [[ $task != default ]] && args+=("$task")
  local start=$SECONDS
  (cd "$dir" && timeout "$FORMAL_TIMEOUT" sby "${args[@]}") > "$BUILD_ROOT/${proof}_$task.log" 2>&1
  local seconds=$((SECONDS - start))
  status=ERROR
  [[ -f $work/status ]] && read -r status _ < "$work/status"
  if [[ $status == PASS ]]; then
    case $mode in
      prove) verdict="full proof" ;;
      bmc) verdict="bounded, depth ${depth:-20}" ;;
      cover) verdict="covered within depth ${depth:-20}" ;;
      *) verdict="FAILED, unknown mode '$mode'" ;;
    esac
  elif [[ ! -f $work/status ]]; then
    verdict="FAILED, timed out or did not start"
  else
    verdict="FAILED, $status"
  fi
  echo "formal $proof/$task: $verdict ($seconds s), see $BUILD_ROOT/${proof}_$task.log" \
    > "$BUILD_ROOT/verdicts/${proof}_$task"
  cat "$BUILD_ROOT/verdicts/${proof}_$task"
}
export -f run_task

# RUN
printf '%s\n' "${entries[@]}" | xargs -P "$JOBS" -L 1 bash -c 'run_task "$@"' _ > /dev/null

# REPORT
failed=0
for entry in "${entries[@]}"; do
  read -r sby task <<< "$entry"
  proof=$(basename "$(dirname "$sby")")
  if [[ -f $BUILD_ROOT/verdicts/${proof}_$task ]]; then
    cat "$BUILD_ROOT/verdicts/${proof}_$task"
    grep -q ': FAILED' "$BUILD_ROOT/verdicts/${proof}_$task" && failed=1
  else
    echo "formal $proof/$task: FAILED, no verdict"
    failed=1
  fi
done
exit $failed
