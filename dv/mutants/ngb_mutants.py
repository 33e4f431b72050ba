#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults and run each against its unit test.

The faults are deliberate test bugs. Each one is applied to a copy of the tree
under build/mutants/, never to the product.
"""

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
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
# Rows that left the table, kept so that their ids are never reused
RETIRED = os.path.join(os.path.dirname(TABLE), "retired.tsv")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]
MAX_WAIVERS = 2

# Units, their RTL files and the unit tests that must catch a fault in them.
# The register block and the sequencer have one testbench in two builds.
UNITS = {
    "csr": (["rtl/ngb_csr.sv"], "ctl csr"),
    "ctl": (["rtl/ngb_ctl.sv"], "ctl csr"),
    "fill_axi": (["rtl/ngb_fill_axi.sv"], "fill_axi"),
    "fill_stream": (["rtl/ngb_fill_stream.sv"], "fill_stream"),
    "wdma": (["rtl/ngb_wdma.sv", "rtl/ngb_wdma_bits.sv"], "wdma"),
    "fbuf": (["rtl/ngb_fbuf.sv"], "fbuf"),
    "freq": (["rtl/ngb_freq.sv", "rtl/ngb_freq_sequencer.sv", "rtl/ngb_freq_walk.sv",
              "rtl/ngb_freq_peaks.sv", "rtl/ngb_freq_fill.sv"], "freq"),
    "grad": (["rtl/ngb_grad.sv"], "grad"),
    "orient": (["rtl/ngb_orient.sv", "rtl/ngb_cordic.sv"], "orient"),
    "segm": (["rtl/ngb_segm.sv", "rtl/ngb_morph.sv"], "segm"),
    "kbank": (["rtl/ngb_kbank.sv"], "kbank"),
    "thin": (["rtl/ngb_thin.sv", "rtl/ngb_thin_pass.sv", "rtl/ngb_thin_decide.sv",
              "rtl/ngb_thin_pack.sv"], "thin"),
    "gabor": (["rtl/ngb_gabor.sv", "rtl/ngb_gabor_issue.sv", "rtl/ngb_gabor_prenorm.sv",
               "rtl/ngb_gabor_column.sv",
               "rtl/ngb_gabor_window.sv", "rtl/ngb_gabor_records.sv",
               "rtl/ngb_gabor_tree.sv", "rtl/ngb_gabor_add_level.sv",
               "rtl/ngb_gabor_plan.sv", "rtl/ngb_gabor_blend.sv"], "gabor"),
}

# Fault operators, in a fixed order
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
    r"error|fail|enable|outstanding|full|empty|advance|loaded|swap|stop|accept|deny|request|"
    r"issue|sent|flush|stall|skip|hold|take|malformed|match|active|target|"
    r"(^|_)(write|end|beat)$")
SKIP_LINE = re.compile(
    r"^\s*(//|input|output|logic|localparam|parameter|typedef|import|module|endmodule|"
    r"function|endfunction|task|endtask|genvar|assert|assume|cover|else \$error|`|"
    r"\w+\s*:\s*(assert|assume|cover)\b|\$(display|error|fatal|info|warning))")
BRANCH = re.compile(r"^\s*(end\s+)?(else\s+)?(if|(unique\s+|priority\s+)?case)\b")
ASSIGNMENT = re.compile(r"^\s*(?:assign\s+)?([\w.\[\]:+\-* ]+?)\s*<?=(?!=)")
CHECK_BLOCK = re.compile(r"^`(ifndef\s+SYNTHESIS|ifdef\s+FORMAL)\b")


def eligible_lines(path):
    """Return (number, text) of code lines with an operator, outside check blocks."""
    lines = []
    depth = 0
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            # Skip checks, counting nested conditionals
            if depth:
                if re.match(r"^`if(n?def)\b", stripped):
                    depth += 1
                elif stripped.startswith("`endif"):
                    depth -= 1
                continue
            if CHECK_BLOCK.match(stripped):
                depth = 1
                continue
            if not stripped or SKIP_LINE.match(stripped):
                continue
            code = stripped.split("//")[0]
            if any(_find(code, old) >= 0 for old, _ in OPERATORS):
                lines.append((number, text.rstrip("\n")))
    return lines


def added_lines(path, revision):
    """Return the numbers of the lines of path that are new since revision."""
    result = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first = int(hunk.group(1))
        count = int(hunk.group(2)) if hunk.group(2) is not None else 1
        numbers.update(range(first, first + count))
    return numbers


def line_kind(code):
    """Control for a branch condition or a line that sets a control signal."""
    if BRANCH.match(code):
        return "control"
    target = ASSIGNMENT.match(code)
    name = target.group(1).split(".")[-1] if target else code
    return "control" if CONTROL_WORDS.search(name) else "data"


def _find(code, old):
    if old == "!":
        match = re.search(r"!(?!=)", code)
        return match.start() if match else -1
    if old in ("'0", "'1"):
        match = re.search(r"(?<![0-9a-zA-Z])" + re.escape(old) + r"(?![0-9])", code)
        return match.start() if match else -1
    return code.find(old)


def mutate(text, seed_text):
    """Apply one operator, chosen by a hash of the seed, where it first fits."""
    code = text.split("//")[0]
    choices = [(old, new) for old, new in OPERATORS if _find(code, old) >= 0]
    digest = int(hashlib.sha256(seed_text.encode()).hexdigest(), 16)
    old, new = choices[digest % len(choices)]
    position = _find(code, old)
    return text[:position] + new + text[position + len(old):]


def shuffled(items, seed):
    """Shuffle with GNU shuf and a random source derived from the seed."""
    source = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                      for block in range(4096))
    with tempfile.NamedTemporaryFile(delete=False) as random_file:
        random_file.write(source)
    try:
        result = subprocess.run(
            ["shuf", "--random-source=" + random_file.name],
            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    finally:
        os.unlink(random_file.name)
    return [line for line in result.stdout.splitlines() if line]


def read_table(path=None):
    path = path or TABLE
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE,
                                   quotechar=None, escapechar="\\"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                lineterminator="\n", quoting=csv.QUOTE_NONE,
                                quotechar=None, escapechar="\\")
        writer.writeheader()
        writer.writerows(rows)


def make_copy(name):
    """Copy the tracked and unignored files of the tree to build/mutants/NAME."""
    copy = os.path.join(WORK, name)
    shutil.rmtree(copy, ignore_errors=True)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard", "-z"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split("\0")
    for file_name in files:
        source = os.path.join(ROOT, file_name)
        if file_name and os.path.isfile(source):
            os.makedirs(os.path.dirname(os.path.join(copy, file_name)), exist_ok=True)
            shutil.copy2(source, os.path.join(copy, file_name))
    return copy


def apply(copy, row):
    """Replace the row's line in the copy; return the line number or None if gone."""
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that moved, if its text is still unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return index + 1


