#!/usr/bin/env bash
# usage: report.sh COV_DIR MIN EXCLUSIONS DAT...
set -uo pipefail
dir=$1
min=$2
exclusions=$3
shift 3
status=0
mkdir -p "$dir"

# units as in the test plan, one a line: name, then its file patterns. The
# block's file list and the folder of its cover point modules come with it.
units_file=${COV_UNITS_FILE:-dv/cover/units.txt}
filelist=${COV_FILELIST:-rtl/gec.f}
points_dir=${COV_POINTS_DIR:-dv/cover/}
if [ ! -s "$units_file" ] || [ ! -s "$filelist" ]; then
  echo "coverage: $units_file or $filelist is missing"
  exit 1
fi
units=()
while read -r name patterns; do
  [[ -z $name || $name == \#* ]] && continue
  units+=("$name:$patterns")
done <"$units_file"
lcov_opts=(--quiet --rc branch_coverage=1 --ignore-errors unused,empty)

# every run must have left its data
present=()
for dat in "$@"; do
  if [ -s "$dat" ]; then
    present+=("$dat")
  else
    echo "missing coverage data $dat"
    status=1
  fi
done
if [ ${#present[@]} = 0 ]; then
  echo "coverage: no data"
  exit 1
fi

# merge, then keep the rtl
verilator_coverage --write "$dir/merged.dat" "${present[@]}" || exit 1
verilator_coverage --write-info "$dir/merged.info" "$dir/merged.dat" || exit 1
lcov "${lcov_opts[@]}" --extract "$dir/merged.info" 'rtl/*' -o "$dir/rtl.info" >/dev/null || exit 1

# exclusions are applied in the builds, and each needs its reason above it
excluded=$(grep -c '^ *coverage_off' "$exclusions")
unexplained=$(awk '/^ *coverage_off/ && previous !~ /^ *\/\// { count++ } { previous = $0 }
  END { print count + 0 }' "$exclusions")
echo "$excluded exclusions in $exclusions"
if ((unexplained > 0)); then
  echo "$unexplained exclusions without a reason"
  status=1
fi

# every file of the build must have been measured
while read -r file; do
  case $file in
    rtl/*_top.sv | rtl/*_pkg.sv) ;;
    *)
      if ! grep -qx "SF:$file" "$dir/rtl.info"; then
        echo "no coverage data for $file"
        status=1
      fi
      ;;
  esac
done < <(grep -v '^ *$' "$filelist")

# figures of one tracefile: hit lines, lines, hit branches, branches
figures() {
  lcov --rc branch_coverage=1 --ignore-errors unused,empty --summary "$1" 2>&1 | awk '
    /lines\.*:/ { gsub(/[()]/, ""); lh = $3; lf = $5 }
    /branches\.*:/ { gsub(/[()]/, ""); bh = $3; bf = $5 }
    END { print (lh == "" ? 0 : lh), (lf == "" ? 0 : lf), (bh == "" ? 0 : bh), (bf == "" ? 0 : bf) }'
}

# percentage, and whether it meets the minimum
judge() {
  awk -v hit="$1" -v all="$2" -v min="$min" 'BEGIN {
    if (all == 0) { printf "%7s %11s  ", "-", "0 of 0"; exit 0 }
    pct = 100 * hit / all
    printf "%6.1f%% %5d of %-5d", pct, hit, all
    exit (pct + 1e-9 < min) ? 1 : 0 }'
}

printf '%-9s %-22s %-22s\n' unit lines branches
total_patterns=$(grep -v '^ *$' "$filelist" | tr '\n' ' ')
for unit in "${units[@]}" "total:$total_patterns"; do
  name=${unit%%:*}
  read -r -a patterns <<<"${unit#*:}"
  lcov "${lcov_opts[@]}" --extract "$dir/rtl.info" "${patterns[@]}" -o "$dir/unit_$name.info" \
    >/dev/null 2>&1
  if [ ! -s "$dir/unit_$name.info" ]; then
    # declarations and instances only, which line coverage does not count
    if [[ $name == *_top || $name == *_pkg ]]; then
      printf '%-9s no statements to cover\n' "$name"
    else
      printf '%-9s no data\n' "$name"
      status=1
    fi
    continue
  fi
  read -r lh lf bh bf < <(figures "$dir/unit_$name.info")
  line_text=$(judge "$lh" "$lf")
  line_ok=$?
  branch_text=$(judge "$bh" "$bf")
  branch_ok=$?
  verdict=""
  if ((line_ok != 0 || branch_ok != 0)); then
    verdict="  below ${min}%"
    status=1
  fi
  printf '%-9s %s  %s%s\n' "$name" "$line_text" "$branch_text" "$verdict"
done

# cover points of the bind modules, summed over instances
echo
echo "cover points"
python3 - "$dir/merged.dat" "$points_dir" <<'EOF'
import re, sys
counts = {}
for line in open(sys.argv[1], encoding="latin-1"):
    match = re.match(r"C '(.*)' (\d+)$", line.strip())
    if not match:
        continue
    keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    if keys.get("t") != "user" or not keys.get("f", "").startswith(sys.argv[2]):
        continue
    name = keys["f"].split("/")[-1].replace(".sv", "") + "." + keys.get("o", "?")
    counts[name] = counts.get(name, 0) + int(match.group(2))
hit = sum(1 for count in counts.values() if count)
for name in sorted(counts):
    state = f"hit {counts[name]}" if counts[name] else "MISSED"
    print(f"  {name:48} {state}")
print(f"{hit} of {len(counts)} cover points hit")
if not counts:
    sys.exit(1)
EOF
[ $? = 0 ] || status=1

genhtml "${lcov_opts[@]}" --branch-coverage -o "$dir/html" "$dir/rtl.info" >/dev/null 2>&1 \
  || echo "genhtml failed, no html report"
echo "html report in $dir/html/index.html"

if ((status != 0)); then
  echo "coverage FAILED"
else
  echo "coverage passed"
fi
exit $status
