#!/usr/bin/env bash
# Synthesis and timing of one top at the slow corner, with the macros as black boxes
set -euo pipefail

syn=${SYN:-gatesyn}
script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
top=
files=
params=
sdc=
macros=
keep=
out=
threads=${SYN_THREADS:-$(nproc)}

# Table of all runs, which fails on a missing or failed run, a negative slack or an unread estimate
summarize() {
  local dir= units= unit status=0 table line
  while [ $# -gt 0 ]; do
    case $1 in
      --dir) dir=$2 ;;
      --units) units=$2 ;;
      *) echo "synth: unknown option $1" >&2; return 2 ;;
    esac
    shift 2
  done
  table=$dir/summary.txt
  printf '%-14s %-18s %10s %10s %12s %8s %8s  %-14s %10s  %s\n' unit top cells registers area seconds \
    'peak MB' clock 'slack ps' 'estimate' > "$table"
  for unit in $units; do
    local run=$dir/$unit
    if [ ! -f "$run/summary.tsv" ] || ! grep -q '"end": *"pass"' "$run/run.json" 2> /dev/null; then
      printf '%-14s %s\n' "$unit" 'FAIL: the run did not finish' >> "$table"
      status=1
      continue
    fi

    # The estimate of the layout, which gives one slack for the design
    local note estimate
    note=$(grep -m 1 'FLOW-040' "$run/synth.log" || true)
    if [[ $note =~ met\ with\ ([0-9]+)\ ps ]]; then
      estimate=${BASH_REMATCH[1]}
    elif [[ $note =~ missed\ by\ ([0-9]+)\ ps ]]; then
      estimate=-${BASH_REMATCH[1]}
    else
      estimate=unread
    fi
    if [ "$estimate" = unread ] || [ "${estimate#-}" != "$estimate" ]; then
      status=1
    fi

    local cells registers area seconds memory
    cells=$(awk -F'\t' '$1 == "cells" { print $2 }' "$run/summary.tsv")
    registers=$(awk -F'\t' '$1 == "registers" { print $2 }' "$run/summary.tsv")
    area=$(awk -F'\t' '$1 == "area" { print $2 }' "$run/summary.tsv")
    read -r seconds memory < "$run/time.txt"
    memory=$((memory / 1024))

    # Slack of the netlist by capturing clock, with ideal clocks and no repair
    local clocks=0
    while IFS=$'\t' read -r kind clock slack endpoint; do
      [ "$kind" = slack ] || continue
      clocks=$((clocks + 1))
      if [ "$clocks" -le 3 ] || [[ $slack == -* ]] || [ "$slack" = none ]; then
        printf '%-14s %-18s %10s %10s %12s %8s %8s  %-14s %10s  %s\n' "$unit" "$(awk -F'\t' '$1 == "top" { print $2 }' "$run/summary.tsv")" \
          "$cells" "$registers" "$area" "${seconds%.*}" "$memory" "$clock" "$slack" "$estimate" >> "$table"
      fi
      if [ "$slack" = none ] || [[ $slack == -* ]]; then
        status=1
      fi
    done < "$run/summary.tsv"
    if [ "$clocks" -eq 0 ]; then
      printf '%-14s %s\n' "$unit" 'FAIL: no clock was timed' >> "$table"
      status=1
    elif [ "$clocks" -gt 3 ]; then
      printf '%-14s %s\n' "$unit" "($clocks clocks; the others have positive slack, all in $run/summary.tsv)" >> "$table"
    fi
  done
  cat "$table"
  return $status
}

if [ "${1:-}" = summary ]; then
  shift
  summarize "$@"
  exit
fi

while [ $# -gt 0 ]; do
  case $1 in
    --top) top=$2 ;;
    --files) files=$2 ;;
    --params) params=$2 ;;
    --sdc) sdc=$2 ;;
    --macros) macros=${2%/} ;;
    --keep) keep=$2 ;;
    --out) out=$2 ;;
    --threads) threads=$2 ;;
    *) echo "synth: unknown option $1" >&2; exit 2 ;;
  esac
  shift 2
done

for option in top files sdc macros out; do
  if [ -z "${!option}" ]; then
    echo "synth: --$option is required" >&2
    exit 2
  fi
done
if [ -z "${FLOW_HOME:-}" ]; then
  echo "synth: FLOW_HOME is not set, so the ASAP7 platform cannot be found" >&2
  exit 1
