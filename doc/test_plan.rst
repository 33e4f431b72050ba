Ningbo-GFB test plan
====================

This plan lists each feature and error rule of the interface specification,
the tests that exercise it and the cover points that show a run reached it.
The coverage check reads these cover points from the Verilator coverage files
of the top-level tests and fails while any point of the plan is uncovered.
Test names are those of ``bash dv/tb/run_top.sh --list``. The unit tests in
``dv/unit`` are named where they exercise a feature too, but their runs do not
feed the coverage check. When you add a feature or an error rule, add its
tests and cover points here and to the reader's list of covergroups.

Where the cover points come from
--------------------------------

The cover points are plain covergroups, compiled into every top-level build.
They only count when the build has ``--coverage-user``.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Source
     - File
     - What it sees
   * - Port traffic
     - ``dv/tb/ngb_tb_cover.sv``, instance ``cover_ports`` in ``tb_top``
     - APB transfers (job registers, commands, ``ERR_CAUSE`` and
       ``LOAD_WAITS`` reads), the AXI and stream handshakes, and the block map
       records written over AXI, which give orientation bin, frequency bin and
       foreground bit, and in a blend job the kernel set of every column step
   * - Engine monitor
     - ``dv/tb/ngb_tb_cover_bind.sv``, bound into ``ngb_engine``
     - the phase when an ABORT command is accepted, the activity in the
       cycle a Q-channel request is decided, the samples of each gather
       request, and each kernel request of the filter with the time the
       kernel bank takes to make it ready
   * - Pool monitor
     - ``dv/tb/ngb_tb_cover_pool.sv``, bound into ``ngb_engine``
     - the pool ports of ``ngb_kbank`` in blend mode: each assignment with
       its file and whether the file already held the tag, the number of
       files with a nonzero count of column steps, which the monitor keeps
       from the assignments and releases, and the files still loading when
       an ABORT command is accepted
   * - C model
     - ``ngb_dpi_trace_record`` and ``ngb_dpi_trace_fill_round`` in
       ``dv/model/ngb_model_dpi.c``
     - the smoothed vector of each block (with ``ngb_dpi_trace_block`` and
       ``ngb_dpi_cordic``) and where its frequency bin came from, used only
       for a record that equals the model's record of the same block

The C model facts are taken from the model's last job. The port monitor
compares each map record written by the block with the model's record and
skips the model facts of a block when the two differ, so a test that runs the
model on another job does not count.

Running the check
-----------------

