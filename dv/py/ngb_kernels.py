#!/usr/bin/env python3
"""Gabor kernel set."""

import argparse
import os
import sys

import numpy as np

RADIUS = 7
SIZE = 2 * RADIUS + 1
COEFFICIENTS = 113
SIGMA = 4.0
PEAK = 511
ORIENTATIONS = 5
FREQUENCIES = 8
BINS = 16
WORDS_PER_KERNEL = 10
COEFFICIENTS_PER_WORD = 12
COEFFICIENT_BITS = 10


def bin_angle_deg(k):
    return 11.25 * k


def bin_period(f):
    return 5.625 + 1.25 * f


def gabor_float(theta_deg, period):
    """Return the zero-mean even Gabor scaled to a peak of 511, indexed [dr + 7, dc + 7]."""
    dr, dc = np.mgrid[-RADIUS:RADIUS + 1, -RADIUS:RADIUS + 1].astype(float)
    theta = np.radians(theta_deg)
    envelope = np.exp(-(dr ** 2 + dc ** 2) / (2.0 * SIGMA ** 2))
    g = envelope * np.cos(2.0 * np.pi * (dc * np.sin(theta) - dr * np.cos(theta)) / period)
    g0 = g - envelope * g.sum() / envelope.sum()
    return g0 * PEAK / np.abs(g0).max()


def gabor_odd_float(theta_deg, period):
    """Return the odd Gabor with the scale of the even one of the same angle and period, or
    a smaller one where the odd kernel would exceed the 10-bit peak."""
    dr, dc = np.mgrid[-RADIUS:RADIUS + 1, -RADIUS:RADIUS + 1].astype(float)
    theta = np.radians(theta_deg)
    envelope = np.exp(-(dr ** 2 + dc ** 2) / (2.0 * SIGMA ** 2))
    g = envelope * np.cos(2.0 * np.pi * (dc * np.sin(theta) - dr * np.cos(theta)) / period)
    g0 = g - envelope * g.sum() / envelope.sum()
    h = envelope * np.sin(2.0 * np.pi * (dc * np.sin(theta) - dr * np.cos(theta)) / period)
    return h * PEAK / max(np.abs(g0).max(), np.abs(h).max())


def round_half_away(values):
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def canonical_float(o, f):
    return gabor_float(bin_angle_deg(o), bin_period(f))


def canonical_quantized(o, f):
    return round_half_away(canonical_float(o, f)).astype(np.int64)


def canonical_odd_float(o, f):
    return gabor_odd_float(bin_angle_deg(o), bin_period(f))


def canonical_odd_quantized(o, f):
    return round_half_away(canonical_odd_float(o, f)).astype(np.int64)


# Dihedral transforms of the specification
TRANSFORMS = {
    0: lambda dr, dc: (dr, dc),
    1: lambda dr, dc: (dc, dr),
    2: lambda dr, dc: (dc, -dr),
    3: lambda dr, dc: (-dr, dc),
    4: lambda dr, dc: (-dr, -dc),
    5: lambda dr, dc: (-dc, -dr),
    6: lambda dr, dc: (-dc, dr),
    7: lambda dr, dc: (dr, -dc),
}


def bin_transform(k):
    """Return the canonical orientation and transform of orientation bin k."""
    if 0 <= k <= 4:
        return k, 0
    if 5 <= k <= 8:
        return 8 - k, 1
    if 9 <= k <= 12:
        return k - 8, 2
    if 13 <= k <= 15:
        return 16 - k, 3
    raise ValueError("orientation bin out of range: %r" % k)


def transform_kernel(canonical, t):
    """Apply transform t: K(dr, dc) = canonical(sr, sc)."""
    out = np.empty_like(canonical)
    for dr in range(-RADIUS, RADIUS + 1):
        for dc in range(-RADIUS, RADIUS + 1):
            sr, sc = TRANSFORMS[t](dr, dc)
            out[dr + RADIUS, dc + RADIUS] = canonical[sr + RADIUS, sc + RADIUS]
    return out


def bin_float(k, f):
    o, t = bin_transform(k)
    return transform_kernel(canonical_float(o, f), t)


def bin_quantized(k, f):
    o, t = bin_transform(k)
    return transform_kernel(canonical_quantized(o, f), t)


