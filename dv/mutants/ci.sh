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
  ids=$(awk -F'\t' 'NR == FNR { unit[$1] = 1; next } $1 ~ /^M[0-9]+$/ && ($6 in unit) { print $1, $7 }' \
    <(echo "$units") "$table")
fi

# Longest rows first, by the simulator times of their test's seeds, which run one after another.
# A row whose test has no time goes first.
if [ -n "$ids" ]; then
  ids=$(awk -v times=dv/run_times.txt '
    BEGIN { while ((getline line < times) > 0) { split(line, f); if (f[1] !~ /^#/ && f[3] != "-") total[f[1]] += f[3] } }
    { print (($2 in total) ? total[$2] : 1e9), $1 }' <<< "$ids" | sort -s -k 1,1gr | awk '{ print $2 }')
fi
if [ -z "$ids" ]; then
  echo "mutants: no unit has joined yet"
  exit 0
fi

jobs=${MUTANT_JOBS:-$(nproc)}

# The proofs of rows listed as equivalent start beside the mutant runs, to save their time. A
# proof counts only for a row that survives its test in this run.
listed=$(grep -v '^#' "$proofs" 2> /dev/null | awk '{ print $1 }' | sort -u)
proof_ids=$(for id in $ids; do grep -qx "$id" <<< "$listed" && echo "$id"; done)
proof_log=$(mktemp)
if [ -n "$proof_ids" ]; then
  {
    start=$(date +%s)
    # shellcheck disable=SC2086
    printf '%s\n' $proof_ids | xargs -P "$jobs" -n 1 sh -c 'dv/mutants/prove.sh "$1" || echo "FAILED $1"' prove
    echo "TOOK $(($(date +%s) - start))"
  } > "$proof_log" &
  proof_pid=$!
fi

# One row per job, its seeds one after another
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

# Proofs of the survivors
[ -n "$proof_ids" ] && wait "$proof_pid"
proved=0
if [ -n "$to_prove" ]; then
  proof_results=$(grep -v '^TOOK ' "$proof_log" | sort -k 2,2)
  for id in $to_prove; do
    grep -E "^[A-Z-]+ $id( |$)" <<< "$proof_results"
    if grep -q "^PROVED $id " <<< "$proof_results" && ! grep -qx "FAILED $id" <<< "$proof_results"; then
      proved=$((proved + 1))
    else
      failed=$((failed + 1))
    fi
  done
  echo "mutants: proofs took $(awk '$1 == "TOOK" { print $2 }' "$proof_log") s, beside the mutant runs"
fi
rm -f "$proof_log"
echo "mutants: $(grep -c '^KILLED' <<< "$results") killed, $proved proved equivalent, $waived waived, $failed not killed and not accepted"
[ "$failed" -eq 0 ]
