Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the cycle and clock-enable budgets. A second set
of cases came from a later reading of the plan. Every case below held for the
plan as it stood and was fixed in the plan or the specification. The last
column names the test or run that covers it. Tests are named as ``make test``
runs them (unit tests as ``unit/NAME``, top-level tests as ``top/NAME``).

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A single clock gate on the adder tree closes at the first background
       column while outputs of the last foreground column are still in the
       tree, so they are lost or replaced.
     - high
     - A foreground bit travels with every column and output, each stage's
       gate opens for the bit entering it, and the fill bypass is delayed to
       the tree latency.
     - ``unit/gabor`` (checkerboard and staircase masks with gating), ``top/edges``, ``top/print_edges_checker_256x400``
   * - The frequency bin compared the peak span with edge times ``n``, so
       period 9 came out as 6.75 and every period of 6 or less failed.
     - high
     - The span is compared with edge times ``n - 1``.
     - ``unit/freq`` (periods 5, 10 and 15, two-peak signatures), ``top/print_period5_64x64``, ``top/print_period10_64x64``, ``top/print_period15_64x64``
   * - A map write fixed at 400 records overran a 64 x 64 job's map by 1,536
       bytes, and an 80 x 80 job has 25 records, half a beat at the end.
     - high
     - Exactly ``(W/16)(H/16)`` records are written, the last beat with
       strobes 0x0F when the count is odd.
     - ``top/job_64x64``, ``top/job_80x80``, ``top/job_256x400`` with the write tracker, ``unit/wdma``
   * - A stream line whose last beat lacks TLAST, or lines longer than the
       job width, were not flagged.
     - high
     - TLAST must be on the last beat of every line and on no other beat.
     - ``top/stream_tlast_missing``, ``top/stream_tlast_early``, ``top/stream_tuser_mid``, ``top/stream_before_tuser``, ``unit/fill_stream``
   * - Firmware writing the kernel window or the kernels-valid flag during a
       job collides with the loader on the single-port kernel SRAM.
     - high
     - Window accesses and kernels-valid writes are refused with PSLVERR
       while a job or load runs and in the stopped state.
     - ``top/window_busy``
   * - Between jobs the kernel bank is clock-gated, so window writes are lost
       or PREADY never rises.
     - high
     - The sequencer opens the kernel-bank clock for each window access,
       PREADY waits for the access, and the access counts as activity for the
       Q-channel.
     - ``top/window_idle``, ``unit/ctl``
   * - The kernel-unchanged skip reused the previous job's active file after a
       kernel reload that changed the same kernel number.
     - medium
     - The active tag has a valid bit cleared at pass 3 start and by every
       kernel SRAM write.
     - ``top/kernel_reload``, ``unit/gabor``, ``unit/kbank``
   * - A kernel load that ends in SLVERR left kernels-valid set over a
       half-written kernel set.
     - medium
     - KLOAD clears the flag first and sets it only after an error-free load.
     - ``top/kernel_load_error``
   * - A Q-channel request accepted with an error interrupt pending loses the
       error log to the power-down.
     - medium
     - The request is denied while any status bit or the error log is set,
       whatever the interrupt enables hold.
     - ``top/qchannel``, ``unit/ctl``
   * - Normalization gated per 8-column tile gives 68.7% of pass-3 cycles on
       a print split by a background gap, against the 65% target.
     - medium
     - The tree is gated in the lead-in. Normalization was gated per column
       step, which the pre-pass of the case on split prints below replaces.
     - ``top/gating_partial``, ``top/gating_split`` (see the case on split prints below)
   * - Smoothing the 35 blocks still pending at the end of pass 1 at 64
       cycles each overran the 2,000-cycle field budget.
     - medium
     - Smoothing and binning take at most 48 cycles per block.
     - ``top/budget_256x400``
   * - Mean and gain of 400 blocks had no store until the end of pass 1.
     - medium
     - Segm writes mean and gain to the block map as each block arrives.
     - bit-exact record comparison in every ``top/print_*`` and ``top/job_*`` test
   * - Gated units receive no clock edge during a synchronous reset, so their
       state stays random after power-up, for example a stray AWVALID.
     - high
     - Every clock gate, the inner gabor gates included, is held open while
       reset is low, and reset must last at least 4 cycles.
     - ``top/random_init``, ``top/reset_mid_job``
   * - The Q-channel request is asynchronous but was sampled without a
       synchronizer, so the sequencer and the accept flop could disagree.
     - high
     - The request passes a two-flop synchronizer and only its output is used.
       The Q-channel outputs come from flops.
     - ``unit/ctl`` and ``top/qchannel`` for the handshake. The setup-window race itself cannot be simulated, so it rests on the synchronizer wrapper and the flop outputs.
   * - Normalization with per-column gating still needs 66.2% of pass-3
       cycles on a print whose block rows are split by background gaps.
     - medium
     - Pass 3 normalizes every tile of 16 rows by 8 columns that a foreground
       output reads, once, and writes it back to the frame buffer. The strips
       read normalized pixels and have no multipliers of their own. The
       normalization now runs beside the strips, as the pass 3 case below
       describes.
     - ``top/gating_split``, ``top/gating_partial``, ``unit/gabor`` (every written word compared with the reference, and exactly the reached tiles written)
   * - The frequency bits of a background block were never written, so the
       map carried a previous job's value or random SRAM data.
     - medium
     - Every background block gets frequency bin 0, written in the fill-in
       phase of every job, and never counts as a valid neighbour.
     - bit-exact record comparison in every ``top/print_*`` test, ``unit/freq``
   * - A power-down was accepted while an unread error was held with its
       interrupt disabled.
     - medium
     - The request is denied while any status bit or the error log is set.
     - ``top/qchannel``, ``unit/ctl``

