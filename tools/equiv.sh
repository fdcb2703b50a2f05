#!/usr/bin/env bash
# Equivalence hook: eqcheck proves a netlist of UNIT equal to its RTL.
# Usage: tools/equiv.sh OUTDIR UNIT FILELIST NETLIST STAGES [lib FILE ...] [other KEY VALUE ...]
# The SRAM macros are black boxes on both sides, declared by the models in
# dv/macros. The keys blackbox, parameter and boxes_by_parameters act on the
# reference as in tools/synth.tcl; the others are passed over. Exit status:
# that of eqcheck (0 equivalent, 1 not, 2 no answer, 3 to 5 refused or
# failed); only 0 passes.
set -u
out_dir=$(mkdir -p "$1" && cd "$1" && pwd)
unit=$2 file_list=$3 netlist=$4 stages=$5
shift 5
here=$(cd "$(dirname "$0")" && pwd)
libs=()
unit_options=()
while [[ $# -ge 2 ]]; do
  case $1 in
    lib) libs+=("$2") ;;
    blackbox) unit_options+=(--blackbox "$2") ;;
    parameter) unit_options+=(-G "$2") ;;
    boxes_by_parameters) [[ $2 == 1 ]] && unit_options+=(--boxes-by-parameters) ;;
  esac
  shift 2
done
[[ ${#libs[@]} -gt 0 ]] || { echo "EQUIV-HOOK: no Liberty file given"; exit 5; }

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are real copies one folder below
inputs=$out_dir/in
rm -rf "$inputs" "$out_dir/report.json" "$out_dir/eqcheck.log"
mkdir -p "$inputs"
cp "$netlist" "$inputs/net.v"
cp -r "$stages" "$inputs/stages"
boxes=()
box_names=()
for model in dv/macros/RM_*.sv; do
  box_names+=("$(basename "$model" .sv)")
  boxes+=(--blackbox "$(basename "$model" .sv)")
done

# A library of a black box would shadow it, so the macros' own Liberty
# files stay out and the macros are compared at their pins
lib_names=()
for lib in "${libs[@]}"; do
  for box in "${box_names[@]}"; do
    [[ $(basename "$lib") == "$box"* ]] && continue 2
  done
  cp "$lib" "$inputs/"
  lib_names+=("'in/$(basename "$lib")'")
done
if ! gatesyn ref --top "$unit" --lib "${libs[0]}" "${boxes[@]}" "${unit_options[@]}" -o "$inputs/ref.v" \
    --findings "$inputs/ref.findings" -f "$file_list" dv/macros/RM_*.sv dv/macros/gld_sram_model.sv \
    > "$out_dir/ref.log" 2>&1; then
  tail -20 "$out_dir/ref.log"
  echo "EQUIV-HOOK: the reference of $unit could not be written"
  exit 4
fi

# Above about 60 MB a stage comes packed in a form of gatesyn's own that
# eqcheck 0.14 does not read (see unpack_stage.py), and without its stages the
# checker leaves out the whole ladder. Packed stages are therefore unpacked
# first, three at a time.
packed=()
for stage in "$inputs"/stages/*.v; do
  [[ $(head -c 2 "$stage" | od -An -tx1 | tr -d ' \n') == 1f8b ]] && packed+=("$stage")
done
if [[ ${#packed[@]} -gt 0 ]]; then
  if ! printf '%s\0' "${packed[@]}" | xargs -0 -P 3 -I {} \
      sh -c 'python3 "$1" "$2" "$2.plain" && mv "$2.plain" "$2"' sh "$here/unpack_stage.py" {}; then
    echo "EQUIV-HOOK: a packed stage could not be unpacked"
    exit 5
  fi
  echo "EQUIV-HOOK: ${#packed[@]} packed stages unpacked"
fi

# The stages name the macros without declaring them, and eqcheck leaves out
# a stage that it cannot read. The reference's box declarations are added to
# each copy, so that the stages guide the search on a design with macros.
# Boxes of the synthesis itself are declared there already and are not added
# twice. The (* blackbox *) line above each declaration goes with it, because
# eqcheck refuses a stub without that mark.
if grep -q '^module' "$inputs/ref.v.boxes"; then
  for stage in "$inputs"/stages/*.v; do
    grep -o -E '^module [^ (]+' "$stage" | awk '{print $2}' > "$stage.modules"
    awk 'NR == FNR { declared[$1] = 1; next }
      !inside && /^[[:space:]]*\(\*/ { pending = pending $0 "\n"; next }
      $1 == "module" {
        name = $2; sub(/\(.*/, "", name); add = !(name in declared); inside = 1
        if (add) printf "%s", pending
        pending = ""
      }
      add
      $1 == "endmodule" { inside = 0 }' "$stage.modules" "$inputs/ref.v.boxes" >> "$stage"
    rm -f "$stage.modules"
  done
fi

# The findings decide whether an x of the RTL may take any value
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$inputs/ref.findings"; then
  golden_x=dont_care
fi

lib_list=$(IFS=,; echo "${lib_names[*]}")
cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: 1800
JOB
if [[ -n ${TOOL_THREADS:-} ]]; then
  echo "threads: $TOOL_THREADS" >> "$out_dir/job.yaml"
fi

(cd "$out_dir" && eqcheck --config job.yaml) > "$out_dir/eqcheck.out" 2>&1
status=$?
tail -5 "$out_dir/eqcheck.out"
echo "EQUIV-HOOK: $unit eqcheck exit $status (golden_x: $golden_x)"
exit $status
