# Row 55 equivalence proof

[gold]
read_slang -D SYNTHESIS rtl/ngb_pkg.sv rtl/ngb_fifo.sv rtl/ngb_thin_decide.sv rtl/ngb_thin_pass.sv --top ngb_thin_pass
prep -flatten -top ngb_thin_pass
memory_map
# Start from the reset state, which both copies reach after one reset cycle
setattr -set init 3'b000 w:state_r
setattr -set init 1'b0 w:feed_skel_r

[gate]
read_slang -D SYNTHESIS rtl/ngb_pkg.sv rtl/ngb_fifo.sv rtl/ngb_thin_decide.sv build/mutants/eqy/row55/rtl/ngb_thin_pass.sv --top ngb_thin_pass
prep -flatten -top ngb_thin_pass
memory_map
setattr -set init 3'b000 w:state_r
setattr -set init 1'b1 w:feed_skel_r

# Leave the pass state and the skeleton feed unmatched, since the feed differs while the pass is idle
[match *]
gold-nomatch state_r
gold-nomatch feed_skel_r
# Keep the nets decoded from the feed with them, since a cut there would let them differ while idle
gold-nomatch next_pass
gold-nomatch step
gold-nomatch skel_push
gold-nomatch u_skel_fifo.i_push

# Prove each partition from the reset state with PDR, which finds its own invariant
[strategy pdr]
use sby
engine abc pdr
timeout 600
