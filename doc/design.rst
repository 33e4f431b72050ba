Ningbo-GFB design
=================

This guide describes how the units of the engine work together. You need it
when you change a unit. What the block does at its ports is in the interface
specification, and that document decides where the two differ.

Partition
---------

Both tops hold one ``ngb_engine`` and a front end. ``ngb_top_mem`` uses
``ngb_fill_axi`` and ``ngb_top_stream`` uses ``ngb_fill_stream``, behind the
same engine-side ports. The tops hold every handshake output low while reset is
low. The engine holds the register block, the sequencer, the two-flop
synchronizer of the Q-channel request, one clock gate per unit and the units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``ngb_csr``
     - APB registers, shadow copy, interrupt, error log, counters, both kernel
       windows
   * - ``ngb_ctl``
     - phase sequencer, abort drain, clock enables, Q-channel
   * - ``ngb_fill_axi``, ``ngb_fill_stream``
     - frame into the frame buffer, kernels into the kernel SRAM
   * - ``ngb_fbuf``
     - 16 banks of 800 x 64 bits with a write, a tile and a gather port
   * - ``ngb_bmap``
     - 400 block records in one RAM, one client port per unit
   * - ``ngb_grad``
     - pass 1 Sobel and block sums at 4 pixels per cycle
   * - ``ngb_orient``
     - block vectors, coherence, 5 x 5 smoothing and CORDIC binning
   * - ``ngb_segm``
     - mean, variance, gain, raw mask, close and open
   * - ``ngb_freq``
     - pass 2 signatures, peak rule and fill-in
   * - ``ngb_kbank``
     - kernel SRAM of both kernel sets, dihedral loader, six coefficient
       files with an even and an odd half (active and shadow in plain mode, a
       pool in blend mode)
   * - ``ngb_gabor``
     - pass 3 normalization pre-pass, strips, window, MAC tree, output bytes,
       and in blend mode the planner and the weight stage
   * - ``ngb_wdma``
     - image, odd image, bit image and map writes over AXI4
   * - ``ngb_thin``
     - binarizer in pass 3, two-bank store of the binary image, thinning
       passes and read-out in pass 4

Unit control
------------

Every unit follows the same convention.

- ``i_start`` is a one-cycle pulse in the first cycle of the unit's phase. The
  configuration is the shadow copy, which stays stable for the whole job.
- ``o_busy`` is a flop. It rises the cycle after ``i_start`` and falls when the
  unit has finished everything, including granted block-map writes and, for
  the AXI units, every response. The sequencer ignores it in the start cycle.
- ``i_abort`` is a one-cycle pulse. A unit without AXI returns to idle within
  two cycles. The read master stops issuing and drains, and the write master
  completes the data of issued bursts and collects their responses. The
  stream capture holds ``o_tready`` low while ``i_abort`` is high, so it takes
  no beat in the cycle before it is idle again.
- ``o_error_valid`` with ``o_error`` reports one error per failing burst. After
  an error the unit stops issuing and drains by itself, and the sequencer
  aborts the others. The read master keeps the address and length of each
  issued burst in a four-entry FIFO and counts the beats of the head burst,
  so it ends a burst at its last beat or at RLAST, whichever comes first. It
  reports only the first protocol error of a job or kernel load, and it drops
  ``o_rready`` in its last busy cycle so that no beat is taken unreported.
- ``o_error_valid`` is a flop that rises in the cycle after the edge that
  takes the failing response. The ABORT command reaches the sequencer one
  cycle earlier, in its APB access cycle. To give the error the win that the
  specification gives it on the same port edge, an error reported in the first
  cycle of the abort drain turns the ending into ERROR. Any later error only
  reaches the log.

Every unit except the register block and the sequencer runs on a gated clock.
The sequencer enables a unit while its phase is active, while it reports busy,
and during reset, when every gate is held open so that the synchronous reset
reaches all state. A unit must therefore leave every output that the
sequencer reads at its idle value whenever busy is low, because its clock may
stop in the next cycle. ``ngb_gabor`` has clock gates of its own for the
pre-pass tile buffer and multipliers, the column registers, the window and
each tree stage, and they are held open during reset as well. ``ngb_kbank``
has one for its staging register and one for each half of each coefficient
file. These flops hold only coefficient data and have no reset, so their gates
stay closed during reset.

Phases and shared resources
---------------------------

The phase decides which unit owns each shared port, so no two phases compete
for a memory.

.. list-table::
   :header-rows: 1

   * - Phase
     - Frame-buffer port
     - Block-map clients, by priority
     - Ends when
   * - fill
     - fill unit on the write port
     - none
     - the fill unit is not busy
   * - pass 1
     - grad on the tile port
     - orient, then segm
     - grad is not busy
   * - field
     - none
     - orient, then segm
     - orient and segm are not busy
   * - pass 2
     - freq on the gather port
     - freq
     - freq raises ``o_fill_in``
   * - fill-in
     - none
     - freq
     - freq is not busy
   * - pass 3
     - gabor on the tile port and the write port
     - gabor
     - gabor is not busy
   * - pass 4, THIN set only
     - none, the thinning unit owns its store
     - none
     - thin is not busy
   * - drain
     - none
     - wdma
     - wdma is not busy
   * - kernel load
     - fill unit on the kernel bank's load port
     - none
     - the fill unit is not busy