fi
platform=$FLOW_HOME/platforms/asap7
for path in $files "$sdc" "$platform/lib/NLDM" "$platform/lef"; do
  if [ ! -e "$path" ]; then
    echo "synth: $path is missing" >&2
    exit 1
  fi
done
rm -rf "$out"
mkdir -p "$out"

# Slow corner, regular threshold voltage, and the cells the platform bars
vt=RVT
corner=SS
cell_libs="$platform/lib/NLDM/asap7sc7p5t_AO_${vt}_${corner}_nldm_211120.lib.gz
$platform/lib/NLDM/asap7sc7p5t_INVBUF_${vt}_${corner}_nldm_220122.lib.gz
$platform/lib/NLDM/asap7sc7p5t_OA_${vt}_${corner}_nldm_211120.lib.gz
$platform/lib/NLDM/asap7sc7p5t_SEQ_${vt}_${corner}_nldm_220123.lib
$platform/lib/NLDM/asap7sc7p5t_SIMPLE_${vt}_${corner}_nldm_211120.lib.gz"
dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'
tech_lef=$platform/lef/asap7_tech_1x_201209.lef
cell_lef=$platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
rc=$platform/setRC.tcl

# Flatten nested file lists
flatten() {
  awk '
    function read_list(name,   line, words, count, i) {
      if ((getline line < name) < 0) {
        print "synth: cannot read file list " name > "/dev/stderr"
        failed = 1
        return
      }
      close(name)
      while ((getline line < name) > 0) {
        sub(/\/\/.*/, "", line)
        sub(/#.*/, "", line)
        count = split(line, words)
        for (i = 1; i <= count; i++) {
          if (words[i] == "-f" && i < count) {
            read_list(words[++i])
          } else if (words[i] ~ /^[-+]/) {
            print "synth: option " words[i] " in " name " is not supported" > "/dev/stderr"
            failed = 1
          } else {
            print words[i]
          }
        }
      }
      close(name)
    }
    BEGIN { read_list(ARGV[1]); exit failed }
  ' "$1"
}

# Macro models are simulation models. Synthesis takes each macro from its Liberty file instead,
# and a macro without one stops the run.
: > "$out/sources.f"
macro_libs=
macro_lefs=
for list in $files; do
  flatten "$list"
done | awk '!seen[$0]++' > "$out/words.txt"
while read -r word; do
  path=${word#./}
  if [ "${path#"$macros"/}" != "$path" ]; then
    module=$(basename "$path" .sv)
    for view in "lib/NLDM/$module.lib" "lef/$module.lef"; do
      if [ ! -f "$platform/$view" ]; then
        echo "synth: macro $module has no $view in the platform" >&2
        exit 1
      fi
    done
    macro_libs="$macro_libs $platform/lib/NLDM/$module.lib"
    macro_lefs="$macro_lefs $platform/lef/$module.lef"
  else
    echo "$path" >> "$out/sources.f"
  fi
done < "$out/words.txt"

command=("$syn" --run-record "$out/run.json" "$script_dir/synth.tcl"
  top "$top" sources "$out/sources.f" params "$params" sdc "$sdc" out "$out"
  cell_libs "$cell_libs" macro_libs "$macro_libs" dont_use "$dont_use"
  tech_lef "$tech_lef" cell_lef "$cell_lef" macro_lefs "$macro_lefs" rc "$rc"
  keep "$keep" blackboxes "${SYN_CLOCK_GATE:-chw_clock_gate}" threads "$threads")
printf '%q ' "${command[@]}" > "$out/command.txt"
echo >> "$out/command.txt"

start=$(date +%s)
status=0
/usr/bin/time -f '%e %M' -o "$out/time.txt" "${command[@]}" > "$out/synth.log" 2>&1 || status=$?
end=$(date +%s)
echo "seconds $((end - start))" > "$out/seconds.txt"

if [ "$status" -ne 0 ]; then
  tail -n 30 "$out/synth.log"
  echo "synth: $top failed with exit code $status (log in $out/synth.log)" >&2
  exit 1
fi
if ! grep -q '"end": *"pass"' "$out/run.json"; then
  echo "synth: $top exited with 0, but its run record does not say pass ($out/run.json)" >&2
  exit 1
fi
