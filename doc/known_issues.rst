Known issues
============

This list holds every target the block misses, every test that fails and
stays in the suite, and every weakness found by a test, a probe or by reading
the design. A test listed here fails without failing ``make test``, as long as
it fails in the way its entry names. The list of top-level tests that may
fail is ``dv/tb/known_issues.txt``, where each entry gives the message that
the test fails with.

Missed targets and failing tests
--------------------------------

Four top-level tests fail and stay in the suite, all for one reason (LOAD_WAITS
no longer reached below). One target is missed: not every unit has a layout
that meets 64 MHz on its present RTL. The frame buffer misses it
(Frame buffer misses 64 MHz in layout below), the thinning unit has no layout
yet, and nine units were laid out on RTL that changed after them (Layouts of
older RTL below, and Binarization and thinning at the end).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - What happens
   * - Reach of the random blend tests
     - ``random_blend`` and ``random_blend_stream`` require a neighbour pair
       whose kernels differ in transform only among the blend jobs that they
       finish. Their drawn rounds do not always reach one, because the
       orientation smoothing turns most such pairs into a middle bin. A run
       that misses it adds up to three blend jobs on reach maps and fails if
       it still misses one. Until the planner's lead counted foreground half
       blocks only, the tests also required a blend job with ``LOAD_WAITS``
       above 0, and before that change seeds 1 to 8 of both builds passed
       with the requirement. No blend job can wait any more (LOAD_WAITS no
       longer reached), so the requirement was taken out and the bit-exact
       checks of both tests decide their verdict again. Seeds 1 and 2 of
       both builds, the seeds of the suite, were then run
       (``dv/tb/run_top.sh -j 1 random_blend@1 random_blend@2
       random_blend_stream@1 random_blend_stream@2``) and passed,
       ``random_blend_stream@2`` after one reach job and the other three
       without one. All 24 blend jobs that they finished read
       ``LOAD_WAITS`` 0. Seeds 3 to 8 were not run again, and a seed whose
       reach jobs all miss such a pair would fail. The first job of a queued
       round and the jobs aborted in pass 3 are left out of the counts.
   * - Orientation near cores, in dry patches and on checkerboards
     - Over all 23 synthetic prints 96.02% of contact blocks (2,919 of 3,040)
       are within one bin of the analytic orientation, meeting the target.
       Four prints miss it on their own: ``edges_checker_256x400`` at 79.5%
       (155 of 195), ``edges_checker_64x64`` at 87.5% (7 of 8),
       ``dry_256x400`` at 89.5% (358 of 400) and ``small_80x80`` at 92.0%
       (23 of 25). On ``dry_256x400`` and ``small_80x80`` the misses sit near
       the core and in low-contrast patches, where the 5 x 5 smoothing
       averages over a turning field. The two checkerboard prints draw a new
       stripe angle for every 3 x 3 block region, so their field jumps at the
       region borders. In the bit-exact Python reference every block that
       they miss has a block more than one bin away from its own analytic
       angle in its 5 x 5 smoothing window.
       ``flat_64x64`` has no foreground block and adds nothing to the figure.
       Measured by ``make targets``.
   * - Frequency at frame corners
     - Window samples clamped to the frame edge repeat the edge pixels, which
       can create false peaks. On ``period10_64x64`` block (3, 3) gets bin 1
       instead of 4, and on ``period15_64x64`` three corner blocks fail and
       take a neighbour's bin. This follows the specification.
   * - Orientation bin edges
     - The CORDIC angle is always odd and the bin edges are even, so no block
       lands exactly on an edge. Tests cover one unit either side of an edge.
   * - Frame buffer after a job
     - Pass 3 writes the normalized pixels over the raw ones, so after pass 3
       the frame buffer holds a mix of normalized and raw pixels. Nothing reads
       it after pass 3 and every job fills it again.
   * - Gain of nearly flat blocks
     - A block whose variance rounds down to 0 gets gain 255 even when it is
       not perfectly flat. Such pixels can reach foreground outputs within 7
       pixels of the block. This follows the specification.
   * - Read bursts cut short by RLAST
     - A slave that sets RLAST early and still sends the rest of the burst
       leaves beats that the read master counts against later bursts. Once no
       burst is outstanding the master ends and lowers ``o_rready``, so beats
       still held by the slave arrive in the next job or kernel load as beats
       with no burst outstanding and fail it with cause PROTOCOL. The unit test
       covers only a slave that stops at its early RLAST.
   * - Pass 3 strip stalls under random grants
     - The claim that the normalization beside the strips never stalls a
       strip is checked by ``unit/gabor`` only on jobs with full grants and
       fast write credits. Under random credits it is checked only as far as
       the pass 3 cycle count of ``top/pass3_stalls`` shows it.
   * - Frame buffer and kernel SRAM at a protocol error
     - The top-level tests cannot see the frame buffer or the kernel SRAM, so
       the rule that beats up to the failing one are written and nothing after
       it is checked by ``unit/fill_axi`` only. At the top level a failed
       kernel load is checked through ``KVALID`` and a START that must fail.
   * - Stop points of the pass 3 abort and reset tests
     - ``top/pass3_abort`` and ``top/pass3_reset`` place their stops by
       counting cycles from the first STATUS poll that shows pass 3, or from
       the first write address. Whether a stop falls exactly where block row
       ``b + 1`` is normalized beside the strips of block row ``b`` is
       inferred from timing, not observed.
   * - What line and branch coverage counts
     - Verilator 5.052 places no coverage point on continuous assignments or
       on most expressions, so ``make coverage`` measures the branches of
       procedural code and the lines they list. Three function arms that end
       in ``return`` are reached but never counted, and are excluded with that
       reason.
   * - Cover points hit by random tests only
     - Many cover points are hit only by the random tests on their fixed
       seeds. A change to the random generator can leave such a point
       uncovered, which ``make coverage`` then reports as a failure.
   * - Waived mutant row
     - Mutant row 32 is waived by an eqy proof that ``make mutants`` does not
       rerun. After a change to ``ngb_gabor_prenorm.sv`` you rerun it with
       ``dv/mutants/eqy/run_eqy.sh 32``.
   * - Gate-level runs
     - ``make gates GATES_FLAGS=--from-synth`` passed, ``13 passed, 0
       failed``, on the netlists of ``make synth`` from the sources of
       commit ``d57d85d``, with thin mode, mapped without the Liberty wire
       loads. The reset check from X passed on both builds, and
       ``job_64x64`` passed bit-exact on the ``ngb_top_mem`` netlist in
       10,523 cycles, as on the RTL. No quad or thin test ran on these
       netlists. Five quad tests passed on the netlists of ``cf3de7e``,
       mapped with the wire loads. The ``ngb_top_stream`` netlist runs the
       reset check only. ``make gates``
       with its own synthesis last ran from start to end on the sources of
       ``e4e5a94``. The Verilator step needs about 8 to 11 GB of memory. The
       runs check the synthesis netlist with zero delay, not a routed
       netlist with its timing.
   * - Error log lost between read and clear
     - Any write to ``ERR_CAUSE`` clears the whole log, so an error logged on
       the edge that ends your read of ``ERR_CAUSE``, or on a later edge
       before the one that ends your clearing write, is lost without a trace,
       ``OVERFLOW`` included. The Interrupt and error log section tells you
       to clear the log only when no job or kernel load is active.
       ``top/collide_log_loss`` shows the loss with one failing write
       response and with two, and that a clear on the logging edge keeps the
       error with the log empty or full. ``top/collide_log_kernel_errors``
       shows the same loss with one and two failing kernel beats, and
       ``top/stream_collide_log_loss`` with write responses and with each of
       the three malformed stream beats. No loss sweep uses a failing frame
       beat, which passes the read master that kernel beats pass.
   * - Logging edge of other port errors
     - ``top/collide_log_timing``, ``top/collide_log_timing_read``,
       ``top/collide_log_timing_decerr``, ``top/collide_log_timing_protocol``,
       ``top/collide_log_timing_kernel``, ``top/collide_log_timing_both`` and
       ``top/stream_collide_log_timing`` read and clear the log on the edges
       0 to 5 after one failing handshake: SLVERR and DECERR on a write
       response, on a frame beat and on a kernel beat, an early RLAST and a
       missing RLAST in a frame read and in a kernel load, an R beat with no
       burst outstanding in both, the three malformed stream beats, and a
       beat with a protocol error and an error response (an early RLAST with
       SLVERR on a frame beat, a missing RLAST with DECERR on a kernel beat
       and a beat with SLVERR and no burst outstanding). The specification
       gave the cause of such a beat, PROTOCOL. That it is one error and
       leaves ``OVERFLOW`` clear follows from its rules and was added to the
       Read master section with these tests. The edge that sets ``OVERFLOW``
       is swept on every edge from the first failing handshake to 4 edges
       after the second for a second failing write response 1 to 3 edges
       after the first, and for a second failing frame or kernel beat 1 to 8
       edges after the first. A second failing write response 4 to 8 edges
       after the first (``top/collide_log_overflow_late``), and in the stream
       build 1 to 3 edges after it (``top/stream_collide_log_overflow``), is
       swept only on its logging edge and the edge after it. A malformed stream beat meets a
       full log only when the log holds a SIZE error from before the job,
       because a malformed frame stops the capture. A clear between two
       failing beats of one burst is swept with SLVERR and DECERR beats of
       one frame burst and of one kernel burst, not with a protocol fault
       on the later beat. Not swept are a second error more than 8 edges
       after the first and a protocol error on a later beat of a burst that
       already logged an error response. The ABORTs of the DECERR, protocol,
       kernel and combined sweeps cover 2 edges before to 1 edge after the
       failing handshake. An R beat with no burst outstanding, with or
       without SLVERR, was still taken after an ABORT 1 or 2 edges before
       it, so a frame read that no longer takes it was not reached. START
       does not change the log, so only the errors of the START checks are
       read around START. Only ``top/collide_log_backpressure`` runs a
       sweep with the other channels held back at random, seed 2 with the
       frame read, AW and W at level 1 of the bus models, on two failing
       write responses and one failing frame beat. The read model draws no
       gap on the edge that releases the failing beat, so the failing beat
       itself never meets a random gap. A job that fails in its first image
       row writes little, and ``make top-collide_log_backpressure`` counted
       25 edges with W waiting in its sweeps. Every other sweep runs one seed with the other channels
       always ready, and no sweep holds the sensor stream back.
   * - Test processes at one point of a cycle
     - The top-level testbench drives the bus models 1 ns after each falling
       edge and counts the edge 2 ns after it. No test process runs at these
       two points, so the order in which the simulator resumes the processes
       of one time step does not change what the bus models do. Nothing
       checks that a new test keeps off these two points. Processes of one
       test that run at the same point still run in an order that the
       simulator chooses. The collision tests record port events 3 ns after
       the falling edge, where ``wait_irq`` also returns, so a test reads
       these records only after a later APB access, as the present tests do.
       The port coverage module samples at the rising edge, the edge of the
       design's flops, and relies on the design updating its flops with
       nonblocking assignments.
   * - Combinational paths from APB
     - The start command and the kernel-bank clock enable of a window access
       are combinational from the APB inputs, and PREADY of a window access is
       combinational from the kernel bank.
   * - Unit error timing against ABORT
     - ERROR on the same edge as an ABORT relies on every unit error pulse
       trailing its port event by exactly one cycle. This holds for the read
       master, the stream capture and the write master today, and a unit
       that reports an error later would move the boundary.
   * - Specification rules checked by reading only
     - These rules of the interface specification were checked against the RTL
       and with probe benches outside the suite, and no test of the suite
       checks them exactly. The top-level bus models allow about one edge of
       slack after a failing response and four edges after an ABORT before they
       refuse a new address on AR or AW. No test measures the three or four
       edges from ``i_qreqn`` to ``o_qacceptn`` or ``o_qdeny``, since
       ``unit/sync`` checks the synchronizer alone. The window and job terms of
       ``o_qactive`` are checked only in that they are high in some cycle, not
       on the edges the specification gives. No test fails the last beat of a
       frame, so no test reads the pass 1 counter after such a failure. A
       ``CTRL`` write without ``i_pstrb[0]`` is tested with one command bit and
       an idle block only. Only ``unit/kbank`` reads the ignored kernel bits
       back through the window, and no top-level test does. In a kernel load
       that fails with SLVERR or DECERR, ``unit/fill_axi`` bounds the words
       written rather than counting them, and no test fails the first beat of a
       kernel word with an error response.
   * - Reset case of the frequency unit test
     - The case "reset in the fill-in writes" of ``make unit-freq`` waits for
       the fill-in flag and asserts reset 120 cycles later. Its frame of
       96 x 80 pixels ends the fill-in, final-bin writes included, after 52
       cycles, so the reset reaches an idle unit and the case does not test
       a reset during the writes that its name gives. This was found by
       comparing the unit test's logs against a changed fill-in, not by a
       test of its own.