With ``MODE.THIN`` set the sequencer runs pass 4 (phase 11) between pass 3 and
the drain. Pass 3 still ends when the filter is idle, so its length does not
change. The thinning unit gets a start pulse in the first cycle of pass 3 for
its binarizer and another in the first cycle of pass 4. Pass 4 ends in the
cycle after the thinning unit drops busy, which it does once the write master
has taken its last skeleton word. The drain then starts the map writes as it
does after pass 3 with THIN clear. A write error or ABORT in pass 4 leads to the
abort drain like in any running phase, and the drain also waits for the
thinning unit. The clock enables of a THIN job differ only in two units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Clock enable
   * - 10 thin
     - THIN set and pass 3 or pass 4, or the thinning unit busy
   * - 8 write DMA
     - pass 3, pass 4, drain, or busy
   * - all others
     - unchanged, so a job with THIN clear has the same enables cycle for cycle

The binarizer needs the foreground bit of each output byte. In blend mode it
is a flop beside the output byte in ``ngb_gabor_blend``. In plain mode the
bytes come from the tree, so ``ngb_gabor`` delays each tree pass's foreground
bit by the tree latency plus one cycle.

Ports between units
-------------------

Frame buffer. A word written for row ``y`` and word ``w`` goes to bank ``y mod
16``, address ``(y / 16) * 32 + w``. A tile request names a signed first row
and a word, and the 16 lanes come back ``TILE_LATENCY`` cycles later, which is
2, lane ``i`` holding row ``clamp(first + i, 0, H - 1)``. You may send a tile
request in every cycle, each with its own first row, anywhere from -15 to
``H + 7``. The tile port works in three steps.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
     - Loaded at the end of the cycle
   * - T
     - Each bank reads the one row it holds between ``clamp(first)`` and
       ``clamp(first + 15)``. The port computes the rotation ``first mod 16``
       and two lane masks, the lanes above row 0 and the lanes below row
       ``H - 1``.
     - rotation and masks
   * - T + 1
     - The macros present the 16 bank words.
     - the 16 bank words, rotation and masks
   * - T + 2
     - A rotator of four 2:1 levels, one per rotation bit, gives lane ``i``
       the word of bank ``(first + i) mod 16``. Then each lane in the top mask
       takes the bank 0 word and each lane in the bottom mask the bank 15
       word. ``o_tile_valid`` is high and ``o_tile_data`` holds the tile.
     - nothing in the frame buffer

The bank words are registered in the cycle the macros present them, so an
access of any port in cycle T + 1, a write included, does not change the
tile. ``o_tile_data`` comes from these registers through the rotator and the
edge choice without a register behind them, so register the tile in the
client with little logic in front. It holds its value until the next tile
response. Grad, the pre-pass and the strips take their timing from
``TILE_LATENCY``.

The edge words are right because the banks read clamped rows. A lane above
the frame means a negative first row, so the rows read start at row 0 and
bank 0 reads row 0. A lane below the frame means the rows read end at row
``H - 1``, which bank 15 holds because ``H`` is a multiple of 16. This is also
true when every lane lies below the frame, and then only bank 15 reads.

A gather request carries 4 clamped samples and a tag. Samples on distinct
banks are read in one cycle, samples that share a bank are serialized, and two
samples on one word count as one read. Next to each bank a byte select picks
each sample's pixel out of the bank's word by the sample's column mod 8, so
only 8-bit pixels travel from the banks to the samples. Responses return in
request order, two cycles after acceptance when there is no conflict.

Block map. A client holds its request until the grant, which is combinational
from valid, phase and priority. Read data comes one cycle after the grant.
Orient writes the bin and coherence of a block in one masked write, segm
writes mean and gain as each block arrives and the final foreground bits after
pass 1, and freq writes the frequency bits of every block in the fill-in.

Pass 1 streams. Grad hands the five sums of each block to orient and segm
together, with valid and ready, in raster block order. Orient hands each
block's coherence to segm as soon as it is known, before smoothing.

Frequency map. ``ngb_freq_fill`` keeps the foreground bit, valid bit and bin
of all 400 blocks in flops, as a shift register of 25 map rows of 16 blocks.
During pass 2 the rows stay in place, and the foreground bits and pass 2
results are written through a row decode and a column decode, each write
enable being the AND of one row line and one column line.

In the fill-in the frame's rows rotate by one map row per cycle, so map row 0
always holds the block row being updated and map row 1 the row below it. The
row above is kept in a register as it was before its update, because its new
value has already moved on. Every iteration therefore reads the rows as they
were at its start. The updated row leaves map row 0 and enters at the frame's
last row, which takes it from one bus that runs past every map row. The map
rows beyond the frame keep their own values. An iteration takes one
cycle per block row, so every row is back in place after each iteration.
``o_iterate_done`` pulses 4 H / 16 + 1 cycles after ``i_iterate``.

