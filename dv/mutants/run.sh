#!/usr/bin/env bash
# Mutant runner behind make mutants: one mutant on a copy of the work tree, the row list, or the verdict
set -euo pipefail

usage() {
  echo "usage: $0 mutant --id ID --table T --dir D --sim S --timeout SECONDS --build-check CMD [--tests 'N..']" >&2
  echo "         [--seconds FILE] [--keep 1]" >&2
  echo "       $0 list --table T --units 'U..' [--rows 'ID..'] [--tests 1]" >&2
  echo "       $0 summary --table T --waivers W --units 'U..' [--rows 'ID..'] --dir D" >&2
  echo "       $0 killers --table T --units 'U..' [--rows 'ID..'] --dir D" >&2
  exit 2
}

[ $# -ge 1 ] || usage
mode=$1
shift

id= table= dir= sim= timeout_s= build_check= tests= keep=0 units= waivers= seconds_table= selected_rows=
while [ $# -gt 0 ]; do
  [ $# -ge 2 ] || usage
  case $1 in
    --id) id=$2 ;;
    --table) table=$2 ;;
    --dir) dir=$2 ;;
    --sim) sim=$2 ;;
    --timeout) timeout_s=$2 ;;
    --build-check) build_check=$2 ;;
    --tests) tests=$2 ;;
    --keep) keep=$2 ;;
    --units) units=$2 ;;
    --waivers) waivers=$2 ;;
    --seconds) seconds_table=$2 ;;
    --rows) selected_rows=$2 ;;
    *) usage ;;
  esac
  shift 2
done

# Table rows: id unit file line old new class operator tests status
rows() {
  awk -F '\t' '!/^#/ && $1 != "id" && NF > 0' "$1"
}

field() {
  rows "$table" | awk -F '\t' -v id="$1" -v column="$2" '$1 == id { print $column; exit }'
}

# Active rows of the enabled units, or of the selected ones alone; a row marked removed has left the set
list_rows() {
  [ -f "$table" ] || { echo "mutants: FAIL: table $table is missing" >&2; exit 1; }
  rows "$table" | awk -F '\t' -v units="$units" -v selected="$selected_rows" '
    BEGIN {
      n = split(units, list, " "); for (i = 1; i <= n; i++) on[list[i]] = 1
      n = split(selected, list, " "); for (i = 1; i <= n; i++) picked[list[i]] = 1
    }
    ($2 in on) && $10 !~ /^removed/ && (selected == "" || ($1 in picked)) { print }'
}

list() {
  if [ -n "$tests" ]; then
    list_rows | cut -f 9 | tr ',' '\n' | awk 'NF && !seen[$0]++' | tr '\n' ' '
  else
    list_rows | cut -f 1 | tr '\n' ' '
  fi
  echo
}

# Outcome: killed, survived, or one of the no-kill results (line gone, build error, time-out, no verdict)
write_outcome() {
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$1" "$((SECONDS - start))" "$2" > "$dir/outcome"
  printf '%-6s %-14s %-11s (%s s) %s\n' "$id" "$unit" "$1" "$((SECONDS - start))" "$2"
  if [ "$keep" != 1 ]; then
    rm -rf "$tree"
  fi
  exit 0
}

# Tests in the simulator under make test, within a wall-clock limit
run_tests() {
  timeout "$2" make -C "$tree" --no-print-directory test TESTS="$1" TEST_SIMULATORS="$sim" \
    TEST_TIMEOUT="$timeout_s" BUILD=build >> "$dir/logs/test.log" 2>&1
}

