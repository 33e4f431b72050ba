#!/usr/bin/env python3
"""Self checks of the Python references and cases."""

import argparse
import json
import math
import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import ngb_kernels  # noqa: E402
import ngb_prints  # noqa: E402
import ngb_reference  # noqa: E402
import ngb_target_suite  # noqa: E402
import ngb_targets  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")
QUICK_CASES = [name for name in ngb_prints.CASES if "256x400" not in name]


class Runner:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, condition, detail=""):
        if condition:
            self.passed += 1
            print("PASS %s" % name, flush=True)
        else:
            self.failed += 1
            print("FAIL %s %s" % (name, detail), flush=True)


def check_kernels(run):
    run.check("kernel self check", ngb_kernels.self_check() == 0)
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "kernels.hex")
        ngb_kernels.write_kernel_hex(path)
        with open(path) as fresh, open(os.path.join(CASES, "kernels.hex")) as committed:
            run.check("kernels.hex matches its generator", fresh.read() == committed.read())
    shift, _ = ngb_kernels.recommend_shift()
    run.check("recommended shift is 13", shift == 13, "got %d" % shift)


def check_cordic(run):
    worst_angle = worst_gain = 0.0
    rng = np.random.default_rng(7)
    for x, y in rng.integers(-2 ** 20, 2 ** 20, size=(2000, 2)):
        if x == 0 and y == 0:
            continue
        m, z = ngb_reference.cordic(x, y)
        angle = math.degrees(math.atan2(y, x)) % 360.0
        diff = abs((z * 360.0 / 65536 - angle + 180.0) % 360.0 - 180.0)
        worst_angle = max(worst_angle, diff)
        worst_gain = max(worst_gain, abs(m / math.hypot(x, y) - ngb_reference.CORDIC_GAIN))
    run.check("CORDIC angle within 0.05 degree", worst_angle < 0.05, "worst %.4f" % worst_angle)
    run.check("CORDIC gain within 1e-3", worst_gain < 1e-3, "worst %.5f" % worst_gain)


def check_gain(run):
    worst = 0.0
    for variance in range(1, 16257):
        gain = ngb_reference.fixed_gain(variance, 28)
        ideal = min(255.0, 28 * 32 / math.sqrt(variance))
        worst = max(worst, abs(gain - ideal))
    run.check("gain within 1 LSB of the ideal", worst <= 1.0, "worst %.3f" % worst)


def check_case_files(run, names, regenerate):
    for name in names:
        pixels, meta = ngb_prints.load_case(CASES, name)
        bh, bw = meta["height"] // 16, meta["width"] // 16
        shape_ok = (len(meta["block_orientation_deg"]) == bh
                    and all(len(row) == bw for row in meta["block_orientation_deg"])
                    and len(meta["block_contact"]) == bh and len(meta["block_period"]) == bh)
        run.check("%s metadata shape" % name, shape_ok)
        if regenerate:
            frame = ngb_prints.build_case(name)
            run.check("%s matches its generator" % name, np.array_equal(frame.pixels, pixels))
            run.check("%s metadata matches its generator" % name,
                      json.loads(json.dumps(frame.metadata())) == meta)


def field_of(name, job=None):
    pixels, meta = ngb_prints.load_case(CASES, name)
    return pixels, meta, ngb_reference.fixed_field(pixels, job or ngb_reference.Job())


