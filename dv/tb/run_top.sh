#!/usr/bin/env bash
# Build and run the top-level tests
#
# usage: dv/tb/run_top.sh [-j N] [--list] [NAME...]
#
# With no NAME every test runs. Each build (ngb_top_mem, ngb_top_stream) is
# compiled once into build/top_mem or build/top_stream and reused while no
# source is newer than it. Each test runs with a fixed seed (SEED, default 1)
# and writes its log to build/top_*/NAME/run.log.
#
# With one NAME the exit status is 0 exactly when that test passed. With more
# than one, a failing test listed in dv/tb/known_issues.txt is reported as a
# known issue and does not fail the run.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

jobs=1
list_only=0
names=()
while [ $# -gt 0 ]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    -j*) jobs=${1#-j}; shift ;;
    --list) list_only=1; shift ;;
    -h|--help) sed -n '2,13p' "$0"; exit 0 ;;
    *) names+=("$1"); shift ;;
  esac
done

seed=${SEED:-1}
timeout_seconds=${TOP_TIMEOUT:-900}
file_list_dir=${NGB_FILE_LIST_DIR:-rtl}
case_dir=dv/tests/cases
known_file=dv/tb/known_issues.txt
tb_sources=(dv/model/ngb_model_dpi_pkg.sv dv/tb/ngb_tb_if.sv dv/tb/ngb_tb_pkg.sv
  dv/tb/ngb_tb_tests.sv dv/tb/tb_top.sv)
c_sources=(dv/model/ngb_model.c dv/model/ngb_model_dpi.c)

# Tests of the memory build, then of the stream build
mem_tests=(regs_reset shadow config_errors kernel_load kernel_load_error fill_read_error
  abort_phases reset_mid_job random_init start_busy qchannel job_64x64 job_80x80 job_256x400
  corners edges kernel_reload write_slverr write_decerr abort_writes budget_256x400
  gating_partial gating_split)
stream_tests=(stream_job stream_before_tuser stream_tlast_missing stream_tlast_early
  stream_tuser_mid window_busy window_idle)