# Tests by their seconds in the simulator, as the time table gives them, with unknown ones last
shortest_first() {
  if [ -z "$seconds_table" ] || [ ! -f "$seconds_table" ]; then
    echo "$1"
    return 0
  fi
  echo "$1" | tr ' ' '\n' | awk -v sim="$sim" '
    FNR == NR { if (!/^#/ && NF == 3 && $1 == sim) seconds[$2] = $3; next }
    NF { print (($1 in seconds) ? seconds[$1] : 1e9), ++n, $1 }' "$seconds_table" - \
    | sort -k1,1n -k2,2n | cut -d ' ' -f 3
}

# Killed when a test reports a failure; a time-out or a build failure decides nothing
judge() {
  local name=$1 result status reason log
  result=$tree/build/test/$sim/$name/result
  log=$tree/build/test/$sim/$name/run.log
  [ -f "$log" ] && head -n 1000 "$log" > "$dir/logs/$name.log"
  if [ ! -f "$result" ]; then
    undecided="$undecided $name: no result;"
    return 0
  fi
  IFS=$'\t' read -r status _ _ _ reason < "$result"
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  elif [[ $reason == "timed out"* ]]; then
    undecided="$undecided $name: time-out;"
  elif [[ $reason == "build "* ]] || [[ $reason == "no build status"* ]]; then
    undecided="$undecided $name: build error;"
  elif [[ $reason == "no 'PASS $name' line" ]] || { [ -f "$log" ] && grep -q -E "$TEST_ERROR_RE" "$log"; }; then
    [ -n "$killed" ] || first_reason=$reason
    killed="$killed $name"
  else
    undecided="$undecided $name: $reason;"
  fi
}

mutant() {
  [ -n "$id" ] && [ -n "$table" ] && [ -n "$dir" ] && [ -n "$sim" ] && [ -n "$timeout_s" ] && [ -n "$build_check" ] \
    || usage
  : "${TEST_ERROR_RE:?TEST_ERROR_RE must hold the error lines of the simulators}"
  start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir/logs"
  tree=$dir/tree
  local file= line= old= new= test_list

  # The row, or the baseline with no fault
  if [ "$id" = base ]; then
    unit=base
    test_list=$tests
  else
    [ -f "$table" ] || { unit=-; write_outcome "no verdict" "table $table is missing"; }
    unit=$(field "$id" 2)
    [ -n "$unit" ] || { unit=-; write_outcome "no verdict" "no row $id in $table"; }
    file=$(field "$id" 3)
    line=$(field "$id" 4)
    old=$(field "$id" 5)
    new=$(field "$id" 6)
    test_list=$(field "$id" 9 | tr ',' ' ')
  fi
  [ -n "$test_list" ] || write_outcome "no verdict" "no test is named"

  # Copy of the work tree, tracked and untracked files alike, without ignored ones
  git rev-parse --is-inside-work-tree > /dev/null 2>&1 || write_outcome "no verdict" "not a git work tree"
  mkdir -p "$tree"
  # A compiler's temporary file in the work tree may change or go while it is read (a build
  # beside this one): tar then exits 1 and the copy holds what it read; 2 or more is fatal.
  local tar_rc=0
  git ls-files -z --cached --others --exclude-standard \
    | while IFS= read -r -d '' path; do [ -e "$path" ] && printf '%s\0' "$path"; done \
    | { tar --null -T - --ignore-failed-read --warning=no-file-changed --warning=no-file-removed \
          -cf - || [ $? -eq 1 ]; } \
    | tar -xf - -C "$tree" || tar_rc=$?
  [ "$tar_rc" -eq 0 ] || write_outcome "no verdict" "the work tree could not be copied (tar exit $tar_rc)"

  # The fault, on the exact line the table names
  if [ "$id" != base ]; then
    if [ ! -f "$tree/$file" ] || [ "$(sed -n "${line}p" "$tree/$file")" != "$old" ]; then
      write_outcome "line gone" "$file:$line no longer holds the old text"
    fi
    NEW_TEXT=$new awk -v target="$line" 'NR == target { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "$tree/$file" > "$tree/$file.mutant"
    mv "$tree/$file.mutant" "$tree/$file"
    if [ "$(sed -n "${line}p" "$tree/$file")" != "$new" ] || [ "$old" = "$new" ]; then
      write_outcome "no verdict" "the fault could not be applied to $file:$line"
    fi
  fi

  # Every test build must still elaborate, because a build error is no kill
  local builds build files top params param file_list
  builds=$(make -C "$tree" --no-print-directory -s TESTS="$test_list" --eval \
    'mutant-builds: ; @$(foreach t,$(TESTS),echo "$(or $($(t)_FILES),-)|$(or $($(t)_TOP),-)|$($(t)_PARAMS)";)' \
    mutant-builds | sort -u) || write_outcome "no verdict" "make could not list the test builds"
  while IFS='|' read -r files top params; do
    [ -n "$files" ] || continue
    if [ "$files" = - ] || [ "$top" = - ]; then
      write_outcome "no verdict" "a test of $test_list has no file list or top"
    fi
    build="$build_check --top-module $top"
    for file_list in $files; do build="$build -f $file_list"; done
    for param in $params; do build="$build -G$param"; done
    if ! (cd "$tree" && timeout "$timeout_s" bash -c "$build") > "$dir/logs/build_$top.log" 2>&1; then
      write_outcome "build error" "$top does not build ($dir/logs/build_$top.log)"
    fi
  done <<< "$builds"

  # The baseline runs every test at once on the make jobs it is given
  local name rc=0 killed= undecided= passed=0 first_reason= remaining deadline=$((SECONDS + timeout_s))
  if [ "$id" = base ]; then
    run_tests "$test_list" "$timeout_s" || rc=$?
    if [ "$rc" -eq 124 ]; then
      write_outcome "time-out" "the tests took over $timeout_s s"
    fi
    for name in $test_list; do
      judge "$name"
    done
  fi

  # A row runs its tests one at a time, shortest first, and stops at the first that fails
  if [ "$id" != base ]; then
    for name in $(shortest_first "$test_list"); do
      remaining=$((deadline - SECONDS))
      [ "$remaining" -gt 0 ] || write_outcome "time-out" "the tests took over $timeout_s s"
      rc=0
      run_tests "$name" "$remaining" || rc=$?
      if [ "$rc" -eq 124 ]; then
        write_outcome "time-out" "the tests took over $timeout_s s"
      fi
      judge "$name"
      [ -z "$killed" ] || break
    done
  fi

  if [ "$id" = base ]; then
    if [ -z "$killed" ] && [ -z "$undecided" ]; then
      write_outcome passed "$passed tests"
    fi
    write_outcome failed "${killed:+failed:$killed;}${undecided}"
  fi
  if [ -n "$killed" ]; then
    write_outcome killed "by${killed}, first: $first_reason"
  elif [[ $undecided == *time-out* ]]; then
    write_outcome time-out "${undecided# }"
  elif [[ $undecided == *"build error"* ]]; then
    write_outcome "build error" "${undecided# }"
  elif [ -n "$undecided" ]; then
    write_outcome "no verdict" "${undecided# }"
  fi
  write_outcome survived "$passed tests passed"
}

# The test that caught each killed row, once each, for the unmutated copy to run
killers() {
  [ -n "$table" ] && [ -n "$dir" ] || usage
  local row_id status detail
  for row_id in $(list_rows | cut -f 1); do
    [ -f "$dir/$row_id/outcome" ] || continue
    IFS=$'\t' read -r _ _ status _ detail < "$dir/$row_id/outcome"
    [ "$status" = killed ] || continue
    detail=${detail#by }
    echo "${detail%%, first:*}" | tr ' ' '\n'
  done | awk 'NF && !seen[$0]++' | tr '\n' ' '
  echo
}

# Verdict over the enabled units: every row killed or waived, and the baseline passing
summary() {
  [ -n "$table" ] && [ -n "$waivers" ] && [ -n "$dir" ] || usage
  local failed=0 killed=0 proved=0 waived=0 total=0 unit_name ids row_id waiver_count reason
  if [ -z "$units" ]; then
    echo "mutants: FAIL: no unit is enabled (MUTANT_UNITS is empty)"
    return 1
  fi
  [ -f "$table" ] || { echo "mutants: FAIL: table $table is missing"; return 1; }
  [ -f "$waivers" ] || { echo "mutants: FAIL: waiver list $waivers is missing"; return 1; }

  for unit_name in $units; do
    if ! rows "$table" | awk -F '\t' -v u="$unit_name" '$2 == u && $10 !~ /^removed/ { found = 1 } END { exit !found }'; then
      echo "mutants: FAIL: unit $unit_name has no row in $table"
      failed=1
    fi
  done

  # A selected row that does not run, because it is unknown, removed or outside the units, fails
  for row_id in $selected_rows; do
    if ! list_rows | awk -F '\t' -v id="$row_id" '$1 == id { found = 1 } END { exit !found }'; then
      echo "mutants: FAIL: selected row $row_id is not an active row of the units $units"
      failed=1
    fi
  done

  # Waivers: at most two, each with its reason and its row
  waiver_count=$(awk -F '\t' '!/^#/ && NF' "$waivers" | wc -l)
  if [ "$waiver_count" -gt 2 ]; then
    echo "mutants: FAIL: $waiver_count waivers, at most two are allowed"
    failed=1
  fi
  while IFS=$'\t' read -r row_id reason; do
    [ -n "$row_id" ] || continue
    if [ -z "${reason// /}" ]; then
      echo "mutants: FAIL: waiver of $row_id has no reason"
      failed=1
    fi
    if [ -z "$(field "$row_id" 1)" ]; then
      echo "mutants: FAIL: waiver of $row_id names no row of $table"
      failed=1
    fi
  done < <(awk -F '\t' '!/^#/ && NF' "$waivers")

  echo
  echo "Mutant results"
  local base_status
  if [ -f "$dir/base/outcome" ]; then
    IFS=$'\t' read -r _ _ base_status _ reason < "$dir/base/outcome"
  else
    base_status=missing reason="no outcome"
  fi
  printf '  %-6s %-14s %-7s %-12s %-11s %s\n' base - - - "$base_status" "$reason"
  if [ "$base_status" != passed ]; then
    failed=1
  fi

  ids=$(list_rows | cut -f 1)
  local outcome seconds detail class operator note proof proof_seconds proof_detail
  for row_id in $ids; do
    total=$((total + 1))
    class=$(field "$row_id" 7)
    operator=$(field "$row_id" 8)
    unit_name=$(field "$row_id" 2)
    if [ -f "$dir/$row_id/outcome" ]; then
      IFS=$'\t' read -r _ _ outcome seconds detail < "$dir/$row_id/outcome"
    else
      outcome=missing seconds=- detail="no outcome"
    fi
    note=
    if [ "$outcome" = survived ] && [ -f "$dir/equiv/$row_id/outcome" ]; then
      IFS=$'\t' read -r _ proof proof_seconds proof_detail < "$dir/equiv/$row_id/outcome"
      if [ "$proof" = proved ]; then
        outcome=proved
        proved=$((proved + 1))
        detail="$proof_detail in $proof_seconds s"
      else
        note=" (eqy: $proof_detail)"
      fi
    fi
    if awk -F '\t' -v id="$row_id" '!/^#/ && $1 == id { found = 1 } END { exit !found }' "$waivers"; then
      if [ "$outcome" = survived ]; then
        outcome=waived
        waived=$((waived + 1))
      else
        note=" (waived, but $outcome)"
      fi
    fi
    case $outcome in
      killed) killed=$((killed + 1)) ;;
      proved | waived) ;;
      *) failed=1 ;;
    esac
    printf '  %-6s %-14s %-7s %-12s %-11s %5s s  %s%s\n' "$row_id" "$unit_name" "$class" "$operator" "$outcome" \
      "$seconds" "$detail" "$note"
  done

  echo
  echo "mutants: $killed killed, $proved proved equivalent, $waived waived," \
    "$((total - killed - proved - waived)) not killed, of $total in units: $units"
  [ -z "$selected_rows" ] || echo "mutants: selected rows alone: $selected_rows"
  if [ "$failed" -ne 0 ]; then
    echo "mutants: FAIL"
    return 1
  fi
  echo "mutants: PASS"
}

case $mode in
  mutant) mutant ;;
  list) list ;;
  summary) summary ;;
  killers) killers ;;
  *) usage ;;
esac
