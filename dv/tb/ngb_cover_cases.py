#!/usr/bin/env python3
"""Frames for the coverage tests."""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from ngb_directed_cases import finish, grid, stripes  # noqa: E402

GENERATOR = "dv/tb/ngb_cover_cases.py"
BIN_SPAN = 4096
ANGLE_OFFSET = 34816
FIRST_EDGE_SEED = 300
LAST_EDGE_SEED = 1300

# Job registers of the tests, as env.default_job sets them
REGISTERS = dict(variance_threshold=100, coherence_threshold=40, target_deviation=40,
                 default_frequency=3, output_shift=13, output_offset=128, fill_value=255)


def fill_in(width, height, seed):
    """Long-period stripes that fail the search, with a measurable 2 x 2 block corner."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    values = 128.0 + stripes(rows, cols, 30.0, 22.0, 100.0)
    corner = (slice(0, 32), slice(0, 32))
    values[corner] = 128.0 + stripes(rows[corner], cols[corner], 30.0, 8.0, 100.0)
    return finish(values, rng, 2.0)


def kernels_o4(width, height, seed):
    """Orientation bins 4 and 12 with short and long periods, for kernels 32 to 39."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    values = np.zeros((height, width))
    left = (slice(0, height), slice(0, width // 2))
    right = (slice(0, height), slice(width // 2, width))
    values[left] = 128.0 + stripes(rows[left], cols[left], 45.0, 5.6, 100.0)
    values[right] = 128.0 + stripes(rows[right], cols[right], 135.0, 13.1, 100.0)
    return finish(values, rng, 2.0)


def edge_candidate(width, height, seed):
    """Noisy stripes near a bin edge."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    theta = 5.625 + 11.25 * rng.integers(0, 16) + rng.normal(0.0, 0.3)
    values = 128.0 + stripes(rows, cols, theta, 9.0, 90.0)
    return finish(values, rng, 6.0)


def edge_positions(frame, kernel_bytes):
    """Return the set of 'below' and 'above' edge positions among the blocks."""
    import ngb_model
    _, _, trace = ngb_model.run_job(frame, kernel_bytes, trace=True, **REGISTERS)
    found = set()
    for sx, sy in zip(trace["sx"].flatten(), trace["sy"].flatten()):
        if sx == 0 and sy == 0:
            continue
        _, angle = ngb_model.cordic(int(sx), int(sy))
        offset = (angle + ANGLE_OFFSET) % 65536 % BIN_SPAN
        if offset == BIN_SPAN - 1:
            found.add("below")
        if offset == 1:
            found.add("above")
    return found


def edges(width, height, seed):
    """The first candidate from seed on with blocks one unit either side of a bin edge."""
    import ngb_model
    kernel_bytes = ngb_model.read_kernels(os.path.join(HERE, "..", "tests", "cases",
                                                       "kernels.hex"))
    for candidate in range(seed, LAST_EDGE_SEED):
        frame = edge_candidate(width, height, candidate)
        if edge_positions(frame, kernel_bytes) == {"below", "above"}:
            print("edge frame found at seed %d" % candidate, flush=True)
            return frame
    raise RuntimeError("no edge frame between seeds %d and %d" % (seed, LAST_EDGE_SEED))


CASES = {
    "cover_fill_in_128x128": (fill_in, 128, 128, 201,
                              "frequency found in one corner only, filled over 4 iterations"),
    "cover_kernels_128x64": (kernels_o4, 128, 64, 202,
                             "canonical orientation 4 at the shortest and a long period"),
    "cover_edges_64x64": (edges, 64, 64, FIRST_EDGE_SEED,
                          "blocks one CORDIC unit either side of an orientation bin edge"),
}


def case_files(name):
    """Return the text of the frame file and of the metadata file."""
    function, width, height, seed, notes = CASES[name]
    pixels = function(width, height, seed)
    words = pixels.reshape(-1).view("<u8")
    frame_text = "".join("%016x\n" % int(w) for w in words)
    metadata = {"name": name, "width": width, "height": height, "kind": "directed",
                "seed": seed, "generator": GENERATOR, "notes": notes}
    return frame_text, json.dumps(metadata, separators=(",", ":")) + "\n"


def write_case(name, out_dir):
    frame_text, metadata_text = case_files(name)
    with open(os.path.join(out_dir, name + ".frame.hex"), "w") as handle:
        handle.write(frame_text)
    with open(os.path.join(out_dir, name + ".json"), "w") as handle:
        handle.write(metadata_text)
    print("wrote %s" % name, flush=True)


def check_case(name, out_dir):
    """Compare the committed files with a fresh run of the generator."""
    frame_text, metadata_text = case_files(name)
    same = True
    for suffix, text in ((".frame.hex", frame_text), (".json", metadata_text)):
        path = os.path.join(out_dir, name + suffix)
        try:
            with open(path) as handle:
                same = same and handle.read() == text
        except OSError:
            same = False
    print("%s %s" % ("PASS" if same else "FAIL", name), flush=True)
    return same


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the coverage test frames.")
    parser.add_argument("--out", default="dv/tests/cases", help="case folder")
    parser.add_argument("--check", action="store_true",
                        help="compare the committed files with the generator instead of writing")
    parser.add_argument("names", nargs="*", help="cases to write, all when empty")
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    passed = failed = 0
    for name in args.names or sorted(CASES):
        if name not in CASES:
            print("unknown case %s" % name)
            return 1
        if not args.check:
            write_case(name, args.out)
        elif check_case(name, args.out):
            passed += 1
        else:
            failed += 1
    if args.check:
        print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
