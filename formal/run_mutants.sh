#!/usr/bin/env bash
# Check that each proof fails on a copy of the design with a deliberate test bug

set -uo pipefail

# shellcheck source=formal/common.sh
source "$(dirname "$0")/common.sh"
build_dir=$root/build/formal/mutants
scale_time_limit mutants || exit 1

# Deliberate test bugs: name, proof file, task, RTL file, text, replacement
mutants=(
  "kbank_load_active|kbank.sby|prove|ngb_kbank.sv|load_target_r <= POOL_INDEX_WIDTH'(!active_r);|load_target_r <= POOL_INDEX_WIDTH'(active_r);"
  "kbank_take_counted|kbank.sby|prove|ngb_kbank.sv|assign file_free[file] = !file_counted[file] \&\& !file_loading[file];|assign file_free[file] = !file_loading[file];"
  "kbank_valid_early|kbank.sby|prove|ngb_kbank.sv|end else if (load_done \&\& file_loading[file] \&\& !i_abort) begin|end else if (file_loading[file] \&\& !i_abort) begin"
  "kbank_quad_valid_early|kbank.sby|bmc|ngb_kbank.sv|assign load_done = word_valid_r \&\& (word_index_r == load_words - 1'b1);|assign load_done = word_valid_r \&\& (word_index_r == WORD_INDEX_WIDTH'(KERNEL_WORDS - 1));"
  "kbank_odd_other_file|kbank.sby|bmc|ngb_kbank.sv|assign file_write_odd[file] = file_write[file] \&\& word_odd;|assign file_write_odd[file] = file_write[file^1] \&\& word_odd;"
  "kbank_odd_unwritten|kbank.sby|bmc|ngb_kbank.sv|assign file_write_odd[file] = file_write[file] \&\& word_odd;|assign file_write_odd[file] = 1'b0;"
  "ctl_accept_with_start|ctl.sby|mem|ngb_ctl.sv|state_r == PHASE_IDLE \&\& !i_start \&\&|state_r == PHASE_IDLE \&\&"
  "ctl_deny_released_early|ctl.sby|mem|ngb_ctl.sv|if (i_qreqn_sync) begin|if (i_qreqn_sync \|\| power_r == POWER_DENIED) begin"
  "wdma_no_row_skip|wdma.sby|address|ngb_wdma.sv|(AXI_ADDR_WIDTH'(select_beats) << BEAT_SHIFT) + AXI_ADDR_WIDTH'(i_config.width);|(AXI_ADDR_WIDTH'(select_beats) << BEAT_SHIFT);"
  "wdma_done_before_map|wdma.sby|write|ngb_wdma.sv|(plan_done_r == '1 \&\& map_plan_done_r \&\& bits_plan_done)|(plan_done_r == '1 \&\& bits_plan_done)"
  "wdma_early_last_beat|wdma.sby|write|ngb_wdma.sv|BURST_BEAT_WIDTH'(select_beats - 1'b1)}),|BURST_BEAT_WIDTH'(select_beats - 2'd2)}),"
  "wdma_odd_at_image_base|wdma.sby|address_bmc|ngb_wdma.sv|(queue / ROWS == IMAGE_ODD) ? i_config.odd_base :|(queue / ROWS == IMAGE_ODD) ? i_config.image_base :"
  "wdma_odd_rows_swapped|wdma.sby|quad_data_bmc|ngb_wdma.sv|odd_buffer_r[HEAD_QUEUE.row][read_copies[queue][slice]][slice*SLICE_WIDTH+:SLICE_WIDTH] :|odd_buffer_r[ROW_SECOND][read_copies[queue_of(IMAGE_ODD, ROW_SECOND)][slice]][slice*SLICE_WIDTH+:SLICE_WIDTH] :"
  "wdma_odd_credit_early|wdma.sby|quad_credit_bmc|ngb_wdma.sv|if (image_beat_sent[SECOND_QUEUE] \&\& beat_balance_r > 0) begin|if (image_beat_sent[SECOND_QUEUE] \&\& ((image == IMAGE_ODD) ? beat_balance_r >= 0 : beat_balance_r > 0)) begin"
  "wdma_skeleton_at_binary_base|wdma.sby|address|ngb_wdma_bits.sv|plan_address_r    <= i_skel_base;|plan_address_r    <= i_bin_base;"
  "wdma_skeleton_from_binary_lane|wdma.sby|data_bits|ngb_wdma_bits.sv|assign take_data = (input_image_r == IMAGE_SKELETON) ? i_skel_data : i_bin_data;|assign take_data = i_bin_data;"
  "wdma_done_before_bit_images|wdma.sby|write|ngb_wdma.sv|(plan_done_r == '1 \&\& map_plan_done_r \&\& bits_plan_done)|(plan_done_r == '1 \&\& map_plan_done_r)"
  "blend_sum_kept|blend.sby|bmc|ngb_gabor_blend.sv|assign sum = product_pass_r.first ? product_r : accumulator_r[product_pass_r.second] + product_r;|assign sum = accumulator_r[product_pass_r.second] + product_r;"
  "blend_fill_early|blend.sby|bmc|ngb_gabor_blend.sv|pixel_r <= sum_pass_r.foreground ? pixel_filtered : i_fill_value;|pixel_r <= product_pass_r.foreground ? pixel_filtered : i_fill_value;"
  "blend_output_every_term|blend.sby|bmc|ngb_gabor_blend.sv|assign even_due = sum_pass_r.valid \&\& sum_pass_r.final_term \&\& !sum_pass_r.odd;|assign even_due = sum_pass_r.valid \&\& !sum_pass_r.odd;"
  "blend_horizontal_weight|blend.sby|bmc|ngb_gabor_blend.sv|if (i_pass.blocks[BLEND_HORIZONTAL]) own_row_sum += HALF_WIDTH'(column_distance);|if (i_pass.blocks[BLEND_HORIZONTAL]) own_row_sum += column_near;"
  "blend_odd_sign_ignored|blend.sby|bmc|ngb_gabor_blend.sv|assign odd_sum = product_pass_r.negate ? odd_base - product_r : odd_base + product_r;|assign odd_sum = odd_base + product_r;"
  "blend_odd_sum_kept|blend.sby|bmc|ngb_gabor_blend.sv|assign odd_base = product_pass_r.first ? '0 : odd_accumulator_r[product_pass_r.second];|assign odd_base = odd_accumulator_r[product_pass_r.second];"
  "blend_odd_every_term|blend.sby|bmc_timing|ngb_gabor_blend.sv|assign odd_due = sum_pass_r.valid \&\& sum_pass_r.final_term \&\&|assign odd_due = sum_pass_r.valid \&\&"
  "gabor_blend_hold_short|gabor.sby|blend|ngb_gabor_issue.sv|step_final_pass = final_pass_of(step_group.kernels, PASS_WIDTH'(PLAIN_PASSES));|step_final_pass = PASS_WIDTH'(step_group.kernels);"
  "gabor_strip_early|gabor.sby|bare|ngb_gabor.sv|(prenorm_rows_done > strip_block_row);|(prenorm_rows_done >= strip_block_row);"
  "gabor_row_counted_early|gabor.sby|bare|ngb_gabor_prenorm.sv|rows_done_nxt = ROW_COUNT_WIDTH'(product_row_r[ROW_WIDTH-1:BLOCK_SHIFT]);|rows_done_nxt = ROW_COUNT_WIDTH'(product_row_r[ROW_WIDTH-1:BLOCK_SHIFT]) + 1'b1;"
  "gabor_tag_neighbour_file|tag.sby|bmc|ngb_gabor_issue.sv|blend_now.file = pass_group.files[pass_kernel];|blend_now.file = pass_group.files[pass_kernel] + 1'b1;"
  "gabor_tag_quad_half_swapped|tag.sby|bmc|ngb_gabor_issue.sv|assign o_read_odd = event_r[ISSUE_TO_TREE].odd;|assign o_read_odd = event_r[ISSUE_TO_TREE].odd != (i_quad \&\& event_r[ISSUE_TO_TREE].foreground);"
  "gabor_tag_half_inverted|tag.sby|bmc|ngb_gabor_issue.sv|assign o_read_odd = event_r[ISSUE_TO_TREE].odd;|assign o_read_odd = !event_r[ISSUE_TO_TREE].odd;"
  "gabor_tag_no_load_wait|tag.sby|bmc|ngb_gabor_issue.sv|group_files_ready \&= i_file_valid[step_group.files[kernel]];|group_files_ready \&= 1'b1;"
  "gabor_tag_release_early|tag.sby|filter|ngb_gabor_issue.sv|(output_column[GROUP_SHIFT-1:0] == GROUP_SHIFT'(GROUP_STEPS - 1));|(output_column[GROUP_SHIFT-1:0] == GROUP_SHIFT'(GROUP_STEPS - 2));"
  "gabor_tag_file_slot|tag.sby|filter|ngb_gabor_plan.sv|pending_r.files[assign_index_r] <= i_assign_file;|pending_r.files[0] <= i_assign_file;"
  "gabor_tag_plan_other_buffer|tag.sby|lookup|ngb_gabor_records.sv|assign plan_own = choice_r[i_plan_strip[0]][i_plan_block];|assign plan_own = choice_r[!i_plan_strip[0]][i_plan_block];"
  "gabor_tag_output_reach|tag.sby|lookup|ngb_gabor_issue.sv|assign output_foreground = has_output \&\& i_lookup_foreground[LOOKUP_OUTPUT];|assign output_foreground = has_output \&\& i_lookup_foreground[LOOKUP_HIGH];"
  "gabor_tag_release_first_file|tag.sby|filter|ngb_gabor_issue.sv|group_files[step_group.files[kernel]] = 1'b1;|group_files[step_group.files[0]] = 1'b1;"
  "gabor_tag_release_late|tag.sby|filter|ngb_gabor_issue.sv|localparam int ISSUE_TO_RELEASE = ISSUE_TO_TREE + 2;|localparam int ISSUE_TO_RELEASE = ISSUE_TO_TREE + 3;"
  "kbank_tag_hit_full|tag.sby|bank|ngb_kbank.sv|assign file_full[file] = (file_count_r[file] == COUNT_MAX);|assign file_full[file] = 1'b0;"
  "kbank_tag_take_counted|tag.sby|bank|ngb_kbank.sv|assign file_free[file] = !file_counted[file] \&\& !file_loading[file];|assign file_free[file] = !file_loading[file];"
  "kbank_tag_quad_valid_early|tag.sby|bank_bmc|ngb_kbank.sv|assign load_done = word_valid_r \&\& (word_index_r == load_words - 1'b1);|assign load_done = word_valid_r \&\& (word_index_r == WORD_INDEX_WIDTH'(KERNEL_WORDS - 1));"
  "kbank_tag_odd_other_file|tag.sby|bank_bmc|ngb_kbank.sv|assign file_write_odd[file] = file_write[file] \&\& word_odd;|assign file_write_odd[file] = file_write[file^1] \&\& word_odd;"
  "kbank_tag_odd_unwritten|tag.sby|bank_bmc|ngb_kbank.sv|assign file_write_odd[file] = file_write[file] \&\& word_odd;|assign file_write_odd[file] = 1'b0;"
  "thin_decide_count_seven|thin.sby|decide|ngb_thin_decide.sv|ridge_count <= COUNT_WIDTH'(6)|ridge_count <= COUNT_WIDTH'(7)"
  "thin_decide_products_swapped|thin.sby|decide|ngb_thin_decide.sv|!(i_subiteration ? keep_second : keep_first);|!(i_subiteration ? keep_first : keep_second);"
  "thin_write_row_early|thin.sby|bank|ngb_thin_pass.sv|localparam int WRITE_LAG = 3;|localparam int WRITE_LAG = 2;"
  "thin_write_row_early_bmc|thin.sby|bank_bmc|ngb_thin_pass.sv|localparam int WRITE_LAG = 3;|localparam int WRITE_LAG = 2;"
  "thin_short_row_early_bmc|thin.sby|bank_bmc|ngb_thin_pass.sv|localparam int WRITE_LAG_SHORT = 5;|localparam int WRITE_LAG_SHORT = 4;"
)

