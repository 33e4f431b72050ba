#!/usr/bin/env python3
"""Line and branch coverage of the RTL from Verilator coverage data."""

import argparse
import fnmatch
import math
import os
import re
import sys

ARM_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
KNOWN_COMMENTS = ARM_COMMENTS | {"block"}
KINDS = {"unreachable", "checker", "uncounted"}
REGIONS = [("`if", "`endif"), ("function", "endfunction")]


def fail(message):
    print(f"coverage: FAIL, {message}")
    sys.exit(1)


def rtl_files(file_lists):
    """Return the rtl/*.sv files named in the file lists."""
    files = set()
    for file_list in file_lists:
        if not os.path.exists(file_list):
            fail(f"missing {file_list}")
        with open(file_list) as handle:
            for line in handle:
                line = line.strip()
                if line.startswith("rtl/") and line.endswith(".sv"):
                    files.add(line)
    return sorted(files)


def read_points(path, files):
    """Sum the line and branch points of the files over instances."""
    points = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                fail(f"{path}:{number} is not a coverage point: {line.strip()[:80]}")
            fields = dict(field.split("\x02", 1) for field in match[1].split("\x01")[1:])
            if fields.get("f") not in files or fields.get("t") not in ("line", "branch"):
                continue
            comment = fields.get("o", "")
            if comment not in KNOWN_COMMENTS:
                fail(f"{path}:{number} has an unknown point kind '{comment}'")
            key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], comment)
            count, lines = points.get(key, (0, set()))
            points[key] = (count + int(match[2]), lines | span_lines(fields.get("S", "")))
    return points


def span_lines(span):
    """Expand Verilator's line list, for example 26,28-30."""
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, files):
    """Return the excluded points' selectors, one per matched source line."""
    selectors = []
    if not os.path.exists(path):
        fail(f"missing {path}")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 5 or parts[2] not in KINDS or not parts[4]:
                fail(f"{path}:{number} is not FILE | TEXT | KIND | POINTS | REASON")
            pattern, text, kind, comments, _ = parts
            comments = set(comments.split(","))
            if not comments <= KNOWN_COMMENTS | ARM_COMMENTS | {"all"}:
                fail(f"{path}:{number} names an unknown point kind in {parts[3]}")
            matched = [name for name in files if fnmatch.fnmatch(name, pattern)]
            ranges = [(name, first, last) for name in matched
                      for first, last in find_text(name, text)]
            if not ranges:
                fail(f"{path}:{number} matches no line of the RTL: {text}")
            if not text.startswith("`") and len(ranges) > 1:
                fail(f"{path}:{number} matches {len(ranges)} lines, it must match one: {text}")
            for name, first, last in ranges:
                selectors.append((name, first, last, kind, comments, number))
    return selectors


def find_text(name, text):
    """Find a line by its text, with the region that it opens."""
    with open(name) as handle:
        lines = [line.strip() for line in handle]
    # Take the first match after an anchor line, written ANCHOR >> TEXT
    anchor, _, text = text.rpartition(" >> ")
    anchors = [index for index, line in enumerate(lines) if line == anchor]
    if anchor:
        if len(anchors) != 1:
            return []
        matches = [index for index in range(anchors[0] + 1, len(lines)) if lines[index] == text]
        lines_to_take = matches[:1]
    else:
        lines_to_take = [index for index, line in enumerate(lines) if line == text]
    found = []
    for index in lines_to_take:
        last = index
        for opening, closing in REGIONS:
            if text.startswith(opening):
                depth = 0
                for last in range(index, len(lines)):
                    depth += lines[last].startswith(opening) - lines[last].startswith(closing)
                    # Stop an `ifdef region at its `else, whose code is the other case
                    if depth == 0 or (depth == 1 and opening == "`if" and last > index and
                                      lines[last].startswith(("`else", "`elsif"))):
                        break
        found.append((index + 1, last + 1))
    return found


def excluded_by(key, selectors):
    name, line, _, _, comment = key
    for selector in selectors:
        if (selector[0] == name and selector[1] <= line <= selector[2] and
                ("all" in selector[4] or comment in selector[4])):
            return selector
    return None