Review of the landed design
---------------------------

A reading of the landed RTL of the engine, ``ngb_gabor``, ``ngb_kbank``,
``ngb_fbuf`` and ``ngb_fill_axi``, of the budget and gating tests, of the
synthesis report and of the layout runs gave the cases below. Each has a
test. The first two were fixed in the RTL, and their tests fail on the
design as it was.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The normalization pre-pass ran alone before the first strip, 800 tiles
       at about 17 cycles each, while the strips left every bank idle 15
       cycles in 16. Pass 3 took 121,696 cycles on the all-foreground
       256 x 400 frame against the figure of about 108,000.
     - medium
     - Only block row 0 is normalized before the first strip. Block row
       ``b + 1`` is normalized in the bank cycles the strips of block row
       ``b`` leave free, and strip ``s`` waits until the block row of row
       ``min(2s + 8, H - 1)`` is written back. The pre-pass keeps each tile in
       a buffer of its own instead of taking it from the bank outputs. An
       assertion in ``ngb_gabor`` checks the order both ways.
     - ``top/budget_256x400`` (fails above 110,160 pass 3 cycles),
       ``top/pass3_shapes``, ``top/pass3_abort``, ``top/pass3_reset``,
       ``top/pass3_stalls``, the ``stream_pass3_*`` tests, ``unit/gabor``
       (bank model that scrambles its outputs in every cycle without a read)
   * - The read master trusted RLAST. A burst whose last beat lacked RLAST
       left the job in its fill phase for ever, an early RLAST let a short
       burst pass as complete, and an R beat with no burst outstanding
       stopped the read master.
     - high
     - Every burst's beats are counted against its ARLEN. A mismatch or a
       stray beat is logged with the new cause PROTOCOL, nothing is written
       after the failing beat, the outstanding bursts are drained and the job
       or kernel load ends with ERROR.
     - ``top/protocol_early_fill``, ``top/protocol_missing_fill``,
       ``top/protocol_stray_fill``, ``top/protocol_early_kload``,
       ``top/protocol_missing_kload``, ``top/protocol_stray_kload``,
       ``unit/fill_axi``
   * - No test drove the inputs while reset was low, so a port that accepted
       a transfer during reset, or failed in the first cycle after it, would
       not have been seen.
     - medium
     - A test per build drives every input to random values during reset,
       checks every cycle that no port accepts or starts a transfer, and then
       uses every slave port in the first cycle after reset.
     - ``top/reset_ports``, ``top/stream_reset_ports``
   * - The tile port of the frame buffer was a full crossbar: each of the 16
       lanes chose among the 16 bank words of 64 bits straight from the
       macro outputs, about 1,024 sixteen-input multiplexers. Global route of
       ``ngb_fbuf`` overflowed by about 33,600 on two floorplans.
     - high
     - The bank words are registered where the macros present them, a
       rotator of four 2:1 levels turns them by the first row modulo 16, and
       a separate step copies the bank 0 or bank 15 word into the lanes
       outside the frame. The tile latency grows from one to two cycles and
       grad, the pre-pass and the strips take it from ``TILE_LATENCY``. The
       gather port picks each sample's pixel next to its bank, so only 8-bit
       pixels are routed.
     - ``unit/fbuf`` (every first row from -15 to ``H + 7`` at several
       heights, back-to-back tiles, writes after a read, every bank-conflict
       pattern of four samples), ``top/budget_256x400``, ``make pnr-ngb_fbuf``

