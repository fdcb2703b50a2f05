#!/usr/bin/env bash
# Model-check the event protocol models with rumur
set -u

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
build="$root/build/protocol"

# Verifier threads. Zero lets rumur take every hardware thread of the machine,
# which ignores the cores the run is pinned to.
threads=${MODEL_THREADS:-0}
if ! [[ "$threads" =~ ^[0-9]+$ ]]; then
  echo "FAIL: MODEL_THREADS must be a number, not '$threads'"
  exit 1
fi

# Each run is a name, its model, its time limit in seconds and the constants
# it overrides. The limits and the reasons for each run's sizes are in the
# protocol model document. A run that hits its limit fails.
runs=(
  "gld_events gld_events 520 FAULTS=0 MAX_REGIONS=1"
  "gld_events_faults gld_events 150 SPECIALS=1 UPLINK_ACTIONS=0"
  "gld_events_full gld_events 150 ENTRIES=1 FAULTS=0 MAX_REGIONS=1"
  "gld_bind_pipeline gld_bind_pipeline 380 GOOD_REGIONS=0 MAX_REGIONS=1 FIFO_DEPTH=1"
  "gld_bind_pipeline_faults gld_bind_pipeline 520 FAULTS=1 UPLINK_ACTIONS=0 GOOD_REGIONS=0 MAX_REGIONS=1"
)

# named runs only, for example: run_models.sh gld_events_full
if [ "$#" -gt 0 ]; then
  selected=()
  for name in "$@"; do
    found=0
    for run in "${runs[@]}"; do
      if [ "${run%% *}" = "$name" ]; then
        selected+=("$run")
        found=1
      fi
    done
    if [ "$found" -eq 0 ]; then
      echo "$name: FAIL, no such run"
      exit 1
    fi
  done
  runs=("${selected[@]}")
fi

missing=0
if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL: rumur is not installed, so no model was checked (apt-get install rumur)"
  missing=1
fi
for tool in cc timeout stdbuf; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool is not installed, so no model was checked"
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  exit 1
fi

mkdir -p "$build"
status=0
total=0

for run in "${runs[@]}"; do
  read -r name model limit overrides <<<"$run"
  source_file="$build/$name.m"
  verifier="$build/$name"
  log="$build/$name.log"
  : >"$log"

  # constants of this run
  cp "$root/dv/protocol/$model.m" "$source_file"
  for setting in ${overrides:-}; do
    constant=${setting%%=*}
    value=${setting#*=}
    if ! grep -Eq "^  $constant: [0-9]+;" "$source_file"; then
      echo "$name: FAIL, constant $constant not found in $model.m"
      status=1
      continue 2
    fi
    sed -Ei "s/^  $constant: [0-9]+;/  $constant: $value;/" "$source_file"
  done

  # generate and compile
  if ! rumur --quiet --deadlock-detection stuck --set-capacity 1073741824 --pack-state off \
      --threads "$threads" --output "$verifier.c" "$source_file" >>"$log" 2>&1; then
    echo "$name: FAIL, rumur could not generate the verifier (see $log)"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -pthread -o "$verifier" "$verifier.c" >>"$log" 2>&1; then
    echo "$name: FAIL, the verifier did not compile (see $log)"
    status=1
    continue
  fi

  # check, with the progress lines flushed so that a run stopped at its limit
  # still shows how far it got
  start=$(date +%s)
  timeout "$limit" stdbuf -oL "$verifier" >>"$log" 2>&1
  result=$?
  elapsed=$(( $(date +%s) - start ))
  total=$(( total + elapsed ))

  states=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | awk '{print $1}')
  if [ "$result" -eq 124 ]; then
    echo "$name: FAIL, not finished within its limit of $limit s (see $log)"
    status=1
  elif [ "$result" -ne 0 ] || ! grep -q 'No error found' "$log" || [ -z "$states" ]; then
    reason=$(grep -A2 'error trace for the error' "$log" | sed -n 3p | sed 's/^[[:space:]]*//')
    echo "$name: FAIL, ${reason:-verifier exit status $result} (see $log)"
    status=1
  else
    echo "$name: pass, $states states in $elapsed s (limit $limit s)"
  fi
done

echo "model checking took $total s with $threads verifier threads (0 is all), load average $(cut -d' ' -f1-3 /proc/loadavg)"
exit "$status"