Blend mode
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - What happens
   * - Proofs of blend mode
     - ``make formal`` proves the strip order and the two-cycles-per-kernel
       hold of each column step in blend mode, the blend weight stage alone,
       and in two halves that each foreground tree pass reads a file loaded
       for its kernel's tag and that every claim on a file is released 10
       cycles after the last pass of its half block (``kbank_tag`` and
       ``gabor_tag``). The halves are joined by a written argument, not by a
       tool. The tag proof does not show that the last pass of a half block
       ever issues, because that waits on the environment. The bank side
       abstracts the kernel SRAM and assumes that the mode bit changes only
       with a start or an abort. The only blend cover trace with an output
       reaches a step of one kernel, and the deliberate step-hold bug is
       still caught only by a failed induction, because a trace needs a step
       of two kernels near cycle 64, beyond a bounded search that finishes in
       reasonable time.
   * - LOAD_WAITS no longer reached
     - No block map makes a blend job wait for a coefficient load, with
       ``MODE.QUAD`` set or clear, so ``LOAD_WAITS`` stays 0 in every job.
       The reason is the planner's lead, which counts foreground half blocks
       only. The reasoning below follows the RTL of ``ngb_gabor_plan``,
       ``ngb_gabor_issue`` and ``ngb_kbank``. It is not a formal proof, and
       the unit test ``gabor_waits`` checks it on the real filter and kernel
       bank.

       The planner claims the files of a foreground half block once the issue
       point has taken the foreground half block two before it and the
       planner has claimed every file of the one before. Loads run one at a
       time, and a load with the start of the next takes 12 cycles, or 22
       with QUAD set. A foreground half block of ``K`` kernels holds the
       issue point for ``16K`` cycles (``32K`` with QUAD set), a background
       block for 32 and a strip change for 28. Each kernel of a half block
       therefore covers more than its own load, and only the new kernels of
       the half block being planned must fit into the time of the two half
       blocks before it. A half block that follows a foreground half block
       of its strip needs at most two kernels that the other lacks, because
       the left half of a block uses the same four blocks as the right half
       before it and the right half shares its own and its vertical block
       with the left half. Three new kernels need a background block in front
       of the half block, and the half block at the left edge of a strip has
       at most two kernels. The least time is therefore two one-kernel half
       blocks in a row followed by a half block with two kernels that the
       pool does not hold. From the take of the first, the files of the third
       are valid after 27 cycles and needed after 32, or valid after 47 and
       needed after 64 with QUAD set. All six files are claimed only while
       the claiming half blocks have many kernels or background between
       them, and both give the loads more time. Write backpressure stops the
       issue point alone, and a cycle that waits for write space is not
       counted anyway. The first foreground half block of a job comes after
       the normalization of block row 0 or after whole strips of background,
       and the planner waits for neither.

       ``make unit-gabor_waits`` runs 186 blend jobs per seed: the tightest
       case above at three offsets in a 256 x 96 frame and once in 64 x 64,
       half blocks that need three new kernels after gaps of one to three
       blocks, a 2 x 2 block patch in each corner of a 256 x 64 frame and a
       full 64 x 64 frame, with QUAD clear and with QUAD set, and 80 random
       maps in each mode, 64 to 256 by 64 to 128 pixels with 20% to 100%
       foreground and 2 to 128 distinct kernels. It records, for every
       foreground half block, the cycles between the rise of its last file's
       valid bit and its take by the issue point. A control job in each mode
       reads the kernel window in 48 of every 64 cycles, which slows the
       loader, and must count waits. With seeds 1 to 5, the 920 jobs other
       than the control jobs counted no wait and no stall for write space.
       The least margin was 5 cycles with QUAD clear and 17 with QUAD set,
       exactly the figures above, reached by the maps built for that case
       and by 7 of the 800 random maps, and never less.
       Earlier top-level probes on about 187 frames, with and without write
       backpressure, also counted 0.

       Because no job waits, no frame can bring back the four top-level
       tests that need a wait: ``collide_load_waits``,
       ``collide_load_waits_backpressure``,
       ``collide_load_waits_write_space`` and
       ``stream_collide_load_waits_backpressure``. They stay in the suite,
       check their measured blend jobs bit-exact, then fail with their
       checks of the counter unrun. Each is listed in ``dv/tb/known_issues.txt`` with
       the message that it fails with, so a failure with any other message
       fails the suite. ``random_blend`` and ``random_blend_stream`` no
       longer require a wait (Reach of the random blend tests).

       The rules of ``LOAD_WAITS`` that need a job that waits (its count,
       its reads while it counts, its clearing at START after a count and
       its hold after an ABORT) are therefore checked at the unit level
       only, and only as far as the unit tests reach. The unit test ``ctl``
       drives the wait input at random and compares reads of ``LOAD_WAITS``
       with a model counter, and only the control job of ``gabor_waits``
       shows the filter's wait signal rising.
       No test carries a wait of the filter through to the register. At the
       top level the random blend tests still check that ``LOAD_WAITS``
       reads 0 just after START and after a plain job and never exceeds the
       pass-3 count. The cover point of a wait is waived with this reason.
   * - Four kernels before a background block
     - A column step just before a background block names that block as its
       horizontal term, which takes the own kernel, so such a step has at
       most three distinct kernels. The cover point for four kernels there is
       waived with this reason, and a four-kernel step half a block before the
       edge is covered instead.
   * - Seeds and timing of the blend tests
     - Most blend tests run one seed in the suite. Seeds 2 to 12 were run by
       hand on the 32 blend-mode top-level tests of both builds and on the
       unit tests ``gabor``, ``gabor_blend`` and ``kbank``, and initial states
       13 to 16, and 17 on 25 of these 35 tests, with test seed 1, 548 runs
       in all, on the random blend tests before their reach jobs. Every run
       passed except ``random_blend_stream`` with seeds 2 and 7, whose blend
       jobs had no neighbour pair that differs in transform only. That was a
       limit of the test, not a design fault. With the reach jobs (Reach of
       the random blend tests) seeds 1 to 8 of both random blend tests were
       run again and pass, and ``random_blend_stream@2`` is in the seed
       table. The collision tests, ``blend_edges``, ``blend_load_abort`` and
       the two budget tests ran the same number of cycles with every seed, so
       for them the seeds varied the initial state and not the timing. An
       ABORT during a coefficient load is hit once, in
       ``top/blend_load_abort``, and depends on its timing. The frame
       ``blend_kedges_256x128`` lands 19 of its 69 blocks in the frequency
       bins it was drawn for. It still hits every merge pattern and one to
       three kernels at a background edge, which its report checks.
   * - Weight-stage clock gates not counted
     - The weight stage has clock gates of its own, which no counter of
       ``ENABLES`` counts. In blend mode the tree enable is high for 2K
       cycles of each foreground column step.
   * - Kernel-SRAM write during a load
     - The kernel bank asserts in simulation that no kernel-SRAM write comes
       during a coefficient load and does not handle one. The register block
       refuses kernel loads and window accesses during a job, so none can
       occur.
   * - Relaxed record check
     - A block-map read granted in the cycle of an ABORT returns one cycle
       later, after the record fetch of ``ngb_gabor`` has gone idle. The
       check that no record arrives without a request now allows that one
       cycle. The returned record is dropped.
   * - Reach of the blend collision tests
     - The ``collide_*`` tests of blend mode aim their accesses at edges
       measured in an earlier job. Each has a ``_backpressure`` variant in
       the builds where it runs, and ``collide_mode_end`` and
       ``collide_load_waits`` have one in the stream build too. The variants
       hold the write channel back by the pattern of seed 1, which restarts
       at every START, and those of ``collide_mode_end`` and
       ``collide_load_waits`` in the memory build also by that of seed 2.
       They aim fewer edges than the tests they repeat, and the variants of
       ``collide_mode_start`` leave out its field checks and plain jobs. They
       rely on a job taking the same edges whenever its inputs repeat from
       START, which the specification does not state, and fail when a job
       ends on another edge or takes a W beat on another edge. The frame
       read and the sensor stream are always ready in every blend collision
       test. One run of ``collide_load_waits_write_space``, in the memory
       build, placed a wait for write space on the cycles of one wait for a
       coefficient file, the first of its frame. It found that column by
       the adder-tree enable count, which the specification does not tie to
       the issue of columns, and its first aim is fitted to the present
       design. In that run the file was loaded by the time the write space
       returned, so no test showed a wait for a coefficient file that goes on
       after a wait for write space on the same column ends. Before the
       planner's lead counted foreground half blocks only, ``mixed_256x400``,
       ``split_256x400``, ``mixed_rows_256x112`` and the 112 x 64 frame cut
       from it waited for a coefficient file, and blend jobs on 12 other
       frames smaller than 256 x 400 counted no wait. So the
       ``collide_load_waits`` tests each saw 24 waits in 4 runs of at most 6
       edges. Now none of them waits (LOAD_WAITS no longer reached). The ports
       cannot show on which edge ``LOAD_WAITS`` counts a cycle, so the tests
       check that reads on successive edges never fall and grow by at most
       one. A kernel window access takes wait states, so the stream build
       places its reload 10 edges before and 1 edge after the end of a job and
       does not sweep the edges between.

