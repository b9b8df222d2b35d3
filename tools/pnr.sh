#!/usr/bin/env bash
# One hard block through the stock flow with laypnr, its abstract, and the equivalence check of the
# routed netlist against the RTL
set -euo pipefail

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
pnr=${PNR:-laypnr}
syn=${SYN:-gatesyn}
eq=${EQ:-eqcheck}
block=
top=
synth=
params=
config=
sdc=
out=
clocks=
cores=4
boxes=
hard=
eq_budget=1800
flow=1

while [ $# -gt 0 ]; do
  case $1 in
    --block) block=$2 ;;
    --top) top=$2 ;;
    --synth) synth=$2 ;;
    --params) params=$2 ;;
    --config) config=$2 ;;
    --sdc) sdc=$2 ;;
    --clocks) clocks=$2 ;;
    --cores) cores=$2 ;;
    --boxes) boxes=$2 ;;
    --hard) hard=$2 ;;
    --eq-budget) eq_budget=$2 ;;
    --flow) flow=$2 ;;
    --out) out=$2 ;;
    *) echo "pnr: unknown option $1" >&2; exit 2 ;;
  esac
  shift 2
done

for option in block top synth config sdc clocks out; do
  if [ -z "${!option}" ]; then
    echo "pnr: --$option is required" >&2
    exit 2
  fi
done
if [ -z "${FLOW_HOME:-}" ]; then
  echo "pnr: FLOW_HOME is not set, so the flow cannot be found" >&2
  exit 1
fi
for path in "$synth/netlist.v" "$synth/sources.f" "$synth/stages" "$config" "$sdc"; do
  if [ ! -e "$path" ]; then
    echo "pnr: $path is missing" >&2
    exit 1
  fi
done

out=$(mkdir -p "$out" && cd "$out" && pwd -P)
synth=$(cd "$synth" && pwd -P)
config=$(cd "$(dirname "$config")" && pwd -P)/$(basename "$config")
sdc=$(cd "$(dirname "$sdc")" && pwd -P)/$(basename "$sdc")
if [ "$flow" = 1 ]; then
  rm -rf "${out:?}"/*
else
  rm -rf "${out:?}"/eq
fi

# SRAM macros that the netlist places
macros=$(grep -oE '^ *fake(ram|regfile)[0-9a-z_]+ ' "$synth/netlist.v" | tr -d ' ' | sort -u | tr '\n' ' ' || true)

# Hard blocks placed in this one, each as a run folder of this script: its LEF, its Liberty at
# each corner and its GDS go to the flow. The flow runs in the block's own folder, so they go to
# it by absolute path.
hard_lefs=
hard_wc=
hard_bc=
hard_gds=
for folder in $hard; do
  if ! run=$(cd "$folder" 2> /dev/null && pwd -P); then
    echo "pnr: the hard block's run folder $folder is missing" >&2
    exit 1
  fi
  results=$(ls -d "$run"/results/asap7/*/base 2> /dev/null | head -n 1)
  name=$(sed -n 's/^top\t//p' "$run/block.tsv" 2> /dev/null)
  for view in "$name.lef" "${name}_WC.lib" "${name}_BC.lib" 6_final.gds; do
    if [ -z "$name" ] || [ ! -s "$results/$view" ]; then
      echo "pnr: the hard block in $run has no $view" >&2
      exit 1
    fi
  done
  hard_lefs="$hard_lefs $results/$name.lef"
  hard_wc="$hard_wc $results/${name}_WC.lib"
  hard_bc="$hard_bc $results/${name}_BC.lib"
  hard_gds="$hard_gds $results/6_final.gds"
done


# Flow
# The stock flow in the run folder, with the synthesized netlist in place of its own synthesis, the
# figures hook after its final report, then the abstract (LEF and Liberty at each corner)
flow_args=(-f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$out"
  PNR_BLOCK="$block" PNR_NETLIST="$synth/netlist.v" PNR_SDC="$sdc" PNR_MACROS="$macros"
  PNR_HARD_LEFS="$hard_lefs" PNR_WC_LIBS="$hard_wc" PNR_BC_LIBS="$hard_bc" PNR_HARD_GDS="$hard_gds"
  OPENROAD_EXE="$(command -v "$pnr")" NUM_CORES="$cores"
  POST_FINAL_REPORT_TCL="$script_dir/pnr_figures.tcl" PNR_FIGURES="$out/figures.tsv")
# --flow 0 keeps the flow's results of an earlier run in the same folder and only checks them again.
# The abstract's call takes the synthesis results as made, or the flow would redo every stage.
results=$out/results/asap7/$block/base
if [ "$flow" = 1 ]; then
  printf 'block\t%s\ntop\t%s\nparams\t%s\nclocks\t%s\n' "$block" "$top" "$params" "$clocks" > "$out/block.tsv"
  flow_start=$(date +%s)
  flow_status=0
  (cd "$out" && make "${flow_args[@]}" && make "${flow_args[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
    generate_abstract) > "$out/flow.log" 2>&1 \
    || flow_status=$?
  printf 'flow_seconds\t%s\nflow_status\t%s\n' "$(($(date +%s) - flow_start))" "$flow_status" >> "$out/block.tsv"