def builds(copy, tests):
    """Lint each unit test build the way run_unit.sh compiles it."""
    for test in tests.split():
        result = subprocess.run(
            ["verilator", "--lint-only", "--timing", "--assert", "--top-module", "tb_" + test,
             "-f", f"dv/unit/{test}/files.f", f"dv/unit/{test}/tb_{test}.sv"],
            cwd=copy, capture_output=True, text=True)
        if result.returncode != 0:
            return False
    return True


def draw(arguments):
    rows = read_table()
    os.makedirs(WORK, exist_ok=True)
    for unit in arguments.units:
        files, test = UNITS[unit]
        missing = [path for path in files if not os.path.exists(os.path.join(ROOT, path))]
        if missing:
            print(f"draw: FAIL, {unit} is missing {' '.join(missing)}")
            return 1
        taken = {f"{row['file']}:{row['line']}" for row in rows}
        needed = arguments.share - sum(1 for row in rows if row["unit"] == unit)
        if needed <= 0:
            print(f"draw: {unit} already has its share, nothing added")
            continue
        # Keep the whole table half control, half data
        total = len(rows) + needed
        control = sum(1 for row in rows if row["kind"] == "control")
        wanted = {"control": min(needed, max(0, (total + 1) // 2 - control))}
        wanted["data"] = needed - wanted["control"]
        candidates = {"control": [], "data": []}
        for path in files:
            new = added_lines(path, arguments.new_since) if arguments.new_since else None
            for number, text in eligible_lines(path):
                if new is not None and number not in new:
                    continue
                kind = line_kind(text.split("//")[0])
                candidates[kind].append(f"{path}:{number}")
        for kind in ("control", "data"):
            added = 0
            for pick in shuffled(candidates[kind], f"{arguments.seed}:{unit}:{kind}"):
                if added == wanted[kind]:
                    break
                if pick in taken:
                    continue
                path, number = pick.rsplit(":", 1)
                with open(os.path.join(ROOT, path)) as handle:
                    text = handle.read().splitlines()[int(number) - 1]
                used = rows + read_table(RETIRED)
                row = {"id": str(max([int(r["id"]) for r in used], default=0) + 1),
                       "unit": unit, "kind": kind, "file": path, "line": number,
                       "old": text.strip(),
                       "new": mutate(text, f"{arguments.seed}:{pick}").strip(),
                       "test": test, "waiver": ""}
                # Skip a fault that does not compile, so no row has to leave later
                copy = make_copy("draw")
                apply(copy, row)
                if not builds(copy, test):
                    print(f"draw: {pick} skipped, the fault does not build: {row['new']}")
                    continue
                rows.append(row)
                added += 1
                print(f"draw: {row['id']} {unit} {kind} {pick}: {row['old']} -> {row['new']}")
            if added < wanted[kind]:
                print(f"draw: FAIL, {unit} has only {added} {kind} lines that build")
                return 1
        write_table(rows)
    shutil.rmtree(os.path.join(WORK, "draw"), ignore_errors=True)
    return 0


def run_test(copy, test, timeout, log_name):
    """Run one unit test in a copy; return its outcome and seconds."""
    start = time.monotonic()
    result = subprocess.run(["bash", "dv/run_unit.sh", test], cwd=copy,
                            capture_output=True, text=True,
                            env=dict(os.environ, UNIT_TIMEOUT=str(timeout)))
    seconds = time.monotonic() - start
    with open(os.path.join(WORK, log_name), "w") as log:
        log.write(result.stdout + result.stderr)
    outcome = {0: "survived", 1: "killed", 3: "does not build", 4: "timed out"}.get(
        result.returncode, f"exit {result.returncode}")
    failures = [line for line in result.stdout.splitlines()
                if re.search(r"FAIL|%Error|Assertion failed|watchdog", line)]
    return outcome, seconds, failures[0].strip() if failures else ""


def run_one(row, timeouts):
    """Apply one fault to a copy of the tree and run its unit tests until one fails."""
    copy = make_copy(row["id"])
    if apply(copy, row) is None:
        shutil.rmtree(copy, ignore_errors=True)
        return "line gone", 0.0, ""
    total = 0.0
    for test in row["test"].split():
        outcome, seconds, failure = run_test(copy, test, timeouts[test],
                                             f"{row['id']}_{test}.log")
        total += seconds
        if outcome != "survived":
            break
    shutil.rmtree(copy, ignore_errors=True)
    return outcome, total, (f"{test}: {failure}" if failure else "")


def run(arguments):
    table = read_table()
    if not table:
        print("mutants: FAIL, the table is empty")
        return 1
    rows = [row for row in table if not arguments.ids or row["id"] in arguments.ids]
    os.makedirs(WORK, exist_ok=True)
    started = time.monotonic()

    # Check that each test passes unmodified, so a failure can only come from the fault
    timeouts = {}
    copy = make_copy("clean")
    tests = sorted({test for row in rows for test in row["test"].split()})
    print(f"mutants: running {' '.join(tests)} on the unmodified tree")
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        clean = pool.map(lambda test: run_test(copy, test, 900, f"clean_{test}.log"), tests)
        for test, (outcome, seconds, failure) in zip(tests, clean):
            if outcome != "survived":
                print(f"mutants: FAIL, {test} does not pass unmodified ({outcome}) {failure}")
                return 1
            timeouts[test] = max(120, int(5 * seconds))
            print(f"mutants: {test} passes unmodified in {seconds:.0f} s")
    shutil.rmtree(copy, ignore_errors=True)

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_one, row, timeouts): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcomes[row["id"]] = future.result()
            outcome, seconds, failure = outcomes[row["id"]]
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"test {row['test']}: {outcome} ({seconds:.0f} s) {failure}")

    # Record the outcomes next to the table
    with open(os.path.join(WORK, "outcomes.tsv"), "w") as handle:
        handle.write("id\tunit\tkind\toutcome\tseconds\tfirst failure\n")
        for row in sorted(rows, key=lambda r: int(r["id"])):
            outcome, seconds, failure = outcomes[row["id"]]
            handle.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{outcome}\t"
                         f"{seconds:.0f}\t{failure}\n")

    waivers = [row for row in table if row["waiver"]]
    bad = [row for row in rows
           if outcomes[row["id"]][0] != "killed"
           and not (outcomes[row["id"]][0] == "survived" and row["waiver"])]
    for row in rows:
        if outcomes[row["id"]][0] == "survived" and row["waiver"]:
            print(f"mutants: {row['id']} survived, waived: {row['waiver']}")
    for row in bad:
        print(f"mutants: {row['id']} {outcomes[row['id']][0]}: {row['old']} -> {row['new']}")
    failed = len(bad)
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: FAIL, {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        failed += 1
    killed = sum(1 for outcome in outcomes.values() if outcome[0] == "killed")
    print(f"mutants: {killed} killed of {len(rows)}, {len(waivers)} waived in the table, "
          f"{time.monotonic() - started:.0f} s")
    print(f"{len(rows) - len(bad)} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows up to each unit's share")
    draw_parser.add_argument("--seed", default="ngb")
    draw_parser.add_argument("--share", type=int, required=True)
    draw_parser.add_argument("--new-since", metavar="REVISION",
                             help="draw only from lines added since this git revision")
    draw_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    run_parser = commands.add_parser("run", help="run the table, or only the given ids")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("ids", nargs="*")
    arguments = parser.parse_args()
    return draw(arguments) if arguments.command == "draw" else run(arguments)


if __name__ == "__main__":
    sys.exit(main())
