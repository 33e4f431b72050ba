#!/usr/bin/env python3
"""Directed frames for the top-level tests."""

import argparse
import json
import os
import sys

import numpy as np

BLOCK = 16
BACKGROUND_LEVEL = 190
GENERATOR = "dv/tb/ngb_directed_cases.py"
MAX_HEIGHT = 400


def stripes(rows, cols, theta_deg, period, amplitude, phase=0.0):
    """Return stripes whose ridges run at theta degrees from +x toward +y."""
    theta = np.radians(theta_deg)
    across = -cols * np.sin(theta) + rows * np.cos(theta)
    return amplitude * np.cos(2.0 * np.pi * across / period + phase)


def finish(values, rng, noise):
    """Add noise, round and clip to 8 bits."""
    if noise > 0:
        values = values + rng.normal(0.0, noise, values.shape)
    return np.clip(np.rint(values), 0, 255).astype(np.uint8)


def grid(width, height):
    return np.mgrid[0:height, 0:width].astype(float)


def mixed(width, height, seed):
    """Patches of 3 x 3 blocks with random stripes, some of them flat background."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    values = np.full((height, width), float(BACKGROUND_LEVEL))
    patch = 3 * BLOCK
    for top in range(0, height, patch):
        for left in range(0, width, patch):
            area = (slice(top, min(top + patch, height)), slice(left, min(left + patch, width)))
            if rng.random() < 0.25:
                continue
            theta = rng.uniform(0.0, 180.0)
            period = rng.uniform(5.5, 14.5)
            amplitude = rng.uniform(45.0, 90.0)
            values[area] = 128.0 + stripes(rows[area], cols[area], theta, period, amplitude,
                                           rng.uniform(0.0, 2.0 * np.pi))
    return finish(values, rng, 4.0)


def corners_quadrants(width, height, seed):
    """Strong stripes of a different orientation in each quadrant."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    values = np.zeros((height, width))
    angles = [[0.0, 45.0], [135.0, 90.0]]
    for qr in range(2):
        for qc in range(2):
            area = (slice(qr * height // 2, (qr + 1) * height // 2),
                    slice(qc * width // 2, (qc + 1) * width // 2))
            values[area] = 128.0 + stripes(rows[area], cols[area], angles[qr][qc], 8.0, 110.0)
    return finish(values, rng, 2.0)


def corners_clusters(width, height, seed):
    """Flat background with a textured 2 x 2 block cluster in each corner."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    values = np.full((height, width), float(BACKGROUND_LEVEL))
    size = 2 * BLOCK
    corners = [(0, 0, 22.5), (0, width - size, 67.5), (height - size, 0, 112.5),
               (height - size, width - size, 157.5)]
    for top, left, theta in corners:
        area = (slice(top, top + size), slice(left, left + size))
        values[area] = 128.0 + stripes(rows[area], cols[area], theta, 7.0, 115.0)
    return finish(values, rng, 2.0)


def staircase(width, height, seed):
    """Diagonal bands of foreground blocks, so every block row has staircase edges."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    values = np.full((height, width), float(BACKGROUND_LEVEL))
    texture = 128.0 + stripes(rows, cols, 60.0, 9.0, 100.0)
    block_rows = rows.astype(int) // BLOCK
    block_cols = cols.astype(int) // BLOCK
    band = np.mod(block_cols - block_rows, 11) < 6
    values[band] = texture[band]
    return finish(values, rng, 2.0)


def all_foreground(width, height, seed):
    """High-contrast stripes over the whole frame."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    values = 128.0 + stripes(rows, cols, 30.0, 9.0, 100.0)
    return finish(values, rng, 3.0)


def bands(width, height, seed, pattern):
    """Block rows of stripes (F) or flat background (B), one letter per block row."""
    rng = np.random.default_rng(seed)
    rows, cols = grid(width, height)
    values = np.full((height, width), float(BACKGROUND_LEVEL))
    for block_row, kind in enumerate(pattern):
        if kind != "F":
            continue
        area = (slice(BLOCK * block_row, BLOCK * (block_row + 1)), slice(0, width))
        theta = 15.0 * block_row % 180.0
        period = 6.0 + (block_row % 5) * 1.5
        values[area] = 128.0 + stripes(rows[area], cols[area], theta, period, 95.0)
    return finish(values, rng, 2.0)


def banded(pattern):
    """Bind a block-row pattern to the band generator."""
    return lambda width, height, seed: bands(width, height, seed, pattern)


def period_of_bin(frequency):
    """Return the ridge period at the centre of a frequency bin."""
    return 5.625 + 1.25 * frequency


def block_stripes(spec, seed, noise=2.0):
    """Fill each block with its own stripes, spec[row][col] = (theta, period, amplitude) or None."""
    rng = np.random.default_rng(seed)
    block_rows, block_cols = len(spec), len(spec[0])
    rows, cols = grid(BLOCK * block_cols, BLOCK * block_rows)
    values = np.full(rows.shape, float(BACKGROUND_LEVEL))
    for row in range(block_rows):
        for col in range(block_cols):
            if spec[row][col] is None:
                continue
            theta, period, amplitude = spec[row][col]
            area = (slice(BLOCK * row, BLOCK * (row + 1)), slice(BLOCK * col, BLOCK * (col + 1)))
            values[area] = 128.0 + stripes(rows[area], cols[area], theta, period, amplitude)
    return finish(values, rng, noise)


def kernel_edges_spec(width, height, seed):
    """Random frequency bin per block, horizontal ridges on the left and vertical on the right,
    and a background region on the right whose edge steps between block rows."""
    rng = np.random.default_rng(seed)
    block_rows, block_cols = height // BLOCK, width // BLOCK
    spec = [[None] * block_cols for _ in range(block_rows)]
    intended = [[None] * block_cols for _ in range(block_rows)]
    edge = int(rng.integers(8, 13))
    for row in range(block_rows):
        edge = int(np.clip(edge + rng.integers(-2, 3), 6, 14))
        for col in range(edge):
            frequency = int(rng.integers(0, 8))
            theta = 0.0 if col < block_cols // 2 else 90.0
            spec[row][col] = (theta, period_of_bin(frequency), 90.0)
            intended[row][col] = frequency
    return spec, intended


def kernel_edges(width, height, seed):
    """Blocks of random frequency bins ending in a stepped background edge."""
    return block_stripes(kernel_edges_spec(width, height, seed)[0], seed)


# Frequency bins along each block row of the A, B, A case
ALTERNATING_BINS = (0, 3, 0, 6, 0, 3, 1, 5, 1, 2, 7, 2, 4, 0, 4, 6)


def alternating_spec(width, height, seed):
    """Horizontal ridges whose frequency bin runs A, B, A along every block row."""
    block_rows, block_cols = height // BLOCK, width // BLOCK
    spec = [[(0.0, period_of_bin(ALTERNATING_BINS[col % len(ALTERNATING_BINS)]), 90.0)
             for col in range(block_cols)] for _ in range(block_rows)]
    intended = [[ALTERNATING_BINS[col % len(ALTERNATING_BINS)] for col in range(block_cols)]
                for _ in range(block_rows)]
    return spec, intended


def alternating(width, height, seed):
    """Block rows whose bins run A, B, A."""
    return block_stripes(alternating_spec(width, height, seed)[0], seed)


# Ridge angle, amplitude and period of each group of four block columns. A weak group next to a
# strong one takes the strong group's orientation bin in its edge blocks, so blocks of bins 1 and
# 15 (and 3 and 5) meet. The weak period is shorter because the weak edge blocks measure it along
# a normal 22.5 degrees off.
TRANSFORM_GROUPS = ((11.25, 20.0, 9.0), (168.75, 120.0, 9.4), (33.75, 20.0, 9.0),
                    (56.25, 120.0, 9.4))


def transform_spec(width, height, seed):
    """Groups of four block columns at bins 1, 15, 3 and 5, one frequency bin."""
    block_rows, block_cols = height // BLOCK, width // BLOCK
    spec = []
    for _ in range(block_rows):
        row = []
        for col in range(block_cols):
            theta, amplitude, period = TRANSFORM_GROUPS[(col // 4) % len(TRANSFORM_GROUPS)]
            row.append((theta, period, amplitude))
        spec.append(row)
    return spec, None


def transform_neighbours(width, height, seed):
    """Neighbouring blocks whose kernels differ only in transform."""
    return block_stripes(transform_spec(width, height, seed)[0], seed)


# Orientation bins of the groups of four block columns in each half of the pairs frame. The
# smoothing gives the edge blocks of two groups one bin each, so the bin pairs 4/5, 8/9, 12/13 and
# 15/0 meet at block edges.
PAIR_GROUPS = ((4, 5, 8, 9), (12, 13, 15, 0))


def pairs_spec(width, height, seed):
    """Groups of four block columns whose bins meet as 4/5, 8/9, 12/13 and 15/0."""
    block_rows, block_cols = height // BLOCK, width // BLOCK
    spec = []
    for row in range(block_rows):
        groups = PAIR_GROUPS[0] if row < block_rows // 2 else PAIR_GROUPS[1]
        spec.append([(11.25 * groups[(col // 4) % 4], period_of_bin(3), 90.0)
                     for col in range(block_cols)])
    return spec, None


def bin_pairs(width, height, seed):
    """Neighbouring blocks on either side of each sign change of the odd kernel."""
    return block_stripes(pairs_spec(width, height, seed)[0], seed)


# Bins of the groups of the sign frame. Bins 0 and 8, and 4 and 12, are exactly 8 apart, so their
# doubled-angle vectors are opposite and the smoothing keeps both. Bins 2 and 14, and 1 and 11,
# are more than 8 apart.
SIGN_GROUPS = ((0, 8, 4, 12), (2, 14, 1, 11))


def sign_spec(width, height, seed):
    """Groups of four block columns whose bins differ by exactly 8 or by more."""
    block_rows, block_cols = height // BLOCK, width // BLOCK
    spec = []
    for row in range(block_rows):
        groups = SIGN_GROUPS[0] if row < block_rows // 2 else SIGN_GROUPS[1]
        spec.append([(11.25 * groups[(col // 4) % 4], period_of_bin(2 + (col // 4) % 3), 90.0)
                     for col in range(block_cols)])
    return spec, None


def sign_neighbours(width, height, seed):
    """Blend neighbours whose bins are 8 apart or further."""
    return block_stripes(sign_spec(width, height, seed)[0], seed)


def background_bins_spec(width, height, seed):
    """Foreground at bin 1 with 2 x 2 block tabs of strong stripes at bin 14 on its right and
    lower edges."""
    block_rows, block_cols = height // BLOCK, width // BLOCK
    spec = [[None] * block_cols for _ in range(block_rows)]
    for row in range(1, block_rows - 3):
        for col in range(1, block_cols - 4):
            spec[row][col] = (11.25, period_of_bin(3), 45.0)
    tabs = [(2, block_cols - 4), (5, block_cols - 4), (block_rows - 3, 3), (block_rows - 3, 8)]
    for top, left in tabs:
        for row in range(top, top + 2):
            for col in range(left, left + 2):
                spec[row][col] = (157.5, period_of_bin(5), 120.0)
    return spec, None


def background_bins(width, height, seed):
    """Background blocks that take bins 14 and 15 from the smoothed tabs, next to foreground
    blocks of bins 0 and 1."""
    return block_stripes(background_bins_spec(width, height, seed)[0], seed)


# Frequency bins of the lead frame: block rows 0 to 2 in full, then the foreground part of the
# rows below. Block columns 0 to 7 have vertical ridges and columns 8 to 15 horizontal ones, so the
# kernels of columns 5 and 6, which meet the gap, differ from the kernels that end each strip.
LEAD_TOP_BINS = (2, 0, 2, 7, 7, 3, 0, 6, 0, 1, 2, 3, 4, 5, 6, 7)
LEAD_ROW_BINS = (5, 6, 7, 0, 1, 2, 3, 4, 5, 6)
LEAD_GAP_COLUMNS = 6
LEAD_TOP_ROWS = 3
LEAD_TURN_COLUMN = 8


def lead_spec(width, height, seed):
    """Six background blocks at the start of every block row below three foreground rows."""
    block_rows, block_cols = height // BLOCK, width // BLOCK
    spec = [[None] * block_cols for _ in range(block_rows)]
    intended = [[None] * block_cols for _ in range(block_rows)]
    for row in range(block_rows):
        for col in range(block_cols):
            if row < LEAD_TOP_ROWS:
                frequency = LEAD_TOP_BINS[col]
            elif col >= LEAD_GAP_COLUMNS:
                frequency = LEAD_ROW_BINS[col - LEAD_GAP_COLUMNS]
            else:
                continue
            angle = 90.0 if col < LEAD_TURN_COLUMN else 0.0
            spec[row][col] = (angle, period_of_bin(frequency), 90.0)
            intended[row][col] = frequency
    return spec, intended


def lead_gap(width, height, seed):
    """Block rows that start with six background blocks under a foreground row."""
    return block_stripes(lead_spec(width, height, seed)[0], seed)


def block_layout(rows):
    """Bind a block layout, one string per block row with F for stripes and . for background, to
    a frame of stripes at 60 degrees."""
    def frame(width, height, seed):
        spec = [[(60.0, 8.0, 95.0) if kind == "F" else None for kind in row] for row in rows]
        return block_stripes(spec, seed)
    return frame


def mixed_rows(top):
    """Rows of the largest mixed frame from row top on."""
    def frame(width, height, seed):
        return mixed(width, MAX_HEIGHT, seed)[top:top + height]
    return frame


CASES = {
    "mixed_64x64": (mixed, 64, 64, 114, "random stripe patches and flat background"),
    "mixed_80x80": (mixed, 80, 80, 102, "random stripe patches, odd block count"),
    "mixed_256x400": (mixed, 256, 400, 103, "random stripe patches at the largest size"),
    # Keep block rows 16 to 19 with their bins, where a blend job waits for coefficient loads
    "mixed_rows_256x112": (mixed_rows(240), 256, 112, 103,
                           "rows 240 to 351 of mixed_256x400"),
    "corners_64x64": (corners_quadrants, 64, 64, 104,
                      "strong stripes of four orientations, foreground up to every corner"),
    "corners_128x112": (corners_clusters, 128, 112, 105,
                      "textured 2 x 2 block clusters in the four corners"),
    "staircase_128x128": (staircase, 128, 128, 106, "diagonal foreground bands with staircase edges"),
    "allfg_256x400": (all_foreground, 256, 400, 107, "all-foreground stripes for the cycle budget"),
    "bands_64x400": (banded("BBBFFFBBBFFFFBBBFFFBBBFFF"), 64, 400, 108,
                     "bands of background and foreground block rows, both transitions"),
    "rowsfb_256x64": (banded("FFBB"), 256, 64, 109,
                      "two foreground block rows over two background ones"),
    "rowsbf_256x64": (banded("BBFF"), 256, 64, 110,
                      "two background block rows over two foreground ones"),
    "bandsfb_256x128": (banded("FFFBBBFF"), 256, 128, 111,
                        "foreground block rows first, a background band, foreground again"),
    "blend_kedges_256x128": (kernel_edges, 256, 128, 2,
                             "random frequency bins per block ending in a stepped background edge"),
    "blend_aba_256x64": (alternating, 256, 64, 8, "frequency bins A, B, A along every block row"),
    "blend_transform_256x64": (transform_neighbours, 256, 64, 9,
                               "neighbouring blocks whose kernels differ only in transform"),
    "quad_pairs_256x128": (bin_pairs, 256, 128, 12,
                           "bin pairs 4/5, 8/9, 12/13 and 15/0 across block edges"),
    "quad_sign_256x128": (sign_neighbours, 256, 128, 13,
                          "neighbours whose bins are exactly 8 apart or more than 8 apart"),
    "quad_bgbins_256x128": (background_bins, 256, 128, 14,
                            "background tabs whose stored bins are far from their neighbours"),
    "quad_lead_256x128": (lead_gap, 256, 128, 15,
                         "block rows starting with six background blocks under a foreground row"),
    "mixed_144x64": (mixed, 144, 64, 116,
                     "random stripe patches, rows of two full bit-image words and a partial one"),
    "thin_words_144x128": (block_layout(["FFFF....."] * 4 + ["....FFFFF"] * 4), 144, 128, 16,
                          "foreground edges on bits 0 and 63 of bit-image words and on the frame "
                          "edges"),
}

# Block specifications of the blend cases, for the report
BLEND_SPECS = {
    "blend_kedges_256x128": kernel_edges_spec,
    "blend_aba_256x64": alternating_spec,
    "blend_transform_256x64": transform_spec,
}


def write_case(name, out_dir):
    function, width, height, seed, notes = CASES[name]
    pixels = function(width, height, seed)
    words = pixels.reshape(-1).view("<u8")
    with open(os.path.join(out_dir, name + ".frame.hex"), "w") as handle:
        handle.write("".join("%016x\n" % int(w) for w in words))
    metadata = {"name": name, "width": width, "height": height, "kind": "directed",
                "seed": seed, "generator": GENERATOR, "notes": notes}
    with open(os.path.join(out_dir, name + ".json"), "w") as handle:
        json.dump(metadata, handle, separators=(",", ":"))
        handle.write("\n")
    print("wrote %s (%d x %d)" % (name, width, height), flush=True)


# Frames of the blend tests that the report looks at, beside the blend cases
BLEND_REPORT_CASES = ("mixed_64x64", "mixed_80x80", "corners_64x64", "corners_128x112",
                      "edges_checker_64x64", "split_256x400", "mixed_256x400")

# Registers of the testbench's data job
TESTBENCH_JOB = dict(variance_threshold=100, coherence_threshold=40, target_deviation=40,
                     default_frequency=3, output_shift=13, output_offset=128, fill_value=255)


def kernel_of_bins(orientation, frequency):
    """Return the (canonical kernel, transform) pair of a block's bins."""
    if orientation <= 4:
        return 8 * orientation + frequency, 0
    if orientation <= 8:
        return 8 * (8 - orientation) + frequency, 1
    if orientation <= 12:
        return 8 * (orientation - 8) + frequency, 2
    return 8 * (16 - orientation) + frequency, 3


def merge_pattern(kernels):
    """Number the kernels of own, horizontal, vertical and diagonal in order of appearance."""
    labels = {}
    return tuple(labels.setdefault(kernel, len(labels)) for kernel in kernels)


def blend_steps(records):
    """Yield (row, col, side, half, pattern, outside, background) of every foreground
    half-block column step: side 0 is the left half, half 0 the top half."""
    orientation = records & 15
    frequency = (records >> 4) & 7
    foreground = ((records >> 7) & 1).astype(bool)
    block_rows, block_cols = records.shape
    for row in range(block_rows):
        for col in range(block_cols):
            if not foreground[row, col]:
                continue
            own = kernel_of_bins(int(orientation[row, col]), int(frequency[row, col]))
            for half in range(2):
                neighbour_row = row - 1 if half == 0 else row + 1
                for side in range(2):
                    neighbour_col = col - 1 if side == 0 else col + 1
                    kernels = [own]
                    outside = background = 0
                    for block_row, block_col in ((row, neighbour_col), (neighbour_row, col),
                                                 (neighbour_row, neighbour_col)):
                        if not (0 <= block_row < block_rows and 0 <= block_col < block_cols):
                            outside += 1
                            kernels.append(own)
                        elif not foreground[block_row, block_col]:
                            background += 1
                            kernels.append(own)
                        else:
                            kernels.append(kernel_of_bins(int(orientation[block_row, block_col]),
                                                          int(frequency[block_row, block_col])))
                    yield row, col, side, half, merge_pattern(kernels), outside, background


def blend_hits(records):
    """Count what a block map gives blend mode to do."""
    foreground = ((records >> 7) & 1).astype(bool)
    kernels = [[kernel_of_bins(int(r & 15), int((r >> 4) & 7)) for r in line] for line in records]
    block_rows, block_cols = records.shape
    hits = {"K": {}, "patterns": set(), "edge K": {}, "K 4 beside edge": 0, "A B A": 0,
            "transform pairs": 0, "outside": 0, "background": 0}
    for row, col, side, half, pattern, outside, background in blend_steps(records):
        count = max(pattern) + 1
        hits["K"][count] = hits["K"].get(count, 0) + 1
        hits["patterns"].add(pattern)
        hits["outside"] += outside > 0
        hits["background"] += background > 0
        # Last foreground step before a background block, in the order of the strip
        if side == 1 and col + 1 < block_cols and not foreground[row, col + 1]:
            hits["edge K"][count] = hits["edge K"].get(count, 0) + 1
        if side == 0 and count == 4 and col + 1 < block_cols and not foreground[row, col + 1]:
            hits["K 4 beside edge"] += 1
    for row in range(block_rows):
        for col in range(block_cols - 2):
            if foreground[row, col:col + 3].all() and kernels[row][col] == kernels[row][col + 2] \
                    and kernels[row][col] != kernels[row][col + 1]:
                hits["A B A"] += 1
        for col in range(block_cols):
            for other_row, other_col in ((row, col + 1), (row + 1, col)):
                if other_row < block_rows and other_col < block_cols and \
                        foreground[row, col] and foreground[other_row, other_col]:
                    first, second = kernels[row][col], kernels[other_row][other_col]
                    if first[0] == second[0] and first[1] != second[1]:
                        hits["transform pairs"] += 1
    return hits


def report(case_dir, names):
    """Run the C model in blend mode on each case and print what it hits."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
    import ngb_model  # pylint: disable=import-outside-toplevel

    with open(os.path.join(case_dir, "kernels.hex")) as handle:
        kernel_bytes = np.array([int(w, 16) for w in handle.read().split()],
                                dtype="<u8").view(np.uint8)
    union_patterns = set()
    union_edges = set()
    totals = {"A B A": 0, "transform pairs": 0, "K 4 beside edge": 0}
    for name in names:
        with open(os.path.join(case_dir, name + ".json")) as handle:
            meta = json.load(handle)
        with open(os.path.join(case_dir, name + ".frame.hex")) as handle:
            words = np.array([int(w, 16) for w in handle.read().split()], dtype="<u8")
        frame = words.view(np.uint8).reshape(meta["height"], meta["width"])
        records, _, _ = ngb_model.run_job(frame, kernel_bytes, blend=1, **TESTBENCH_JOB)
        hits = blend_hits(records)
        union_patterns |= hits["patterns"]
        union_edges |= set(hits["edge K"])
        for key in totals:
            totals[key] += hits[key]
        line = "report %s: K %s, %d of 15 merge patterns, fg-to-bg edge K %s, K 4 beside an " \
               "edge %d, A B A %d, transform pairs %d, steps with outside neighbours %d, with " \
               "background neighbours %d" % (
                   name, dict(sorted(hits["K"].items())), len(hits["patterns"]),
                   dict(sorted(hits["edge K"].items())), hits["K 4 beside edge"], hits["A B A"],
                   hits["transform pairs"], hits["outside"], hits["background"])
        if name in BLEND_SPECS:
            _, intended = BLEND_SPECS[name](meta["width"], meta["height"], meta["seed"])
            if intended is not None:
                planned = [(r, c) for r, line_bins in enumerate(intended)
                           for c, value in enumerate(line_bins) if value is not None]
                same = sum(1 for r, c in planned if (records[r, c] >> 4) & 7 == intended[r][c])
                line += ", %d of %d blocks in the intended frequency bin" % (same, len(planned))
        print(line, flush=True)
    print("report: over all cases %d of 15 merge patterns, fg-to-bg edge K %s, K 4 beside an "
          "edge %d, A B A %d, transform pairs %d" % (
              len(union_patterns), sorted(union_edges), totals["K 4 beside edge"],
              totals["A B A"], totals["transform pairs"]))
    # A background neighbour takes the own kernel, so the step before a background block has
    # at most 3 distinct kernels and K 4 is judged one half-block earlier
    failed = 0
    for what, met in (("all 15 merge patterns", len(union_patterns) == 15),
                      ("fg-to-bg edges with K 1 to 3", union_edges >= {1, 2, 3}),
                      ("a K 4 step beside a fg-to-bg edge", totals["K 4 beside edge"] > 0),
                      ("bins A, B, A along a block row", totals["A B A"] > 0),
                      ("neighbours that differ only in transform", totals["transform pairs"] > 0)):
        print("report: %s: %s" % (what, "PASS" if met else "FAIL"))
        failed += not met
    return failed


# Frames of the quad tests that the quad report looks at
QUAD_REPORT_CASES = ("quad_pairs_256x128", "quad_sign_256x128", "quad_bgbins_256x128",
                     "quad_lead_256x128", "corners_64x64", "corners_128x112")
# Bin pairs on either side of a sign change of the odd kernel, and across the 0/180 seam
SIGN_PAIRS = ((4, 5), (8, 9), (12, 13), (15, 0))


def quad_hits(records):
    """Count what a block map gives quad mode to do."""
    orientation = (records & 15).astype(int)
    foreground = ((records >> 7) & 1).astype(bool)
    block_rows, block_cols = records.shape
    hits = {"pairs": set(), "apart 8": 0, "apart more": 0, "background far": 0, "lead": 0}
    for row in range(block_rows):
        for col in range(block_cols):
            if not foreground[row, col]:
                continue
            own = orientation[row, col]
            for other_row in (row - 1, row, row + 1):
                for other_col in (col - 1, col, col + 1):
                    if (other_row, other_col) == (row, col) or \
                            not (0 <= other_row < block_rows and 0 <= other_col < block_cols):
                        continue
                    other = orientation[other_row, other_col]
                    if not foreground[other_row, other_col]:
                        hits["background far"] += abs(int(other) - int(own)) > 8
                        continue
                    hits["apart 8"] += abs(int(other) - int(own)) == 8
                    hits["apart more"] += abs(int(other) - int(own)) > 8
                    if other_row == row or other_col == col:
                        for pair in SIGN_PAIRS:
                            if (own, other) in (pair, pair[::-1]):
                                hits["pairs"].add(pair)
    # A block row that starts with six background blocks under a foreground row, whose first
    # foreground half block has three kernels that the last eight columns of the strip lack
    for row in range(1, block_rows):
        if foreground[row, :6].any() or not foreground[row - 1, :7].all():
            continue
        first = int(np.argmax(foreground[row]))
        if not foreground[row, first]:
            continue
        kernels = {kernel_of_bins(int(r & 15), int((r >> 4) & 7))
                   for r in (records[row, first], records[row - 1, first],
                             records[row - 1, first - 1])}
        late = {kernel_of_bins(int(r & 15), int((r >> 4) & 7))
                for r in list(records[row, -8:]) + list(records[row - 1, -8:])}
        hits["lead"] += len(kernels) == 3 and not kernels & late
    return hits


def quad_report(case_dir, names):
    """Run the C model on each quad case and check what quad mode needs of the frames."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
    import ngb_model  # pylint: disable=import-outside-toplevel

    with open(os.path.join(case_dir, "kernels.hex")) as handle:
        kernel_bytes = np.array([int(w, 16) for w in handle.read().split()],
                                dtype="<u8").view(np.uint8)
    totals = {"pairs": set(), "apart 8": 0, "apart more": 0, "background far": 0, "lead": 0}
    for name in names:
        with open(os.path.join(case_dir, name + ".json")) as handle:
            meta = json.load(handle)
        with open(os.path.join(case_dir, name + ".frame.hex")) as handle:
            words = np.array([int(w, 16) for w in handle.read().split()], dtype="<u8")
        frame = words.view(np.uint8).reshape(meta["height"], meta["width"])
        records, _, _ = ngb_model.run_job(frame, kernel_bytes, blend=1, **TESTBENCH_JOB)
        hits = quad_hits(records)
        totals["pairs"] |= hits["pairs"]
        for key in ("apart 8", "apart more", "background far", "lead"):
            totals[key] += hits[key]
        print("quad report %s: bin pairs %s, neighbours 8 apart %d, more than 8 apart %d, "
              "background neighbours more than 8 apart %d, lead rows %d" % (
                  name, sorted(hits["pairs"]), hits["apart 8"], hits["apart more"],
                  hits["background far"], hits["lead"]), flush=True)
    failed = 0
    for what, met in (("bin pairs 4/5, 8/9, 12/13 and 15/0 across block edges",
                       totals["pairs"] == set(SIGN_PAIRS)),
                      ("foreground neighbours exactly 8 bins apart", totals["apart 8"] > 0),
                      ("foreground neighbours more than 8 bins apart", totals["apart more"] > 0),
                      ("background neighbours whose stored bins are more than 8 away",
                       totals["background far"] > 0),
                      ("a row of six background blocks with three new kernels after it",
                       totals["lead"] > 0)):
        print("quad report: %s: %s" % (what, "PASS" if met else "FAIL"))
        failed += not met
    return failed


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the directed top-level test frames.")
    parser.add_argument("--out", default="dv/tests/cases", help="case folder")
    parser.add_argument("--report", action="store_true",
                        help="run the C model in blend mode on the blend frames and print "
                             "what they hit")
    parser.add_argument("names", nargs="*", help="cases to write, all when empty")
    parser.add_argument("--quad-report", action="store_true",
                        help="run the C model on the quad frames and check what they hit")
    args = parser.parse_args(argv)
    if args.quad_report:
        failed = quad_report(args.out, args.names or list(QUAD_REPORT_CASES))
        print("%d passed, %d failed" % (5 - failed, failed))
        return 1 if failed else 0
    if args.report:
        failed = report(args.out, args.names or sorted(BLEND_SPECS) + list(BLEND_REPORT_CASES))
        print("%d passed, %d failed" % (5 - failed, failed))
        return 1 if failed else 0
    os.makedirs(args.out, exist_ok=True)
    for name in args.names or sorted(CASES):
        if name not in CASES:
            print("unknown case %s" % name)
            return 1
        write_case(name, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
