#!/usr/bin/env bash
# Usage: dv/mutants/run.sh ID, from the repository root.
set -u

id=${1:?usage: dv/mutants/run.sh ID}
table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
out=${MUTANTS_DIR:-build/mutants}
jobs=${JOBS:-4}
limit=${MUTANT_TIMEOUT:-3600}
root=$(pwd)
copy=$out/$id
log=$out/$id.log
result=$out/$id.result

# Exit status: 0 killed or proved equivalent, 1 survived, 2 row to drop, 3 error
verdict() {
  printf '%s\t%s\t%s\n' "$id" "$1" "$2" | tee "$result"
  for step in "$copy"/build/*/*/build.log "$copy"/build/*/*/run.log "$copy"/build/top/*.log; do
    [ -f "$step" ] && { echo "== ${step#"$copy"/}"; cat "$step"; } >>"$log"
  done
  [ -n "${MUTANTS_KEEP:-}" ] || rm -rf "$copy"
  case $1 in
    KILLED | EQUIVALENT) exit 0 ;;
    SURVIVED) exit 1 ;;
    NOBUILD | GONE) exit 2 ;;
    *) exit 3 ;;
  esac
}

mkdir -p "$out"
rm -f "$result"
: >"$log"
row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 != "id" && $1 == id' "$table")
[ -n "$row" ] || verdict ERROR "no row $id in $table"
IFS=$'\t' read -r _ file line old new class test <<<"$row"

# COPY OF THE TREE
rm -rf "$copy"
mkdir -p "$copy"
tar -C "$root" --exclude=./.git --exclude=./build --exclude="./$out" -cf - . | tar -C "$copy" -xf - \
  || verdict ERROR "could not copy the tree"
[ -f "$copy/$file" ] || verdict GONE "$file no longer exists"

# APPLY
# The line is found by its text: at its recorded number, else at the nearest line that
# holds exactly the same text, since edits above it move it.
found=$(OLD=$old awk -v want="$line" '
  { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
  text == ENVIRON["OLD"] {
    distance = (NR > want) ? NR - want : want - NR
    if (best == "" || distance < best_distance) { best = NR; best_distance = distance }
    count++
  }
  END { if (best != "") print best, count }' "$copy/$file")
[ -n "$found" ] || verdict GONE "$file:$line no longer holds the old text"
read -r found matches <<<"$found"
OLD=$old NEW=$new awk -v at="$found" '
  NR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
  { print }' "$copy/$file" >"$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
cmp -s "$root/$file" "$copy/$file" && verdict ERROR "mutation left $file unchanged"
where="$file:$found"
[ "$found" = "$line" ] || where="$where (drawn at $line, nearest of $matches lines with its text)"

# EQUIVALENCE
# A row whose test is eqy is proved equal to the unmutated design instead of being
# tested. Its configuration, dv/mutants/eqy/ID.eqy, reads the unmutated file from gold/.
if [ "$test" = eqy ]; then
  config=dv/mutants/eqy/$id.eqy
  [ -f "$copy/$config" ] || verdict ERROR "no equivalence configuration $config"
  command -v eqy >/dev/null || verdict ERROR "eqy is not installed"
  mkdir -p "$copy/gold/$(dirname "$file")"
  cp "$root/$file" "$copy/gold/$file"
  (cd "$copy" && timeout "$limit" eqy -f -j "$jobs" -d build/eqy "$config") >>"$log" 2>&1
  status=$?
  [ $status -eq 124 ] && verdict ERROR "$where: equivalence proof timed out after ${limit}s"
  [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$log" \
    && verdict EQUIVALENT "$where: proved equal by $config"
  grep -q "Could not prove equivalence" "$log" && verdict SURVIVED "$where: equivalence not proved (see $log)"
  verdict ERROR "$where: eqy stopped with status $status (see $log)"
fi

# TEST
built_with_error() {
  # Only an error reported in the mutated file makes the copy NOBUILD.
  grep -q "%Error.*$file" "$1" 2>/dev/null
}

case $test in
  top.*) TOP_TEST=${test#top.}; test=top ;;
esac

if [ "$test" = top ]; then
  list=$copy/dv/tests/top_tests.txt
  [ -f "$copy/dv/tb/tb.f" ] || verdict ERROR "no top-level testbench (dv/tb/tb.f)"
  tests=$(grep -v -e '^ *#' -e '^ *$' -e '^known-fail ' "$list" 2>/dev/null)
  [ -n "${TOP_TEST:-}" ] && tests=$(awk -v name="$TOP_TEST" '$1 == name' <<<"$tests")
  [ -n "$tests" ] || verdict ERROR "no top-level test${TOP_TEST:+ $TOP_TEST} in dv/tests/top_tests.txt"
  for build in $(awk '{ print $2 }' <<<"$tests" | sort -u); do
    if ! timeout "$limit" make -C "$copy" BUILD=build COVERAGE=0 JOBS="$jobs" "build/tb/$build/Vtb_top" >>"$log" 2>&1; then
      built_with_error "$copy/build/tb/$build/build.log" && verdict NOBUILD "$where: $(grep -m1 %Error "$copy/build/tb/$build/build.log")"
      verdict ERROR "top-level build $build failed outside $file (see $log)"
    fi
  done
  target=top
  [ -n "${TOP_TEST:-}" ] && target=build/top/pass.$TOP_TEST
  timeout "$limit" make -C "$copy" BUILD=build COVERAGE=0 JOBS="$jobs" "$target" >>"$log" 2>&1
  status=$?
  [ $status -eq 0 ] && verdict SURVIVED "$where: top-level tests pass"
  [ $status -eq 124 ] && verdict KILLED "$where: timed out after ${limit}s"
  for name in $(awk '{ print $1 }' <<<"$tests"); do
    detail=$(grep -m1 -E '%Error|%Fatal' "$copy/build/top/$name.log" 2>/dev/null) && break
  done
  verdict KILLED "$where: ${detail:+$name: }${detail:-a top-level test failed, see $log}"
fi

[ -f "$copy/dv/unit/$test/tb.f" ] || verdict ERROR "no unit test dv/unit/$test"
timeout "$limit" make -C "$copy" BUILD=build COVERAGE=0 JOBS="$jobs" "build/unit/pass.$test" >>"$log" 2>&1
status=$?
run_log=$copy/build/unit/$test/run.log
[ $status -eq 0 ] && verdict SURVIVED "$where: tb_$test passes"
if [ ! -x "$copy/build/unit/$test/Vtb_$test" ]; then
  [ $status -eq 124 ] && verdict ERROR "build of tb_$test timed out after ${limit}s"
  built_with_error "$copy/build/unit/$test/build.log" \
    && verdict NOBUILD "$where: $(grep -m1 %Error "$copy/build/unit/$test/build.log")"
  verdict ERROR "tb_$test failed to build outside $file (see $log)"
fi
[ $status -eq 124 ] && verdict KILLED "$where: timed out after ${limit}s"
verdict KILLED "$where: $(grep -m1 -E '%Error|%Fatal|%Warning.*[Aa]ssert|no PASS' "$run_log" 2>/dev/null || echo "tb_$test failed")"
