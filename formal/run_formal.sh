#!/usr/bin/env bash
# Run every proof and count the results

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build_dir=$root/build/formal
time_limit=${FORMAL_TIMEOUT:-330}

# Proofs: name, SymbiYosys file, task
proofs=(
  "wdma_address wdma.sby address"
  "wdma_write wdma.sby write"
  "wdma_data_even wdma.sby data_even"
  "wdma_data_odd wdma.sby data_odd"
  "wdma_data_map wdma.sby data_map"
  "kbank kbank.sby prove"
  "ctl_mem ctl.sby mem"
  "ctl_stream ctl.sby stream"
  "ctl_csr ctl.sby csr"
)

# Pick proofs by name when names are given
selected=("$@")

# Proofs listed here still print FAIL but do not set the exit status
read -r -a known_issues <<<"${FORMAL_KNOWN_ISSUES:-}"

for tool in sby yosys yosys-smtbmc bitwuzla yices-smt2; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: FAIL, $tool not found"
    echo "formal: 0 passed, ${#proofs[@]} failed"
    exit 1
  fi
done

mkdir -p "$build_dir"
cd "$root/formal"
passed=0
failed=0
known=0
for proof in "${proofs[@]}"; do
  read -r name file task <<<"$proof"
  if [ ${#selected[@]} -ne 0 ] && [[ ! " ${selected[*]} " =~ " $name " ]]; then
    continue
  fi
  work=$build_dir/$name
  log=$build_dir/$name.log
  echo "formal: $name running, log in build/formal/$name.log"
  start=$SECONDS
  status=0
  timeout "$time_limit" sby -f -d "$work" "$file" "$task" >"$log" 2>&1 || status=$?
  seconds=$((SECONDS - start))
  engine=$(sed -n '/^\[engines\]/,/^\[/{/^\(\w*: \)\?\(smtbmc\|abc\)/p}' "$file" | sed 's/^\w*: //' | head -n 1)
  mode=$(grep -E "^(${task}: )?mode " "$file" | head -n 1 | awk '{print $NF}')
  depth=$(grep -E "^(${task}: )?depth " "$file" | head -n 1 | awk '{print $NF}')
  detail="$engine, $mode mode, depth ${depth:-none}, ${seconds} s"
  failed_before=$failed
  if [ $status -eq 124 ]; then
    echo "formal: $name FAIL, UNDECIDED after the ${time_limit} s time limit ($detail)"
    failed=$((failed + 1))
  elif grep -q "DONE (PASS, rc=0)" "$log"; then
    echo "formal: $name PASS ($detail)"
    passed=$((passed + 1))
  elif grep -q "DONE (FAIL" "$log"; then
    where=$(grep -oE "failed assertion .* at [^ ]+" "$log" | sed 's/.* at //' | sort -u | tr '\n' ' ')
    echo "formal: $name FAIL, counterexample for ${where}($detail)"
    failed=$((failed + 1))
  elif grep -q "DONE (UNKNOWN" "$log"; then
    where=$(grep -oE "failed assertion .* at [^ ]+" "$log" | sed 's/.* at //' | sort -u | tr '\n' ' ')
    echo "formal: $name FAIL, UNDECIDED, induction fails for ${where}($detail)"
    failed=$((failed + 1))
  else
    echo "formal: $name FAIL, tool error, see the log ($detail)"
    failed=$((failed + 1))
  fi
  if [ $failed -ne $failed_before ] && [[ " ${known_issues[*]} " =~ " $name " ]]; then
    echo "formal: $name is a listed known issue"
    known=$((known + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
if [ $known -ne 0 ]; then
  echo "formal: $known of the failures are listed known issues"
fi
[ $((failed - known)) -eq 0 ]
