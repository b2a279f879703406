#!/usr/bin/env bash
# usage: syn/pnr.sh <unit>, results in build/infra/pnr/<unit>
set -euo pipefail
unit=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/infra/pnr/$unit
config=$root/syn/$unit/config.mk

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "error: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi
# the flow does not track config.mk, so every run starts clean
rm -rf "$work"
mkdir -p "$work"

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-$(nproc)}" GEC_PNR=1)

# SYNTH_LOCK names a lock file that serializes synthesis runs on a shared machine
lock=()
if [[ -n "${SYNTH_LOCK:-}" ]]; then
  lock=(flock "$SYNTH_LOCK")
fi
if ! TMPDIR=/tmp "${lock[@]}" "${flow[@]}" synth >"$work/flow.log" 2>&1 ||
  ! TMPDIR=/tmp "${flow[@]}" finish >>"$work/flow.log" 2>&1; then
  tail -n 40 "$work/flow.log"
  echo "error: layout of $unit failed, log in $work/flow.log" >&2
  exit 1
fi

python3 "$root/syn/pnr_report.py" "$unit" "$work" | tee "$work/summary.txt"