# Add one print test per synthetic print case
for json in "$case_dir"/*.json; do
  if grep -q '"generator":"dv/py/ngb_prints.py"' "$json"; then
    mem_tests+=("print_$(basename "$json" .json)")
  fi
done

all_tests=("${mem_tests[@]}" "${stream_tests[@]}")
if [ "$list_only" -eq 1 ]; then
  printf '%s\n' "${all_tests[@]}"
  exit 0
fi
if [ ${#names[@]} -eq 0 ]; then
  names=("${all_tests[@]}")
fi

build_of() {
  case $1 in
    stream_*|window_*) echo top_stream ;;
    *) echo top_mem ;;
  esac
}

# Check every name before building
for name in "${names[@]}"; do
  if ! printf '%s\n' "${all_tests[@]}" | grep -qx "$name"; then
    echo "top $name: FAIL, unknown test"
    exit 1
  fi
done

# Build one top if a source is newer than its binary
build() {
  local build=$1 top define=()
  if [ "$build" = top_stream ]; then
    top=ngb_top_stream
    define=(-DNGB_STREAM)
  else
    top=ngb_top_mem
  fi
  local build_dir=build/$build
  local file_list=$file_list_dir/$top.f
  local binary=$build_dir/obj/sim
  mkdir -p "$build_dir"
  if [ ! -f "$file_list" ]; then
    echo "top: FAIL, missing $file_list"
    return 1
  fi
  local sources=("$file_list" "${tb_sources[@]}" "${c_sources[@]}" dv/model/ngb_model.h "$0")
  mapfile -t -O ${#sources[@]} sources < <(grep -v '^\s*\(#\|//\|$\|-\)' "$file_list")
  # Rebuild when the file list or a source changed
  local command_file=$build_dir/sources.txt
  local listing
  listing=$(printf '%s\n' "${define[@]}" "${sources[@]}")
  if [ -x "$binary" ] && [ "$listing" = "$(cat "$command_file" 2>/dev/null)" ]; then
    local stale=0 source
    for source in "${sources[@]}"; do
      if [ ! -e "$source" ] || [ "$source" -nt "$binary" ]; then stale=1; break; fi
    done
    if [ "$stale" -eq 0 ]; then
      echo "top: $build is up to date"
      return 0
    fi
  fi
  echo "top: building $build, log in $build_dir/build.log"
  local start=$SECONDS
  rm -f "$binary"
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal \
      --x-initial unique --x-assign unique --timescale 1ns/1ps \
      "${define[@]}" --top-module tb_top -Mdir "$build_dir/obj" -o sim \
      -CFLAGS "-O2 -I$root/dv/model" \
      -f "$file_list" "${tb_sources[@]}" "${c_sources[@]/#/$root/}" \
      >"$build_dir/build.log" 2>&1; then
    grep -E '^%Error' "$build_dir/build.log" | head -n 20
    echo "top: FAIL, $build does not build"
    return 1
  fi
  echo "$listing" >"$command_file"
  echo "top: built $build in $((SECONDS - start)) s"
}

# Run one test and write its verdict to a result file
run_test() {
  local name=$1 build
  build=$(build_of "$name")
  local test_dir=build/$build/$name
  rm -rf "$test_dir"
  mkdir -p "$test_dir"
  local start=$SECONDS status=0
  timeout "$timeout_seconds" "build/$build/obj/sim" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "+SEED=$seed" "+TEST=$name" "+CASES=$case_dir" \
    "+DUMP=$test_dir" >"$test_dir/run.log" 2>&1 || status=$?
  local elapsed=$((SECONDS - start)) verdict reason=""
  if [ "$status" -eq 124 ]; then
    verdict=FAIL
    reason="timed out after $timeout_seconds s"
  elif grep -q '^1 passed, 0 failed' "$test_dir/run.log" && [ "$status" -eq 0 ] &&
      ! grep -q '^%Error' "$test_dir/run.log"; then
    verdict=PASS
  else
    verdict=FAIL
    reason=$(grep -m 1 -E '^FAIL ' "$test_dir/run.log" | sed "s/^FAIL $name: //")
    if [ -z "$reason" ]; then
      reason=$(grep -m 1 -E '^%Error|ERROR' "$test_dir/run.log")
    fi
    [ -n "$reason" ] || reason="exit status $status"
  fi
  echo "$verdict|$elapsed|$reason" >"$test_dir/result"
}

# Build what the named tests need
suite_start=$SECONDS
needed=$(for name in "${names[@]}"; do build_of "$name"; done | sort -u)
broken=""
for build in $needed; do
  build "$build" || broken="$broken $build"
done

# Run the tests, at most $jobs at a time
report() {
  local name=$1 build test_dir verdict elapsed reason
  build=$(build_of "$name")
  test_dir=build/$build/$name
  IFS='|' read -r verdict elapsed reason <"$test_dir/result"
  if [ "$verdict" = PASS ]; then
    echo "top $name: PASS (${elapsed} s)"
  else
    echo "top $name: FAIL, $reason (${elapsed} s, log $test_dir/run.log)"
  fi
}
pending=()
for name in "${names[@]}"; do
  build=$(build_of "$name")
  if [[ " $broken " == *" $build "* ]]; then
    mkdir -p "build/$build/$name"
    echo "FAIL|0|$build does not build" >"build/$build/$name/result"
    report "$name"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  echo "top $name: running"
  (run_test "$name"; report "$name") &
done
wait

# Summarize against the known issues
passed=0
failed=0
known=0
failed_names=""
for name in "${names[@]}"; do
  result=build/$(build_of "$name")/$name/result
  verdict=FAIL
  [ -f "$result" ] && verdict=$(cut -d'|' -f1 "$result")
  listed=0
  if [ -f "$known_file" ] && grep -qE "^$name(\s|$)" "$known_file"; then listed=1; fi
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    [ "$listed" -eq 1 ] && echo "top $name: passes but is listed as a known issue"
  elif [ "$listed" -eq 1 ]; then
    known=$((known + 1))
    echo "top $name: failed, known issue: $(grep -E "^$name(\s|$)" "$known_file" | head -n 1 | cut -s -d' ' -f2-)"
  else
    failed=$((failed + 1))
    failed_names="$failed_names $name"
  fi
done
[ -z "$failed_names" ] || echo "top: failed:$failed_names"
[ "$known" -eq 0 ] || echo "top: $known known issues failed as listed"
echo "top: suite time $((SECONDS - suite_start)) s"
# One test: its own result decides, as the Makefile expects
if [ ${#names[@]} -eq 1 ]; then
  echo "$passed passed, $((failed + known)) failed"
  [ "$passed" -eq 1 ]
  exit
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
