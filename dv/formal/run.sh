#!/usr/bin/env bash
# Run every proof in this folder in parallel and fail on any result but PASS.
# Usage: dv/formal/run.sh OUTDIR JOBS [KNOWN_FAILURES]
set -uo pipefail
out_dir=$1 jobs=$2 known=${3:-}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)

prove() {
  local sby=$1 out_dir=$2 name start status
  name=$(basename "$sby" .sby)
  start=$SECONDS
  (cd "$(dirname "$sby")" && sby -f -d "$out_dir/$name" "$(basename "$sby")") > "$out_dir/$name.log" 2>&1
  status=$(cat "$out_dir/$name/status" 2>/dev/null | awk '{print $1}')

  # A model without properties passes vacuously, so it counts as a failure
  local mode kind
  mode=$(awk '$1 == "mode" {print $2}' "$sby")
  kind='$assert'
  [ "$mode" = "cover" ] && kind='$cover'
  if [ "$status" = "PASS" ] && ! grep -qF "cell $kind " "$out_dir/$name/model/design_prep.il" 2>/dev/null; then
    status="NO-PROPERTIES"
  fi
  echo "$name ${status:-ERROR} $((SECONDS - start))" > "$out_dir/$name.result"
}
export -f prove

# Longest proofs first, by the times of the last run in this folder. A proof without a time
# goes first.
order=$(for sby in "$here"/*.sby; do
  name=$(basename "$sby" .sby)
  seconds=$(awk '{ print $3 }' "$out_dir/$name.result" 2> /dev/null)
  echo "${seconds:-999999} $sby"
  rm -f "$out_dir/$name.result"
done | sort -s -k 1,1nr | cut -d ' ' -f 2-)

start=$SECONDS
xargs -P "$jobs" -I{} bash -c 'prove "$1" "$2"' _ {} "$out_dir" <<< "$order"

failed=0 passed=0
for sby in "$here"/*.sby; do
  name=$(basename "$sby" .sby)
  read -r _ status seconds < "$out_dir/$name.result" || status=ERROR
  mode=$(awk '$1 == "mode" {print $2}' "$sby")
  depth=$(awk '$1 == "depth" {print $2}' "$sby")
  scope="unbounded"
  [ "$mode" = "bmc" ] && scope="bounded, depth ${depth:-20}"
  [ "$mode" = "cover" ] && scope="depth ${depth:-20}"
  reason=""
  [ -n "$known" ] && [ -f "$known" ] && reason=$(awk -v n="$name" '$1 == n {$1 = ""; print substr($0, 2)}' "$known")
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
    echo "PASS $name ($mode, $scope) in ${seconds} s"
    [ -n "$reason" ] && echo "NOTE $name passes but is listed as a known failure: take it off the list"
  elif [ -n "$reason" ]; then
    echo "KNOWN-FAIL $name: $status ($mode, $scope); known: $reason [$out_dir/$name.log]"
  else
    failed=$((failed + 1))
    echo "FAIL $name: ${status:-ERROR} ($mode, $scope) [$out_dir/$name.log]"
  fi
done
echo "formal: wall time $((SECONDS - start)) s on $jobs jobs"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
