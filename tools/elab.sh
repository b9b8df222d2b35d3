#!/usr/bin/env bash
# Synthesis lint of one top, with the macro models read as trusted black boxes
set -euo pipefail

syn=${SYN:-gatesyn}
top=
files=
params=
macros=
clock_gate=
out=

while [ $# -gt 0 ]; do
  case $1 in
    --top) top=$2 ;;
    --files) files=$2 ;;
    --params) params=$2 ;;
    --macros) macros=${2%/} ;;
    --clock-gate) clock_gate=$2 ;;
    --out) out=$2 ;;
    *) echo "elab: unknown option $1" >&2; exit 2 ;;
  esac
  shift 2
done

for option in top files macros clock_gate out; do
  if [ -z "${!option}" ]; then
    echo "elab: --${option//_/-} is required" >&2
    exit 2
  fi
done
for list in $files; do
  if [ ! -f "$list" ]; then
    echo "elab: file list $list is missing" >&2
    exit 1
  fi
done
mkdir -p "$out"

# Flatten nested file lists
# A macro model named twice would be refused, and one read as design would be
# judged by the chip rules although it is a simulation model. So every file
# under the macro folder is taken out of the list and given as trusted.
flatten() {
  awk '
    function read_list(name,   line, words, count, i, base, path) {
      if ((getline line < name) < 0) {
        print "elab: cannot read file list " name > "/dev/stderr"
        failed = 1
        return
      }
      close(name)
      base = name
      sub(/[^\/]*$/, "", base)
      while ((getline line < name) > 0) {
        sub(/\/\/.*/, "", line)
        sub(/#.*/, "", line)
        count = split(line, words)
        for (i = 1; i <= count; i++) {
          if ((words[i] == "-f" || words[i] == "-F") && i < count) {
            path = words[++i]
            if (words[i - 1] == "-F" && path !~ /^\//) path = base path
            read_list(path)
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

: > "$out/words.txt"
for list in $files; do
  flatten "$list" >> "$out/words.txt"
done

sources=$out/sources.f
macro_args=()
: > "$sources"
while read -r word; do
  path=${word#./}
  if [ "${path#"$macros"/}" != "$path" ]; then
    module=$(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_$]*\).*/\1/p' "$path" | head -n 1)
    if [ -z "$module" ]; then
      echo "elab: no module found in $path" >&2
      exit 1
    fi
    macro_args+=(--ours "$path" --blackbox "$module")
  else
    echo "$word" >> "$sources"
  fi
done < "$out/words.txt"

param_args=()
for assignment in $params; do
  param_args+=(-G "$assignment")
done

command=("$syn" --run-record "$out/run.json" lint --top "$top" --rules chip --no-latches
  --blackbox "$clock_gate" "${macro_args[@]}" "${param_args[@]}" -f "$sources")
echo "${command[*]}" > "$out/command.txt"

status=0
"${command[@]}" > "$out/lint.log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  cat "$out/lint.log"
  echo "elab: $top failed with exit code $status (log in $out/lint.log)" >&2
  exit 1
fi
if ! grep -q '"end": *"pass"' "$out/run.json"; then
  echo "elab: $top exited with 0, but its run record does not say pass ($out/run.json)" >&2
  exit 1
fi
