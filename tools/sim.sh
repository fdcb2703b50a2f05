#!/usr/bin/env bash
# Simulator hook: build and run one test on Poppy.
# Usage: tools/sim.sh OUTDIR FILELIST TOP SEED "PLUSARGS" "C_SOURCES" ["OPTIONS"]
# OPTIONS: random_init=MODULE starts every instance of MODULE from random two-state values.
# SIM_BUILD_THREADS sets --build-threads (default 1).
# Exit status: 0 run ended with status 0, 3 the build failed, else the run's own status.
set -u
out_dir=$1 file_list=$2 top=$3 seed=$4 plusargs=${5:-} c_sources=${6:-} options=${7:-}

start_state=""
for option in $options; do
  case $option in
    random_init=*) start_state="--two-state=random:$seed --two-state-module ${option#random_init=}" ;;
    *) echo "SIM-HOOK: unknown option $option"; exit 3 ;;
  esac
done
mkdir -p "$out_dir/tmp"

# One build and output thread per run. The runners already keep every core busy, and the extra
# threads of the default only add processor time. Raise it for a single run by hand.
build_threads=${SIM_BUILD_THREADS:-1}

# Each run compiles its C sources in a scratch folder of its own, so parallel runs never collide
export TMPDIR="$out_dir/tmp"

# Build alone first, so that a build error is told apart from a failing run
# shellcheck disable=SC2086
if ! poppy sim --lint-only --build-threads "$build_threads" --timescale 1ns/1ps -f "$file_list" \
    $c_sources --top "$top" > "$out_dir/build.log" 2>&1; then
  cat "$out_dir/build.log"
  echo "SIM-HOOK: build failed"
  exit 3
fi

# shellcheck disable=SC2086
exec poppy sim --build-threads "$build_threads" --timescale 1ns/1ps -f "$file_list" $c_sources \
  --top "$top" --seed "$seed" $start_state $plusargs
