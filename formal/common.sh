# Shared steps of the formal scripts

# The scripts source this file first, then set build_dir

# Find the repository root from this file
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)

# Run at most this many jobs side by side, by default half the cores
jobs=${FORMAL_JOBS:-$((($(nproc) + 1) / 2))}

# Succeed when the name is among the names that follow, or when none follow
is_selected() {
  local name=$1
  shift
  [ $# -eq 0 ] || [[ " $* " =~ " $name " ]]
}

# Wait until fewer than $jobs background jobs run
wait_for_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}

# Stop with a failure when names were given and none of them matched
require_match() {
  local prefix=$1 kind=$2 count=$3
  shift 3
  if [ "$count" -eq 0 ]; then
    echo "$prefix: FAIL, no $kind is named $*"
    exit 1
  fi
}

# Count the verdicts in $build_dir/NAME.result and print the totals. A failed
# run named in known_issues still counts as failed but not in the exit status.
count_verdicts() {
  local prefix=$1 known_issues=$2
  shift 2
  local name passed=0 failed=0 known=0
  for name in "$@"; do
    if [ "$(cat "$build_dir/$name.result" 2>/dev/null)" = PASS ]; then
      passed=$((passed + 1))
      continue
    fi
    [ -f "$build_dir/$name.result" ] || echo "$prefix: $name FAIL, no verdict"
    failed=$((failed + 1))
    if [[ " $known_issues " =~ " $name " ]]; then
      echo "$prefix: $name is a listed known issue"
      known=$((known + 1))
    fi
  done
  echo "$prefix: $passed passed, $failed failed"
  if [ $known -ne 0 ]; then
    echo "$prefix: $known of the failures are listed known issues"
  fi
  [ $((failed - known)) -eq 0 ]
}
