#!/usr/bin/env bash
# Model-check the event protocol models with rumur
set -u

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
build="$root/build/protocol"
time_limit=300
models="gld_events gld_bind_pipeline"

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "run_models: $tool not found; install rumur and a C compiler" >&2
    exit 1
  fi
done

mkdir -p "$build"
status=0

for model in $models; do
  source_file="$root/dv/protocol/$model.m"
  verifier="$build/$model"
  log="$build/$model.log"

  # generate and compile
  if ! rumur --quiet --deadlock-detection stuck --set-capacity 1073741824 --pack-state off \
      --output "$verifier.c" "$source_file" >"$log" 2>&1; then
    echo "$model: FAIL, rumur could not generate the verifier (see $log)"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -pthread -o "$verifier" "$verifier.c" >>"$log" 2>&1; then
    echo "$model: FAIL, the verifier did not compile (see $log)"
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
    echo "$model: FAIL, not finished within $time_limit s (see $log)"
    status=1
  elif [ "$result" -ne 0 ] || ! grep -q 'No error found' "$log" || [ -z "$states" ]; then
    reason=$(grep -A2 'error trace for the error' "$log" | sed -n 3p | sed 's/^[[:space:]]*//')
    echo "$model: FAIL, ${reason:-verifier exit status $result} (see $log)"
    status=1
  else
    echo "$model: pass, $states states in $elapsed s"
  fi
done

exit "$status"