Timing and layout
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - What happens
   * - Paths between units
     - Each unit is laid out alone, so a path from one unit to another is
       timed only in ``make synth``, before placement and with ideal clocks.
       In a unit's layout the unit's ports carry the port delays of
       ``syn/README.rst`` in place of the units around it.
   * - Replicated selects kept by an attribute
     - ``make synth`` meets 64 MHz before placement with +4.140 ns
       (``ngb_top_mem``) and +3.160 ns (``ngb_top_stream``) on the sources
       of ``f34e152`` because two
       selects are replicated in the RTL: the Gabor tree's row select as 38
       flop copies and the orientation unit's slot and column selects as one
       copy per tap. Each copy sits in an ``always_ff`` block with a
       ``(* keep *)`` attribute, since Yosys otherwise merges identical flops
       back into one. Another synthesis tool needs its own don't-touch
       setting for them. No check in CI measures fanout, so a change that
       lets Yosys merge the copies shows only in ``make synth``. With
       ``TREE_PAIRS`` below 112 the unused row select copies stay in the
       netlist. The orientation copies were checked against the old read by
       comparing the unit test's trace cycle by cycle, not by a proof.
   * - Layouts of older RTL
     - Fifteen of the 16 flow tops of ``make pnr`` have a finished layout
       with every net routed, no router DRC violation, no antenna net and no
       negative setup or hold slack at either corner, all but the frame
       buffer (Frame buffer layout below). ``ngb_freq_fill`` finished in its
       seventh run, on the sources of ``a087544``, after its detailed route
       had not converged in five runs (Detailed route of the frequency fill
       in ``syn/README.rst``). Five of the finished layouts are of RTL that
       changed after them, and none of the five was laid out again or proved
       equivalent with ``syn/equiv.sh``. ``ngb_ctl`` and ``ngb_fill_axi``
       gained the quad-mode logic (the KLOAD_ODD command, and the odd kernel
       set in kernel SRAM words 400 to 799), ``ngb_fill_stream`` holds TREADY
       low in the cycle a capture is aborted, and ``ngb_orient`` and
       ``ngb_segm`` gained input bits that they do not use. These are small
       units (under 11,000 cells each), but their sign-off figures stand for
       the older RTL only. Binarization and thinning then changed four more
       laid-out units and added inputs to others (Binarization and thinning
       at the end).
       Each run spends 15 to 40 minutes of one core on pin access, twice or
       more, and every layout so far needed one to five extra detailed routes
       after the flow's antenna repair.
   * - Gabor filter laid out only at reduced size
     - The Gabor filter is past 40,000 cells, so its layout sets
       ``TREE_PAIRS`` to 8 and the tree has 9 of its 113 multiply terms, with
       the planner, issue point, weight stage and normalization at full size.
       That layout with quad mode meets 64 MHz with +1.707 ns setup slack at
       the slow corner (``make pnr-ngb_gabor``). The full tree is timed only
       in ``make synth-ngb_gabor``, before placement, at +3.430 ns, and its
       wiring is not laid out.
   * - CI time
     - The last ``.ci/run`` took 2,479 s on 8 cores with nothing else running,
       over the half-hour aim. The test lane took 2,435 s, the mutant lane
       2,310 s and the proofs 1,705 s. An earlier run of the same simulations,
       proofs and mutants, also on 8 cores, took 1,551 s (test 1,530 s, mutants
       1,163 s, proofs 820 s). Every lane grew by a factor of 1.6 to 2.1, and
       the cause was not looked into. No run on 2 cores (``taskset -c 0,1``)
       was measured, so the 100-minute limit for a 2-core machine is not shown
       to hold. The proof time limits now scale with the cores (8 / cores times
       the 8-core limit), so a proof that passes on 8 cores gets four times as
       long on 2.
   * - One tie cell per flop
     - The IHP cell library has no flop without a reset pin, so every flop
       that resets synchronously is an ``sg13g2_dfrbpq_1`` whose reset pin is
       tied high. The flow gives each one a tie cell, about one extra cell
       per flop in the layout counts.
   * - Layouts on netlists with wire-load buffers
     - The flow's mapping script buffered with the wire-load models of the
       Liberty file and put a buffer behind nearly every gate of a large
       unit. Synthesis now maps without them (Synthesis and layout, Mapping
       buffers), but every layout listed except the quad-mode layouts of
       ``ngb_kbank`` and ``ngb_gabor`` ran on the earlier netlists, whose
       buffers sized the core from utilization far larger than the placed
       cells need. The layouts of ``ngb_orient``,
       ``ngb_freq_peaks`` and ``ngb_freq_fill`` dropped 9,624, 2,520 and
       9,299 of them at floorplan (``REMOVE_ABC_BUFFERS=1``, which the flow
       marks as deprecated), and so do those of ``ngb_wdma`` and
       ``ngb_kbank``. A layout on the present mapping gets a smaller core at
       the same utilization, for the kernel bank about a quarter less area.
   * - Frame buffer misses 64 MHz in layout
     - ``ngb_fbuf`` is the one unit without a layout that meets 64 MHz. Its
       sixth run, on the sources of ``bce1e60``, finished every step of the
       flow with every net routed, no router DRC violation, no antenna net
       and a passing power-grid check, but missed setup at the slow corner
       by 0.995 ns (+3.639 ns at the fast corner, hold +0.510 ns and
       +0.207 ns). Its eleven failing endpoints are macro addresses and
       enables fed from the gather ports in the same cycle, and
       ``o_gather_ready``. Hold repair had put up to ten delay cells on each
       of these paths (8.4 ns at the slow corner on the worst), most of
       which the hold slack of +1.97 ns through the worst pin shows were not
       needed, and the routed wires took about 1.4 ns more than global
       route had estimated. The seventh run removed 45 of those cells after
       global route (``syn/fbuf_eco.tcl``) and missed by 0.267 ns on the
       path from the gather inputs to ``o_gather_ready``, and its last
       antenna repair left 1 net. After
       seven runs, two of them to the final report, the frame buffer is
       listed as a missed layout target with -0.267 ns as its best figure
       (Layouts of the frame buffer in ``syn/README.rst``). The paths run from the gather
       ports through the bank decode to the macros in one cycle, and the
       unit's port delays leave them 40% of the period. Registering the
       gather requests first would take them off the port delays but add a
       cycle to the gather port between the frequency unit and the frame
       buffer.
       The two runs needed four and five extra detailed routes after
       antenna repair (391 and 376 faults after the first), most of them on
       long nets between cells, which the diodes that
       ``syn/fbuf_diodes.tcl`` puts on the macro inputs did not prevent.
   * - Macros placed by script
     - The flow's macro placer had not placed the 16 frame-buffer macros after
       15 minutes, nor the 2 kernel-bank macros after 10 minutes, on a
       loaded machine. ``syn/fbuf_macros.tcl`` and ``syn/macro_rows.tcl``
       place them in fixed rows instead, with their pins facing open core.
   * - SRAM pins off the routing grid
     - The macro placer reports that only 8 of the 348 pins of a
       1024 x 64 macro fall on the routing track grid. The router reaches
       them, but each placed macro adds pin-access work.
   * - Sign-off checks not run
     - No KLayout DRC, LVS or antenna sign-off deck was run on the layouts.
       The DRC figures are the router's own count. The flow disables its
       power-grid check after the grid step, so a floating rail shows first
       in the final report. ``check_power_grid`` on the database of the grid
       step of the second frame-buffer run fails on VSS with 90 unconnected
       Metal1 rails, the rows that its final report found (Frame buffer
       layout not finished). ``syn/fbuf_pdn_check.tcl`` runs the same check
       on a placed database with its grid built again. The final reports of
       the other finished units, and of the sixth and seventh frame-buffer
       runs, ran the same check and passed it.
       ``syn/pdn.tcl`` places stripes into the gaps between macro columns
       only when the gaps are under 40 um and the columns share one pitch.
       Rows in a wider gap still get a net from pdngen's channel repair,
       which skips a net whose stripe touches the rails at their very end.
       ``syn/macro_rows.tcl`` leaves 60 um between macros in a row, so the
       grid of ``ngb_kbank`` is in that case, and it was not checked.

