#!/usr/bin/env python3
# Flow report reader

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
FLOP_PATTERN = re.compile(r"sg13g2_s?df")
BUFFER_PATTERN = re.compile(r"sg13g2_(buf|dlygate)")
MACRO_PATTERN = re.compile(r"RM_IHPSG13_")

EXIT_MET = 0
EXIT_MISSED = 1
EXIT_BROKEN = 2


class ReportError(Exception):
    """A report is missing, lacks a section or has a line that does not parse."""


def log(message):
    print(f"flow_report: {message}", flush=True)


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


# Cell statistics


def module_statistics(stat_path):
    """Return {module: {cell type: count}} from the flow's synth_stat.txt."""
    modules = {}
    current = None
    in_cells = False
    for line in read(stat_path).splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            # Skip the design hierarchy summary, which repeats the counts
            name = header.group(1).lstrip("\\")
            current = None if " " in name else modules.setdefault(name, {})
            in_cells = False
            continue
        if current is None:
            continue
        if re.match(r"^\s+\d+\s+\S+\s+cells$", line):
            in_cells = True
            continue
        if in_cells:
            cell = re.match(r"^\s+(\d+)\s+\d[\d.E+-]*\s+(\S+)$", line)
            if cell:
                current[cell.group(2).lstrip("\\")] = int(cell.group(1))
                continue
            in_cells = False
    if not modules:
        raise ReportError(f"no module statistics in {stat_path}")
    return modules


def unit_of(module, top):
    """Name the unit of a kept module from the instance path in its name."""
    if module == top:
        return "(top)"
    mark = module.find("$")
    if mark < 0:
        raise ReportError(f"module {module} has no instance path in its name")
    path = module[mark + 1 :].split(".")
    if path[0] != top:
        raise ReportError(f"module {module} is not below {top}")
    names = path[1:]
    if names and names[0] == "u_engine":
        names = names[1:]
    return names[0] if names else "u_engine"


def count_cells(cells, submodules):
    """Count standard cells, flops, buffers and macros, leaving out kept submodules."""
    standard = flops = buffers = macros = 0
    for cell, count in cells.items():
        if cell in submodules:
            continue
        if MACRO_PATTERN.match(cell):
            macros += count
        elif cell.startswith("sg13g2_"):
            standard += count
            if FLOP_PATTERN.match(cell):
                flops += count
            elif BUFFER_PATTERN.match(cell):
                buffers += count
        else:
            raise ReportError(f"unknown cell type {cell}")
    return standard, flops, buffers, macros


def cell_table(stat_path, top):
    """Return rows (unit, cells, flops, buffers, macros) and the total row."""
    modules = module_statistics(stat_path)
    if top not in modules:
        raise ReportError(f"{stat_path} has no section for {top}")
    units = {}
    for module, cells in modules.items():
        if module != top and not module.startswith(top + "$") and "$" + top + "." not in module:
            raise ReportError(f"{stat_path} has module {module} outside {top}")
        unit = unit_of(module, top)
        counts = count_cells(cells, modules)
        total = units.setdefault(unit, [0, 0, 0, 0])
        for index, value in enumerate(counts):
            total[index] += value
    rows = sorted(((unit, *counts) for unit, counts in units.items()), key=lambda row: -row[1])
    total = tuple(sum(row[index] for row in rows) for index in (1, 2, 3, 4))
    return rows, total


def print_cells(rows, total):
    print(f"  {'unit':<16} {'cells':>9} {'flops':>8} {'buffers':>8} {'macros':>7}")
    for unit, cells, flops, buffers, macros in rows:
        print(f"  {unit:<16} {cells:>9,} {flops:>8,} {buffers:>8,} {macros:>7}")
    print(f"  {'total':<16} {total[0]:>9,} {total[1]:>8,} {total[2]:>8,} {total[3]:>7}")


# Timing and routing


def section(text, title, path):
    """Return the body of one report_metrics section."""
    match = re.search(r"^=+\n[^\n]*" + re.escape(title) + r"\n-+\n(.*?)(?=^=+\n|\Z)", text,
                      re.MULTILINE | re.DOTALL)
    if not match:
        raise ReportError(f"{path} has no section '{title}'")
    return match.group(1)


def synth_setup_slack(report_path):
    text = read(report_path)
    body = section(text, "report_worst_slack", report_path)
    match = re.search(r"^worst slack max (-?\d+(?:\.\d+)?)\s*$", body, re.MULTILINE)
    if not match:
        raise ReportError(f"{report_path}: cannot parse the worst setup slack")
    return float(match.group(1))


