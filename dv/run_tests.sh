#!/usr/bin/env bash
# Run every test of make test
#
# usage: dv/run_tests.sh "CHECKS" "UNITS" "KNOWN"
#
# Reference checks and unit tests run side by side, then the top-level suite.
# Each test prints one verdict line. The closing line counts every test.

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

read -r -a checks <<<"${1:-}"
read -r -a units <<<"${2:-}"
known=" ${3:-} "
cores=$(nproc)
jobs=${TEST_JOBS:-$(((cores + 1) / 2))}
log_dir=build/test
mkdir -p "$log_dir"
start=$SECONDS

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

entries=()
for name in "${checks[@]}"; do entries+=("check:$name"); done
for name in "${units[@]}"; do entries+=("unit:$name"); done
echo "test: ${#entries[@]} checks and unit tests, $jobs at a time"
printf '%s\n' "${entries[@]}" | xargs -P "$jobs" -I{} bash -c 'run_entry "$1"' _ {} |
  tee "$log_dir/entries.txt"

# Count the checks and unit tests
passed=0
failed=0
known_failed=0
while read -r line; do
  name=$(echo "$line" | cut -d' ' -f3 | tr -d ':')
  if [[ $line == *": PASS"* ]]; then
    passed=$((passed + 1))
  elif [[ $known == *" $name "* ]]; then
    known_failed=$((known_failed + 1))
    echo "test: $name failed, listed as a known issue"
  else
    failed=$((failed + 1))
  fi
done < <(grep -E '^test: (check|unit) ' "$log_dir/entries.txt")
missing=$((${#entries[@]} - passed - failed - known_failed))
if [ "$missing" -ne 0 ]; then
  echo "test: FAIL, $missing entries gave no verdict"
  failed=$((failed + missing))
fi

# Run the top-level suite, which judges its own known issues
echo "test: top-level suite"
bash dv/tb/run_top.sh -j "$jobs" | tee "$log_dir/top.txt"
top_summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log_dir/top.txt" | tail -n 1)
if [[ $top_summary =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed ]]; then
  passed=$((passed + BASH_REMATCH[1]))
  failed=$((failed + BASH_REMATCH[2]))
else
  echo "test: FAIL, the top-level suite gave no count"
  failed=$((failed + 1))
fi

# Measure the accuracy targets on the dumps of the print tests
echo "test: accuracy targets"
if python3 dv/py/ngb_target_suite.py >"$log_dir/targets.log" 2>&1; then
  passed=$((passed + 1))
  grep '^targets: ' "$log_dir/targets.log" | tail -n 8
  echo "test: check targets: PASS"
else
  failed=$((failed + 1))
  grep '^targets: ' "$log_dir/targets.log" | tail -n 8
  echo "test: check targets: FAIL (log $log_dir/targets.log)"
fi

echo "test: total time $((SECONDS - start)) s"
if [ $((passed + failed)) -eq 0 ]; then
  echo "test: FAIL, no test ran"
  failed=1
fi
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