# Pick bugs by name when names are given
selected=("$@")

passed=0
failed=0
for mutant in "${mutants[@]}"; do
  IFS='|' read -r name file task source text replacement <<<"$mutant"
  is_selected "$name" "${selected[@]}" || continue
  text=${text//\\/}
  replacement=${replacement//\\/}
  work=$build_dir/$name
  rm -rf "$work"
  mkdir -p "$work/rtl" "$work/formal"
  cp "$root"/rtl/*.sv "$work/rtl/"
  cp "$root"/formal/*.sv "$root"/formal/*.sby "$work/formal/"
  if ! python3 - "$work/rtl/$source" "$text" "$replacement" <<'PYTHON'
import sys
path, text, replacement = sys.argv[1:4]
source = open(path).read()
if source.count(text) != 1:
    sys.exit(1)
open(path, "w").write(source.replace(text, replacement))
PYTHON
  then
    echo "mutants: $name FAIL, the text to change is not found once in $source"
    failed=$((failed + 1))
    continue
  fi
  echo "mutants: $name running $file $task"
  status=0
  (cd "$work/formal" && timeout "$time_limit" sby -f -d "$work/proof" "$file" "$task" \
    >"$work/proof.log" 2>&1) || status=$?
  if grep -q "DONE (FAIL" "$work/proof.log"; then
    echo "mutants: $name PASS, counterexample found"
    passed=$((passed + 1))
  elif grep -q "DONE (UNKNOWN" "$work/proof.log"; then
    echo "mutants: $name PASS, proof no longer closes (induction fails, no base-case trace)"
    passed=$((passed + 1))
  elif grep -q "DONE (PASS" "$work/proof.log"; then
    echo "mutants: $name FAIL, the proof still passes"
    failed=$((failed + 1))
  else
    echo "mutants: $name FAIL, no result (status $status), see the log"
    failed=$((failed + 1))
  fi
done

require_match mutants bug $((passed + failed)) "$@"

echo "mutants: $passed passed, $failed failed"
[ $failed -eq 0 ]
