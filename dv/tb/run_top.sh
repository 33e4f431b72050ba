#!/usr/bin/env bash
# Build and run the top-level tests
#
# usage: dv/tb/run_top.sh [-j N] [--list] [NAME[@SEED]...]
#
# With no NAME every test runs. Each build (ngb_top_mem, ngb_top_stream) is
# compiled once into BUILD_DIR/top_mem or BUILD_DIR/top_stream (BUILD_DIR
# defaults to build) and reused while no source is newer than it. Both builds
# have line, branch and cover-group coverage, and VERILATOR_EXTRA_FLAGS adds
# flags to both.
#
# Each test runs with fixed seeds. The seed drives the random initial state
# (+verilator+seed) and the testbench's own random numbers (+SEED). A test
# runs once with seed 1 as NAME, unless the seed table below lists its seeds,
# and then once per seed as NAME@SEED. NAME@SEED runs one seed, and SEED=N
# runs every named test with seed N instead. Logs go to
# BUILD_DIR/top_*/RUN/run.log, RUN being NAME or NAME@SEED, and line, branch
# and cover-group counts to BUILD_DIR/top_*/RUN/coverage.dat. The two builds
# compile side by side, each with BUILD_JOBS threads (default 2).
#
# With one run the exit status is 0 exactly when it passed. With more than
# one, a run listed in dv/tb/known_issues.txt (as NAME or NAME@SEED) that
# fails with the message its entry gives is reported as a known issue and
# does not fail the suite. A listed run that fails in any other way (another
# message, a time-out, a crash or a build failure) fails the suite, and so
# does a listed run that passes, a list line that does not parse and an entry
# that names no test. dv/tb/known_issues.sh reads the list.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
. dv/tb/known_issues.sh

jobs=1
list_only=0
names=()
while [ $# -gt 0 ]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    -j*) jobs=${1#-j}; shift ;;
    --list) list_only=1; shift ;;
    -h|--help) sed -n '2,27p' "$0"; exit 0 ;;
    *) names+=("$1"); shift ;;
  esac
done

seed_override=${SEED:-}
build_root=${BUILD_DIR:-build}
# Allow the longest abort and reset tests about 1,000 s on a loaded machine
timeout_seconds=${TOP_TIMEOUT:-1800}
file_list_dir=${NGB_FILE_LIST_DIR:-rtl}
case_dir=dv/tests/cases
build_jobs=${BUILD_JOBS:-2}
# Compile at -O1, and the code that runs once (construction, initial state)
# at -O0. With coverage, -O2 takes several times longer to build and the
# tests run no faster.
opt_fast=-O1
opt_slow=-O0
tb_sources=(dv/model/ngb_model_dpi_pkg.sv dv/tb/ngb_tb_if.sv dv/tb/ngb_tb_pkg.sv
  dv/tb/ngb_tb_random.sv dv/tb/ngb_tb_random_blend.sv dv/tb/ngb_tb_cover_tests.sv
  dv/tb/ngb_tb_tests.sv dv/tb/ngb_tb_collide_tests.sv dv/tb/ngb_tb_collide_blend_tests.sv
  dv/tb/ngb_tb_blend_tests.sv dv/tb/ngb_tb_random_quad.sv dv/tb/ngb_tb_quad_tests.sv
  dv/tb/ngb_tb_quad_regs_tests.sv dv/tb/ngb_tb_collide_quad_tests.sv
  dv/tb/ngb_tb_quad_command_tests.sv dv/tb/ngb_tb_quad_access_tests.sv dv/tb/ngb_tb_thin_tests.sv
  dv/tb/ngb_tb_random_thin.sv dv/tb/ngb_tb_thin_collide_tests.sv dv/tb/ngb_tb_cover.sv
  dv/tb/ngb_tb_cover_bind.sv dv/tb/ngb_tb_cover_pool.sv dv/tb/tb_top.sv)
c_sources=(dv/model/ngb_model.c dv/model/ngb_model_dpi.c)

# Tests of the memory build, then of the stream build
mem_tests=(regs_reset shadow config_errors kernel_load kernel_load_error kernel_load_after_job
  fill_read_error abort_phases reset_mid_job random_init start_busy qchannel job_64x64 job_80x80
  job_256x400 corners edges kernel_reload write_slverr write_decerr abort_writes budget_256x400
  gating_partial gating_split pass3_shapes pass3_abort pass3_reset protocol_early_fill
  protocol_missing_fill protocol_stray_fill protocol_early_kload protocol_missing_kload
  protocol_stray_kload reset_ports)
