#!/usr/bin/env bash
# usage: syn/synth.sh <unit>, results in build/infra/synth/<unit>
set -euo pipefail
unit=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/infra/synth/$unit
config=$root/syn/$unit/config.mk

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "error: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi
mkdir -p "$work"

if ! TMPDIR=/tmp make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" \
  synth synth-report >"$work/flow.log" 2>&1; then
  tail -n 40 "$work/flow.log"
  echo "error: synthesis of $unit failed, log in $work/flow.log" >&2
  exit 1
fi

# results
stat=$work/reports/asap7/$unit/base/synth_stat.txt
timing=$work/reports/asap7/$unit/base/1_Post_synthesis.rpt
cells=$(awk '$NF == "cells" {n = $1} END {print n}' "$stat")
flops=$(awk '$NF ~ /DFF|^SDF/ {n += $1} END {print n + 0}' "$stat")
slack=$(awk '/^worst slack max/ {print $NF; exit}' "$timing")
if [[ -z "$cells" || -z "$slack" ]]; then
  echo "error: no cell count or slack found for $unit" >&2
  exit 1
fi
printf '%-8s cells %s flops %s worst setup slack %s ps\n' "$unit" "$cells" "$flops" "$slack" \
  | tee "$work/summary.txt"
