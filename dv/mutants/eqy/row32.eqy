# Row 32 equivalence proof

[gold]
read_slang rtl/ngb_pkg.sv rtl/ngb_gabor_pkg.sv rtl/ngb_clock_gate.sv rtl/ngb_gabor_prenorm.sv --top ngb_gabor_prenorm
prep -top ngb_gabor_prenorm
# Map the scale table to registers, so its read address is no matched point
memory_map
# Start from the reset state, which both copies reach after one reset cycle
setattr -set init 1'b0 w:walking_r
setattr -set init 5'b00000 w:walk_row_r

[gate]
read_slang rtl/ngb_pkg.sv rtl/ngb_gabor_pkg.sv rtl/ngb_clock_gate.sv build/mutants/eqy/row32/rtl/ngb_gabor_prenorm.sv --top ngb_gabor_prenorm
prep -top ngb_gabor_prenorm
memory_map
setattr -set init 1'b0 w:walking_r
setattr -set init 5'b11111 w:walk_row_r

# Leave the walk row and the nets decoded from it unmatched, since they differ while the walk is idle
[match *]
gold-nomatch walking_r
gold-nomatch walk_row_r
gold-nomatch walk_last
gold-nomatch rows_ready
gold-nomatch reached
# Keep the walk step and read start with them, since a cut there would let them fire while the walk is idle
gold-nomatch walk_step
gold-nomatch read_go

# Prove each partition from the reset state with PDR, which finds its own invariant
[strategy pdr]
use sby
engine abc pdr
timeout 600
