#!/usr/bin/env bash
# Place and route of one synthesized block under the stock flow, then the equivalence check of the
# routed netlist against the RTL, with one line of figures at the end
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
cores=2
cell_limit=
boxes=
eq_budget=1800

# Summary
# summary BLOCKS..: one line a block from the run folders, and a failure if any block missed anything
if [ "${1:-}" = summary ]; then
  shift
  dir=$1
  shift
  status=0
  for block in "$@"; do
    if [ -f "$dir/$block/line.txt" ]; then
      cat "$dir/$block/line.txt"
    else
      echo "pnr: $block FAIL: the run left no result"
    fi
    grep -q "^pnr: $block PASS" "$dir/$block/line.txt" 2> /dev/null || status=1
  done
  exit $status
fi

# Units
# units DIR BLOCK UNITS OUTSIDE: one line for a block taken unit by unit, which passes when every
# unit passed and no part of the block lies outside them
if [ "${1:-}" = units ]; then
  dir=$2
  block=$3
  units=$4
  outside=$5
  failed=()
  for unit in $units; do
    grep -q "^pnr: $unit PASS" "$dir/$unit/line.txt" 2> /dev/null || failed+=("$unit")
  done
  count=$(wc -w <<< "$units")
  text="taken unit by unit, $((count - ${#failed[@]})) of $count units pass"
  if [ ${#failed[@]} -eq 0 ] && [ -z "$outside" ]; then
    echo "pnr: $block PASS: $text"
    exit 0
  fi
  if [ ${#failed[@]} -gt 0 ]; then
    text="$text; failed: ${failed[*]}"
  fi
  if [ -n "$outside" ]; then
    text="$text; not placed: $outside"
  fi
  echo "pnr: $block FAIL: $text"
  exit 1
fi

while [ $# -gt 0 ]; do
  case $1 in
    --cell-limit) cell_limit=$2 ;;
    --boxes) boxes=$2 ;;
    --block) block=$2 ;;
    --top) top=$2 ;;
    --synth) synth=$2 ;;
    --params) params=$2 ;;
    --config) config=$2 ;;
    --sdc) sdc=$2 ;;
    --clocks) clocks=$2 ;;
    --cores) cores=$2 ;;
    --eq-budget) eq_budget=$2 ;;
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
rm -rf "${out:?}"/*
line=$out/line.txt

finish() {
  echo "pnr: $block $1" | tee "$line"
  exit 0
}

# SRAM macros that the netlist places
macros=$(grep -oE '^ *fake(ram|regfile)[0-9a-z_]+ ' "$synth/netlist.v" | tr -d ' ' | sort -u | tr '\n' ' ' || true)

# Reference for the equivalence check, written first because a parent's shell needs its box ports
# The checker refuses inputs in its working folder and paths through links, so the reference and
# the netlist sit one folder below the real run folder.
eq_dir=$out/eq
mkdir -p "$eq_dir/in"
platform=$FLOW_HOME/platforms/asap7
cell_libs=("$platform"/lib/NLDM/asap7sc7p5t_{AO,OA,SIMPLE}_RVT_SS_nldm_211120.lib.gz
  "$platform/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
param_args=()
for assignment in $params; do
  param_args+=(-G "$assignment")
done
for macro in $macros; do
  cell_libs+=("$platform/lib/NLDM/$macro.lib")
done
lib_args=()
for lib in "${cell_libs[@]}"; do
  lib_args+=(--lib "$lib")
done
box_args=()
for box in $boxes; do
  box_args+=(--blackbox "$box")
done
reference_status=0
"$syn" ref --top "$top" "${lib_args[@]}" "${param_args[@]}" "${box_args[@]}" \
  --findings "$eq_dir/in/reference.findings" -o "$eq_dir/in/reference.v" -f "$synth/sources.f" \
  > "$eq_dir/reference.log" 2>&1 || reference_status=$?

# Shell of a parent unit
# The parent was synthesized with its child units as black boxes. Its own logic is placed as a
# block whose extra ports face the children, and the children are put back around the routed
# shell for the equivalence check.
flow_top=$top
flow_netlist=$synth/netlist.v
if [ -n "$boxes" ]; then
  if [ "$reference_status" -ne 0 ]; then
    finish "FAIL: the reference with the child units as boxes failed ($eq_dir/reference.log)"
  fi
  mkdir -p "$out/shell"
  if ! python3 "$script_dir/pnr_shell.py" split --netlist "$synth/netlist.v" --boxes "$eq_dir/in/reference.v.boxes" \
    --top "$top" --shell "$out/shell/shell.v" --children "$out/shell/children.v" > "$out/shell/split.log" 2>&1; then
    finish "FAIL: the shell could not be split off ($out/shell/split.log)"
  fi
  flow_top=${top}_shell
  flow_netlist=$out/shell/shell.v
fi

# Flow
# The stock flow in the run folder, with the synthesized netlist in place of its own synthesis and
# the figures hook after its final report
flow_start=$(date +%s)
flow_status=0
(
  cd "$out"
  /usr/bin/time -f '%e %M' -o flow_time.txt \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$out" \
    PNR_TOP="$flow_top" PNR_BLOCK="$block" PNR_NETLIST="$flow_netlist" PNR_SDC="$sdc" PNR_MACROS="$macros" \
    OPENROAD_EXE="$(command -v "$pnr")" NUM_CORES="$cores" \
    POST_FINAL_REPORT_TCL="$script_dir/pnr_figures.tcl" PNR_FIGURES="$out/figures.tsv"
) > "$out/flow.log" 2>&1 || flow_status=$?
flow_seconds=$(($(date +%s) - flow_start))
results=$out/results/asap7/$block/base
reports=$out/reports/asap7/$block/base

if [ "$flow_status" -ne 0 ]; then
  reason=$(grep -m 1 -E '^\[ERROR|^Error' "$out/flow.log" | grep -v 'STA-2204' | cut -c 1-120 || true)
  finish "FAIL: the flow stopped with exit code $flow_status after $flow_seconds s (${reason:-see $out/flow.log})"
fi
if [ ! -s "$out/figures.tsv" ] || [ ! -f "$results/6_final.v" ]; then
  finish "FAIL: the flow ended without the figures or the routed netlist ($out/flow.log)"
fi

# Figures
problems=()
figure() {
  awk -F'\t' -v key="$1" '$1 == key { print $2 }' "$out/figures.tsv"
}
slack() {
  awk -F'\t' -v corner="$1" -v kind="$2" '$1 == "slack" && $2 == corner && $3 == kind { print $4 }' "$out/figures.tsv"
}
nets=$(figure signal_nets)
unrouted=$(figure unrouted_nets)
routed=$(figure design_is_routed)
if [ -z "$nets" ] || [ -z "$unrouted" ] || [ "$routed" != 1 ] || [ "$unrouted" -ne 0 ]; then
  problems+=("unrouted nets ${unrouted:-unread}")
fi

# Router violations: the detailed router's count after its last pass, and the entries of its last
# report, which must agree
route_metrics=$out/logs/asap7/$block/base/5_2_route.json
drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9][0-9]*\).*/\1/p' "$route_metrics" 2> /dev/null | head -n 1)
drc_entries=$(grep -c -E '^ *violation type' "$reports/5_route_drc.rpt" 2> /dev/null || true)
if [ -z "$drc" ] || [ ! -f "$reports/5_route_drc.rpt" ]; then
  drc=unread
