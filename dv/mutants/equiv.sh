#!/usr/bin/env bash
# Equivalence of one mutant row with the RTL by eqy, on copies of rtl/ and the equivalence harnesses
set -euo pipefail

usage() {
  echo "usage: $0 --id ID --table T --config EQY --list F --dir D --timeout SECONDS [--jobs N]" >&2
  exit 2
}

id= table= config= list= dir= timeout_s= jobs=1
while [ $# -gt 0 ]; do
  [ $# -ge 2 ] || usage
  case $1 in
    --id) id=$2 ;;
    --table) table=$2 ;;
    --config) config=$2 ;;
    --list) list=$2 ;;
    --dir) dir=$2 ;;
    --timeout) timeout_s=$2 ;;
    --jobs) jobs=$2 ;;
    *) usage ;;
  esac
  shift 2
done
[ -n "$id" ] && [ -n "$table" ] && [ -n "$config" ] && [ -n "$list" ] && [ -n "$dir" ] && [ -n "$timeout_s" ] \
  || usage

# The outcome goes to $dir/outcome, where the mutant summary reads it
rm -rf "$dir"
mkdir -p "$dir"
start=$SECONDS

fail() {
  printf '%s\tnot proved\t%s\t%s\n' "$id" "$((SECONDS - start))" "$1" > "$dir/outcome"
  echo "equiv: FAIL $id: $1"
  exit 1
}

command -v eqy > /dev/null || fail "eqy is not installed"
[ -f "$config" ] || fail "config $config is missing"
[ -f "$table" ] || fail "table $table is missing"

# The row
field() {
  awk -F '\t' -v id="$id" -v column="$1" '!/^#/ && $1 == id { print $column; exit }' "$table"
}
file=$(field 3)
line=$(field 4)
old=$(field 5)
new=$(field 6)
status=$(field 10)
[ -n "$file" ] || fail "no row $id in $table"
[ -z "$status" ] || fail "row $id is not active ($status)"

# Copies of the RTL and the harnesses, the fault in the gate copy alone
mkdir -p "$dir/gold" "$dir/gate"
for copy in gold gate; do
  git ls-files -z --cached --others --exclude-standard rtl dv/mutants/equiv \
    | tar --null -T - -cf - | tar -xf - -C "$dir/$copy"
done
[ "$(sed -n "${line}p" "$dir/gate/$file")" = "$old" ] || fail "$file:$line no longer holds the old text"
NEW_TEXT=$new awk -v target="$line" 'NR == target { print ENVIRON["NEW_TEXT"]; next } { print }' \
  "$dir/gate/$file" > "$dir/gate/$file.mutant"
mv "$dir/gate/$file.mutant" "$dir/gate/$file"
[ "$(sed -n "${line}p" "$dir/gate/$file")" = "$new" ] || fail "the fault could not be applied to $file:$line"
if cmp -s "$dir/gold/$file" "$dir/gate/$file"; then
  fail "the gate copy of $file is the same as the gold copy"
fi

# Flat source lists of each copy, nested lists expanded
expand() {
  local list=$1 prefix=$2 entry
  while read -r entry; do
    case $entry in
      '' | '#'* | '//'*) ;;
      '-f '*) expand "${entry#-f }" "$prefix" ;;
      *) echo "$prefix/$entry" ;;
    esac
  done < "$list"
}
[ -f "$list" ] || fail "file list $list is missing"
for copy in gold gate; do
  expand "$list" "$copy" > "$dir/$copy.f"
done

# eqy, which must end with every partition proved
cp "$config" "$dir/$id.eqy"
rc=0
(cd "$dir" && timeout "$timeout_s" eqy -f -j "$jobs" "$id.eqy") > "$dir/eqy.log" 2>&1 || rc=$?
grep -E 'Could not prove|Failed to prove|Successfully proved designs|ERROR' "$dir/eqy.log" | tail -n 20 || true
if [ "$rc" -eq 124 ]; then
  fail "no answer from eqy within $timeout_s s ($dir/eqy.log)"
fi
if [ "$rc" -ne 0 ] || ! grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
  fail "eqy did not prove the row equivalent, exit $rc ($dir/eqy.log)"
fi
printf '%s\tproved\t%s\t%s\n' "$id" "$((SECONDS - start))" "eqy proved every partition" > "$dir/outcome"
echo "equiv: PASS $id: eqy proved the mutant equivalent to the RTL"