While the sequencer writes the final bins, it reads the blocks in raster
order. The fill unit answers from map row 0 while the read row equals the row
it holds, and from map row 1 once the read has stepped to the next row, and
in that cycle the rows rotate by one. The read row must therefore stay or
step by one row per cycle from row 0, which an assertion checks. Note that
``o_read_bin`` is only meaningful during pass 2 and from ``o_iterate_done``
on, and no longer after the read has passed the frame's last row. The
sequencer samples it only when it loads a write.

Without a decoded row write-back, a read of the row ahead or a random block
read, ``make synth-ngb_freq_fill`` gives the unit 31,738 cells, 2,079 flops,
54 ``sg13g2_mux4`` and 695 ``sg13g2_mux2`` cells and +3.010 ns of setup
slack at the slow corner. The map with decoded reads and writes gave 30,303
cells, 2,233 flops, 1,011 ``sg13g2_mux4`` and 343 ``sg13g2_mux2`` cells and
+2.380 ns. These figures are of a first version that passed the updated row
down through the rows beyond the frame, one multiplexer each, which the bus
replaced with the same function. A trace of the ports of ``ngb_freq`` in
every cycle of the 94 cases of ``make unit-freq`` (block-map and gather
requests, grants, busy and fill-in flags) was the same for both map
organizations. That comparison is not part of the test suite.

Kernel selection. Gabor sends the kernel and transform of the next foreground
block to the kernel bank ahead of time. The bank loads the shadow file through
the transform in 11 cycles, or skips the load when kernel and transform equal
the active ones and the active tag is valid. Gabor pulses ``o_advance`` when
the first output of the block reaches the multipliers, and the files swap. The
loader never writes the active file.

Odd halves. Each coefficient file holds the 113 even coefficients and the 112
odd coefficients of its kernel. With ``MODE.QUAD`` clear the loader reads only
the 10 even words, with the cycles given above. In a quad job it reads the 10
odd words of the same kernel (words ``400 + 10q`` to ``400 + 10q + 9``) right
after the even ones, so a load takes 21 cycles, and the file is loaded only
when both halves are written. Each odd coefficient comes from the lane of the
even coefficient at the same index. The loader reads a stored -512 as -511,
so that the negations below cannot wrap, then negates it when the transform
reaches it through its mirror (``s > 112``) and, for transforms 1 and 2, once
more for the bin sign. Transforms 4 to 7, which the bin table never uses, take
the sign of transforms 0 to 3. Gabor names the half with ``i_read_odd`` one
cycle ahead, as it names the file, and the odd half shows coefficient 112 as
0. A plain-mode quad block takes 64 cycles and a blend-mode quad strip leaves
about 54 of 64 cycles for two loads, so the longer load fits both modes.

Staging register. The loader writes a half of a coefficient file in one
cycle, not word by word. It shifts each word it reads into a staging register
of nine words of 120 bits (12 coefficients), whose clock gate opens only in a
cycle that brings a word. When the last word of a half arrives, the staging
register holds the nine words before it. The transform muxes then take every
coefficient of the half from these nine words and the SRAM read data, and the
half is written on that edge through its own clock gate, so the coefficient
flops need no enable muxes. Each mux selects one of eight fixed sources, one
per transform, so the loader needs no per-word compare. Odd word ``10 + w``
of a quad load takes the place of even word ``w``, so one set of muxes serves
both halves, and the odd half adds only the -512 clamp and the negation. The
cycles of a load do not change. The even half is written on the edge that
ends the cycle of word 9 and the odd half on that of word 19, which is also
the edge on which the loaded state or the valid bit is set. A load that a
start or an abort drops leaves unchanged every half whose last word it had not
reached.

Two exchanges between the gated flops and the unit clock happen on one edge.
The files and the staging register take the SRAM read data, which may change
on the same edge, and the file select register on the unit clock reads the
files. The kernel bank's unit test checks both. Every quad load writes its
even half on an edge on which the SRAM presents word 10, so the transform
checks would catch a file that took that word. A further test names a file
while a load writes it and checks that the select register shows the old half
after the write edge and the new half one edge later.

``make synth-ngb_kbank`` counts 43,140 cells, 16,044 flops and +4.450 ns of
setup slack at the slow corner with the staging register, on a path from
``i_assign_tag`` to ``o_assign_file``. With an enable mux in front of every
coefficient flop it counted 123,690 cells, about 68,000 of them buffers, and
14,964 flops.

Transform select copies. The transform of a load picks the word and lane of
every coefficient index and the sign of every odd one. From one flop it drove
671 loads before the staging register, and before placement the flow does not
buffer a flop's output, so that net alone took 13.9 ns. The loader keeps ``TRANSFORM_COPIES``
copies of the transform instead (29), each its own flop marked ``keep`` so
that synthesis does not merge them, and each copy drives the word muxes and
signs of ``TRANSFORM_GROUP_COEFS`` coefficient indices (4).
``load_transform_r`` still holds the transform for the tag of plain mode. The
copies and ``load_transform_r`` are reset, and an assertion checks that every
copy equals it. The copies change no cycle of a load. With the single flop,
before the staging register, ``make synth-ngb_kbank`` gave -4.540 ns of setup
slack at the slow corner.

