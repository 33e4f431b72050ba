#!/usr/bin/env bash
# Run every proof and count the results

set -uo pipefail

# shellcheck source=formal/common.sh
source "$(dirname "$0")/common.sh"
build_dir=$root/build/formal

# Proofs: name, SymbiYosys file, task
proofs=(
  "wdma_address wdma.sby address"
  "wdma_write wdma.sby write"
  "wdma_data_even wdma.sby data_even"
  "wdma_data_odd wdma.sby data_odd"
  "wdma_data_quad_even wdma.sby data_quad_even"
  "wdma_data_quad_odd wdma.sby data_quad_odd"
  "wdma_data_map wdma.sby data_map"
  "wdma_data_bits wdma.sby data_bits"
  "wdma_quad_data_bmc wdma.sby quad_data_bmc"
  "wdma_quad_credit_bmc wdma.sby quad_credit_bmc"
  "kbank kbank.sby prove"
  "ctl_mem ctl.sby mem"
  "ctl_stream ctl.sby stream"
  "ctl_csr ctl.sby csr"
  "blend_weight blend.sby prove"
  "blend_cover blend.sby cover"
  "gabor_order gabor.sby prove"
  "gabor_order_pdr gabor.sby pdr"
  "gabor_cover gabor.sby cover"
  "gabor_blend gabor.sby blend"
  "gabor_blend_cover gabor.sby blend_cover"
  "kbank_tag tag.sby bank"
  "kbank_tag_cover tag.sby bank_cover"
  "gabor_tag tag.sby filter"
  "gabor_tag_cover tag.sby cover"
  "thin_decide thin.sby decide"
  "thin_bank thin.sby bank"
  "thin_bank_bmc thin.sby bank_bmc"
  "thin_bank_cover thin.sby bank_cover"
)

# Pick proofs by name when names are given
selected=("$@")

# Proofs listed here still print FAIL but do not set the exit status
read -r -a known_issues <<<"${FORMAL_KNOWN_ISSUES:-}"

for tool in sby yosys yosys-smtbmc yosys-abc yosys-witness bitwuzla yices-smt2; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: FAIL, $tool not found"
    echo "formal: 0 passed, ${#proofs[@]} failed"
    exit 1
  fi
done

# Scale the time limit to the cores
if ! scale_time_limit formal; then
  echo "formal: 0 passed, ${#proofs[@]} failed"
  exit 1
fi

mkdir -p "$build_dir"
cd "$root/formal"

# Run one proof and write its verdict, PASS or FAIL, to a result file
prove() {
  local name=$1 file=$2 task=$3
  local work=$build_dir/$name log=$build_dir/$name.log
  local start=$SECONDS status=0 verdict=FAIL message
  timeout "$time_limit" sby -f -d "$work" "$file" "$task" >"$log" 2>&1 || status=$?
  local seconds=$((SECONDS - start))
  local engine mode depth detail where
  engine=$(sed -n '/^\[engines\]/,/^\[/p' "$file" | grep -E "^(${task}: )?(smtbmc|abc)" |
    sed 's/^\w*: //' | head -n 1)
  mode=$(grep -E "^(${task}: )?mode " "$file" | head -n 1 | awk '{print $NF}')
  depth=$(grep -E "^(${task}: )?depth " "$file" | head -n 1 | awk '{print $NF}')
  detail="$engine, $mode mode, depth ${depth:-none}, ${seconds} s"
  where=$(grep -oE "failed assertion .* at [^ ]+" "$log" | sed 's/.* at //' | sort -u | tr '\n' ' ')
  if [ $status -eq 124 ]; then
    message="formal: $name FAIL, UNDECIDED after the ${time_limit} s time limit ($detail)"
  elif grep -q "DONE (PASS, rc=0)" "$log"; then
    verdict=PASS
    message="formal: $name PASS ($detail)"
  elif grep -q "DONE (FAIL" "$log" && [ "$mode" = cover ]; then
    message="formal: $name FAIL, a cover point is not reached within the depth ($detail)"
  elif grep -q "DONE (FAIL" "$log"; then
    message="formal: $name FAIL, counterexample for ${where}($detail)"
  elif grep -q "DONE (UNKNOWN" "$log"; then
    message="formal: $name FAIL, UNDECIDED, induction fails for ${where}($detail)"
  else
    message="formal: $name FAIL, tool error, see the log ($detail)"
  fi
  echo "$message"
  echo "$verdict" >"$build_dir/$name.result"
}

# Start the proofs, at most $jobs at a time
names=()
for proof in "${proofs[@]}"; do
  read -r name file task <<<"$proof"
  is_selected "$name" "${selected[@]}" || continue
  names+=("$name")
  rm -f "$build_dir/$name.result"
  wait_for_slot
  echo "formal: $name running, limit $time_limit s, log in build/formal/$name.log"
  prove "$name" "$file" "$task" &
done
wait

require_match formal proof ${#names[@]} "$@"
count_verdicts formal "${known_issues[*]}" "${names[@]}"
