#!/usr/bin/env python3
"""Accuracy targets of one job."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ngb_kernels  # noqa: E402
import ngb_prints  # noqa: E402
import ngb_reference  # noqa: E402

ORIENT_REFERENCE_TARGET = 98.0
ORIENT_ANALYTIC_TARGET = 95.0
FILTER_MAX_TARGET = 4.0
FILTER_MEAN_TARGET = 0.5
BIN_WIDTH = 11.25


def circular_bin_distance(a, b):
    d = np.abs(np.asarray(a) - np.asarray(b)) % 16
    return np.minimum(d, 16 - d)


def circular_angle_distance(a, b):
    d = np.abs(np.asarray(a, dtype=float) - np.asarray(b, dtype=float)) % 180.0
    return np.minimum(d, 180.0 - d)


def float_kernel(k, f):
    return ngb_kernels.gabor_float(ngb_kernels.bin_angle_deg(int(k)), ngb_kernels.bin_period(int(f)))


def float_normalized(pixels, rtl):
    ones = np.ones((ngb_reference.BLOCK, ngb_reference.BLOCK))
    mean = np.kron(rtl["mean"].astype(float), ones)
    gain = np.kron(rtl["gain"].astype(float), ones)
    return np.clip((pixels.astype(float) - mean) * gain / 32.0, -128.0, 127.0)


def float_filter(pixels, rtl, job):
    """Return SciPy's float result with the RTL's block maps."""
    from scipy import ndimage

    ones = np.ones((ngb_reference.BLOCK, ngb_reference.BLOCK))
    norm = float_normalized(pixels, rtl)
    out = np.full(pixels.shape, float(job.fill_value))
    fg = rtl["foreground"]
    for k, f in sorted({(int(k), int(f)) for k, f in zip(rtl["orient"][fg], rtl["freq"][fg])}):
        acc = ndimage.correlate(norm, float_kernel(k, f), mode="nearest")
        value = np.clip(np.floor(acc / 2.0 ** job.out_shift + job.out_offset + 0.5), 0, 255)
        blocks = fg & (rtl["orient"] == k) & (rtl["freq"] == f)
        mask = np.kron(blocks, ones).astype(bool)
        out[mask] = value[mask]
    return out


def float_blend_filter(pixels, rtl, job):
    """Return SciPy's float result in blend mode with the RTL's block maps."""
    from scipy import ndimage

    norm = float_normalized(pixels, rtl)
    keys, index = ngb_reference.blend_keys(
        {"foreground": rtl["foreground"], "orient": rtl["orient"], "freq": rtl["freq"]})
    correlations = [ndimage.correlate(norm, float_kernel(k, f), mode="nearest") for k, f in keys]
    total = ngb_reference.blend_sum(rtl, correlations, index) / float(ngb_reference.BLEND_ONE)
    value = np.clip(np.floor(total / 2.0 ** job.out_shift + job.out_offset + 0.5), 0, 255)
    mask = np.kron(rtl["foreground"], np.ones((16, 16))).astype(bool)
    return np.where(mask, value, float(job.fill_value))


def filter_error(pixels, rtl, image, job, blend=False):
    """Return the absolute error of every foreground pixel against the float filter."""
    expected = (float_blend_filter if blend else float_filter)(pixels, rtl, job)
    fg_pixels = np.kron(rtl["foreground"], np.ones((16, 16))).astype(bool)
    return np.abs(image.astype(float) - expected)[fg_pixels]


def check_blend_accuracy(pixels, rtl, image, job, report):
    """Judge a blend-mode image against the float blend with the plain-mode bounds."""
    error = filter_error(pixels, rtl, image, job, blend=True)
    if not error.size:
        report.figure("(3) blend filter error over fg pixels", "no pixels", "<= 4, 0.5",
                      report.allow_empty, "nothing to measure")
        return error
    report.figure("(3c) blend filter max abs error over fg pixels", "%.0f LSB" % error.max(),
                  "<= %.0f" % FILTER_MAX_TARGET, error.max() <= FILTER_MAX_TARGET,
                  "%d pixels" % error.size)
    report.figure("(3d) blend filter mean abs error over fg pixels", "%.3f LSB" % error.mean(),
                  "<= %.1f" % FILTER_MEAN_TARGET, error.mean() <= FILTER_MEAN_TARGET)
    bg_pixels = ~np.kron(rtl["foreground"], np.ones((16, 16))).astype(bool)
    wrong = int((image[bg_pixels] != job.fill_value).sum())
    report.figure("(4b) blend bg pixels equal to FILL_VALUE", "%d wrong" % wrong, "0 wrong",
                  wrong == 0, "%d pixels" % int(bg_pixels.sum()))
    return error


def float_odd_filter(pixels, rtl, job, blend=False):
    """Return SciPy's float odd image with the RTL's block maps, with each bin's odd kernel
    built from the bin's own direction, in plain or blend mode."""
    from scipy import ndimage

    norm = float_normalized(pixels, rtl)
    field = {"foreground": rtl["foreground"], "orient": rtl["orient"], "freq": rtl["freq"]}
    keys, index = ngb_reference.blend_keys(field)
    correlations = [ndimage.correlate(norm, ngb_reference.odd_bin_float(k, f), mode="nearest")
                    for k, f in keys]
    mask = np.kron(rtl["foreground"], np.ones((16, 16))).astype(bool)
    if blend:
        total = ngb_reference.odd_blend_sum(field, correlations, index) / float(
            ngb_reference.BLEND_ONE)
    else:
        total = np.zeros(pixels.shape)
        for number, correlation in enumerate(correlations):
            blocks = np.kron(index == number, np.ones((16, 16))).astype(bool)
            total[blocks] = correlation[blocks]
    value = np.clip(np.floor(total / 2.0 ** job.odd_shift + 0.5), -128, 127)
    return np.where(mask, value, 0.0)


