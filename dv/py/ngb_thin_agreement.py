#!/usr/bin/env python3
"""Compare the C model's thinning with the NumPy reference and with scikit-image on the synthetic
prints."""

import argparse
import glob
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import ngb_model  # noqa: E402
import ngb_thin_reference as reference  # noqa: E402

PRINT_GENERATOR = "dv/py/ngb_prints.py"
# Job registers of the testbench's data jobs, and the thinning settings of the comparison
JOB = {"variance_threshold": 100, "coherence_threshold": 40, "target_deviation": 40,
       "default_frequency": 3, "output_shift": 13, "output_offset": 128, "fill_value": 255}
THRESHOLD = 128
POLARITY = 0
MAX_ITERATIONS = 15
# Random frames of the per-pixel check of the vectorised rule
SCALAR_FRAMES = 12


def scalar_subiteration(pixels, which):
    """One subiteration pixel by pixel, the rule as the specification states it."""
    height, width = pixels.shape

    def at(y, x):
        return int(pixels[y, x]) if 0 <= y < height and 0 <= x < width else 0

    result = pixels.copy()
    for y in range(height):
        for x in range(width):
            if not pixels[y, x]:
                continue
            p2, p3, p4, p5, p6, p7, p8, p9 = (at(y - 1, x), at(y - 1, x + 1), at(y, x + 1),
                                              at(y + 1, x + 1), at(y + 1, x), at(y + 1, x - 1),
                                              at(y, x - 1), at(y - 1, x - 1))
            ring = [p2, p3, p4, p5, p6, p7, p8, p9, p2]
            count = sum(ring[:8])
            steps = sum(1 for k in range(8) if ring[k] == 0 and ring[k + 1] == 1)
            if which == 0:
                products = p2 * p4 * p6 == 0 and p4 * p6 * p8 == 0
            else:
                products = p2 * p4 * p8 == 0 and p2 * p6 * p8 == 0
            if 2 <= count <= 6 and steps == 1 and products:
                result[y, x] = 0
    return result


def check_scalar(seed):
    """Compare the vectorised subiterations with the per-pixel rule on random frames."""
    rng = np.random.default_rng(seed)
    for index in range(SCALAR_FRAMES):
        height = int(rng.integers(3, 40))
        width = int(rng.integers(3, 140))
        pixels = (rng.random((height, width)) < rng.uniform(0.3, 0.9)).astype(np.uint8)
        for which in (0, 1):
            vectorised, _ = reference.subiteration(pixels, which)
            if not np.array_equal(vectorised, scalar_subiteration(pixels, which)):
                return "frame %d (%d x %d), subiteration %d differs" % (index, width, height,
                                                                       which + 1)
    return ""


def print_cases(case_dir):
    names = []
    for path in sorted(glob.glob(os.path.join(case_dir, "*.json"))):
        with open(path) as handle:
            if json.load(handle).get("generator") == PRINT_GENERATOR:
                names.append(os.path.basename(path)[:-len(".json")])
    return names


def model_thin_job(frame, kernel_bytes, odd_kernel_bytes):
    """Run the C model's whole job with THIN set. Return the image, the block mask, the binary
    image and the skeleton as 0/1 pixels and the status."""
    height, width = frame.shape
    records, image, _, binary, skeleton, status, _ = ngb_model.run_thin_job(
        frame, kernel_bytes, odd_kernel_bytes, thin=1, thin_threshold=THRESHOLD,
        thin_polarity=POLARITY, thin_max_iterations=MAX_ITERATIONS, **JOB)
    binary = reference.unpack_bits(np.asarray(binary, dtype=np.uint8).ravel(), width, height)
    skeleton = reference.unpack_bits(np.asarray(skeleton, dtype=np.uint8).ravel(), width, height)
    return image, (records >> 7) & 1, binary, skeleton, status


