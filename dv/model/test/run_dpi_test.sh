#!/usr/bin/env bash
# Build and run the model DPI-C testbench

set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build_dir=${MODEL_BUILD_DIR:-build/model}/dpi_test
cd "$root"
mkdir -p "$build_dir"

# Build with the model sources. check() widens every value to 64 bits on purpose.
echo "model dpi: building, log in $build_dir/build.log"
if ! verilator --binary --timing --assert -j 2 -Wall -Wno-DECLFILENAME -Wno-WIDTHEXPAND \
    --top-module tb_model_dpi -Mdir "$build_dir/obj" -o sim \
    -CFLAGS "-O2 -I$root/dv/model" \
    dv/model/ngb_model_dpi_pkg.sv dv/model/test/tb_model_dpi.sv \
    "$root/dv/model/ngb_model.c" "$root/dv/model/ngb_model_dpi.c" >"$build_dir/build.log" 2>&1; then
  tail -n 30 "$build_dir/build.log"
  echo "model dpi: FAIL, build error"
  exit 1
fi

# Run and judge by the count line
echo "model dpi: running"
status=0
"$build_dir/obj/sim" 2>&1 | tee "$build_dir/run.log" || status=$?
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build_dir/run.log" | tail -n 1 || true)
if [ "$status" -ne 0 ] || [ -z "$summary" ] || ! [[ $summary =~ ^[1-9][0-9]*\ passed,\ 0\ failed ]]; then
  echo "model dpi: FAIL, ${summary:-no count line}, exit status $status"
  exit 1
fi
echo "model dpi: PASS, $summary"