def check_odd_accuracy(pixels, rtl, odd_image, job, report, blend=False):
    """Judge an odd image, int8, against the float odd filter with the plain-mode bounds."""
    mode = "blend odd" if blend else "odd"
    expected = float_odd_filter(pixels, rtl, job, blend)
    fg_pixels = np.kron(rtl["foreground"], np.ones((16, 16))).astype(bool)
    error = np.abs(odd_image.astype(float) - expected)[fg_pixels]
    if not error.size:
        report.figure("(6) %s filter error over fg pixels" % mode, "no pixels", "<= 4, 0.5",
                      report.allow_empty, "nothing to measure")
    else:
        report.figure("(6a) %s filter max abs error over fg pixels" % mode,
                      "%.0f LSB" % error.max(), "<= %.0f" % FILTER_MAX_TARGET,
                      error.max() <= FILTER_MAX_TARGET, "%d pixels" % error.size)
        report.figure("(6b) %s filter mean abs error over fg pixels" % mode,
                      "%.3f LSB" % error.mean(), "<= %.1f" % FILTER_MEAN_TARGET,
                      error.mean() <= FILTER_MEAN_TARGET)
    wrong = int((odd_image[~fg_pixels] != 0).sum())
    report.figure("(6c) %s bg pixels equal to 0" % mode, "%d wrong" % wrong, "0 wrong",
                  wrong == 0, "%d pixels" % int((~fg_pixels).sum()))
    return error, wrong


def read_odd_image(path, width, height):
    """Read an odd image in the format of image.hex as int8."""
    return ngb_prints.read_frame(path, width, height).astype(np.uint8).view(np.int8)


class Report:
    """Collect figures and their verdicts."""

    def __init__(self, allow_empty):
        self.allow_empty = allow_empty
        self.failures = 0

    def figure(self, label, value, target_text, passed, detail=""):
        verdict = "PASS" if passed else "FAIL"
        if not passed:
            self.failures += 1
        print("%-52s %10s  target %-10s %s%s" % (label, value, target_text, verdict,
                                                   ("  (" + detail + ")") if detail else ""))

    def percentage(self, label, hits, total, target):
        if total == 0:
            self.figure(label, "no blocks", ">= %.0f%%" % target, self.allow_empty,
                        "nothing to measure")
            return
        value = 100.0 * hits / total
        self.figure(label, "%.2f%%" % value, ">= %.0f%%" % target, value >= target,
                    "%d of %d blocks" % (hits, total))