elif [ "$drc_entries" != "$drc" ]; then
  drc="$drc (report $drc_entries)"
fi
if [ "$drc" != 0 ]; then
  problems+=("router DRC $drc")
fi

corner_text=
for corner in WC BC; do
  for kind in setup hold; do
    value=$(slack "$corner" "$kind")
    if [ -z "$value" ] || ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      problems+=("$corner $kind slack unread")
      value=unread
    elif [[ $value == -* ]]; then
      problems+=("$corner $kind $value ps")
    fi
    corner_text="$corner_text $corner $kind $value"
  done
done

# Equivalence of the routed netlist with the RTL
if [ -n "$boxes" ]; then
  python3 "$script_dir/pnr_shell.py" join --netlist "$results/6_final.v" --top "$top" \
    --children "$out/shell/children.v" --out "$eq_dir/in/routed.v" >> "$out/shell/split.log" 2>&1 || true
else
  cp "$results/6_final.v" "$eq_dir/in/routed.v"
fi

eq_result=
if [ "$reference_status" -ne 0 ]; then
  eq_result="reference failed"
elif [ ! -s "$eq_dir/in/routed.v" ]; then
  eq_result="no routed netlist to check"
else
  # An x, an undriven net or a case without a full match in the reference lets the netlist take
  # any value there, which the check must know
  golden_x=free
  if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$eq_dir/in/reference.findings"; then
    golden_x=dont_care
  fi
  clock_count=$(wc -w <<< "$clocks")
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
    if [ "$clock_count" -gt 1 ]; then
      echo "control_rule: off"
    fi
    echo "hints: ['$synth/stages']"
    echo "budget_wall_s: $eq_budget"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
  } > "$eq_dir/job.yaml"
  eq_status=0
  (cd "$eq_dir" && /usr/bin/time -f '%e %M' -o eq_time.txt "$eq" --config job.yaml > run.log 2>&1) || eq_status=$?
  case $eq_status in
    0) eq_result=equivalent ;;
    1) eq_result="not equivalent" ;;
    2) eq_result="no answer" ;;
    *) eq_result="refused or failed (exit $eq_status)" ;;
  esac
fi
eq_seconds=$(awk '{ printf "%d", $1 }' "$eq_dir/eq_time.txt" 2> /dev/null || echo -)
if [ "$eq_result" != equivalent ]; then
  problems+=("eqcheck $eq_result")
fi

cells=$(grep -c -E '^ *[A-Za-z0-9_]+_ASAP7_75t_R +[^ ]+ *\(' "$results/6_final.v" || true)

# Size of the block as synthesized, against the limit for a block placed whole
synth_cells=$(awk -F'\t' '$1 == "cells" { print $2 }' "$synth/summary.tsv" 2> /dev/null)
if [ -n "$cell_limit" ]; then
  if ! [[ $synth_cells =~ ^[0-9]+$ ]]; then
    problems+=("synthesized cells unread")
  elif [ "$synth_cells" -gt "$cell_limit" ]; then
    problems+=("$synth_cells cells synthesized, past the limit of $cell_limit for a block placed whole")
  fi
fi
text="nets $nets routed $((nets - unrouted)), DRC $drc,$corner_text ps, eqcheck $eq_result ($eq_seconds s), cells $cells, flow $flow_seconds s"
if [ ${#problems[@]} -eq 0 ]; then
  finish "PASS: $text"
fi
finish "FAIL: $text; misses: $(IFS=';'; echo "${problems[*]}")"
