#!/bin/bash
# builds and runs the gec_ing unit testbench in build/ing, every test of params.mk on each of its
# seeds, from random initial state
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$root/build/ing
mkdir -p "$out"
status=0
rm -f "$out"/run_*.log

# make variables, shared with dv/coverage.mk
param() { sed -n "s/^$1 *:= *//p" "$root/dv/unit/ing/params.mk"; }
tests=$(param ING_TESTS)
seeds=$(param ING_SEEDS)
if [ -z "$tests" ] || [ -z "$seeds" ]; then
  echo "no tests or seeds in dv/unit/ing/params.mk"
  exit 1
fi

for test in $tests; do
  verilator --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
    -GTEST=$test --top-module gec_ing_tb -Mdir "$out/obj_$test" -o sim \
    "$root/rtl/gec_pkg.sv" "$root/rtl/gec_ing_hq.sv" "$root/rtl/gec_ing_rec.sv" \
    "$root/rtl/gec_ing.sv" "$root/dv/unit/ing/gec_ing_tb.sv" > "$out/build_$test.log" 2>&1 \
    || { echo "build of test $test failed, see $out/build_$test.log"; exit 1; }
  for seed in $seeds; do
    if "$out/obj_$test/sim" +verilator+rand+reset+2 +verilator+seed+$seed \
      > "$out/run_${test}_$seed.log" 2>&1 && grep -q "^PASS" "$out/run_${test}_$seed.log"; then
      echo "test $test seed $seed: pass"
    else
      echo "test $test seed $seed: FAIL, see $out/run_${test}_$seed.log"
      status=1
    fi
  done
done
exit $status
