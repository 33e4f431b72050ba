#!/usr/bin/env python3
# Elaboration check of one build

import argparse
import json
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
INTERNAL_BUFFERS = {"$buf", "$pos"}
REPORT_LINES = 40


def display(path):
    """Show a path relative to the repository where possible."""
    path = path.resolve()
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def make_file_list(source, target):
    """Copy a file list, using the syn/ view of every file that has one."""
    lines = []
    for line in source.read_text().splitlines():
        entry = line.strip()
        if entry and not entry.startswith(("-", "+", "//", "#")):
            synthesis_view = ROOT / "syn" / Path(entry).name
            if synthesis_view.is_file():
                print(f"elab: using {synthesis_view.relative_to(ROOT)} for {entry}")
                line = str(synthesis_view.relative_to(ROOT))
        lines.append(line)
    target.write_text("\n".join(lines) + "\n")


def bit_names(module):
    """Map each bit to a net name and index, preferring user names."""
    names = {}
    for name, net in sorted(module["netnames"].items(), key=lambda item: item[0].startswith("$")):
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and bit not in names:
                names[bit] = (name, index + net.get("offset", 0), len(net["bits"]) > 1)
    return names


def group_bits(entries):
    """Merge (name, index, is_vector, text) entries into one line per net and text."""
    groups = {}
    for name, index, is_vector, text in entries:
        groups.setdefault((name, is_vector, text), []).append(index)
    lines = []
    for (name, is_vector, text), indices in groups.items():
        label = name
        if is_vector:
            ranges = []
            for index in sorted(set(indices)):
                if ranges and index == ranges[-1][1] + 1:
                    ranges[-1][1] = index
                else:
                    ranges.append([index, index])
            label += ",".join(f"[{high}:{low}]" if high != low else f"[{low}]" for low, high in reversed(ranges))
        lines.append(text.format(label))
    return lines


def check_netlist(netlist, top):
    """Return undriven nets and latches of the flat netlist, one line per net."""
    module = netlist["modules"][top]
    names = bit_names(module)
    driven = set()
    used = {}
    undriven = []
    problems = []

    def name_of(bit):
        return names.get(bit, (str(bit), 0, False))

    # Collect top-level drivers and loads
    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if port["direction"] in ("input", "inout"):
                driven.add(bit)
            if port["direction"] in ("output", "inout"):
                if bit in ("x", "z"):
                    problems.append(f"undriven: output {name} has constant {bit}")
                used.setdefault(bit, f"output {name}")

    # Collect cell drivers, loads and latches
    for cell_name, cell in module["cells"].items():
        cell_type = cell["type"]
        directions = cell.get("port_directions", {})
        source = cell.get("attributes", {}).get("src", "unknown source")
        if "dlatch" in cell_type.lower():
            for bit in cell["connections"]["Q"]:
                undriven.append((*name_of(bit), "latch: {} (" + source + ")"))
        for pin, bits in cell["connections"].items():
            direction = directions.get(pin)
            if direction is None:
                raise RuntimeError(f"cell {cell_name} of type {cell_type} has no direction for pin {pin}")
            if direction in ("output", "inout"):
                driven.update(bits)
            if direction in ("input", "inout"):
                for bit in bits:
                    used.setdefault(bit, f"{cell_type} pin {pin} ({source})")

        # Slang drives a variable that nothing assigns with a buffer of x
        if cell_type in INTERNAL_BUFFERS:
            for source_bit, target_bit in zip(cell["connections"]["A"], cell["connections"]["Y"]):
                if source_bit in ("x", "z"):
                    undriven.append((*name_of(target_bit), "undriven: {} is never assigned"))
        elif not cell_type.startswith("$"):
            for pin, bits in cell["connections"].items():
                if directions[pin] == "input" and any(bit in ("x", "z") for bit in bits):
                    problems.append(f"undriven: {cell_type} {cell_name} pin {pin} is open ({source})")

    # Report used bits without a driver
    for bit, load in used.items():
        if isinstance(bit, int) and bit not in driven:
            undriven.append((*name_of(bit), "undriven: {} has no driver, used by " + load))
    return problems + group_bits(undriven)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True, type=Path)
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "elab")
    args = parser.parse_args()

    work = args.build_dir / args.top
    work.mkdir(parents=True, exist_ok=True)
    file_list = work / "files.f"
    netlist_path = work / "netlist.json"
    log_path = work / "yosys.log"
    report_path = work / "problems.txt"
    for stale in (netlist_path, log_path, report_path):
        stale.unlink(missing_ok=True)

    # Run Yosys
    make_file_list(args.file_list, file_list)
    environment = dict(os.environ, ELAB_TOP=args.top, ELAB_FILE_LIST=str(file_list), ELAB_NETLIST=str(netlist_path))
    print(f"elab: {args.top}: running yosys, log in {display(log_path)}")
    try:
        result = subprocess.run(
            ["yosys", "-q", "-l", str(log_path), "-c", str(ROOT / "syn" / "elab.tcl")],
            cwd=ROOT, env=environment, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    except FileNotFoundError:
        print(f"elab: {args.top}: FAIL, yosys is not installed")
        return 1
    log = log_path.read_text(errors="replace") if log_path.is_file() else ""

    # Collect errors and check warnings with the wires and sources they name
    problems = []
    in_warning = False
    for line in log.splitlines():
        if line.startswith("ERROR:") or re.search(r"\berror:", line):
            problems.append(line.strip())
        if re.match(r"Warning: (found logic loop|multiple conflicting drivers|Cell .* is a latch|.*no driver)", line):
            problems.append(line.strip())
            in_warning = True
        elif in_warning and line.startswith(" "):
            if re.search(r"wire |source: ", line):
                problems[-1] += "\n      " + line.strip()
        else:
            in_warning = False
    if result.returncode != 0 and not problems:
        problems.append(f"yosys exited with status {result.returncode}")

    # Check the saved netlist
    if netlist_path.is_file():
        problems += check_netlist(json.loads(netlist_path.read_text()), args.top)
        if not re.search(r"^Found and reported 0 problems\.$", log, re.MULTILINE) and result.returncode == 0:
            problems.append("yosys check did not report its result")
    else:
        problems.append("yosys wrote no netlist")

    if problems:
        report_path.write_text("\n".join(problems) + "\n")
        print(f"elab: {args.top}: FAIL, {len(problems)} problems, all listed in {display(report_path)}")
        for problem in problems[:REPORT_LINES]:
            print(f"  {problem}")
        if len(problems) > REPORT_LINES:
            print(f"  ... {len(problems) - REPORT_LINES} more")
        return 1
    print(f"elab: {args.top}: PASS, no latch, loop, undriven or multiply driven net")
    return 0


if __name__ == "__main__":
    sys.exit(main())