Blend mode
----------

The plan for per-pixel kernel blending was reviewed the same way, by working
cases through it. These cases held for the plan and were fixed in it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A strip whose bins run A, B, A along a block row reuses A's
       coefficient file at the third column. The load for the fourth column
       goes into a file that the first column has left, which is A's, and
       the half-blocks after it read the wrong kernel.
     - high
     - Each file counts the column steps that name it, from assignment until
       the step's last tree pass leaves the multiplier, and the loader
       writes only a file whose count is zero.
     - ``top/blend_kernels`` (``blend_aba_256x64``), ``top/blend_modes``,
       ``top/blend_reload``, ``unit/kbank`` (bins A, B, A), the kernel-bank
       proof of ``make formal``
   * - A foreground block with two kernels at its last column step, then a
       background block. The fill bytes pass a bypass delayed only by the
       tree and overtake the blended bytes, which also pass the weight stage.
     - high
     - In blend mode the fill bypass and the foreground bit are delayed by
       the whole tree, weight and accumulator latency.
     - ``top/blend_kernels`` (``blend_kedges_256x128``, steps before a
       background block with 1, 2 and 3 kernels), ``top/blend_job_256x400``,
       ``top/blend_print_split_256x400``, each under the write model that
       flags a byte written twice or out of place
   * - Pool tags kept across jobs. After a kernel reload, after a plain job
       that rewrites pool files, or after an abort during a load, a blend job
       finds a stale tag and filters with old coefficients.
     - medium
     - Every tag has a valid bit, cleared at each job start in both modes
       and by every kernel-SRAM write, and set only when its file's load is
       complete.
     - ``top/blend_reload``, ``top/blend_modes``, ``top/blend_load_abort``

Quad mode
---------

The plan for the odd (quadrature) output was reviewed in the same way before
its design work. These cases held for the plan and were fixed in it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Sensor build with the kernel window grown to 800 words from 0x2000.
       Word 512 sits at 0x4000, past the 14-bit APB address, so it aliases
       to 0x0000 (the counters, or CTRL if the interconnect drops bit 14) and
       is lost or starts a job, and odd kernels 11 to 39 are filtered from
       unwritten SRAM.
     - high
     - The APB address is 15 bits in both builds. The odd kernels have their
       own window at 0x4000 to 0x58FC, every other address stays where it
       was, and the unmapped addresses from 0x5900 to 0x7FFF are refused.
     - ``top/stream_quad_window`` (every odd kernel word written and read
       back, both window ends, the words just past them, the refused range
       and the old aliases), ``top/quad_registers``,
       ``top/stream_quad_registers``, ``unit/csr``
   * - Blend mode with QUAD set, own block (2, 3), its horizontal and
       diagonal neighbours in the background with stored bin 14. Taking
       sigma from the stored bin gives ``S_o = 64 acc_o`` by the four-term
       sum but ``1,024 acc_o`` once equal tags are merged (byte 7 against 116
       at ``ODD_SHIFT`` 13), and at a frame corner an absent bin read as 0
       flips the sign.
     - high
     - A term outside the frame or in the background takes the own block's
       kernel and bin, so its sigma is +1. The stored bin of a background
       block is never used.
     - ``top/quad_signs`` and ``top/stream_quad_signs``
       (``quad_bgbins_256x128``, background neighbours whose stored bins are
       more than 8 from the own bin), ``top/quad_corners`` and
       ``top/stream_quad_corners`` (foreground up to all four frame corners),
       ``unit/gabor_blend`` (frames with background neighbours of far stored
       bins and neighbours outside the frame)
   * - Blend mode with QUAD set, six background blocks at the start of a
       block row and three new kernels at the first foreground half block.
       A planner two half blocks ahead starts the loads only 32 cycles
       early, three loads of 20 words take about 63, and the strip waits
       about 31 cycles.
     - medium
     - The planner's lead counts foreground half blocks only, so the loads
       start as soon as the pool has free files. Blend-mode cycles with QUAD
       clear may only drop.
     - ``top/quad_lead`` (``LOAD_WAITS`` 0 with QUAD set and
       clear), ``unit/gabor_blend`` (loads after a background run),
       ``unit/gabor_waits`` (slack of every foreground half block to its
       files, tight, gap and random maps, QUAD set and clear),
       ``top/blend_budget_256x400``, ``top/blend_budget_whorl``
   * - A write buffer kept at 4,096 bits and split into four queues of one
       burst each. At column 128 all four are full, their bursts leave one
       after another on the single W channel, the last waits about 48 cycles,
       and the strips stall about 64 of 1,052 cycles.
     - medium
     - The odd image gets two 256-byte row queues beside those of the
       enhanced image, and the credits cover both images.
     - ``top/quad_budget_256x400`` (pass 3 within 2% of the
       strip formula with the write channel always ready), ``unit/wdma``
       (``quad_ready_256x400``, no cycle waiting for write space)
   * - 800 kernel words in the two 512 x 64 macros of the blend design. With
       the address cut to 9 bits, word 512 of a KLOAD_ODD overwrites even
       kernel 0.
     - low
     - The kernel SRAM uses two 1024 x 64 macros.
     - ``top/quad_lead`` (KLOAD then KLOAD_ODD, both images bit-exact on a
       frame with 15 foreground blocks on kernel 0 in the C model),
       ``unit/sram_sp_macro`` (every word of the 800 x 128 RAM on the IHP
       macro models), the address assertion of ``ngb_sram_sp``

