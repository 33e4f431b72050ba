#!/usr/bin/env python3
"""Compare the C model with the fixed-point Python reference on every case."""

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

# Two job settings: the reference's defaults and the testbench's data job
JOBS = [ngb_reference.Job(), ngb_reference.Job(100, 40, 40, 3, 12, 128, 255)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default=os.path.join(ROOT, "dv", "tests", "cases"))
    args = parser.parse_args()
    kernel_path = os.path.join(args.cases, "kernels.hex")
    table = ngb_reference.kernel_table_from_hex(kernel_path)
    kernel_bytes = ngb_model.read_kernels(kernel_path)
    passed = failed = 0
    for meta_path in sorted(glob.glob(os.path.join(args.cases, "*.json"))):
        name = os.path.basename(meta_path)[:-len(".json")]
        with open(meta_path) as handle:
            meta = json.load(handle)
        frame = ngb_model.read_frame(meta_path[:-len(".json")] + ".frame.hex",
                                     meta["width"], meta["height"])
        for job in JOBS:
            field = ngb_reference.fixed_field(frame.astype(np.int64), job)
            image = ngb_reference.fixed_image(frame.astype(np.int64), field, job, table)
            records, model_image, _ = ngb_model.run_job(
                frame, kernel_bytes, variance_threshold=job.var_threshold,
                coherence_threshold=job.coh_threshold, target_deviation=job.target_dev,
                default_frequency=job.default_freq, output_shift=job.out_shift,
                output_offset=job.out_offset, fill_value=job.fill_value)
            reference_records = np.asarray(ngb_reference.pack_records(field))
            same = (np.array_equal(reference_records.reshape(records.shape), records)
                    and np.array_equal(image, model_image))
            print(f"crosscheck: {name} {job.describe()}: {'PASS' if same else 'FAIL'}")
            passed += same
            failed += not same
    print(f"crosscheck: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