Window reads. A kernel window read takes the SRAM port like any other access,
and the lane it asks for goes through a register before it leaves for the
register block's read mux, so the access answers two cycles after it takes
the port. Without the register, the path from the macro through the lane mux
to ``o_window_read_data`` was the worst of the unit's layout.

Coefficient-file pool. In blend mode the kernel bank keeps its six coefficient
files as a pool. Each file has a tag (kernel and transform), a valid bit and a
count of the column-step groups that name it. Gabor assigns each distinct tag
of a group once before the group issues and releases it once when the group's
last tree pass has left the multipliers. A tag that is valid or being loaded is
taken at once. A new tag is taken when the loader is free and some file has a
zero count, preferring an invalid file, and its load starts. The loader writes
only that file, and its valid bit rises when the load of both halves in a quad
job, or of the even half otherwise, completes. Gabor reads a file only after
its valid bit rose, and names it one cycle ahead because the file select is
registered in front of the multipliers. Every valid bit clears at a start and
at every kernel-SRAM write of either set, and the counts clear at a start. An
abort drops the running load, so its file stays invalid, and clears the counts
with the flushed filter. In plain mode the same loader fills files 0 and 1 as
active and shadow, and the registered select keeps the cycle timing of the
swap.

Output bytes. Gabor sends the enhanced image on the even lane and, in quad
mode, the odd image on the odd lane, each at most one byte per cycle. On each
lane the bytes of strip ``s`` come column by column, row ``2s`` then row
``2s + 1``. Gabor issues a column only when the credit counter of every lane
in use allows. Each counter starts at 512 bytes, each column costs 2, and each
credit pulse from wdma returns 8, ``o_credit_return`` for the even lane and
``o_odd_credit_return`` for the odd lane. Wdma keeps one 256-byte queue per
row and image and returns the credits of an image in pairs, once a beat of
each of its rows has left, so no queue can overflow. How wdma fills and
drains the queues is in Write master.

Pass 3
------

Pass 3 normalizes every tile of 16 rows by 8 columns that a foreground output
reaches, writes it back to the frame buffer, and filters the normalized pixels
in strips of two output rows. The normalization pre-pass and the strips run side
by side on the tile port and the write port, and the strips always go first.

Pre-pass. The pre-pass walks the tiles in raster order and decides one tile
per cycle. It skips a tile that no foreground output reads. For a reached tile
it reads all 16 rows in one tile read and keeps them in a tile buffer, because
the strips read the banks before the rows are used. It then normalizes one row
of 8 pixels per cycle with the 8 multipliers and writes the word back. A tile
costs one read, the tile latency and 16 writes, about 19 cycles. In every
cycle that reads a tile, for a strip or for the pre-pass, the pre-pass
pipeline holds and writes nothing. A pre-pass read that meets a strip read
waits one cycle, and the next cycle is free because a strip never reads in two
cycles in a row. The pre-pass fetches foreground bit, mean and gain one block
row ahead of its walk.

Order. Strip ``s`` filters output rows ``2s`` and ``2s + 1`` and reads rows
``2s - 7`` to ``2s + 8``, clamped to the frame. It reads its first tile only
when every tile of the block row that holds row ``min(2s + 8, H - 1)`` has been
written back. The pre-pass counts the block rows written back from the oldest
word in its pipeline, which keeps raster order, and the issue point holds each
step until that count passes the block row of the strip's last row.

.. list-table::
   :header-rows: 1

   * - Block row
     - Normalized
     - First read by
   * - 0
     - before the first strip
     - strip 0
   * - 1
     - beside strips 0 to 3
     - strip 4
   * - ``b`` from 2
     - beside the strips, as far ahead as free bank cycles allow
     - strip ``8b - 4``

Block row 1 has the least slack. It has 4 strips of at least 156 cycles to
normalize its 8 to 32 tiles, and the strips leave about 15 bank cycles in 16
free. In steady state the pre-pass runs several block rows ahead and never
stalls a strip. When the issue point waits for write credits, the pre-pass goes
on.

``ngb_gabor`` asserts both sides of the order. A strip tile reads only block
rows counted as written back, and no word is written back to a block row that
a strip has read. With ``FORMAL`` defined the same two properties are also
one-expression assertions for Yosys, and the proof ``gabor_order`` of ``make
formal`` proves them for every legal frame size (see the Gabor filter section
of Formal proofs).

Block map. The pre-pass and the strips' record fetch share gabor's block-map
port. The pre-pass goes first until block row 0 is written back, and the strips
after that. A client that waits for a grant keeps the port until it gets it.

