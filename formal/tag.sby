[tasks]
bank bank_read proof
bank_cover bank_read
bank_bmc bank_read
filter filter_read gabor_flow proof
cover cover_read gabor_flow
bmc bare_read gabor_flow
lookup lookup_read gabor_flow

[options]
bank: mode prove
bank: depth 4
bank_cover: mode cover
bank_cover: depth 16
bank_bmc: mode bmc
bank_bmc: depth 26
bank_bmc: skip 12
filter: mode prove
filter: depth 2
cover: mode cover
cover: depth 58
bmc: mode bmc
bmc: depth 58
bmc: skip 57
lookup: mode bmc
lookup: depth 54
lookup: skip 48

[engines]
bank: smtbmc bitwuzla
bank_cover: smtbmc bitwuzla
bank_bmc: smtbmc bitwuzla
filter: smtbmc bitwuzla
cover: smtbmc yices
bmc: smtbmc yices
lookup: smtbmc yices

[script]
# Read arrays as flops, the pool compares every file's count and tag in one cycle
bank_read: read_slang -DFORMAL --no-implicit-memories ngb_pkg.sv ngb_clock_gate.sv ngb_formal_sram_sp.sv ngb_kbank.sv ngb_formal_reset.sv ngb_formal_pool_contract.sv ngb_formal_kbank_tag.sv --top ngb_formal_kbank_tag
bank_read: prep -top ngb_formal_kbank_tag
# Turn each clock gate into an enable on the flops behind it, so that one clock remains
bank_read: flatten
bank_read: formalff -declockgate
bank_read: opt_clean
filter_read: read_slang -DFORMAL -DNGB_FORMAL_ANY_SIZE --no-implicit-memories ngb_pkg.sv ngb_gabor_pkg.sv ngb_clock_gate.sv ngb_fifo.sv ngb_gabor_add_level.sv ngb_gabor_records.sv ngb_gabor_plan.sv ngb_gabor_issue.sv ngb_gabor_prenorm.sv ngb_gabor_column.sv ngb_gabor_window.sv ngb_gabor_tree.sv ngb_gabor_blend.sv ngb_gabor.sv ngb_formal_reset.sv ngb_formal_pool_contract.sv ngb_formal_gabor_frame.sv ngb_formal_gabor_tag.sv --top ngb_formal_gabor_tag
bare_read: read_slang -DFORMAL -DNGB_FORMAL_ANY_SIZE -DNGB_FORMAL_NO_HELPERS -DNGB_FORMAL_NO_FOREGROUND --no-implicit-memories ngb_pkg.sv ngb_gabor_pkg.sv ngb_clock_gate.sv ngb_fifo.sv ngb_gabor_add_level.sv ngb_gabor_records.sv ngb_gabor_plan.sv ngb_gabor_issue.sv ngb_gabor_prenorm.sv ngb_gabor_column.sv ngb_gabor_window.sv ngb_gabor_tree.sv ngb_gabor_blend.sv ngb_gabor.sv ngb_formal_reset.sv ngb_formal_pool_contract.sv ngb_formal_gabor_frame.sv ngb_formal_gabor_tag.sv --top ngb_formal_gabor_tag
cover_read: read_slang -DFORMAL -DNGB_FORMAL_ANY_SIZE -DNGB_FORMAL_NO_HELPERS -DNGB_FORMAL_NO_QUAD --no-implicit-memories ngb_pkg.sv ngb_gabor_pkg.sv ngb_clock_gate.sv ngb_fifo.sv ngb_gabor_add_level.sv ngb_gabor_records.sv ngb_gabor_plan.sv ngb_gabor_issue.sv ngb_gabor_prenorm.sv ngb_gabor_column.sv ngb_gabor_window.sv ngb_gabor_tree.sv ngb_gabor_blend.sv ngb_gabor.sv ngb_formal_reset.sv ngb_formal_pool_contract.sv ngb_formal_gabor_frame.sv ngb_formal_gabor_tag.sv --top ngb_formal_gabor_tag
lookup_read: read_slang -DFORMAL -DNGB_FORMAL_ANY_SIZE -DNGB_FORMAL_NO_HELPERS -DNGB_FORMAL_NO_POOL_RULES -DNGB_FORMAL_NO_QUAD --no-implicit-memories ngb_pkg.sv ngb_gabor_pkg.sv ngb_clock_gate.sv ngb_fifo.sv ngb_gabor_add_level.sv ngb_gabor_records.sv ngb_gabor_plan.sv ngb_gabor_issue.sv ngb_gabor_prenorm.sv ngb_gabor_column.sv ngb_gabor_window.sv ngb_gabor_tree.sv ngb_gabor_blend.sv ngb_gabor.sv ngb_formal_reset.sv ngb_formal_pool_contract.sv ngb_formal_gabor_frame.sv ngb_formal_gabor_tag.sv --top ngb_formal_gabor_tag
gabor_flow: prep -top ngb_formal_gabor_tag
# Leave the order assertions inside the filter to the order proofs
gabor_flow: chformal -assert -remove a:src=ngb_gabor.sv:*
# Turn each clock gate into an enable on the flops behind it, so that one clock remains
gabor_flow: flatten
gabor_flow: formalff -declockgate
gabor_flow: opt_clean
proof: chformal -cover -remove

[files]
../rtl/ngb_pkg.sv
../rtl/ngb_kbank.sv
../rtl/ngb_gabor_pkg.sv
../rtl/ngb_clock_gate.sv
../rtl/ngb_fifo.sv
../rtl/ngb_gabor_add_level.sv
../rtl/ngb_gabor_records.sv
../rtl/ngb_gabor_plan.sv
../rtl/ngb_gabor_issue.sv
../rtl/ngb_gabor_prenorm.sv
../rtl/ngb_gabor_column.sv
../rtl/ngb_gabor_window.sv
../rtl/ngb_gabor_tree.sv
../rtl/ngb_gabor_blend.sv
../rtl/ngb_gabor.sv
ngb_formal_sram_sp.sv
ngb_formal_reset.sv
ngb_formal_pool_contract.sv
ngb_formal_gabor_frame.sv
ngb_formal_kbank_tag.sv
ngb_formal_gabor_tag.sv
