#!/usr/bin/env bash
# Usage: dv/coverage/report.sh STATUS_FILE..., from the repository root after the coverage runs.
set -u

dir=${COV_DIR:-build/coverage}
exclusions=${COV_EXCLUSIONS:-dv/coverage/exclusions.txt}
minimum=${COV_MIN:-90}
failed=0

# RUNS
data=()
builds=()
top_tests=0
for status in "$@"; do
  name=$(basename "$status" .status)
  state=$(cat "$status" 2>/dev/null || echo "fail: no status")
  echo "coverage run $name: $state"
  [ "$state" = pass ] || failed=1
  case $name in
    unit.*) file=$dir/unit/${name#unit.}/coverage.dat build=$dir/unit/${name#unit.} ;;
    top.*) file=$dir/top/${name#top.}.dat top_tests=$((top_tests + 1)) ;;
    tb.*) [ "$state" = pass ] && builds+=("$dir/tb/${name#tb.}") ;;
  esac
  case $name in
    unit.*) [ "$state" = pass ] && builds+=("$build") ;;
    tb.*) continue ;;
  esac
  if [ "$state" = pass ]; then
    [ -s "$file" ] && data+=("$file") || { echo "coverage run $name: no data in $file"; failed=1; }
  fi
done
if [ $top_tests -eq 0 ]; then
  echo "coverage: no top-level test is listed in dv/tests/top_tests.txt"
  failed=1
fi
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: FAIL, no coverage data"
  exit 1
fi

# UNMEASURED FILES
# Verilator records the sources of each build in its dependency file. An rtl/ file that no
# passing build read has no coverage points at all, so it is listed and fails the target.
compiled=$(for build in "${builds[@]}"; do cat "$build"/*__ver.d; done 2>/dev/null \
  | tr ' ' '\n' | grep -E '^rtl/.*\.sv$' | sort -u)
# A file that the exclusions cover from its first line to its last is left out.
whole_file_excluded() {
  [ -f "$exclusions" ] || return 1
  local lines
  lines=$(wc -l <"$1")
  awk -v file="$1" -v lines="$lines" '!/^ *(#|$)/ {
      split($1, place, ":"); split(place[2], range, "-")
      if (place[1] == file && range[1] + 0 == 1 && range[2] + 0 >= lines) found = 1
    } END { exit !found }' "$exclusions"
}
for source in $(find rtl -name '*.sv' | sort); do
  whole_file_excluded "$source" && continue
  if ! grep -qx "$source" <<<"$compiled"; then
    echo "coverage: $source is not measured, no passing test builds it"
    failed=1
  fi
done

# EXCLUSIONS
# One line each: rtl/<file>:<line>[-<line>] and the reason.
if [ -f "$exclusions" ]; then
  bad=$(awk '!/^ *(#|$)/ && (NF < 2 || $1 !~ /^rtl\/.+:[0-9]+(-[0-9]+)?$/)' "$exclusions")
  if [ -n "$bad" ]; then
    echo "coverage: exclusions without a range or a reason:"
    echo "$bad"
    failed=1
  fi
fi

# MERGE
# The hierarchy and the parameter suffix of the module name are dropped, so every instance,
# parameter set and test counts towards the same source line.
verilator_coverage --write "$dir/all.dat" "${data[@]}" || exit 1
awk -v list="$exclusions" '
  BEGIN {
    while ((getline entry < list) > 0) {
      if (entry ~ /^ *(#|$)/) continue
      split(entry, field, /[ \t]+/)
      split(field[1], place, ":")
      split(place[2], range, "-")
      count++
      ex_file[count] = place[1]
      ex_low[count] = range[1] + 0
      ex_high[count] = (range[2] == "" ? range[1] : range[2]) + 0
    }
  }
  NR == 1 { print; next }
  {
    file = ""
    line = 0
    parts = split($0, part, "\001")
    for (i = 2; i <= parts; i++) {
      split(part[i], pair, "\002")
      if (pair[1] == "f") file = pair[2]
      if (pair[1] == "l") line = pair[2] + 0
    }
    if (file !~ /^rtl\//) next
    for (i = 1; i <= count; i++)
      if (file == ex_file[i] && line >= ex_low[i] && line <= ex_high[i]) next
    sub(/\001h\002[^\047]*\047/, "\047")
    if (match($0, /\001page\002[^\001\047]*/)) {
      page = substr($0, RSTART, RLENGTH)
      cut = index(page, "__")
      if (cut) $0 = substr($0, 1, RSTART - 1) substr(page, 1, cut - 1) substr($0, RSTART + RLENGTH)
    }
    print
  }' "$dir/all.dat" >"$dir/rtl_points.dat"
verilator_coverage --write "$dir/rtl.dat" "$dir/rtl_points.dat" || exit 1
verilator_coverage --write-info "$dir/rtl.info" "$dir/rtl.dat" || exit 1
rm -rf "$dir/annotated"
verilator_coverage --annotate "$dir/annotated" --annotate-all --annotate-min 1 "$dir/rtl.dat" >"$dir/annotate.log" || exit 1
verilator_coverage --report summary "$dir/rtl.dat" >"$dir/summary.txt" || exit 1

# FIGURES
figure() {
  awk -v kind="$1" '$1 == kind { s = $0; sub(/.*\(/, "", s); sub(/\).*/, "", s); gsub(/ /, "", s); split(s, n, "/"); print n[1] + 0, n[2] + 0 }' "$dir/summary.txt"
}
for kind in line branch user; do
  read -r hit total <<<"$(figure $kind)"
  hit=${hit:-0}
  total=${total:-0}
  percent=$(awk -v h="$hit" -v t="$total" 'BEGIN { printf "%.1f", t ? 100 * h / t : 0 }')
  echo "coverage $kind on the measured rtl/ files: $percent% ($hit/$total)"
  if [ "$kind" != user ] && { [ "$total" -eq 0 ] || [ $((100 * hit)) -lt $((minimum * total)) ]; }; then
    echo "coverage $kind: below $minimum%"
    failed=1
  fi
  # Every cover point of the test plan must be hit, or be excluded with a reason.
  if [ "$kind" = user ] && { [ "$total" -eq 0 ] || [ "$hit" -lt "$total" ]; }; then
    echo "coverage: $((total - hit)) of $total cover points missed"
    failed=1
  fi
done
# Missed cover points, by source line
for annotated in "$dir"/annotated/*; do
  grep -n '^%.*cover property' "$annotated" | sed "s|^\([0-9]*\):.*|coverage: cover point missed at $(basename "$annotated"):\1|"
done
for annotated in "$dir"/annotated/*; do
  missed=$(grep -c '^%' "$annotated")
  [ "$missed" -eq 0 ] || echo "coverage: $missed lines with uncovered points in $annotated"
done
echo "coverage: annotated sources in $dir/annotated, lcov data in $dir/rtl.info"
[ $failed -eq 0 ] || { echo "coverage: FAIL"; exit 1; }
echo "coverage: PASS"