Strips. The strips read one tile every 16 cycles, shift one column into the
16 x 15 window every 2 cycles, and compute outputs ``(r, c)`` and ``(r + 1,
c)`` in the two cycles of the pair. The 112 symmetric pairs are pre-added,
multiplied with the active coefficients and summed with the centre product in
the adder tree. A foreground bit travels with every output, each tree stage's
gate opens only for the bit entering it, and background outputs take the fill
value through a bypass of the same latency.

Quad mode. With ``MODE.QUAD`` set, a foreground column step holds the window
for four cycles and runs the tree four times, even row ``r``, even row ``r +
1``, odd row ``r`` and odd row ``r + 1``. An odd pass pre-subtracts each
symmetric pair instead of adding it, because the odd kernel is
point-antisymmetric, and its centre term is zero. The issue point names the
half of the coefficient file with ``o_read_odd`` in the same cycle as
``o_read_file``, one cycle before the multipliers read it, so the bank's
registered select gives the odd half on exactly the odd passes. The bank
presents odd coefficient ``i`` at the window position of pair ``i`` with the
transform, the mirror sign and the bin sign applied, and the tree ignores its
coefficient 112. In plain mode the bank reads the half of the active file. A
background, lead-in or lead-out step keeps its two cycles, so a strip takes 28
plus the sum of ``P(c)`` over its columns, with ``P = 4`` for a foreground
column and 2 for a background one. ``o_advance`` still marks the first pass of
a block's first step. The last-of-strip flag marks the strip's last even pass
and, in quad mode, also its last odd pass. The tree and the weight stage pass
it on with the even byte only, and an assertion in ``ngb_gabor`` checks that
every strip gives ``2W`` even bytes. The odd lane carries no strip end.

A flag travels with every pass and sends the tree output to the even or the
odd byte lane. An odd pass gives an odd byte, which ``odd_byte`` in
``ngb_gabor_pkg`` rounds and saturates to a signed byte beside
``output_byte``. A background pass of a quad job gives a fill byte to the even
lane and a zero byte to the odd lane in the same cycle, so both bypasses have
the full tree latency. In a foreground step the even bytes leave two cycles
ahead of the odd bytes. Each lane therefore carries at most one byte per cycle
in row order, and the odd lane trails the even lane by at most two bytes. In
blend mode both lanes come from the weight stage.

Each lane has its own credit counter with the rules of the even one. With
QUAD set a column issues only when both counters hold 2 bytes, and with QUAD
clear the odd counter stays at 512 and is not checked.

Row select copies. The flag that picks window rows 0 to 14 or 1 to 15 would
reach every pre-add mux of the tree from one flop. The issue point keeps
``SELECT_COPIES`` copies of it instead (``ngb_gabor_pkg``, 38), each its own
flop, and each copy drives the muxes of ``SELECT_GROUP_TERMS`` tree terms (3).
Every copy is marked ``keep``, so synthesis does not merge the identical flops
back into one. The add or subtract select of the odd passes has the same
fan-out, so each copy is a pair of flops, one for each select, with the same
``keep`` attribute. Assertions in ``ngb_gabor_issue`` and ``ngb_gabor_tree``
check that the copies of each select always agree.

Reduced tree. ``ngb_gabor_tree`` takes the parameter ``PAIRS``, 112 by default,
and ``ngb_gabor`` passes its own ``TREE_PAIRS`` down. A value from 1 to 111
builds pairs 0 to ``PAIRS - 1`` and the centre only, with the same 5 stages,
so that a layout trial can build a smaller tree from the same RTL. Such a
tree does not compute the filter of the specification.

Blend mode in pass 3
--------------------

With ``MODE.BLEND`` set, the strips run the same window and tree as in plain
mode, but each column step holds the window for two cycles per distinct kernel
of its half block and runs the tree once per kernel and row. In quad mode it
holds four cycles per kernel and runs the tree twice per kernel and row, once
with the even and once with the odd half of the file. Four parts of
``ngb_gabor`` carry the mode, and with the bit clear none of them takes part.

.. list-table::
   :header-rows: 1

   * - Module
     - Job in blend mode
   * - ``ngb_gabor_records``
     - fetches for each strip the records of its own block row and of the
       neighbouring block row on the strip's side, and looks up the own,
       horizontal, vertical and diagonal blocks of a half block
   * - ``ngb_gabor_plan``
     - walks the half blocks in issue order, merges equal kernels into one to
       four kernels with the blocks that share each, finds the sign of each
       kernel's odd term, claims one pool file per kernel from ``ngb_kbank``
       and queues the plan, at most two foreground half blocks ahead of the
       issue point
   * - ``ngb_gabor_issue``
     - takes a half block's plan at its first column step once every file of
       the plan is loaded, issues ``2K`` passes per step (``4K`` in quad
       mode), names the file of each pass one cycle before the multipliers
       read it, and releases the files once the half block's last pass has
       left the multipliers
   * - ``ngb_gabor_blend``
     - computes the merged weight of each pass from ``u``, ``v`` and the
       blocks that share the kernel, multiplies it with the tree's ``acc``,
       sums the kernels of each row in one of two even accumulators, and in
       quad mode of two odd ones, and rounds, offsets and saturates the sums

