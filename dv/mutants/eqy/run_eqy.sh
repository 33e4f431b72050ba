#!/usr/bin/env bash
# Equivalence proof of a waived mutant row

set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
row=${1:?usage: run_eqy.sh ROW}
config=$root/dv/mutants/eqy/row$row.eqy
work=$root/build/mutants/eqy/row$row
time_limit=${EQY_TIMEOUT:-1800}

if [[ ! -f $config ]]; then
  echo "eqy: row $row FAIL, no proof $config"
  exit 1
fi
for tool in eqy yosys sby; do
  if ! command -v "$tool" >/dev/null; then
    echo "eqy: row $row FAIL, $tool is not on PATH"
    exit 1
  fi
done

# Apply the row's fault to a copy of its file
echo "eqy: row $row making the faulty copy in $work"
rm -rf "$work"
mkdir -p "$work"
if ! python3 - "$root" "$work" "$row" <<'PYTHON'
import os
import shutil
import sys
root, work, row_id = sys.argv[1:4]
sys.path.insert(0, os.path.join(root, "dv", "mutants"))
import ngb_mutants
rows = [row for row in ngb_mutants.read_table() if row["id"] == row_id]
if len(rows) != 1:
    sys.exit(f"eqy: row {row_id} is not in the table")
os.makedirs(os.path.join(work, os.path.dirname(rows[0]["file"])), exist_ok=True)
shutil.copy2(os.path.join(root, rows[0]["file"]), os.path.join(work, rows[0]["file"]))
if ngb_mutants.apply(work, rows[0]) is None:
    sys.exit(f"eqy: row {row_id} line gone from {rows[0]['file']}")
PYTHON
then
  echo "eqy: row $row FAIL, no faulty copy"
  exit 1
fi

# Run the proof from the tree root, where the config's paths start
echo "eqy: row $row proving $config"
status=0
(cd "$root" && timeout "$time_limit" eqy -f -j 2 -d "$work/proof" "$config" \
  >"$work/proof.log" 2>&1) || status=$?
grep -E "Failed to prove|Successfully proved designs|DONE" "$work/proof.log"
if [[ $status -eq 0 ]] && grep -q "DONE (PASS" "$work/proof.log"; then
  echo "eqy: row $row PASS, original and faulty unit are equivalent"
  exit 0
fi
echo "eqy: row $row FAIL, proof not passed (exit $status), see $work/proof.log"
exit 1