def measure(pixels, meta, rtl, rtl_image, job, report, exact_table=None, blend=False,
            odd_image=None, odd_table=None):
    h, w = pixels.shape

    # Compare with the double-precision reference
    print("running double-precision reference", flush=True)
    ref = ngb_reference.float_field(pixels, job)
    coherent = rtl["foreground"] & (rtl["coherence"] >= job.coh_threshold)
    near = circular_bin_distance(rtl["orient"], ref["orient"]) <= 1
    report.percentage("(1) coherent fg blocks within 1 bin of NumPy",
                      int((near & coherent).sum()), int(coherent.sum()), ORIENT_REFERENCE_TARGET)

    # Compare with the analytic field
    analytic = np.array([[np.nan if a is None else a for a in row]
                         for row in meta["block_orientation_deg"]], dtype=float)
    contact = np.array(meta["block_contact"], dtype=bool) & ~np.isnan(analytic)
    counted = rtl["foreground"] & contact
    close = circular_angle_distance(BIN_WIDTH * rtl["orient"], np.nan_to_num(analytic)) <= BIN_WIDTH
    report.percentage("(2) contact fg blocks within 1 bin of analytic",
                      int((close & counted).sum()), int(counted.sum()), ORIENT_ANALYTIC_TARGET)

    # Show the looser reading, analytic angle binned first
    analytic_bin = np.floor(np.mod(np.nan_to_num(analytic) + BIN_WIDTH / 2, 180.0) / BIN_WIDTH) % 16
    loose = circular_bin_distance(rtl["orient"], analytic_bin.astype(np.int64)) <= 1
    if counted.any():
        print("%-52s %9.2f%%  for information, analytic angle binned first"
              % ("(2i) contact fg blocks in same or adjacent bin", 100.0 * (loose & counted).sum() / counted.sum()))

    # Compare the filter with SciPy
    print("running scipy.ndimage.correlate with float kernels", flush=True)
    fg_pixels = np.kron(rtl["foreground"], np.ones((16, 16))).astype(bool)
    if blend:
        check_blend_accuracy(pixels, rtl, rtl_image, job, report)
    elif fg_pixels.any():
        expected = float_filter(pixels, rtl, job)
        error = np.abs(rtl_image.astype(float) - expected)[fg_pixels]
        report.figure("(3a) filter max abs error over fg pixels", "%.0f LSB" % error.max(),
                      "<= %.0f" % FILTER_MAX_TARGET, error.max() <= FILTER_MAX_TARGET,
                      "%d pixels" % error.size)
        report.figure("(3b) filter mean abs error over fg pixels", "%.3f LSB" % error.mean(),
                      "<= %.1f" % FILTER_MEAN_TARGET, error.mean() <= FILTER_MEAN_TARGET)
    else:
        report.figure("(3) filter error over fg pixels", "no pixels", "<= 4, 0.5",
                      report.allow_empty, "nothing to measure")

    # Check background fill
    if not blend:
        bg_pixels = ~fg_pixels
        wrong = int((rtl_image[bg_pixels] != job.fill_value).sum())
        report.figure("(4) bg pixels equal to FILL_VALUE", "%d wrong" % wrong, "0 wrong",
                      wrong == 0, "%d pixels" % int(bg_pixels.sum()))

    # Compare the odd image with SciPy
    if odd_image is not None:
        print("running scipy.ndimage.correlate with float odd kernels", flush=True)
        check_odd_accuracy(pixels, rtl, odd_image, job, report, blend)

    # Compare bit for bit with the fixed-point reference
    if exact_table is not None:
        print("running fixed-point reference", flush=True)
        field = ngb_reference.fixed_field(pixels, job)
        records = ngb_reference.pack_records(field)
        rtl_records = ngb_reference.pack_records(rtl)
        bad_records = int((records != rtl_records).sum())
        report.figure("(5a) records equal to fixed-point reference", "%d differ" % bad_records,
                      "0 differ", bad_records == 0, "%d records" % records.size)
        fixed = ngb_reference.fixed_blend_image if blend else ngb_reference.fixed_image
        image = fixed(pixels, field, job, exact_table)
        bad_pixels = int((image != rtl_image).sum())
        report.figure("(5b) pixels equal to fixed-point reference", "%d differ" % bad_pixels,
                      "0 differ", bad_pixels == 0, "%d pixels" % image.size)
        if odd_image is not None and odd_table is not None:
            odd, _ = ngb_reference.fixed_odd_image(pixels, field, job, odd_table, blend)
            bad_pixels = int((odd != odd_image).sum())
            report.figure("(5c) odd pixels equal to fixed-point reference",
                          "%d differ" % bad_pixels, "0 differ", bad_pixels == 0,
                          "%d pixels" % odd.size)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Measure the accuracy targets of one job.")
    parser.add_argument("case", help="case name in the case folder")
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--map", required=True, help="block map, one 32-bit record per line")
    parser.add_argument("--image", required=True, help="enhanced image, 64-bit words as frames")
    parser.add_argument("--allow-empty", action="store_true",
                        help="pass a figure with nothing to measure, as on a flat frame")
    parser.add_argument("--exact", action="store_true",
                        help="also compare bit for bit with the fixed-point reference")
    parser.add_argument("--kernels", default=None, help="kernels.hex for --exact")
    parser.add_argument("--odd", default=None,
                        help="odd image of a quad job, in the format of the image")
    parser.add_argument("--odd-kernels", default=None, help="kernels_odd.hex for --exact")
    parser.add_argument("--blend", action="store_true", help="the job ran in blend mode")
    ngb_reference.add_job_arguments(parser)
    args = parser.parse_args(argv)
    job = ngb_reference.job_from_arguments(args)

    # Read inputs
    try:
        pixels, meta = ngb_prints.load_case(args.cases, args.case)
        h, w = pixels.shape
        rtl = ngb_reference.unpack_records(
            ngb_reference.read_map_hex(args.map, h // 16, w // 16))
        rtl_image = ngb_prints.read_frame(args.image, w, h)
        odd_image = read_odd_image(args.odd, w, h) if args.odd else None
        table = odd_table = None
        if args.exact:
            table = ngb_reference.kernel_table_from_hex(
                args.kernels or os.path.join(args.cases, "kernels.hex"))
            if args.odd:
                odd_table = ngb_reference.odd_table_from_hex(
                    args.odd_kernels or os.path.join(args.cases, "kernels_odd.hex"))
    except (OSError, ValueError, KeyError) as error:
        print("FAIL unreadable input: %s" % error)
        return 2

    print("measuring %s (%s)" % (args.case, job.describe()), flush=True)
    report = Report(args.allow_empty)
    measure(pixels, meta, rtl, rtl_image, job, report, table, args.blend, odd_image, odd_table)
    print("targets: %d failed" % report.failures)
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
