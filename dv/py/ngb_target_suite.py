#!/usr/bin/env python3
"""Accuracy targets over every synthetic print that the top-level suite ran, the odd image of
quad mode included."""

import argparse
import glob
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ngb_prints  # noqa: E402
import ngb_reference  # noqa: E402
import ngb_targets  # noqa: E402

# The data job of the top-level testbench
TESTBENCH_JOB = ngb_reference.Job(100, 40, 40, 3, 13, 128, 255)

# Prints whose blend-mode twin runs as the top-level test blend_print_NAME
BLEND_TWINS = ("whorl_256x400", "loop_256x400", "delta_256x400", "split_256x400")

# Dump folders of print runs: print_NAME, blend_print_NAME and their quad-mode twins
# quad_print_NAME and quad_blend_print_NAME, whose odd image is odd.hex
PRINT_PREFIXES = ("print_", "blend_print_", "quad_print_", "quad_blend_print_")


class Tally(ngb_targets.Report):
    """Keep the counts behind each figure of one case."""

    def __init__(self):
        super().__init__(allow_empty=True)
        self.counts = {}

    def percentage(self, label, hits, total, target):
        self.counts[label[:3]] = (hits, total)
        super().percentage(label, hits, total, target)


def read_dump(cases, dump, name):
    """Return the frame, the RTL's block maps and the RTL's image of one print test."""
    pixels, meta = ngb_prints.load_case(cases, name)
    h, w = pixels.shape
    rtl = ngb_reference.unpack_records(
        ngb_reference.read_map_hex(os.path.join(dump, "map.hex"), h // 16, w // 16))
    image = ngb_prints.read_frame(os.path.join(dump, "image.hex"), w, h)
    return pixels, meta, rtl, image


def measure_blend(cases, dumps):
    """Return the blend-mode filter errors of every twin and the count of wrong fill bytes,
    or None when a dump cannot be read."""
    errors = []
    wrong_fill = 0
    for name in BLEND_TWINS:
        dump = os.path.join(dumps, "blend_print_" + name)
        try:
            pixels, _, rtl, image = read_dump(cases, dump, name)
        except (OSError, ValueError, KeyError) as error:
            print(f"targets: FAIL, blend_print_{name}: unreadable dump ({error}); "
                  f"run make targets first")
            return None, 0
        print(f"targets: measuring {name} in blend mode", flush=True)
        report = ngb_targets.Report(allow_empty=False)
        errors.append(ngb_targets.check_blend_accuracy(pixels, rtl, image, TESTBENCH_JOB, report))
        fg_pixels = np.kron(rtl["foreground"], np.ones((16, 16))).astype(bool)
        wrong_fill += int((image[~fg_pixels] != TESTBENCH_JOB.fill_value).sum())
    return errors, wrong_fill


def print_dumps(cases, dumps):
    """Return (folder, case, blend) of every print dump whose case is a synthetic print."""
    found = []
    for path in sorted(glob.glob(os.path.join(dumps, "*print_*"))):
        folder = os.path.basename(path)
        prefix = next((p for p in PRINT_PREFIXES if folder.startswith(p)), None)
        if prefix is None or not os.path.isdir(path):
            continue
        name = folder[len(prefix):]
        if os.path.exists(os.path.join(cases, name + ".json")):
            found.append((folder, name, "blend_" in prefix))
    return found


def measure_odd(cases, dumps, job):
    """Measure the odd image of every print dump that has one, plain and blend apart.

    A quad_ dump without odd.hex fails, and so does a mode with no odd image at all. The
    image and map of a quad_ dump must equal those of its QUAD-clear twin when that ran.
    Returns the list of (label, value, target, passed) figures."""
    errors = {False: [], True: []}
    wrong_zero = 0
    missing = []
    differ = 0
    compared = 0
    for folder, name, blend in print_dumps(cases, dumps):
        dump = os.path.join(dumps, folder)
        odd_path = os.path.join(dump, "odd.hex")
        if not os.path.exists(odd_path):
            if folder.startswith("quad_"):
                missing.append(folder)
            continue
        try:
            pixels, _, rtl, image = read_dump(cases, dump, name)
            odd = ngb_targets.read_odd_image(odd_path, pixels.shape[1], pixels.shape[0])
        except (OSError, ValueError, KeyError) as error:
            print(f"targets: FAIL, {folder}: unreadable odd dump ({error})")
            missing.append(folder)
            continue
        print(f"targets: measuring the odd image of {folder}", flush=True)
        report = ngb_targets.Report(allow_empty=True)
        error, wrong = ngb_targets.check_odd_accuracy(pixels, rtl, odd, job, report, blend)
        errors[blend].append(error)
        wrong_zero += wrong

        # Compare with the QUAD-clear twin
        twin = os.path.join(dumps, folder[len("quad_"):]) if folder.startswith("quad_") else None
        if twin and os.path.isdir(twin):
            try:
                _, _, twin_rtl, twin_image = read_dump(cases, twin, name)
            except (OSError, ValueError, KeyError) as error:
                print(f"targets: FAIL, {os.path.basename(twin)}: unreadable dump ({error})")
                missing.append(os.path.basename(twin))
                continue
            compared += 1
            differ += int((twin_image != image).sum())
            differ += int(sum((twin_rtl[key] != rtl[key]).sum() for key in rtl))
    figures = []
    for blend in (False, True):
        mode = "blend odd" if blend else "odd"
        measured = [e for e in errors[blend] if e.size]
        if not measured:
            figures.append((f"{mode} filter, error over fg pixels", "no run", "<= 4, 0.5", False))
            continue
        error = np.concatenate(measured)
        print(f"targets: {mode} image over {len(errors[blend])} print runs, {error.size} "
              f"foreground pixels, ODD_SHIFT {job.odd_shift}")
        figures.append((f"{mode} filter, max abs error over fg pixels", f"{error.max():.0f} LSB",
                        "<= 4", error.max() <= ngb_targets.FILTER_MAX_TARGET))
        figures.append((f"{mode} filter, mean abs error over fg pixels",
                        f"{error.mean():.3f} LSB", "<= 0.5",
                        error.mean() <= ngb_targets.FILTER_MEAN_TARGET))
    figures.append(("odd background bytes other than 0", f"{wrong_zero}", "0", wrong_zero == 0))
    figures.append(("quad print runs without odd.hex", f"{len(missing)}", "0", not missing))
    figures.append((f"quad image and map bytes off their twin ({compared} runs)", f"{differ}",
                    "0", differ == 0))
    if missing:
        print(f"targets: quad print runs without a readable odd image: {' '.join(missing)}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--dumps", default="build/top_mem")
    parser.add_argument("--odd-shift", type=int, default=TESTBENCH_JOB.odd_shift,
                        help="ODD_SHIFT of the quad print runs")
    args = parser.parse_args()
    TESTBENCH_JOB.odd_shift = args.odd_shift

    hits = {"(1)": 0, "(2)": 0}
    totals = {"(1)": 0, "(2)": 0}
    errors = []
    misses = []
    cases = 0
    for meta_path in sorted(glob.glob(os.path.join(args.cases, "*.json"))):
        with open(meta_path) as handle:
            meta = json.load(handle)
        if meta.get("generator") != "dv/py/ngb_prints.py":
            continue
        name = os.path.basename(meta_path)[:-len(".json")]
        dump = os.path.join(args.dumps, "print_" + name)
        try:
            pixels, meta, rtl, image = read_dump(args.cases, dump, name)
        except (OSError, ValueError, KeyError) as error:
            print(f"targets: FAIL, {name}: unreadable dump ({error}); run make test first")
            return 2
        print(f"targets: measuring {name}", flush=True)
        tally = Tally()
        ngb_targets.measure(pixels, meta, rtl, image, TESTBENCH_JOB, tally)
        cases += 1
        for key in hits:
            if key in tally.counts:
                hits[key] += tally.counts[key][0]
                totals[key] += tally.counts[key][1]
        if tally.failures:
            misses.append(name)

        # Keep the filter error of every foreground pixel
        fg_pixels = np.kron(rtl["foreground"], np.ones((16, 16))).astype(bool)
        if fg_pixels.any():
            expected = ngb_targets.float_filter(pixels, rtl, TESTBENCH_JOB)
            errors.append(np.abs(image.astype(float) - expected)[fg_pixels])

    if not cases:
        print("targets: FAIL, no synthetic print was measured")
        return 2
    blend_errors, blend_wrong_fill = measure_blend(args.cases, args.dumps)
    if blend_errors is None:
        return 2
    blend_error = np.concatenate(blend_errors)
    error = np.concatenate(errors)
    reference = 100.0 * hits["(1)"] / totals["(1)"]
    analytic = 100.0 * hits["(2)"] / totals["(2)"]
    figures = [
        ("orientation, same or adjacent bin as NumPy", f"{reference:.2f}%", ">= 98%",
         reference >= ngb_targets.ORIENT_REFERENCE_TARGET),
        ("orientation, within one bin of analytic", f"{analytic:.2f}%", ">= 95%",
         analytic >= ngb_targets.ORIENT_ANALYTIC_TARGET),
        ("filter, max abs error over fg pixels", f"{error.max():.0f} LSB", "<= 4",
         error.max() <= ngb_targets.FILTER_MAX_TARGET),
        ("filter, mean abs error over fg pixels", f"{error.mean():.3f} LSB", "<= 0.5",
         error.mean() <= ngb_targets.FILTER_MEAN_TARGET),
        ("blend filter, max abs error over fg pixels", f"{blend_error.max():.0f} LSB", "<= 4",
         blend_error.max() <= ngb_targets.FILTER_MAX_TARGET),
        ("blend filter, mean abs error over fg pixels", f"{blend_error.mean():.3f} LSB",
         "<= 0.5", blend_error.mean() <= ngb_targets.FILTER_MEAN_TARGET),
        ("blend background bytes other than FILL_VALUE", f"{blend_wrong_fill}", "0",
         blend_wrong_fill == 0),
    ]
    figures += measure_odd(args.cases, args.dumps, TESTBENCH_JOB)
    print(f"targets: over {cases} synthetic prints, {totals['(1)']} coherent foreground "
          f"blocks, {totals['(2)']} contact blocks, {error.size} foreground pixels")
    print(f"targets: blend mode over {len(BLEND_TWINS)} prints ({' '.join(BLEND_TWINS)}), "
          f"{blend_error.size} foreground pixels")
    for label, value, target, passed in figures:
        print(f"targets: {label:44s} {value:>10s}  target {target:7s} "
              f"{'PASS' if passed else 'FAIL'}")
    if misses:
        print(f"targets: cases missing a figure on their own: {' '.join(misses)}")
    failed = sum(1 for figure in figures if not figure[3])
    print(f"targets: {len(figures) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