stream_tests=(stream_job stream_before_tuser stream_tlast_missing stream_tlast_early
  stream_tuser_mid window_busy window_idle stream_pass3_shapes stream_pass3_abort
  stream_pass3_reset stream_reset_ports)

# Coverage tests
mem_tests+=(cover_frames cover_write_errors cover_read_errors cover_ignored_commands
  cover_qchannel_end)

# Collision tests: requests that meet on one register or resource
mem_tests+=(collide_irq_clear collide_error_log collide_abort_error collide_abort_read_error
  collide_abort_end collide_qchannel_kload collide_qchannel_denied collide_kload_registers
  collide_read_overflow collide_log_timing collide_log_timing_read collide_log_timing_decerr
  collide_log_timing_protocol collide_log_overflow collide_log_loss collide_log_timing_kernel
  collide_log_timing_both collide_log_overflow_late collide_log_kernel_errors
  collide_log_burst_clear collide_log_backpressure)
stream_tests+=(stream_collide_irq_clear stream_collide_qchannel_start stream_collide_qchannel_denied
  stream_collide_window stream_collide_abort_frame stream_collide_log_timing
  stream_collide_log_overflow stream_collide_log_loss)

# Blend-mode collision tests: MODE, LOAD_WAITS, the kernel SRAM and the Q-channel
mem_tests+=(collide_mode_start collide_mode_end collide_load_waits collide_kernels_pass3
  collide_kernels_reload collide_qchannel_blend)
stream_tests+=(stream_collide_mode_start stream_collide_kernels_pass3
  stream_collide_kernels_reload stream_collide_qchannel_blend)

# The same with the write channel held back by a pattern that restarts at every START
mem_tests+=(collide_mode_start_backpressure collide_mode_end_backpressure
  collide_load_waits_backpressure collide_kernels_pass3_backpressure
  collide_kernels_reload_backpressure collide_qchannel_blend_backpressure)
stream_tests+=(stream_collide_mode_start_backpressure stream_collide_mode_end_backpressure
  stream_collide_load_waits_backpressure stream_collide_kernels_pass3_backpressure
  stream_collide_kernels_reload_backpressure stream_collide_qchannel_blend_backpressure)

# A wait for write space on the cycles of a wait for a coefficient file
mem_tests+=(collide_load_waits_write_space)

# Blend-mode tests, and blend twins of four print tests for the accuracy check
mem_tests+=(blend_job_64x64 blend_job_80x80 blend_job_256x400 blend_corners blend_edges
  blend_kernels blend_abort blend_reset blend_slverr blend_modes blend_reload blend_load_abort
  blend_budget_256x400 blend_budget_whorl blend_print_whorl_256x400 blend_print_loop_256x400
  blend_print_delta_256x400 blend_print_split_256x400)
stream_tests+=(stream_blend_job_64x64 stream_blend_job_256x400)

# Quad-mode tests
mem_tests+=(quad_job_64x64 quad_job_80x80 quad_job_256x400 quad_corners quad_edges quad_signs
  quad_saturation quad_abort quad_reset quad_slverr quad_decerr quad_modes quad_budget_256x400
  quad_budget_whorl quad_lead quad_blend_print_whorl_256x400 quad_blend_print_loop_256x400
  quad_blend_print_delta_256x400 quad_blend_print_split_256x400)
stream_tests+=(stream_quad_job_64x64 stream_quad_job_80x80 stream_quad_job_256x400
  stream_quad_corners stream_quad_signs stream_quad_gaps stream_quad_edges stream_quad_saturation)
# Quad-mode registers, commands, kernel windows, errors and collisions
mem_tests+=(quad_registers quad_shadow quad_config_errors quad_kload quad_kload_errors
  quad_kload_commands quad_qchannel_kload quad_qchannel_start)
stream_tests+=(stream_quad_registers stream_quad_shadow stream_quad_config_errors
  stream_quad_window stream_quad_window_busy stream_quad_qchannel_start)
# Quad-mode collision tests: odd kernel reloads as a job ends, one kernel through every mode,
# and the kernel windows and the refused range in every state
mem_tests+=(collide_quad_reload collide_quad_one_kernel collide_quad_refused
  collide_quad_kvalid_failed)
