#!/usr/bin/env python3
"""Compare the C model with the fixed-point Python reference on every case, and its blend mode
and odd images with the float filters of SciPy on the synthetic prints."""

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
import ngb_reference  # noqa: E402
import ngb_targets  # noqa: E402

# Two job settings: the reference's defaults and the testbench's data job
JOBS = [ngb_reference.Job(), ngb_reference.Job(100, 40, 40, 3, 12, 128, 255)]

# Blend job: the block field of the second job with the output shift of the accuracy targets
BLEND_JOB = ngb_reference.Job(100, 40, 40, 3, 13, 128, 255)
PRINT_GENERATOR = "dv/py/ngb_prints.py"
ODD_SHIFT = 13


def run_quad_model(frame, kernel_bytes, odd_kernel_bytes, job, blend):
    return ngb_model.run_quad_job(
        frame, kernel_bytes, odd_kernel_bytes, variance_threshold=job.var_threshold,
        coherence_threshold=job.coh_threshold, target_deviation=job.target_dev,
        default_frequency=job.default_freq, output_shift=job.out_shift,
        output_offset=job.out_offset, fill_value=job.fill_value, blend=blend,
        odd_shift=job.odd_shift)


def sign_cases(field):
    """Count the pixels with a term of sign -1, and those with a background neighbour whose
    stored bin is more than 8 from the own bin, which must keep sign +1."""
    fg = np.asarray(field["foreground"], dtype=bool)
    bh, bw = fg.shape
    flipped = int(((ngb_reference.odd_blend_signs(field) < 0).any(axis=0)
                   & np.kron(fg, np.ones((16, 16), dtype=bool))).sum())
    stale = 0
    orient = np.asarray(field["orient"], dtype=np.int64)
    for br in range(bh):
        for bc in range(bw):
            if not fg[br, bc]:
                continue
            neighbours = [(br + dr, bc + dc) for dr in (-1, 0, 1) for dc in (-1, 0, 1)
                          if 0 <= br + dr < bh and 0 <= bc + dc < bw]
            stale += any(not fg[r, c] and abs(orient[r, c] - orient[br, bc]) > 8
                         for r, c in neighbours)
    return flipped, stale


