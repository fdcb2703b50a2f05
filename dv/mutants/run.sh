#!/usr/bin/env bash
# Apply mutants to copies of the RTL and run each one's catching test on the copy.
# Usage: dv/mutants/run.sh ID...
# Prints one line per mutant: KILLED, SURVIVED, BUILD-ERROR, TIMEOUT, CRASH or ERROR.
# Only a failure by the test's own checks or its cycle watchdog is a kill.
# Exit status: 0 when every mutant was killed, 1 otherwise.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
hook=$(make -s --no-print-directory -f tools/tools.mk -f - print-sim <<< 'print-sim: ; @echo $(SIM_RUN)')
timeout_s=${MUTANT_TIMEOUT:-900}
seed_jobs=${MUTANT_SEED_JOBS:-$(nproc)}
[ $# -gt 0 ] || { echo "usage: dv/mutants/run.sh ID..."; exit 2; }

all_killed=1
for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then echo "ERROR $id: not in $table"; all_killed=0; continue; fi
  # Tabs are whitespace to read, which would merge empty fields
  IFS=$'\037' read -r _ file line old new unit test _ <<< "$(tr '\t' '\037' <<< "$row")"
  if [ -z "${test:-}" ]; then echo "ERROR $id: no catching test in the table yet"; all_killed=0; continue; fi

  copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  # The register test reads the software header, so sw/ goes along
  cp -r rtl dv tools sw Makefile "$copy"/

  # Apply the row to the copy, never to the tree. A row whose line is gone
  # leaves the table.
  if ! at=$(python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"); then
    echo "ERROR $id: $file:$line no longer holds the old text, nor does a line near it"
    all_killed=0
    continue
  fi
  where="$file:$line"
  [ "$at" = "$line" ] || where="$file:$line (now line $at)"

  output=$(python3 dv/run_tests.py --hook "$hook" --root "$copy" --list dv/tests.txt \
    --known /dev/null --only "$test" --out "$copy/out" --timeout "$timeout_s" --jobs "$seed_jobs" 2>&1)
  statuses=$(grep -E '^(PASS|FAIL) ' <<< "$output" | awk '{ if ($1 == "PASS") print "PASS"; else print $4 }' | sort -u)
  if grep -qx -e FAIL -e WATCHDOG <<< "$statuses"; then
    verdict=KILLED
  elif grep -qx BUILD-ERROR <<< "$statuses"; then
    verdict=BUILD-ERROR
  elif grep -qx TIMEOUT <<< "$statuses"; then
    verdict=TIMEOUT
  elif grep -qx -e CRASH -e MISSING <<< "$statuses"; then
    verdict=CRASH
  elif [ "$statuses" = PASS ]; then
    verdict=SURVIVED
  else
    verdict=ERROR
  fi
  echo "$verdict $id $unit $where by $test"
  [ "$verdict" = KILLED ] || all_killed=0
done

[ "$all_killed" = 1 ]