fi
flow_status=$(sed -n 's/^flow_status\t//p' "$out/block.tsv" 2> /dev/null)

# Reference for the equivalence check
# The checker refuses inputs in its working folder and paths through links, so the reference and
# the netlist sit one folder below the real run folder.
eq_dir=$out/eq
mkdir -p "$eq_dir/in"
platform=$FLOW_HOME/platforms/asap7
cell_libs=("$platform"/lib/NLDM/asap7sc7p5t_{AO,OA,SIMPLE}_RVT_SS_nldm_211120.lib.gz
  "$platform/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
for macro in $macros; do
  cell_libs+=("$platform/lib/NLDM/$macro.lib")
done
param_args=()
for assignment in $params; do
  param_args+=(-G "$assignment")
done
lib_args=()
for lib in "${cell_libs[@]}"; do
  lib_args+=(--lib "$lib")
done
box_args=()
for box in $boxes; do
  box_args+=(--blackbox "$box")
done
if [ "$flow_status" != 0 ] || [ ! -s "$results/6_final.v" ]; then
  echo "eqcheck not run: the flow left no routed netlist" > "$eq_dir/result.txt"
  exit 0
fi
if ! "$syn" ref --top "$top" "${lib_args[@]}" "${param_args[@]}" "${box_args[@]}" \
  --findings "$eq_dir/in/reference.findings" -o "$eq_dir/in/reference.v" -f "$synth/sources.f" \
  > "$eq_dir/reference.log" 2>&1; then
  echo "eqcheck not run: the reference failed (eq/reference.log)" > "$eq_dir/result.txt"
  exit 0
fi
cp "$results/6_final.v" "$eq_dir/in/routed.v"
boxes_file=$eq_dir/in/reference.v.boxes
[ -e "$boxes_file" ] || : > "$boxes_file"

# Boxes that synthesis removed
# eqcheck stops at a box of the reference with no partner. A register file whose read data nothing
# uses is removed by synthesis, so each box of the reference that the routed netlist lacks has its
# outputs cut to new inputs of both designs, and its input pins are no longer compared. The netlist
# must then match the RTL whatever the box returns. A box left in the routed netlist that the
# reference lacks is not touched and still fails the check.
macro_lib_args=()
for macro in $macros; do
  macro_lib_args+=(--lib "$platform/lib/NLDM/$macro.lib")
done
# The synthesis stages serve as hints only where they have the same ports and name no module
# without a definition, so where there are cut boxes or black boxes the hints are a copy of the
# stages with the new inputs and the reference's black-box modules.
if ! "$script_dir/pnr_cut_boxes.py" --top "$top" --reference "$eq_dir/in/reference.v" \
  --routed "$eq_dir/in/routed.v" --boxes "$boxes_file" "${macro_lib_args[@]}" \
  --stages "$synth/stages" --stages-out "$eq_dir/in/stages" \
  --list "$eq_dir/cut_boxes.tsv" > "$eq_dir/cut_boxes.log" 2>&1; then
  echo "eqcheck not run: the boxes that the routed netlist lacks could not be cut (eq/cut_boxes.log)" \
    > "$eq_dir/result.txt"
  exit 0
fi
cut_count=$(cut -f 1 "$eq_dir/cut_boxes.tsv" | sort -u | wc -l)
if [ "$cut_count" -gt 0 ]; then
  echo "pnr: $block: $cut_count boxes of the reference are gone from the routed netlist, so their" \
    "outputs are free inputs of both designs and their inputs are not compared (eq/cut_boxes.tsv)"
fi
hints=$synth/stages
[ -d "$eq_dir/in/stages" ] && hints=$eq_dir/in/stages

# An x, an undriven net or a case without a full match in the reference lets the netlist take any
# value there, which the check must know
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$eq_dir/in/reference.findings"; then
  golden_x=dont_care
fi
{
  echo "input_paths:"
  echo "  - ['in/reference.v', 'in/reference.v.boxes']"
  echo "  - ['in/routed.v', 'in/reference.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${cell_libs[@]}" | sed 's/, $//')"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  printf "clock: [%s]\n" "$(printf "'%s', " $clocks | sed 's/, $//')"
  # Several clocks: the pulse guard cannot judge the crossings, so it is off and they are unchecked
  if [ "$(wc -w <<< "$clocks")" -gt 1 ]; then
    echo "control_rule: off"
  fi
  echo "hints: ['$hints']"
  echo "budget_wall_s: $eq_budget"
  echo "threads: $cores"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$eq_dir/job.yaml"
eq_status=0
(cd "$eq_dir" && /usr/bin/time -f '%e %M' -o eq_time.txt "$eq" --config job.yaml > run.log 2>&1) || eq_status=$?
case $eq_status in
  0) echo "equivalent" ;;
  1) echo "not equivalent" ;;
  2) echo "no answer" ;;
  *) echo "refused or failed (exit $eq_status)" ;;
esac > "$eq_dir/result.txt"