def percent(hit, total):
    """Return the share in percent, rounded down so that 100.0 means all."""
    return math.floor(1000.0 * hit / total) / 10.0 if total else 100.0


def figure(hit, total):
    if not total:
        return f"{'-':>18}"
    return f"{hit:5}/{total:5} {percent(hit, total):5.1f}%"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="merged coverage data")
    parser.add_argument("--file-list", action="append", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--apart", action="append", default=[],
                        help="files, or patterns, reported in a group of their own")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--holes", help="write each uncovered line and branch here")
    arguments = parser.parse_args()

    files = rtl_files(arguments.file_list)
    if not os.path.exists(arguments.merged):
        fail(f"missing {arguments.merged}")
    points = read_points(arguments.merged, files)
    selectors = read_exclusions(arguments.exclusions, files)

    # Drop excluded points, failing on an unreachable point that was hit
    kept = {}
    excluded = {name: 0 for name in files}
    for key, (count, lines) in points.items():
        selector = excluded_by(key, selectors)
        if selector is None:
            kept[key] = (count, lines)
            continue
        excluded[key[0]] += 1
        if selector[3] in ("unreachable", "uncounted") and count:
            fail(f"{key[0]}:{key[1]} {key[4]} was hit {count} times, but exclusion "
                 f"line {selector[5]} calls it {selector[3]}")

    # Count lines and branches per file
    figures = {}
    holes = []
    for name in files:
        line_hits = {}
        branches = [0, 0]
        for (file, line, column, kind, comment), (count, lines) in sorted(kept.items()):
            if file != name:
                continue
            for covered in lines:
                line_hits[covered] = line_hits.get(covered, True) and count > 0
            if kind == "branch" or comment in ARM_COMMENTS:
                branches[0] += count > 0
                branches[1] += 1
                if not count:
                    holes.append(f"{name}:{line}:{column} branch {comment}")
        for line, hit in sorted(line_hits.items()):
            if not hit:
                holes.append(f"{name}:{line} line")
        figures[name] = (sum(line_hits.values()), len(line_hits), branches[0], branches[1])
    # Fail on a file with procedural code that left no data at all
    for name in files:
        with open(name) as handle:
            procedural = re.search(r"^\s*(always|initial)", handle.read(), re.MULTILINE)
        if procedural and not any(key[0] == name for key in points):
            fail(f"{arguments.merged} holds no point of {name}, so no test ran it")

    # Print the table, the files set apart last
    apart = [name for name in files
             if any(fnmatch.fnmatch(name, pattern) for pattern in arguments.apart)]
    groups = [("other", [name for name in files if name not in apart])]
    if apart:
        groups.append(("apart", apart))
    groups.append(("all", files))
    print(f"coverage: {'file':32} {'lines':>18} {'branches':>18} {'excluded':>8}")
    totals = {}
    for group, names in groups:
        total = [sum(figures[name][i] for name in names) for i in range(4)]
        totals[group] = total
        if group != "all":
            for name in names:
                hit, count, branch_hit, branch_count = figures[name]
                print(f"coverage: {name:32} {figure(hit, count)} "
                      f"{figure(branch_hit, branch_count)} {excluded[name]:8}")
        print(f"coverage: {'total, ' + group + ' files':32} {figure(total[0], total[1])} "
              f"{figure(total[2], total[3])} {sum(excluded[n] for n in names):8}")

    if arguments.holes:
        with open(arguments.holes, "w") as handle:
            handle.write("".join(hole + "\n" for hole in holes))
        print(f"coverage: {len(holes)} uncovered lines and branches listed in {arguments.holes}")

    # Judge the total of every RTL file against the minimum
    line_figure = percent(totals["all"][0], totals["all"][1])
    branch_figure = percent(totals["all"][2], totals["all"][3])
    if line_figure < arguments.minimum or branch_figure < arguments.minimum:
        print(f"coverage: FAIL, lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
              f"minimum {arguments.minimum:.0f}% for each")
        return 1
    print(f"coverage: PASS, lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
          f"minimum {arguments.minimum:.0f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