The passes of a step run kernel by kernel, row ``r`` then row ``r + 1``, so the
two bytes of a step leave the weight stage in consecutive cycles in row order.
In quad mode a foreground step sends four passes per kernel: even row ``r``,
even row ``r + 1``, odd row ``r`` and odd row ``r + 1``. An odd pass adds its
weighted term to the odd accumulator of its row, or subtracts it when the pass
is negated. The odd bytes leave on their own lane two cycles after the even
bytes of the step, so each lane carries one byte per cycle at most, in row
order. A background pass of a quad job gives the fill byte on the even lane
and a zero on the odd lane in the same cycle. The issue point puts the
strip-end bit on the even pass of row ``r + 1`` of the last kernel and, in
quad mode, also on the odd pass of that row. The weight stage passes it on
with the even byte only, because the strip-end flag goes with the even lane.

A background step and a lead-in step keep their two cycles, and a strip takes
``28 + sum of 2K(c)`` cycles over its columns, with ``4K`` for a foreground
column in quad mode, plus any wait for a load. Every output of a blended job
goes through the weight stage, foreground or not, so a fill byte has the same
latency as a blended byte and never overtakes one. The weight stage adds three
cycles after the tree's accumulator, the product, the sum and the output byte,
for eight cycles from the last pass of a step to its byte.

Half blocks. Output rows ``r`` and ``r + 1`` of a strip lie in one half of a
block row, and the eight columns of one half of a block share their four
blocks, so a plan covers eight column steps. A neighbour outside the frame or
in the background takes the own block's kernel, and a background half block
has a plan of one pass per row that gives the fill value.

Plan queue. The queue holds the plans of two foreground half blocks. A
background half block takes no entry. Each entry counts the background half
blocks in front of it, and a tail counter counts those after the last entry,
so the issue point is offered a background plan until the count in front of
the head is used up. The planner's lead is therefore two foreground half
blocks however many background half blocks lie between them. After a run of
background half blocks the next foreground half block claims its files, and
its loads start, as soon as the pool has free files, which shortens some
blend jobs in either mode without changing a byte. The record buffers keep the
planner at most one strip ahead of the issue point, so the counts stay below
two strips of half blocks, and the planner waits rather than let a count
overflow.

Signs. The planner gives each kernel of a half block the sign of its odd
term. It finds the orientation bin of a kernel from its tag, ``o``, ``8 - o``,
``8 + o`` or ``16 - o`` for transforms 0 to 3 with ``o`` the canonical
orientation, and negates a kernel whose bin differs from the own block's bin
by more than 8. The tags of a neighbour outside the frame or in the background
are already the own block's, so such a neighbour never flips the sign and its
stored bin is never read. The own kernel always comes first with sign +1.

Files. A plan claims each distinct kernel once, and the bank counts the claims
of each file. Any three consecutive half blocks span at most three block
columns of two block rows, so they use at most six kernels and the six files
always hold them. Two planned foreground half blocks with background half
blocks between them can need more, and then the planner waits for files.
Files can be claimed by up to four foreground half blocks at once (one still
in the tree, the one issuing and two planned), and then the planner waits
until the oldest releases its files, which it does within ten cycles of its
last issue. The planner also waits while the bank's loader is busy, and the
issue point waits while a file of the next half block is not loaded.
``o_load_wait`` is high in every cycle that a foreground half block waits at
its first step for its plan or its loads and for nothing else, so a cycle
that also waits for records, normalized rows or write credits is not counted
in ``LOAD_WAITS``.

Write master
------------

``ngb_wdma`` packs the bytes of each lane into 64-bit words and keeps them in
four row queues of 32 words (256 bytes) each. A queue has its own planner,
which walks the queue's rows of the image from the first beat to the last.

.. list-table::
   :header-rows: 1

   * - Queue
     - Rows
     - First address
     - Used
   * - 0
     - ``2s`` of the enhanced image
     - ``IMAGE_BASE``
     - always
   * - 1
     - ``2s + 1`` of the enhanced image
     - ``IMAGE_BASE + W``
     - always
   * - 2
     - ``2s`` of the odd image
     - ``ODD_BASE``
     - quad mode
   * - 3
     - ``2s + 1`` of the odd image
     - ``ODD_BASE + W``
     - quad mode

Queues 0 and 1 share one array of 4,096 bits and queues 2 and 3 a second one,
because the flow takes no memory of more than 4,096 bits. Both arrays are
flops. With ``MODE.QUAD`` clear the odd lane is not read, the planners of
queues 2 and 3 start as done and the two queues stay empty.

