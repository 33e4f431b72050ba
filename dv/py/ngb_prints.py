#!/usr/bin/env python3
"""Synthetic fingerprint frames."""

import argparse
import json
import os
import sys
import zlib

import numpy as np

BLOCK = 16
BACKGROUND_LEVEL = 190
BACKGROUND_NOISE = 2.0
GROWTH_MARGIN = 24
GROWTH_ORIENTATIONS = 36
GROWTH_ITERATIONS = 10


# Orientation fields

def zero_pole_orientation(rows, cols, cores, deltas, theta0_deg=0.0):
    """Return the ridge angle in radians, [0, pi), of a zero-pole field.

    The doubled angle is the sum of the arguments of (z - core) minus the sum
    of the arguments of (z - delta), with z = x + iy, x the column and y the
    row, so angles turn from +x toward +y.
    """
    z = cols + 1j * rows
    doubled = np.full(np.broadcast(rows, cols).shape, 2.0 * np.radians(theta0_deg))
    for core_x, core_y in cores:
        doubled = doubled + np.angle(z - (core_x + 1j * core_y))
    for delta_x, delta_y in deltas:
        doubled = doubled - np.angle(z - (delta_x + 1j * delta_y))
    return np.mod(doubled / 2.0, np.pi)


def uniform_orientation(rows, cols, theta_deg):
    shape = np.broadcast(rows, cols).shape
    return np.full(shape, np.mod(np.radians(theta_deg), np.pi))


# Period fields

def smooth_period(rows, cols, width, height, low, high, phase):
    """Return a period field sweeping smoothly between low and high."""
    u = cols / float(width)
    v = rows / float(height)
    wave = 0.5 + 0.35 * np.cos(2.0 * np.pi * (0.6 * u + 0.9 * v) + phase) \
        + 0.15 * np.sin(2.0 * np.pi * (1.1 * u - 0.4 * v) + 2.0 * phase)
    return low + (high - low) * np.clip(wave, 0.0, 1.0)


# Ridge growth

def _gaussian_blur(image, sigma):
    """Blur with a periodic Gaussian through the FFT."""
    rows, cols = image.shape
    fy = np.fft.fftfreq(rows)[:, None]
    fx = np.fft.rfftfreq(cols)[None, :]
    transfer = np.exp(-2.0 * np.pi ** 2 * sigma ** 2 * (fx ** 2 + fy ** 2))
    return np.fft.irfft2(np.fft.rfft2(image) * transfer, s=image.shape)


