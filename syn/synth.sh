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
# the flow does not track config.mk, so every run starts clean
rm -rf "$work"
mkdir -p "$work"

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work")
if ! TMPDIR=/tmp "${flow[@]}" synth >"$work/flow.log" 2>&1 ||
  ! TMPDIR=/tmp "${flow[@]}" run RUN_SCRIPT="$root/syn/synth_timing.tcl" \
    RUN_LOG_NAME_STEM=1_3_timing >>"$work/flow.log" 2>&1; then
  tail -n 40 "$work/flow.log"
  echo "error: synthesis of $unit failed, log in $work/flow.log" >&2
  exit 1
fi

# totals
# A hierarchical netlist ends its statistics with a design hierarchy section
# that counts every instance of every module. A flat one has a single module.
reports=$work/reports/asap7/$unit/base
stat=$reports/synth_stat.txt
timing=$reports/1_Post_synthesis.rpt
for file in "$stat" "$timing"; do
  if [[ ! -s $file ]]; then
    echo "error: $file is missing" >&2
    exit 1
  fi
done

if grep -q '^=== design hierarchy ===' "$stat"; then
  section='^=== design hierarchy ==='
else
  section="^=== $unit ==="
fi
read -r cells flops < <(awk -v section="$section" '
  $0 ~ section { inside = 1; next }
  !inside { next }
  /^===/ { exit }
  $NF == "cells" && $1 ~ /^[0-9]+$/ { cells = $1; types = 1; next }
  types && $NF ~ /^(DFF|SDF|ASYNC_DFF)/ && $1 ~ /^[0-9]+$/ { flops += $1 }
  /Chip area/ { types = 0 }
  END { if (cells != "") print cells, flops + 0 }
' "$stat") || true
slack=$(awk '/^worst slack max/ { print $NF; exit }' "$timing")

if [[ -z "${cells:-}" || -z "$slack" ]] || ! [[ $slack =~ ^-?[0-9.]+$ ]]; then
  echo "error: no cell count or setup slack for $unit in $reports" >&2
  exit 1
fi
if [[ $flops == 0 ]]; then
  echo "error: no flops counted for $unit in $stat" >&2
  exit 1
fi
printf '%-9s cells %s flops %s worst setup slack %s ps\n' "$unit" "$cells" "$flops" "$slack" \
  | tee "$work/summary.txt"