stream_tests+=(stream_collide_quad_reload stream_collide_quad_one_kernel
  stream_collide_quad_refused stream_collide_quad_window_request)
# Quad-mode commands on the end edges of jobs and kernel loads, and the read faults of KLOAD_ODD
mem_tests+=(collide_quad_qchannel_end collide_quad_error_edge collide_quad_kload_status
  collide_quad_kvalid_edges collide_quad_kernel_bases collide_quad_kload_align
  collide_quad_kload_faults)
stream_tests+=(stream_collide_quad_qchannel_end stream_collide_quad_error_edge)
# Quad-mode access tests: a second failing odd-image response, a reset in an odd window access,
# QACTIVE when stopped, window writes around the end of a job, the refused range, the worked
# examples of Blend mode and the wait states of window accesses
mem_tests+=(quad_odd_write_overflow quad_stopped_qactive quad_refused_writes quad_blend_example)
stream_tests+=(stream_quad_odd_write_overflow stream_quad_window_reset stream_quad_stopped_qactive
  stream_quad_window_end_sweep stream_quad_refused_writes stream_quad_blend_example
  stream_quad_window_waits)

# Thin-mode tests: every mode against THIN clear, settings, word and frame edges, pass 4 cycles
mem_tests+=(thin_job_64x64 thin_job_80x80 thin_job_144x64 thin_job_256x400 thin_settings thin_edges
  thin_blob thin_pass4_80x80 thin_budget_256x400 thin_budget_whorl)
stream_tests+=(stream_thin_job_64x64 stream_thin_job_80x80 stream_thin_job_144x64
  stream_thin_job_256x400 stream_thin_settings stream_thin_edges stream_thin_blob
  stream_thin_pass4_80x80)

# Thin-mode collision tests: write errors on the bit images, ABORT, reset and the Q-channel in
# pass 4, THIN_STATUS across jobs that stop early
mem_tests+=(thin_write_slverr thin_write_decerr thin_abort_pass3 thin_abort_pass4 thin_reset_pass4
  thin_qchannel thin_modes thin_status_stops)
stream_tests+=(stream_thin_write_slverr stream_thin_write_decerr stream_thin_abort_pass3
  stream_thin_abort_pass4 stream_thin_reset_pass4 stream_thin_qchannel stream_thin_modes
  stream_thin_status_stops)

# Random tests, each with its fixed seeds
mem_tests+=(random_jobs random_errors random_seeds pass3_stalls random_blend random_quad)
stream_tests+=(random_jobs_stream random_frames_stream random_errors_stream stream_pass3_stalls
  random_blend_stream random_quad_stream)
mem_tests+=(random_thin)
stream_tests+=(random_thin_stream)
declare -A seed_table=(
  [random_jobs]="1 2"
  [pass3_stalls]="1 2"
  [random_jobs_stream]="1"
  [random_frames_stream]="1"
  [random_errors_stream]="1"
  [random_errors]="1 2"
  [random_seeds]="1 2 3"
  [random_blend]="1 2"
  [random_blend_stream]="1 2"
  [random_quad]="1 2"
  [random_quad_stream]="1 2"
  [random_thin]="1 2"
  [random_thin_stream]="1 2"
)
# Keep seed 8, whose initial state once left the blend file select outside the pool
seed_table[blend_job_64x64]="1 8"
# Keep seed 3, whose write responses once put a kernel request and an abort in one cycle
seed_table[write_slverr]="1 3"
seed_table[write_decerr]="1 3"
seed_table[abort_writes]="1 3"
# Run the logging-edge sweep under random backpressure with a seed of its own
seed_table[collide_log_backpressure]="2"
# Hold the write channel back by a second pattern where the end of a job and LOAD_WAITS meet it
seed_table[collide_mode_end_backpressure]="1 2"
seed_table[collide_load_waits_backpressure]="1 2"