def grow_ridges(theta, period, rng, iterations=GROWTH_ITERATIONS):
    """Grow a ridge pattern that follows an orientation and period field.

    Noise is filtered repeatedly by a bank of even Gabor filters, each pixel
    taking the response interpolated between the two nearest orientations and
    the two nearest periods, and clipped. The result is a cosine-like profile
    in [-1, 1] with natural ridge endings and bifurcations.
    """
    rows, cols = theta.shape
    fy = np.fft.fftfreq(rows)[:, None]
    fx = np.fft.rfftfreq(cols)[None, :]

    # Select interpolation weights
    angle_step = np.pi / GROWTH_ORIENTATIONS
    position = theta / angle_step
    angle_low = np.floor(position).astype(int) % GROWTH_ORIENTATIONS
    angle_high = (angle_low + 1) % GROWTH_ORIENTATIONS
    angle_frac = position - np.floor(position)
    period_levels = np.arange(np.floor(period.min()), np.ceil(period.max()) + 1.0)
    if period_levels.size < 2:
        period_levels = np.array([period_levels[0], period_levels[0] + 1.0])
    period_pos = np.clip(period - period_levels[0], 0, period_levels.size - 1 - 1e-9)
    period_low = np.floor(period_pos).astype(int)
    period_frac = period_pos - period_low

    # Build the filter bank in the frequency domain
    used_angles = sorted(set(np.unique(angle_low)) | set(np.unique(angle_high)))
    transfers = {}
    for a in used_angles:
        angle = a * angle_step
        for p, lam in enumerate(period_levels):
            sigma = max(0.55 * lam, 3.5)
            u0 = np.sin(angle) / lam
            v0 = -np.cos(angle) / lam
            plus = np.exp(-2.0 * np.pi ** 2 * sigma ** 2 * ((fx - u0) ** 2 + (fy - v0) ** 2))
            minus = np.exp(-2.0 * np.pi ** 2 * sigma ** 2 * ((fx + u0) ** 2 + (fy + v0) ** 2))
            transfers[(a, p)] = plus + minus

    weights = {}
    for a in used_angles:
        weight_a = np.where(angle_low == a, 1.0 - angle_frac, 0.0) \
            + np.where(angle_high == a, angle_frac, 0.0)
        if not weight_a.any():
            continue
        for p in range(period_levels.size):
            weight_p = np.where(period_low == p, 1.0 - period_frac, 0.0) \
                + np.where(period_low + 1 == p, period_frac, 0.0)
            weight = weight_a * weight_p
            if weight.any():
                weights[(a, p)] = weight

    def filter_bank(image):
        spectrum = np.fft.rfft2(image)
        out = np.zeros_like(image)
        for key, weight in weights.items():
            out += weight * np.fft.irfft2(spectrum * transfers[key], s=image.shape)
        return out

    # Iterate filter and clip
    pattern = rng.standard_normal(theta.shape)
    for _ in range(iterations):
        response = filter_bank(pattern)
        local = np.sqrt(_gaussian_blur(response ** 2, 6.0)) + 1e-9
        pattern = np.clip(1.5 * response / local, -1.0, 1.0)

    # Finish with a smooth profile
    response = filter_bank(pattern)
    envelope = np.sqrt(2.0 * _gaussian_blur(response ** 2, 4.0)) + 1e-9
    return np.clip(response / envelope, -1.0, 1.0)


# Frame defects

def add_scratches(image, rng, count, width, height):
    """Draw thin bright or dark straight lines."""
    rows, cols = np.mgrid[0:height, 0:width].astype(float)
    for _ in range(count):
        x0, y0 = rng.uniform(0, width), rng.uniform(0, height)
        angle = rng.uniform(0, np.pi)
        thickness = rng.uniform(0.6, 1.4)
        length = rng.uniform(0.3, 0.9) * np.hypot(width, height)
        along = (cols - x0) * np.cos(angle) + (rows - y0) * np.sin(angle)
        across = -(cols - x0) * np.sin(angle) + (rows - y0) * np.cos(angle)
        line = np.clip(thickness + 0.5 - np.abs(across), 0.0, 1.0)
        line *= (np.abs(along) < length / 2).astype(float)
        level = 250.0 if rng.uniform() < 0.5 else 10.0
        image[:] = image * (1.0 - line) + level * line
    return image


def dry_amplitude(rng, width, height, patches, base, dry):
    """Return an amplitude field with low-contrast patches."""
    rows, cols = np.mgrid[0:height, 0:width].astype(float)
    weight = np.zeros((height, width))
    for _ in range(patches):
        cx, cy = rng.uniform(0.1, 0.9) * width, rng.uniform(0.1, 0.9) * height
        rx, ry = rng.uniform(18, 45), rng.uniform(18, 60)
        d = ((cols - cx) / rx) ** 2 + ((rows - cy) / ry) ** 2
        weight = np.maximum(weight, np.clip(1.5 - d, 0.0, 1.0))
    return base + (dry - base) * weight, weight


# Frame assembly

def _grid(width, height, margin=0):
    rows, cols = np.mgrid[-margin:height + margin, -margin:width + margin]
    return rows.astype(float), cols.astype(float)


