#!/usr/bin/env bash
# usage: run.sh TB_DIR JOBS TIMEOUT name:build:seed[:+ARG...] ...
set -u

known_list=dv/pss/known_issues.txt

if [ "$1" = --one ]; then
  tb_dir=$2
  timeout_s=$3
  IFS=: read -r name build seed args <<<"$4"
  log=$tb_dir/logs/$name-$build-$seed.log
  ok=0
  if [ ! -x "$tb_dir/$build/Vgec_pss_tb" ]; then
    echo "build $build failed, see $tb_dir/build_$build.log" >"$log"
  elif [ "$name" = std_payloads ] && [ ! -s "$tb_dir/std/pss_std.txt" ]; then
    { echo "no standard payload cases, see $tb_dir/logs/gen_std.log"; cat "$tb_dir/logs/gen_std.log" 2>/dev/null; } >"$log"
  elif timeout "$timeout_s" "$tb_dir/$build/Vgec_pss_tb" +TEST="$name" +SEED="$seed" \
      +STD_FILE="$tb_dir/std/pss_std.txt" ${args//:/ } +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +verilator+error+limit+1000000 >"$log" 2>&1 &&
      grep -q "^TEST $name PASS" "$log" && ! grep -q "%Error" "$log"; then
    ok=1
  fi
  echo $ok >"$tb_dir/logs/$name-$build-$seed.res"
  exit 0
fi

tb_dir=$1
jobs=$2
timeout_s=$3
shift 3
mkdir -p "$tb_dir/logs"
for t in "$@"; do
  IFS=: read -r name build seed _ <<<"$t"
  rm -f "$tb_dir/logs/$name-$build-$seed.res"
done
printf '%s\n' "$@" | xargs -P "$jobs" -I{} "$0" --one "$tb_dir" "$timeout_s" {}

pass=0
fail=0
known=0
for t in "$@"; do
  IFS=: read -r name build seed _ <<<"$t"
  log=$tb_dir/logs/$name-$build-$seed.log
  if [ "$(cat "$tb_dir/logs/$name-$build-$seed.res" 2>/dev/null)" = 1 ]; then
    pass=$((pass + 1))
    echo "PASS  $name ($build, seed $seed)"
  elif grep -Eq "^$name(:$build)? " "$known_list" 2>/dev/null; then
    known=$((known + 1))
    echo "KNOWN $name ($build, seed $seed) failed, listed in $known_list, log $log"
  else
    fail=$((fail + 1))
    echo "FAIL  $name ($build, seed $seed), log $log"
  fi
done
for t in "$@"; do
  IFS=: read -r name build seed _ <<<"$t"
  grep -h -E "^($name|[a-z0-9_]+): " "$tb_dir/logs/$name-$build-$seed.log" 2>/dev/null | grep -v "^ERROR" | sort -u
done
[ $known = 0 ] || echo "$known known issues failed as listed"
echo "$pass passed, $fail failed"
[ $fail = 0 ]
