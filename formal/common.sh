# Shared steps of the formal scripts

# The scripts source this file first, then set build_dir

# Find the repository root from this file
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)

# Run at most this many jobs side by side, by default half the cores
jobs=${FORMAL_JOBS:-$((($(nproc) + 1) / 2))}

# Set time_limit, the wall-clock limit of one proof, and print how it was found.
# The base limit (FORMAL_BASE_TIMEOUT, default 330 s) holds for a proof on the
# 8-core build machine. FORMAL_LIMIT_FACTOR multiplies it for a run beside
# other work, and a machine with fewer cores gives 8/cores times as long,
# because the same jobs then share fewer cores. FORMAL_TIMEOUT sets the limit
# as it is, without scaling.
scale_time_limit() {
  local prefix=$1 reference_cores=8 cores base factor value scaling
  cores=$(nproc)
  base=${FORMAL_BASE_TIMEOUT:-330}
  factor=${FORMAL_LIMIT_FACTOR:-1}
  for value in "$base" "$factor" "${FORMAL_TIMEOUT:-1}"; do
    if ! [[ $value =~ ^[1-9][0-9]*$ ]]; then
      echo "$prefix: FAIL, the time limit setting '$value' is not a positive whole number"
      return 1
    fi
  done
  if [ -n "${FORMAL_TIMEOUT:-}" ]; then
    time_limit=$FORMAL_TIMEOUT
    echo "$prefix: time limit $time_limit s a proof, set by FORMAL_TIMEOUT and not scaled"
    return 0
  fi
  time_limit=$((base * factor))
  scaling="the $base s base on $reference_cores cores"
  [ "$factor" -eq 1 ] || scaling="$scaling times $factor for other work"
  if [ "$cores" -lt "$reference_cores" ]; then
    # Round up, so that a core count between two others never gets less
    time_limit=$(((time_limit * reference_cores + cores - 1) / cores))
    scaling="$scaling, times $reference_cores/$cores for a $cores-core machine"
  else
    scaling="$scaling, not scaled up for a $cores-core machine"
  fi
  echo "$prefix: time limit $time_limit s a proof, $scaling"
}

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