Quad mode
---------

Quad mode (``MODE.QUAD``) is in the RTL of both builds, the C model and the
tests, and its tests pass. Its layouts and its weaknesses follow.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - What happens
   * - Layouts
     - ``make synth`` of both builds with quad mode meets 64 MHz before
       placement (+3.860 ns and +4.000 ns, sources of ``4595cda``). The
       layouts of ``ngb_kbank``, ``ngb_gabor`` with 8 tree pairs,
       ``ngb_wdma`` and ``ngb_csr`` with quad mode meet 64 MHz with every net
       routed and no router DRC violation or antenna net (``make
       pnr-<unit>``). Their setup slack at the slow corner is +0.947 ns,
       +1.707 ns, +3.089 ns and +1.270 ns, and their hold slack +0.162 ns,
       +0.158 ns, +0.189 ns and +0.149 ns. The kernel bank and the Gabor
       filter ran on the sources of ``e4bcfff`` and the register block on
       those of ``b213876``, and the RTL of these units has not changed
       since. The write master ran on the sources of ``dd1485e``, which
       ``syn/equiv.sh`` proves equivalent to the present RTL. The write
       master and the register block met at both corners. Of the kernel bank
       and the Gabor filter only one setup and one hold slack were kept, so
       their setup slack at the fast corner and the corner of their hold
       slack are not known. ``ngb_ctl`` and ``ngb_fill_axi`` gained
       quad-mode logic after their layouts and have not been laid out since.
   * - Odd row queues in flops
     - The two odd row queues of ``ngb_wdma`` are 4,096 bits of flops, which
       added 28,500 cells and 0.457 mm2 in ``make synth-ngb_wdma`` with the
       mapping's wire-load buffers, which are gone since. One
       64 x 64 SRAM macro behind ``ngb_sram_sp`` would hold both queues in
       about 0.05 mm2. It needs a read-ahead register and was not built.
   * - Odd coefficient -512
     - An odd coefficient stored as -512 is read as -511, as the specification
       states, because its negation by the mirror rule or the bin sign would
       not fit 10 bits. An odd kernel set that uses -512 is filtered with
       -511 in its place.
   * - Which load ended
     - KLOAD_DONE does not say whether the even or the odd set was loaded, so
       software has to remember which command it gave. Both sets use the
       error causes of KLOAD.
   * - Proofs of quad mode
     - The coefficient-file proof of the kernel bank covers both halves, the
       write-once proof covers the odd image in two more tasks, and the
       order and blend proofs run with the quad bit free per job. The filter
       half of the tag proof runs with the quad bit free per job and shows
       that every used pass reads the half of its own pass, even or odd.
       That the bank half, which shows the odd half of a held file holds its
       tag, sees the same quad mode as the filter half is argued, not proved,
       because the pool contract has no quad input. The half select of a
       plain job with QUAD set is checked in simulation only. The deliberate
       test bugs of the kernel bank's odd halves, of the odd image base and
       of the odd byte timing end on counterexample traces of bounded tasks.
       The two odd-image data bugs of the write master, odd rows swapped and
       odd credits returned early, end on counterexample traces of the
       bounded tasks ``quad_data_bmc`` and ``quad_credit_bmc`` of
       ``formal/wdma.sby``, at step 19 and step 23, through a page boundary
       inside the first odd row. These tasks narrow the environment, so they
       show that each bug has a trace and prove nothing about the design on
       their own. ``formal/run_mutants.sh`` is not part of ``make formal``.
   * - Fanout of the half select
     - The filter's issue point drives the kernel bank's half select
       (``o_read_odd``) from one flop, which selects every one of the 1,130
       coefficient bits, and the file select now picks among 2,250 bits
       instead of 1,130. The row and add/subtract selects of the tree have
       kept copies, these two have none. Neither build's worst path in
       ``make synth`` on the sources of ``cf3de7e`` (+2.490 ns and
       +1.080 ns) runs through the net. With the mapping without wire loads
       the half select reaches 3,474 loads in ``u_kbank`` of ``ngb_top_mem``
       through a tree of 386 buffers, and the worst path of that build
       (+3.860 ns) does not run through it either. The kernel bank's
       layout drives that port from a buffer and cannot show the net.
   * - Regions of the testbench's read model
     - The AXI read model of the top-level testbench clears its frame and
       kernel regions at reset, and drops a frame region that a new kernel
       set overlaps. A frame region that does not overlap stays armed across
       jobs, and a kernel region stays armed until reset, so a stray read
       into either would pass as a read of that region.
   * - Quad jobs checked against the model only for odd bytes
     - The odd image is compared byte for byte with the C model, and the C
       model with an independent NumPy and SciPy reference that builds each
       bin's odd kernel from its own direction. The quad register tests
       check odd bytes only by the rules that a background block gives 0 and
       a shift of 26 gives 0 everywhere, and place the odd image right after
       the enhanced image.
   * - Bin of a blend term taken from its kernel tag
     - The records unit turns each block's orientation bin into a kernel and
       transform, and the planner turns the tag back into a bin to find the
       sign of the term's odd kernel. Both directions are functions of
       ``ngb_gabor_pkg``, ``kernel_of_bin`` and ``bin_of_kernel``, written
       next to each other, and the two units call them. At elaboration the
       planner checks that every bin comes back from its kernel. Two
       deliberate test bugs in a copy of the package, the inverse of
       transform 1 taken as ``8 + o`` and that of transform 2 as ``8 - o``,
       each stopped Verilator and slang at this check. A change that moves
       both directions together still builds. The bit-exact blend quad tests
       and the weight-stage unit test, which keeps its own table, would show
       it. ``dv/run_unit.sh gabor_plan`` checks the planner's signs and merges
       against the specification's table for every pair of own and neighbour
       bins at each neighbour place (768 cases), 2,500 random sets and 40
       background half blocks. Two deliberate test bugs, each applied to a
       copy of the planner while it still kept its own inverse table, made it
       fail: the sign limit moved by one (217 mismatches) and the bin of
       transform 1 taken as ``8 + o`` (502 mismatches). ``make test`` runs
       it.
   * - Half select checked in simulation only
     - The kernel bank gives the odd half of the named file whenever
       ``i_read_odd`` is high. An assertion at the end of ``ngb_kbank``
       checks that ``i_read_odd`` comes only in a quad job, that is while the
       QUAD bit taken at the last start is set. It is a simulation assertion,
       so the unit tests, the top-level tests and ``formal/run_sva.sh`` check
       it, and the formal proofs, which read the bank with ``SYNTHESIS``
       defined, do not. Between the end of a quad job and the next start the
       assertion still allows the odd half. The filter's issue point asserts
       that it never names the odd half with QUAD clear.
   * - Reach of the quad-mode rule tests
     - Every quad-mode sentence of the specification now has a top-level
       test, the last fourteen in ``dv/tb/ngb_tb_quad_command_tests.sv`` and
       ``dv/tb/ngb_tb_quad_access_tests.sv`` (test plan, Features, tests and
       cover points). These tests run with seed 1 only. A kernel load clears
       its own ``KVALID`` bit one edge after the command, but APB takes one
       access at a time, so the earliest read lands two edges after it and a
       slip of one edge is not seen. The specification does not say what a
       read of ``KVALID`` or ``STATUS.KVALID_ODD`` on the edge that sets it
       returns, and ``collide_quad_kvalid_edges`` takes it to be the old
       value, as for ``ERR_CAUSE``. The Q-channel sweep around the end of a
       quad job covers DONE and ABORTED, not ERROR, because a job that ends
       in ERROR has already set ``ERR_CAUSE`` and every request is denied on
       that ground.
   * - Seeds of the random quad tests
     - The suite runs ``random_quad`` and ``random_quad_stream`` with seeds 1
       and 2 only. Seeds 3 to 12 of ``random_quad`` and 3 to 8 of
       ``random_quad_stream`` were run once (``dv/tb/run_top.sh -j 2
       random_quad@N random_quad_stream@N``), 136 jobs of which 59 were quad
       jobs, and all passed. Seed 5 of 17 directed quad tests (``SEED=5
       dv/tb/run_top.sh``, among them ``quad_abort``, ``quad_reset``,
       ``quad_modes``, ``quad_kload_commands`` and ``stream_quad_window``)
       passed too. A later sweep ran ``random_quad`` with seeds 3 to 79 and
       ``random_quad_stream`` with seeds 3 to 79, and
       ``quad_qchannel_start``, ``stream_quad_qchannel_start``,
       ``quad_kload_commands`` and ``quad_qchannel_kload`` with seeds 2 to
       16, 214 runs in all, on the RTL of ``9e136db``, before the write
       master's folded output mux, the style changes of the quad RTL and the
       registered window read data, and all passed. None of these runs is
       part of ``make test``.

