#!/usr/bin/env bash
# Layout hook: one unit through gatesyn, then the stock OpenROAD-flow-scripts
# flow on laypnr, then eqcheck of the routed netlist against the RTL.
# Usage: tools/pnr.sh OUTDIR UNIT FILELIST SDC CONFIG [synthesis KEY VALUE ...]
# Leaves OUTDIR/syn (netlist, reports, stages), OUTDIR/flow (the flow's
# folders), OUTDIR/equiv and OUTDIR/summary.txt. Exit status: 0 every target
# met, 1 a target missed, 2 a step failed to run.
set -u
out_dir=$(mkdir -p "$1" && cd "$1" && pwd)
unit=$2 file_list=$3 sdc=$4 config=$(cd "$(dirname "$5")" && pwd)/$(basename "$5")
shift 5
here=$(cd "$(dirname "$0")" && pwd)
repo=$(pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
laypnr_exe=$(command -v laypnr) || { echo "PNR-HOOK: laypnr is not on PATH"; exit 2; }
status=0

# Synthesis; its slack is an estimate before placement, so a miss there is
# noted and the layout goes on
"$here/synth.sh" "$out_dir/syn" "$unit" "$file_list" "$sdc" "$@"
synth_status=$?
case $synth_status in
  0 | 1) ;;
  *) echo "PNR-HOOK: synthesis of $unit failed"; exit 2 ;;
esac

# Layout
flow_dir=$out_dir/flow
mkdir -p "$flow_dir"
echo "PNR-HOOK: $unit layout in $flow_dir"
if ! (cd "$flow_dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" \
    LAYOUT_UNIT="$unit" LAYOUT_NETLIST="$out_dir/syn/$unit.v" \
    OPENROAD_EXE="$laypnr_exe" WORK_HOME="$flow_dir" finish) > "$out_dir/flow.log" 2>&1; then
  tail -30 "$out_dir/flow.log"
  echo "PNR-HOOK: the layout flow failed for $unit, see $out_dir/flow.log"
  exit 2
fi
results=$flow_dir/results/ihp-sg13g2/$unit/base
reports=$flow_dir/reports/ihp-sg13g2/$unit/base
logs=$flow_dir/logs/ihp-sg13g2/$unit/base

# Sign-off figures of the routed layout at both corners
if ! (cd "$flow_dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" \
    LAYOUT_UNIT="$unit" LAYOUT_NETLIST="$out_dir/syn/$unit.v" \
    OPENROAD_EXE="$laypnr_exe" WORK_HOME="$flow_dir" run RUN_SCRIPT="$repo/syn/signoff.tcl") \
    > "$out_dir/signoff.log" 2>&1; then
  tail -20 "$out_dir/signoff.log"
  echo "PNR-HOOK: sign-off timing failed to run for $unit"
  exit 2
fi
# Spacing of the copies of each protected bit in the routed layout
if ! (cd "$flow_dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" \
    LAYOUT_UNIT="$unit" LAYOUT_NETLIST="$out_dir/syn/$unit.v" \
    OPENROAD_EXE="$laypnr_exe" WORK_HOME="$flow_dir" run RUN_SCRIPT="$repo/syn/tmr_distance.tcl" \
    RUN_LOG_NAME_STEM=tmr_distance) > "$out_dir/tmr_distance.log" 2>&1; then
  tail -20 "$out_dir/tmr_distance.log"
  echo "PNR-HOOK: the copy distance failed to run for $unit"
  exit 2
fi
"$here/equiv.sh" "$out_dir/equiv" "$unit" "$file_list" "$results/6_final.v" "$out_dir/syn/stages" "$@"
equiv_status=$?

# Summary and targets: every net routed, no router DRC violation, no
# negative slack at either corner, the routed netlist proved equal, no copy
# merged or lost, and every copy inside the band rows of its index. The
# synthesis slack goes into the summary but is no target here, because the
# layout repairs what synthesis leaves. Copies whose D pins share one net are
# only reported, because every copy of a bit loads the same next value.
drc_report=$reports/5_route_drc.rpt
if [[ ! -f $drc_report ]]; then
  echo "PNR-HOOK: no router DRC report for $unit"
  exit 2
fi
drc=$(grep -c -E 'violation type' "$drc_report" || true)
{
  sed 's/^/synthesis_/' "$out_dir/syn/summary.txt"
  grep -E '^signoff ' "$out_dir/signoff.log" | sed 's/^signoff //'
  grep -E '^tmr ' "$out_dir/tmr_distance.log" | sed 's/^tmr //'
  echo "route_drc_violations $drc"
  echo "equivalence_exit $equiv_status"
} > "$out_dir/summary.txt"
cat "$out_dir/summary.txt"
for figure in setup_wns_slow_ns hold_wns_slow_ns setup_wns_fast_ns hold_wns_fast_ns unrouted_nets \
    tmr_placed_bits tmr_placed_groups_short tmr_copy_distance_min_um tmr_copies_outside_band; do
  grep -q "^$figure " "$out_dir/summary.txt" || { echo "PNR-HOOK: no figure $figure"; exit 2; }
done
awk '$1 ~ /^(setup|hold)_wns_/ && $2 < 0 {bad = 1} $1 == "unrouted_nets" && $2 > 0 {bad = 1}
  $1 ~ /^(synthesis_tmr_groups_short|tmr_placed_groups_short)$/ && $2 > 0 {bad = 1}
  $1 == "tmr_copies_outside_band" && $2 != "off" && $2 > 0 {bad = 1}
  END {exit bad}' \
  "$out_dir/summary.txt" || status=1
[[ $drc -eq 0 && $equiv_status -eq 0 ]] || status=1
echo "PNR-HOOK: $unit exit $status"
exit $status
