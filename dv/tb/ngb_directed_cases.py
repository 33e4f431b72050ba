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


CASES = {
    "mixed_64x64": (mixed, 64, 64, 114, "random stripe patches and flat background"),
    "mixed_80x80": (mixed, 80, 80, 102, "random stripe patches, odd block count"),
    "mixed_256x400": (mixed, 256, 400, 103, "random stripe patches at the largest size"),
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


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the directed top-level test frames.")
    parser.add_argument("--out", default="dv/tests/cases", help="case folder")
    parser.add_argument("names", nargs="*", help="cases to write, all when empty")
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    for name in args.names or sorted(CASES):
        if name not in CASES:
            print("unknown case %s" % name)
            return 1
        write_case(name, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