Binarization and thinning
-------------------------

Thin mode (``MODE.THIN``) is in the RTL of both builds, the C model and the
tests, and its tests pass. What is not yet done and the weaknesses found
follow.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - What happens
   * - Layouts
     - ``ngb_thin`` has no layout, and ``make pnr`` does not yet list it,
       because it needs a floorplan for its two SRAM macros. ``make
       synth-ngb_thin`` gives +7.440 ns setup slack before placement, 13,212
       cells, 2,086 flops and 2 macros. ``ngb_wdma`` (the bit-image streams
       and the new ``ngb_wdma_bits``), ``ngb_ctl`` (pass 4), ``ngb_csr`` (the
       thinning registers) and ``ngb_gabor`` (the foreground output) changed
       after their layouts and were not laid out again.
       ``ngb_fill_axi``, ``ngb_fill_stream``, ``ngb_freq``, ``ngb_orient`` and
       ``ngb_segm`` gained the thinning fields in their lists of unused
       inputs only. ``ngb_thin``, ``ngb_wdma``, ``ngb_csr`` and ``ngb_ctl``
       are to be laid out at the start of a session with the cores to
       themselves.
   * - Write master size
     - ``rtl/ngb_wdma.sv`` holds about 624 lines of logic after the
       bit-image part moved to ``rtl/ngb_wdma_bits.sv``, a little over the
       house limit of about 600.
   * - Proofs of the new logic
     - The bank proof of ``ngb_thin`` replaces the store with free read data
       and states the bank condition again in the harness, because Yosys
       reads the RTL without its concurrent assertions. Pass 3 takes at
       least 4,096 bytes, so no trace from reset reaches pass 4 in the full
       proof, and the two bounded tasks start pass 4 from idle instead. No
       proof shows that a row is read before it is rewritten or that a pass
       keeps its cycle bound. The three new deliberate bugs of the
       write-once proof of the bit images are caught only by failed
       induction, because a trace would need more than 64 steps.
   * - Agreement with scikit-image
     - ``dv/py/ngb_thin_agreement.py`` requires the C model's skeleton to
       equal the NumPy version written from the specification, bit for bit,
       and only reports its agreement with
       ``skimage.morphology.skeletonize(method='zhang')``, which removes the
       corner pixels of 4-connected staircases that the specified rule keeps
       (test plan, thin tests).
   * - Mutant table balance
     - Rows 52 to 62 were drawn over the thinning lines. Row 60 is the quad
       ALIGN check, whose line the diff marked as new only because its end
       moved. The table is now 34 control and 26 data rows, and row 55 uses
       the second and last waiver the table allows.
   * - Thinning stopped in the random tests
     - ``random_thin`` and ``random_thin_stream`` do not time a stop against
       the end of pass 4, so they accept ``THIN_STATUS`` as 0 or as the
       model's result after a stopped job. The directed tests check the
       exact edges.