def corner_report(path):
    """Return {(corner, check): slack} and the unrouted net count from 6_corners.rpt."""
    slacks = {}
    unrouted = None
    for line in read(path).splitlines():
        if not line.strip():
            continue
        slack = re.match(r"^slack (\w+) (setup|hold) (-?\d+\.\d+)$", line)
        nets = re.match(r"^unrouted_nets (\d+)$", line)
        if slack:
            slacks[(slack.group(1), slack.group(2))] = float(slack.group(3))
        elif nets:
            unrouted = int(nets.group(1))
        else:
            raise ReportError(f"{path}: cannot parse line '{line}'")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"{path} has no {check} slack for corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path} has no unrouted net count")
    return slacks, unrouted


def route_drc_count(json_path):
    metrics = json.loads(read(json_path))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{json_path} has no metric {key}")
    return int(metrics[key])


def antenna_count(route_log):
    """Return the net antenna violations of the last check in the detailed-route log."""
    counts = re.findall(r"^\[INFO ANT-0002\] Found (\d+) net violations\.$", read(route_log), re.M)
    if not counts:
        raise ReportError(f"{route_log} has no antenna check")
    return int(counts[-1])


def final_cell_count(json_path):
    metrics = json.loads(read(json_path))
    key = "finish__design__instance__count__stdcell"
    if key not in metrics:
        raise ReportError(f"{json_path} has no metric {key}")
    return int(metrics[key])


def run_time_and_memory(log_dir):
    """Sum the elapsed time and take the peak memory over the flow's step logs."""
    seconds = 0.0
    peak_kb = 0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    for path in logs:
        for line in read(path).splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = re.match(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                             r"Peak memory: (\d+)KB\.$", line)
            if not match:
                raise ReportError(f"{path}: cannot parse line '{line}'")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


# Modes


def flow_dirs(work, top):
    base = Path(PLATFORM) / top / "base"
    return work / "reports" / base, work / "logs" / base


def report_synth(work, top):
    reports, _ = flow_dirs(work, top)
    log(f"{top}: cells per unit from {reports / 'synth_stat.txt'}")
    rows, total = cell_table(reports / "synth_stat.txt", top)
    print_cells(rows, total)
    slack = synth_setup_slack(reports / "1_Post_synthesis.rpt")
    status = "MET" if slack >= 0 else "MISSED"
    log(f"{top}: worst setup slack at the slow corner {slack:.3f} ns, {status}")
    return EXIT_MET if slack >= 0 else EXIT_MISSED


def report_pnr(work, top):
    reports, logs = flow_dirs(work, top)
    rows, total = cell_table(reports / "synth_stat.txt", top)
    final_cells = final_cell_count(logs / "6_report.json")
    slacks, unrouted = corner_report(reports / "6_corners.rpt")
    drc = route_drc_count(logs / "5_2_route.json")
    antennas = antenna_count(logs / "5_2_route.log")
    seconds, peak_kb = run_time_and_memory(logs)
    log(f"{top}: synthesis {total[0]:,} cells, {total[1]:,} flops, {total[2]:,} buffers, "
        f"{total[3]} macros")
    log(f"{top}: layout {final_cells:,} standard cells after the flow's buffering and repair")
    for corner in CORNERS:
        log(f"{top}: {corner} corner setup slack {slacks[(corner, 'setup')]:.3f} ns, "
            f"hold slack {slacks[(corner, 'hold')]:.3f} ns")
    log(f"{top}: {unrouted} unrouted nets, {drc} router DRC violations")
    log(f"{top}: {antennas} nets with an antenna violation after detailed route")
    log(f"{top}: flow steps took {seconds / 60:.0f} minutes, peak memory {peak_kb / 1048576:.1f} GB")
    met = unrouted == 0 and drc == 0 and antennas == 0 and min(slacks.values()) >= 0
    log(f"{top}: {'MET' if met else 'MISSED'}")
    return EXIT_MET if met else EXIT_MISSED


def main():
    parser = argparse.ArgumentParser(description="Read the OpenROAD flow's reports of one run.")
    parser.add_argument("mode", choices=("synth", "pnr"))
    parser.add_argument("work", type=Path, help="WORK_HOME of the run")
    parser.add_argument("--top", required=True)
    args = parser.parse_args()
    try:
        if args.mode == "synth":
            return report_synth(args.work, args.top)
        return report_pnr(args.work, args.top)
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        log(f"{args.top}: BROKEN: {error}")
        return EXIT_BROKEN


if __name__ == "__main__":
    sys.exit(main())
