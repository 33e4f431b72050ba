#!/usr/bin/env bash
# Run the command-line model over every case

set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build_dir=${MODEL_BUILD_DIR:-build/model}
cases=${CASES:-dv/tests/cases}
out_dir=$build_dir/smoke
cd "$root"
mkdir -p "$out_dir"

# Registers of every case run
registers=(--var-threshold 100 --coh-threshold 40 --target-dev 40 --default-freq 3
           --out-shift 13 --out-offset 128 --fill-value 255)

passed=0
failed=0
shopt -s nullglob
frames=("$cases"/*.frame.hex)
if [ ${#frames[@]} -eq 0 ] || [ ! -f "$cases/kernels.hex" ] || [ ! -f "$cases/kernels_odd.hex" ]; then
  echo "model smoke: FAIL, no frames, no kernels.hex or no kernels_odd.hex in $cases"
  exit 1
fi
for frame in "${frames[@]}"; do
  name=$(basename "$frame" .frame.hex)
  if ! [[ $name =~ _([0-9]+)x([0-9]+)$ ]]; then
    echo "model smoke: $name: FAIL, no size in the name"
    failed=$((failed + 1))
    continue
  fi
  width=${BASH_REMATCH[1]}
  height=${BASH_REMATCH[2]}

  # Run and time the job in plain and blend mode, with the odd image and the bit images on the
  # smaller frames
  modes=("0 0" "1 0")
  if [ "$width" -le 128 ] || [ "$name" = loop_256x400 ]; then
    modes+=("0 1" "1 1")
  fi
  for mode in "${modes[@]}"; do
    read -r blend quad <<<"$mode"
    out=$out_dir/$name.blend$blend
    quad_options=()
    if [ "$quad" -eq 1 ]; then
      out=$out.quad
      quad_options=(--quad 1 --odd-shift 13 --odd-kernels "$cases/kernels_odd.hex"
                    --odd-image-out "$out.odd.hex" --thin 1 --thin-threshold 128
                    --thin-polarity "$blend" --thin-max-iter 15 --binary-out "$out.binary.hex"
                    --skeleton-out "$out.skeleton.hex")
    fi
    start=$EPOCHREALTIME
    if ! "$build_dir/ngb_model" --width "$width" --height "$height" "${registers[@]}" \
        --blend "$blend" --frame "$frame" --kernels "$cases/kernels.hex" "${quad_options[@]}" \
        --map-out "$out.map.hex" --image-out "$out.image.hex" >"$out.log" 2>&1; then
      echo "model smoke: $name blend $blend quad $quad: FAIL, see $out.log"
      failed=$((failed + 1))
      continue
    fi
    seconds=$(awk -v start="$start" -v end="$EPOCHREALTIME" 'BEGIN { printf "%.3f", end - start }')

    # Check the line counts
    map_lines=$(wc -l <"$out.map.hex")
    image_lines=$(wc -l <"$out.image.hex")
    if [ "$map_lines" -ne $(((width / 16) * (height / 16))) ] ||
       [ "$image_lines" -ne $((width * height / 8)) ]; then
      echo "model smoke: $name blend $blend quad $quad: FAIL, $map_lines map lines and $image_lines image lines"
      failed=$((failed + 1))
      continue
    fi
    printf 'model smoke: %s blend %s quad %s: pass, %s s\n' "$name" "$blend" "$quad" "$seconds"
    passed=$((passed + 1))
  done
done

# Compare the files with the Python binding
echo "model smoke: comparing the files with the Python binding"
if MODEL_BUILD_DIR=$build_dir python3 - "$cases" "$out_dir" <<'PYTHON'
import glob, os, re, sys
import numpy as np
sys.path.insert(0, "dv/model")
import ngb_model
cases, out_dir = sys.argv[1], sys.argv[2]
kernels = ngb_model.read_kernels(os.path.join(cases, "kernels.hex"))
odd_kernels = ngb_model.read_kernels(os.path.join(cases, "kernels_odd.hex"))
registers = dict(variance_threshold=100, coherence_threshold=40, target_deviation=40,
                 default_frequency=3, output_shift=13, output_offset=128, fill_value=255)
bad = 0
compared = 0
for path in sorted(glob.glob(os.path.join(cases, "*.frame.hex"))):
    name = os.path.basename(path)[:-len(".frame.hex")]
    width, height = map(int, re.search(r"_(\d+)x(\d+)$", name).groups())
    frame = ngb_model.read_frame(path, width, height)
    for blend in (0, 1):
        records, image, _ = ngb_model.run_job(frame, kernels, blend=blend, **registers)
        out = os.path.join(out_dir, "%s.blend%d" % (name, blend))
        with open(out + ".map.hex") as handle:
            cli_records = np.array([int(line, 16) for line in handle], dtype=np.uint32)
        cli_image = ngb_model.read_frame(out + ".image.hex", width, height)
        compared += 1
        if not np.array_equal(cli_records, records.ravel()) or not np.array_equal(cli_image, image):
            print("model smoke: %s blend %d: FAIL, files differ from the binding" % (name, blend))
            bad += 1

        # Quad runs must keep the map and image and match the binding's odd image
        if not os.path.exists(out + ".quad.odd.hex"):
            continue
        _, _, odd, binary, skeleton, status, _ = ngb_model.run_thin_job(
            frame, kernels, odd_kernels, blend=blend, quad=1, odd_shift=13, thin=1,
            thin_threshold=128, thin_polarity=blend, thin_max_iterations=15, **registers)
        row_bytes = ngb_model.bit_row_bytes(width)
        cli_binary = ngb_model.read_frame(out + ".quad.binary.hex", row_bytes, height)
        cli_skeleton = ngb_model.read_frame(out + ".quad.skeleton.hex", row_bytes, height)
        with open(out + ".quad.log") as handle:
            status_line = "THIN_STATUS 0x%03x, %d iterations, converged %d, %d passes" % (
                ngb_model.thin_status_word(status), status["iterations"], status["converged"],
                status["passes"])
            cli_status = status_line in handle.read()
        with open(out + ".quad.map.hex") as handle:
            quad_records = np.array([int(line, 16) for line in handle], dtype=np.uint32)
        quad_image = ngb_model.read_frame(out + ".quad.image.hex", width, height)
        cli_odd = ngb_model.read_frame(out + ".quad.odd.hex", width, height).view(np.int8)
        compared += 1
        if (not np.array_equal(quad_records, records.ravel())
                or not np.array_equal(quad_image, image) or not np.array_equal(cli_odd, odd)
                or not np.array_equal(cli_binary, binary)
                or not np.array_equal(cli_skeleton, skeleton) or not cli_status):
            print("model smoke: %s blend %d quad thin: FAIL, files differ from the binding"
                  % (name, blend))
            bad += 1
print("model smoke: %d runs compared with the binding, %d differ" % (compared, bad))
sys.exit(1 if bad or not compared else 0)
PYTHON
then
  passed=$((passed + 1))
else
  failed=$((failed + 1))
fi
echo "model smoke: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