def check_directed(run):
    expected = {
        "stripes_000_64x64": {0},
        "stripes_005p625_64x64": {0, 1},
        "stripes_030_64x64": {3},
        "stripes_045_64x64": {4},
        "stripes_090_64x64": {8},
        "stripes_123p75_64x64": {11},
        "stripes_174p375_64x64": {15, 0},
    }
    for name, bins in expected.items():
        _, _, field = field_of(name)
        seen = set(int(k) for k in field["orient"].ravel())
        run.check("%s orientation bins %s" % (name, sorted(bins)), seen <= bins, "seen %s" % sorted(seen))

    # Flat frame
    _, _, field = field_of("flat_64x64")
    run.check("flat frame has no foreground", not field["foreground"].any())
    run.check("flat frame has bin 0, coherence 0, gain 255",
              (field["orient"] == 0).all() and (field["coherence"] == 0).all()
              and (field["gain"] == 255).all())

    # Frequency cases
    _, _, field = field_of("nopeaks_128x128")
    run.check("nopeaks frame is all foreground", field["foreground"].all())
    run.check("nopeaks frame finds fewer than two peaks in every block",
              (field["peaks"] < 2).all(), "max %d" % field["peaks"].max())
    run.check("nopeaks frame takes the default bin", (field["freq"] == 3).all())
    for name, period in (("period5_64x64", 5.0), ("period10_64x64", 10.0), ("period15_64x64", 15.0)):
        _, _, field = field_of(name)
        ideal = min(7, max(0, int((period - 5.0) // 1.25)))
        # Clamped windows at the frame corners may find false peaks
        measured = field["freq"][field["freq_measured"]]
        good = int((np.abs(measured - ideal) <= 1).sum())
        run.check("%s at least 12 of 16 blocks measure a bin within 1 of %d" % (name, ideal),
                  good >= 12, "%d blocks, seen %s" % (good, sorted(measured.tolist())))


def check_targets_script(run):
    job = ngb_reference.Job()
    table = ngb_reference.kernel_table_from_hex(os.path.join(CASES, "kernels.hex"))
    pixels, _, field = field_of("stripes_030_64x64")
    image = ngb_reference.fixed_image(pixels, field, job, table)
    script = os.path.join(HERE, "ngb_targets.py")
    with tempfile.TemporaryDirectory() as tmp:
        map_path = os.path.join(tmp, "map.hex")
        image_path = os.path.join(tmp, "image.hex")
        ngb_reference.write_map_hex(map_path, ngb_reference.pack_records(field))

        def run_targets(img):
            ngb_prints.write_hex64(image_path, ngb_prints.frame_words(img))
            result = subprocess.run([sys.executable, script, "stripes_030_64x64", "--cases", CASES,
                                     "--map", map_path, "--image", image_path, "--exact"],
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            return result.returncode

        run.check("targets pass on the fixed-point reference", run_targets(image) == 0)
        bad = image.copy()
        bad[20, 20] = (int(bad[20, 20]) + 6) % 256
        run.check("targets fail on a 6 LSB pixel error", run_targets(bad) == 1)
        with open(map_path, "w") as handle:
            handle.write("00000000\n")
        run.check("targets fail on a short map", run_targets(image) == 2)


def check_blend(run):
    weights = ngb_reference.blend_weights(32, 48)
    run.check("blend weights sum to 1024 at every pixel", (weights.sum(axis=0) == 1024).all())
    run.check("blend weights of a block corner are 289, 255, 255, 225",
              weights[:, 16, 32].tolist() == [289, 255, 255, 225], str(weights[:, 16, 32]))
    run.check("blend weights next to the block centre are 961, 31, 31, 1",
              weights[:, 7, 8].tolist() == [961, 31, 31, 1], str(weights[:, 7, 8]))

    # Mask rows 1 0 1, 1 1 0, 1 1 1
    mask = np.array([[1, 0, 1], [1, 1, 0], [1, 1, 1]], dtype=bool)
    rows, cols = ngb_reference.blend_blocks(mask)
    blocks = [(int(rows[j, 18, 19]), int(cols[j, 18, 19])) for j in range(4)]
    run.check("blend neighbours of (18, 19), background vertical takes own",
              blocks == [(1, 1), (1, 0), (1, 1), (0, 0)], str(blocks))
    blocks = [(int(rows[j, 3, 4]), int(cols[j, 3, 4])) for j in range(4)]
    run.check("blend neighbours outside the frame take own", blocks == [(0, 0)] * 4, str(blocks))

    # Equal, transform-invariant kernels give the plain image
    job = ngb_reference.Job()
    pixels, _, field = field_of("mixed_80x80", job)
    foreground = np.kron(field["foreground"], np.ones((16, 16), dtype=bool))
    dr, dc = np.abs(np.mgrid[-7:8, -7:8])
    symmetric = (np.minimum(dr, dc) * 37 + np.maximum(dr, dc) * 101) % 1023 - 511
    table = [ngb_kernels.coefficients(symmetric)] * 40
    keys = len(set(zip(field["orient"][field["foreground"]], field["freq"][field["foreground"]])))
    run.check("blend with equal kernels equals plain on mixed_80x80 (%d bin pairs)" % keys,
              keys > 1 and np.array_equal(ngb_reference.fixed_blend_image(pixels, field, job, table),
                                          ngb_reference.fixed_image(pixels, field, job, table)))

    # Accuracy check on the fixed-point blend, then on a 6 LSB error and a wrong fill byte
    table = ngb_reference.kernel_table_from_hex(os.path.join(CASES, "kernels.hex"))
    image = ngb_reference.fixed_blend_image(pixels, field, job, table)
    differ = int((image != ngb_reference.fixed_image(pixels, field, job, table)).sum())
    run.check("blend differs from plain where the kernels differ", differ > 0, "%d pixels" % differ)
    report = ngb_targets.Report(allow_empty=False)
    error = ngb_targets.check_blend_accuracy(pixels, field, image, job, report)
    run.check("blend accuracy passes on the fixed-point blend",
              report.failures == 0 and error.size > 0 and (~foreground).any(),
              "max %.0f, mean %.3f" % (error.max(), error.mean()))
    for what, position, change in (("a 6 LSB pixel error", np.argwhere(foreground)[0], 6),
                                    ("a wrong background pixel", np.argwhere(~foreground)[0], 1)):
        bad = image.copy()
        bad[tuple(position)] = (int(bad[tuple(position)]) + change) % 256
        report = ngb_targets.Report(allow_empty=False)
        ngb_targets.check_blend_accuracy(pixels, field, bad, job, report)
        run.check("blend accuracy fails on %s" % what, report.failures == 1)


def check_quad(run):
    """Check the odd kernels, the sign table by geometry and the odd accuracy checks."""
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "kernels_odd.hex")
        ngb_kernels.write_kernel_hex(path, odd=True)
        with open(path) as fresh, open(os.path.join(CASES, "kernels_odd.hex")) as committed:
            run.check("kernels_odd.hex matches its generator", fresh.read() == committed.read())
    odd_table = ngb_reference.odd_table_from_hex(os.path.join(CASES, "kernels_odd.hex"))
    run.check("odd coefficient 112 is stored as 0", (odd_table[:, 112] == 0).all())

    # The kernel chosen by geometry must be the signed transform of the specification's table
    signs = {0: 1, 1: -1, 2: -1, 3: 1}
    bad = []
    for k in range(16):
        o, t = ngb_kernels.bin_transform(k)
        for f in range(8):
            canonical = ngb_kernels.odd_kernel_from_coefficients(odd_table[8 * o + f])
            table_kernel = signs[t] * ngb_kernels.transform_kernel(canonical, t)
            if not np.array_equal(ngb_reference.fixed_odd_kernel(odd_table, k, f), table_kernel):
                bad.append((k, f))
    run.check("odd bin signs of the specification agree with each bin's own direction", not bad,
              str(bad))

    # Check the odd accuracy on the fixed-point odd image, then on a 6 LSB error and a wrong
    # background byte
    job = ngb_reference.Job()
    pixels, _, field = field_of("mixed_80x80", job)
    foreground = np.kron(field["foreground"], np.ones((16, 16), dtype=bool))
    correlations = ngb_reference.fixed_odd_correlations(pixels, field, odd_table)
    for blend in (False, True):
        mode = "blend" if blend else "plain"
        odd, _ = ngb_reference.fixed_odd_image(pixels, field, job, odd_table, blend, correlations)
        report = ngb_targets.Report(allow_empty=False)
        error, _ = ngb_targets.check_odd_accuracy(pixels, field, odd, job, report, blend)
        run.check("%s odd accuracy passes on the fixed-point odd image" % mode,
                  report.failures == 0 and error.size > 0 and (~foreground).any(),
                  "max %.0f, mean %.3f" % (error.max(), error.mean()))
        for what, position, change in (("a 6 LSB pixel error", np.argwhere(foreground)[0], 6),
                                        ("a background byte of 1", np.argwhere(~foreground)[0], 1)):
            bad_odd = odd.copy()
            bad_odd[tuple(position)] = np.int8(int(bad_odd[tuple(position)]) + change)
            report = ngb_targets.Report(allow_empty=False)
            ngb_targets.check_odd_accuracy(pixels, field, bad_odd, job, report, blend)
            run.check("%s odd accuracy fails on %s" % (mode, what), report.failures == 1)

    # Seam: blend terms across the 0/180-degree seam take sign -1
    seam = {"foreground": np.ones((1, 3), dtype=bool), "orient": np.array([[15, 0, 1]])}
    signs_seen = ngb_reference.odd_blend_signs(seam)
    run.check("blend odd sign -1 across the seam, +1 between bins 0 and 1",
              signs_seen[1, 0, 15] == -1 and signs_seen[1, 0, 16] == -1
              and signs_seen[1, 0, 31] == 1, str(signs_seen[1, 0, [15, 16, 31]]))
    stale = {"foreground": np.array([[True, False]]), "orient": np.array([[2, 14]])}
    run.check("a background neighbour 12 bins away keeps sign +1",
              (ngb_reference.odd_blend_signs(stale)[:, :, :16] == 1).all())

    # Read odd dumps: a quad run with odd.hex passes, one without fails
    table = ngb_reference.kernel_table_from_hex(os.path.join(CASES, "kernels.hex"))
    with tempfile.TemporaryDirectory() as dumps:
        for folder, blend in (("quad_print_mixed_80x80", False),
                              ("quad_blend_print_mixed_80x80", True)):
            os.makedirs(os.path.join(dumps, folder))
            fixed = ngb_reference.fixed_blend_image if blend else ngb_reference.fixed_image
            image = fixed(pixels, field, job, table)
            odd, _ = ngb_reference.fixed_odd_image(pixels, field, job, odd_table, blend, correlations)
            ngb_reference.write_map_hex(os.path.join(dumps, folder, "map.hex"),
                                        ngb_reference.pack_records(field))
            ngb_prints.write_hex64(os.path.join(dumps, folder, "image.hex"),
                                   ngb_prints.frame_words(image))
            ngb_prints.write_hex64(os.path.join(dumps, folder, "odd.hex"),
                                   ngb_prints.frame_words(odd.view(np.uint8)))
        figures = ngb_target_suite.measure_odd(CASES, dumps, job)
        run.check("odd targets pass on quad dumps of the fixed-point reference",
                  all(figure[3] for figure in figures), str(figures))
        os.remove(os.path.join(dumps, "quad_blend_print_mixed_80x80", "odd.hex"))
        figures = ngb_target_suite.measure_odd(CASES, dumps, job)
        run.check("odd targets fail on a quad dump without odd.hex and with no blend odd image",
                  sum(not figure[3] for figure in figures) == 2, str(figures))


def check_blend_frames(run):
    """Regenerate the blend frames of the top-level tests and check what they hit."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))
    import ngb_directed_cases  # pylint: disable=import-outside-toplevel

    case_dir = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
    for name in sorted(ngb_directed_cases.BLEND_SPECS):
        function, width, height, seed, _ = ngb_directed_cases.CASES[name]
        pixels = function(width, height, seed)
        with open(os.path.join(case_dir, name + ".frame.hex")) as handle:
            words = np.array([int(w, 16) for w in handle.read().split()], dtype="<u8")
        committed = words.view(np.uint8).reshape(height, width)
        run.check("%s matches its generator" % name, np.array_equal(pixels, committed))
    status = ngb_directed_cases.report(case_dir, sorted(ngb_directed_cases.BLEND_SPECS)
                                       + list(ngb_directed_cases.BLEND_REPORT_CASES))
    run.check("blend frames hit every merge pattern, edge and kernel case", status == 0)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Self checks of the Python references and cases.")
    parser.add_argument("--full", action="store_true",
                        help="regenerate every case, about a minute, instead of the small ones")
    args = parser.parse_args(argv)
    run = Runner()
    print("checking kernels", flush=True)
    check_kernels(run)
    print("checking CORDIC and gain", flush=True)
    check_cordic(run)
    check_gain(run)
    print("checking case files", flush=True)
    check_case_files(run, ngb_prints.CASES, regenerate=False)
    check_case_files(run, ngb_prints.CASES if args.full else QUICK_CASES, regenerate=True)
    print("checking directed cases", flush=True)
    check_directed(run)
    print("checking the targets script", flush=True)
    check_targets_script(run)
    print("checking blend mode", flush=True)
    check_blend(run)
    print("checking quad mode", flush=True)
    check_quad(run)
    print("checking the blend frames of the top-level tests", flush=True)
    check_blend_frames(run)
    print("%d passed, %d failed" % (run.passed, run.failed))
    return 1 if run.failed else 0


if __name__ == "__main__":
    sys.exit(main())
