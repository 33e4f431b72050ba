#!/usr/bin/env python3
"""Reference block field and filter."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ngb_kernels  # noqa: E402
import ngb_prints  # noqa: E402

BLOCK = 16
SMOOTH_WEIGHTS = np.array([1, 2, 3, 2, 1], dtype=np.int64)
CORDIC_ANGLES = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]
CORDIC_GAIN = float(np.prod([math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(14)]))
COHERENCE_SCALE = 155
RSQRT_TABLE = [
    4033, 3917, 3809, 3710, 3619, 3533, 3454, 3380, 3310, 3245, 3183, 3124, 3069, 3017, 2967, 2919,
    2874, 2831, 2789, 2750, 2712, 2675, 2641, 2607, 2574, 2543, 2513, 2484, 2456, 2429, 2403, 2377,
    2353, 2329, 2306, 2283, 2261, 2240, 2219, 2199, 2180, 2161, 2142, 2124, 2106, 2089, 2072, 2056,
]
FREQ_COS = [256, 251, 237, 213, 181, 142, 98, 50, 0, -50, -98, -142, -181, -213, -237, -251]
FREQ_SIN = [0, 50, 98, 142, 181, 213, 237, 251, 256, 251, 237, 213, 181, 142, 98, 50]
FREQ_EDGES = [25, 30, 35, 40, 45, 50, 55]
FILL_ITERATIONS = 4


class Job:
    """Shadowed job registers that the algorithm reads."""

    def __init__(self, var_threshold=100, coh_threshold=48, target_dev=28, default_freq=3,
                 out_shift=13, out_offset=128, fill_value=255, odd_shift=13):
        self.odd_shift = odd_shift
        self.var_threshold = var_threshold
        self.coh_threshold = coh_threshold
        self.target_dev = target_dev
        self.default_freq = default_freq
        self.out_shift = out_shift
        self.out_offset = out_offset
        self.fill_value = fill_value

    def describe(self):
        return ("VAR_THRESHOLD=%d COH_THRESHOLD=%d TARGET_DEV=%d DEFAULT_FREQ=%d "
                "OUT_SHIFT=%d OUT_OFFSET=%d FILL_VALUE=%d"
                % (self.var_threshold, self.coh_threshold, self.target_dev, self.default_freq,
                   self.out_shift, self.out_offset, self.fill_value))


def add_job_arguments(parser):
    defaults = Job()
    parser.add_argument("--var-threshold", type=int, default=defaults.var_threshold)
    parser.add_argument("--coh-threshold", type=int, default=defaults.coh_threshold)
    parser.add_argument("--target-dev", type=int, default=defaults.target_dev)
    parser.add_argument("--default-freq", type=int, default=defaults.default_freq)
    parser.add_argument("--out-shift", type=int, default=defaults.out_shift)
    parser.add_argument("--out-offset", type=int, default=defaults.out_offset)
    parser.add_argument("--fill-value", type=int, default=defaults.fill_value)
    parser.add_argument("--odd-shift", type=int, default=defaults.odd_shift)


def job_from_arguments(args):
    return Job(args.var_threshold, args.coh_threshold, args.target_dev, args.default_freq,
               args.out_shift, args.out_offset, args.fill_value, args.odd_shift)


# Pass 1

def sobel(pixels):
    """Return gx and gy with the border replicated."""
    p = np.pad(pixels.astype(np.int64), 1, mode="edge")
    h, w = pixels.shape

    def at(dy, dx):
        return p[1 + dy:1 + dy + h, 1 + dx:1 + dx + w]

    gx = at(-1, 1) + 2 * at(0, 1) + at(1, 1) - at(-1, -1) - 2 * at(0, -1) - at(1, -1)
    gy = at(1, -1) + 2 * at(1, 0) + at(1, 1) - at(-1, -1) - 2 * at(-1, 0) - at(-1, 1)
    return gx, gy


def block_sum(values):
    h, w = values.shape
    return values.reshape(h // BLOCK, BLOCK, w // BLOCK, BLOCK).sum(axis=(1, 3))


def block_sums(pixels):
    gx, gy = sobel(pixels)
    p = pixels.astype(np.int64)
    return {
        "GXX": block_sum(gx * gx),
        "GYY": block_sum(gy * gy),
        "GXY": block_sum(gx * gy),
        "S1": block_sum(p),
        "S2": block_sum(p * p),
    }


def smooth_blocks(values):
    """Apply the 5 x 5 block weights, leaving out blocks outside the frame."""
    bh, bw = values.shape
    out = np.zeros_like(values)
    for di in range(-2, 3):
        for dj in range(-2, 3):
            weight = SMOOTH_WEIGHTS[di + 2] * SMOOTH_WEIGHTS[dj + 2]
            shifted = np.zeros_like(values)
            r0, r1 = max(0, -di), min(bh, bh - di)
            c0, c1 = max(0, -dj), min(bw, bw - dj)
            shifted[r0:r1, c0:c1] = values[r0 + di:r1 + di, c0 + dj:c1 + dj]
            out = out + weight * shifted
    return out


def dilate(mask):
    bh, bw = mask.shape
    out = np.zeros_like(mask)
    for r in range(bh):
        for c in range(bw):
            out[r, c] = mask[max(0, r - 1):r + 2, max(0, c - 1):c + 2].any()
    return out


def erode(mask):
    bh, bw = mask.shape
    out = np.zeros_like(mask)
    for r in range(bh):
        for c in range(bw):
            out[r, c] = mask[max(0, r - 1):r + 2, max(0, c - 1):c + 2].all()
    return out


def close_open(raw):
    return dilate(erode(erode(dilate(raw))))


def frequency_fill(freq, valid, foreground, default_freq):
    """Fill failed foreground blocks from their valid neighbours."""
    bh, bw = freq.shape
    freq = freq.copy()
    valid = valid & foreground
    for _ in range(FILL_ITERATIONS):
        start_freq, start_valid = freq.copy(), valid.copy()
        for r in range(bh):
            for c in range(bw):
                if not foreground[r, c] or start_valid[r, c]:
                    continue
                count = total = 0
                for dr in (-1, 0, 1):
                    for dc in (-1, 0, 1):
                        rr, cc = r + dr, c + dc
                        if (dr or dc) and 0 <= rr < bh and 0 <= cc < bw and start_valid[rr, cc]:
                            count += 1
                            total += int(start_freq[rr, cc])
                if count:
                    freq[r, c] = (2 * total + count) // (2 * count)
                    valid[r, c] = True
    freq = np.where(foreground & ~valid, default_freq, freq)
    return np.where(foreground, freq, 0).astype(np.int64)


def peak_bin(sig, span_scale=4):
    """Apply the peak rule to a 32-point signature.

    Return (bin or None, number of peaks, span). The comparisons are the
    integer ones of the specification, with the span in quarter pixels.
    """
    s = [sig[i - 1] + 2 * sig[i] + sig[i + 1] for i in range(1, 31)]
    smooth = {i: s[i - 1] for i in range(1, 31)}
    peaks = [i for i in range(2, 30) if smooth[i] > smooth[i - 1] and smooth[i] >= smooth[i + 1]]
    n = len(peaks)
    if n < 2:
        return None, n, 0
    span = peaks[-1] - peaks[0]
    if span_scale * span < 20 * (n - 1) or span_scale * span > 60 * (n - 1):
        return None, n, span
    return sum(1 for e in FREQ_EDGES if span_scale * span >= e * (n - 1)), n, span


# Fixed point, bit for bit as the specification

def cordic(x, y):
    """Return magnitude and 16-bit doubled angle."""
    x, y = int(x), int(y)
    if x < 0:
        x, y, z = -x, -y, 32768
    else:
        z = 0
    for i in range(14):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ANGLES[i]
    return x, z % 65536


def fixed_gain(variance, target_dev):
    if variance == 0:
        return 255
    for e in range(-4, 3):
        m = variance << (-2 * e) if e <= 0 else variance >> (2 * e)
        if 256 <= m <= 1023:
            break
    else:
        raise ValueError("variance %d has no exponent" % variance)
    y0 = RSQRT_TABLE[(m >> 4) - 16]
    a = y0 * y0
    b = (m * a) >> 16
    y1 = (y0 * (196608 - b)) >> 17
    return min(255, (target_dev * y1 + (1 << (10 + e))) >> (11 + e))


def fixed_field(pixels, job):
    """Return the block records of the specification's fixed-point algorithm."""
    h, w = pixels.shape
    bh, bw = h // BLOCK, w // BLOCK
    sums = block_sums(pixels)
    vx = (sums["GXX"] - sums["GYY"]) >> 10
    vy = (2 * sums["GXY"]) >> 10
    t = (sums["GXX"] + sums["GYY"]) >> 10

    # Coherence
    coh = np.zeros((bh, bw), dtype=np.int64)
    for r in range(bh):
        for c in range(bw):
            if t[r, c]:
                m, _ = cordic(vx[r, c], vy[r, c])
                coh[r, c] = min(255, (COHERENCE_SCALE * m) // int(t[r, c]))

    # Smooth and bin orientation
    sx, sy = smooth_blocks(vx), smooth_blocks(vy)
    orient = np.zeros((bh, bw), dtype=np.int64)
    for r in range(bh):
        for c in range(bw):
            if sx[r, c] or sy[r, c]:
                _, z = cordic(sx[r, c], sy[r, c])
                orient[r, c] = ((z + 34816) % 65536) >> 12

    # Segment and gain
    s1, s2 = sums["S1"], sums["S2"]
    mean = (s1 + 128) >> 8
    variance = (256 * s2 - s1 * s1) >> 16
    raw = (variance >= job.var_threshold) & (coh >= job.coh_threshold)
    foreground = close_open(raw)
    gain = np.array([[fixed_gain(int(variance[r, c]), job.target_dev) for c in range(bw)]
                     for r in range(bh)], dtype=np.int64)

    # Estimate frequency
    freq = np.zeros((bh, bw), dtype=np.int64)
    valid = np.zeros((bh, bw), dtype=bool)
    peaks = np.zeros((bh, bw), dtype=np.int64)
    u = np.arange(32)[:, None] - 16
    v = np.arange(16)[None, :] - 8
    for r in range(bh):
        for c in range(bw):
            if not foreground[r, c]:
                continue
            k = orient[r, c]
            cx, cy = 16 * c + 8, 16 * r + 8
            xs = np.clip((256 * cx + u * FREQ_SIN[k] + v * FREQ_COS[k] + 128) >> 8, 0, w - 1)
            ys = np.clip((256 * cy - u * FREQ_COS[k] + v * FREQ_SIN[k] + 128) >> 8, 0, h - 1)
            sig = [int(x) for x in pixels.astype(np.int64)[ys, xs].sum(axis=1)]
            f, n, _ = peak_bin(sig)
            peaks[r, c] = n
            if f is not None:
                freq[r, c], valid[r, c] = f, True
    final_freq = frequency_fill(freq, valid, foreground, job.default_freq)
    return {
        "orient": orient, "freq": final_freq, "freq_measured": valid, "peaks": peaks,
        "foreground": foreground, "raw": raw, "coherence": coh, "mean": mean,
        "gain": gain, "variance": variance,
    }


def fixed_normalize(pixels, mean, gain):
    bmean = np.kron(mean, np.ones((BLOCK, BLOCK), dtype=np.int64))
    bgain = np.kron(gain, np.ones((BLOCK, BLOCK), dtype=np.int64))
    return np.clip((((pixels.astype(np.int64) - bmean) * bgain) + 16) >> 5, -128, 127)


def correlate_nearest(image, kernel):
    """Correlate with the border replicated, exactly for integer inputs."""
    h, w = image.shape
    padded = np.pad(image, 7, mode="edge")
    acc = np.zeros((h, w), dtype=np.result_type(image, kernel))
    for dr in range(-7, 8):
        for dc in range(-7, 8):
            weight = kernel[dr + 7, dc + 7]
            if weight:
                acc = acc + weight * padded[7 + dr:7 + dr + h, 7 + dc:7 + dc + w]
    return acc


def kernel_table_from_hex(path):
    return ngb_kernels.decode_kernel_set(ngb_kernels.read_kernel_hex(path))


def fixed_kernel(table, k, f):
    o, t = ngb_kernels.bin_transform(int(k))
    canonical = ngb_kernels.kernel_from_coefficients(table[8 * o + int(f)])
    return ngb_kernels.transform_kernel(canonical, t)


def fixed_image(pixels, field, job, table):
    """Return the enhanced image of the specification's fixed-point pass 3."""
    h, w = pixels.shape
    norm = fixed_normalize(pixels, field["mean"], field["gain"])
    out = np.full((h, w), job.fill_value, dtype=np.int64)
    fg = field["foreground"]
    for key in sorted({(int(k), int(f)) for k, f in zip(field["orient"][fg], field["freq"][fg])}):
        acc = correlate_nearest(norm, fixed_kernel(table, *key))
        if job.out_shift:
            r = (acc + (1 << (job.out_shift - 1))) >> job.out_shift
        else:
            r = acc
        result = np.clip(r + job.out_offset, 0, 255)
        blocks = fg & (field["orient"] == key[0]) & (field["freq"] == key[1])
        mask = np.kron(blocks, np.ones((BLOCK, BLOCK), dtype=bool))
        out[mask] = result[mask]
    return out.astype(np.uint8)


# Blend mode

BLEND_ONE = 1024
BLEND_SHIFT = 10


def blend_weights(h, w):
    """Return the weights of every pixel in 1024ths, shape (4, H, W): own, horizontal,
    vertical, diagonal."""
    y, x = np.mgrid[0:h, 0:w]
    dy = np.abs(2 * (y % BLOCK) - 15)
    dx = np.abs(2 * (x % BLOCK) - 15)
    return np.stack([(32 - dy) * (32 - dx), (32 - dy) * dx, dy * (32 - dx), dy * dx]).astype(np.int64)


def blend_blocks(foreground):
    """Return the block row and column whose kernel each term of every pixel takes, each of
    shape (4, H, W). A neighbour outside the frame or in the background takes the own block."""
    foreground = np.asarray(foreground, dtype=bool)
    bh, bw = foreground.shape
    y, x = np.mgrid[0:bh * BLOCK, 0:bw * BLOCK]
    row, col = y // BLOCK, x // BLOCK
    vertical = np.where(y % BLOCK < 8, row - 1, row + 1)
    horizontal = np.where(x % BLOCK < 8, col - 1, col + 1)
    rows = np.stack([row, row, vertical, vertical])
    cols = np.stack([col, horizontal, col, horizontal])
    inside = (rows >= 0) & (rows < bh) & (cols >= 0) & (cols < bw)
    usable = inside & foreground[np.clip(rows, 0, bh - 1), np.clip(cols, 0, bw - 1)]
    return np.where(usable, rows, row[None]), np.where(usable, cols, col[None])


def blend_keys(field):
    """Number every distinct (orientation, frequency) pair of the foreground blocks.

    Return the sorted pairs and a (BH, BW) array of indices, -1 for background blocks."""
    fg = np.asarray(field["foreground"], dtype=bool)
    keys = sorted({(int(k), int(f)) for k, f in zip(field["orient"][fg], field["freq"][fg])})
    index = np.full(fg.shape, -1, dtype=np.int64)
    for number, (k, f) in enumerate(keys):
        index[fg & (field["orient"] == k) & (field["freq"] == f)] = number
    return keys, index


def blend_sum(field, correlations, keys_index):
    """Sum the weighted correlations of the four terms of every pixel.

    correlations is a list of (H, W) arrays, one per key. Background pixels give 0."""
    fg = np.asarray(field["foreground"], dtype=bool)
    h, w = fg.shape[0] * BLOCK, fg.shape[1] * BLOCK
    if not correlations:
        return np.zeros((h, w), dtype=np.int64)
    stack = np.stack(correlations)
    weights = blend_weights(h, w)
    rows, cols = blend_blocks(fg)
    y, x = np.mgrid[0:h, 0:w]
    total = np.zeros((h, w), dtype=stack.dtype)
    for term in range(4):
        key = np.maximum(keys_index[rows[term], cols[term]], 0)
        total = total + weights[term] * stack[key, y, x]
    return total


def fixed_blend_image(pixels, field, job, table):
    """Return the enhanced image of the specification's fixed-point pass 3 in blend mode."""
    h, w = pixels.shape
    norm = fixed_normalize(pixels, field["mean"], field["gain"])
    keys, index = blend_keys(field)
    correlations = [correlate_nearest(norm, fixed_kernel(table, *key)) for key in keys]
    total = blend_sum(field, correlations, index)
    shift = job.out_shift + BLEND_SHIFT
    result = np.clip(((total + (1 << (shift - 1))) >> shift) + job.out_offset, 0, 255)
    mask = np.kron(field["foreground"], np.ones((BLOCK, BLOCK), dtype=bool))
    return np.where(mask, result, job.fill_value).astype(np.uint8)


# Quad mode

def odd_bin_float(k, f):
    """Return the unquantized odd kernel of bin k, built from the bin's own direction."""
    return ngb_kernels.gabor_odd_float(11.25 * int(k), ngb_kernels.bin_period(int(f)))


def odd_table_from_hex(path):
    return ngb_kernels.decode_kernel_set(ngb_kernels.read_kernel_hex(path))


def fixed_odd_kernel(odd_table, k, f):
    """Return the stored odd kernel of bin k in the bin's own orientation.

    Of the 16 signed dihedral images of canonical odd kernel (o, f), take the one closest to
    the kernel built from the bin's direction, so the bin sign comes from the geometry and not
    from the specification's sign table."""
    o, _ = ngb_kernels.bin_transform(int(k))
    canonical = ngb_kernels.odd_kernel_from_coefficients(odd_table[8 * o + int(f)])
    direct = odd_bin_float(k, f)
    best = None
    for t in range(8):
        for sign in (1, -1):
            candidate = sign * ngb_kernels.transform_kernel(canonical, t)
            error = np.abs(candidate - direct).max()
            if best is None or error < best[0]:
                best = (error, candidate)
    if best[0] > np.abs(direct).max() - ngb_kernels.PEAK + 0.5 and best[0] > 0.5 + 1e-9:
        raise ValueError("no dihedral image of odd kernel %d fits bin %d" % (8 * o + f, k))
    return best[1]


def odd_round(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def fixed_odd_correlations(pixels, field, odd_table):
    """Return the exact odd correlation of the frame with the odd kernel of every key."""
    norm = fixed_normalize(pixels, field["mean"], field["gain"])
    keys, _ = blend_keys(field)
    return [correlate_nearest(norm, fixed_odd_kernel(odd_table, *key)) for key in keys]


def fixed_odd_image(pixels, field, job, odd_table, blend=False, correlations=None):
    """Return the odd image of the specification's fixed-point pass 3 as int8, and the odd
    sums. correlations may come from fixed_odd_correlations."""
    h, w = pixels.shape
    _, index = blend_keys(field)
    if correlations is None:
        correlations = fixed_odd_correlations(pixels, field, odd_table)
    fg = np.asarray(field["foreground"], dtype=bool)
    mask = np.kron(fg, np.ones((BLOCK, BLOCK), dtype=bool))
    if blend:
        total = odd_blend_sum(field, correlations, index)
        value = odd_round(total, job.odd_shift + BLEND_SHIFT)
    else:
        total = np.zeros((h, w), dtype=np.int64)
        for number, correlation in enumerate(correlations):
            blocks = np.kron(index == number, np.ones((BLOCK, BLOCK), dtype=bool))
            total[blocks] = correlation[blocks]
        value = odd_round(total, job.odd_shift)
    odd = np.where(mask, np.clip(value, -128, 127), 0).astype(np.int8)
    return odd, np.where(mask, total, 0)


def odd_blend_signs(field):
    """Return the sign of every term of every pixel, shape (4, H, W): -1 where the term's bin
    and the own block's bin differ by more than 8. Substituted terms carry the own bin."""
    orient = np.asarray(field["orient"], dtype=np.int64)
    rows, cols = blend_blocks(field["foreground"])
    own = np.kron(orient, np.ones((BLOCK, BLOCK), dtype=np.int64))
    return np.where(np.abs(orient[rows, cols] - own[None]) > 8, -1, 1)


def odd_blend_sum(field, correlations, keys_index):
    """Sum the signed, weighted odd correlations of the four terms of every pixel."""
    fg = np.asarray(field["foreground"], dtype=bool)
    h, w = fg.shape[0] * BLOCK, fg.shape[1] * BLOCK
    if not correlations:
        return np.zeros((h, w), dtype=np.int64)
    stack = np.stack(correlations)
    weights = blend_weights(h, w) * odd_blend_signs(field)
    rows, cols = blend_blocks(fg)
    y, x = np.mgrid[0:h, 0:w]
    total = np.zeros((h, w), dtype=stack.dtype)
    for term in range(4):
        key = np.maximum(keys_index[rows[term], cols[term]], 0)
        total = total + weights[term] * stack[key, y, x]
    return total


# Double precision

def float_field(pixels, job):
    """Return the block field of the same algorithm in double precision."""
    h, w = pixels.shape
    bh, bw = h // BLOCK, w // BLOCK
    sums = {k: v.astype(float) for k, v in block_sums(pixels).items()}
    vx = (sums["GXX"] - sums["GYY"]) / 1024.0
    vy = 2.0 * sums["GXY"] / 1024.0
    t = (sums["GXX"] + sums["GYY"]) / 1024.0
    with np.errstate(divide="ignore", invalid="ignore"):
        coh = np.where(t > 0, np.minimum(255.0, COHERENCE_SCALE * CORDIC_GAIN * np.hypot(vx, vy) / t), 0.0)

    # Smooth and bin orientation
    sx, sy = smooth_blocks(vx), smooth_blocks(vy)
    doubled = np.degrees(np.arctan2(sy, sx))
    angle = np.mod(doubled / 2.0 + 90.0, 180.0)
    orient = np.floor(np.mod(doubled + 191.25, 360.0) / 22.5).astype(np.int64) % 16
    zero = (sx == 0) & (sy == 0)
    orient[zero] = 0
    angle[zero] = np.nan

    # Segment and gain
    mean = sums["S1"] / 256.0
    variance = np.maximum(sums["S2"] / 256.0 - mean ** 2, 0.0)
    raw = (variance >= job.var_threshold) & (coh >= job.coh_threshold)
    foreground = close_open(raw)
    with np.errstate(divide="ignore"):
        gain = np.where(variance > 0, np.minimum(255.0, 32.0 * job.target_dev / np.sqrt(variance)), 255.0)

    # Estimate frequency
    freq = np.zeros((bh, bw), dtype=np.int64)
    valid = np.zeros((bh, bw), dtype=bool)
    period = np.full((bh, bw), np.nan)
    u = np.arange(32)[:, None] - 16.0
    v = np.arange(16)[None, :] - 8.0
    for r in range(bh):
        for c in range(bw):
            if not foreground[r, c]:
                continue
            theta = np.radians(11.25 * orient[r, c])
            cx, cy = 16.0 * c + 8.0, 16.0 * r + 8.0
            xs = np.clip(np.floor(cx + u * np.sin(theta) + v * np.cos(theta) + 0.5), 0, w - 1)
            ys = np.clip(np.floor(cy - u * np.cos(theta) + v * np.sin(theta) + 0.5), 0, h - 1)
            sig = [float(x) for x in pixels.astype(float)[ys.astype(int), xs.astype(int)].sum(axis=1)]
            f, n, span = peak_bin(sig)
            if n >= 2:
                period[r, c] = span / (n - 1.0)
            if f is not None:
                freq[r, c], valid[r, c] = f, True
    final_freq = frequency_fill(freq, valid, foreground, job.default_freq)
    return {
        "orient": orient, "angle": angle, "freq": final_freq, "freq_measured": valid,
        "period": period, "foreground": foreground, "raw": raw, "coherence": coh,
        "mean": mean, "gain": gain, "variance": variance,
    }


# Block map records

def pack_records(field):
    return ((field["orient"] & 15) | ((field["freq"] & 7) << 4)
            | (field["foreground"].astype(np.int64) << 7) | ((field["coherence"] & 255) << 8)
            | ((field["mean"] & 255) << 16) | ((field["gain"] & 255) << 24)).astype(np.int64)


def unpack_records(records):
    records = np.asarray(records, dtype=np.int64)
    return {
        "orient": records & 15,
        "freq": (records >> 4) & 7,
        "foreground": ((records >> 7) & 1).astype(bool),
        "coherence": (records >> 8) & 255,
        "mean": (records >> 16) & 255,
        "gain": (records >> 24) & 255,
    }


def write_map_hex(path, records):
    with open(path, "w") as handle:
        handle.write("".join("%08x\n" % int(r) for r in np.asarray(records).ravel()))


def read_map_hex(path, bh, bw):
    values = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("//")[0].strip()
            if not text:
                continue
            if text.startswith("@") or len(text) > 8:
                raise ValueError("%s:%d: expected one 32-bit record per line" % (path, number))
            values.append(int(text, 16))
    if len(values) != bh * bw:
        raise ValueError("%s holds %d records, expected %d" % (path, len(values), bh * bw))
    return np.array(values, dtype=np.int64).reshape(bh, bw)


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Run the fixed-point reference on a case and write map.hex and image.hex.")
    parser.add_argument("case", nargs="*", help="case names in the case folder")
    parser.add_argument("--all", action="store_true", help="run every case of ngb_prints")
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--kernels", default=None, help="kernels.hex, default in the case folder")
    parser.add_argument("--out", default="build/pygen/reference")
    add_job_arguments(parser)
    args = parser.parse_args(argv)
    job = job_from_arguments(args)
    names = ngb_prints.CASES if args.all else args.case
    if not names:
        parser.error("name a case or give --all")
    table = kernel_table_from_hex(args.kernels or os.path.join(args.cases, "kernels.hex"))
    os.makedirs(args.out, exist_ok=True)
    for name in names:
        pixels, _ = ngb_prints.load_case(args.cases, name)
        print("running fixed-point reference on %s (%s)" % (name, job.describe()), flush=True)
        field = fixed_field(pixels, job)
        image = fixed_image(pixels, field, job, table)
        write_map_hex(os.path.join(args.out, name + ".map.hex"), pack_records(field))
        ngb_prints.write_hex64(os.path.join(args.out, name + ".image.hex"),
                               ngb_prints.frame_words(image))
        print("  foreground blocks %d of %d, frequency measured in %d"
              % (field["foreground"].sum(), field["foreground"].size, field["freq_measured"].sum()))
    print("wrote %s" % args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