Bursts. A planner's next burst ends at 16 beats, at the end of the row or at
the 4 KB boundary, whichever comes first, and it is ready once all its words
are in the queue. The map has a planner of its own over an 8-beat record buffer
that the block map fills during the drain. In each cycle that the address
channel is free and fewer than 4 bursts are outstanding, the picker issues one
ready burst. The two images take turns, the enhanced image first in each job.
After a burst of one image the queues of the other image go first, and within
an image row ``2s`` goes before row ``2s + 1``. A map burst is issued only in a
cycle with no image burst ready. With QUAD clear the odd queues are never
ready, so the order and every cycle are those of the enhanced image alone. A
four-entry FIFO keeps the source and length of each issued burst for the data
channel, which sends the bursts in address order, and a second one keeps each
burst's address for its response.

Queue size. In quad mode a foreground column step takes 4 cycles and puts one
byte into each of the four queues, so a queue fills a 16-beat burst in 512
cycles while the four queues' bursts need 64 cycles of the data channel. A
256-byte queue holds a second burst while the first waits, so with the write
channel always ready a queue never runs out of room and the strips never wait
for credit. The quad-mode budget cases of the write master's unit test (``make
unit-wdma``) count no credit stall. A queue of one burst would stall the strips
while the bursts of the other three queues hold the data channel.

Credits. Each image keeps the balance of beats sent from its two rows. A beat
that leaves while the other row has sent more beats completes a pair and adds
2 pulses to the image's pending count, and one pulse leaves per cycle. Busy
stays high until both pending counts are 0 and every response is in.

Area. The odd queues add 4,096 flops with their write enables and a 32-to-1
read mux of 64 bits per queue. ``make synth-ngb_wdma`` gives the figures below,
the first row from the write master before the odd queues were added.

.. list-table::
   :header-rows: 1

   * - Write master
     - Cells / flops
     - Design area
     - Worst setup slack, slow corner, 64 MHz
   * - enhanced image and map
     - 21,427 / 5,108
     - 0.450 mm²
     - +6.220 ns
   * - with the odd image
     - 49,921 / 9,367
     - 0.907 mm²
     - +5.990 ns

One ``RM_IHPSG13_1P_64x64`` macro (784.5 µm by 64.4 µm, 0.05 mm²) would hold
both odd queues, at the cost of a read-ahead register for the data channel and
a write port shared with the reads.

Thinning unit
-------------

``ngb_thin`` binarizes the enhanced image in pass 3, keeps the binary image in
a store of its own and thins it in place in pass 4. It contains the binarizer
``ngb_thin_pack``, the pass engine ``ngb_thin_pass`` with the 64-pixel
decision ``ngb_thin_decide``, and the store. It runs on the clock of unit 10,
which the sequencer enables in pass 3 and pass 4 of a job with ``MODE.THIN``
set.

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``i_pass3_start``
     - first cycle of pass 3, restarts the binarizer
   * - ``i_pixel_valid``, ``i_pixel``, ``i_pixel_foreground``
     - the even byte lane of ``ngb_gabor`` and the foreground bit of the
       byte's block
   * - ``i_start``
     - first cycle of pass 4
   * - ``i_abort``
     - stops the unit in the same cycle
   * - ``o_busy``
     - high from the cycle after ``i_start`` until the last skeleton word is
       taken, low the cycle after an abort
   * - ``o_status_valid``, ``o_iterations``, ``o_converged``
     - one-cycle pulse with the status when pass 4 ends normally
   * - ``o_bin_valid``, ``o_bin_data``, ``i_bin_ready``
     - binary image words in address order
   * - ``o_skel_valid``, ``o_skel_data``, ``i_skel_ready``
     - skeleton words in address order

Store. The store has two banks of 800 words of 64 bits, one per row parity,
each behind one ``ngb_sram_sp`` that maps to an ``RM_IHPSG13_1P_1024x64``
macro. Row ``y`` lives in bank ``y mod 2`` at word ``(y / 2) * 4 + x / 64``,
with pixel ``x`` at bit ``x mod 64``. A row takes ``ceil(W / 64)`` words and
the bits past ``W`` are 0. The binarizer owns the banks in pass 3 and the pass
engine in pass 4. The store is not reset, because pass 3 writes every word that
pass 4 of the same job reads.

Binarizer. A pixel is 1 when its block is foreground and its byte ``e`` is
below ``THRESHOLD`` with ``POLARITY`` 0, or above it with ``POLARITY`` 1. The
binarizer follows the lane order of a strip, the byte of row ``2s`` and then
that of row ``2s + 1`` for each column, and collects each row's bits in a
64-bit register. At column ``c`` it writes the row's word when ``c mod 64 =
63`` or ``c = W - 1`` and starts the next word from zero, so the bits past
``W`` stay 0. The write is registered, at most one word is written per cycle
and nothing else uses the store in pass 3, so the binarizer never holds the
filter back. Pass 4 waits inside the unit until the last word is written.

Passes. One pass over the store reads every word once and, in a subiteration
pass, writes every word once. The read stream of a pass feeds at most one
image.

.. list-table::
   :header-rows: 1

   * - ``MAX_ITER``
     - Passes
     - Images fed
   * - 0
     - two passes that only read
     - the binary image from the first, the skeleton from the second
   * - 1 to 15
     - subiteration 1 and 2 of each iteration, then one pass that only reads
     - the binary image from the first pass, the skeleton from the last

