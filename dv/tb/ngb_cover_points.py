#!/usr/bin/env python3
"""Check the cover points of the test plan in Verilator coverage files.

usage: python3 dv/tb/ngb_cover_points.py [--runs] COVERAGE_DAT...

Each file is a coverage.dat written by a Verilator build with --coverage-user,
from one run or merged by verilator_coverage. The counts of every covergroup
bin are summed over the files. The script prints one line per cover point and
ends with "N passed, N failed". It exits with status 1 when a point is
uncovered, a covergroup of the plan has no data, a waived point was hit, no
covergroup data was found at all, or a file is missing or has a line it
cannot parse. With --runs, each point also names the runs that hit it (the
folder of each file).
"""

import argparse
import os
import sys

# Covergroups of the plan, each must appear in the data
GROUPS = (
    "cover_record", "cover_angle", "cover_frequency", "cover_map", "cover_frame",
    "cover_error_log", "cover_write_error", "cover_read_error", "cover_axi", "cover_stream",
    "cover_kernel", "cover_gather", "cover_abort", "cover_qchannel", "cover_blend",
    "cover_blend_edge", "cover_blend_jobs", "cover_pool", "cover_pool_state", "cover_quad",
    "cover_quad_sign", "cover_quad_sigma", "cover_odd_byte", "cover_lanes", "cover_thin",
    "cover_thin_result", "cover_thin_removal", "cover_thin_stall", "cover_thin_error",
    "cover_thin_qchannel",
)

# Points that no legal run reaches, with the reason the test plan gives
WAIVED = {
    "cover_kernel.cp_transform.transform[4]":
        "the bin table of the specification uses transforms 0 to 3 only",
    "cover_kernel.cp_transform.transform[5]":
        "the bin table of the specification uses transforms 0 to 3 only",
    "cover_kernel.cp_transform.transform[6]":
        "the bin table of the specification uses transforms 0 to 3 only",
    "cover_kernel.cp_transform.transform[7]":
        "the bin table of the specification uses transforms 0 to 3 only",
    "cover_abort.cp_phase.check":
        "the check phase lasts one cycle and the next APB access phase is two cycles after START",
    "cover_blend_edge.cp_before_background.kernels_4":
        "the horizontal and diagonal terms of the step before a background block name that "
        "block's column, and a background block takes the own kernel, so at most 3 remain",
    "cover_blend_edge.cp_load_waits.seen":
        "the planner's lead counts foreground half blocks only, and no frame is known on which "
        "a blend job still waits for a coefficient load",
}
for transform in range(4, 8):
    for action in ("skipped", "loaded"):
        WAIVED["cover_kernel.x_transform_action.transform[%d]_x_%s" % (transform, action)] = \
            "the bin table of the specification uses transforms 0 to 3 only"

HEADER = "# SystemC::Coverage-3"


class ParseError(Exception):
    pass


def parse_line(line):
    """Return the fields and count of one coverage line."""
    if not line.startswith("C '"):
        raise ParseError("not a coverage line")
    end = line.rfind("'")
    if end <= 2:
        raise ParseError("no closing quote")
    count_text = line[end + 1:].strip()
    if not count_text.isdigit():
        raise ParseError("count %r is not a number" % count_text)
    fields = {}
    for item in line[3:end].split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise ParseError("field %r has no value" % item)
        key, value = item.split("\x02", 1)
        fields[key] = value
    return fields, int(count_text)


def read_file(path, counts, runs, problems):
    """Add the covergroup bins of one file to counts."""
    try:
        handle = open(path, "r", encoding="utf-8", errors="strict")
    except OSError as error:
        problems.append("%s: cannot open: %s" % (path, error.strerror))
        return 0
    run = os.path.basename(os.path.dirname(os.path.abspath(path)))
    found = 0
    with handle:
        try:
            lines = handle.read().split("\n")
        except UnicodeDecodeError as error:
            problems.append("%s: not text: %s" % (path, error))
            return 0
    if not lines or lines[0] != HEADER:
        problems.append("%s:1: expected the header %r" % (path, HEADER))
        return 0
    for number, line in enumerate(lines[1:], start=2):
        if line == "" or line.startswith("#"):
            continue
        try:
            fields, count = parse_line(line)
        except ParseError as error:
            problems.append("%s:%d: cannot parse: %s" % (path, number, error))
            continue
        if fields.get("t") != "covergroup":
            continue
        name = fields.get("h")
        if not name or name.count(".") < 2:
            problems.append("%s:%d: covergroup line without a point name" % (path, number))
            continue
        found += 1
        counts[name] = counts.get(name, 0) + count
        if count > 0:
            runs.setdefault(name, set()).add(run)
    return found


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check the test plan's cover points.")
    parser.add_argument("--runs", action="store_true", help="name the runs that hit each point")
    parser.add_argument("files", nargs="+", help="coverage.dat files")
    args = parser.parse_args(argv)

    counts = {}
    runs = {}
    problems = []
    found = 0
    for path in args.files:
        print("cover: reading %s" % path, flush=True)
        found += read_file(path, counts, runs, problems)
    if found == 0:
        problems.append("no covergroup data in %d file(s)" % len(args.files))

    present = {name.split(".", 1)[0] for name in counts}
    for group in GROUPS:
        if found and group not in present:
            problems.append("covergroup %s has no data" % group)

    covered = 0
    uncovered = []
    waived_hit = []
    for name in sorted(counts):
        count = counts[name]
        where = ""
        if args.runs and name in runs:
            where = "  (%s)" % ", ".join(sorted(runs[name]))
        if name in WAIVED:
            if count > 0:
                waived_hit.append(name)
                print("HIT WAIVED %s %d: waived because %s%s" % (name, count, WAIVED[name], where))
            else:
                print("waived     %s: %s" % (name, WAIVED[name]))
        elif count > 0:
            covered += 1
            print("covered    %s %d%s" % (name, count, where))
        else:
            uncovered.append(name)
            print("UNCOVERED  %s" % name)
    for name in sorted(WAIVED):
        if found and name not in counts:
            problems.append("waived point %s is not in the data" % name)

    for problem in problems:
        print("cover: FAIL, %s" % problem)
    waived = sum(1 for name in counts if name in WAIVED and counts[name] == 0)
    print("cover: %d covered, %d uncovered, %d waived, %d waived but hit" %
          (covered, len(uncovered), waived, len(waived_hit)))
    if uncovered:
        print("cover: uncovered: %s" % " ".join(uncovered))
    failed = len(uncovered) + len(waived_hit) + len(problems)
    print("%d passed, %d failed" % (covered, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
