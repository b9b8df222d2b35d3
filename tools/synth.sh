#!/usr/bin/env bash
# Synthesis and timing of one top at the slow corner, with the macros and the abstracts of units
# synthesized before as black boxes timed by their Liberty files
set -euo pipefail

syn=${SYN:-gatesyn}
script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
top=
files=
params=
sdc=
macros=
keep=
abstracts=
model=0
out=
threads=${SYN_THREADS:-$(nproc)}

# Table of all runs, which fails on a missing or failed run, a negative slack or an unread estimate
summarize() {
  local dir= units= unit status=0 table
  while [ $# -gt 0 ]; do
    case $1 in
      --dir) dir=$2 ;;
      --units) units=$2 ;;
      *) echo "synth: unknown option $1" >&2; return 2 ;;
    esac
    shift 2
  done
  table=$dir/summary.txt

  # Cells of a unit with the cells inside its abstracts counted in, which the abstracts' own
  # runs give
  total_cells() {
    local run=$1 cells cell count sub sub_cells
    cells=$(awk -F'\t' '$1 == "cells" { print $2 }' "$run/summary.tsv")
    if [ -f "$run/abstracts.tsv" ]; then
      while IFS=$'\t' read -r cell count sub; do
        sub_cells=$(total_cells "$sub") || return 1
        cells=$((cells + count * (sub_cells - 1)))
      done < "$run/abstracts.tsv"
    fi
    echo "$cells"
  }

  # Worst setup slack of a run by kind of clock: mesh, core (every core clock) and host
  worst_by_kind() {
    awk -F'\t' -v unit="$2" '
      $1 == "slack" {
        kind = $2; sub(/^clk_/, "", kind); sub(/_[0-9]+$/, "", kind)
        if ($3 == "none") { none[kind] = 1; next }
        if (!(kind in worst) || $3 + 0 < worst[kind] + 0) { worst[kind] = $3; end[kind] = $4 }
      }
      END {
        for (kind in none) if (!(kind in worst)) print kind "\tnone\t-\t" unit
        for (kind in worst) print kind "\t" worst[kind] "\t" end[kind] "\t" unit
      }' "$1/summary.tsv" | sort
  }

  printf '%-12s %-16s %9s %10s %12s %7s %7s  %-5s %10s %9s  %s\n' unit top cells 'all cells' area \
    seconds 'peak MB' clock 'slack ps' estimate 'worst endpoint' > "$table"
  for unit in $units; do
    local run=$dir/$unit
    if [ ! -f "$run/summary.tsv" ] || ! grep -q '"end": *"pass"' "$run/run.json" 2> /dev/null; then
      printf '%-12s %s\n' "$unit" 'FAIL: the run did not finish' >> "$table"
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

    local top cells all area seconds memory kind slack endpoint rows=0
    top=$(awk -F'\t' '$1 == "top" { print $2 }' "$run/summary.tsv")
    cells=$(awk -F'\t' '$1 == "cells" { print $2 }' "$run/summary.tsv")
    area=$(awk -F'\t' '$1 == "area" { print $2 }' "$run/summary.tsv")
    all=$(total_cells "$run") || all=unread
    read -r seconds memory < "$run/time.txt"
    memory=$((memory / 1024))

    # Slack of the netlist by capturing clock, with ideal clocks and no repair
    # In an array every path of a core clock may lie inside the abstracts, which the table of
    # arrays below covers.
    while IFS=$'\t' read -r kind slack endpoint _; do
      rows=$((rows + 1))
      if [ "$slack" = none ] && [ -s "$run/abstracts.tsv" ]; then
        endpoint='(no path outside the abstracts)'
      elif [ "$slack" = none ] || [[ $slack == -* ]]; then
        status=1
      fi
      printf '%-12s %-16s %9s %10s %12s %7s %7s  %-5s %10s %9s  %s\n' "$unit" "$top" "$cells" "$all" \
        "$area" "${seconds%.*}" "$memory" "$kind" "$slack" "$estimate" "$endpoint" >> "$table"
    done < <(worst_by_kind "$run" "$unit")
    if [ "$rows" -eq 0 ]; then
      printf '%-12s %s\n' "$unit" 'FAIL: no clock was timed' >> "$table"
      status=1
    fi
  done

  # Each array with the units inside its abstracts: the worst slack of each kind of clock over
  # the array's own paths and those inside every unit
  local arrays=
  for unit in $units; do
    if [ -s "$dir/$unit/abstracts.tsv" ]; then
      arrays="$arrays $unit"
    fi
  done
  if [ -n "$arrays" ]; then
    {
      echo
      echo "Units with abstracts, over their own paths and every unit inside (worst of each kind of clock)"
      printf '%-12s %-5s %10s  %-12s %s\n' unit clock 'slack ps' 'set in' endpoint
    } >> "$table"
    for unit in $arrays; do
      local runs=$dir/$unit pending sub
      pending=$dir/$unit
      while [ -n "$pending" ]; do
        local next=
        for run in $pending; do
          if [ -f "$run/abstracts.tsv" ]; then
            while IFS=$'\t' read -r _ _ sub; do
              runs="$runs $sub"
              next="$next $sub"
            done < "$run/abstracts.tsv"
          fi
        done
        pending=$next
      done
      local rows
      rows=$(for run in $runs; do
        if [ -f "$run/summary.tsv" ]; then
          worst_by_kind "$run" "$(basename "$run")"
        else
          printf 'all\tnone\t-\t%s\n' "$(basename "$run")"
        fi
      done | awk -F'\t' -v array="$unit" '
        { seen[$1] = 1 }
        $2 == "none" { next }
        !($1 in worst) || $2 + 0 < worst[$1] + 0 { worst[$1] = $2; end[$1] = $3; where[$1] = $4 }
        END {
          for (kind in seen) {
            if (kind in worst) printf "%-12s %-5s %10s  %-12s %s\n", array, kind, worst[kind], where[kind], end[kind]
            else printf "%-12s %-5s %10s  %-12s %s\n", array, kind, "none", "-", "no timed path"
          }
        }' | sort)
      echo "$rows" >> "$table"
      if echo "$rows" | awk '$3 == "none" || $3 ~ /^-/ { bad = 1 } END { exit !bad }'; then
        status=1
      fi
    done
  fi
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
    --abstracts) abstracts=$2 ;;
    --model) model=$2 ;;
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
for path in $files $abstracts "$sdc" "$platform/lib/NLDM" "$platform/lef"; do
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
  case $list in
    *.sv | *.v) echo "$list" ;;
    *) flatten "$list" ;;
  esac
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