A removal in either subiteration sets the iteration's flag. After the second
subiteration the engine stops when the flag is clear (``CONVERGED`` 1) or when
``MAX_ITER`` iterations have removed pixels, and otherwise starts the next
iteration. ``ITERATIONS`` counts the iterations that removed at least one
pixel, so a job runs ``2 * (ITERATIONS + CONVERGED) + 1`` passes.

Pass engine. A pass moves in steps, and each step handles one word position
``(r, k)``, word ``k`` of row ``r``, in row order. Rows 0 to ``H - 1`` are read
from the store. The engine then steps through ``L`` more rows without reading,
whose words are 0, which gives the zero row below the frame and the time to
write the last rows. ``L`` is 3, or 5 when a row has one word.

.. list-table::
   :header-rows: 1

   * - Stage
     - Step
     - Action
   * - read
     - ``s``
     - read word ``k`` of row ``r``
   * - capture
     - ``s + 1``
     - put the word into line register ``r mod 4`` and into the buffer of the
       fed stream
   * - decide
     - ``s + 3``
     - decide word ``k`` of row ``r - 1`` from line registers ``r - 2``,
       ``r - 1`` and ``r`` and put the kept pixels into decided-row register
       ``(r - 1) mod 2``
   * - write
     - ``s``
     - write word ``k`` of row ``r - L`` from decided-row register
       ``(r - L) mod 2``

The line registers hold four rows of 256 bits. They are cleared when a pass
begins, so row -1 and the words past the row end read as 0, and the edge bits
of the neighbouring words come from the same registers. The capture of row
``y + 3`` replaces row ``y - 1`` only after the last decision of row ``y`` has
used it.

Decided rows. Row ``y`` shares its bank with row ``y + 2``. Its last word can
be decided only after the last word of row ``y + 1`` is in, when the reads have
moved on to row ``y + 2``. The engine therefore holds a decided row in one of
two decided-row registers and writes it while row ``y + 3`` is read, word
``k`` in the step that reads word ``k``. When a row has one word, the decision
of row ``y`` falls in the step that reads row ``y + 3``, so the row is written
with row ``y + 5`` instead. ``L`` is odd, so a write is always on the other
bank from the read of its step, and no idle cycle is needed. Every row is read
``L`` rows before it is rewritten, so each decision sees the image at the
start of the subiteration.

Stalls. A step happens in every cycle of a pass unless the 2-word buffer of
the fed stream is full. When the fed stream is not ready the whole pass stalls,
with no read, write, capture or decision. The macro keeps its read data while
it is not enabled, so the word read in the last step is captured in the next
one. The other stream's buffer drains on its own.

Timing. The read data of a bank goes through the bank select into the line
registers and the stream buffer. The decision is one stage of logic between the
line registers and the decided-row registers: the word select, the neighbour
and step counts and the subiteration's products. Store writes come from the
decided-row registers. Bank selects, addresses and enables come from the step
counters, and ``i_abort`` gates the step so that no store access happens in
the abort cycle.

Cycle bound. A pass takes ``(H + L) * ceil(W / 64)`` steps and one cycle to
choose the next pass. The first pass adds the start cycle and the last adds
the drain of the skeleton buffer and the status cycle. Every pass stays within
the specification's bound of ``H * (ceil(W / 64) + 1) + 32`` cycles. The table
gives the cycles of each pass with the streams always ready, as measured by
``make unit-thin``.

.. list-table::
   :header-rows: 1

   * - Frame
     - Cycles per pass, first / middle / last
     - Bound
   * - 64 x 64
     - 71 / 70 / 73
     - 160
   * - 80 x 80
     - 168 / 167 / 170
     - 272
   * - 144 x 96
     - 299 / 298 / 301
     - 416
   * - 256 x 400
     - 1,614 / 1,613 / 1,616
     - 2,032

Checks. The unit carries concurrent assertions for the store and the streams.
The signal ``bank_conflict`` in ``ngb_thin`` is high in a cycle that reads and
writes the same bank, and an assertion requires it low in every cycle. Other
assertions hold the stream words stable until taken, keep store writes to pass
3 and pass 4 and store addresses below 800, and drop ``o_busy`` the cycle after
an abort.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles at 256 x 400, all foreground
   * - pass 1
     - W x H / 4 plus a short pipeline tail
   * - field
     - at most 48 cycles per pending block, about 940 in all
   * - pass 2
     - 128 cycles per foreground block plus gather conflicts
   * - fill-in
     - about 500
   * - pass 3
     - about 19 cycles per normalized tile of block row 0, then 2W + 28 per
       strip, or 28 + sum of 2K(c) per strip in blend mode. In quad mode a
       foreground column takes 4 cycles in plain mode and 4K(c) in blend mode
   * - drain
     - map writes and the last responses, about 500

These figures are estimates. Only the job minus the fill is limited, by the
cycle target of 210,000 cycles. The measured figures are in the README.
