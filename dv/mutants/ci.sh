#!/usr/bin/env bash
# Run the mutants of every unit that has joined mutation testing.
# A unit joins by a line in joined_units.txt once its own tests pass.
# Waived survivors stand in waivers.txt, an id and a reason a line.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
joined=dv/mutants/joined_units.txt
waivers=dv/mutants/waivers.txt

units=$(grep -v -e '^#' -e '^\s*$' "$joined" 2> /dev/null | awk '{ print $1 }')
ids=""
if [ -n "$units" ] && [ -f "$table" ]; then
  ids=$(awk -F'\t' 'NR == FNR { unit[$1] = 1; next } $1 ~ /^M[0-9]+$/ && ($6 in unit) { print $1 }' \
    <(echo "$units") "$table")
fi
if [ -z "$ids" ]; then
  echo "mutants: no unit has joined yet"
  exit 0
fi

# One row per job, its seeds one after another
jobs=${MUTANT_JOBS:-$(nproc)}
# shellcheck disable=SC2086
results=$(printf '%s\n' $ids | MUTANT_SEED_JOBS=1 xargs -P "$jobs" -n 1 dv/mutants/run.sh | sort -k 2,2)
echo "$results"
failed=0
while read -r verdict id _; do
  [ "$verdict" = KILLED ] && continue
  if [ -f "$waivers" ] && awk -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
    echo "waived $id: $(awk -v id="$id" '$1 == id { $1 = ""; print }' "$waivers")"
    continue
  fi
  failed=$((failed + 1))
done <<< "$results"
echo "mutants: $(grep -c '^KILLED' <<< "$results") killed, $failed not killed and not waived"
[ "$failed" -eq 0 ]