# Add one print test and its quad twin per synthetic print case
for json in "$case_dir"/*.json; do
  if grep -q '"generator":"dv/py/ngb_prints.py"' "$json"; then
    mem_tests+=("print_$(basename "$json" .json)" "quad_print_$(basename "$json" .json)")
  fi
done

all_tests=("${mem_tests[@]}" "${stream_tests[@]}")

# Expand a test name into its runs, NAME@SEED
runs_of() {
  local name=$1 seed
  if [[ $name == *@* ]]; then
    echo "$name"
  elif [ -n "$seed_override" ]; then
    echo "$name@$seed_override"
  elif [ -n "${seed_table[$name]:-}" ]; then
    for seed in ${seed_table[$name]}; do echo "$name@$seed"; done
  else
    echo "$name"
  fi
}

if [ "$list_only" -eq 1 ]; then
  for name in "${all_tests[@]}"; do runs_of "$name"; done
  exit 0
fi
if [ ${#names[@]} -eq 0 ]; then
  names=("${all_tests[@]}")
fi

# Check every name and seed before building
runs=()
for name in "${names[@]}"; do
  base=${name%@*}
  # Read the list from a string, not a pipe: with pipefail, grep -q leaving early
  # can kill printf with SIGPIPE and fail the check for a known name
  if ! grep -qx "$base" <<<"$(printf '%s\n' "${all_tests[@]}")"; then
    echo "top $name: FAIL, unknown test"
    exit 1
  fi
  if [[ $name == *@* ]] && ! [[ ${name#*@} =~ ^[0-9]+$ ]]; then
    echo "top $name: FAIL, the seed is not a number"
    exit 1
  fi
  mapfile -t -O ${#runs[@]} runs < <(runs_of "$name")
done

# Read the known issues and check that each names a test
list_problems=0
read_known_issues || list_problems=1
for entry in "${!known_patterns[@]}"; do
  if ! grep -qx "${entry%@*}" <<<"$(printf '%s\n' "${all_tests[@]}")"; then
    echo "known issues: FAIL, $known_issue_file lists $entry, which is not a test"
    list_problems=1
  fi
done

build_of() {
  case $1 in
    stream_*|window_*|random_*_stream*) echo top_stream ;;
    *) echo top_mem ;;
  esac
}

# Build one top if a source is newer than its binary
build() {
  local build=$1 top define=()
  if [ "$build" = top_stream ]; then
    top=ngb_top_stream
    define=(-DNGB_STREAM)
  else
    top=ngb_top_mem
  fi
  local build_dir=$build_root/$build
  local file_list=$file_list_dir/$top.f
  local binary=$build_dir/obj/sim
  mkdir -p "$build_dir"
  if [ ! -f "$file_list" ]; then
    echo "top: FAIL, missing $file_list"
    return 1
  fi
  local sources=("$file_list" "${tb_sources[@]}" "${c_sources[@]}" dv/model/ngb_model.h "$0")
  mapfile -t -O ${#sources[@]} sources < <(grep -v '^\s*\(#\|//\|$\|-\)' "$file_list")
  # Rebuild when the file list or the content of a source changed. The content is
  # hashed before the build, so an edit made while Verilator runs is seen next time.
  local command_file=$build_dir/sources.txt
  local listing
  listing=$(printf '%s\n' "${define[@]}" "${VERILATOR_EXTRA_FLAGS:-}" "${sources[@]}"
    md5sum "${sources[@]}" 2>&1)
  if [ -x "$binary" ] && [ "$listing" = "$(cat "$command_file" 2>/dev/null)" ]; then
    echo "top: $build is up to date"
    return 0
  fi
  echo "top: building $build, log in $build_dir/build.log"
  # Cache compiled objects when ccache is installed
  if command -v ccache >/dev/null; then
    export OBJCACHE=ccache
    export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  fi
  local start=$SECONDS
  rm -f "$binary"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -j "$build_jobs" -Wno-fatal ${VERILATOR_EXTRA_FLAGS:-} \
      --x-initial unique --x-assign unique --timescale 1ns/1ps \
      --coverage-line --coverage-user \
      "${define[@]}" --top-module tb_top -Mdir "$build_dir/obj" -o sim \
      -CFLAGS "-I$root/dv/model" -MAKEFLAGS "OPT_FAST=$opt_fast OPT_SLOW=$opt_slow" \
      -f "$file_list" "${tb_sources[@]}" "${c_sources[@]/#/$root/}" \
      >"$build_dir/build.log" 2>&1; then
    grep -E '^%Error' "$build_dir/build.log" | head -n 20
    echo "top: FAIL, $build does not build"
    return 1
  fi
  echo "$listing" >"$command_file"
  echo "top: built $build in $((SECONDS - start)) s"
}

# Run one test with one seed and write its verdict to a result file. The kind of
# a failure is test when the testbench gave its own verdict, else timeout,
# crash or build.
run_test() {
  local run=$1 build
  local name=${run%@*} seed=1
  [[ $run == *@* ]] && seed=${run#*@}
  build=$(build_of "$name")
  local test_dir=$build_root/$build/$run
  rm -rf "$test_dir"
  mkdir -p "$test_dir"
  local start=$SECONDS status=0
  timeout "$timeout_seconds" "$build_root/$build/obj/sim" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "+SEED=$seed" "+TEST=$name" "+CASES=$case_dir" \
    "+DUMP=$test_dir" "+verilator+coverage+file+$test_dir/coverage.dat" \
    >"$test_dir/run.log" 2>&1 || status=$?
  local elapsed=$((SECONDS - start)) verdict kind="" reason=""
  if [ "$status" -eq 124 ]; then
    verdict=FAIL
    kind=timeout
    reason="timed out after $timeout_seconds s"
  elif grep -q '^1 passed, 0 failed' "$test_dir/run.log" && [ "$status" -eq 0 ] &&
      ! grep -q '^%Error' "$test_dir/run.log"; then
    verdict=PASS
  elif [ "$status" -ne 0 ] && grep -q "^FAIL $name: " "$test_dir/run.log" &&
      grep -q '^0 passed, 1 failed' "$test_dir/run.log"; then
    verdict=FAIL
    kind=test
    reason=$(grep -m 1 "^FAIL $name: " "$test_dir/run.log" | sed "s/^FAIL $name: //")
  else
    verdict=FAIL
    kind=crash
    reason=$(grep -m 1 -E '^%Error|ERROR' "$test_dir/run.log")
    [ -n "$reason" ] || reason="exit status $status"
  fi
  echo "$verdict|$elapsed|$kind|$reason" >"$test_dir/result"
}

# Build what the named tests need, side by side
suite_start=$SECONDS
needed=$(for run in "${runs[@]}"; do build_of "$run"; done | sort -u)
broken=""
declare -A build_pids=()
for build in $needed; do
  build "$build" &
  build_pids[$build]=$!
done
for build in $needed; do
  wait "${build_pids[$build]}" || broken="$broken $build"
done

# Run the tests, at most $jobs at a time
report() {
  local name=$1 build test_dir
  build=$(build_of "$name")
  test_dir=$build_root/$build/$name
  read_result "$test_dir/result"
  if [ "$result_verdict" = PASS ]; then
    echo "top $name: PASS (${result_seconds} s)"
  else
    echo "top $name: FAIL, $result_message (${result_seconds} s, log $test_dir/run.log)"
  fi
}
for name in "${runs[@]}"; do
  build=$(build_of "$name")
  if [[ " $broken " == *" $build "* ]]; then
    mkdir -p "$build_root/$build/$name"
    echo "FAIL|0|build|$build does not build" >"$build_root/$build/$name/result"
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
out_of_date="FAIL, passes"
[ ${#runs[@]} -eq 1 ] && out_of_date=passes
for name in "${runs[@]}"; do
  read_result "$build_root/$(build_of "$name")/$name/result"
  entry=$(known_issue_entry "$name")
  if [ "$result_verdict" = PASS ] && [ -z "$entry" ]; then
    passed=$((passed + 1))
  elif [ "$result_verdict" = PASS ]; then
    failed=$((failed + 1))
    failed_names="$failed_names $name"
    echo "top $name: $out_of_date but is listed as a known issue, so $known_issue_file is out of date"
  elif known_issue_matches "$name" "$result_kind" "$result_message"; then
    known=$((known + 1))
    echo "top $name: failed, known issue: ${known_reasons[$entry]}"
  else
    failed=$((failed + 1))
    failed_names="$failed_names $name"
    if [ -n "$entry" ]; then
      echo "top $name: FAIL, listed as a known issue but failed another way" \
        "(${result_kind:-no result}): $result_message"
    fi
  fi
done
[ -z "$failed_names" ] || echo "top: failed:$failed_names"
[ "$known" -eq 0 ] || echo "top: $known known issues failed as listed"
echo "top: suite time $((SECONDS - suite_start)) s"
# One run: its own result decides, as the Makefile expects
if [ ${#runs[@]} -eq 1 ]; then
  if [ "$result_verdict" = PASS ]; then
    echo "1 passed, 0 failed"
  else
    echo "0 passed, 1 failed"
  fi
  [ "$result_verdict" = PASS ]
  exit
fi
if [ "$list_problems" -ne 0 ]; then
  echo "top: FAIL, $known_issue_file has entries that do not parse or name no test"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