def coefficients(kernel):
    """Return the 113 stored coefficients, raster order up to the centre."""
    return kernel.ravel()[:COEFFICIENTS].copy()


def kernel_from_coefficients(coef):
    """Rebuild a 15 x 15 kernel from 113 coefficients by point symmetry."""
    flat = np.empty(SIZE * SIZE, dtype=np.asarray(coef).dtype)
    flat[:COEFFICIENTS] = coef
    flat[COEFFICIENTS:] = np.asarray(coef)[::-1][1:]
    return flat.reshape(SIZE, SIZE)


def odd_kernel_from_coefficients(coef):
    """Rebuild a 15 x 15 odd kernel from coefficients 0 to 111 by point antisymmetry."""
    coef = np.asarray(coef)
    flat = np.zeros(SIZE * SIZE, dtype=coef.dtype)
    flat[:COEFFICIENTS - 1] = coef[:COEFFICIENTS - 1]
    flat[COEFFICIENTS:] = -coef[:COEFFICIENTS - 1][::-1]
    return flat.reshape(SIZE, SIZE)


def kernel_words(coef):
    """Pack 113 coefficients into ten 128-bit integers."""
    mask = (1 << COEFFICIENT_BITS) - 1
    words = []
    for w in range(WORDS_PER_KERNEL):
        value = 0
        for j in range(COEFFICIENTS_PER_WORD):
            i = COEFFICIENTS_PER_WORD * w + j
            if i < COEFFICIENTS:
                value |= (int(coef[i]) & mask) << (COEFFICIENT_BITS * j)
        words.append(value)
    return words


def kernel_set_bytes(odd=False):
    """Return the 6,400-byte even or odd kernel image in memory order."""
    quantized = canonical_odd_quantized if odd else canonical_quantized
    data = bytearray()
    for o in range(ORIENTATIONS):
        for f in range(FREQUENCIES):
            for word in kernel_words(coefficients(quantized(o, f))):
                data += word.to_bytes(16, "little")
    return bytes(data)


def decode_kernel_set(data):
    """Return coefficients[q][i] from a kernel image."""
    mask = (1 << COEFFICIENT_BITS) - 1
    table = np.zeros((ORIENTATIONS * FREQUENCIES, COEFFICIENTS), dtype=np.int64)
    for q in range(ORIENTATIONS * FREQUENCIES):
        for w in range(WORDS_PER_KERNEL):
            offset = 16 * (WORDS_PER_KERNEL * q + w)
            value = int.from_bytes(data[offset:offset + 16], "little")
            for j in range(COEFFICIENTS_PER_WORD):
                i = COEFFICIENTS_PER_WORD * w + j
                if i < COEFFICIENTS:
                    c = (value >> (COEFFICIENT_BITS * j)) & mask
                    table[q, i] = c - (1 << COEFFICIENT_BITS) if c & 512 else c
    return table


def write_kernel_hex(path, odd=False):
    data = kernel_set_bytes(odd)
    with open(path, "w") as handle:
        for offset in range(0, len(data), 8):
            handle.write("%016x\n" % int.from_bytes(data[offset:offset + 8], "little"))


def read_kernel_hex(path):
    data = bytearray()
    with open(path) as handle:
        for line in handle:
            text = line.split("//")[0].strip()
            if text:
                data += int(text, 16).to_bytes(8, "little")
    if len(data) != 6400:
        raise ValueError("%s holds %d bytes, expected 6400" % (path, len(data)))
    return bytes(data)


def matched_response(kernel, theta_deg, period, amplitude):
    """Return the best response of a kernel to a stripe over all phases."""
    dr, dc = np.mgrid[-RADIUS:RADIUS + 1, -RADIUS:RADIUS + 1].astype(float)
    theta = np.radians(theta_deg)
    arg = 2.0 * np.pi * (dc * np.sin(theta) - dr * np.cos(theta)) / period
    even = (kernel * np.cos(arg)).sum()
    odd = (kernel * np.sin(arg)).sum()
    return amplitude * np.hypot(even, odd)


