#!/usr/bin/env python3
"""Check the model's Python binding against NumPy and the kernel generator."""

import glob
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))

import ngb_model  # noqa: E402
import ngb_kernels  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")

# Registers of the case runs
ODD_SHIFT = 13
REGISTERS = dict(variance_threshold=100, coherence_threshold=40, target_deviation=40,
                 default_frequency=3, output_shift=13, output_offset=128, fill_value=255)

passed = 0
failed = 0


def check(condition, what):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print("FAIL %s" % what)


def numpy_sums(frame):
    """Return GXX, GYY, GXY, S1 and S2 per block with NumPy."""
    p = np.pad(frame.astype(np.int64), 1, mode="edge")
    gx = (p[:-2, 2:] + 2 * p[1:-1, 2:] + p[2:, 2:] - p[:-2, :-2] - 2 * p[1:-1, :-2] - p[2:, :-2])
    gy = (p[2:, :-2] + 2 * p[2:, 1:-1] + p[2:, 2:] - p[:-2, :-2] - 2 * p[:-2, 1:-1] - p[:-2, 2:])
    height, width = frame.shape

    def block_sum(values):
        return values.reshape(height // 16, 16, width // 16, 16).sum(axis=(1, 3))

    f = frame.astype(np.int64)
    return (block_sum(gx * gx), block_sum(gy * gy), block_sum(gx * gy), block_sum(f),
            block_sum(f * f))


def numpy_image(frame, records, kernel_bytes, registers):
    """Rebuild pass 3 from the records with NumPy and the generator's kernels."""
    height, width = frame.shape
    fields = ngb_model.decode_records(records)
    mean = np.repeat(np.repeat(fields["mean"].astype(np.int64), 16, 0), 16, 1)
    gain = np.repeat(np.repeat(fields["gain"].astype(np.int64), 16, 0), 16, 1)
    normalized = np.clip(((frame.astype(np.int64) - mean) * gain + 16) >> 5, -128, 127)
    padded = np.pad(normalized, 7, mode="edge")
    table = ngb_kernels.decode_kernel_set(bytes(kernel_bytes))
    shift = registers["output_shift"]
    image = np.full((height, width), registers["fill_value"], dtype=np.int64)
    for br in range(height // 16):
        for bc in range(width // 16):
            if not fields["foreground"][br, bc]:
                continue
            o, t = ngb_kernels.bin_transform(int(fields["orientation"][br, bc]))
            canonical = ngb_kernels.kernel_from_coefficients(table[8 * o + fields["frequency"][br, bc]])
            kernel = ngb_kernels.transform_kernel(canonical, t)
            acc = np.zeros((16, 16), dtype=np.int64)
            for dr in range(15):
                for dc in range(15):
                    window = padded[16 * br + dr:16 * br + dr + 16, 16 * bc + dc:16 * bc + dc + 16]
                    acc += int(kernel[dr, dc]) * window
            r = acc if shift == 0 else (acc + (1 << (shift - 1))) >> shift
            image[16 * br:16 * br + 16, 16 * bc:16 * bc + 16] = np.clip(
                r + registers["output_offset"], 0, 255)
    return image.astype(np.uint8)


def numpy_odd_image(frame, records, odd_kernel_bytes, odd_shift, blend):
    """Rebuild the odd image from the records with NumPy and the Python twin's odd kernels."""
    height, width = frame.shape
    fields = ngb_model.decode_records(records)
    mean = np.repeat(np.repeat(fields["mean"].astype(np.int64), 16, 0), 16, 1)
    gain = np.repeat(np.repeat(fields["gain"].astype(np.int64), 16, 0), 16, 1)
    normalized = np.clip(((frame.astype(np.int64) - mean) * gain + 16) >> 5, -128, 127)
    padded = np.pad(normalized, 7, mode="edge")
    foreground = fields["foreground"] == 1
    keys = sorted({(int(k), int(f)) for k, f in zip(fields["orientation"][foreground],
                                                     fields["frequency"][foreground])})
    acc = {}
    for key in keys:
        kernel = np.array(ngb_model.py_odd_block_kernel(odd_kernel_bytes, *key), dtype=np.int64)
        total = np.zeros((height, width), dtype=np.int64)
        for dr in range(15):
            for dc in range(15):
                if kernel[dr, dc]:
                    total += kernel[dr, dc] * padded[dr:dr + height, dc:dc + width]
        acc[key] = total
    odd = np.zeros((height, width), dtype=np.int64)
    sums = np.zeros((height, width), dtype=np.int64)
    for y in range(height):
        for x in range(width):
            br, bc = y // 16, x // 16
            if not foreground[br, bc]:
                continue
            own = (int(fields["orientation"][br, bc]), int(fields["frequency"][br, bc]))
            if not blend:
                sums[y, x] = acc[own][y, x]
                odd[y, x] = ngb_model.py_odd_pixel(sums[y, x], odd_shift)
                continue
            total = 0
            for (row, col), weight in zip(ngb_model.blend_blocks(fields["foreground"], y, x),
                                          ngb_model.blend_weights(y, x)):
                key = (int(fields["orientation"][row, col]), int(fields["frequency"][row, col]))
                total += (ngb_model.py_blend_odd_sign(key[0], own[0]) * int(weight)
                          * int(acc[key][y, x]))
            sums[y, x] = total
            odd[y, x] = ngb_model.py_blend_odd_pixel(total, odd_shift)
    return odd.astype(np.int8), sums


def check_quad_job(name, frame, records, kernel_bytes, odd_kernel_bytes, image):
    """Run quad mode in plain and blend mode and rebuild the odd image with NumPy."""
    registers = dict(REGISTERS, odd_shift=ODD_SHIFT)
    for blend in (0, 1):
        quad_records, quad_image, odd, trace = ngb_model.run_quad_job(
            frame, kernel_bytes, odd_kernel_bytes, trace=True, blend=blend, **registers)
        _, reference_image, _ = ngb_model.run_job(frame, kernel_bytes, blend=blend, **REGISTERS)
        check(np.array_equal(quad_records, records) and np.array_equal(quad_image, reference_image),
              "%s quad blend %d records and image equal QUAD clear" % (name, blend))
        expected, sums = numpy_odd_image(frame, records, odd_kernel_bytes, ODD_SHIFT, blend)
        check(np.array_equal(odd, expected), "%s quad blend %d odd image" % (name, blend))
        check(np.array_equal(trace["odd_sum"], sums), "%s quad blend %d odd sums" % (name, blend))
        _, _, cleared, _ = ngb_model.run_quad_job(frame, kernel_bytes, odd_kernel_bytes, quad=0,
                                                   blend=blend, **registers)
        check(not cleared.any(), "%s blend %d odd image is 0 with QUAD clear" % (name, blend))
        foreground = np.kron(ngb_model.decode_records(records)["foreground"] == 1,
                             np.ones((16, 16), dtype=bool))
        print("  quad blend %d: odd bytes from %d to %d, %d of %d foreground pixels saturate"
              % (blend, int(odd.min()), int(odd.max()),
                 int(((odd == 127) | (odd == -128))[foreground].sum()), int(foreground.sum())))


def check_odd_kernels(odd_kernel_bytes):
    """Check the odd block kernels against the twin and the direct kernel of every bin."""
    worst = 0.0
    for k in range(16):
        for f in range(8):
            model = ngb_model.odd_block_kernel(odd_kernel_bytes, k, f)
            check(np.array_equal(model, np.array(ngb_model.py_odd_block_kernel(
                odd_kernel_bytes, k, f))), "odd block kernel bin %d frequency %d" % (k, f))
            o, t = ngb_model.kernel_select(k)
            file = ngb_model.odd_coefficient_file(odd_kernel_bytes, 8 * o + f, t)
            check(np.array_equal(file, ngb_model.odd_sign(k) * model.ravel()[:113]),
                  "odd coefficient file bin %d frequency %d" % (k, f))

            # Compare with the kernel built from the bin's own direction, no table involved
            direct = np.clip(ngb_kernels.gabor_odd_float(11.25 * k, ngb_kernels.bin_period(f)),
                             -511, 511)
            error = np.abs(model - direct).max()
            worst = max(worst, error)
            check(error <= 0.5 + 1e-9, "odd block kernel bin %d frequency %d against its own "
                  "direction, %.2f off" % (k, f, error))
    print("  odd block kernels within %.3f of the direct kernel of their bin" % worst)


# Second transcription of the block field, plain Python integers

CORDIC_STEPS = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]
SEEDS = [4033, 3917, 3809, 3710, 3619, 3533, 3454, 3380, 3310, 3245, 3183, 3124, 3069, 3017,
         2967, 2919, 2874, 2831, 2789, 2750, 2712, 2675, 2641, 2607, 2574, 2543, 2513, 2484,
         2456, 2429, 2403, 2377, 2353, 2329, 2306, 2283, 2261, 2240, 2219, 2199, 2180, 2161,
         2142, 2124, 2106, 2089, 2072, 2056]
COSINE = [256, 251, 237, 213, 181, 142, 98, 50, 0, -50, -98, -142, -181, -213, -237, -251]
SINE = [0, 50, 98, 142, 181, 213, 237, 251, 256, 251, 237, 213, 181, 142, 98, 50]


def py_cordic(x, y):
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i, step in enumerate(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    return x, z % 65536


def py_gain(v, target):
    if v == 0:
        return 255
    for e in range(-4, 3):
        m = v << (-2 * e) if e <= 0 else v >> (2 * e)
        if 256 <= m <= 1023:
            break
    y0 = SEEDS[(m >> 4) - 16]
    b = (m * y0 * y0) >> 16
    y1 = (y0 * (196608 - b)) >> 17
    return min(255, (target * y1 + 2 ** (10 + e)) >> (11 + e))


def py_morphology(mask):
    bh, bw = len(mask), len(mask[0])

    def step(m, dilate):
        out = [[0] * bw for _ in range(bh)]
        for r in range(bh):
            for c in range(bw):
                values = [m[rr][cc] for rr in range(r - 1, r + 2) for cc in range(c - 1, c + 2)
                          if 0 <= rr < bh and 0 <= cc < bw]
                out[r][c] = int(any(values)) if dilate else int(all(values))
        return out

    return step(step(step(step(mask, True), False), False), True)


def py_bin(sig):
    s = [None] + [sig[i - 1] + 2 * sig[i] + sig[i + 1] for i in range(1, 31)]
    peaks = [i for i in range(2, 30) if s[i] > s[i - 1] and s[i] >= s[i + 1]]
    n = len(peaks)
    if n < 2:
        return -1
    span = peaks[-1] - peaks[0]
    if 4 * span < 20 * (n - 1) or 4 * span > 60 * (n - 1):
        return -1
    return sum(1 for e in (25, 30, 35, 40, 45, 50, 55) if 4 * span >= e * (n - 1))


def py_field(frame, gxx, gyy, gxy, s1, s2, registers):
    """Return every block-field value of the model trace, from the sums."""
    height, width = frame.shape
    bh, bw = gxx.shape
    out = {name: np.zeros((bh, bw), dtype=np.int64) for name in (
        "vx", "vy", "t", "coherence", "sx", "sy", "orientation", "gain", "raw_mask",
        "final_mask", "measured_frequency", "frequency")}
    for r in range(bh):
        for c in range(bw):
            vx = (int(gxx[r, c]) - int(gyy[r, c])) >> 10
            vy = (2 * int(gxy[r, c])) >> 10
            t = (int(gxx[r, c]) + int(gyy[r, c])) >> 10
            coh = 0 if t == 0 else min(255, (155 * py_cordic(vx, vy)[0]) // t)
            variance = (256 * int(s2[r, c]) - int(s1[r, c]) ** 2) >> 16
            out["vx"][r, c], out["vy"][r, c], out["t"][r, c], out["coherence"][r, c] = vx, vy, t, coh
            out["gain"][r, c] = py_gain(variance, registers["target_deviation"])
            out["raw_mask"][r, c] = int(variance >= registers["variance_threshold"]
                                        and coh >= registers["coherence_threshold"])
    weights = [1, 2, 3, 2, 1]
    for r in range(bh):
        for c in range(bw):
            sx = sy = 0
            for di in range(-2, 3):
                for dj in range(-2, 3):
                    if 0 <= r + di < bh and 0 <= c + dj < bw:
                        w = weights[di + 2] * weights[dj + 2]
                        sx += w * int(out["vx"][r + di, c + dj])
                        sy += w * int(out["vy"][r + di, c + dj])
            out["sx"][r, c], out["sy"][r, c] = sx, sy
            out["orientation"][r, c] = 0 if sx == 0 and sy == 0 else (
                ((py_cordic(sx, sy)[1] + 34816) % 65536) >> 12)
    final = py_morphology(out["raw_mask"].tolist())
    out["final_mask"][:] = final
    valid = {}
    for r in range(bh):
        for c in range(bw):
            if not final[r][c]:
                out["measured_frequency"][r, c] = -2
                continue
            k = int(out["orientation"][r, c])
            cx, cy = 16 * c + 8, 16 * r + 8
            sig = []
            for i in range(32):
                total = 0
                for j in range(16):
                    u, v = i - 16, j - 8
                    x = min(max((256 * cx + u * SINE[k] + v * COSINE[k] + 128) >> 8, 0), width - 1)
                    y = min(max((256 * cy - u * COSINE[k] + v * SINE[k] + 128) >> 8, 0), height - 1)
                    total += int(frame[y, x])
                sig.append(total)
            out["measured_frequency"][r, c] = py_bin(sig)
            if out["measured_frequency"][r, c] >= 0:
                valid[(r, c)] = int(out["measured_frequency"][r, c])
    for _ in range(4):
        new = dict(valid)
        for r in range(bh):
            for c in range(bw):
                if not final[r][c] or (r, c) in valid:
                    continue
                bins = [valid[(rr, cc)] for rr in range(r - 1, r + 2) for cc in range(c - 1, c + 2)
                        if (rr, cc) != (r, c) and (rr, cc) in valid]
                if bins:
                    new[(r, c)] = (2 * sum(bins) + len(bins)) // (2 * len(bins))
        valid = new
    for r in range(bh):
        for c in range(bw):
            out["frequency"][r, c] = (valid.get((r, c), registers["default_frequency"])
                                      if final[r][c] else 0)
    return out


# Worked example of the blend mode section of the specification
EXAMPLE = dict(case="loop_256x400", y=53, x=108, blocks=[(3, 6), (3, 7), (2, 6), (2, 7)],
               weights=[621, 243, 115, 45], kernels={(15, 4): (736, -278620), (15, 2): (288, -130085)},
               total=-242528800, blended=99, plain=94)


def check_blend_example(frame, records, kernel_bytes, image, blend_image):
    """Recompute the worked example from the binding's pieces."""
    fields = ngb_model.decode_records(records)
    y, x = EXAMPLE["y"], EXAMPLE["x"]
    weights = ngb_model.blend_weights(y, x)
    blocks = ngb_model.blend_blocks(fields["foreground"], y, x)
    check(weights.tolist() == EXAMPLE["weights"], "example weights %s" % weights.tolist())
    check(blocks == EXAMPLE["blocks"], "example blocks %s" % blocks)
    mean = np.repeat(np.repeat(fields["mean"].astype(np.int64), 16, 0), 16, 1)
    gain = np.repeat(np.repeat(fields["gain"].astype(np.int64), 16, 0), 16, 1)
    normalized = np.clip(((frame.astype(np.int64) - mean) * gain + 16) >> 5, -128, 127)
    merged = {}
    acc = []
    for (br, bc), weight in zip(blocks, weights):
        key = (int(fields["orientation"][br, bc]), int(fields["frequency"][br, bc]))
        value = ngb_model.correlate(normalized, y, x, ngb_model.block_kernel(kernel_bytes, *key))
        merged[key] = (merged.get(key, (0, value))[0] + int(weight), value)
        acc.append(value)
    check(merged == EXAMPLE["kernels"], "example kernels, weights and acc %s" % merged)
    total = ngb_model.blend_sum(acc, weights)
    check(total == EXAMPLE["total"], "example S %d" % total)
    check(ngb_model.blend_output_pixel(total, REGISTERS["output_shift"],
                                       REGISTERS["output_offset"]) == EXAMPLE["blended"],
          "example output byte")
    check(blend_image[y, x] == EXAMPLE["blended"] and image[y, x] == EXAMPLE["plain"],
          "example pixel in the blend and plain images, %d and %d" % (blend_image[y, x],
                                                                     image[y, x]))


def check_blend_job(name, frame, records, kernel_bytes, image):
    """Run blend mode and check what must equal plain mode."""
    blend_records, blend_image, _ = ngb_model.run_job(frame, kernel_bytes, blend=1, **REGISTERS)
    check(np.array_equal(blend_records, records), "%s blend records equal plain" % name)
    fields = ngb_model.decode_records(records)
    foreground = fields["foreground"] == 1
    key = np.where(foreground, fields["orientation"] * 8 + fields["frequency"], -1)
    bh, bw = key.shape
    background = ~np.kron(foreground, np.ones((16, 16), dtype=bool))
    check((blend_image[background] == REGISTERS["fill_value"]).all(),
          "%s blend background is the fill value" % name)

    # A block whose foreground neighbours all share its kernel filters as in plain mode
    uniform = 0
    for br in range(bh):
        for bc in range(bw):
            neighbours = key[max(0, br - 1):br + 2, max(0, bc - 1):bc + 2]
            if not foreground[br, bc] or not (neighbours[neighbours >= 0] == key[br, bc]).all():
                continue
            uniform += 1
            block = (slice(16 * br, 16 * br + 16), slice(16 * bc, 16 * bc + 16))
            check(np.array_equal(blend_image[block], image[block]),
                  "%s blend block (%d, %d) with one kernel equals plain" % (name, br, bc))
    changed = int((blend_image != image)[~background].sum())
    print("  blend mode: %d blocks with one kernel around them, %d of %d foreground pixels "
          "differ from plain mode" % (uniform, changed, int((~background).sum())))
    if name == EXAMPLE["case"]:
        check_blend_example(frame, records, kernel_bytes, image, blend_image)


def numpy_subiteration(pixels, subiteration):
    """Return one Zhang and Suen subiteration of a 0/1 image with NumPy, and the removals."""
    p = np.pad(pixels.astype(np.int64), 1)
    height, width = pixels.shape

    def at(dy, dx):
        return p[1 + dy:1 + dy + height, 1 + dx:1 + dx + width]

    # Take P2 to P9 clockwise from north
    n = [at(-1, 0), at(-1, 1), at(0, 1), at(1, 1), at(1, 0), at(1, -1), at(0, -1), at(-1, -1)]
    b = sum(n)
    a = sum((n[k] == 0) & (n[(k + 1) % 8] == 1) for k in range(8))
    p2, p4, p6, p8 = n[0], n[2], n[4], n[6]
    if subiteration == 0:
        keep = (p2 * p4 * p6 == 1) | (p4 * p6 * p8 == 1)
    else:
        keep = (p2 * p4 * p8 == 1) | (p2 * p6 * p8 == 1)
    remove = (pixels == 1) & (b >= 2) & (b <= 6) & (a == 1) & ~keep
    out = pixels.copy()
    out[remove] = 0
    return out, int(remove.sum())


def numpy_thin(pixels, max_iterations):
    """Return the skeleton and the status with NumPy, from the specification's stop rule."""
    out = pixels.copy()
    iterations = converged = run = 0
    while run < max_iterations:
        out, first = numpy_subiteration(out, 0)
        out, second = numpy_subiteration(out, 1)
        run += 1
        if first + second == 0:
            converged = 1
            break
        iterations += 1
    passes = 2 if max_iterations == 0 else 2 * run + 1
    return out, dict(iterations=iterations, converged=converged, passes=passes)


def shape(rows):
    return np.array([[1 if c == "#" else 0 for c in row] for row in rows], dtype=np.uint8)


def check_thin_steps():
    """Check the thinning steps on hand-worked shapes and on random images."""
    bar = shape([".........", ".#######.", ".#######.", ".#######.", "........."])
    skeleton = shape([".........", ".........", "..####...", ".........", "........."])
    out, removed = ngb_model.thin_subiteration(bar, 0)
    check(removed == 10, "bar first subiteration removes 10, got %d" % removed)
    out, removed = ngb_model.thin_subiteration(out, 1)
    check(removed == 7 and np.array_equal(out, skeleton), "bar second subiteration")
    out, status = ngb_model.thin(bar, 15)
    check(np.array_equal(out, skeleton) and status == dict(iterations=1, converged=1, passes=5),
          "bar skeleton and status %s" % status)
    out, status = ngb_model.thin(bar, 0)
    check(np.array_equal(out, bar) and status == dict(iterations=0, converged=0, passes=2),
          "bar at MAX_ITER 0, status %s" % status)
    square = shape(["....", ".##.", ".##.", "...."])
    out, status = ngb_model.thin(square, 15)
    check(out.sum() == 0 and status == dict(iterations=1, converged=1, passes=5),
          "2 x 2 square removed, status %s" % status)
    check(ngb_model.thin_pass_bound(256, 400) == 2032, "pass bound 256 x 400")
    check(ngb_model.thin_pass_bound(80, 80) == 272, "pass bound 80 x 80")
    check(ngb_model.thin_status_word(dict(iterations=3, converged=1, passes=9)) == 0x103,
          "THIN_STATUS word")

    # Compare random images with NumPy at every MAX_ITER
    generator = np.random.default_rng(7)
    for trial in range(40):
        height = int(generator.integers(3, 40))
        width = int(generator.integers(3, 140))
        density = generator.uniform(0.2, 0.9)
        pixels = (generator.random((height, width)) < density).astype(np.uint8)
        subiteration = trial % 2
        seen, seen_removed = ngb_model.thin_subiteration(pixels, subiteration)
        expected, expected_removed = numpy_subiteration(pixels, subiteration)
        check(np.array_equal(seen, expected) and seen_removed == expected_removed,
              "random %d x %d subiteration %d" % (height, width, subiteration))
        limit = trial % 16
        seen, seen_status = ngb_model.thin(pixels, limit)
        expected, expected_status = numpy_thin(pixels, limit)
        check(np.array_equal(seen, expected) and seen_status == expected_status,
              "random %d x %d thinning at MAX_ITER %d" % (height, width, limit))
        packed = ngb_model.pack_bits(pixels)
        check(packed.shape == (height, 8 * ((width + 63) // 64))
              and np.array_equal(ngb_model.unpack_bits(packed, width), pixels)
              and not np.unpackbits(packed, axis=1, bitorder="little")[:, width:].any(),
              "random %d x %d packing, bits past W zero" % (height, width))


def check_thin_job(name, frame, records, kernel_bytes, image, trace):
    """Check a thin job against the job with THIN clear and the NumPy thinning."""
    height, width = frame.shape
    threshold, polarity, limit = 128, 0, 15
    thin_records, thin_image, _, binary, skeleton, status, _ = ngb_model.run_thin_job(
        frame, kernel_bytes, thin_threshold=threshold, thin_polarity=polarity,
        thin_max_iterations=limit, **REGISTERS)
    check(np.array_equal(thin_records, records) and np.array_equal(thin_image, image),
          "%s thin job keeps the map and the image" % name)

    # Binarize with NumPy from the image and the final mask
    mask = np.repeat(np.repeat(trace["final_mask"], 16, 0), 16, 1)
    pixels = ((mask == 1) & (image < threshold)).astype(np.uint8)
    check(np.array_equal(ngb_model.binarize(image, trace["final_mask"], threshold, polarity),
                         pixels), "%s binarize" % name)
    check(np.array_equal(ngb_model.unpack_bits(binary, width), pixels)
          and binary.shape == (height, ngb_model.bit_row_bytes(width)),
          "%s binary image" % name)
    expected, expected_status = numpy_thin(pixels, limit)
    check(np.array_equal(ngb_model.unpack_bits(skeleton, width), expected),
          "%s skeleton against NumPy" % name)
    check(status == expected_status, "%s status %s, NumPy %s" % (name, status, expected_status))
    print("  thin: %d ridge pixels, %d skeleton pixels, %d iterations, converged %d, "
          "%d passes, pass bound %d" % (pixels.sum(), expected.sum(), status["iterations"],
                                         status["converged"], status["passes"],
                                         ngb_model.thin_pass_bound(width, height)))

    # Check that THIN clear gives zero bit images
    _, _, _, binary, skeleton, status, _ = ngb_model.run_thin_job(
        frame, kernel_bytes, thin=0, thin_threshold=threshold, **REGISTERS)
    check(not binary.any() and not skeleton.any()
          and status == dict(iterations=0, converged=0, passes=0),
          "%s THIN clear gives nothing" % name)


def angle_distance(bin_value, degrees):
    difference = (bin_value * 11.25 - degrees) % 180.0
    return min(difference, 180.0 - difference) / 11.25


def main():
    print("test: binding values", flush=True)
    check(ngb_model.cordic(1000, 0) == (1649, 11), "cordic(1000, 0)")
    check(ngb_model.gain(400, 40) == 64, "gain(400, 40)")
    check(ngb_model.orientation_bin(0, 0) == 0, "zero vector bin")
    check(ngb_model.frequency_bin(np.zeros(32)) == -1, "flat signature fails")

    print("test: block kernels against the kernel generator", flush=True)
    kernel_bytes = np.frombuffer(ngb_kernels.kernel_set_bytes(), dtype=np.uint8)
    for k in range(16):
        for f in range(8):
            model = ngb_model.block_kernel(kernel_bytes, k, f)
            check(np.array_equal(model, ngb_kernels.bin_quantized(k, f)),
                  "block kernel bin %d frequency %d" % (k, f))
            o, t = ngb_model.kernel_select(k)
            check(np.array_equal(ngb_model.coefficient_file(kernel_bytes, 8 * o + f, t),
                                 model.ravel()[:113]), "coefficient file bin %d" % k)

    print("test: odd kernels against the Python twin and their own directions", flush=True)
    odd_kernel_bytes = np.frombuffer(ngb_kernels.kernel_set_bytes(odd=True), dtype=np.uint8)
    committed_odd = ngb_model.read_kernels(os.path.join(CASES, "kernels_odd.hex"))
    check(np.array_equal(committed_odd, odd_kernel_bytes), "kernels_odd.hex matches the generator")
    check_odd_kernels(committed_odd)
    check([ngb_model.odd_sign(k) for k in range(16)] == [ngb_model.py_odd_sign(k) for k in range(16)],
          "odd signs equal the twin")
    for acc in (-70000, -4097, -4096, -1, 0, 1, 4095, 4096, 1040383, 1040384):
        for shift in (0, 1, 12, 13, 31):
            check(ngb_model.odd_pixel(acc, shift) == ngb_model.py_odd_pixel(acc, shift),
                  "odd byte of %d at shift %d" % (acc, shift))
            check(ngb_model.blend_odd_pixel(1000 * acc, shift)
                  == ngb_model.py_blend_odd_pixel(1000 * acc, shift),
                  "blend odd byte of %d at shift %d" % (1000 * acc, shift))
    for own in range(16):
        for term in range(16):
            check(ngb_model.blend_odd_sign(term, own) == ngb_model.py_blend_odd_sign(term, own),
                  "blend odd sign of bins %d and %d" % (term, own))

    print("test: thinning steps", flush=True)
    check_thin_steps()

    names = sorted(os.path.basename(path)[:-len(".frame.hex")]
                   for path in glob.glob(os.path.join(CASES, "*.frame.hex")))
    check(len(names) > 0, "cases found in %s" % CASES)
    committed = ngb_model.read_kernels(os.path.join(CASES, "kernels.hex"))
    check(np.array_equal(committed, kernel_bytes), "kernels.hex matches the generator")
    for name in names:
        with open(os.path.join(CASES, name + ".json")) as handle:
            meta = json.load(handle)
        frame = ngb_model.read_frame(os.path.join(CASES, name + ".frame.hex"), meta["width"],
                                     meta["height"])
        print("test: case %s" % name, flush=True)
        records, image, trace = ngb_model.run_job(frame, committed, trace=True, **REGISTERS)

        # Compare pass 1 sums with NumPy
        gxx, gyy, gxy, s1, s2 = numpy_sums(frame)
        check(np.array_equal(trace["gxx"], gxx) and np.array_equal(trace["gyy"], gyy)
              and np.array_equal(trace["gxy"], gxy), "%s gradient sums" % name)
        check(np.array_equal(trace["pixel_sum"], s1) and np.array_equal(trace["square_sum"], s2),
              "%s pixel sums" % name)
        check(np.array_equal(trace["mean"], (s1 + 128) >> 8), "%s mean" % name)
        check(np.array_equal(trace["variance"], (256 * s2 - s1 * s1) >> 16), "%s variance" % name)
        check(np.array_equal(trace["records"], records), "%s trace records" % name)

        # Compare the block field with the second transcription
        field = py_field(frame, gxx, gyy, gxy, s1, s2, REGISTERS)
        for key, values in field.items():
            check(np.array_equal(trace[key], values), "%s %s" % (name, key))

        # Compare pass 3 with NumPy and the generator's kernels
        check(np.array_equal(numpy_image(frame, records, committed, REGISTERS), image),
              "%s image" % name)

        # Check blend mode against plain mode
        check_blend_job(name, frame, records, committed, image)

        # Check quad mode on the small cases, and on one print of the largest size
        if frame.size <= 128 * 128 or name == "loop_256x400":
            check_quad_job(name, frame, records, committed, committed_odd, image)

        # Check thin mode on the same cases
        if frame.size <= 128 * 128 or name == "loop_256x400":
            check_thin_job(name, frame, records, committed, image, trace)

        # Report orientation against the analytic field
        fields = ngb_model.decode_records(records)
        truth = meta.get("block_orientation_deg")
        within = total = 0
        for br in range(records.shape[0]):
            for bc in range(records.shape[1]):
                angle = truth[br][bc] if truth else None
                if angle is None or not fields["foreground"][br, bc]:
                    continue
                total += 1
                within += angle_distance(int(fields["orientation"][br, bc]), angle) <= 1.0
        print("  %d of %d blocks foreground, orientation within one bin of the analytic field "
              "in %s, frequency bins %s" % (
                  int(fields["foreground"].sum()), records.size,
                  "%d of %d" % (within, total) if total else "no blocks",
                  np.bincount(fields["frequency"][fields["foreground"] == 1].ravel(),
                              minlength=8).tolist()))

    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
