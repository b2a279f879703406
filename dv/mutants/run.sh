#!/bin/bash
# Runs the mutants of mutants.tsv, each on its own copy of rtl/ and dv/ under build/mut/<id>.
# Usage: run.sh [--report] [id ...]   (no id: every row, --report: results of the last run)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mut
limit=${MUT_TIMEOUT:-1800}
jobs=${MUT_JOBS:-$(($(nproc) > 3 ? $(nproc) - 2 : 1))}

field() { awk -F'\t' -v id="$1" -v col="$2" 'NR > 1 && $1 == id { print $col }' "$table"; }

copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$1/"
}

# test in a copy, status on stdout: pass, fail, timeout or build
run_test() {
  local dir=$1 test=$2 rc
  (cd "$dir" && timeout "$limit" bash -c "$test") >"$dir/test.log" 2>&1
  rc=$?
  if ((rc == 0)); then
    echo pass
  elif ((rc == 124)); then
    echo timeout
  elif grep -qE 'Exiting due to|build of test .* failed|\*\*\* \[.*/(V[^/]*|sim)\] Error' "$dir/test.log"; then
    echo build
  else
    echo fail
  fi
}

# one unmutated copy per distinct test
refdir() { echo "$out/ref/$(echo "$1" | md5sum | cut -c1-12)"; }

baseline() {
  local test=$1 dir
  dir=$(refdir "$test")
  copy "$dir"
  echo "$test" >"$dir/test"
  run_test "$dir" "$test" >"$dir/result"
}

mutant() {
  local id=$1 file old new test dir module status
  file=$(field "$id" 2)
  old=$(field "$id" 5)
  new=$(field "$id" 6)
  test=$(field "$id" 7)
  dir=$out/$id
  copy "$dir"

  # apply to the copy only
  if ! OLD=$old NEW=$new python3 - "$dir/$file" <<'EOF'; then
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
hits = [n for n, line in enumerate(lines) if line.strip() == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit(1)
line = lines[hits[0]]
lines[hits[0]] = line[:len(line) - len(line.lstrip())] + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
EOF
    echo gone >"$dir/result"
    return
  fi

  module=$(basename "$file" .sv)
  if ! (cd "$dir" && verilator --lint-only -Wno-fatal --top-module "$module" \
    rtl/gec_pkg.sv rtl/gec_pss_pkg.sv "$file" -y rtl) >"$dir/lint.log" 2>&1; then
    echo build >"$dir/result"
    return
  fi
  status=$(run_test "$dir" "$test")
  echo "$status" >"$dir/result"
}

if [[ ${1:-} == --base ]]; then
  baseline "$(cat "$2")"
  exit 0
elif [[ ${1:-} == --row ]]; then
  mutant "$2"
  exit 0
fi

report=0
if [[ ${1:-} == --report ]]; then
  report=1
  shift
fi
ids=("$@")
if ((${#ids[@]} == 0)); then
  mapfile -t ids < <(awk -F'\t' 'NR > 1 { print $1 }' "$table")
fi

# baselines and mutants side by side
mapfile -t tests < <(for id in "${ids[@]}"; do field "$id" 7; done | sort -u)
if ((report == 0)); then
  mkdir -p "$out/ref"
  {
    for test in "${tests[@]}"; do
      echo "$test" >"$(refdir "$test").test"
      echo "--base $(refdir "$test").test"
    done
    for id in "${ids[@]}"; do echo "--row $id"; done
  } | xargs -P "$jobs" -L 1 "$0"
fi

# a kill counts only where the unmutated copy passes the same test
passed=0
failed=0
bad=0
waived=0
for test in "${tests[@]}"; do
  if [[ $(cat "$(refdir "$test")/result" 2>/dev/null) != pass ]]; then
    echo "BASE FAIL  $test, log $(refdir "$test")/test.log"
  fi
done
for id in "${ids[@]}"; do
  test=$(field "$id" 7)
  waiver=$(field "$id" 9)
  result=$(cat "$out/$id/result" 2>/dev/null || echo missing)
  if [[ $result == fail && $(cat "$(refdir "$test")/result" 2>/dev/null) != pass ]]; then
    result="no baseline"
  fi
  case $result in
    fail) label="KILLED" ;;
    pass) label="SURVIVED" ;;
    build) label="NO BUILD" ;;
    gone) label="LINE GONE" ;;
    timeout) label="TIMEOUT" ;;
    *) label=${result^^} ;;
  esac
  if [[ $result == fail ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if [[ $result == pass && $waiver == equivalent* ]]; then
      label="EQUIVALENT"
    elif [[ $result == pass && -n $waiver ]]; then
      label="WAIVED"
      waived=$((waived + 1))
    else
      bad=$((bad + 1))
    fi
  fi
  printf '%-10s %s %s:%s %s\n' "$label" "$id" "$(field "$id" 2)" "$(field "$id" 3)" "$test"
done
if ((failed > bad)); then
  echo "$((failed - bad)) survivors waived or equivalent, as listed in the table"
fi
echo "$passed passed, $bad failed"
if ((waived > 2)); then
  echo "$waived rows are waived, at most two may be"
  bad=$((bad + 1))
fi
((bad == 0))
