#!/usr/bin/env bash
# Run every test of make test, or check the coverage of make coverage
#
# usage: dv/run_tests.sh [--coverage] "CHECKS" "UNITS" "KNOWN"
#
# Reference checks and unit tests run side by side, and beside them the
# top-level suite, then the accuracy targets. Both suites are built with
# coverage, so each unit test and each top-level run leaves a coverage.dat
# beside its log, and a stamp of each suite's sources goes to build/coverage/.
# Each test prints one verdict line. The closing line counts every test.
#
# With --coverage the checks are left out, and a suite runs again only if its
# stamp no longer matches its sources or a run left no data. The data is then
# merged and judged by dv/coverage/ngb_coverage.py and the cover points of the
# top-level testbench by dv/tb/ngb_cover_points.py. COVERAGE_MINIMUM,
# COVERAGE_EXCLUSIONS and COVERAGE_APART come from the Makefile. A top-level
# run that left no data is explained only when its result shows the failure
# that its entry in dv/tb/known_issues.txt names, read by dv/tb/known_issues.sh
# as the suite reads it.

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
. dv/tb/known_issues.sh

mode=test
if [ "${1:-}" = --coverage ]; then
  mode=coverage
  shift
fi
read -r -a checks <<<"${1:-}"
read -r -a units <<<"${2:-}"
known=" ${3:-} "
cores=$(nproc)
jobs=${TEST_JOBS:-$(((cores + 1) / 2))}
log_dir=build/test
coverage_dir=build/coverage
top_root=${BUILD_DIR:-build}
mkdir -p "$log_dir" "$coverage_dir"
start=$SECONDS
passed=0
failed=0

# Hash the sources of one suite, with the seed and the test list
stamp_of() {
  local suite=$1 paths
  if [ "$suite" = unit ]; then
    paths=(rtl dv/unit dv/model dv/run_unit.sh)
  else
    paths=(rtl dv/tb dv/model dv/tests)
  fi
  echo "seed ${SEED:-} units ${units[*]}"
  find "${paths[@]}" -type f ! -path '*/__pycache__/*' -print0 | sort -z | xargs -0 md5sum
}