# A unit synthesized before stands in the design as a cell of its abstract, after the macros
macro_libs="$macro_libs $abstracts"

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

# Timing abstract for the units that take this one as a cell, from the same constraints
if [ "$model" = 1 ]; then
  if ! ABSTRACT_LIBS="$cell_libs $macro_libs" ABSTRACT_NETLIST=$out/netlist.v ABSTRACT_TOP=$top \
    ABSTRACT_SDC=$sdc ABSTRACT_OUT=$out/abstract.lib \
    "${STA:-sta}" -no_init -exit "$script_dir/abstract.tcl" > "$out/abstract.log" 2>&1; then
    tail -n 20 "$out/abstract.log"
    echo "synth: the timing abstract of $top failed (log in $out/abstract.log)" >&2
    exit 1
  fi
  if ! grep -q "cell (\"$top\")" "$out/abstract.lib" 2> /dev/null; then
    echo "synth: $out/abstract.lib has no cell $top" >&2
    exit 1
  fi
fi

# Places of each abstract in the netlist, for the cell count of the whole
: > "$out/abstracts.tsv"
for lib in $abstracts; do
  cell=$(sed -n 's/^ *cell *("\([^"]*\)").*/\1/p' "$lib" | head -n 1)
  count=$(grep -c -E "^ *$cell +[^ ]+ *\(" "$out/netlist.v" || true)
  printf '%s\t%s\t%s\n' "$cell" "$count" "$(dirname "$lib")" >> "$out/abstracts.tsv"
done