Thin mode
---------

The plan for binarization and thinning was reviewed in the same way before its
design work. These cases held for the plan and were fixed in it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 256 x 400 with THIN set and ``MAX_ITER`` 0. One read-out pass feeding
       both bit images puts 3,200 beats on the one W channel against a pass
       bound of 2,032 cycles (320 beats against 272 at 80 x 80). The first
       pass also starts behind up to 64 beats of the last strip's image
       bursts (QUAD set, W 256), and a bit-image buffer of one burst stalls
       it past the bound.
     - medium
     - Each pass feeds at most one bit image, so ``MAX_ITER`` 0 runs two
       read-only passes. The bound of the first pass adds the pass-3 W beats
       still queued when pass 4 starts.
     - ``top/thin_pass4_80x80``, ``top/stream_thin_pass4_80x80`` and
       ``top/thin_budget_256x400`` (the pass 4 counter against the bound at
       ``MAX_ITER`` 0, 1 and 15 and at 31 passes, QUAD set and clear, write
       channel always ready)
   * - 80 x 80, row ends. Row ``y`` is written while row ``y + 1`` is read,
       but the last word of row ``y`` can be decided only after the last
       word of row ``y + 1``, when the reads have moved to row ``y + 2`` on
       the same bank. With one idle cycle per row a read and a write meet on
       one bank, or the pass needs more idle cycles.
     - medium
     - A decided row is held until the reads are on the other bank (decided
       when row ``y + 1`` is in, written while row ``y + 3`` is read), in two
       decided-row registers, with no idle cycle. Every row is read before
       it is rewritten.
     - the bank proof of ``make formal`` (``formal/thin.sby``),
       ``top/thin_job_64x64``, ``top/thin_job_80x80``,
       ``top/thin_job_144x64``, ``top/thin_job_256x400`` and their
       ``stream_`` twins (bit-exact skeletons at W 64, 80, 144 and 256 with
       the pass 4 check), ``top/thin_edges``
   * - A THIN job that ends by error or abort before pass 4 ends, after a
       THIN job that completed. Keeping ``THIN_STATUS`` until a pass 4
       completes shows the old job's iterations as this job's.
     - low
     - ``THIN_STATUS`` is cleared on the edge that accepts a START with
       THIN set, also one that then fails its checks, and written only when
       pass 4 ends normally.
     - ``top/thin_status_stops`` and ``top/stream_thin_status_stops`` (a
       THIN job, then THIN jobs aborted in pass 3, with SLVERR on the binary
       image and on the skeleton, with SLVERR on the last skeleton burst, a
       THIN START that fails ALIGN and plain jobs that stop early, reading
       ``THIN_STATUS`` after each), ``top/thin_abort_pass4``