def recommend_shift(amplitude=40.0, target=100.0):
    """Return the output shift and the matched peak responses of each kernel."""
    peaks = np.zeros((ORIENTATIONS, FREQUENCIES))
    for o in range(ORIENTATIONS):
        for f in range(FREQUENCIES):
            peaks[o, f] = matched_response(canonical_quantized(o, f), bin_angle_deg(o),
                                           bin_period(f), amplitude)
    typical = float(np.median(peaks))
    shift = int(np.clip(np.rint(np.log2(typical / target)), 0, 31))
    return shift, peaks


def self_check():
    """Compare dihedral kernels with the direct formula and the packing round trip."""
    failures = 0
    for k in range(BINS):
        for f in range(FREQUENCIES):
            direct = gabor_float(bin_angle_deg(k), bin_period(f))
            error = np.abs(bin_float(k, f) - direct).max()
            if error > 1e-9:
                print("FAIL bin %d freq %d dihedral error %.3g" % (k, f, error))
                failures += 1
            quantized = bin_quantized(k, f)
            if np.abs(quantized - round_half_away(direct)).max() > 1:
                print("FAIL bin %d freq %d quantized kernel differs by more than 1" % (k, f))
                failures += 1
    for o in range(ORIENTATIONS):
        for f in range(FREQUENCIES):
            q = canonical_quantized(o, f)
            if not np.array_equal(kernel_from_coefficients(coefficients(q)), q):
                print("FAIL kernel %d is not point symmetric" % (8 * o + f))
                failures += 1
            if q.min() < -512 or q.max() > 511:
                print("FAIL kernel %d exceeds 10 bits" % (8 * o + f))
                failures += 1
    table = decode_kernel_set(kernel_set_bytes())
    for o in range(ORIENTATIONS):
        for f in range(FREQUENCIES):
            if not np.array_equal(table[8 * o + f], coefficients(canonical_quantized(o, f))):
                print("FAIL kernel %d packing round trip" % (8 * o + f))
                failures += 1
    failures += odd_self_check()
    return failures


def odd_self_check():
    """Check the odd set: antisymmetry, centre, zero sum, rounding and the round trip."""
    failures = 0
    table = decode_kernel_set(kernel_set_bytes(odd=True))
    for o in range(ORIENTATIONS):
        for f in range(FREQUENCIES):
            q = 8 * o + f
            stored = canonical_odd_quantized(o, f)
            unquantized = canonical_odd_float(o, f)
            if not np.array_equal(odd_kernel_from_coefficients(coefficients(stored)), stored):
                print("FAIL odd kernel %d is not point antisymmetric with centre 0" % q)
                failures += 1
            if abs(unquantized.sum()) > 1e-9:
                print("FAIL odd kernel %d does not sum to zero" % q)
                failures += 1
            if np.abs(stored - unquantized).max() > 0.5 or np.abs(stored).max() > PEAK:
                print("FAIL odd kernel %d is more than rounding off or outside 10 bits" % q)
                failures += 1
            if not np.array_equal(table[q], coefficients(stored)):
                print("FAIL odd kernel %d packing round trip" % q)
                failures += 1
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the Gabor kernel set.")
    parser.add_argument("--out", default="dv/tests/cases", help="case folder")
    parser.add_argument("--check", action="store_true", help="run the self check only")
    args = parser.parse_args(argv)

    print("checking dihedral transforms and packing", flush=True)
    failures = self_check()
    if failures:
        print("self check: %d failures" % failures)
        return 1
    print("self check passed")

    shift, peaks = recommend_shift()
    print("matched response to a stripe of amplitude 40, per orientation (rows) and frequency bin:")
    for o in range(ORIENTATIONS):
        print("  o=%d " % o + " ".join("%7.0f" % v for v in peaks[o]))
    print("recommended OUT_SHIFT %d: typical peak %.0f LSB, range %.0f to %.0f LSB"
          % (shift, np.median(peaks) / 2 ** shift, peaks.min() / 2 ** shift,
             peaks.max() / 2 ** shift))
    if args.check:
        return 0

    os.makedirs(args.out, exist_ok=True)
    for name, odd in (("kernels.hex", False), ("kernels_odd.hex", True)):
        path = os.path.join(args.out, name)
        write_kernel_hex(path, odd)
        print("wrote %s" % path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
