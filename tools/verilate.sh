#!/usr/bin/env bash
# Build one test with Verilator (assertions and timing on) and run it.
# Usage: tools/verilate.sh OUTDIR FILELIST TOP SEED "PLUSARGS" "C_SOURCES" ["OPTIONS"]
# Every run starts from random register values, so random_init needs nothing more here.
set -eu
out_dir=$1 file_list=$2 top=$3 seed=$4 plusargs=${5:-} c_sources=${6:-}
jobs=$(nproc)
mkdir -p "$out_dir"

# shellcheck disable=SC2086
verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j "$jobs" --Mdir "$out_dir/obj" -o sim \
  --top-module "$top" -f "$file_list" $c_sources > "$out_dir/build.log" 2>&1 || {
  cat "$out_dir/build.log"
  echo "VERILATE-HOOK: build failed"
  exit 3
}

# shellcheck disable=SC2086
exec "$out_dir/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 $plusargs