def compare_print(name, frame, kernel_bytes, odd_kernel_bytes, skeletonize):
    """Check one print. Return the failures and the skimage agreement counts."""
    failures = []
    image, foreground, binary, skeleton, status = model_thin_job(frame, kernel_bytes,
                                                                 odd_kernel_bytes)

    # Check the binary image and the skeleton bit for bit
    expected_binary = reference.binarize(image, foreground, THRESHOLD, POLARITY)
    expected, expected_status = reference.thin(expected_binary, MAX_ITERATIONS)
    if not np.array_equal(binary, expected_binary):
        failures.append("binary image differs in %d pixels"
                        % int((binary != expected_binary).sum()))
    if not np.array_equal(skeleton, expected):
        failures.append("skeleton differs from the NumPy thinning in %d pixels"
                        % int((skeleton != expected).sum()))
    for field in ("iterations", "converged", "passes"):
        if int(status[field]) != expected_status[field]:
            failures.append("%s is %d, the NumPy thinning gives %d"
                            % (field, int(status[field]), expected_status[field]))

    # Measure the agreement with scikit-image on the same binary image
    other = skeletonize(expected_binary.astype(bool), method="zhang").astype(np.uint8)
    equal = int((other == skeleton).sum())
    either = int(((other | skeleton) == 1).sum())
    both = int(((other & skeleton) == 1).sum())
    counts = (equal, skeleton.size, both, either)
    print("thin %s: %d ridge pixels in the binary image, %d in the skeleton, %d iterations, "
          "converged %d; scikit-image has %d, pixels equal %.2f%%, ridge pixels equal %.2f%%"
          % (name, int(expected_binary.sum()), int(skeleton.sum()), expected_status["iterations"],
             expected_status["converged"], int(other.sum()), 100.0 * equal / skeleton.size,
             100.0 * both / either if either else 100.0), flush=True)
    return failures, counts


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default=os.path.join(ROOT, "dv", "tests", "cases"),
                        help="case folder")
    parser.add_argument("names", nargs="*", help="prints to check, all by default")
    args = parser.parse_args(argv)
    passed = 0
    failed = 0

    # Check the vectorised rule against the per-pixel rule
    problem = check_scalar(1)
    if problem:
        print("thin per-pixel rule: FAIL, %s" % problem, flush=True)
        failed += 1
    else:
        print("thin per-pixel rule: PASS, %d random frames" % SCALAR_FRAMES, flush=True)
        passed += 1

    try:
        from skimage.morphology import skeletonize
    except ImportError as error:
        print("thin: FAIL, scikit-image is missing (%s)" % error)
        print("%d passed, %d failed" % (passed, failed + 1))
        return 1

    kernel_bytes = ngb_model.read_kernels(os.path.join(args.cases, "kernels.hex"))
    odd_kernel_bytes = ngb_model.read_kernels(os.path.join(args.cases, "kernels_odd.hex"))
    names = args.names or print_cases(args.cases)
    if not names:
        print("thin: FAIL, no synthetic prints in %s" % args.cases)
        failed += 1
    totals = np.zeros(4, dtype=np.int64)
    for name in names:
        try:
            frame = ngb_model.read_frame(os.path.join(args.cases, name + ".frame.hex"),
                                         *_size(args.cases, name))
            failures, counts = compare_print(name, frame, kernel_bytes, odd_kernel_bytes,
                                             skeletonize)
        except Exception as error:  # a check that cannot run fails
            failures = ["cannot run: %s: %s" % (type(error).__name__, error)]
            counts = (0, 0, 0, 0)
        totals += np.array(counts, dtype=np.int64)
        if failures:
            print("thin %s: FAIL, %s" % (name, "; ".join(failures)), flush=True)
            failed += 1
        else:
            print("thin %s: PASS" % name, flush=True)
            passed += 1

    if totals[1] and totals[3]:
        print("thin: scikit-image over all prints: pixels equal %.2f%%, ridge pixels equal %.2f%% "
              "(ridge pixels of both skeletons over those of either)"
              % (100.0 * totals[0] / totals[1], 100.0 * totals[2] / totals[3]))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


def _size(case_dir, name):
    with open(os.path.join(case_dir, name + ".json")) as handle:
        meta = json.load(handle)
    return meta["width"], meta["height"]


if __name__ == "__main__":
    sys.exit(main())
