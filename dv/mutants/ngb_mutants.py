#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults and run each against its unit test."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Units, their RTL files and the unit test that must catch a fault in them
UNITS = {
    "csr": (["rtl/ngb_csr.sv"], "ctl"),
    "ctl": (["rtl/ngb_ctl.sv"], "ctl"),
    "fill_axi": (["rtl/ngb_fill_axi.sv"], "fill_axi"),
    "fill_stream": (["rtl/ngb_fill_stream.sv"], "fill_stream"),
    "wdma": (["rtl/ngb_wdma.sv"], "wdma"),
    "fbuf": (["rtl/ngb_fbuf.sv"], "fbuf"),
    "freq": (["rtl/ngb_freq.sv", "rtl/ngb_freq_walk.sv", "rtl/ngb_freq_peaks.sv",
              "rtl/ngb_freq_fill.sv"], "freq"),
    "grad": (["rtl/ngb_grad.sv"], "grad"),
    "orient": (["rtl/ngb_orient.sv", "rtl/ngb_cordic.sv"], "orient"),
    "segm": (["rtl/ngb_segm.sv"], "segm"),
    "kbank": (["rtl/ngb_kbank.sv"], "kbank"),
    "gabor": (["rtl/ngb_gabor.sv", "rtl/ngb_gabor_issue.sv", "rtl/ngb_gabor_norm.sv",
               "rtl/ngb_gabor_window.sv", "rtl/ngb_gabor_records.sv"], "gabor"),
}

# Fault operators, tried in this fixed order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " >= "),
    (" > ", " <= "),
    (" >= ", " < "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
    ("'1", "'0"),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|busy|start|done|abort|grant|credit|count|phase|last|pending|"
    r"error|enable|outstanding|full|empty|advance|loaded|swap|stop|accept|deny")
SKIP_LINE = re.compile(
    r"^\s*(//|input|output|logic|localparam|parameter|typedef|import|module|endmodule|"
    r"function|endfunction|task|endtask|genvar|assert|assume|cover|else \$error|`)")


def eligible_lines(path):
    """Return (number, text) of lines that carry an operator outside assertions."""
    lines = []
    in_checks = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS") or stripped.startswith("`ifdef FORMAL"):
                in_checks = True
            if in_checks:
                if stripped.startswith("`endif"):
                    in_checks = False
                continue
            if not stripped or SKIP_LINE.match(stripped):
                continue
            code = stripped.split("//")[0]
            if any(_find(code, old) >= 0 for old, _ in OPERATORS):
                lines.append((number, text.rstrip("\n")))
    return lines


def _find(code, old):
    if old == "!":
        match = re.search(r"!(?!=)", code)
        return match.start() if match else -1
    if old in ("'0", "'1"):
        match = re.search(r"(?<![0-9a-zA-Z])" + re.escape(old) + r"(?![0-9])", code)
        return match.start() if match else -1
    return code.find(old)


def mutate(text, seed_text):
    """Apply one operator to the first place it fits, chosen by a hash of the seed."""
    code = text.split("//")[0]
    choices = [(old, new) for old, new in OPERATORS if _find(code, old) >= 0]
    digest = int(hashlib.sha256(seed_text.encode()).hexdigest(), 16)
    old, new = choices[digest % len(choices)]
    position = _find(code, old)
    return text[:position] + new + text[position + len(old):]


def shuffled(items, seed):
    """Shuffle with GNU shuf and a random source derived from the seed."""
    source = hashlib.sha256(str(seed).encode()).digest() * 4096
    with tempfile.NamedTemporaryFile(delete=False) as random_file:
        random_file.write(source)
    try:
        result = subprocess.run(
            ["shuf", "--random-source=" + random_file.name],
            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    finally:
        os.unlink(random_file.name)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(arguments):
    rows = read_table()
    drawn_units = {row["unit"] for row in rows}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for unit in arguments.units:
        if unit in drawn_units:
            print(f"draw: {unit} already has rows, skipped")
            continue
        files, test = UNITS[unit]
        candidates = {"control": [], "data": []}
        for path in files:
            if not os.path.exists(os.path.join(ROOT, path)):
                continue
            for number, text in eligible_lines(path):
                kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
                candidates[kind].append(f"{path}:{number}")
        share = arguments.share
        wanted = {"control": (share + 1) // 2, "data": share // 2}
        for kind in ("control", "data"):
            picks = shuffled(candidates[kind], f"{arguments.seed}:{unit}:{kind}")[:wanted[kind]]
            for pick in picks:
                path, number = pick.rsplit(":", 1)
                with open(os.path.join(ROOT, path)) as handle:
                    text = handle.read().splitlines()[int(number) - 1]
                new_text = mutate(text, f"{arguments.seed}:{pick}")
                rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": path,
                             "line": number, "old": text.strip(), "new": new_text.strip(),
                             "test": test, "waiver": ""})
                print(f"draw: {next_id} {unit} {kind} {path}:{number}")
                next_id += 1
    write_table(rows)


def run_one(row, work_dir):
    """Apply one fault to a copy of the tree and run its unit test."""
    copy = os.path.join(work_dir, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        if os.path.isfile(os.path.join(ROOT, name)):
            os.makedirs(os.path.dirname(os.path.join(copy, name)), exist_ok=True)
            shutil.copy2(os.path.join(ROOT, name), os.path.join(copy, name))
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    result = subprocess.run(["bash", "dv/run_unit.sh", row["test"]], cwd=copy,
                            capture_output=True, text=True,
                            env=dict(os.environ, UNIT_TIMEOUT="600"))
    with open(os.path.join(work_dir, row["id"] + ".log"), "w") as log:
        log.write(result.stdout + result.stderr)
    shutil.rmtree(copy, ignore_errors=True)
    return {0: "survived", 1: "killed", 3: "does not build", 4: "timed out"}.get(
        result.returncode, f"exit {result.returncode}")


def run(arguments):
    rows = read_table()
    if not rows:
        print("mutants: FAIL, the table is empty")
        return 1
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    work_dir = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work_dir, exist_ok=True)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_one, row, work_dir): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome = future.result()
            outcomes[row["id"]] = outcome
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"test {row['test']}: {outcome}")
    killed = sum(1 for outcome in outcomes.values() if outcome == "killed")
    waived = [row for row in rows if outcomes[row["id"]] == "survived" and row["waiver"]]
    bad = [row for row in rows if outcomes[row["id"]] != "killed" and not row["waiver"]]
    for row in waived:
        print(f"mutants: {row['id']} survived, waived: {row['waiver']}")
    for row in bad:
        print(f"mutants: {row['id']} {outcomes[row['id']]}: {row['old']} -> {row['new']}")
    if len(waived) > 2:
        print("mutants: more than two waivers")
        bad.extend(waived[2:])
    print(f"mutants: {killed} killed of {len(rows)}, {len(waived)} waived")
    print(f"mutants: {len(rows) - len(bad)} passed, {len(bad)} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for units that have none")
    draw_parser.add_argument("--seed", default="ngb")
    draw_parser.add_argument("--share", type=int, default=3)
    draw_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    run_parser = commands.add_parser("run", help="run the table")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    run_parser.add_argument("ids", nargs="*")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
