#!/usr/bin/env bash
# Model-check the event protocol models with rumur
set -u

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
build="$root/build/protocol"
time_limit=300

# Each run is a model and the constants it overrides. The models as written
# check two uplinks. The single-uplink runs keep the reset map and take no uplink
# action, and add the chip faults (cycle model) or a third trigger (message model).
runs=(
  "gld_events"
  "gld_events_single gld_events TRIGGERS=3 SPECIALS=1 UPLINK_ACTIONS=0"
  "gld_bind_pipeline"
  "gld_bind_pipeline_single gld_bind_pipeline FAULTS=1 UPLINK_ACTIONS=0"
)

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "run_models: $tool not found; install rumur and a C compiler" >&2
    exit 1
  fi
done

mkdir -p "$build"
status=0

for run in "${runs[@]}"; do
  read -r name model overrides <<<"$run"
  model=${model:-$name}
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
      --output "$verifier.c" "$source_file" >>"$log" 2>&1; then
    echo "$name: FAIL, rumur could not generate the verifier (see $log)"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -pthread -o "$verifier" "$verifier.c" >>"$log" 2>&1; then
    echo "$name: FAIL, the verifier did not compile (see $log)"
    status=1
    continue
  fi

  # check
  start=$(date +%s)
  timeout "$time_limit" "$verifier" >>"$log" 2>&1
  result=$?
  elapsed=$(( $(date +%s) - start ))

  states=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | awk '{print $1}')
  if [ "$result" -eq 124 ]; then
    echo "$name: FAIL, not finished within $time_limit s (see $log)"
    status=1
  elif [ "$result" -ne 0 ] || ! grep -q 'No error found' "$log" || [ -z "$states" ]; then
    reason=$(grep -A2 'error trace for the error' "$log" | sed -n 3p | sed 's/^[[:space:]]*//')
    echo "$name: FAIL, ${reason:-verifier exit status $result} (see $log)"
    status=1
  else
    echo "$name: pass, $states states in $elapsed s"
  fi
done

exit "$status"
