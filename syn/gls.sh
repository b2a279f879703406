#!/usr/bin/env bash
# usage: syn/gls.sh, gate-level checks of the routed gec_act in build/infra/gls
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
unit=gec_act
netlist=build/infra/pnr/$unit/results/asap7/$unit/base/6_final.v
out=${GLS_OUT:-build/infra/gls}
jobs=${GLS_JOBS:-2}
tests=${GLS_TESTS:-inband:small:4 counters:small:8}

if [[ -z "${FLOW_HOME:-}" || ! -d "$FLOW_HOME/platforms/asap7" ]]; then
  echo "error: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi
# only the routed netlist counts, never the synthesized one
if [[ ! -s $netlist ]]; then
  echo "error: no routed netlist at $netlist, run make pnr-$unit first" >&2
  exit 1
fi
echo "netlist $netlist"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells/empty.v" dv/macros/*.sv)
# verilator takes the flops from dff.v and gls_cells.v, not from the udp models
verilator_models=()
for file in "${models[@]}"; do
  [[ $file == */asap7sc7p5t_SEQ_* ]] || verilator_models+=("$file")
done
verilator_models+=("$cells/dff.v" syn/gls_cells.v)
rm -rf "$out"
mkdir -p "$out"
netlist=$(realpath "$netlist")

# reset from x in icarus
iverilog -g2012 -DSYNTHESIS -o "$out/reset.vvp" rtl/gec_pkg.sv syn/gec_gls.sv "$netlist" \
  "${models[@]}" >"$out/reset_build.log" 2>&1 || {
  tail -n 20 "$out/reset_build.log"
  echo "error: icarus build failed, log in $out/reset_build.log" >&2
  exit 1
}
vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1 || true
if grep -q '^GLS RESET PASS' "$out/reset.log"; then
  echo "PASS  reset from x ($unit netlist, icarus)"
  reset_ok=1
else
  tail -n 20 "$out/reset.log"
  echo "FAIL  reset from x ($unit netlist, icarus), log $out/reset.log"
  reset_ok=0
fi

# top-level tests with the netlist in place of the rtl unit
# The unit has no parameters, so the netlist fits the reduced top level.
grep -v -E "rtl/$unit(_[a-z]+)?\.sv$" rtl/gec.f >"$out/gec.f"
sources="-f $out/gec.f $netlist ${verilator_models[*]} dv/env/gec_env_pkg.sv dv/tb/gec_tb_pkg.sv \
  dv/tests/gec_tests_pkg.sv dv/tests/gec_sys_tests_pkg.sv dv/tb/gec_tb.sv"
if ! make --no-print-directory TB_DIR="$out/tb" TB_SRC="$sources" TB_DEPS= TB_JOBS="$jobs" \
  "$out/tb/small/Vgec_tb"; then
  echo "error: verilator build with the netlist failed, log in $out/tb/build_small.log" >&2
  exit 1
fi
mkdir -p "$out/tb/logs"
tests_ok=1
# shellcheck disable=SC2086
dv/tests/run.sh "$out/tb" "$jobs" "${GLS_TIMEOUT:-1800}" $tests || tests_ok=0

[[ $reset_ok == 1 && $tests_ok == 1 ]]