def block_centres(width, height):
    rows = np.arange(height // BLOCK) * BLOCK + BLOCK // 2
    cols = np.arange(width // BLOCK) * BLOCK + BLOCK // 2
    return np.meshgrid(rows.astype(float), cols.astype(float), indexing="ij")


def block_fraction(mask, width, height):
    """Return the fraction of each block's pixels that are set."""
    m = mask.astype(float).reshape(height // BLOCK, BLOCK, width // BLOCK, BLOCK)
    return m.mean(axis=(1, 3))


def to_bytes(image):
    return np.clip(np.rint(image), 0, 255).astype(np.uint8)


class Frame:
    """One frame and its analytic description."""

    def __init__(self, name, kind, seed, pixels, block_theta, block_period,
                 block_contact, notes=""):
        self.name = name
        self.kind = kind
        self.seed = seed
        self.pixels = pixels
        self.block_theta = block_theta
        self.block_period = block_period
        self.block_contact = block_contact
        self.notes = notes

    @property
    def height(self):
        return self.pixels.shape[0]

    @property
    def width(self):
        return self.pixels.shape[1]

    def metadata(self):
        def angle_list(values):
            return [[None if np.isnan(v) else round(float(np.degrees(v)) % 180.0, 6)
                     for v in row] for row in values]

        def period_list(values):
            return [[None if np.isnan(v) else round(float(v), 6) for v in row]
                    for row in values]

        return {
            "name": self.name,
            "width": self.width,
            "height": self.height,
            "kind": self.kind,
            "seed": self.seed,
            "generator": "dv/py/ngb_prints.py",
            "notes": self.notes,
            "block_orientation_deg": angle_list(self.block_theta),
            "block_period": period_list(self.block_period),
            "block_contact": [[bool(v) for v in row] for row in self.block_contact],
        }


def print_frame(name, kind, seed, width, height, cores, deltas, theta0_deg,
                period_range, contact=None, amplitude=70.0, noise=4.0,
                scratches=0, dry_patches=0, notes=""):
    """Make a synthetic print with an analytic field and optional defects."""
    rng = np.random.default_rng(seed)
    margin = GROWTH_MARGIN
    rows, cols = _grid(width, height, margin)
    theta = zero_pole_orientation(rows, cols, cores, deltas, theta0_deg)
    phase = rng.uniform(0, 2 * np.pi)
    low, high = period_range
    period = smooth_period(rows, cols, width, height, low, high, phase)
    profile = grow_ridges(theta, period, rng)[margin:margin + height, margin:margin + width]

    # Shape contrast
    if dry_patches:
        amp, dry_weight = dry_amplitude(rng, width, height, dry_patches, amplitude, 0.18 * amplitude)
        breaks = _gaussian_blur(rng.standard_normal((height, width)), 2.0)
        breaks = np.clip(3.0 * breaks / breaks.std(), -1.0, 1.0)
        profile = np.where(dry_weight > 0.3, np.minimum(profile, 0.3 + 0.7 * breaks), profile)
    else:
        amp = np.full((height, width), amplitude)
    image = 128.0 - amp * profile

    # Blend in background
    if contact is not None:
        r, c = _grid(width, height)
        mask = contact(r, c).astype(float)
        soft = np.clip(_gaussian_blur(np.pad(mask, 8, mode="edge"), 2.0)[8:-8, 8:-8], 0, 1)
        background = BACKGROUND_LEVEL + BACKGROUND_NOISE * rng.standard_normal((height, width))
        image = soft * image + (1.0 - soft) * background
        contact_mask = mask > 0.5
    else:
        contact_mask = np.ones((height, width), dtype=bool)

    # Add defects
    if scratches:
        add_scratches(image, rng, scratches, width, height)
    if noise:
        image = image + noise * rng.standard_normal((height, width)) * contact_mask
    pixels = to_bytes(image)

    # Record the analytic field
    br, bc = block_centres(width, height)
    block_theta = zero_pole_orientation(br, bc, cores, deltas, theta0_deg)
    block_period = smooth_period(br, bc, width, height, low, high, phase)
    block_contact = block_fraction(contact_mask, width, height) >= 0.5
    return Frame(name, kind, seed, pixels, block_theta, block_period, block_contact, notes)


def stripes_image(width, height, theta_deg, period, amplitude, phase):
    rows, cols = _grid(width, height)
    theta = np.radians(theta_deg)
    arg = 2.0 * np.pi * (cols * np.sin(theta) - rows * np.cos(theta)) / period + phase
    return 128.0 + amplitude * np.cos(arg)


def stripes_frame(name, seed, width, height, theta_deg, period, amplitude=60.0,
                  noise=0.0, kind="stripes", notes=""):
    rng = np.random.default_rng(seed)
    phase = rng.uniform(0, 2 * np.pi)
    image = stripes_image(width, height, theta_deg, period, amplitude, phase)
    if noise:
        image = image + noise * rng.standard_normal(image.shape)
    nb_r, nb_c = height // BLOCK, width // BLOCK
    return Frame(name, kind, seed, to_bytes(image),
                 np.full((nb_r, nb_c), np.mod(np.radians(theta_deg), np.pi)),
                 np.full((nb_r, nb_c), float(period)),
                 np.ones((nb_r, nb_c), dtype=bool), notes)


def flat_frame(name, seed, width, height, level=128):
    nb_r, nb_c = height // BLOCK, width // BLOCK
    return Frame(name, "flat", seed, np.full((height, width), level, dtype=np.uint8),
                 np.full((nb_r, nb_c), np.nan), np.full((nb_r, nb_c), np.nan),
                 np.zeros((nb_r, nb_c), dtype=bool),
                 "constant frame, zero gradient everywhere")


def edges_frame(name, seed, width, height, cell_blocks):
    """Make stripes in a block-aligned pattern of foreground and background.

    The top part is a checkerboard of cells of cell_blocks x cell_blocks
    blocks. In a frame taller than 8 block rows the lower part holds diagonal
    staircases in both directions, 3 blocks wide, so edges face every way.
    """
    rng = np.random.default_rng(seed)
    nb_r, nb_c = height // BLOCK, width // BLOCK
    br, bc = np.mgrid[0:nb_r, 0:nb_c]
    fg = ((br // cell_blocks + bc // cell_blocks) % 2) == 0
    if nb_r > 8:
        split = nb_r // 2
        lower = br >= split
        lr = br - split
        diag_down = ((bc - lr) // 3) % 2 == 0
        diag_up = ((bc + lr) // 3) % 2 == 0
        stair = np.where(bc < nb_c // 2, diag_down, diag_up)
        fg = np.where(lower, stair, fg)

    # Draw one stripe angle and period per 3 x 3 block region
    image = BACKGROUND_LEVEL + BACKGROUND_NOISE * rng.standard_normal((height, width))
    region_theta = rng.uniform(0, 180, size=((nb_r + 2) // 3, (nb_c + 2) // 3))
    region_period = rng.uniform(7, 12, size=region_theta.shape)
    cell_theta = np.where(fg, region_theta[br // 3, bc // 3], np.nan)
    cell_period = np.where(fg, region_period[br // 3, bc // 3], np.nan)
    stripes = {}
    for key in {(t, p) for t, p in zip(region_theta.ravel(), region_period.ravel())}:
        stripes[key] = stripes_image(width, height, key[0], key[1], 60.0, 0.0)
    for r in range(nb_r):
        for c in range(nb_c):
            if fg[r, c]:
                key = (region_theta[r // 3, c // 3], region_period[r // 3, c // 3])
                sl = (slice(r * BLOCK, (r + 1) * BLOCK), slice(c * BLOCK, (c + 1) * BLOCK))
                image[sl] = stripes[key][sl] + 3.0 * rng.standard_normal((BLOCK, BLOCK))
    return Frame(name, "edges", seed, to_bytes(image), np.radians(cell_theta), cell_period, fg,
                 "stripes on a block-aligned checkerboard of %d-block cells" % cell_blocks
                 + (" over diagonal staircases" if nb_r > 8 else ""))


# Case set

def _loop(name, seed, width, height, **kw):
    cores = [(0.50 * width, 0.38 * height)]
    deltas = [(0.12 * width, 0.80 * height)]
    return print_frame(name, "loop", seed, width, height, cores, deltas, 0.0, **kw)


def build_case(name):
    """Return the frame of one named case."""
    if name == "flat_64x64":
        return flat_frame(name, 1, 64, 64)
    if name.startswith("stripes_") and name.endswith("_64x64"):
        angle = float(name.split("_")[1].replace("p", "."))
        return stripes_frame(name, 2, 64, 64, angle, 9.0,
                             notes="plain stripes, period 9, no noise")
    if name == "stripes_fg_256x400":
        return stripes_frame(name, 3, 256, 400, 30.0, 9.0, noise=3.0,
                             notes="all-foreground stripes, period 9, light noise")
    if name == "edges_checker_64x64":
        return edges_frame(name, 4, 64, 64, 1)
    if name == "edges_checker_256x400":
        return edges_frame(name, 5, 256, 400, 3)
    if name == "loop_256x400":
        return _loop(name, 10, 256, 400, period_range=(7.0, 11.0),
                     notes="loop, core in frame, delta near the lower left corner")
    if name == "whorl_256x400":
        return print_frame(name, "whorl", 11, 256, 400,
                           [(118.0, 175.0), (142.0, 205.0)], [(20.0, 330.0), (236.0, 340.0)],
                           0.0, period_range=(5.5, 14.5),
                           notes="whorl, two cores and two deltas, period 5.5 to 14.5")
    if name == "delta_256x400":
        return print_frame(name, "delta", 12, 256, 400,
                           [(100.0, 140.0)], [(180.0, 270.0)], 0.0, period_range=(6.5, 12.0),
                           notes="right loop with its delta well inside the frame")
    if name == "partial_256x400":
        def contact(r, c):
            edge = 256 * (0.60 + 0.07 * np.sin(2 * np.pi * r / 400 * 1.2 + 0.5))
            return (c < edge) & (r < 368)
        return _loop(name, 13, 256, 400, period_range=(7.0, 11.5), contact=contact,
                     notes="partial contact, one contiguous background region")
    if name == "split_256x400":
        def contact(r, c):
            centre = 256 * (0.50 + 0.06 * np.sin(2 * np.pi * r / 400 + 1.0))
            return np.abs(c - centre) > 0.23 * 256 + 4 * np.sin(r / 23.0)
        return _loop(name, 14, 256, 400, period_range=(7.0, 11.5), contact=contact,
                     notes="partial contact split by a background gap")
    if name == "dry_256x400":
        return _loop(name, 15, 256, 400, period_range=(7.5, 12.0), noise=8.0,
                     scratches=6, dry_patches=5,
                     notes="dry low-contrast patches, scratches and noise")
    if name == "noisy_160x240":
        return print_frame(name, "loop", 16, 160, 240, [(70.0, 100.0)], [(135.0, 200.0)],
                           10.0, period_range=(6.0, 11.0), noise=22.0, scratches=3,
                           notes="heavy noise and scratches")
    if name == "nopeaks_128x128":
        return stripes_frame(name, 17, 128, 128, 0.0, 64.0, amplitude=100.0, kind="nopeaks",
                             notes="period 64 stripes, at most one peak in any 32 samples")
    if name.startswith("period") and name.endswith("_64x64"):
        period = float(name[len("period"):].split("_")[0])
        return stripes_frame(name, 18, 64, 64, 22.5, period, kind="period",
                             notes="stripes at 22.5 degrees and fixed period")
    if name == "small_80x80":
        return print_frame(name, "loop", 19, 80, 80, [(44.0, 22.0)], [(-60.0, 150.0)], 0.0,
                           period_range=(7.0, 10.0), noise=4.0,
                           notes="crop around a loop core, 5 x 5 blocks, an odd record count")
    raise ValueError("unknown case " + name)


CASES = [
    "flat_64x64",
    "stripes_000_64x64",
    "stripes_005p625_64x64",
    "stripes_030_64x64",
    "stripes_045_64x64",
    "stripes_090_64x64",
    "stripes_123p75_64x64",
    "stripes_174p375_64x64",
    "stripes_fg_256x400",
    "edges_checker_64x64",
    "edges_checker_256x400",
    "loop_256x400",
    "whorl_256x400",
    "delta_256x400",
    "partial_256x400",
    "split_256x400",
    "dry_256x400",
    "noisy_160x240",
    "nopeaks_128x128",
    "period5_64x64",
    "period10_64x64",
    "period15_64x64",
    "small_80x80",
]


# File formats

def frame_words(pixels):
    """Pack a frame into 64-bit little-endian words in row-major order."""
    flat = pixels.astype(np.uint8).ravel()
    if flat.size % 8:
        raise ValueError("frame size is not a multiple of 8 bytes")
    return flat.view("<u8")


def write_hex64(path, words):
    with open(path, "w") as handle:
        handle.write("".join("%016x\n" % int(w) for w in words))


def read_hex64(path):
    """Read 64-bit words written by write_hex64 or $writememh."""
    words = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("//")[0].strip()
            if not text:
                continue
            if text.startswith("@"):
                raise ValueError("%s:%d: address records are not supported" % (path, number))
            words.append(int(text, 16))
    return np.array(words, dtype=np.uint64)


def read_frame(path, width, height):
    words = read_hex64(path)
    if words.size != width * height // 8:
        raise ValueError("%s holds %d words, expected %d" % (path, words.size, width * height // 8))
    return words.astype("<u8").view(np.uint8).reshape(height, width)


def write_pgm(path, pixels):
    with open(path, "wb") as handle:
        handle.write(b"P5\n%d %d\n255\n" % (pixels.shape[1], pixels.shape[0]))
        handle.write(pixels.astype(np.uint8).tobytes())


def write_png(path, pixels):
    """Write an 8-bit grey PNG."""
    def chunk(tag, data):
        body = tag + data
        return len(data).to_bytes(4, "big") + body + zlib.crc32(body).to_bytes(4, "big")

    height, width = pixels.shape
    raw = b"".join(b"\x00" + pixels[r].astype(np.uint8).tobytes() for r in range(height))
    header = width.to_bytes(4, "big") + height.to_bytes(4, "big") + bytes([8, 0, 0, 0, 0])
    with open(path, "wb") as handle:
        handle.write(b"\x89PNG\r\n\x1a\n" + chunk(b"IHDR", header)
                     + chunk(b"IDAT", zlib.compress(raw, 9)) + chunk(b"IEND", b""))


def write_case(frame, out_dir, view_dir=None):
    write_hex64(os.path.join(out_dir, frame.name + ".frame.hex"), frame_words(frame.pixels))
    with open(os.path.join(out_dir, frame.name + ".json"), "w") as handle:
        json.dump(frame.metadata(), handle, separators=(",", ":"))
        handle.write("\n")
    if view_dir:
        os.makedirs(view_dir, exist_ok=True)
        write_pgm(os.path.join(view_dir, frame.name + ".pgm"), frame.pixels)
        write_png(os.path.join(view_dir, frame.name + ".png"), frame.pixels)


def load_case(case_dir, name):
    """Return pixels and metadata of a written case."""
    with open(os.path.join(case_dir, name + ".json")) as handle:
        meta = json.load(handle)
    pixels = read_frame(os.path.join(case_dir, name + ".frame.hex"), meta["width"], meta["height"])
    return pixels, meta


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write synthetic fingerprint cases.")
    parser.add_argument("--out", default="dv/tests/cases", help="case folder")
    parser.add_argument("--view", default="build/pygen/view",
                        help="folder for PGM and PNG copies, empty to skip")
    parser.add_argument("--all", action="store_true", help="write every case")
    parser.add_argument("names", nargs="*", help="cases to write")
    args = parser.parse_args(argv)
    names = CASES if args.all else args.names
    if not names:
        parser.error("name a case or give --all")
    os.makedirs(args.out, exist_ok=True)
    for name in names:
        print("writing %s" % name, flush=True)
        frame = build_case(name)
        write_case(frame, args.out, args.view or None)
    print("wrote %d cases to %s" % (len(names), args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
