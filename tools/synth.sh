#!/usr/bin/env bash
# Synthesis hook: gatesyn on one block, then a summary of its figures.
# Usage: tools/synth.sh OUTDIR TOP FILELIST SDC [KEY VALUE ...]
# The keys after SDC go to tools/synth.tcl (lib, lef, dont_use, blackbox, define,
# parameter, boxes_by_parameters).
# Writes OUTDIR/TOP.v, the reports, OUTDIR/stages for the equivalence checker and
# OUTDIR/summary.txt. Exit status: 0 synthesized and met the clock with every
# copy of the triple-redundant registers kept, 1 synthesized with negative setup
# slack or merged copies, 2 the run or its reports failed.
set -u
out_dir=$1 top=$2 file_list=$3 sdc=$4
shift 4
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out_dir"
rm -rf "$out_dir/stages" "$out_dir/summary.txt"

# Listing of the design for the widths of the triple-redundant registers. It
# runs just before gatesyn so that both read the same sources.
slang_options=()
keys=("$@")
for ((i = 0; i + 1 < ${#keys[@]}; i += 2)); do
  [[ ${keys[i]} == define ]] && slang_options+=("-D${keys[i+1]}")
  [[ ${keys[i]} == parameter ]] && slang_options+=("-G${keys[i+1]}")
done
if ! slang --timescale 1ns/1ps --top "$top" -f "$file_list" -DSYNTHESIS "${slang_options[@]}" \
    --ignore-unknown-modules -q --ast-json "$out_dir/elaboration.json" > "$out_dir/elaboration.log" 2>&1; then
  tail -20 "$out_dir/elaboration.log"
  echo "SYNTH-HOOK: slang could not list the design, see $out_dir/elaboration.log"
  exit 2
fi
if ! gatesyn "$here/synth.tcl" top "$top" filelist "$file_list" sdc "$sdc" out "$out_dir" \
    stages "$out_dir/stages" "$@" > "$out_dir/synth.log" 2>&1; then
  tail -20 "$out_dir/synth.log"
  echo "SYNTH-HOOK: gatesyn failed, see $out_dir/synth.log"
  exit 2
fi

# Figures: FLOW-040 times the netlist with an estimate of the layout (wires,
# clock tree, port buffers); report_results times it with ideal clocks and
# wires by fan-out, before any repair.
flow040=$(grep -F '[FLOW-040]' "$out_dir/synth.log" | tail -1)
cells=$(awk '$1 == "cells" {print $2}' "$out_dir/results.rpt")
registers=$(awk '$1 == "registers" {print $2}' "$out_dir/results.rpt")
area=$(awk '$1 == "area" {print $2}' "$out_dir/results.rpt")
ideal_wns=$(awk '$1 == "worst" && $2 == "slack" {print $3}' "$out_dir/results.rpt")
ideal_tns=$(awk '$1 == "total" && $2 == "negative" {print $4}' "$out_dir/results.rpt")
if [[ $flow040 =~ missed\ by\ ([0-9.]+)\ ns ]]; then
  estimate_wns=-${BASH_REMATCH[1]}
elif [[ $flow040 =~ met\ with\ ([0-9.]+)\ ns ]] || [[ $flow040 =~ ([0-9.]+)\ ns\ to\ spare ]]; then
  estimate_wns=${BASH_REMATCH[1]}
else
  estimate_wns=""
fi
macros=$(grep -c -E '^\s*RM_IHPSG13_' "$out_dir/$top.v" || true)

# Triple-redundant state in the netlist. gatesyn names a flop after its RTL
# bit and appends the kind of register after a dollar sign.
tmr_lines=$(python3 "$here/../syn/tmr_census.py" --netlist "$out_dir/$top.v" --top "$top" \
  --listing "$out_dir/elaboration.json" --name-suffix '\$_\w+$' --details "$out_dir/tmr_census.txt")
tmr_status=$?
if [[ $tmr_status -ge 2 ]]; then
  echo "SYNTH-HOOK: the census of the triple-redundant registers did not run"
  exit 2
fi
for figure in cells registers area ideal_wns ideal_tns estimate_wns; do
  if [[ -z ${!figure} ]]; then
    echo "SYNTH-HOOK: no figure for $figure (FLOW-040: ${flow040:-missing})"
    exit 2
  fi
done

{
  echo "top $top"
  echo "cells $cells"
  echo "registers $registers"
  echo "macros $macros"
  echo "area_um2 $area"
  echo "setup_wns_estimate_ns $estimate_wns"
  echo "setup_wns_ideal_ns $ideal_wns"
  echo "setup_tns_ideal_ns $ideal_tns"
  echo "$tmr_lines"
} > "$out_dir/summary.txt"
cat "$out_dir/summary.txt"

status=0
if awk -v a="$estimate_wns" -v b="$ideal_wns" 'BEGIN {exit !(a < 0 || b < 0)}'; then
  echo "SYNTH-HOOK: negative setup slack, see $out_dir/setup.rpt"
  status=1
fi
if [[ $tmr_status -ne 0 ]]; then
  echo "SYNTH-HOOK: copies of a triple-redundant register were merged or lost, see $out_dir/tmr_census.txt"
  status=1
fi
exit $status