Build the tests with ``--coverage-user`` in their own build folder, run them,
and give every ``coverage.dat`` to the reader. Each run writes its own file
next to its log.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Command
     - What it does
   * - ``BUILD_DIR=build/cov VERILATOR_EXTRA_FLAGS=--coverage-user bash dv/tb/run_top.sh -j 2``
     - builds both tops with user coverage and runs the whole suite
   * - ``python3 dv/tb/ngb_cover_points.py build/cov/top_*/*/coverage.dat``
     - sums the bins over the files and checks every point of this plan
   * - ``python3 dv/tb/ngb_cover_points.py --runs FILE...``
     - also names the runs that hit each point
   * - ``python3 dv/tb/ngb_cover_cases.py --check``
     - checks that the frames of the coverage tests match their generator

The reader prints one line per point and ends with ``N passed, N failed``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Line
     - Meaning
   * - ``covered NAME COUNT``
     - the point was hit COUNT times
   * - ``UNCOVERED NAME``
     - the point was never hit, which fails the check
   * - ``waived NAME: REASON``
     - the point cannot be reached, see Unreachable points
   * - ``HIT WAIVED NAME``
     - a waived point was hit, which fails the check because the waiver is
       wrong
   * - ``cover: FAIL, ...``
     - a file is missing or has a line the reader cannot parse, a
       covergroup of the plan has no data, or there is no covergroup data at
       all

Features, tests and cover points
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Feature (specification section)
     - Tests
     - Cover points
   * - Orientation bins (Smoothing and orientation bin)
     - print tests, ``job_*``, ``corners``, ``edges``, ``random_jobs``,
       ``cover_frames``
     - ``cover_record.cp_orientation`` bins 0 to 15
   * - Bin edges and the 0/180 degree wrap (Smoothing and orientation bin)
     - ``cover_frames`` on ``cover_edges_64x64``, 13 of the 23 print tests
     - ``cover_angle.cp_position`` below_edge, above_edge, zero_vector,
       ``cover_angle.cp_wrap`` below_180, above_0
   * - Frequency search and fill-in (Frequency)
     - ``cover_frames`` on ``cover_fill_in_128x128``, ``print_nopeaks_128x128``,
       ``print_period*``, unit test ``freq`` (bins, fill-in iterations and
       default)
     - ``cover_frequency.cp_search_bin`` bins 0 to 7,
       ``cover_frequency.cp_source`` search, round_1 to round_4, default_bin
   * - Gather conflicts (Frequency, frame-buffer gather port)
     - every job with foreground blocks
     - ``cover_gather.cp_shared`` samples_1 to samples_4
   * - Kernel of a block, skip and load (Kernel of a block)
     - print tests, ``cover_frames`` on ``cover_kernels_128x64``,
       ``kernel_reload``, unit test ``kbank`` (all 40 kernels under all 8
       transforms)
     - ``cover_kernel.cp_kernel`` kernels 0 to 39, ``cp_transform``,
       ``cp_action``, ``x_kernel_action``, ``x_transform_action``
   * - Segmentation edges and frame corners (Segmentation, Pass 3)
     - ``edges``, ``corners``, ``print_partial_256x400``,
       ``print_split_256x400``, ``gating_*``
     - ``cover_map.cp_shape`` back_to_fore, fore_to_back and the four corners,
       ``cover_record.cp_foreground``
   * - Frame sizes (Registers, SIZE check)
     - ``job_64x64``, ``job_80x80``, ``job_256x400``, print tests
     - ``cover_frame.cp_width`` and ``cp_height`` smallest, between, largest
   * - Error log causes (Interrupt and error log)
     - ``config_errors``, ``fill_read_error``, ``kernel_load_error``,
       ``write_slverr``, ``write_decerr``, ``stream_tlast_*``,
       ``stream_tuser_mid``, ``random_errors``, ``cover_read_errors``,
       ``protocol_*``
     - ``cover_error_log.cp_cause`` causes 1 to 8, ``cp_overflow``
   * - Status bit set and cleared in one cycle, error log cleared or read
       while an error is logged, the logging edge, the edge that sets
       OVERFLOW, OVERFLOW from one failing burst, a beat with a protocol error
       and an error response, an error lost between a read and a clear
       (Interrupt and error log, Read master)
     - ``collide_irq_clear``, ``stream_collide_irq_clear``,
       ``collide_error_log``, ``collide_log_timing``,
       ``collide_log_timing_read``, ``collide_log_timing_decerr``,
       ``collide_log_timing_protocol``, ``collide_log_timing_kernel``,
       ``collide_log_timing_both``, ``stream_collide_log_timing``,
       ``collide_read_overflow``, ``collide_log_overflow``,
       ``collide_log_overflow_late``, ``collide_log_kernel_errors``,
       ``collide_log_burst_clear``, ``collide_log_backpressure``,
       ``stream_collide_log_overflow``, ``collide_log_loss``,
       ``stream_collide_log_loss``
     - none, the tests find the edge of each set from ``o_irq``
   * - Write errors with bursts outstanding (Write master)
     - ``cover_write_errors``, ``write_slverr``, ``write_decerr``,
       ``random_errors``
     - ``cover_write_error.x_response_outstanding``, SLVERR and DECERR with 1
       to 4 bursts outstanding
   * - Read errors in fill and kernel load (Read master)
     - ``fill_read_error``, ``kernel_load_error``, ``cover_read_errors``,
       ``random_errors``
     - ``cover_read_error.cp_mode`` fill, kernel_load and
       ``cp_response`` slverr, decerr
   * - Read burst protocol errors (Read master)
     - ``protocol_early_fill``, ``protocol_missing_fill``,
       ``protocol_stray_fill``, ``protocol_early_kload``,
       ``protocol_missing_kload``, ``protocol_stray_kload``, unit test
       ``fill_axi``
     - ``cover_error_log.cp_cause`` protocol
   * - Pass 3 normalization beside the strips (Pass 3, Counters)
     - ``budget_256x400``, ``pass3_shapes``, ``pass3_abort``,
       ``pass3_reset``, ``pass3_stalls``, their ``stream_`` twins, unit test
       ``gabor``, the order proofs ``gabor_order`` and ``gabor_order_pdr``
       and the harness run ``gabor`` of ``make formal``
     - ``cover_frame.cp_width`` and ``cp_height``, ``cover_map.cp_shape``
   * - Reset with random inputs and the first cycle after it (Clock, reset
       and power)
     - ``reset_ports``, ``stream_reset_ports``, ``reset_mid_job``,
       ``random_init``, ``random_seeds``
     - none, the tests check every cycle of reset and the first access
   * - ABORT in every phase (Commands, Job sequence)
     - ``abort_phases``, ``abort_writes``, ``cover_ignored_commands``,
       ``regs_reset``, ``random_errors``, ``collide_abort_error``,
       ``collide_abort_read_error``, ``stream_collide_abort_frame``,
       ``collide_abort_end``, unit test ``ctl`` (its ``abort_phases`` case)
     - ``cover_abort.cp_phase`` idle, fill to drain, abort_drain,
       kernel_load
   * - KLOAD after a 256 x 400 job whose frame holds the kernel set at the
       default bases, with and without a reset between them (Commands, Read
       master)
     - ``kernel_load_after_job``
     - none, the test checks the read addresses, ``KVALID`` and a bit-exact
       job after the load
   * - ``KVALID`` and ``KERNEL_BASE`` written during a kernel load or a job
       (Registers)
     - ``collide_kload_registers``, ``window_busy``
     - none, the tests check PSLVERR and the registers after each write
   * - Q-channel (Q-channel)
     - ``qchannel``, ``window_idle``, ``cover_ignored_commands``,
       ``cover_qchannel_end``, ``random_jobs``, ``collide_qchannel_kload``,
       ``collide_qchannel_denied``, ``stream_collide_qchannel_start``,
       ``stream_collide_qchannel_denied``, ``stream_collide_window``, unit
       test ``ctl`` (its ``qchannel`` case)
     - ``cover_qchannel.cp_answer`` accept_idle, deny_start, deny_end,
       deny_busy, deny_kernel_load, deny_window, deny_pending
   * - AXI backpressure (Read master, Write master)
     - every test with ``env.backpressure(1)`` or ``2``, ``random_jobs``
     - ``cover_axi.cp_event`` aw_stall, w_stall, b_wait_full, w_before_aw,
       ar_stall, r_gap, r_wait_full
   * - Sensor stream (Sensor stream)
     - ``stream_job``, ``stream_before_tuser``, ``stream_tlast_missing``,
       ``stream_tlast_early``, ``stream_tuser_mid``,
       ``random_frames_stream``
     - ``cover_stream.cp_event`` gap, dropped_before_tuser, tlast_missing,
       tlast_early, tuser_mid, not_taken_after_frame
   * - Blend mode output bytes (Blend mode)
     - ``blend_job_64x64``, ``blend_job_80x80``, ``blend_job_256x400``,
       ``stream_blend_job_64x64``, ``stream_blend_job_256x400``,
       ``blend_corners``, ``blend_edges``, ``blend_kernels``,
       ``blend_print_*``
     - ``cover_pool.cp_file`` 0 to 5, ``cover_pool.cp_action`` reused and
       loaded, ``cover_pool_state.cp_in_use`` 1 to 4,
       ``cover_blend.cp_kernels`` 1 to 4, ``cover_blend.cp_pattern`` all 15
       merge patterns, ``cover_blend_edge.cp_outside``, ``cp_background``
   * - Blend mode next to background blocks (Blend mode, Job sequence)
     - ``blend_kernels`` on ``blend_kedges_256x128``, ``blend_job_256x400``,
       ``blend_print_split_256x400``, each under the write model that flags
       a byte written twice or outside the image and map
     - ``cover_blend_edge.cp_before_background`` 1 to 3,
       ``cover_blend_edge.cp_beside_background``
   * - ``MODE`` shadowed at START, mode changes and kernel reload between
       blend jobs (Blend mode, Registers)
     - ``blend_modes``, ``blend_reload``, ``blend_load_abort``,
       ``random_blend``, ``random_blend_stream``
     - ``cover_blend_edge.cp_load_waits``, ``cover_blend_jobs.cp_sequence``
       blend_after_plain, plain_after_blend, blend_after_kernels,
       transform_only
   * - ``MODE`` against START, the end of a job and ABORT, its unused bits,
       ``LOAD_WAITS`` read and written while it counts, kernel commands,
       kernel window accesses and Q-channel requests in a blended pass 3,
       kernel reload as a blend job ends (Registers, Commands, Counters,
       Q-channel)
     - ``collide_mode_start``, ``stream_collide_mode_start``,
       ``collide_mode_end``, ``collide_load_waits``,
       ``collide_kernels_pass3``, ``stream_collide_kernels_pass3``,
       ``collide_kernels_reload``, ``stream_collide_kernels_reload``,
       ``collide_qchannel_blend``, ``stream_collide_qchannel_blend``, the
       twelve ``_backpressure`` variants with the write channel held back,
       and ``collide_load_waits_write_space``
     - none, the tests place each access on a measured edge and check the
       registers and the bytes
   * - ABORT, SLVERR and reset in a blended pass 3 (Commands, Job sequence)
     - ``blend_abort``, ``blend_slverr``, ``blend_reset``,
       ``blend_load_abort``, ``random_blend``, ``random_blend_stream``
     - ``cover_abort.cp_phase`` pass3, ``cover_pool_state.cp_abort_loading``,
       ``cover_blend_jobs.cp_sequence`` abort_writing
   * - Blend-mode pass 3 cycles and counters (Counters, Blend mode)
     - ``blend_budget_256x400``, ``blend_budget_whorl``
     - none, the tests compare the counters with the formula
   * - Odd image in plain and blend mode, odd kernel of a block and its bin
       sign (Odd kernel of a block, Pass 3, Blend mode)
     - ``quad_job_*``, ``stream_quad_job_*``, ``quad_corners``,
       ``stream_quad_corners``, ``quad_edges``, ``quad_signs``,
       ``stream_quad_signs``, ``stream_quad_gaps``, ``quad_saturation``,
       ``stream_quad_edges``, ``stream_quad_saturation``,
       ``quad_print_*``, ``quad_blend_print_*``, ``random_quad``,
       ``random_quad_stream``
     - ``cover_quad.cp_mode``, ``cover_quad_sign.cp_transform``,
       ``cover_quad_sigma.cp_minus_terms`` 1 to 3,
       ``cover_quad_sigma.cp_background_far``,
       ``cover_odd_byte.cp_extreme``
   * - ``MODE.QUAD`` between jobs, the image and map of a quad job against
       the same job with QUAD clear (Registers, Pass 3)
     - ``quad_modes``, ``random_quad``, ``random_quad_stream``, and every
       quad test above
     - ``cover_quad.cp_mode``
   * - ABORT, SLVERR, DECERR and reset in a quad pass 3 (Commands, Job
       sequence, Write master)
     - ``quad_abort``, ``quad_reset``, ``quad_slverr``, ``quad_decerr``
     - ``cover_lanes.cp_stall``
   * - Quad-mode pass 3 cycles, ``LOAD_WAITS`` after a background run
       (Counters)
     - ``quad_budget_256x400``, ``quad_budget_whorl``, ``quad_lead``, and
       the unit test ``gabor_waits`` (slack of each foreground half block to
       its coefficient files)
     - none, the tests compare the counters with the formula
   * - ``MODE``, ``ODD_BASE`` and ``ODD_SHIFT`` reset values, read-back and
       shadowing, the KERNELS and ALIGN checks with QUAD set and clear
       (Registers, Interrupt and error log)
     - ``quad_registers``, ``stream_quad_registers``, ``quad_shadow``,
       ``stream_quad_shadow``, ``quad_config_errors``,
       ``stream_quad_config_errors``
     - none, the tests check the registers, the log and the bus traffic
   * - KLOAD_ODD, ``ODD_KERNEL_BASE``, ``KVALID.ODD`` and
       ``STATUS.KVALID_ODD``, read errors of an odd kernel load (Commands,
       Registers, Read master)
     - ``quad_kload``, ``quad_kload_errors``, ``quad_registers``, every quad
       test of the memory build
     - none, the tests check the registers, the read traffic and the log
   * - KLOAD against KLOAD_ODD, either load against START, ABORT, ``KVALID``
       writes, base writes and the Q-channel (Commands, Registers, Q-channel)
     - ``quad_kload_commands``, ``quad_kload``, ``quad_qchannel_kload``,
       ``quad_qchannel_start``, ``stream_quad_qchannel_start``
     - none, the tests place each access on a measured edge
   * - Odd kernel window, the refused range from 0x5900, the old 14-bit
       aliases, and window accesses of both sets during a quad job and in the
       stopped state (Kernel window, Registers)
     - ``stream_quad_window``, ``stream_quad_window_busy``,
       ``quad_registers``, ``stream_quad_registers``, unit test ``csr``
     - none, the tests check PSLVERR, the registers and the window words
   * - An odd kernel set reloaded on the edge that ends a quad job or its
       abort, jobs of every mode on one kernel between reloads of either
       set, odd coefficients of -512 and centre coefficients that must be
       ignored, quad registers written during KLOAD_ODD and a reset in it
       (Registers, Commands, Kernels, Odd kernel of a block, Clock, reset
       and power)
     - ``collide_quad_reload``, ``stream_collide_quad_reload``,
       ``collide_quad_one_kernel``, ``stream_collide_quad_one_kernel``
     - none, the tests place each reload on a measured edge and check the
       bytes
   * - The refused range from 0x5900 and both kernel windows in every phase
       of jobs with QUAD clear and set, during KLOAD_ODD and in the stopped
       and denied states, ``o_qactive`` during an odd window access, a
       Q-channel request decided around an odd window write, and the
       counters across KLOAD_ODD (Registers, Kernel window, Q-channel,
       Counters)
     - ``collide_quad_refused``, ``stream_collide_quad_refused``,
       ``stream_collide_quad_window_request``, ``collide_quad_reload``
     - none, the tests check PSLVERR, the wait states and the window words
   * - A ``KVALID`` write on the edges around the end of a failed KLOAD_ODD
       (Registers)
     - ``collide_quad_kvalid_failed``
     - none, the test places each write on a measured edge
   * - A Q-channel request decided around the end of a quad job, KLOAD_ODD
       and odd window writes on the edge that sets ERROR, ``STATUS`` against
       ``IRQ_STATUS`` and the ``KVALID`` bits on the edges of a kernel load,
       the base of one set written during the load of the other, the ALIGN
       error of KLOAD_ODD and its read faults that set PROTOCOL or
       ``OVERFLOW`` (Q-channel, Registers, Commands, Interrupt and error log,
       Read master)
     - ``collide_quad_qchannel_end``, ``stream_collide_quad_qchannel_end``,
       ``collide_quad_error_edge``, ``stream_collide_quad_error_edge``,
       ``collide_quad_kload_status``, ``collide_quad_kvalid_edges``,
       ``collide_quad_kernel_bases``, ``collide_quad_kload_align``,
       ``collide_quad_kload_faults``
     - none, the tests place each access on a measured edge
   * - A second failing write response of the odd image with both images in
       flight, and the error log read between the two (Write master,
       Interrupt and error log)
     - ``quad_odd_write_overflow``, ``stream_quad_odd_write_overflow``
     - none, the tests check the log, the status and the bytes written
   * - A reset on each edge of an odd window access, with the access pins
       held or idled, and an access in the first cycle after it (Clock,
       reset and power, Kernel window)
     - ``stream_quad_window_reset``
     - none, the test checks ``o_pready``, the Q-channel outputs and the
       window words
   * - ``o_qactive`` from the setup edge of an odd window access in the
       stopped state to the return to run (Q-channel)
     - ``quad_stopped_qactive``, ``stream_quad_stopped_qactive``
     - none, the tests check ``o_qactive`` after every edge
   * - Odd window writes on each edge from 10 before to 1 after the end of a
       quad job (Commands, Kernel window)
     - ``stream_quad_window_end_sweep``
     - none, the test places each write on a measured edge
   * - Writes to the refused range from 0x5900 all through a quad job and in
       the stopped state (Registers)
     - ``quad_refused_writes``, ``stream_quad_refused_writes``
     - none, the tests compare the registers, the log, the counters, the end
       edge, the bytes and both windows with a job without the writes
   * - The worked examples of Blend mode, pixel (53, 108) and odd pixel
       (53, 140) of ``loop_256x400`` (Blend mode)
     - ``quad_blend_example``, ``stream_quad_blend_example``
     - none, the tests recompute the examples from the specification and
       check the bytes written
   * - Wait states of kernel window reads and writes of both sets, from idle,
       back to back and in the denied state (Kernel window)
     - ``stream_quad_window_waits``
     - none, the test counts the wait states of each access
   * - Thin mode in every combination of BLEND and QUAD, ``THIN_STATUS``
       of each way pass 4 stops, a partial last word, removals in both
       subiterations (Binarization and thinning)
     - the thin tests, ``thin_modes``, ``stream_thin_modes``,
       ``random_thin``, ``random_thin_stream``
     - ``cover_thin.cp_mode``, ``cover_thin_result.cp_stop``,
       ``cover_thin_result.cp_partial_word``,
       ``cover_thin_removal.cp_subiteration``
   * - SLVERR and DECERR on bit-image bursts, ABORT in pass 3 and in each
       kind of pass of pass 4 and on the edges where pass 4 ends, reset in
       pass 4, Q-channel requests in pass 4, ``THIN_STATUS`` across jobs that
       stop early (Pass 4 under errors, abort, reset and power, Pass 4
       status)
     - ``thin_write_slverr``, ``thin_write_decerr``, ``thin_abort_pass3``,
       ``thin_abort_pass4``, ``thin_reset_pass4``, ``thin_qchannel``,
       ``thin_status_stops``, their ``stream_`` twins, ``random_thin``,
       ``random_thin_stream``
     - ``cover_thin_error``, ``cover_abort.cp_phase`` pass4,
       ``cover_thin_qchannel.cp_phase``, ``cover_thin_stall.cp_pass``

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Hit when
   * - ``cover_record.cp_orientation``
     - a map record with that orientation bin is written
   * - ``cover_angle.cp_position``
     - a block's doubled angle plus 34816 is 1 below (below_edge) or 1 above
       (above_edge) a multiple of 4096, or its smoothed vector is zero
   * - ``cover_angle.cp_wrap``
     - a bin 0 block has a ridge direction just under 180 degrees (angle
       below 32768) or just over 0 degrees (angle above 32768)
   * - ``cover_frequency.cp_source``
     - a foreground block's bin came from the search, from fill-in iteration
       1 to 4, or is ``DEFAULT_FREQ``
   * - ``cover_frequency.cp_search_bin``
     - a foreground block got that bin from the search
   * - ``cover_map.cp_shape``
     - a complete map has a background block followed by a foreground block
       in a block row, or the reverse, or a foreground block at that corner
   * - ``cover_frame``
     - the first map record of a job of that width or height is written
   * - ``cover_error_log.cp_cause``
     - an APB read of ``ERR_CAUSE`` returns that cause, ``cp_overflow`` with
       OVERFLOW set
   * - ``cover_write_error``
     - a B response is SLVERR or DECERR with that many bursts outstanding
       before the edge, counting the failing one
   * - ``cover_read_error``
     - an R beat returns SLVERR or DECERR after a START (fill) or a KLOAD
       (kernel_load)
   * - ``cover_axi.cp_event``
     - AWVALID, WVALID or ARVALID waits for ready, 4 write bursts are
       outstanding with BVALID low, a W beat is taken before its address,
       RVALID is low inside a read burst, or 4 read bursts are outstanding
       with RVALID low
   * - ``cover_stream.cp_event``
     - TVALID is low in the fill after the first TUSER beat, a beat is taken
       and dropped before TUSER, a beat breaks the TLAST or TUSER rule, or a
       beat is offered and not taken after the frame
   * - ``cover_gather.cp_shared``
     - a gather request has at most that many of its 4 samples in one bank
   * - ``cover_kernel``
     - the kernel bank has the requested kernel ready within 4 cycles
       (skipped) or later (loaded), crossed with the kernel and the transform
   * - ``cover_abort.cp_phase``
     - an ABORT command is accepted in that phase
   * - ``cover_qchannel.cp_answer``
     - a request is accepted, or denied while a START is accepted, a job or
       kernel load reports its end, a job is active, a kernel load is active
       or commanded, a kernel window access runs, or status is pending,
       checked in that order
   * - ``cover_blend.cp_kernels``
     - a complete map of a blend job has a foreground half-block column step
       with that many distinct kernels, a neighbour outside the frame or in
       the background taking the own kernel
   * - ``cover_blend.cp_pattern``
     - such a step has that merge pattern. The four digits number the
       kernels of own, horizontal, vertical and diagonal in order of first
       appearance, so 0000 is one kernel, 0012 gives vertical and diagonal
       kernels of their own, and 0123 is four kernels
   * - ``cover_blend_edge.cp_outside``, ``cp_background``
     - such a step has a neighbour outside the frame, or a background
       neighbour
   * - ``cover_blend_edge.cp_before_background``
     - the right half of a foreground block whose right neighbour is
       background has that many distinct kernels, so its outputs are the
       last foreground outputs before fill bytes in the strip
   * - ``cover_blend_edge.cp_beside_background``
     - the left half of such a block has 4 distinct kernels
   * - ``cover_blend_edge.cp_load_waits``
     - an APB read of ``LOAD_WAITS`` after a blend job's START returns a
       nonzero count
   * - ``cover_blend_jobs.cp_sequence``
     - a START of a blend job after a plain job (blend_after_plain) or of a
       plain job after a blend job (plain_after_blend), a START of a blend
       job after a KLOAD or a kernel window write since the last START
       (blend_after_kernels), the first ABORT of a blend job once it has
       issued an image burst and no map burst (abort_writing), and a
       foreground half-block column step of a complete blend map with two
       kernels of one canonical kernel under different transforms
       (transform_only)
   * - ``cover_pool.cp_file``, ``cp_action``
     - the kernel bank takes an assignment to that file, reused when the
       file already held the tag since the job's START, loaded otherwise
   * - ``cover_pool_state.cp_in_use``
     - that many files have a nonzero count in a blend-mode cycle
   * - ``cover_pool_state.cp_abort_loading``
     - an ABORT command is accepted while a file that was given a tag has
       not yet raised its valid bit
   * - ``cover_quad.cp_mode``
     - a START is accepted with ``MODE.QUAD`` set and ``MODE.BLEND`` clear
       (plain_quad) or set (blend_quad)
   * - ``cover_quad_sign.cp_transform``
     - a complete map of a quad job has a foreground block under that
       transform, whose odd kernel has the sign in the bin's name
   * - ``cover_quad_sigma.cp_minus_terms``
     - a complete map of a blend quad job, equal to the model's map, has a
       foreground half-block column step with that many foreground
       neighbours more than 8 bins from the own bin (terms with sigma -1)
   * - ``cover_quad_sigma.cp_background_far``
     - such a step has a background neighbour whose stored bin is more than
       8 from the own bin, which takes sigma +1
   * - ``cover_odd_byte.cp_extreme``
     - a byte of -128 or 127 is written to the odd image, equal to the
       model's byte, and the model's odd sum of that pixel
       (``ngb_dpi_trace_odd_sum``) rounds and shifts past that end, so the
       byte is saturated
   * - ``cover_lanes.cp_stall``
     - WVALID waits for WREADY while bursts of the image and of the odd
       image both have their address accepted and not all their data
   * - ``cover_thin.cp_mode``
     - a START is accepted with ``MODE.THIN`` set, in each combination of
       BLEND and QUAD
   * - ``cover_thin_result.cp_stop``
     - both bit images of a thin job are complete, and the port monitor's
       own thinning of the binary image as written, from the rule of the
       specification, equals the skeleton as written. The bin is how that
       replay stopped: after ``MAX_ITER`` iterations that all removed
       pixels, after an iteration that removed none, or at ``MAX_ITER`` 0
   * - ``cover_thin_result.cp_partial_word``
     - such a job has a width that is not a multiple of 64
   * - ``cover_thin_removal.cp_subiteration``
     - such a replay removed pixels in a first or a second subiteration
   * - ``cover_thin_stall.cp_pass``
     - WVALID waits for WREADY with a beat of the binary image or the
       skeleton at the head of the write bursts, named by the pass that
       feeds it: the first pass or the read-out pass, or read pass A or B at
       ``MAX_ITER`` 0. The middle passes feed no bit image, so the write
       channel cannot stall them
   * - ``cover_thin_error``
     - a B response with SLVERR or DECERR answers a burst of the binary
       image or of the skeleton
   * - ``cover_thin_qchannel.cp_phase``
     - a Q-channel request is denied with pass 4 running in its decision
       cycle

The engine monitor also prints a line ``cover monitor: ...`` when a request
is accepted with activity in its decision cycle, when one is denied with none,
and when the kernel bank loads a kernel that repeats the active one or skips
one that does not. The port monitor prints ``cover ports: ...`` when its
replay of the fill-in disagrees with the model. These lines are findings to
look at, not cover points, and no test fails on them.

Results
-------

One run of the whole suite with the first command of Running the check, on
the tree before the read-master protocol checks, passed all 68 runs and gave
243 covered points, 1 uncovered point (cause 8 PROTOCOL) and 13 waived points.
With the protocol checks, ``protocol_early_fill`` and ``protocol_stray_kload``
alone cover PROTOCOL. ``make coverage`` runs the whole check again. No run printed a
``cover monitor`` or ``cover ports`` line. The table names, for each coverpoint, a
smallest set of runs that together hit every one of its bins. Most other
runs hit some of the bins too, and ``--runs`` lists them all.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Coverpoint
     - Bins
     - Runs that hit every bin
   * - ``cover_record.cp_orientation``
     - 16
     - ``abort_phases``
   * - ``cover_record.cp_foreground``
     - 2
     - ``corners``
   * - ``cover_angle.cp_position``
     - 3
     - ``random_jobs@2``, and ``cover_frames`` for below_edge and above_edge
   * - ``cover_angle.cp_wrap``
     - 2
     - ``abort_phases``
   * - ``cover_frequency.cp_search_bin``
     - 8
     - ``abort_phases``
   * - ``cover_frequency.cp_source``
     - 6
     - ``random_errors@2``, and ``cover_frames`` for every bin
   * - ``cover_map.cp_shape``
     - 6
     - ``corners``
   * - ``cover_frame.cp_width``, ``cp_height``
     - 3, 3
     - ``random_errors@1``, ``random_jobs@1``
   * - ``cover_error_log.cp_cause``
     - 8
     - ``random_errors@1``, ``config_errors``, ``random_frames_stream@1``,
       and any ``protocol_*`` test for PROTOCOL
   * - ``cover_error_log.cp_overflow``
     - 1
     - ``config_errors``
   * - ``cover_write_error`` with its cross
     - 8
     - ``cover_write_errors``
   * - ``cover_read_error``
     - 4
     - ``random_errors@1``
   * - ``cover_axi.cp_event``
     - 7
     - ``abort_writes``
   * - ``cover_stream.cp_event``
     - 6
     - ``random_frames_stream@1``
   * - ``cover_gather.cp_shared``
     - 4
     - ``abort_writes``
   * - ``cover_kernel.cp_kernel``, ``cp_action``, ``cp_transform``
     - 40, 2, 4
     - ``random_errors@1``, ``abort_phases``
   * - ``cover_kernel.x_kernel_action``
     - 80
     - ``random_errors@1``, ``random_errors@2``, ``cover_frames`` (kernel
       38 skipped is hit by ``cover_frames`` only)
   * - ``cover_kernel.x_transform_action``
     - 8 of 16
     - ``abort_phases``
   * - ``cover_abort.cp_phase``
     - 10 of 11
     - ``abort_phases``, ``cover_ignored_commands``
   * - ``cover_qchannel.cp_answer``
     - 7
     - ``qchannel``, ``window_idle``, ``cover_ignored_commands``,
       ``cover_qchannel_end`` (each of the four is the only run that hits
       one of the bins)

The random tests hit many points on their fixed seeds. A point that only a
random test hits stays covered while its seed and the generator's code stay
as they are, so a change to ``dv/tb/ngb_tb_random.sv`` can uncover it. The
coverage tests hit their points by construction.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Coverage test
     - What it adds
   * - ``cover_frames``
     - bit-exact jobs on ``cover_edges_64x64`` (blocks one unit either side
       of a bin edge), ``cover_fill_in_128x128`` (fill-in iterations 1 to 4
       and default bins) and ``cover_kernels_128x64`` (kernels 32 to 39
       skipped and loaded)
   * - ``cover_write_errors``
     - SLVERR and DECERR write responses with 1 to 4 bursts outstanding,
       found by moving the failing row and the response latency until each
       count is seen, each job checked as a partial job
   * - ``cover_read_errors``
     - DECERR on a frame read and on a kernel read, then a reload and a
       bit-exact job
   * - ``cover_ignored_commands``
     - ABORT and a denied Q-channel request during a kernel load, ABORT in
       the abort drain of a write error (the job ends with ERROR only), and
       ABORT when idle
   * - ``cover_qchannel_end``
     - Q-channel requests lowered at eleven offsets around the end of a
       job, one of them decided in the cycle the job ends. Every request
       must be denied, and the test fails if one is accepted

The collision tests place two requests on chosen clock edges. Each one
stamps the edge of every APB transfer, write response, read beat and stream
beat it makes, and takes the edge at which a status bit was set as the edge
before ``o_irq`` rises.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Collision test
     - What it checks
   * - ``collide_irq_clear``, ``stream_collide_irq_clear``
     - A write of 1 to DONE, to ERROR after a START with a bad size, and in
       the memory build to KLOAD_DONE, swept from 3 edges before to 3 edges
       after the edge that sets the bit. The bit must stay set when the write
       is at or before that edge and be clear after it. The sweep must land
       a write on the edge itself
   * - ``collide_error_log``
     - A write to ``ERR_CAUSE`` 2 to 6 edges after a START with a bad size,
       once with an empty log and once with the log holding ALIGN. The log
       must hold SIZE alone or nothing, the outcome must change only once in
       the sweep and at the same edge in both runs. That edge must be 2 edges
       after START, the edge that sets ERROR. Then ``ERR_CAUSE`` and
       ``ERR_ADDR`` are read without a pause while a job logs a write error.
       Every read must show the empty log or the logged error, and a write
       with no strobes must clear the log
   * - ``collide_abort_error``
     - Every write response fails and all are held. They are released at one
       edge and ABORT is accepted from 40 edges before to 40 edges after it.
       An ABORT before the first error response must end ABORTED and one at
       or after it must end ERROR. The error must reach the log either way,
       and the bytes written must be correct and written once
   * - ``collide_abort_read_error``
     - The same against a frame read whose beats all fail, held and released
       at one edge. The error must reach the log and nothing may be written
   * - ``stream_collide_abort_frame``
     - The same against a stream frame made malformed by ``i_tuser`` on its
       second beat, held and released at one edge. A job that ends with
       ERROR must log FRAME, an aborted job must log nothing, and nothing may
       be written. ``o_tready`` must be low and no beat taken on any edge
       after the ABORT until the job is idle, and the ABORTs one and two
       edges before the malformed beat must find a valid beat waiting in the
       first abort drain cycle
   * - ``collide_abort_end``
     - The write responses left once the image and map are written are held,
       released at one edge and ABORT is accepted from 20 edges before to 30
       edges after the last one. The edge that sets DONE is measured from the
       last response in the runs that end with DONE and must be the same in
       all of them. An ABORT on any edge before it must end ABORTED with every
       byte written once, one on that edge or later must leave DONE, and the
       sweep must land an ABORT one edge before and on that edge
   * - ``collide_kload_registers``
     - Memory build. ``KERNEL_BASE`` is written on the first edge an access
       can reach after KLOAD, to a base whose reads all fail, then ``KVALID``
       is written 1 and 0. Both ``KVALID`` writes must get PSLVERR and leave
       it clear, ``KERNEL_BASE`` must read back the new value, and the load
       must end with KLOAD_DONE alone, read every kernel byte from the old
       base and set ``KVALID``. A ``KVALID`` write during a job must get
       PSLVERR, the job must end with DONE and ``KVALID`` stay set, and a
       job on the loaded kernels must match the model
   * - ``collide_read_overflow``
     - Memory build. Frame row 1, one 8-beat burst, returns SLVERR on every
       beat, with the R channel held until 4 bursts are outstanding. The job
       must end with ERROR, cause READ at the row's address and OVERFLOW
       clear after all 8 failing beats. With rows 1 and 2 failing, OVERFLOW
       must be set and the address must stay that of row 1
   * - ``collide_log_timing``
     - Memory build. Only the write burst of image row 0 fails, and the
       write responses are held and released at one edge. ``ERR_CAUSE`` is
       read, and in a second sweep cleared, 0 to 5 edges after the failing
       response. A read up to 2 edges after it must return 0 and a later one
       WRITE. A clear up to 2 edges after it must leave WRITE with the row's
       address, and a later one must leave the log empty. ERROR must be set
       no earlier than 2 edges after the response. Then ``ERR_CAUSE`` is read
       2 to 4 edges after a START with a bad size. ERROR must be set 2 edges
       after START, and a read on that edge must return 0 and a later one
       SIZE
   * - ``collide_log_timing_read``
     - Memory build. The same sweep of reads and clears, 0 to 5 edges after
       a failing R beat that is held and released at one edge, for three
       errors in turn: SLVERR on the first frame beat alone (READ), RLAST on
       the first beat of the first 8-beat frame burst (PROTOCOL) and SLVERR
       on the first kernel beat of a KLOAD alone (KERNEL_READ). Each must be
       logged 2 edges after the beat with its burst address, the job or load
       must end with ERROR (and KLOAD_DONE for the load) no earlier, no
       write may be made and no read burst left outstanding, and a failed
       load must leave ``KVALID`` clear
   * - ``stream_collide_log_timing``
     - Stream build. The same sweep after the stream beat that makes the
       frame malformed, held and released at one edge, for ``i_tuser`` on the
       second beat, ``i_tlast`` on the second beat and ``i_tlast`` missing on
       the last beat of line 0. Each must be logged as FRAME with address 0
       2 edges after that beat, the job must end with ERROR no earlier, and
       nothing may be written
   * - ``collide_log_timing_decerr``
     - Memory build. The same sweep of reads and clears for DECERR on the
       write response of image row 0 (WRITE) and on the first frame beat
       alone (READ). Then ABORT is written from 2 edges before to 1 edge
       after the failing response or beat. An ABORT before it must end the
       job ABORTED and one on it or later ERROR, and the error must reach the
       log with its address either way
   * - ``collide_log_timing_protocol``
     - Memory build. The same sweep of reads, clears and ABORTs for
       ``i_rlast`` missing on the last beat of the first frame burst and of
       the first kernel burst, and for an R beat with no burst outstanding in
       a frame read and in a kernel load, each held and released at one edge.
       Each must be logged as PROTOCOL with the burst address, or 0 for the
       beat with no burst, 2 edges after the beat. An ABORT during the kernel
       load must be ignored, so the load ends with KLOAD_DONE and ERROR and
       ``KVALID`` clear
   * - ``collide_log_overflow``
     - Memory build. Two write responses fail, SLVERR then DECERR, and in a
       second sweep the last beat of the first frame burst and the first
       beat of the second. The second failing handshake comes 1, 2 or 3 edges
       after the first. ``ERR_CAUSE`` is read, and then cleared, on every
       edge from the first handshake to 4 edges after the second. Every read
       and the log at the end must follow the error log rules applied edge by
       edge, and a read must first show OVERFLOW on the edge after the second
       error's logging edge. A clear on that logging edge must leave the
       second error alone with its address
   * - ``collide_log_loss``
     - Memory build. ``ERR_CAUSE`` is read and the log cleared 2 edges later,
       as software does, around one failing write response and around two
       responses 2 edges apart. An error logged on the edge of the read or
       later and before the edge of the clear must be gone from the log, with
       ERROR set. With one error this must happen for the reads 1 and 2 edges
       after the response only, and with two errors for the reads 1 to 4
       edges after the first. A clear on a logging edge must keep that error,
       with the log empty before and with it full
   * - ``collide_log_timing_kernel``
     - Memory build. The sweep of reads, clears and ABORTs of
       ``collide_log_timing_decerr`` for DECERR on the first kernel beat of a
       KLOAD alone (KERNEL_READ) and for ``i_rlast`` on the first beat of the
       first kernel burst (PROTOCOL). Each must be logged with the kernel
       base 2 edges after the beat, every ABORT must be ignored, and the load
       must end with KLOAD_DONE and ERROR and leave ``KVALID`` clear
   * - ``collide_log_timing_both``
     - Memory build. The same sweep for a beat that carries a protocol error
       and an error response: ``i_rlast`` and SLVERR on the first beat of the
       first frame burst, a beat with SLVERR and no burst outstanding in a
       frame read, and ``i_rlast`` missing with DECERR on the last beat of
       the first kernel burst. The port must see one failing beat, and the
       log must hold PROTOCOL with the burst address, or 0, and ``OVERFLOW``
       clear
   * - ``collide_log_overflow_late``
     - Memory build. The rules of ``collide_log_overflow`` with the second
       failing handshake 4 to 8 edges after the first. For two frame beats
       the log is read, and then cleared, on every edge from the first beat
       to 4 edges after the second. For two write responses it is read and
       cleared only on the second error's logging edge and the edge after it
   * - ``collide_log_kernel_errors``
     - Memory build. The last beat of the first kernel burst fails with
       SLVERR and the first beat of the second with DECERR, 1 to 8 edges
       later, and the log is read, and then cleared, on every edge from the
       first beat to 4 edges after the second. Every read and the log at the
       end must follow the rules of ``collide_log_overflow``. Then the loss
       of ``collide_log_loss`` around one failing kernel beat and around two
       2 edges apart. Every load must end with KLOAD_DONE and ERROR and
       leave ``KVALID`` clear
   * - ``collide_log_burst_clear``
     - Memory build. Beats 0 and 4 of the first frame burst fail, and in a
       second sweep beats 0 and 8 of the first kernel burst. The log is read,
       and then cleared, on every edge from the first beat to 4 edges after
       the second. The burst is logged once, at its first failing beat, so
       no read may show ``OVERFLOW`` and a clear after that beat's logging
       edge must leave the log empty
   * - ``collide_log_backpressure``
     - Memory build, seed 2. The frame read and the write address and data
       channels are held back at random (level 1 of the bus models). Two
       write responses fail 2 edges apart, with the log read and cleared on
       the second error's logging edge and the edge after it, and then the
       read and clear sweep of ``collide_log_timing_read`` runs for SLVERR
       on the first frame beat. The read model draws no gap on the edge that
       releases the failing beat. Every failing handshake must land on its
       planned edge, and the run must count edges with W waiting and edges
       with a read burst outstanding and no R beat
   * - ``stream_collide_log_overflow``
     - Stream build. Two write responses fail 1 to 3 edges apart, with the
       log read and cleared on the second error's logging edge and the edge
       after it. Then each of the three malformed stream beats of
       ``stream_collide_log_timing`` arrives while the log already holds
       SIZE from a START that failed its checks, and the log is read, and
       then cleared, 0 to 5 edges after the beat. A read must first show
       ``OVERFLOW`` 3 edges after the beat, and a clear on the logging edge
       must leave FRAME alone with ``OVERFLOW`` clear
   * - ``stream_collide_log_loss``
     - Stream build. The loss of ``collide_log_loss`` around one failing
       write response, around two 2 edges apart, and around each of the
       three malformed stream beats
   * - ``collide_qchannel_kload``, ``stream_collide_qchannel_start``
     - KLOAD, or START in the stream build, written at nine offsets around a
       request's decision. The decision is taken as the edge at which
       ``o_qacceptn`` or ``o_qdeny`` changes. A request decided before the
       command's APB transfer must be accepted and the command refused, one
       decided on that edge or later must be denied and the command
       accepted, and the sweep must land a decision on that edge. The memory
       build also lowers requests around the end of a kernel load (every one
       denied) and checks ``o_qactive`` through a kernel load
   * - ``collide_qchannel_denied``, ``stream_collide_qchannel_denied``
     - START, and in the memory build KLOAD, accepted in the denied state.
       The Q-channel must stay denied through the job or load while the
       request stays low. Then each bit of ``IRQ_STATUS`` is left pending
       alone with ``IRQ_ENABLE`` at 0, and a request must be denied
   * - ``stream_collide_window``
     - ``o_qactive`` rising for a window write from idle, window write and
       read refused in the stopped state with the word unchanged after it,
       and window accesses working in the denied state

The blend-mode collision tests run their jobs with the write channel always
ready, so a job takes the same number of edges every time. Each test first
measures a blend job, then aims its accesses at edges counted from START and
checks that each later job ended on the measured edge. Every job is compared
byte for byte with the C model in the mode of its shadow copy, and the frames
give a different image in the two modes, which each ``MODE`` test checks
first.

A test whose name ends in ``_backpressure`` runs the test named without the
suffix with the write channel held back. The write model then drives
``i_awready``, ``i_wready`` and ``i_bvalid`` from a pattern of the run's seed
that restarts on the edge of every accepted START, so each job sees the same
pattern counted from its START. Each channel is shut for whole windows of
1,024 edges (40% of the windows) and otherwise open on 50% (AW), 30% (W) and
40% (B) of the edges, and a response waits at least 2 edges after the last
beat of its burst. The test measures its blend job with the channel ready and
then held back, and fails unless a W beat was held and pass 3 took more cycles
held back, which shows that the pattern reaches the filter. Every later job
must end on the measured edge and take each W beat on the edge of the measured
job, counted from START. The variants aim fewer edges than the tests they
repeat, to keep them short. ``collide_mode_end_backpressure`` and
``collide_load_waits_backpressure`` run with seeds 1 and 2, so with two
patterns, and the other variants with seed 1.

The waits for a coefficient file are tested on rows 16 to 79 and columns 64
to 175 of ``mixed_rows_256x112``, which are rows 256 to 319 of
``mixed_256x400``. The test cuts this 112 x 64 frame out itself. Its blend job
waits 24 times in 4 runs, as the whole of ``mixed_rows_256x112`` does, and
takes 23,606 edges from START to DONE with the write channel ready.

``collide_load_waits_write_space`` places a wait for write space on the cycles
in which a strip waits for a coefficient file. The Counters section of the
specification says that such a cycle is not counted in ``LOAD_WAITS``. The
write channel is always ready except for one window in which ``i_awready`` and
``i_wready`` are low, so the write space runs out and no W beat frees it. The
test reads ``LOAD_WAITS`` and the adder-tree enable counter in turn through a
measured blend job. It then shuts the channel from an edge before the first
counted wait until 200 edges after it, and searches that edge until the strip
stops on the column that waits. The strip stops there when the tree count holds
at its value of the measured wait for the whole window and ``LOAD_WAITS`` does
not rise between the end of the window and the strip's next tree cycle. Then
every read before the first counted wait must equal the measured one, and
``LOAD_WAITS`` must hold at the count from before the wait through the window
while the measured job counted 6. The specification does not say when the
adder-tree enable is high, so the test takes a held tree count as a sign that
the strip issued no foreground column. If no window stops the strip on the
waiting column, the test fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Blend collision test
     - What it checks
   * - ``collide_mode_start``, ``stream_collide_mode_start``
     - ``MODE`` written with bits 31:1 set and with partial strobes must
       read back bit 0 alone and select the mode of bit 0. ``MODE`` written
       on the edge 2 before START (chained) must be in the job, and on the
       edge 2 after START must not, both ways between the modes. ``MODE``
       flipped in every phase that ``STATUS`` shows, and on every fifth
       ``STATUS`` poll of pass 3, must leave the job in its START mode and
       the next job in the last written mode. ``mixed_64x64``
   * - ``collide_mode_end``
     - ``MODE`` 0 written from 3 edges before to 3 edges after the edge that
       sets DONE of a blend job, and 2 edges after an ABORT (chained) and from
       3 edges before to 3 edges after the edge that sets ABORTED, with the ABORT 20 edges into pass 3
       and in its middle. The job must end as measured in blend mode, ``MODE``
       must read 0 and the next job must be plain. ``mixed_64x64``
   * - ``collide_load_waits``
     - Memory build, ``mixed_256x400``, whose blend job counts waits.
       ``LOAD_WAITS`` is read on every edge of pass 3, even edges in one job
       and odd in the next, and the reads must never fall and grow by at
       most one per edge up to the final count. A read on the edge before
       START must return the last job's count and one on the edge after it
       0. ``LOAD_WAITS`` written with all ones and zero, and a refused START,
       between reads must leave every read equal to the trace. ABORT before,
       at the start of and inside a run of waits, with ``STATUS`` and
       ``LOAD_WAITS`` read in turn from the edge after it: once ``STATUS``
       shows that the job left pass 3 the count must not change, and it must
       hold after the end. Then a START after an aborted job, a START refused
       in the stopped state (count kept), a START with a bad size (count
       cleared), a plain job (0 throughout) and a reset (0)
   * - ``collide_kernels_pass3``, ``stream_collide_kernels_pass3``
     - KLOAD, a ``KVALID`` write and, in the stream build, a kernel window
       write and read, over and over through a blended pass 3 of
       ``blend_aba_256x64`` until 80 edges before its measured end. Each must
       get PSLVERR, ``STATUS`` must keep ``KVALID`` and never show
       KLOAD_BUSY, no read burst may start, the job must end as measured and
       match the model, and the window words must be unchanged
   * - ``collide_kernels_reload``, ``stream_collide_kernels_reload``
     - KLOAD from 2 edges before to 2 edges after the edge that sets DONE of
       a blend job, or a window write whose access phase starts 10 edges
       before or 1 edge after it, each reload switching between the kernel
       set and its negation. A reload before that edge must be refused and
       one on it or later accepted. Then ABORT at 11 points from 0 to 300
       edges after ``STATUS`` first showed pass 3, the delays of
       ``blend_load_abort`` among them, and KLOAD on the edge that sets
       ABORTED, or a window write from the edge after it. After each, a
       blend job must match the model on the kernels now in the SRAM.
       Whether an ABORT lands while a coefficient file loads cannot be seen
       at the ports
   * - ``collide_qchannel_blend``, ``stream_collide_qchannel_blend``
     - Q-channel requests lowered over and over through a blended pass 3 of
       ``mixed_64x64``, held 0 to 28 cycles, each denied with ``o_qactive``
       high while held. Requests lowered from 6 cycles before to 1 after
       the DONE edge, and one after an ABORT in pass 3, must be denied, and
       one after the aborted job's status is cleared accepted
   * - ``collide_mode_start_backpressure``,
       ``stream_collide_mode_start_backpressure``
     - ``MODE`` 1 written on the edge 2 before START over ``MODE`` 0
       (chained), and ``MODE`` 0 on the edge 2 after START over ``MODE`` 1.
       Both jobs must be blend jobs. Then ``MODE`` flipped in every phase of
       a blend job as in ``collide_mode_start``, without the next job. The
       field checks of ``MODE`` and the plain jobs are left out
   * - ``collide_mode_end_backpressure``,
       ``stream_collide_mode_end_backpressure``
     - ``collide_mode_end`` with ``MODE`` written on the edge before DONE and
       on DONE, and on the edge before ABORTED and on ABORTED of an ABORT in
       the middle of pass 3, whose drain waits for held bursts
   * - ``collide_load_waits_backpressure``,
       ``stream_collide_load_waits_backpressure``
     - The 112 x 64 frame above. ``LOAD_WAITS`` is read on every edge of
       pass 3 over two jobs with the channel held back, the first of them
       being the measured job, and checked as in ``collide_load_waits``. Its
       count must be above 0. Then an ABORT inside the longest run of waits,
       with the W beats up to the ABORT on their measured edges
   * - ``collide_kernels_reload_backpressure``,
       ``stream_collide_kernels_reload_backpressure``
     - ``collide_kernels_reload`` with KLOAD on the edge before DONE and on
       DONE, or the window writes 10 edges before and 1 edge after it, and
       one ABORT in the middle of pass 3 with the reload on ABORTED or the
       edge after it. The job after a refused reload is left out, because
       the next aimed job runs on the same kernels
   * - ``collide_load_waits_write_space``
     - Memory build, the 112 x 64 frame above, as described before this
       table. The job with the window must also end with DONE and match the
       model
   * - ``collide_kernels_pass3_backpressure``,
       ``stream_collide_kernels_pass3_backpressure``
     - ``collide_kernels_pass3`` and its stream twin on ``mixed_64x64``,
       without the last job
   * - ``collide_qchannel_blend_backpressure``,
       ``stream_collide_qchannel_blend_backpressure``
     - ``collide_qchannel_blend`` and its stream twin with requests lowered
       from 3 cycles before DONE to the DONE edge, the ABORT in the middle of
       pass 3, and without the last job

Blend-mode tests
----------------

Every blend test compares each output byte and block record with the C model
in blend mode, under the write model that flags a byte written twice or
outside the image and map, and reads ``MODE`` back after each job. The frames
``blend_*`` come from ``dv/tb/ngb_directed_cases.py``, and its ``--report``
option prints what each frame gives blend mode to do. The last column is the
run time of each run, two runs at a time beside other builds on an 8-core
machine. The 20 runs took 228 s together.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Blend test
     - What it checks
     - Seconds
   * - ``blend_job_64x64``, ``blend_job_80x80``, ``blend_job_256x400``,
       ``stream_blend_job_64x64``, ``stream_blend_job_256x400``
     - one blend job on ``mixed_*`` with backpressure level 1
     - 1, 1, 8, 2 and 11
   * - ``blend_corners``, ``blend_edges``
     - blend jobs on ``corners_64x64`` and ``corners_128x112`` (foreground
       up to the frame corners), and on ``edges_checker_64x64`` and
       ``cover_edges_64x64`` (blocks beside bin edges) with the write channel
       always ready
     - 3 and 3
   * - ``blend_kernels``
     - ``blend_kedges_256x128`` with the write channel always ready and with
       backpressure level 2. Its blocks have random frequency bins and a
       background edge that steps between block rows, so the steps before
       background blocks have 1, 2 and 3 kernels and all 15 merge patterns
       occur. Then ``blend_aba_256x64`` (bins A, B, A along every block row)
       and ``blend_transform_256x64`` (neighbours of bins 1 and 15, or 3 and
       5, whose kernels differ only in transform)
     - 15
   * - ``blend_abort``, ``blend_reset``
     - ABORT at 0, 17, 300 and 2,500 cycles into pass 3, 2 cycles after its
       first write burst and at half of it, or a reset with random inputs at
       0 and 700 cycles, after the first write and at half. Each stop is
       followed by a clean blend job. The written bytes must match the model
       and be written once, ABORTED must be set with an empty error log,
       and after a reset ``MODE`` must read 0
     - 44 and 35
   * - ``blend_slverr``
     - SLVERR on one image beat of a blend job. The job must end with ERROR,
       cause WRITE at the burst address, every written byte correct and
       written once, then a clean blend job
     - 2
   * - ``blend_load_abort``
     - ABORT 0, 3, 8, 16, 40 and 150 cycles into pass 3, while the first
       coefficient files load, each followed by a blend job whose first
       kernel is the same
     - 11
   * - ``blend_modes``
     - ``MODE`` reads 1 after a write of all ones. Plain, blend, plain and
       blend jobs back to back on ``blend_aba_256x64`` with the same
       kernels, then a blend and a plain job with ``MODE`` flipped after
       START, which must keep the mode of the shadow copy
     - 18
   * - ``blend_reload``
     - blend job, kernel reload with every coefficient negated, blend job
       with the same first kernel, reload of the first set, blend job
     - 14
   * - ``blend_budget_256x400``, ``blend_budget_whorl``
     - a plain then a blend job on ``allfg_256x400`` or ``whorl_256x400``
       with the write channel always ready. The blend pass-3 count must be
       within 2% of the sum over the strips of 28 plus 2K for each column,
       K from the map the job wrote, plus the plain job's pass-3 count minus
       2W + 28 per strip. The log line ``blend budget NAME: ...`` gives the
       pass-3 counts, the job time without the fill, ``LOAD_WAITS`` and the
       tree and normalization enables of both modes
     - 9 and 13
   * - ``random_blend@1``, ``random_blend@2``, ``random_blend_stream@1``,
       ``random_blend_stream@2``
     - 10 rounds in the memory build and 7 in the stream build, each round
       one of: a clean job, a job whose write channels stall again and again
       in pass 3, an ABORT in a blended pass 3 followed by a clean job (the
       same job half the time), a job that writes the next job's registers
       and mode while it runs with the next started at once in the other
       mode, and a kernel reload followed by a job (the last job again in
       blend mode half the time). Every round type runs once, about 70% of
       the jobs are blend jobs, and the rest are drawn. The run starts with a
       random kernel bank, and each reload writes a new one (KLOAD from a new
       base, or the kernel window). Most frames are kernel maps of striped
       blocks with flat background rectangles, drawn so that neighbouring
       kernels are equal, differ in transform only or differ. The pressure
       maps among them (independent blocks at bins 0, 4, 8 and 12 of every
       frequency, with a gap of 3 blocks or more) make a half block after a
       gap need three new coefficient files. The others are crops of prints.
       Backpressure, long stalls, register rewrites, polling and Q-channel
       requests come from ``random_jobs``. After each job ``MODE`` must read
       what was last written, ``STATUS`` must be idle with ``KVALID`` set,
       ``LOAD_WAITS`` must be 0 just after START and after a plain job and
       at most the pass-3 count, and ``o_irq`` must be low once
       ``IRQ_STATUS`` is cleared. The log gives the pass-3 count against the
       formula above, the kernels per half block and the neighbour pairs of
       each job. The run fails if its blend jobs never had a half block of
       1, 2, 3 or 4 kernels, never a neighbour pair of each kind, no plain
       job, or no ABORT that ended a blend job in pass 3. A run that has
       not yet had a neighbour pair whose kernels differ in transform only
       then adds up to three clean blend jobs on reach maps (bands of
       stripes at 0 and 90 degrees beside independent blocks with
       background gaps), and fails if it still lacks one. The log lists
       ``LOAD_WAITS`` of every finished blend job, and no job has to wait
     - 53, 61, 51 and 69 (one run at a time beside other jobs)
   * - ``blend_print_whorl_256x400``, ``blend_print_loop_256x400``,
       ``blend_print_delta_256x400``, ``blend_print_split_256x400``
     - a blend job on the print with backpressure level 2, whose image and
       map dumps ``dv/py/ngb_target_suite.py`` judges against SciPy's float
       blend (at most 4 LSB, mean at most 0.5 LSB over foreground pixels)
     - 11, 11, 9 and 7

The blend figures below were read from one run of each test, with the
write channel always ready in the budget tests. The blend formula is the sum
over the strips of 28 + 2K(c) for every column, plus the plain pass-3 count
minus 2W + 28 per strip (663 cycles on both prints). The accuracy figures are
from ``dv/py/ngb_target_suite.py`` on the dumps of the four blend twins, run
as the two steps of ``make targets`` with two runs at a time.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - ``allfg_256x400``
     - ``whorl_256x400``
     - Test
   * - Blend pass 3 against the formula, limit 2%
     - 111,481 against 111,479
     - 310,265 against 310,263
     - ``make top-blend_budget_256x400``, ``make top-blend_budget_whorl``
   * - Plain pass 3
     - 108,663
     - 108,663
     - the same
   * - Job minus fill, blend and plain
     - 190,829 and 188,011
     - 389,137 and 187,535
     - the same
   * - ``LOAD_WAITS`` in blend mode
     - 0
     - 0
     - the same
   * - Tree enable, blend and plain, share of pass 3
     - 95.1% and 95.0%
     - 98.2% and 95.0%
     - the same
   * - Normalization enable, blend and plain, share of pass 3
     - 12.2% and 12.5%
     - 4.4% and 12.5%
     - the same

``LOAD_WAITS`` was 24 in the blend jobs on ``mixed_256x400``
(``blend_job_256x400``, ``stream_blend_job_256x400``) and ``split_256x400``
(``blend_print_split_256x400``), and 0 in every other blend job. Against
SciPy's float blend with unquantized kernels and the RTL's maps, the blend
twins of ``whorl_256x400``, ``loop_256x400``, ``delta_256x400`` and
``split_256x400`` have a largest error of 1 LSB and a mean of 0.051 LSB over
369,664 foreground pixels, against limits of 4 LSB and 0.5 LSB, and every
background byte is ``FILL_VALUE``.

Quad-mode tests
---------------

Every quad test compares each odd byte with the C model, and each output
byte and block record both with the model's quad job and with the model's
job with QUAD clear, under the write model that flags a byte written twice
or outside the two images and the map. It reads ``MODE`` back after each job.
The odd kernels come from ``dv/tests/cases/kernels_odd.hex``. A quad job
loads them with KLOAD_ODD in the memory build and through the odd kernel
window at 0x4000 in the stream build, and checks ``KVALID.ODD`` and
``STATUS.KVALID_ODD``. ``ODD_SHIFT`` is 13 unless a test says otherwise. The
frames ``quad_*`` come from ``dv/tb/ngb_directed_cases.py``, and its
``--quad-report`` option runs the C model on them and fails unless they give
bin pairs 4/5, 8/9, 12/13 and 15/0 across block edges, foreground neighbours
exactly 8 and more than 8 bins apart, background neighbours whose stored bins
are more than 8 from the own bin, and a block row of six background blocks
after which three new kernels are needed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quad test
     - What it checks
   * - ``quad_job_64x64``, ``quad_job_80x80``, ``quad_job_256x400`` and
       their ``stream_`` twins
     - a plain quad job and a blend quad job on ``mixed_*`` with
       backpressure level 1
   * - ``quad_corners``, ``stream_quad_corners``
     - both quad modes on ``corners_64x64`` and ``corners_128x112``,
       foreground up to all four frame corners
   * - ``quad_edges``, ``stream_quad_edges``
     - blend quad jobs on ``blend_kedges_256x128`` with the write channel
       always ready and at backpressure level 2 (every foreground-to-background
       column edge with K from 1 to 3, and K 4 one half block earlier), a
       plain quad job on it, and a blend quad job on ``edges_checker_64x64``
   * - ``quad_signs``, ``stream_quad_signs``
     - both quad modes on ``quad_pairs_256x128`` (bin pairs across each sign
       change and the 0/180 seam), ``quad_sign_256x128`` (neighbours 8 and
       more than 8 bins apart) and ``quad_bgbins_256x128`` (background
       neighbours with far stored bins)
   * - ``stream_quad_gaps``
     - both quad modes on ``partial_256x400``, a print with background gaps
   * - ``quad_saturation``, ``stream_quad_saturation``
     - both quad modes on ``mixed_64x64`` at ``ODD_SHIFT`` 9 and 0, where the
       model's odd sums must saturate at both ends, and at 31
   * - ``quad_abort``, ``quad_reset``
     - in each quad mode on ``bandsfb_256x128``, ABORT at 0, 17, 300 and
       2,500 cycles into pass 3, or a reset with random inputs at 0 and 700,
       then a stop once bursts of both images are in flight, early and at
       half of pass 3. The written bytes must match the model and be written
       once, an ABORT must end with ABORTED and an empty log, and a reset
       must clear ``MODE`` and ``KVALID``. Each stop is followed by a clean
       quad job
   * - ``quad_slverr``, ``quad_decerr``
     - the error on one beat of the odd image, then of the image, in each
       quad mode on ``mixed_256x400``. The write model holds the failing
       response until a burst of the other image is in flight, for at most
       50,000 edges, and the test fails unless one is in flight when the
       response is taken. The job must end with
       ERROR, cause WRITE at the burst address, every written byte correct
       and written once, then a clean quad job
   * - ``quad_modes``
     - ``MODE`` reads 3 after a write of all ones. QUAD, plain, QUAD, then
       QUAD, blend, blend QUAD, back to back on ``blend_aba_256x64``, with
       the odd image moved between quad jobs
   * - ``quad_budget_256x400``, ``quad_budget_whorl``
     - a plain job with QUAD clear, then a plain quad job on
       ``allfg_256x400`` or a blend quad job on ``whorl_256x400``, write
       channel always ready. Pass 3 must be within 2% of the sum over the
       strips of 28 plus P(c) for every column (2 for a background column,
       4K for a foreground one, K from the map the job wrote), plus the
       plain job's pass-3 count minus 2W + 28 per strip. The log line
       ``quad budget NAME: ...`` gives pass 3, the formula with and without
       that overhead, the job time, ``LOAD_WAITS`` and the tree and
       normalization enables
   * - ``quad_lead``
     - blend jobs on ``quad_lead_256x128`` with QUAD clear and set, write
       channel always ready. Block rows 3 to 7 start with six background
       blocks under a foreground row, and the first foreground half block
       needs three kernels that the end of the strip did not use.
       ``LOAD_WAITS`` must be 0 in both jobs
   * - ``random_quad@1``, ``random_quad@2``, ``random_quad_stream@1``,
       ``random_quad_stream@2``
     - 10 jobs in the memory build and 6 in the stream build, every mode
       combination at least twice (the stream build once at least), on the
       frames of ``random_blend`` with random ``ODD_SHIFT`` (0, 1 to 8, 9 to
       16 or 31) and odd image placement. The first quad job and about 40% of
       the others have their write channels stalled again and again in pass
       3. The others run under random backpressure with the long stalls,
       register rewrites, polling and Q-channel requests of
       ``random_jobs``. The even and odd
       kernel banks are mixed from the test sets, the odd bank with junk in
       coefficient 112 and in the unused bits, and reloaded now and then.
       The run fails without a job in each mode, a stalled quad job, or a
       cycle in which bursts of both images wait on W
   * - ``quad_print_NAME``, ``quad_blend_print_NAME``
     - a plain quad twin of every print test and a blend quad twin of the
       four blend prints, at backpressure level 2. Each dumps ``odd.hex``
       beside ``image.hex`` and ``map.hex``, in the format of ``image.hex``
       (each odd byte as its unsigned 8-bit pattern), for the odd accuracy
       target

One run of each quad test gave the results below, several runs at a time
beside other builds. ``quad_slverr`` and ``quad_decerr`` ran on the tree with
the test fixes of this section, and the other runs used the tree just before
them, whose fixes change nothing that these tests use. The four random
quad runs were repeated with ``bash dv/tb/run_top.sh -j 2`` on the RTL of
``83203d6``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quad test
     - Result
   * - ``quad_job_*`` and their ``stream_`` twins, ``quad_corners``,
       ``quad_edges``, ``quad_signs``, ``quad_saturation`` and their
       ``stream_`` twins, ``stream_quad_gaps``, ``quad_modes``
     - pass
   * - ``quad_abort``, ``quad_reset``
     - pass
   * - ``quad_slverr``, ``quad_decerr``
     - pass. The failing response of the blend quad odd-image case was held
       188 edges, the other three were taken at once
   * - ``quad_budget_256x400``
     - pass. Pass 3 211,063 against 211,063 (+0.00%), bare formula +0.32%,
       ``LOAD_WAITS`` 0
   * - ``quad_budget_whorl``
     - pass. Pass 3 614,265 against 614,263 (+0.00%), bare formula +0.11%,
       ``LOAD_WAITS`` 0
   * - ``quad_lead``
     - pass. ``LOAD_WAITS`` 0 with QUAD clear and set
   * - the 23 ``quad_print_NAME`` and 4 ``quad_blend_print_NAME`` tests
     - pass. ``make test`` measures the odd accuracy target on their dumps,
       and the README gives the figures of its last run
   * - ``random_quad@1``, ``random_quad@2``, ``random_quad_stream@1``,
       ``random_quad_stream@2``
     - pass, in 116 s, 100 s, 78 s and 73 s. On an earlier tree they failed
       with odd bytes one off (modulo 256), from 1 to 4,610 bytes a job, in
       quad jobs whose write channels stalled, and were listed as known
       issues. They were dropped from that list when they passed with the
       kernel bank's rule for a stored -512. Which change mended the fault
       was not traced

Quad-mode register tests
------------------------

These tests check the registers, commands, kernel windows and errors that
quad mode adds, and the requests that meet them, in
``dv/tb/ngb_tb_quad_regs_tests.sv``. Their quad jobs run on
``stripes_030_64x64`` (``noisy_160x240`` in ``stream_quad_window_busy``) with
the odd image placed right after the enhanced image, so the write model takes
it as rows ``H`` to ``2H - 1`` of the image and flags an odd byte written
twice, missing or written anywhere else. The enhanced image and the map are
compared with the C model in plain or blend mode. The odd bytes are checked
against two rules of the specification only: a background block gives 0, and
``ODD_SHIFT`` 26 gives 0 everywhere, because ``acc_o`` stays below 2^25. The
odd kernels come from ``dv/tests/cases/kernels_odd.hex``. While that file is
missing, the run log says so and the odd set is a copy of the even set.
Accesses at 0x4000 and above use a 15-bit APB access of the test class.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``quad_registers``, ``stream_quad_registers``
     - reset values of ``MODE``, ``ODD_BASE``, ``ODD_SHIFT``,
       ``ODD_KERNEL_BASE`` and both ``KVALID`` bits, read-back of all ones,
       a pattern and zero, strobes 0101, 1010 and 0000 and address bits 1:0,
       ``ODD_KERNEL_BASE`` reading 0 in the stream build, ``STATUS.KVALID``
       and ``STATUS.KVALID_ODD`` for each ``KVALID`` value, the unmapped words
       0x064 to 0x07C, ``CTRL`` with KLOAD_ODD and a second command bit, and
       KLOAD_ODD without strobe 0. Accesses to 0x5900, 0x6000, 0x78FC,
       0x7FFC and every 0x3F4 bytes between must get PSLVERR and leave every
       register as it was, and 0x3900, 0x3904 and 0x3FFC must read 0 without
       PSLVERR. In the memory build both windows, their ends and the old
       14-bit aliases (0x4004, 0x4014, 0x4054 and others) must be refused and
       start nothing. In the stream build KLOAD_ODD must be refused
   * - ``quad_shadow``, ``stream_quad_shadow``
     - ``MODE``, ``ODD_BASE`` and ``ODD_SHIFT`` written on the three edges
       before START and the three after it with no wait state, and again
       1,500 cycles later: QUAD set then cleared, ``ODD_BASE`` moved to an
       address outside the write model's regions, QUAD clear then set, and
       ``ODD_SHIFT`` 0 raised to 26, which must leave more than half of the
       foreground odd bytes nonzero. Then a blend job with QUAD set
   * - ``quad_config_errors``, ``stream_quad_config_errors``
     - KERNELS with QUAD set and ``KVALID`` 0, 1 or 2, with BLEND clear and
       set, ALIGN on ``ODD_BASE`` bits 0 to 2, the order SIZE, ALIGN,
       KERNELS with both odd checks failing, no bus traffic after a failed
       check, and plain and blend jobs with QUAD clear, ``KVALID.ODD`` clear
       and ``ODD_BASE`` misaligned, which must end with DONE
   * - ``quad_kload``
     - KLOAD_ODD with backpressure level 2 from ``KVALID`` 1, 0 and 3: the
       status during the load, each of the 6,400 bytes read once in
       ascending bursts under the read-master rules, ``KVALID.EVEN`` kept and
       KLOAD_DONE alone. ALIGN on ``ODD_KERNEL_BASE`` bits 0 to 2 only, KLOAD
       with ``ODD_KERNEL_BASE`` misaligned, ABORT 2, 40 and 300 edges into the
       load ignored, ``ODD_KERNEL_BASE`` written on the second edge after
       KLOAD_ODD (its old base is read, the new one would fail) and
       ``KVALID`` writes refused during the load. Then a quad and a plain job
   * - ``quad_kload_errors``
     - KLOAD_ODD with SLVERR, DECERR, an early RLAST and a missing RLAST in
       a burst between bytes 800 and 5,600, with ``KVALID.EVEN`` set and
       clear: ERROR and KLOAD_DONE, cause KERNEL_READ or PROTOCOL with the
       failing burst's address, no burst left outstanding, ``KVALID.ODD``
       clear and ``KVALID.EVEN`` as it was, then a quad START failing with
       KERNELS and no read traffic. Then a plain job on the even set alone
       and a quad job after a clean KLOAD_ODD
   * - ``quad_kload_commands``
     - KLOAD, KLOAD_ODD, START and ``KVALID`` writes refused while either
       load runs. With the read latency fixed, each load is measured and a
       second command is placed one edge before, on and one edge after its
       KLOAD_DONE edge: KLOAD_ODD after KLOAD, KLOAD after KLOAD_ODD,
       KLOAD_ODD after KLOAD_ODD, START of a quad job after KLOAD_ODD and a
       ``KVALID`` write of 0 after either load, which on the edge must leave
       only the bit of the load set. Then KLOAD and KLOAD_ODD refused in the
       fill, pass 1, pass 3 and drain of a quad job, and all three commands
       and ``KVALID`` writes refused in the stopped state
   * - ``quad_qchannel_kload``
     - a request lowered 0 to 8 cycles around a KLOAD_ODD write: decided
       before the command's edge it must be accepted and the command refused,
       on or after it denied and the load run. A request in the middle of the
       load is denied with ``o_qactive`` high, and requests lowered from 8
       cycles before the measured end of the load to 2 after are denied
   * - ``quad_qchannel_start``, ``stream_quad_qchannel_start``
     - the same sweep against the START of a quad job, which must run to DONE
       whenever the request is decided on or after the START edge
   * - ``stream_quad_window``
     - every word of both windows written with its own pattern and read back,
       strobes at the window ends, 0x3900 to 0x3FFC unmapped, every word
       from 0x5900 to 0x7FFC refused for read and write, the old 14-bit
       aliases of ten registers (0x4000 to 0x4060) landing in odd window
       words and changing no register, and both windows read back again.
       Then both sets loaded through the windows and a quad job
   * - ``stream_quad_window_busy``
     - both windows refused for read and write in every phase of a quad job
       and in the stopped state, the odd window working in the denied
       state, and sampled words of both sets unchanged afterwards

One run of each register test on the same tree gave these results.
``quad_kload_commands`` ran with its fix of this section.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Test
     - Result
   * - ``quad_registers``, ``quad_shadow``, ``quad_config_errors`` and their
       ``stream_`` twins
     - pass
   * - ``quad_kload``, ``quad_kload_errors``, ``quad_kload_commands``,
       ``quad_qchannel_kload``
     - pass
   * - ``quad_qchannel_start``, ``stream_quad_qchannel_start``,
       ``stream_quad_window``, ``stream_quad_window_busy``
     - pass
   * - ``regs_reset``, ``blend_modes``, ``collide_mode_start``,
       ``stream_collide_mode_start``
     - pass

Quad-mode collision tests
-------------------------

These tests check the odd kernel set against the jobs around it, and the
addresses that quad mode refuses, in ``dv/tb/ngb_tb_collide_quad_tests.sv``.
The tests of commands, requests and read faults on the end edges of quad jobs
and kernel loads are in ``dv/tb/ngb_tb_quad_command_tests.sv``.
They compare every byte of the image, the odd image and the map with the C
model on the kernel sets that the kernel SRAM holds at START, under the write
model that flags a byte written twice or outside the two images and the map.
The second odd set is the test set with every negative coefficient at -512,
every positive one at 511 and every centre coefficient at -512, which the block
must take as 0. ``ODD_SHIFT`` is 16, chosen so that the odd bytes of this set
stay below saturation, and a coefficient of -512 read as -512 instead of -511
changes some of them. The write channel is always ready unless a test says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``collide_quad_reload``, ``stream_collide_quad_reload``
     - a plain quad job on ``mixed_64x64`` is measured, and the odd set is
       switched between the two sets by KLOAD_ODD on the edge before, on and
       after its DONE edge, or in the stream build by odd window writes whose
       first access phase starts 10 edges before and 1 edge after it. A reload
       before that edge must be refused and one on it or later accepted. Then
       an ABORT 40 edges after ``STATUS`` first showed pass 3, with KLOAD_ODD
       on the edge that sets ABORTED, or the window written from the edge
       after it. A blend quad job is measured the same way and reloaded on its
       DONE edge (stream build 1 edge after it). The job before each reload
       must match the model on the set it started with, and the job after it
       on the new set. In the memory build the 21 counters (``CYCLES``,
       ``LOAD_WAITS`` and ``ENABLES``) must read the same before and after a
       KLOAD_ODD that follows a job, ``MODE``, ``ODD_BASE`` and
       ``ODD_SHIFT`` written during that load must take effect at the next
       START, and a reset 300 cycles into a KLOAD_ODD
       must leave ``STATUS``, ``KVALID``, ``ODD_KERNEL_BASE`` and
       ``IRQ_STATUS`` at 0, before both sets are loaded again for a plain
       quad job
   * - ``collide_quad_one_kernel``, ``stream_collide_quad_one_kernel``
     - eight jobs on ``stripes_000_64x64``, whose 16 foreground blocks all
       use one kernel, so the first block of a job needs the kernel of the
       last block of the job before. The modes are plain quad, plain quad,
       plain, plain quad, blend quad, blend, blend quad and blend quad. The
       odd set is switched after jobs 1, 3, 4 and 6 and the even set negated
       after job 7, by KLOAD and KLOAD_ODD or by the windows and ``KVALID``,
       so every quad job runs on other kernels than the quad job before it.
       The test fails if the frame uses more than one kernel
   * - ``collide_quad_refused``, ``stream_collide_quad_refused``
     - a write to 0x5900, a read of 0x7FFC, and a read and a write at another
       address of the refused range, each answered with PSLVERR and no wait
       state when idle, in every phase of a plain job with QUAD clear and of
       a blend quad job on ``mixed_64x64`` at backpressure level 1, during
       KLOAD_ODD in the memory build, in the stopped state and in the denied
       state. In both builds during the jobs and in the stopped state, and
       in the memory build also when idle and during KLOAD_ODD, a read and a
       write of each kernel window must be refused the same way. In the stream build
       sampled words of both windows must be unchanged afterwards and
       ``o_qactive`` must rise for an odd window write from idle. Then a
       plain quad job
   * - ``stream_collide_quad_window_request``
     - an odd window write set up 4 cycles after a fork, with a Q-channel
       request lowered 0 to 11 cycles after the fork. A request decided on
       or before the edge that ends the setup phase must be accepted and the
       write refused, one decided in the access phase denied and the write
       carried out, and one decided after the transfer accepted with the
       write carried out. The decision edge is the edge before the one at
       which ``o_qacceptn`` or ``o_qdeny`` is seen to change, as in the other
       Q-channel sweeps. The word is read back after each request. The test
       fails unless one request is decided before the access phase and one
       in it. Then a plain quad job
   * - ``collide_quad_kvalid_failed``
     - with ``KVALID`` 3 and the read latency fixed, a KLOAD_ODD whose beat
       at byte 3,200 returns SLVERR is measured, and ``KVALID`` is written
       with 3 and with 0 on the edge before, on and after the edge that sets
       KLOAD_DONE and ERROR. The write before must be refused and leave
       ``KVALID`` 1, and a write on or after that edge must be carried out
       and set both bits as written. Each load must end with ERROR,
       KLOAD_DONE and cause KERNEL_READ on the measured edge. Then a clean
       KLOAD_ODD and a plain quad job
   * - ``collide_quad_qchannel_end``, ``stream_collide_quad_qchannel_end``
     - a plain quad job, the same job aborted 40 edges after ``STATUS``
       first showed pass 3, and a blend quad job on ``mixed_64x64`` are
       measured. In each, a Q-channel request is lowered for each edge from 8
       edges before to 2 edges after the edge that sets DONE or ABORTED, one
       job per edge, and every request must be denied. The decision edge is
       found as in the other Q-channel sweeps, and the test fails unless
       requests are decided on the edge before, on and after the end edge.
       Each job must end on its measured edge and match the model. A last
       request with the status cleared must be accepted, then a blend quad
       job
   * - ``collide_quad_error_edge``, ``stream_collide_quad_error_edge``
     - the odd set is switched by KLOAD_ODD, or in the stream build by odd
       window writes whose first access cycle ends on the edge named, on the
       edge that sets ERROR two edges after a START with width 48 and on the
       edge after it, on that edge of a quad START with ``KVALID.ODD``
       clear, and on the edges before, on and after the edge that sets ERROR
       in a quad job whose first odd image burst gets SLVERR. A reload
       before that edge must be refused and one on it or later accepted. The
       log must hold the cause of the job, the job with the failing write
       must match the model on the set it started with, and the next quad
       job must match it on the set now in the SRAM
   * - ``collide_quad_kload_status``
     - with the read latency fixed, a KLOAD_ODD and one whose burst with
       byte 3,200 gets SLVERR are measured. ``STATUS`` is read from 2 edges
       before to 2 edges after the edge that sets KLOAD_DONE with
       ``IRQ_STATUS`` read two edges later, and ``IRQ_STATUS`` is read alone
       on the same edges. ``KLOAD_BUSY`` and PHASE 10 must read low from the
       end edge on, KLOAD_DONE, and ERROR for the failing load, from the
       edge after it, and every ``IRQ_STATUS`` read after a ``STATUS`` read
       with ``KLOAD_BUSY`` low must show them. ``KVALID_ODD`` must read 0
       up to the end edge and as the outcome after it
   * - ``collide_quad_kvalid_edges``
     - the same loads by KLOAD_ODD and by KLOAD, successful and failing, from
       each of the four ``KVALID`` values. ``KVALID`` is read on the first
       edge that an access can reach after the command, two edges after it,
       and on the edge before, on and after the edge that sets KLOAD_DONE.
       The bit of the load must read clear from the first read to the end
       edge and set after it only when the load succeeded, and the other bit
       must keep its value throughout. A bit cleared one edge after the
       accepting edge would read the same, because no APB access can end on
       that edge
   * - ``collide_quad_kernel_bases``
     - ``KERNEL_BASE`` is written 2 and 300 edges after a KLOAD_ODD, and
       ``ODD_KERNEL_BASE`` as long after a KLOAD, each to a base 1 MB away.
       The running load must read all of its set from its own base, with
       every other address refused by the read model, and the register must
       read back the new value. The other set is then loaded from the new
       base, and a plain quad job must match the model on both new sets
   * - ``collide_quad_kload_align``
     - KLOAD_ODD with ``ODD_KERNEL_BASE`` bit 2 set, from ``KVALID`` 3 and 2,
       with the log empty and with SIZE already in it. ``ERR_CAUSE`` is read
       or cleared, or ``IRQ_STATUS`` or ``STATUS`` read, 2, 3 or 4 edges after
       the command. ERROR and KLOAD_DONE must be set two edges after the
       command, a read on that edge must show the old log and
       ``IRQ_STATUS`` 0, a clear on it must leave ALIGN stored, and the log
       must match the error log rules. ``KVALID.EVEN`` must keep its value
       and no read burst may be issued. Then a plain quad job
   * - ``collide_quad_kload_faults``
     - KLOAD_ODD with an R beat that arrives with no burst outstanding, with
       OKAY and with SLVERR, and the log read or cleared 0 to 5 edges after
       that beat. It must be logged once as PROTOCOL at address 0 on the
       second edge after the beat, without ``OVERFLOW``. Then two failing
       beats of one burst 8 edges apart, and a failing last beat of one
       burst with a failing first beat of the next 1 or 3 edges later, with
       the log read or cleared on each edge up to 4 edges after the second.
       Beats of one burst must never show ``OVERFLOW``, and the beat of the
       next burst must show it from the read on the edge after its logging
       edge. ``KVALID.EVEN`` must keep its value. Then a plain quad job

One run of each test with ``bash dv/tb/run_top.sh -j 2``, on a machine loaded
with layouts and other builds, gave the results below. The times are the
simulator's CPU time, 55 s for the eight tests, and the wall time of that
run. ``collide_quad_kvalid_failed`` ran alone after the others. Seeds 2 to 5
of the six tests other than ``stream_collide_quad_window_request`` and
``collide_quad_kvalid_failed`` passed too, on the tree before those two were
added.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Result
     - CPU time
     - Wall time
   * - ``collide_quad_reload``
     - pass
     - 14.5 s
     - 31 s
   * - ``stream_collide_quad_reload``
     - pass
     - 13.1 s
     - 23 s
   * - ``collide_quad_one_kernel``
     - pass
     - 6.8 s
     - 14 s
   * - ``stream_collide_quad_one_kernel``
     - pass
     - 9.6 s
     - 16 s
   * - ``collide_quad_refused``
     - pass
     - 3.4 s
     - 7 s
   * - ``stream_collide_quad_refused``
     - pass
     - 4.2 s
     - 5 s
   * - ``stream_collide_quad_window_request``
     - pass. Requests decided on the edge that ends the setup phase and on
       the edge after it were accepted and denied as required
     - 2.0 s
     - 3 s
   * - ``collide_quad_kvalid_failed``
     - pass. The failed load ended 473 edges after KLOAD_ODD every time
     - 1.3 s
     - 2 s

The nine quad-mode command tests were run with seed 1 only, one at a time
with ``dv/tb/run_top.sh -j 1`` on the same loaded machine, and gave the results
below. The times are the simulator's CPU time and the runner's time of each
run.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Result
     - CPU time
     - Wall time
   * - ``collide_quad_qchannel_end``
     - pass. Requests were decided from 6 edges before to 4 edges after the
       end edge, 2 edges after the edge that first took the request low, and
       all were denied
     - 48.1 s
     - 48 s
   * - ``stream_collide_quad_qchannel_end``
     - pass, with the same decision edges
     - 56.5 s
     - 57 s
   * - ``collide_quad_error_edge``
     - pass. The job with the failing odd write set ERROR 4,586 edges after
       START
     - 9.7 s
     - 9 s
   * - ``stream_collide_quad_error_edge``
     - pass. The job with the failing odd write set ERROR 6,119 edges after
       START
     - 15.5 s
     - 16 s
   * - ``collide_quad_kload_status``
     - pass. The loads set KLOAD_DONE 810 and 473 edges after KLOAD_ODD
     - 2.8 s
     - 3 s
   * - ``collide_quad_kvalid_edges``
     - pass
     - 5.4 s
     - 6 s
   * - ``collide_quad_kernel_bases``
     - pass
     - 4.8 s
     - 5 s
   * - ``collide_quad_kload_align``
     - pass
     - 1.7 s
     - 2 s
   * - ``collide_quad_kload_faults``
     - pass. The stray beat was logged on the second edge after it, and ERROR
       came 21 edges after it
     - 2.0 s
     - 2 s

Thin-mode tests
---------------

Every thin test compares both bit images byte for byte with the C model's
thin job, and the enhanced image, the odd image and the map both with the
model's thin job and with the model's job with THIN clear, under the write
model that flags a byte written twice or outside the images, the map and the
two bit images, and fails on any byte of them left unwritten. After each
job it reads ``MODE`` back and checks ``THIN_STATUS`` against the model's
ITERATIONS and CONVERGED. The pass 4 check takes the model's pass count
``P`` and, with the write channel always ready, fails when the pass 4
counter (0x0A4) exceeds ``P * (H * (ceil(W / 64) + 1) + 32) + W``, when the
last binary-image beat comes later than one pass bound plus ``W`` after
pass 4 begins, or when the skeleton beats span more than one pass bound.
The passes between the first and the last are checked through the counter
only. ``THRESHOLD`` is 128, ``POLARITY`` 0 and ``MAX_ITER`` 15 unless a test
says otherwise. A block-mask job sets ``OUT_SHIFT`` 31 and ``THRESHOLD``
200, so that every foreground pixel is ridge and the binary image is the
foreground block mask. ``dv/py/ngb_thin_agreement.py`` compares the C
model's thinning with the NumPy reference ``dv/py/ngb_thin_reference.py``
bit for bit on the synthetic prints and reports its agreement with
scikit-image's ``skeletonize(method='zhang')``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Thin test
     - What it checks
   * - ``thin_job_64x64``, ``thin_job_80x80``, ``thin_job_144x64`` and
       their ``stream_`` twins
     - on ``mixed_64x64``, ``mixed_80x80`` and ``mixed_144x64``, a job with
       THIN clear, then with THIN set, in plain, blend, quad and blend quad
       mode, write channel always ready. The THIN-clear job must leave
       ``THIN_STATUS`` as it was and read 0 at 0x0A4 and 0x0F0. The thin
       job must take the pass 3 cycles of the THIN-clear job and meet the
       pass 4 check. Together they give the bit-exact skeletons at W 64, 80,
       144 and 256 of review finding 22
   * - ``thin_job_256x400``, ``stream_thin_job_256x400``
     - the same on ``mixed_256x400`` in plain, blend and quad mode, and in
       the stream build in plain mode only, to save time
   * - ``thin_settings``, ``stream_thin_settings``
     - ``THIN_CTRL`` reads 0x000F01FF after a write of all ones. On
       ``mixed_64x64`` at backpressure level 1, POLARITY 0 and 1 at
       THRESHOLD 128, 0 and 255, then ``MAX_ITER`` 0, 1 and 15 (the model
       must give 2 passes and CONVERGED 0 at 0), then an all-background
       frame, ``flat_64x64``
   * - ``thin_edges``, ``stream_thin_edges``
     - block-mask jobs on ``thin_words_144x128``, whose two foreground
       rectangles end on bit 63 of a word and begin on bit 0 of the next and
       touch all four frame edges, at ``MAX_ITER`` 1 with QUAD clear and 2
       with QUAD set, write channel always ready. The model must remove
       pixels at bit 0 inside the row, at bit 63 and on each frame edge, or
       the test fails. Then a blend job on ``mixed_144x64`` at backpressure
       level 2
   * - ``thin_blob``, ``stream_thin_blob``
     - block-mask jobs on ``stripes_000_64x64`` (a 64 x 64 square) and
       ``thin_words_144x128`` that 15 iterations do not thin: the model must
       give ITERATIONS 15 and CONVERGED 0, and the pass 4 check holds at 31
       passes
   * - ``thin_pass4_80x80``, ``stream_thin_pass4_80x80``,
       ``thin_budget_256x400``
     - review finding 21: on ``mixed_80x80`` or ``allfg_256x400``, the
       write channel always ready, ``MAX_ITER`` 0, 1 and 15 and a
       block-mask job at 15 (31 passes), with QUAD clear and set, each with
       the pass 4 check
   * - ``thin_budget_whorl``
     - ``whorl_256x400`` at ``MAX_ITER`` 15, write channel always ready. The
       line ``thin budget NAME: ...`` gives the iterations, passes, pass 4
       cycles against their bound and the job time

One run of each thin test with ``bash dv/tb/run_top.sh -j 2`` on the
integrated RTL gave the results below. Every thin job's pass 3 took exactly
the cycles of the job with THIN clear, and pass 4 averaged ``H * ceil(W /
64)`` plus 6 to 16 cycles a pass with the write channel always ready.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Thin test
     - Result
   * - ``thin_job_64x64``, ``stream_thin_job_64x64``
     - pass. Pass 4 635 cycles in 9 passes against 1,504 in every mode
   * - ``thin_job_80x80``, ``stream_thin_job_80x80``
     - pass. Pass 4 1,842 or 1,843 cycles in 11 passes against 3,072
   * - ``thin_job_144x64``, ``stream_thin_job_144x64``
     - pass. Pass 4 1,823 cycles in 9 passes against 2,736
   * - ``thin_job_256x400``, ``stream_thin_job_256x400``
     - pass. Pass 4 17,748 cycles (17,773 in quad mode) in 11 passes against
       22,608
   * - ``thin_settings``, ``stream_thin_settings``
     - pass. THRESHOLD 0 with POLARITY 0 and 255 with POLARITY 1 give an
       empty binary image, converged after 1 iteration in 3 passes
   * - ``thin_edges``, ``stream_thin_edges``
     - pass. At ``MAX_ITER`` 1 the model removes 129 pixels at bit 0 of a
       word (65 inside the row), 65 at bit 63 and 64 to 80 on each frame
       edge
   * - ``thin_blob``, ``stream_thin_blob``
     - pass. ITERATIONS 15, CONVERGED 0, 31 passes in 2,175 cycles against
       5,024 (64 x 64) and 12,219 against 17,008 (144 x 128)
   * - ``thin_pass4_80x80``, ``stream_thin_pass4_80x80``
     - pass. 339, 506, 1,842 and 5,182 cycles in 2, 3, 11 and 31 passes
       against 624, 896, 3,072 and 8,512, one cycle more with QUAD set
   * - ``thin_budget_256x400``
     - pass. On ``allfg_256x400`` 3,231, 4,844, 14,522 and 50,008 cycles in
       2, 3, 9 and 31 passes against 4,320, 6,352, 18,544 and 63,248, and 25
       cycles more with QUAD set. 3 iterations converge at ``MAX_ITER`` 15
   * - ``thin_budget_whorl``
     - pass. 5 iterations, 13 passes, pass 4 20,974 cycles against 26,672,
       job 221,301 cycles, job minus fill 208,495

``dv/py/ngb_thin_agreement.py`` passes on all 23 synthetic prints with
THRESHOLD 128, POLARITY 0 and ``MAX_ITER`` 15: the C model's binary image,
skeleton and status equal the NumPy reference's, and the NumPy subiterations
equal a pixel-by-pixel version of the rule on 12 random frames. Against
scikit-image 0.26 the skeletons agree on 98.69% of all pixels and on 87.15%
of the ridge pixels (those ridge in both over those ridge in either), from
63.6% on stripes at 45 degrees to 98.1% on ``nopeaks_128x128``. scikit-image's
variant removes the corner pixels of the 4-connected staircases that the
specified rule keeps on diagonal ridges (306 such pixels against 0 on the
45-degree stripes), so its skeletons have about 8% fewer ridge pixels.

Thin-mode collision and random tests
------------------------------------

These tests stop thin jobs in pass 3 and pass 4 and check ``THIN_STATUS``
across jobs, in ``dv/tb/ngb_tb_thin_collide_tests.sv``, and mix thin jobs
with the other modes in ``dv/tb/ngb_tb_random_thin.sv``. Every job is
compared with the C model as in the thin tests, a stopped one only where it
wrote, under the write model that fails any AW issued more than one edge
after a failing response or 4 edges after an ABORT, and a stopped job must
leave no burst without its data or response. A test that aims at a pass
first measures the job with the write channel always ready. It reads the
job, pass 3, drain and pass 4 counters and the model's pass count, and takes
the edge that ends pass 4 as the START edge plus the job count minus the
drain count. To stop the job in a pass it waits for ``STATUS.PHASE`` 11,
reads the pass 4 counter and writes on the edge that puts the counter at the
middle of that pass, taking the passes as equally long. It then checks from
the bit-image bytes written that the stop was in that pass: in the first
pass (or pass A) part of the binary image and no skeleton, in a middle pass
the whole binary image and no skeleton, in the read-out pass (or pass B) the
whole binary image and part of the skeleton. ``THRESHOLD`` is 128,
``POLARITY`` 0 and ``MAX_ITER`` 15 unless a test says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``thin_write_slverr``, ``thin_write_decerr`` and their ``stream_``
       twins
     - on ``mixed_144x64`` at backpressure level 1 with write responses 10
       to 40 cycles late, the error on the second beat of row 3 of the
       binary image, then of the skeleton, then of the enhanced image in
       pass 3. Each job must end with ERROR, cause WRITE and the burst
       address in ``ERR_ADDR``, ``THIN_STATUS`` 0 and the bytes written
       correct. After a binary-image error no skeleton byte may be written,
       before a skeleton error the whole binary image must be, and after the
       image error pass 4 must not start (counter 0x0A4 at 0, no bit-image
       byte). Then a clean thin job
   * - ``thin_abort_pass3`` and its twin
     - on ``mixed_80x80`` at backpressure level 1, an ABORT in pass 3 once a
       write is in flight, of a plain and of a blend quad thin job. The job
       must end ABORTED with ``THIN_STATUS`` 0, no bit-image byte, the pass
       4 counter at 0 and the thin enable count (0x0F0) equal to the pass 3
       count. Then a clean blend quad thin job
   * - ``thin_abort_pass4`` and its twin
     - on ``mixed_80x80``, write channel always ready, an ABORT in the
       first, a middle and the read-out pass at ``MAX_ITER`` 15 (11 passes
       in the model), and in read passes A and B at ``MAX_ITER`` 0. Each job
       must end ABORTED with ``THIN_STATUS`` 0, the pass 4 counter within one
       of the aimed cycle and the thin enable count equal to pass 3 plus
       pass 4 plus the first abort drain cycle. Then an ABORT on each edge
       from ``E - 2`` to ``E + 2``, ``E`` the edge that writes
       ``THIN_STATUS``, and on ``E - 1`` and ``E`` at ``MAX_ITER`` 0. Before
       ``E`` the job must leave ``THIN_STATUS`` at 0, the pass 4 counter
       stopped ``E + 1 - a`` short of the measured count for an ABORT on
       edge ``a``, and the enable count with the abort drain cycle. On ``E``
       and later ``THIN_STATUS`` must hold the model's result and the enable
       count leave out the abort drain
   * - ``thin_reset_pass4`` and its twin
     - on ``mixed_80x80``, write channel always ready, a reset of 4 cycles
       in the first, a middle and the read-out pass, an ID read whose setup
       phase is in the first cycle after reset (no wait state, ``NGB3``),
       then ``STATUS``, ``IRQ_STATUS``, ``MODE``, ``THIN_CTRL``,
       ``BIN_BASE``, ``SKEL_BASE``, ``THIN_STATUS`` and the counters at
       0x0A4 and 0x0F0 at 0 and no AW or W for 100 cycles. After each reset
       both kernel sets are loaded again and a clean thin job runs. Last, a
       reset in pass 3 of a plain job after a thin job clears the
       ``THIN_STATUS`` that the plain job kept
   * - ``thin_qchannel`` and its twin
     - on ``mixed_80x80``, write channel always ready, a Q-channel request
       in the first, a middle and the read-out pass, then requests lowered
       6, 4, 2 and 0 edges before the edge that ends pass 4. Every request
       must be denied, and every job must end with DONE on the measured edge,
       bit exact, with the model's ``THIN_STATUS``. Then a request after the
       jobs must be accepted
   * - ``thin_modes`` and its twin
     - nine jobs back to back on ``mixed_64x64`` at backpressure level 1:
       thin plain, plain, thin blend (``MAX_ITER`` 1, POLARITY 1, THRESHOLD
       140), plain quad, thin quad (``MAX_ITER`` 0, THRESHOLD 110), blend,
       thin blend quad (``MAX_ITER`` 2), plain, thin plain. After each job
       ``MODE`` must read back its value and ``THIN_STATUS`` the model's
       result of the last thin job, and after a THIN-clear job the counters
       at 0x0A4 and 0x0F0 must read 0
   * - ``thin_status_stops`` and its twin
     - review finding 23, on ``mixed_80x80``, write channel always ready. A
       thin job that completes, then thin jobs aborted in pass 3, with
       SLVERR on row 3 of the binary image and of the skeleton, each
       followed by a thin job that completes. Each stopped job must leave
       ``THIN_STATUS`` at 0. SLVERR on the last skeleton burst must end the
       job with ERROR and every bit-image byte written, and leave the
       model's result, because that response comes after ``THIN_STATUS`` is
       written. A thin START with ``SKEL_BASE`` 4 bytes off must end with
       ALIGN at address 0 and clear ``THIN_STATUS``. A plain job aborted in
       pass 3 and one with SLVERR must keep the result of the thin job before
   * - ``random_thin@1``, ``random_thin@2``, ``random_thin_stream@1``,
       ``random_thin_stream@2``
     - 12 jobs in the memory build and 8 in the stream build, at least one
       thin job in each combination of BLEND and QUAD, about a fifth with
       THIN clear, mostly 64 to 144 pixels wide and 64 to 128 high, on the
       frames of ``random_blend``. ``THRESHOLD`` is near ``OUT_OFFSET`` or
       anywhere, ``MAX_ITER`` 0, 1, 2, 15 or between, and the bit images
       are placed in free slots near page ends or right after the map or the
       binary image. A thin job runs under random backpressure with the long
       stalls, register rewrites and Q-channel requests of ``random_jobs``,
       or with AW, W or B stalled again and again while ``STATUS`` shows pass
       4, or aborted at a random cycle of pass 4, or with one failing write
       beat of the binary image, the skeleton or the image. A job that ends
       DONE must be bit exact with the model's ``THIN_STATUS``, its pass 4
       counter nonzero and its thin enable count the sum of pass 3 and pass
       4. A stopped thin job may leave ``THIN_STATUS`` at 0 or at the model's
       result, because the test does not time the stop against ``E``. A job
       with THIN clear must keep the last ``THIN_STATUS`` and read 0 at
       0x0A4 and 0x0F0. The run fails without a thin job in every mode, one
       with pass 4 stalled and one with a bit-image error

One run of each test with ``bash dv/tb/run_top.sh -j 2`` on the integrated
thin-mode RTL gave the results below. The wall times are those of the runner,
two runs at a time. The coverage files of these runs hit every bin of
``cover_thin``, ``cover_thin_result``, ``cover_thin_removal``,
``cover_thin_stall``, ``cover_thin_error``, ``cover_thin_qchannel`` and
``cover_abort.cp_phase`` pass4, and no run printed a ``cover ports`` line, so
the port monitor's own thinning of every complete binary image equalled the
skeleton written beside it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Result
   * - ``thin_write_slverr``, ``thin_write_decerr``, ``thin_abort_pass3``,
       ``thin_reset_pass4``, ``thin_qchannel``, ``thin_modes``,
       ``thin_status_stops`` and their ``stream_`` twins
     - pass, in 6 to 16 s each
   * - ``thin_abort_pass4``, ``stream_thin_abort_pass4``
     - pass, in 15 s and 17 s. On ``mixed_80x80`` pass 4 took 1,842 cycles
       in 11 passes and ended 14,485 edges after START. The ABORTs aimed at
       pass 4 cycles 83, 921 and 1,758 stopped the counter one cycle later
       and left 568 of 1,280 binary-image bytes, the whole binary image, and
       the whole binary image with 672 skeleton bytes. At ``MAX_ITER`` 0 pass
       4 took 339 cycles
   * - ``random_thin@1``, ``random_thin@2``, ``random_thin_stream@1``,
       ``random_thin_stream@2``
     - pass, in 42 s, 37 s, 19 s and 21 s. ``random_thin@1`` first failed in
       round 2, a 64 x 112 thin job after a 256 x 224 thin job that ended
       with ERROR on an enhanced-image write in pass 3: the thinning unit's
       clock was closed in the abort drain, so its binarizer kept the column
       of the stopped job and its assertion (column past the row end)
       stopped the simulation. The sequencer now opens that clock in the
       first abort drain cycle

Unreachable points
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reason
   * - ``cover_kernel.cp_transform`` 4 to 7 and their crosses with the action
     - The bin table of Kernel of a block maps every orientation bin to
       transforms 0 to 3. Transforms 4 to 7 are reached only by the kernel
       bank's unit test.
   * - ``cover_abort.cp_phase.check``
     - The check phase lasts one cycle. An APB access takes at least two
       cycles, so an ABORT cannot be accepted in the cycle after a START.
   * - ``cover_blend_edge.cp_before_background.kernels_4``
     - The horizontal and diagonal terms of the last column step before a
       background block name that block's column. The horizontal one is the
       background block itself and takes the own kernel, so at most 3
       distinct kernels remain. ``cp_beside_background`` covers a 4-kernel
       step one half-block before the edge instead.
