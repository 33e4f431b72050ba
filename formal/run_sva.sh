#!/usr/bin/env bash
# Run the proof harnesses in Verilator with random stimulus

set -uo pipefail

# shellcheck source=formal/common.sh
source "$(dirname "$0")/common.sh"
build_dir=$root/build/formal/sva
seed=${SEED:-1}

# Harnesses: name and the design files each needs
harnesses=(
  "wdma rtl/ngb_pkg.sv rtl/ngb_fifo.sv rtl/ngb_wdma_bits.sv rtl/ngb_wdma.sv"
  "kbank rtl/ngb_pkg.sv rtl/ngb_clock_gate.sv rtl/ngb_sram_sp.sv rtl/ngb_kbank.sv"
  "ctl rtl/ngb_pkg.sv rtl/ngb_ctl.sv"
  "blend rtl/ngb_pkg.sv rtl/ngb_gabor_pkg.sv rtl/ngb_clock_gate.sv rtl/ngb_gabor_blend.sv"
  "gabor rtl/ngb_pkg.sv rtl/ngb_gabor_pkg.sv rtl/ngb_clock_gate.sv rtl/ngb_fifo.sv rtl/ngb_gabor_add_level.sv rtl/ngb_gabor_records.sv rtl/ngb_gabor_plan.sv rtl/ngb_gabor_issue.sv rtl/ngb_gabor_prenorm.sv rtl/ngb_gabor_column.sv rtl/ngb_gabor_window.sv rtl/ngb_gabor_tree.sv rtl/ngb_gabor_blend.sv rtl/ngb_gabor.sv formal/ngb_formal_gabor_frame.sv formal/ngb_formal_gabor_traffic.sv formal/ngb_formal_gabor_odd_credit.sv"
  "kbank_tag rtl/ngb_pkg.sv rtl/ngb_clock_gate.sv rtl/ngb_sram_sp.sv rtl/ngb_kbank.sv formal/ngb_formal_pool_contract.sv"
  "gabor_tag rtl/ngb_pkg.sv rtl/ngb_gabor_pkg.sv rtl/ngb_clock_gate.sv rtl/ngb_fifo.sv rtl/ngb_gabor_add_level.sv rtl/ngb_gabor_records.sv rtl/ngb_gabor_plan.sv rtl/ngb_gabor_issue.sv rtl/ngb_gabor_prenorm.sv rtl/ngb_gabor_column.sv rtl/ngb_gabor_window.sv rtl/ngb_gabor_tree.sv rtl/ngb_gabor_blend.sv rtl/ngb_gabor.sv rtl/ngb_sram_sp.sv rtl/ngb_kbank.sv formal/ngb_formal_pool_contract.sv formal/ngb_formal_gabor_frame.sv formal/ngb_formal_gabor_traffic.sv formal/ngb_formal_gabor_odd_credit.sv"
  "thin_decide rtl/ngb_pkg.sv rtl/ngb_thin_decide.sv"
  "thin rtl/ngb_pkg.sv rtl/ngb_fifo.sv rtl/ngb_sram_sp.sv rtl/ngb_thin_decide.sv rtl/ngb_thin_pack.sv rtl/ngb_thin_pass.sv rtl/ngb_thin.sv"
)

# Pick harnesses by name when names are given
selected=("$@")

cd "$root"

# Build and run one harness and write its verdict, PASS or FAIL, to a result file
check() {
  local name=$1 sources=$2
  local work=$build_dir/$name result=$build_dir/$name.result status=0 summary
  mkdir -p "$work"
  rm -f "$result"
  echo "sva: $name building, log in build/formal/sva/$name/build.log"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -j 2 --x-initial unique --x-assign unique -Iformal \
      --top-module "ngb_formal_${name}_tb" -Mdir "$work/obj" -o sim \
      formal/ngb_formal_random_pkg.sv $sources formal/ngb_formal_checks.sv \
      "formal/ngb_formal_$name.sv" "formal/ngb_formal_${name}_tb.sv" \
      >"$work/build.log" 2>&1; then
    echo "sva: $name FAIL, build error"
    echo FAIL >"$result"
    return
  fi
  echo "sva: $name running with seed $seed, log in build/formal/sva/$name/run.log"
  timeout 600 "$work/obj/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    >"$work/run.log" 2>&1 || status=$?
  summary=$(grep -E "^$name harness: [0-9]+ passed, [0-9]+ failed" "$work/run.log" | tail -n 1)
  if [ $status -ne 0 ] || [ -z "$summary" ] || grep -q "%Error" "$work/run.log"; then
    grep -E "FAIL|%Error" "$work/run.log" | head -n 5
    echo "sva: $name FAIL, ${summary:-no summary line}, exit status $status"
    echo FAIL >"$result"
  elif [[ "$summary" =~ ", 0 failed" ]]; then
    echo "sva: $name PASS, ${summary#*: }"
    echo PASS >"$result"
  else
    grep -E "FAIL" "$work/run.log" | head -n 5
    echo "sva: $name FAIL, ${summary#*: }"
    echo FAIL >"$result"
  fi
}

# Run the harnesses side by side, at most $jobs at a time
names=()
for harness in "${harnesses[@]}"; do
  read -r name sources <<<"$harness"
  is_selected "$name" "${selected[@]}" || continue
  names+=("$name")
  wait_for_slot
  check "$name" "$sources" &
done
wait

require_match sva harness ${#names[@]} "$@"
count_verdicts sva "" "${names[@]}"
