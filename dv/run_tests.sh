#!/usr/bin/env bash
# Test runner behind make test: builds, runs one test, or sums up the results
set -euo pipefail

usage() {
  echo "usage: $0 build --dir D --files F --top T --timeout SECONDS --command CMD" >&2
  echo "       $0 run --name N --sim S --dir D --files F --top T --timeout SECONDS [--built D] --command CMD" >&2
  echo "       $0 summary --dir D --pairs 'SIM/NAME..' --tests 'N..' --known FILE" >&2
  echo "       $0 order --table FILE --pairs 'SIM/NAME..' --builds 'NAME=KEY..' --timeouts 'NAME=SECONDS..'" >&2
  echo "       $0 seconds --table FILE [--dir D] [--log FILE]" >&2
  exit 2
}

[ $# -ge 1 ] || usage
mode=$1
shift

name= sim= dir= files= top= timeout_s= built= command= pairs= tests= known= table= builds= timeouts= log=
while [ $# -gt 0 ]; do
  [ $# -ge 2 ] || usage
  case $1 in
    --name) name=$2 ;;
    --sim) sim=$2 ;;
    --dir) dir=$2 ;;
    --files) files=$2 ;;
    --top) top=$2 ;;
    --timeout) timeout_s=$2 ;;
    --built) built=$2 ;;
    --command) command=$2 ;;
    --pairs) pairs=$2 ;;
    --tests) tests=$2 ;;
    --known) known=$2 ;;
    --table) table=$2 ;;
    --builds) builds=$2 ;;
    --timeouts) timeouts=$2 ;;
    --log) log=$2 ;;
    *) usage ;;
  esac
  shift 2
done

run_nice=${TEST_RUN_NICE:-0}
error_re=${TEST_ERROR_RE:-}
if [ -z "$error_re" ] && [ "$mode" != order ] && [ "$mode" != seconds ]; then
  echo "$0: TEST_ERROR_RE must hold the error lines of the simulators" >&2
  exit 2
fi

check_registration() {
  local list
  if [ -z "$files" ] || [ -z "$top" ]; then
    echo "not registered (no _FILES or _TOP)"
    return
  fi
  for list in $files; do
    if [ ! -f "$list" ]; then
      echo "file list $list is missing"
      return
    fi
  done
}

first_error() {
  grep -m 1 -E "$error_re" "$1" | tr '\t' ' ' | cut -c 1-100
}

# One build shared by the tests of one file list, top and parameters
# The status file holds OK, or FAIL and the reason.
build_one() {
  mkdir -p "$dir"
  rm -f "$dir/status"
  local start=$SECONDS problem rc=0
  problem=$(check_registration)
  if [ -n "$problem" ]; then
    echo "FAIL $problem" > "$dir/status"
    return
  fi
  timeout "$timeout_s" bash -c "$command" > "$dir/build.log" 2>&1 < /dev/null || rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "FAIL build timed out after $timeout_s s ($dir/build.log)" > "$dir/status"
  elif [ "$rc" -ne 0 ]; then
    echo "FAIL build failed with exit code $rc ($dir/build.log)" > "$dir/status"
  else
    echo OK > "$dir/status"
  fi
  echo "$((SECONDS - start))" > "$dir/seconds"
  echo "built $(basename "$dir") in $((SECONDS - start)) s: $(cat "$dir/status")"
}

# One test on one simulator
# The result file holds one line: status, simulator, test, seconds, reason.
run_one() {
  mkdir -p "$dir"
  # Coverage data left by an earlier run must never be merged with this one's result
  rm -f "$dir/result" "$dir/run.log" "$dir/coverage.dat"
  local start=$SECONDS status=PASS reason rc=0
  reason=$(check_registration)
  [ -z "$reason" ] || status=FAIL

  if [ "$status" = PASS ] && [ -n "$built" ]; then
    if [ ! -f "$built/status" ]; then
      status=FAIL reason="no build status in $built"
    elif [ "$(cat "$built/status")" != OK ]; then
      status=FAIL reason=$(sed 's/^FAIL //' "$built/status")
    fi
  fi

  if [ "$status" = PASS ]; then
    # A failing test that prints without end must not fill the disk: 1 GiB of log ends it. Runs
    # yield to the Verilator builds, whose tests wait for them, so a run is niced below them.
    (ulimit -f 2097152 && nice -n "$run_nice" timeout "$timeout_s" bash -c "$command") > "$dir/run.log" 2>&1 \
      < /dev/null || rc=$?
    if [ "$rc" -eq 124 ]; then
      status=FAIL reason="timed out after $timeout_s s"
    elif [ "$rc" -ne 0 ]; then
      status=FAIL reason="exit code $rc"
      if grep -q -E "$error_re" "$dir/run.log"; then
        reason="$reason, $(first_error "$dir/run.log")"
      elif [ -s "$dir/run.log" ]; then
        reason="$reason, $(tail -n 1 "$dir/run.log" | tr '\t' ' ' | cut -c 1-100)"
      fi
    elif ! grep -q -E "^PASS $name([[:space:]]|$)" "$dir/run.log"; then
      status=FAIL reason="no 'PASS $name' line"
    elif grep -q -E "$error_re" "$dir/run.log"; then
      status=FAIL reason="error line: $(first_error "$dir/run.log")"
    fi
  fi

  printf '%s\t%s\t%s\t%s\t%s\n' "$status" "$sim" "$name" "$((SECONDS - start))" "$reason" > "$dir/result"
  printf '%-5s %-10s %s (%s s) %s\n' "$status" "$sim" "$name" "$((SECONDS - start))" "$reason"
}

