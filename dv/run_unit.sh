#!/usr/bin/env bash
# Build and run one unit testbench

set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 NAME" >&2
  exit 2
fi

name=$1
root=$(cd "$(dirname "$0")/.." && pwd)
unit_dir=dv/unit/$name
build_dir=build/unit/$name
timeout_seconds=${UNIT_TIMEOUT:-900}
seed=${SEED:-1}
export PDK_ROOT=${PDK_ROOT:-/opt/pdk}

cd "$root"
for required in "$unit_dir/files.f" "$unit_dir/tb_$name.sv"; do
  if [ ! -f "$required" ]; then
    echo "unit $name: FAIL, missing $required"
    exit 1
  fi
done

# Build from random initial state with assertions on, and with line and
# branch coverage unless NGB_COVERAGE=0
mkdir -p "$build_dir"
trace_flags=()
if [ -n "${TRACE:-}" ]; then
  trace_flags=(--trace-fst --trace-structs)
fi
# Compile at -O1, and the code that runs once at -O0. With coverage on, the
# default -Os takes several times longer to build and runs no faster.
opt_flags="OPT_FAST=-O1 OPT_SLOW=-O0"
# Cache compiled objects when ccache is installed
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
fi
coverage_flags=()
coverage_file=$build_dir/coverage.dat
rm -f "$coverage_file"
if [ "${NGB_COVERAGE:-1}" != 0 ]; then
  coverage_flags=(--coverage-line --coverage-user)
fi
echo "unit $name: building, log in $build_dir/build.log"
start=$SECONDS
if ! verilator --binary --timing --assert -j "${BUILD_JOBS:-2}" \
    --x-initial unique --x-assign unique \
    "${trace_flags[@]}" "${coverage_flags[@]}" -MAKEFLAGS "$opt_flags" \
    --top-module "tb_$name" -Mdir "$build_dir/obj" -o sim \
    -f "$unit_dir/files.f" "$unit_dir/tb_$name.sv" >"$build_dir/build.log" 2>&1; then
  tail -n 30 "$build_dir/build.log"
  echo "unit $name: FAIL, build error"
  exit 3
fi

# Run with a fixed seed
plusargs=()
if [ -f "$unit_dir/plusargs" ]; then
  mapfile -t plusargs < <(grep -v '^\s*\(#\|$\)' "$unit_dir/plusargs")
fi
if [ -n "${TRACE:-}" ]; then
  plusargs+=("+trace")
fi
echo "unit $name: running with seed $seed, log in $build_dir/run.log"
status=0
timeout "$timeout_seconds" "$build_dir/obj/sim" \
  +verilator+rand+reset+2 "+verilator+seed+$seed" "+verilator+coverage+file+$coverage_file" \
  "${plusargs[@]}" \
  2>&1 | tee "$build_dir/run.log" || status=$?

# Judge by exit status and the closing count line. A build error exits 3 and a
# wall-clock time-out exits 4, so the mutant runner can tell them from a failed test.
summary=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$build_dir/run.log" | tail -n 1 || true)
elapsed=$((SECONDS - start))
if [ "$status" -eq 124 ]; then
  echo "unit $name: FAIL, timed out after $timeout_seconds s"
  exit 4
elif [ "$status" -ne 0 ]; then
  echo "unit $name: FAIL, simulation exited with status $status"
  exit 1
elif [ -z "$summary" ]; then
  echo "unit $name: FAIL, no 'N passed, N failed' line"
  exit 1
elif ! [[ $summary =~ ([0-9]+)\ passed,\ 0\ failed ]] || [ "${BASH_REMATCH[1]}" -eq 0 ]; then
  echo "unit $name: FAIL, $summary"
  exit 1
elif grep -q '^%Error' "$build_dir/run.log"; then
  echo "unit $name: FAIL, simulator reported an error"
  exit 1
fi
echo "unit $name: PASS, $summary (${elapsed} s)"
