#!/usr/bin/env bash
# =============================================================================
# reserve.sh : run a command once its memory cap fits the budget
# =============================================================================
# Usage: reserve.sh SLOT_DIR CORES BUDGET_KB CAP_KB TIME_FILE COMMAND...
#
# A run takes one of CORES and its cap out of a budget split into slots of
# 512 MB. Each is a file lock that the kernel frees when the command ends or
# is killed. Waiting runs are served largest
# first, and a smaller run may pass a larger one only with slots that the
# larger one could not use yet, so a large run is never held back for long.

set -euo pipefail

slot_dir=$1
cores=$2
budget_kb=$3
cap_kb=$4
time_file=$5
shift 5

slot_kb=524288
total=$((budget_kb / slot_kb))
need=$(((cap_kb + slot_kb - 1) / slot_kb))
if ((need > total)); then
  echo "ERROR: cap of $cap_kb KB is over the budget of $budget_kb KB" >&2
  exit 1
fi

mkdir -p "$slot_dir"
echo "$need" > "$slot_dir/wait.$$"
trap 'rm -f "$slot_dir/wait.$$"' EXIT

# =============================================================================
# Wait for slots
# =============================================================================
while :; do
  exec {gate}> "$slot_dir/gate"
  flock "$gate"

  # Largest live waiter ahead of this run
  ahead=0
  for wait in "$slot_dir"/wait.*; do
    pid=${wait##*.}
    if ! kill -0 "$pid" 2> /dev/null; then
      rm -f "$wait"
      continue
    fi
    other=$(< "$wait")
    if ((other > need || (other == need && pid < $$))) && ((other > ahead)); then
      ahead=$other
    fi
  done

  # Free slots, held until the decision
  free=()
  for slot in $(seq "$total"); do
    exec {lock}> "$slot_dir/memory$slot"
    if flock -n "$lock"; then
      free+=("$lock")
    else
      exec {lock}>&-
    fi
  done

  core=
  for slot in $(seq "$cores"); do
    exec {lock}> "$slot_dir/core$slot"
    if flock -n "$lock"; then
      core=$lock
      break
    fi
    exec {lock}>&-
  done

  count=${#free[@]}
  if [[ -n $core ]] && ((need <= count)) && ((ahead == 0 || count < ahead || count - need >= ahead)); then
    for lock in "${free[@]:need}"; do
      exec {lock}>&-
    done
    exec {gate}>&-
    break
  fi
  for lock in "${free[@]}" $core; do
    exec {lock}>&-
  done
  exec {gate}>&-
  sleep 5
done

rm -f "$slot_dir/wait.$$"
trap - EXIT

# =============================================================================
# Run
# =============================================================================
# The slot locks stay open across exec, so they are held until the command ends
exec /usr/bin/time -v -o "$time_file" prlimit --as=$((cap_kb * 1024)) "$@"