def run_model(frame, kernel_bytes, job, blend=0):
    return ngb_model.run_job(
        frame, kernel_bytes, variance_threshold=job.var_threshold,
        coherence_threshold=job.coh_threshold, target_deviation=job.target_dev,
        default_frequency=job.default_freq, output_shift=job.out_shift,
        output_offset=job.out_offset, fill_value=job.fill_value, blend=blend)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default=os.path.join(ROOT, "dv", "tests", "cases"))
    args = parser.parse_args()
    kernel_path = os.path.join(args.cases, "kernels.hex")
    table = ngb_reference.kernel_table_from_hex(kernel_path)
    kernel_bytes = ngb_model.read_kernels(kernel_path)
    odd_path = os.path.join(args.cases, "kernels_odd.hex")
    odd_table = ngb_reference.odd_table_from_hex(odd_path)
    odd_kernel_bytes = ngb_model.read_kernels(odd_path)
    odd_job = ngb_reference.Job(100, 40, 40, 3, 13, 128, 255, ODD_SHIFT)
    passed = failed = 0
    errors = []
    odd_errors = {False: [], True: []}
    flipped_total = stale_total = 0
    prints = 0
    for meta_path in sorted(glob.glob(os.path.join(args.cases, "*.json"))):
        name = os.path.basename(meta_path)[:-len(".json")]
        with open(meta_path) as handle:
            meta = json.load(handle)
        frame = ngb_model.read_frame(meta_path[:-len(".json")] + ".frame.hex",
                                     meta["width"], meta["height"])
        for job in JOBS:
            field = ngb_reference.fixed_field(frame.astype(np.int64), job)
            image = ngb_reference.fixed_image(frame.astype(np.int64), field, job, table)
            records, model_image, _ = run_model(frame, kernel_bytes, job)
            reference_records = np.asarray(ngb_reference.pack_records(field))
            same = (np.array_equal(reference_records.reshape(records.shape), records)
                    and np.array_equal(image, model_image))
            print(f"crosscheck: {name} {job.describe()}: {'PASS' if same else 'FAIL'}")
            passed += same
            failed += not same

        # Compare blend mode bit for bit, on the field of the last job
        image = ngb_reference.fixed_blend_image(frame.astype(np.int64), field, BLEND_JOB, table)
        blend_records, model_image, _ = run_model(frame, kernel_bytes, BLEND_JOB, blend=1)
        same = (np.array_equal(reference_records.reshape(records.shape), blend_records)
                and np.array_equal(image, model_image))
        foreground = np.kron(field["foreground"], np.ones((16, 16), dtype=bool))
        _, plain_image, _ = run_model(frame, kernel_bytes, BLEND_JOB)
        changed = int((plain_image != model_image)[foreground].sum())
        print(f"crosscheck: {name} blend {BLEND_JOB.describe()}: {'PASS' if same else 'FAIL'}, "
              f"{changed} of {int(foreground.sum())} foreground pixels differ from plain mode")
        passed += same
        failed += not same

        # Compare the odd images bit for bit, plain and blend, and keep the seam cases
        correlations = ngb_reference.fixed_odd_correlations(frame.astype(np.int64), field,
                                                            odd_table)
        flipped, stale = sign_cases(field)
        flipped_total += flipped
        stale_total += stale
        for blend in (False, True):
            odd, _ = ngb_reference.fixed_odd_image(frame.astype(np.int64), field, odd_job,
                                                   odd_table, blend, correlations)
            quad_records, quad_image, model_odd, _ = run_quad_model(
                frame, kernel_bytes, odd_kernel_bytes, odd_job, int(blend))
            _, even_image, _ = run_model(frame, kernel_bytes, odd_job, blend=int(blend))
            same = (np.array_equal(quad_records, blend_records)
                    and np.array_equal(quad_image, even_image) and np.array_equal(odd, model_odd))
            print(f"crosscheck: {name} quad {'blend' if blend else 'plain'} ODD_SHIFT={ODD_SHIFT}: "
                  f"{'PASS' if same else 'FAIL'}" + (f", {flipped} pixels with a term of sign -1, "
                                                    f"{stale} blocks beside a background block "
                                                    f"more than 8 bins away" if blend else ""))
            passed += same
            failed += not same
            if meta.get("generator") == PRINT_GENERATOR:
                rtl = ngb_reference.unpack_records(quad_records)
                report = ngb_targets.Report(allow_empty=True)
                error, _ = ngb_targets.check_odd_accuracy(frame, rtl, model_odd, odd_job, report,
                                                          blend)
                if error.size:
                    odd_errors[blend].append(error)
                passed += not report.failures
                failed += bool(report.failures)

        # Measure blend mode against the float blend on the synthetic prints
        if meta.get("generator") == PRINT_GENERATOR:
            rtl = ngb_reference.unpack_records(blend_records)
            error = ngb_targets.filter_error(frame, rtl, model_image, BLEND_JOB, blend=True)
            prints += 1
            if error.size:
                errors.append(error)
                print(f"crosscheck: {name} blend error against SciPy: max {error.max():.0f} LSB, "
                      f"mean {error.mean():.3f} LSB over {error.size} pixels")

    # Judge the blend accuracy with the bounds of plain mode
    if errors:
        error = np.concatenate(errors)
        good = (error.max() <= ngb_targets.FILTER_MAX_TARGET
                and error.mean() <= ngb_targets.FILTER_MEAN_TARGET)
        print(f"crosscheck: blend error over {prints} synthetic prints, {error.size} foreground "
              f"pixels: max {error.max():.0f} LSB (target <= 4), mean {error.mean():.3f} LSB "
              f"(target <= 0.5): {'PASS' if good else 'FAIL'}")
    else:
        good = False
        print("crosscheck: blend error: FAIL, no synthetic print with foreground pixels")
    passed += good
    failed += not good

    # Judge the odd accuracy over the prints, and that the seam and sign cases were met
    for blend in (False, True):
        mode = "blend odd" if blend else "odd"
        if odd_errors[blend]:
            error = np.concatenate(odd_errors[blend])
            good = (error.max() <= ngb_targets.FILTER_MAX_TARGET
                    and error.mean() <= ngb_targets.FILTER_MEAN_TARGET)
            print(f"crosscheck: {mode} error over {prints} synthetic prints, {error.size} "
                  f"foreground pixels: max {error.max():.0f} LSB (target <= 4), mean "
                  f"{error.mean():.3f} LSB (target <= 0.5): {'PASS' if good else 'FAIL'}")
        else:
            good = False
            print(f"crosscheck: {mode} error: FAIL, no synthetic print with foreground pixels")
        passed += good
        failed += not good
    good = flipped_total > 0 and stale_total > 0
    print(f"crosscheck: blend odd sign cases: {flipped_total} pixels with a term of sign -1, "
          f"{stale_total} foreground blocks beside a background block more than 8 bins away: "
          f"{'PASS' if good else 'FAIL'}")
    passed += good
    failed += not good
    print(f"crosscheck: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
