#!/usr/bin/env bash
# Run the mutants of every unit that has joined mutation testing.
# A unit joins by a line in joined_units.txt once its own tests pass.
# Waived survivors stand in waivers.txt, an id and a reason a line. A survivor
# listed in equivalent.txt passes only if its equivalence proofs pass in this run.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
joined=dv/mutants/joined_units.txt
waivers=dv/mutants/waivers.txt
proofs=dv/mutants/equivalent.txt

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
waived=0
to_prove=""
while read -r verdict id _; do
  [ "$verdict" = KILLED ] && continue
  if [ -f "$waivers" ] && awk -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
    echo "waived $id: $(awk -v id="$id" '$1 == id { $1 = ""; print }' "$waivers")"
    waived=$((waived + 1))
    continue
  fi
  if [ "$verdict" = SURVIVED ] && grep -v '^#' "$proofs" 2> /dev/null | awk -v id="$id" '$1 == id { found = 1 } END { exit !found }'; then
    to_prove="$to_prove $id"
    continue
  fi
  failed=$((failed + 1))
done <<< "$results"

# Proofs of the survivors, one row per job
proved=0
if [ -n "$to_prove" ]; then
  start=$(date +%s)
  # shellcheck disable=SC2086
  proof_results=$(printf '%s\n' $to_prove | xargs -P "$jobs" -n 1 sh -c 'dv/mutants/prove.sh "$1" || echo "FAILED $1"' prove | sort -k 2,2)
  echo "$proof_results"
  for id in $to_prove; do
    if grep -q "^PROVED $id " <<< "$proof_results" && ! grep -qx "FAILED $id" <<< "$proof_results"; then
      proved=$((proved + 1))
    else
      failed=$((failed + 1))
    fi
  done
  echo "mutants: proofs took $(($(date +%s) - start)) s"
fi
echo "mutants: $(grep -c '^KILLED' <<< "$results") killed, $proved proved equivalent, $waived waived, $failed not killed and not accepted"
[ "$failed" -eq 0 ]