# Run one check or unit test into its own log
run_entry() {
  local entry=$1 kind=${1%%:*} name=${1#*:} status=0
  if [ "$kind" = check ]; then
    make --no-print-directory "check-$name" >"$log_dir/$name.log" 2>&1 || status=$?
  else
    bash dv/run_unit.sh "$name" >"$log_dir/$name.log" 2>&1 || status=$?
  fi
  if [ "$status" -eq 0 ]; then
    echo "test: $kind $name: PASS, $(grep -oE '[0-9]+ passed, [0-9]+ failed.*' "$log_dir/$name.log" | tail -n 1)"
  else
    echo "test: $kind $name: FAIL (exit $status, log $log_dir/$name.log)"
    tail -n 5 "$log_dir/$name.log" | sed 's/^/test:   /'
  fi
}
export -f run_entry
export log_dir

# Run checks and unit tests side by side and count them
run_entries() {
  local entries=("$@") name line stamp
  stamp=$(stamp_of unit)
  echo "test: $(printf '%s\n' "${entries[@]}" | grep -c '^check:') checks and" \
    "$(printf '%s\n' "${entries[@]}" | grep -c '^unit:') unit tests, $jobs at a time"
  printf '%s\n' "${entries[@]}" | xargs -P "$jobs" -I{} bash -c 'run_entry "$1"' _ {} |
    tee "$log_dir/entries.txt"
  echo "$stamp" >"$coverage_dir/unit.stamp"
  local counted=0
  while read -r line; do
    name=$(echo "$line" | cut -d' ' -f3 | tr -d ':')
    counted=$((counted + 1))
    if [[ $line == *": PASS"* ]]; then
      passed=$((passed + 1))
    elif [[ $known == *" $name "* ]]; then
      echo "test: $name failed, listed as a known issue"
    else
      failed=$((failed + 1))
    fi
  done < <(grep -E '^test: (check|unit) ' "$log_dir/entries.txt")
  if [ "$counted" -ne ${#entries[@]} ]; then
    echo "test: FAIL, $((${#entries[@]} - counted)) entries gave no verdict"
    failed=$((failed + ${#entries[@]} - counted))
  fi
}

# Run the top-level suite, which judges its own known issues
run_top() {
  local stamp
  stamp=$(stamp_of top)
  echo "test: top-level suite, $jobs at a time"
  rm -f "$log_dir/top.txt"
  bash dv/tb/run_top.sh -j "$jobs" | tee "$log_dir/top.txt"
  echo "$stamp" >"$coverage_dir/top.stamp"
}

# Count the top-level suite
count_top() {
  local summary
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log_dir/top.txt" 2>/dev/null | tail -n 1)
  if [[ $summary =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    echo "test: FAIL, the top-level suite gave no count"
    failed=$((failed + 1))
  fi
}

# Measure the accuracy targets on the dumps of the print tests
run_targets() {
  echo "test: accuracy targets"
  if python3 dv/py/ngb_target_suite.py >"$log_dir/targets.log" 2>&1; then
    passed=$((passed + 1))
    grep '^targets: ' "$log_dir/targets.log" | tail -n 12
    echo "test: check targets: PASS"
  else
    failed=$((failed + 1))
    grep '^targets: ' "$log_dir/targets.log" | tail -n 12
    echo "test: check targets: FAIL (log $log_dir/targets.log)"
  fi
}

# List the coverage data of each suite, with a line per missing file
unit_data() {
  local name
  for name in "${units[@]}"; do
    if [ -f "build/unit/$name/coverage.dat" ]; then
      echo "build/unit/$name/coverage.dat"
    else
      echo "missing unit $name"
    fi
  done
}
top_data() {
  local run data
  while read -r run; do
    data=$(ls "$top_root"/top_*/"$run"/coverage.dat 2>/dev/null | head -n 1)
    echo "${data:-missing top $run}"
  done < <(bash dv/tb/run_top.sh --list)
}

# Tell whether a top-level run failed as its known issue says
failed_as_listed() {
  local result
  result=$(ls "$top_root"/top_*/"$1"/result 2>/dev/null | head -n 1)
  read_result "$result" && known_issue_matches "$1" "$result_kind" "$result_message"
}

# List the missing data of a suite that no listed known issue explains, because a
# failing run leaves no data and running the suite again would not give it
unlisted_missing() {
  local line run name
  while read -r line; do
    if [[ $line == "missing unit "* ]]; then
      name=${line#missing unit }
      [[ $known == *" $name "* ]] || echo "$line"
    elif [[ $line == "missing top "* ]]; then
      run=${line#missing top }
      failed_as_listed "$run" || echo "$line"
    fi
  done < <("${1}_data")
}

# Tell whether a suite has to run again for its coverage
is_stale() {
  local suite=$1
  if [ "$(stamp_of "$suite")" != "$(cat "$coverage_dir/$suite.stamp" 2>/dev/null)" ]; then
    echo "coverage: $suite suite is older than its sources, running it"
  elif grep -q '^missing ' <<<"$(unlisted_missing "$suite")"; then
    echo "coverage: $suite suite left no data for some runs, running it"
  else
    echo "coverage: $suite suite data is up to date"
    return 1
  fi
}

# Merge the data and judge lines, branches and cover points
judge_coverage() {
  local data=() line run name
  while read -r line; do
    if [[ $line == "missing unit "* ]]; then
      name=${line#missing unit }
      if [[ $known == *" $name "* ]]; then
        echo "coverage: unit $name left no data, it is a listed known issue"
      else
        echo "coverage: FAIL, unit $name left no coverage data"
        failed=$((failed + 1))
      fi
    elif [[ $line == "missing top "* ]]; then
      run=${line#missing top }
      if failed_as_listed "$run"; then
        echo "coverage: top $run left no data, it failed as its known issue says"
      else
        echo "coverage: FAIL, top $run left no coverage data"
        failed=$((failed + 1))
      fi
    else
      data+=("$line")
    fi
  done < <(unit_data; top_data)

  echo "coverage: merging ${#data[@]} data files into $coverage_dir/merged.dat"
  local file_lists=()
  for name in ${COVERAGE_BUILDS:-ngb_top_mem ngb_top_stream}; do
    file_lists+=(--file-list "rtl/$name.f")
  done
  local apart=()
  for name in ${COVERAGE_APART:-}; do
    apart+=(--apart "$name")
  done
  if ! command -v verilator_coverage >/dev/null; then
    echo "coverage: FAIL, verilator_coverage is not installed"
    failed=$((failed + 1))
  elif ! verilator_coverage --write "$coverage_dir/merged.dat" "${data[@]}" \
      >"$coverage_dir/merge.log" 2>&1; then
    echo "coverage: FAIL, verilator_coverage could not merge, log $coverage_dir/merge.log"
    failed=$((failed + 1))
  elif python3 dv/coverage/ngb_coverage.py "$coverage_dir/merged.dat" "${file_lists[@]}" \
      "${apart[@]}" --exclusions "${COVERAGE_EXCLUSIONS:-dv/coverage/exclusions.txt}" \
      --minimum "${COVERAGE_MINIMUM:-90}" --holes "$coverage_dir/holes.txt" |
      tee "$coverage_dir/report.txt"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi

  local cover_data=()
  for line in "${data[@]}"; do
    [[ $line == build/unit/* ]] || cover_data+=("$line")
  done
  echo "coverage: cover points of the top-level testbench"
  if [ ! -f dv/tb/ngb_cover_points.py ]; then
    echo "coverage: FAIL, dv/tb/ngb_cover_points.py is missing"
    failed=$((failed + 1))
  elif python3 dv/tb/ngb_cover_points.py "${cover_data[@]}" >"$coverage_dir/cover_points.log" 2>&1; then
    tail -n 5 "$coverage_dir/cover_points.log"
    echo "coverage: cover points PASS"
    passed=$((passed + 1))
  else
    tail -n 20 "$coverage_dir/cover_points.log"
    echo "coverage: cover points FAIL, log $coverage_dir/cover_points.log"
    failed=$((failed + 1))
  fi
}

# Run the top-level suite beside the checks and unit tests, because its two
# builds take longer than any unit test
if [ "$mode" = test ]; then
  run_top &
  top_pid=$!
  entries=()
  for name in "${checks[@]}"; do entries+=("check:$name"); done
  for name in "${units[@]}"; do entries+=("unit:$name"); done
  run_entries "${entries[@]}"
  wait "$top_pid"
  count_top
  run_targets
else
  top_pid=""
  read_known_issues || failed=$((failed + 1))
  if is_stale top; then
    run_top &
    top_pid=$!
  fi
  if is_stale unit; then
    entries=()
    for name in "${units[@]}"; do entries+=("unit:$name"); done
    run_entries "${entries[@]}"
  fi
  if [ -n "$top_pid" ]; then
    wait "$top_pid"
    count_top
  fi
  judge_coverage
fi

echo "$mode: total time $((SECONDS - start)) s"
if [ $((passed + failed)) -eq 0 ]; then
  echo "$mode: FAIL, nothing ran"
  failed=1
fi
echo "$mode: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