# All results, figures and the totals
summarize() {
  if [ ! -f "$known" ]; then
    echo "test: known-failure list $known is missing"
    echo "test: 0 passed, 1 failed"
    return 1
  fi
  if [ -z "$tests" ]; then
    echo "test: no test is registered"
    echo "test: 0 passed, 1 failed"
    return 1
  fi

  local known_names passed=0 failed=0 known_failed=0 figures="$dir/figures.txt"
  known_names=$(sed -e 's/#.*//' "$known" | awk 'NF { print $1 }')
  : > "$figures"

  echo
  echo "Test results"
  local test_name sim_name result status seconds reason listed pair
  for test_name in $tests; do
    listed=no
    if grep -q -x -F "$test_name" <<< "$known_names"; then
      listed=yes
    fi
    for pair in $pairs; do
      [ "${pair#*/}" = "$test_name" ] || continue
      sim_name=${pair%%/*}
      result=$dir/$sim_name/$test_name/result
      if [ -f "$result" ]; then
        IFS=$'\t' read -r status _ _ seconds reason < "$result"
      else
        status=FAIL seconds=- reason="no result"
      fi
      if [ -f "$dir/$sim_name/$test_name/run.log" ]; then
        grep -E '^FIGURE ' "$dir/$sim_name/$test_name/run.log" | sed "s|^|$sim_name $test_name |" >> "$figures" || true
      fi
      if [ "$status" = PASS ]; then
        passed=$((passed + 1))
        [ "$listed" = yes ] && reason="passes but is listed as a known failure"
      elif [ "$listed" = yes ]; then
        status=KNOWN
        known_failed=$((known_failed + 1))
      else
        failed=$((failed + 1))
      fi
      printf '  %-5s %-10s %-32s %5s s  %s\n' "$status" "$sim_name" "$test_name" "$seconds" "$reason"
    done
  done

  echo
  echo "Figures ($figures)"
  if [ -s "$figures" ]; then
    sed 's/^/  /' "$figures"
  else
    echo "  none"
  fi
  if grep -q -w MISS "$figures"; then
    echo "Missed targets"
    grep -w MISS "$figures" | sed 's/^/  /'
  fi

  echo
  echo "known failures: $known_failed"
  echo "test: $passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

# Start order of the builds and test runs, longest first
# A run is ranked by its seconds in the table, a build by its own seconds plus those of its longest
# test, so the top-level builds come first and a long test never starts last. A run the table does
# not know is ranked by its own time-out if it has one, and last if not. Equal ranks keep the order
# of the fragments. Prints one item a line, build:KEY or SIM/NAME.
order() {
  [ -f "$table" ] || { echo "$0: time table $table is missing" >&2; exit 1; }
  awk -v pairs="$pairs" -v builds="$builds" -v timeouts="$timeouts" '
    !/^#/ && NF == 3 { seconds[$1 "/" $2] = $3 }
    END {
      n = split(timeouts, list, " ")
      for (i = 1; i <= n; i++) { split(list[i], f, "="); timeout[f[1]] = f[2] }
      n = split(builds, list, " ")
      for (i = 1; i <= n; i++) { split(list[i], f, "="); key_of[f[1]] = f[2] }
      n = split(pairs, list, " ")
      for (i = 1; i <= n; i++) {
        pair = list[i]; test = pair; sub(/^[^\/]*\//, "", test)
        rank = (pair in seconds) ? seconds[pair] : ((test in timeout) ? timeout[test] : 0)
        items[++count] = pair; ranks[count] = rank
        if (pair ~ /^verilator\// && (test in key_of)) {
          key = key_of[test]
          if (!(key in longest)) { order_of_key[++keys] = key; longest[key] = rank }
          else if (rank > longest[key]) longest[key] = rank
        }
      }
      for (k = 1; k <= keys; k++) {
        key = order_of_key[k]
        rank = longest[key] + (("build/" key) in seconds ? seconds["build/" key] : 0)
        items[++count] = "build:" key; ranks[count] = rank
        # A build is ranked ahead of any run of equal rank
        builds_first[count] = 1
      }
      for (i = 1; i <= count; i++) printf "%d %d %d %s\n", ranks[i], (i in builds_first), -i, items[i]
    }' "$table" | sort -k1,1nr -k2,2nr -k3,3nr | awk '{ print $4 }'
}

# The time table from measured runs: the seconds of each passing run and each build that the
# result folders under --dir or the summary lines of a make test log hold, over the entries of
# --table. A failed run may have stopped early, so it keeps the entry it had.
seconds_table() {
  {
    if [ -f "$table" ]; then
      sed -e '/^#/d' "$table"
    fi
    if [ -n "$log" ]; then
      awk '$1 == "PASS" && $5 == "s" && $4 ~ /^[0-9]+$/ { print $2, $3, $4 }
        $1 == "built" && $3 == "in" && $4 ~ /^[0-9]+$/ { print "build", $2, $4 }' "$log"
    fi
    if [ -n "$dir" ]; then
      local result folder
      for result in "$dir"/*/*/result; do
        [ -f "$result" ] || continue
        awk -F '\t' '$1 == "PASS" && $4 ~ /^[0-9]+$/ { print $2, $3, $4 }' "$result"
      done
      for folder in "$dir"/verilator/_build/*; do
        if [ -f "$folder/seconds" ]; then
          echo "build $(basename "$folder") $(cat "$folder/seconds")"
        fi
      done
    fi
  } | awk 'NF == 3 { seconds[$1 " " $2] = $3 } END { for (k in seconds) print k, seconds[k] }' | sort -k1,1 -k2,2
}

case $mode in
  build) build_one ;;
  run) run_one ;;
  summary) summarize ;;
  order) order ;;
  seconds) seconds_table ;;
  *) usage ;;
esac
