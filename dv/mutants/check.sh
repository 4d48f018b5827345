#!/usr/bin/env bash
# Usage: dv/mutants/check.sh ID..., after run.sh has run each ID.
set -u

out=${MUTANTS_DIR:-build/mutants}
table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
waived=${MUTANTS_WAIVED:-dv/mutants/waived.txt}
max_waived=2
failed=0
killed=0
equivalent=0

rows=$(awk -F'\t' '!/^#/ && $1 != "id"' "$table" | wc -l)
if [ $# -eq 0 ]; then
  echo "mutants: none of the $rows rows is enabled (dv/mutants/enabled.txt), so nothing ran"
  exit 1
fi

# WAIVERS
waivers=$(grep -v '^ *\(#\|$\)' "$waived" 2>/dev/null)
count=$(printf '%s' "$waivers" | grep -c .)
if [ "$count" -gt $max_waived ]; then
  echo "mutants: $count waivers, at most $max_waived are allowed"
  failed=1
fi
while read -r wid reason; do
  [ -n "$wid" ] || continue
  [ -n "$reason" ] || { echo "mutants: waiver of $wid has no reason"; failed=1; }
  awk -F'\t' -v id="$wid" '!/^#/ && $1 != "id" && $1 == id { found = 1 } END { exit !found }' "$table" \
    || { echo "mutants: waiver of $wid names no row"; failed=1; }
done <<<"$waivers"

# RESULTS
for id in "$@"; do
  if [ ! -f "$out/$id.result" ]; then
    printf '%s\tERROR\tno result\n' "$id"
    failed=1
    continue
  fi
  IFS=$'\t' read -r _ verdict detail <"$out/$id.result"
  case $verdict in
    KILLED)
      killed=$((killed + 1))
      ;;
    EQUIVALENT)
      equivalent=$((equivalent + 1))
      ;;
    SURVIVED)
      if printf '%s\n' "$waivers" | grep -q "^$id[[:space:]]"; then
        verdict="SURVIVED (waived)"
      else
        failed=1
      fi
      ;;
    NOBUILD | GONE)
      detail="$detail; drop the row with dv/mutants/draw.py --drop $id"
      failed=1
      ;;
    *)
      failed=1
      ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$detail"
done

echo "mutants: $killed of $# enabled rows killed, $equivalent proved equivalent ($rows rows in the table)"
[ $failed -eq 0 ] || { echo "mutants: FAIL"; exit 1; }
echo "mutants: PASS"
