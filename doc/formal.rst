Formal proofs
=============

Six units carry SymbiYosys proofs: the write master ``ngb_wdma``, the kernel
bank ``ngb_kbank``, the sequencer ``ngb_ctl``, the Gabor filter ``ngb_gabor``,
its blend weight stage ``ngb_gabor_blend`` and the thinning unit ``ngb_thin``
with its decision logic ``ngb_thin_decide``. The kernel bank and the Gabor
filter also share a proof split in two halves, one per unit, that shows that
each blend-mode tree pass reads a coefficient file loaded for its kernel, in
the half of its own pass, even or odd, and that every claim on a file is
released on time. Each proof wraps its unit in a small harness in
``formal/``. The harness plays the units around it, keeps a few helper
registers and states every property as a one-expression assertion,
because Yosys takes neither implications nor sequences. The same harness, read
without ``FORMAL``, states the same properties as concurrent assertions for
Verilator, and a short random testbench runs them.

All proofs are unbounded. They use k-induction in SymbiYosys prove mode with
the smtbmc engine, and the Gabor filter's order is proved a second time with
the abc pdr engine. The Gabor filter is proved in plain mode and in blend mode.
The Gabor, blend, tag and thinning harnesses also have cover tasks, bounded
searches from reset that must reach each of their cover points. Two bounded
tasks of the write master search a narrowed environment for the deliberate
test bugs of its odd image, and one of the thinning unit does the same for
pass 4. Each must find no trace on the design. A proof that neither passes
nor fails within its time limit counts as a failure.

Running the proofs
------------------

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``make formal``
     - runs ``formal/run_formal.sh``, every proof
   * - ``formal/run_formal.sh NAME ...``
     - runs the named proofs only
   * - ``formal/run_sva.sh``
     - builds each harness with its testbench in Verilator and runs it
   * - ``formal/run_sva.sh NAME ...``
     - runs the named harnesses only
   * - ``formal/run_mutants.sh``
     - runs proofs on copies of the RTL with deliberate test bugs
   * - ``formal/run_mutants.sh NAME ...``
     - runs the named bugs only

Each script fails when names are given and none of them matches.

``run_formal.sh`` prints the time limit of each proof and how it was found,
then one line per proof with the engine, mode, induction depth and run time,
then ``N passed, N failed``. A proof ends as PASS, as FAIL with the failing
assertion when a counterexample is found, or as FAIL marked UNDECIDED when the
induction step fails or the time limit runs out. Any failure gives a non-zero
exit status, except for proofs that you name in ``FORMAL_KNOWN_ISSUES``, which
still print FAIL. Logs and counterexample traces are in ``build/formal/NAME``.

The time limit is wall-clock time, so it scales with the cores that the run
may use, as ``nproc`` counts them (``taskset`` lowers the count). The
variables below set it.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``FORMAL_BASE_TIMEOUT``
     - 330
     - limit of one proof, in seconds, on a machine with 8 cores or more. With
       fewer cores the limit is multiplied by 8/cores and rounded up, so 2
       cores give four times the limit.
   * - ``FORMAL_LIMIT_FACTOR``
     - 1, 3 in ``.ci/run``
     - multiplies the limit. ``.ci/run`` sets 3 because the proofs share the
       cores with the other targets.
   * - ``FORMAL_TIMEOUT``
     - unset
     - limit of one proof, in seconds, used as it is in place of the two
       above
   * - ``FORMAL_JOBS``
     - half the cores
     - proofs run side by side

A setting that is not a positive whole number fails the run.

The tools are ``sby`` with ``yosys`` (``read_slang``), ``yosys-smtbmc``,
``yosys-abc``, ``yosys-witness`` and the solvers ``bitwuzla`` and
``yices-smt2``.

Results
-------

Measured by ``formal/run_formal.sh``, the script behind ``make formal``, on the
shared build machine. Times vary with the load of the machine. The ``kbank``,
``kbank_tag`` and ``kbank_tag_cover`` rows come from ``FORMAL_JOBS=1
FORMAL_TIMEOUT=900 formal/run_formal.sh kbank kbank_tag kbank_tag_cover``,
run beside other jobs with a load average near 18 after the odd halves of the
coefficient files were added. The blend and Gabor rows come
from ``FORMAL_JOBS=1 formal/run_formal.sh blend_weight blend_cover gabor_order
gabor_order_pdr gabor_cover gabor_blend gabor_blend_cover``, run on its own
beside other jobs with a load average near 9, which took 135 s in all. The
whole ``make formal`` was not run again after the blend rows were added. They
add 45 s of proof time, run beside the other proofs. The four tag rows come
from ``FORMAL_JOBS=1 nice -n 10 formal/run_formal.sh kbank_tag kbank_tag_cover
gabor_tag gabor_tag_cover``, run on its own beside other jobs with a load
average near 5 after the foreground, count and release properties were added
to ``gabor_tag``, which took 160 s in all. They add that much proof time, most
of it ``gabor_tag_cover``, and ``make formal`` was not run again after they
were added. An earlier run of the same two filter tasks, with a load average
near 9, took 10 s and 136 s. The ``blend_weight``, ``blend_cover``,
``gabor_blend``, ``kbank_tag``, ``kbank_tag_cover`` and ``gabor_tag`` rows were
measured again with ``FORMAL_JOBS=1 FORMAL_TIMEOUT=990 nice -n 5
formal/run_formal.sh`` on those names, run beside other jobs with a load
average near 25, after the odd sums of quad mode and the planner's background
counts were added. ``blend_weight`` and ``gabor_tag_cover`` come from a later
run of the same command on those two names, with a load average near 20,
after the written-row-sum property was added and the cover task left out the
helpers. The other rows were not run again then. The write-master rows were
measured again after the bit images were added, on a machine shared with
other jobs. ``wdma_address``, ``wdma_write`` and ``wdma_data_bits`` come from
``nice -n 10 sby -f wdma.sby TASK``, two at a time. The other seven come from
``FORMAL_JOBS=2 FORMAL_TIMEOUT=990 nice -n 10 formal/run_formal.sh`` with
their names. ``run_formal.sh`` runs the two quad tasks as
``wdma_data_quad_even`` and ``wdma_data_quad_odd``. The ``gabor_tag``,
``gabor_tag_cover``, ``kbank`` and ``blend_weight`` rows were measured again after the half property and a free
quad mode were added to the filter half of the tag proof, each beside other
jobs with a load average near 20. ``gabor_tag`` comes from
``FORMAL_TIMEOUT=1500 nice -n 5 formal/run_formal.sh gabor_tag``,
``gabor_tag_cover`` from the same command with ``FORMAL_TIMEOUT=1800``, and
the other two from ``FORMAL_JOBS=1 FORMAL_TIMEOUT=990 nice -n 5
formal/run_formal.sh kbank blend_weight``. The seven Gabor filter rows,
``gabor_order`` to ``gabor_tag_cover``, come from a later run of
``FORMAL_JOBS=2 FORMAL_TIMEOUT=1800 nice -n 5 formal/run_formal.sh`` on those
names, beside other jobs with a load average near 15 to 19, after the harness
testbenches shared their odd credit model. ``gabor_tag_cover`` took 801 s,
inside the 990 s limit of ``.ci/run`` on 8 cores but past the default limit
of 330 s. An
earlier run of it, before the harness took quad mode in reset as well, took
1,201 s. The whole ``make formal`` was not run again. The rows
``wdma_quad_data_bmc`` and ``wdma_quad_credit_bmc`` come from
``FORMAL_TIMEOUT=990 formal/run_formal.sh`` with their names, side by side,
beside two layouts and other jobs, after the write master's output mux was
folded. The ``kbank``, ``kbank_tag`` and ``kbank_tag_cover`` rows were
measured again with ``FORMAL_JOBS=1 FORMAL_TIMEOUT=990 nice -n 15
formal/run_formal.sh kbank kbank_tag kbank_tag_cover``, beside two layouts,
after the coefficient files took their halves from a staging register
through clock gates. The four thinning rows come from ``FORMAL_JOBS=1 nice
-n 10 formal/run_formal.sh thin_decide thin_bank thin_bank_bmc
thin_bank_cover``, beside other jobs with a load average near 3, which took
39 s in all.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Shows
     - Engine
     - Induction depth
     - Time
     - Result
   * - ``wdma_address``
     - ``ngb_wdma``
     - every address burst stays inside one of the two images, the two bit
       images or the map, and no beat is covered by two bursts
     - smtbmc bitwuzla
     - 3
     - 119 s
     - PASS
   * - ``wdma_write``
     - ``ngb_wdma``
     - the chosen byte is written at most once, never outside the images, the
       bit images and the map, and always by the end of a job without error or
       abort
     - smtbmc bitwuzla
     - 3
     - 113 s
     - PASS
   * - ``wdma_data_even``
     - ``ngb_wdma``
     - a chosen byte of an even row of the enhanced image is written with the
       byte the filter gave for it, and the even lane's credits never exceed
       the buffer
     - smtbmc bitwuzla
     - 2
     - 162 s
     - PASS
   * - ``wdma_data_odd``
     - ``ngb_wdma``
     - the same for a chosen byte of an odd row of the enhanced image
     - smtbmc bitwuzla
     - 2
     - 163 s
     - PASS
   * - ``wdma_data_quad_even``
     - ``ngb_wdma``
     - a chosen byte of an even row of the odd image is written with the byte
       of the odd lane, and the odd lane's credits never exceed the buffer
     - smtbmc bitwuzla
     - 2
     - 158 s
     - PASS
   * - ``wdma_data_quad_odd``
     - ``ngb_wdma``
     - the same for a chosen byte of an odd row of the odd image
     - smtbmc bitwuzla
     - 2
     - 158 s
     - PASS
   * - ``wdma_data_map``
     - ``ngb_wdma``
     - a chosen map byte is written with the byte of its block-map record
     - smtbmc bitwuzla
     - 2
     - 64 s
     - PASS
   * - ``wdma_data_bits``
     - ``ngb_wdma``
     - a chosen byte of the binary image or the skeleton is written with the
       byte of the word the thinning unit gave for it
     - smtbmc bitwuzla
     - 2
     - 215 s
     - PASS
   * - ``wdma_quad_data_bmc``
     - ``ngb_wdma``
     - no trace of 22 steps, in the narrowed environment of the task, breaks
       the right-data property of a chosen byte of the odd image
     - abc bmc3
     - none, bounded
     - 28 s
     - PASS
   * - ``wdma_quad_credit_bmc``
     - ``ngb_wdma``
     - no trace of 26 steps, in the same environment, lets the odd lane's
       credits and the odd bytes held pass the odd buffer
     - abc bmc3
     - none, bounded
     - 8 s
     - PASS
   * - ``kbank``
     - ``ngb_kbank``
     - in plain mode the loader never writes either half of the active
       coefficient file and the active coefficients change only after an
       advance or a change of the half select. In blend mode no half of a
       file that a step may read is written, a load takes only a file whose
       count is zero, and every read finds the tag its step was assigned in
       the even half and, in a quad job, in the odd half
     - smtbmc bitwuzla
     - 4
     - 52 s
     - PASS
   * - ``ctl_mem``
     - ``ngb_ctl``
     - the Q-channel handshake is legal, memory-attached build
     - smtbmc yices
     - 10
     - 1 s
     - PASS
   * - ``ctl_stream``
     - ``ngb_ctl``
     - the same, sensor-attached build
     - smtbmc yices
     - 10
     - 1 s
     - PASS
   * - ``ctl_csr``
     - ``ngb_ctl``
     - with the register block's command rule assumed, nothing runs while a
       request is accepted, and the sequencer's own proof assertions hold
     - smtbmc yices
     - 10
     - 1 s
     - PASS
   * - ``blend_weight``
     - ``ngb_gabor_blend``
     - each even and odd output leaves when due, in order, once per row and
       column step, with the fill byte, the odd zero or the filtered byte of
       its own row. The weights match the specification's table and add up to
       1,024, each row sum starts afresh with a step's first term and counts a
       negated odd term with a minus sign, and reset or flush clears the
       control state
     - smtbmc bitwuzla
     - 3
     - 162 s
     - PASS
   * - ``blend_cover``
     - ``ngb_gabor_blend``
     - a four-kernel output, a fill byte, a fill byte right after four
       kernels, a strip end, an output after a flush that cut a step, an odd
       byte of four kernels with a negated one and an odd zero right after
       four kernels (a bounded cover, not a proof)
     - smtbmc bitwuzla
     - cover depth 30
     - 98 s
     - PASS
   * - ``gabor_order``
     - ``ngb_gabor``
     - a strip reads only block rows that are written back, and no word is
       written back to a block row after a strip read it, at every legal
       frame size. Each column step holds the issue point two cycles
     - smtbmc yices
     - 4
     - 10 s
     - PASS
   * - ``gabor_order_pdr``
     - ``ngb_gabor``
     - the same properties with another engine
     - abc pdr
     - none, PDR finds its own invariant
     - 293 s
     - PASS
   * - ``gabor_cover``
     - ``ngb_gabor``
     - strips read, including in a 400-row frame, and the pre-pass writes
       back beside them (a bounded cover, not a proof)
     - smtbmc yices
     - cover depth 40
     - 92 s
     - PASS
   * - ``gabor_blend``
     - ``ngb_gabor``
     - the order properties in blend mode, and each column step holds the
       issue point two cycles per kernel of its half block
     - smtbmc yices
     - 4
     - 15 s
     - PASS
   * - ``gabor_blend_cover``
     - ``ngb_gabor``
     - the ``gabor_cover`` points in blend mode, a step issued and a half
       block given a file (a bounded cover, not a proof)
     - smtbmc yices
     - cover depth 40
     - 180 s
     - PASS
   * - ``kbank_tag``
     - ``ngb_kbank``
     - the bank's pool rules for a filter bound only by the filter's rules,
       and that a counted file whose valid bit was seen is not written in
       either half and holds the tag of its last assignment, in the odd half
       too in a quad job
     - smtbmc bitwuzla
     - 4
     - 5 s
     - PASS
   * - ``kbank_tag_cover``
     - ``ngb_kbank``
     - an answer while a file is held and a file claimed seven times (a
       bounded cover, not a proof)
     - smtbmc bitwuzla
     - cover depth 16
     - 19 s
     - PASS
   * - ``gabor_tag``
     - ``ngb_gabor``
     - the filter's pool rules for a bank bound only by the bank's rules, that
       the plan and the issue point agree on the foreground bit of every half
       block, that every foreground tree pass names a counted, loaded file
       whose last assignment was for its kernel's tag and reads the half of
       its own pass, even or odd, in jobs with and without quad mode, and
       that every claim on a file is counted once and released 10 cycles
       after its half block's last pass
     - smtbmc bitwuzla
     - 2
     - 282 s
     - PASS
   * - ``gabor_tag_cover``
     - ``ngb_gabor``
     - a foreground column step with an output and its first pass at the
       file select, with quad mode clear (a bounded cover, not a proof)
     - smtbmc yices
     - cover depth 58
     - 801 s
     - PASS
   * - ``thin_decide``
     - ``ngb_thin_decide``
     - each of the 64 removal bits equals the specification's per-pixel rule
       for every subiteration and every value of the three rows
     - smtbmc yices
     - 1, no state
     - 7 s
     - PASS
   * - ``thin_bank``
     - ``ngb_thin``
     - no cycle reads and writes one bank of the store, and the binarizer
       writes the store only in pass 3, at every legal frame size
     - smtbmc bitwuzla
     - 2
     - 3 s
     - PASS
   * - ``thin_bank_bmc``
     - ``ngb_thin``
     - no trace of 20 steps, with pass 4 started from reset without pass 3,
       reads and writes one bank in a cycle
     - smtbmc bitwuzla
     - none, bounded
     - 14 s
     - PASS
   * - ``thin_bank_cover``
     - ``ngb_thin``
     - a cycle of pass 4 that reads one bank and writes the other, also in a
       frame 64 pixels wide (a bounded cover, not a proof)
     - smtbmc bitwuzla
     - cover depth 16
     - 15 s
     - PASS

Write master
------------

The harness ``ngb_formal_wdma`` fixes the frame at 64 x 64 pixels, the smallest
size the specification allows, so the map has 16 records in 8 full beats and
each bit image has 64 words of 8 bytes. The image base, the odd image base, the
map base, ``BIN_BASE``, ``SKEL_BASE``, the chosen byte address, ``MODE.QUAD``
and ``MODE.THIN`` are free constants. The chosen byte may lie in the enhanced
image, in the odd image, in the binary image, in the skeleton, in the map or
anywhere else in the 4 GB space. With QUAD clear the odd image is not part of
the job, and with THIN clear neither bit image is, so a byte there counts as
outside.

The harness follows the chosen byte through a job. It finds the burst whose
address covers the chosen beat, counts bursts and beats on the data channel to
find the data beat that carries it, and captures the byte that the filter lane
of its image, the thinning unit or the block map delivered for that address.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - covered once
     - no address burst covers the chosen beat while an earlier one of the same
       job already did
   * - inside
     - every address burst lies in one row of an image, in a bit image or in
       the map
   * - written once
     - the chosen byte is written at most once per job
   * - written inside
     - a write to the chosen byte happens only when it lies in an image or a
       bit image of the job or in the map
   * - right data
     - the chosen byte is written with the captured byte
   * - written by the end
     - when busy falls after a job without error response or abort, a chosen
       byte inside the image or the map has been written
   * - data after address
     - no data beat runs ahead of the address of its burst
   * - credits
     - the credit count of each filter lane never exceeds its 512-byte buffer

The harness drives the write master as its neighbours do.

.. list-table::
   :header-rows: 1

   * - Input
     - Rule
   * - ``i_start``
     - only while the unit is idle and the previous job has ended, never with
       ``i_abort``
   * - ``i_map_start``
     - once per job, after the last image byte, not after an abort
   * - ``i_abort``
     - any cycle except a start cycle
   * - ``i_pixel_valid``, ``i_pixel``
     - bytes in the order of the unit contracts, while the lane holds at least
       2 credits at a column start, none after an abort; data is free
   * - ``i_odd_valid``, ``i_odd_pixel``
     - the same rule with the odd lane's own credits, and only in quad mode
   * - ``i_bin_valid``, ``i_bin_data``, ``i_skel_valid``, ``i_skel_data``
     - only with thinning and before an abort, the 64 binary words in order,
       then the 64 skeleton words; a word is held with its data until it is
       taken, unless the job stops; data is free; the words may come at any
       time of the job
   * - block map
     - grant free; the read data comes one cycle after a grant and is free, but
       the chosen record returns the same value on every read
   * - AXI slave
     - ``i_awready``, ``i_wready``, ``i_bresp`` and ``i_bid`` free; a response
       only for a burst whose address and last beat are through
   * - bases
     - 8-byte aligned, no two of the images (the odd image only in quad mode),
       the bit images (only with thinning) and the map share an 8-byte beat,
       none wraps past the top of the address space

The induction closes through helper invariants in the harness. They relate the
harness counters to the planners, the two burst FIFOs, the four row queues,
the credit counters of both images and the map buffer inside the write master,
and they are proved together with the properties. One of them states that
every burst waiting for the data channel names a row queue of the job, the
bit images or the map, so that with QUAD clear no state reaches the odd queues
and with THIN clear no state reaches the bit-image buffer. The two bit images
share one buffer and one planner, so their helpers count the words of both as
one sequence, the binary image first. They tie the words taken, the words given
to bursts, the beats queued for the data channel and the buffer pointers to the
planner, and they state that a new bit-image burst ends where the planner
stands. The data proof is split in six tasks, by whether the chosen byte lies in
an even or an odd row of the enhanced image, an even or an odd row of the odd
image, a bit image or the map, so that each run stays inside its time limit. The
deliberate test bugs of the bit images end as induction failures rather than
traces, because a job reaches the skeleton or the end of both bit images only
after more than 64 steps. An image task proves the queue
and credit helpers of its own image only. A single task for both images per
row ran past 990 s without a verdict.

The task ``address_bmc`` of ``formal/wdma.sby``, a bounded search of 6 steps on
the ``address`` properties and helpers, serves the deliberate test bugs only.
A planner that takes a wrong base breaks the helper that ties the planners to
the bases at the start of the job, at step 3, one step past the base case of
the induction.

The tasks ``quad_data_bmc`` and ``quad_credit_bmc``, bounded searches of 22
and 26 steps with the abc bmc3 engine, serve the two odd-image data bugs only.
They narrow the environment so that a write of the odd image comes early. The
job runs in quad mode, the filter sends odd bytes only, in every cycle its
credits allow, the slave takes every address and beat at once and sends no
response, and the chosen byte lies in the odd image. The odd base stays free,
so the search may place a 4 KB page boundary inside the first row of a row
queue. The planner then cuts that row into a first burst of one beat, which is
ready after 16 bytes of the lane instead of 128.

.. list-table::
   :header-rows: 1

   * - Task
     - Checks
   * - ``quad_data_bmc``
     - the right-data property for the chosen byte of the odd image
   * - ``quad_credit_bmc``
     - the odd lane's credits never exceed the buffer, and the credits the
       lane holds plus the odd bytes that the write master holds never pass
       the 512 bytes of the odd buffer

The second property of ``quad_credit_bmc`` is stated in this task only. It
follows from the credit and queue helpers of the unbounded proofs, by
reasoning and not by a tool. Each task checks one side only, so that the
logic of the other side drops out of its model. Both read arrays as flops, so
that the replay of a trace takes seconds instead of minutes, and
``quad_data_bmc`` fills out-of-range shifts with zeros, because the AIGER
model of abc takes no x bits. The correct design passes both, in 81 s and
24 s by hand with ``sby -f wdma.sby TASK``, beside other jobs with a load
average near 16, and ``run_formal.sh`` runs both, so ``make formal`` checks
that the correct design passes them.

Kernel bank
-----------

The harness ``ngb_formal_kbank`` leaves the plain-mode inputs, the kernel load
port, the window, ``i_start``, ``i_abort``, ``i_blend``, ``i_quad`` and
``i_read_odd`` free. For the
coefficient-file pool of blend mode it plays the filter. It offers free tags
for assignment, keeps the file given to each step in one of two slots, lets a
step read its file only once the file's valid bit was seen, and releases
steps at free times. The proof reads the kernel bank with ``FORMAL`` defined,
so the one-expression assertions inside it are proved as well.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - coefficients stable (harness)
     - in plain mode ``o_coefficients`` holds its value in every cycle that
       follows a cycle without ``i_advance`` in which ``i_read_odd`` kept its
       value, from the second cycle after reset or a mode change, because the
       file and half select is registered
   * - active file never written (inside ``ngb_kbank``)
     - no plain-mode coefficient word is written into either half of the
       active file, and a plain load never targets it
   * - odd words only in quad loads (inside ``ngb_kbank``)
     - an odd kernel word arrives only in a load that started with
       ``i_quad`` set, and a load without it reads at most 10 words
   * - word only while loading (inside ``ngb_kbank``)
     - coefficient words arrive only while the loader reads
   * - no load into a counted file (inside ``ngb_kbank``)
     - a load takes only a file whose count is zero
   * - no write to a counted file (inside ``ngb_kbank``)
     - a file whose count is not zero is written only by the load that took
       it, while its valid bit is still clear
   * - no write to a file a step may read (harness)
     - while a job runs, no coefficient word is written into either half of
       a file that a step holds after seeing its valid bit
   * - read finds the assigned tag (harness)
     - when a step reads its file, the file's tag and the tag of the load
       that last wrote the file's even half both equal the tag the step was
       assigned
   * - odd half of the assigned tag (harness)
     - in a quad job, when a step reads its file, the tag of the load that
       last wrote the file's odd half equals the tag the step was assigned

Because an assignment that starts a load adds one to the count at once, a
file's count is not zero while it loads. The plan's property "no write to a
file whose count is not zero" is therefore proved in the two forms above: the
file being written was taken at count zero and is invalid until the load ends,
and no step that may read a file sees it written.

The harness drives the bank as the sequencer does, or more freely.

.. list-table::
   :header-rows: 1

   * - Input
     - Rule
   * - ``i_start``, ``i_abort``
     - any cycle, never both together
   * - ``i_blend``, ``i_quad``
     - change only in a cycle with ``i_start`` or ``i_abort``
   * - ``i_read_odd``
     - free in every cycle
   * - pool ports
     - driven by the harness between a start and an abort of a blend job:
       an assignment only with a slot free, a release only of a held slot,
       at most one per cycle, and a read only of a held file whose valid bit
       was seen. Any other cycle reads a free file of the pool
   * - kernel load port, window, plain kernel port
     - free in every cycle, including kernel-SRAM writes during a load

The induction closes at depth 4 through helper invariants, which are proved
with the properties: the word counters stay in step, the loader state is
legal, no tag is resident in two files, each count equals the slots that hold
its file, a held file keeps its step's tag, a readable file is not loading and
was last written under its step's tag, a valid file was last written under its
own tag in each half its job uses, a running pool load has written its tag
into the even half once its even words are in, a load ends on the edge that
writes its last half, a load keeps the blend and quad modes it started in, a
plain load targets file 0 or 1, and a plain job leaves the pool empty.

The task ``bmc`` of ``formal/kbank.sby``, a bounded search of 26 steps that
checks steps 12 to 25, serves the deliberate test bugs of the odd halves only,
so that each of them ends on a trace. It leaves out the coefficients-stable
property, the only property that reads ``o_coefficients``, so that the 13,500
bits of coefficient flops and the 1,080 bits of the staging register drop out
of the model. With them, beside other jobs with a load average near 20, one
step of the search took more than 5 minutes.

The kernel bank's staging register and the halves of its coefficient files sit
behind clock gates. The kernel-bank tasks of ``formal/kbank.sby`` and
``formal/tag.sby`` flatten the design and turn each gate into an enable on the
flops behind it (``formalff -declockgate``), as the Gabor proofs do, so that
one clock remains.

The proof reads ``formal/ngb_formal_sram_sp.sv`` in place of the RAM model. It
stores nothing and returns a free word on every cycle, because the 800 x 128
array is too large for the solver. The properties do not depend on the RAM
content, so they hold for the real RAM as well. ``read_slang`` reads the arrays
as flops, because the pool compares the count and tag of every file in one
cycle.

Sequencer
---------

The harness ``ngb_formal_ctl`` leaves every input of the sequencer free,
including ``i_qreqn_sync``. The proof removes the assumption and assertions
inside ``ngb_ctl`` for ``ctl_mem`` and ``ctl_stream``, so no input is
constrained.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - accept falls
     - ``o_qacceptn`` falls only after a cycle with ``i_qreqn_sync`` low
   * - accept rises
     - ``o_qacceptn`` rises only after a cycle with ``i_qreqn_sync`` high
   * - deny rises
     - ``o_qdeny`` rises only after a cycle with ``i_qreqn_sync`` low
   * - deny falls
     - ``o_qdeny`` falls only after a cycle with ``i_qreqn_sync`` high
   * - not both
     - ``o_qacceptn`` low and ``o_qdeny`` high never come together
   * - accept only when quiet
     - a request is accepted only in a cycle with no job or kernel load, no
       start or kernel-load command, no window access, no pending status and no
       end event or error report on its way to the register block
   * - run after reset
     - the cycle after reset shows ``o_qacceptn`` high and ``o_qdeny`` low
   * - quiet while accepted (``ctl_csr`` only)
     - while ``o_qacceptn`` is low, no job or kernel load runs

``ctl_csr`` assumes the register block's rule that START and KLOAD come only
while the sequencer is idle and not stopped, and also proves the assertions
written inside ``ngb_ctl``.

Gabor filter
------------

Pass 3 normalizes the frame in a pre-pass and filters it in strips beside it,
and both share one tile port and one write port. Strip ``s`` reads rows ``2s -
7`` to ``2s + 8``, so it may start only after the block row that holds row
``min(2s + 8, H - 1)`` is written back, and the pre-pass must never write back
to a block row that a strip has already read. ``ngb_gabor`` states both as
one-expression assertions under ``FORMAL``, and the harness
``ngb_formal_gabor`` proves them. The harness adds the write-after-read order
seen at the ports, where it tells strip reads from pre-pass reads by their
first row, and counts the block rows that strips have read on its own.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - strip reads written-back rows (inside ``ngb_gabor``)
     - a strip tile read covers only block rows that the pre-pass counts as
       written back
   * - no write-back after a strip read (inside ``ngb_gabor``)
     - a word is written back only to a block row at or past every block row
       that a strip tile of the job has read
   * - no write-back after a strip read, at the ports
     - the same, with the strip reads and their block rows taken from the tile
       port by the harness
   * - tile reads told apart
     - every tile read starts on an odd row or on a block edge, and it starts
       on an odd row exactly when the strips read
   * - count inside the frame
     - the written-back count never passes ``H / 16``
   * - step held two cycles per kernel
     - from the cycle a column step issues, the issue point holds it for
       ``2K`` cycles in all, where ``K`` is the kernel count of its half block
       in blend mode and 1 otherwise, and takes no other step meanwhile

The harness drives the filter as the engine does, or more freely.

.. list-table::
   :header-rows: 1

   * - Input
     - Rule
   * - frame size
     - free and fixed for the run, width 64 to 256 and height 64 to 400, each
       a multiple of 16. The output fields of the configuration are 0.
   * - ``i_rst_n``, ``i_abort``
     - any cycle. The run begins in reset.
   * - ``i_start``
     - only while ``o_busy`` is low, never with ``i_abort``, because the
       sequencer starts pass 3 only when every unit is idle
   * - tile port
     - every request is answered ``TILE_LATENCY`` cycles later with free data,
       as the frame buffer answers
   * - block map
     - a grant only for a waiting request, and read data one cycle after the
       grant. The data is free in every cycle, so two reads of one record may
       differ.
   * - kernel bank
     - ``i_next_ready`` and ``i_next_loaded`` free in every cycle
   * - coefficients, ``i_credit_return``
     - free in every cycle
   * - pool ports (``gabor_blend`` only)
     - ``i_assign_ready``, ``i_assign_file`` and ``i_file_valid`` free in
       every cycle. The mode bit is 1 for the whole run. The other tasks tie
       the pool off and keep the mode bit 0.

The abstractions cannot hide an order fault, for these reasons.

- Free data, records, kernel flags and credits give the filter every timing
  and every block map that the engine can give it, and more. They decide
  only which steps the strips issue, when, and which tiles the pre-pass
  visits. The properties compare row numbers of the reads and writes that
  happen, whatever the design chose, so a fault in that choice still shows.
- The multiply and add tree is built with one pair (``TREE_PAIRS=1``).
  Only its control reaches the order, through the empty flag that ends the
  drain, and that control does not depend on the pair count. This rests on
  reading ``ngb_gabor_tree.sv``, not on a proof.
- ``formalff -declockgate`` turns each ``ngb_clock_gate`` into an enable on
  the flops behind it. The gate model latches its enable while the clock is
  low, so a flop behind it takes its input at exactly the edges where the
  enable was high, as the enabled flop does. The row registers of the
  pre-pass pipeline sit behind such gates.
- Yosys removes the logic that nothing observes, the bytes, the window and
  the written data among it. Arrays are read as flops, which changes nothing
  but the names in traces.

The induction closes at depth 4 through helper invariants, which are proved
with the properties. The pre-pass pipeline keeps raster order: the walk, the
tile in the buffer, the difference stage and the product stage each hold a
block row inside the frame, at or past every older stage and at or past the
written-back count, and an idle pre-pass holds nothing. A waiting pre-pass
request names the first row of its block row, a strip tile request names row
``2s - 7`` of the strip being issued, strips read only while busy, and the
harness count of block rows read equals the filter's own count and never
passes the written-back count. ``gabor_order_pdr`` proves the same set with
abc pdr. The task ``bare`` of ``formal/gabor.sby`` leaves the helpers out, so
that a counterexample ends on an order property. Only
``formal/run_mutants.sh`` runs it, because without the helpers abc pdr took 2
to 7 minutes to decide the correct design in trial runs on an earlier version
of the harness fixed at 64 x 64.

The task ``blend`` (``gabor_blend``) reads the harness with
``NGB_FORMAL_BLEND`` defined. It proves the same properties and helpers with
the mode bit set and the pool ports free, so the plan, the half-block queue
and the blend weight stage take part. The step-hold property closes through
one more helper: while a step is held, the harness count of cycles left equals
the issue point's last pass index less its current one, plus one.

Blend weight stage
------------------

In blend mode each column step runs the tree ``2K`` times, kernel by kernel,
once for row ``r`` and once for row ``r + 1``. In quad mode a foreground step
runs it ``4K`` times, even row ``r``, even row ``r + 1``, odd row ``r`` and odd
row ``r + 1`` for each kernel. ``ngb_gabor_blend`` weights each tree result,
sums the ``K`` terms of each row and half, subtracting a negated odd term, and
sends one even byte per row, or the fill value for a background step, and in
quad mode one odd byte per row, or 0 for a background step. The harness
``ngb_formal_blend`` proves the stage alone. It plays the issue point in front
of the stage and keeps a reference pipeline beside it. The reference carries
each pass with its weight from the specification's table, the product the
stage formed for it, the sum of its row and half and the even and odd bytes
that are due ``TREE_STAGES + 3`` cycles after the pass entered.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - one output when due
     - ``o_pixel_valid`` is high exactly when the last term of a row entered
       ``TREE_STAGES + 3`` cycles earlier and no reset or flush came since.
       Outputs leave in order, one per row per column step, row ``r`` before
       row ``r + 1``, and none is lost or doubled
   * - strip end with its output
     - ``o_pixel_last`` is high exactly with the output of the step's last
       pass that carried the strip-end bit
   * - fill byte
     - a background output carries the fill value of the cycle its row left
       the sum stage
   * - filtered byte
     - a foreground output carries ``sat8u(round(S >> (shift + 10)) +
       offset)`` of its own row sum ``S``, computed by the harness with
       rounding half up
   * - weight from the table
     - the weight at the multiplier equals the table weight of the blocks
       that the pass's kernel stands for, at the pass's row and column
   * - weights add up to 1,024
     - the weights of the terms of one foreground output add up to 1,024
   * - row sum cleared
     - after a step's first term the row sum holds that term alone
   * - row sum holds the step's terms
     - after each term the row sum equals the sum of the step's products so
       far for that row
   * - empty flag
     - ``o_empty`` is high exactly when no pass is in the stage
   * - clock enable
     - ``o_enable`` is high exactly when a foreground pass is in the product
       or the sum stage
   * - reset and flush clear
     - in the cycle after a reset or flush cycle the stage is empty and shows
       no output, no odd byte and no strip end
   * - one odd byte when due
     - ``o_odd_valid`` is high exactly when the last odd term of a row, or in
       quad mode a background pass, entered ``TREE_STAGES + 3`` cycles
       earlier and no reset or flush came since. With QUAD clear it stays low
   * - odd zero byte
     - the odd byte of a background output is 0
   * - odd filtered byte
     - the odd byte of a foreground output is ``clamp(round(S_o >> (odd
       shift + 10)), -128, 127)`` of its own odd row sum ``S_o``, in which
       every negated term counts with a minus sign
   * - row sum written
     - the sum that the stage writes for a foreground pass equals the
       reference sum of its row and half, one cycle before the sum register
       holds it, so that a bounded search finds a wrong sum a step earlier

The harness drives the stage as the issue point does, or more freely.

.. list-table::
   :header-rows: 1

   * - Input
     - Rule
   * - column step
     - starts on a free request while no step runs. Its foreground bit, row
       pair, column and strip-end bit are free. A foreground step has a free
       kernel count from 1 to 4, gives each of the four blocks to a free
       kernel below that count, so a kernel may also stand for no block, and
       gives each kernel a free sign, the first kernel included. A background
       step has one kernel
   * - passes of a step
     - ``2K`` passes, kernel by kernel, row ``r`` before row ``r + 1``, and
       in quad mode ``4K`` passes for a foreground step, the even rows then
       the odd rows of each kernel, the odd ones negated by the kernel's sign.
       The pass flags are set as the issue point sets them, and the strip-end
       bit goes with the even pass of row ``r + 1`` of the last kernel. Free
       stall cycles without a pass may fall between any two passes, which the
       issue point never does. Idle cycles carry free pass fields with the
       valid bit clear
   * - quad mode bit
     - free in a reset or flush cycle, held in between
   * - ``i_acc``, fill value, output and odd shifts and offset
     - free in every cycle
   * - ``i_rst_n``, ``i_flush``
     - any cycle. The run begins in reset. Either one ends the running step

The induction closes at depth 3 through helper invariants, which are proved
with the properties. The stage's pass registers equal the reference pipeline
stage by stage, the weights in flight equal the table weights and the product
register equals the reference product. Odd and negated passes appear only in
a quad foreground step, and a negated pass is odd. Each of the four sums, two
rows in two halves, equals the harness mirror once a first term was summed,
and a later term of a sum finds its mirror set or an earlier term of the sum
ahead of it. While a step runs, the weights that have passed the first weight
stage for each sum add up to the table weight of the blocks whose kernels
have been sent for that sum.

``blend_cover`` reaches a foreground output of a four-kernel step at step 17,
a fill byte, a fill byte right after a four-kernel step, a strip end of a
foreground step, a foreground output after a flush that cut a step, an odd
byte of a four-kernel step with a negated kernel, and an odd zero byte right
after a four-kernel step, all within 30 steps.

Two abstractions bound what the proof says.

- The reference takes each product from the stage's multiplier output. The
  proof shows that the multiplier's weight operand is the table weight and
  that the products are summed, rounded and sent as the specification says,
  but not the 37-bit multiplication itself.
- The reference rounds with its own functions, which follow the
  specification's formulas but are written like the stage's own rounding.
- The proof covers the stage. That the planner gives a kernel the sign of
  the specification's bin rule is checked by the unit test ``gabor_blend``
  in simulation only.

The task ``bmc_timing`` of ``formal/blend.sby``, a bounded search of 16 steps,
serves the deliberate test bug of the odd-byte timing. It checks only the six
properties of the output timing (one output when due, strip end with its
output, empty flag, clock enable, reset and flush clear, one odd byte when due)
and ties the tree result to 0. The correct stage passes it in 8 s.

The task ``bmc`` of ``formal/blend.sby``, a bounded search of 14 steps, serves
the deliberate test bugs only, so that each bug ends on a trace rather than a
failed induction. It leaves out the helper invariants and the two
filtered-byte properties, because with the odd sums each step of the search
took minutes with them. The bugs of the table show on the other properties.

Coefficient-file tags
---------------------

In blend mode the filter names, for each tree pass, the pool file whose
coefficients the multipliers take, and the half of that file, even or odd. The
tag proof shows that every such file was loaded for the kernel of the pass and
that the pass reads the half of its own kind. It is split in two halves that
meet at the pool ports, the bank half ``kbank_tag`` and the filter half
``gabor_tag``. Both halves read the ports through one module,
``ngb_formal_pool_contract``, which keeps three things per file from the ports
alone.

.. list-table::
   :header-rows: 1

   * - Port state
     - Meaning
   * - count
     - assignments that named the file less its releases, cleared at reset,
       start and abort
   * - tag
     - the tag of the last assignment that named the file
   * - loaded
     - the file's valid bit was high in a cycle in which its count was not
       zero, and the count has not returned to zero since

From these the contract flags each pool rule that is broken in the current
cycle. A rule proved by one half is assumed by the other, so every
assumption of either half is an assertion that the other half proves.

.. list-table::
   :header-rows: 1

   * - Rule
     - Proved by
     - Assumed by
   * - the bank answers only a waiting assignment, in blend mode and never
       in a start or abort cycle
     - ``kbank_tag``
     - ``gabor_tag``
   * - the bank answers with a file inside the pool
     - ``kbank_tag``
     - ``gabor_tag``
   * - the bank gives a counted file only for the tag of its last assignment
     - ``kbank_tag``
     - ``gabor_tag``
   * - the bank never gives a file whose count is 7
     - ``kbank_tag``
     - ``gabor_tag``
   * - the filter assigns only while a blend job runs
     - ``gabor_tag``
     - ``kbank_tag``
   * - the filter releases only a counted file
     - ``gabor_tag``
     - ``kbank_tag``
   * - a used pass names a counted, loaded file
     - ``gabor_tag``
     - none, half of the result
   * - the file select names a pool file in blend mode
     - ``gabor_tag``
     - none, the bank checks it in simulation

A tree pass is used when it is valid and foreground, because its product then
enters an output byte. The filter holds a claim on a file for each kernel
assigned to the half block being planned, each kernel of a foreground half
block in the queue, each kernel of the half block at the issue point until its
release, and each release on its way to the bank. Each half proves its own
part of the result.

.. list-table::
   :header-rows: 1

   * - Property
     - Half
     - Meaning
   * - used pass of its tag
     - ``gabor_tag``
     - at the file select, the last assignment of the file that a used pass
       names was for the tag that the plan gave the pass's kernel
   * - used pass reads its half
     - ``gabor_tag``
     - at the file select, the half select and the odd flag that the weight
       stage receives both equal the harness's odd flag of the pass. A pass is
       odd exactly when bit 1 of its index in the step is set in a quad job, so
       an even pass reads the even half and an odd pass the odd half
   * - foreground bits agree
     - ``gabor_tag``
     - when a column step with an output issues, the half block that the
       plan queued for it has the foreground bit that the issue point looks
       up for the step, and every foreground pass belongs to a foreground
       half block. ``ngb_gabor_issue`` asserts the first part in simulation
       as well
   * - count equals claims
     - ``gabor_tag``
     - every file's count equals the claims that the filter holds on it
   * - no count while idle
     - ``gabor_tag``
     - while the issue point is idle, every file's count is zero
   * - release on time
     - ``gabor_tag``
     - the files of a foreground half block are released at the pool port
       10 cycles (``ISSUE_TO_TREE + 2``) after its last pass issues, and no
       file is released at any other time
   * - held file not written
     - ``kbank_tag``
     - no coefficient word is written into either half of a counted, loaded
       file
   * - held file keeps its tag
     - ``kbank_tag``
     - a counted, loaded file's tag register and the tag of the load that last
       wrote its even half both equal the tag of its last assignment, and so
       does the tag of the load that last wrote its odd half in a quad job

Together they give the rule of the blending plan. The file that a used pass
names is counted and loaded, so it has not been written since its valid bit
was seen, and the load that wrote it was for the tag of its last assignment,
which is the tag of the pass's kernel. In a quad job an odd pass reads the odd
half, which the load of that tag wrote too. The two halves each take the quad
mode of the job at its start, the filter half from the job configuration and
the bank half from ``i_quad``. The contract does not carry the mode, so that
both see the same mode rests on the top level, which drives both from
``MODE.QUAD``, not on a proof. The select is registered, so the
multipliers take in the next cycle the file's content of the select cycle,
which that cycle's properties cover. Because the foreground bits agree, the
used passes are all the passes that the weight stage blends, and each of them
lies in a half block whose kernels the plan claimed.

The count and release properties bound how long a file stays claimed. A claim
ends exactly 10 cycles after the last pass of its half block, or at an abort
or a start, so no file stays counted after the half block that claimed it and
no count outlasts the job.

The two proofs assume each other's rules, so the argument is circular. It
holds because every rule is a condition on one cycle that the other side can
always meet by doing nothing, by not answering or by not releasing. No
assumption can therefore rule out a state that either half reaches, and a
first cycle in which any rule breaks would be a counterexample to the half
that proves it.

The bank half, ``ngb_formal_kbank_tag``, leaves every input of the bank free
and binds the filter only by the two filter rules above. Any number of column
steps may hold files, up to the bank's limit of 7 per file, which lifts the
two-step limit of the ``kbank`` proof for these properties. The induction
closes at depth 4 through helper invariants. They state that the contract's
counts and tags equal the bank's own, that counts are non-zero only in a blend
job, that a valid or loaded file was last written by a load of its tag in each
half the job uses, that a running pool load has written its tag into the even
half once its even words are in, that a load ends on the edge that writes its
last half, and that a pool load keeps the quad mode of its job. The harness
takes the job's quad mode from ``i_quad`` at the start, because the contract
does not carry it, and assumes, as for ``i_blend``, that ``i_quad`` changes
only with a start or an abort.

The filter half, ``ngb_formal_gabor_tag``, runs the filter in blend mode with
the frame size free, as ``gabor_blend`` does, quad mode free for each job and
taken in reset and while the filter is idle, and the pool ports bound only by
the four bank rules. The odd image's write credits are free, as the even
image's are. The plan queue stores files but no tags, so the harness keeps the
tags beside the filter in a copy of the queue built from ``ngb_fifo`` with the
plan's push and pop, in a register for the half block at the issue point, and
in a pipeline that carries each pass's tag to the file select. The queue holds
foreground half blocks only, and the planner counts the background half blocks
in front of each entry and after the last one. The queue copy also holds the
strip and the half-block index of each planned foreground half block. A second
pipeline carries the files of each half block whose last pass issued to the
release port. The induction closes at depth 2 through these helper invariants.

- Every claimed file is a pool file whose last assignment was for the tag of
  its kernel, and the files of one half block are distinct.
- Inside a half block the issue point holds its plan, and claims it exactly
  when it is foreground. It claims no half block outside one. A held step
  keeps its pass count, ``4K`` passes for a foreground step in a quad job,
  its output flag, release flag and foreground bit, and runs odd passes
  exactly when it is a foreground step of a quad job.
- A used pass in the pipeline names a loaded file of its tag that is claimed
  by the half block at the issue point or by a release it has met on its way,
  and carries the harness's odd flag in its half select and in its pass.
- The releases in flight are, stage by stage, those of the half blocks whose
  last pass issued.
- The queued half blocks follow the half block that the issue point takes
  next, in plan order, each as many half blocks on as the background count
  in front of it, less those already taken for the head. The plan's own
  position follows the last queued one by the tail count. The plan is done
  exactly at the strip past the frame. The head's count is never overdrawn,
  and nothing is taken of it while the queue is empty.
- Every half block from the one the issue point takes next up to the plan's
  position that the queue does not hold lies in a fetched strip and is
  background in the record buffer, so a background plan offered to the issue
  point agrees with its records. The plan has looked up only half blocks of
  fetched strips.
- The record fetch runs at most one strip ahead of the issue point and only
  inside the frame. A record reaches the record buffer only during a fetch,
  or in the cycle after a start or an abort while no strip is fetched yet.
- Every half block that the filter holds, being planned, queued or at the
  issue point, lies in a fetched strip that the issue point has not passed,
  and has the foreground bit of its own block's entry in the record buffer.
- Nothing is in flight while the issue point is idle, and outside a run
  nothing is queued, planned or claimed.

The block map stays free in every read, as in the order proofs, and the
foreground property holds all the same. The filter reads each record once per
strip into a record buffer of two strips, and the plan and the issue point both
take a half block's foreground bit from the same buffer entry. The fetch
writes only into the buffer of a strip in which no half block is being
planned, queued or issued, so the entry holds still while a half block planned
from it waits or runs. A block map that holds
still during a job (a symbolic block and record, every read of that block
returning that record) would only add an assumption here, so the proof does not
use one.

The order assertions inside ``ngb_gabor`` are removed in these tasks, because
``gabor_blend`` proves them. With yices at depth 4 the induction of
``gabor_tag`` did not end within 10 minutes in a trial run, and bitwuzla at
depth 2 decides it in seconds.

``gabor_tag_cover`` reaches a foreground column step with an output at step
49 and its first pass at the file select at step 57, within 58 steps. It
reads the harness without the helper invariants, which only the proof needs.
With them, a run beside other jobs with a load average near 25 was still at
step 56 when the 990 s limit ran out. Without them, a run with a load average
near 20 ended in 1,010 s, and a run after the half property was added, with
quad mode kept clear and a load average near 20 to 25, in 1,201 s. The latest
run, after the harness took quad mode in reset as well, with a load average
near 15 to 19, ended in 801 s. The task therefore runs close to or past the
limit of ``.ci/run``. The step with an output
belongs to the first half block of strip 0, whose vertical and left
neighbours lie outside the frame, so it has one kernel. The first step that
can have two kernels is column 8, whose first pass reaches the select near
step 73. A cover at that depth ran past 30 s a step beyond step 60 and was not
completed, so no cover trace shows a step of two or more kernels. The task
keeps quad mode clear, so that its model stays that of a blend job without
quad mode. The first odd pass of a quad job reaches the select at step 59, past
the cover depth, so no cover trace shows an odd pass.

``kbank_tag_cover`` reaches a file claimed seven times at step 10 and an
answer to an assignment while a file is held at step 15.

The bounded tasks ``bmc`` and ``lookup`` of ``formal/tag.sby`` serve the
deliberate test bugs only, so that a bug in the first used passes ends on a
trace. Neither has the helper invariants or the count and release properties.
``bmc`` checks the filter rules, the tag property and the half property with
quad mode free, at step 57 only, the first step at which a used pass reaches
the file select, as ``gabor_tag_cover`` shows. With quad mode free each step
from 48 to 57 took one to two minutes beside other jobs with a load average
near 20, so checking them all took about 14 minutes for each bug. ``lookup``
checks the foreground property from step 48 to 53 with quad mode clear. Each
leaves the other's properties out to keep its steps short. In trial runs, the
count properties made step 48 alone take more than 5 minutes, and with the
foreground property added to ``bmc`` the neighbour-file bug ran past the 330 s
limit at step 55. The task ``bank_bmc``, a bounded search of the bank half that
checks steps 12 to 17, serves the odd-half bugs of the bank, as the task
``bmc`` of ``formal/kbank.sby`` does.

Thinning unit
-------------

Pass 4 thins the binary image in the two-bank store of ``ngb_thin``, one pass
over the store per subiteration. The pass engine reads a 64-pixel word per
step, decides each word with ``ngb_thin_decide`` once the row below it is in,
and writes the decided row back while the reads are 3 rows further on, or 5
rows for rows of one word. Two proofs cover it. The first shows that the
decision logic follows the specification's rule for every pixel, and the
second that no cycle reads and writes one bank.

The harness ``ngb_formal_thin_decide`` leaves the subiteration and the three
rows of 66 pixels free and decides each of the 64 pixels a second time, from
the rule as the specification writes it. B is counted over the ring of
neighbours P2 to P9, A as the 0-to-1 steps around the ring back to P2, and the
two products of each subiteration are checked apart. One assertion per pixel
states that the removal bit of ``ngb_thin_decide`` equals the rule. The logic
has no state, so the proof at depth 1 covers every value of the 199 input bits,
not a sample.

The harness ``ngb_formal_thin`` drives the whole unit as the sequencer, the
Gabor filter and the write master do.

.. list-table::
   :header-rows: 1

   * - Input
     - How the harness drives it
   * - ``i_pass3_start``
     - only while no job runs and ``o_busy`` is low, with ``thin`` set and a
       legal frame size, a width of 64 to 256 and a height of 64 to 400, both
       multiples of 16
   * - ``i_config``
     - free between jobs, held from the pass-3 pulse to the end of the job
   * - ``i_pixel_valid``, ``i_pixel``, ``i_pixel_foreground``
     - valid only in pass 3 and at most W x H times, with free gaps, bytes and
       foreground bits
   * - ``i_start``
     - once per job, after the last byte of pass 3
   * - ``i_abort``
     - free, except in a cycle that starts pass 3 or pass 4
   * - ``i_bin_ready``, ``i_skel_ready``
     - free
   * - ``i_rst_n``
     - low in the first cycle, free after it

A job ends when the unit drops ``o_busy`` after pass 4 starts, or at an abort
or a reset.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - no bank conflict
     - the signal ``bank_conflict`` of ``ngb_thin``, a read and a write on one
       bank in one cycle, never rises
   * - binarizer in pass 3
     - the binarizer writes the store only while the job is in pass 3
   * - busy in pass 4 (helper)
     - ``o_busy`` is high only while the job is in pass 4

``ngb_thin`` asserts the same ``bank_conflict`` expression itself, but Yosys
reads the RTL with ``SYNTHESIS`` defined, so the unit's own assertions are not
part of the proof and the harness states the property again. The induction
closes at depth 2 through the helper. The reads and writes of the pass engine
lie an odd number of rows apart, so they are always on different banks. The
binarizer writes one cycle after it takes a byte, bytes come only in pass 3,
and the pass engine runs only while the unit is busy, which the helper ties to
pass 4.

The proof reads ``formal/ngb_formal_sram_sp.sv`` in place of the RAM model, so
every word read from the store is free. The removal decisions, and with them
the number of iterations up to the limit, are therefore free as well. The
frame size is not narrowed, every legal size is covered.

Pass 3 delivers at least 4,096 bytes, so no trace from reset reaches pass 4
within a depth the tools can search. The tasks ``bank_bmc`` and
``bank_cover`` of ``formal/thin.sby`` therefore read the harness with
``NGB_FORMAL_PASS4_ONLY``, which never starts pass 3 and lets pass 4 start from
idle with a legal frame size. The pass engine sees only its start, the frame
size, the iteration limit, the abort, the ready inputs and the free store, and
gets every value of these in this environment too. ``bank_cover`` reaches a
cycle that reads one bank and writes the other at step 9, also in a frame 64
pixels wide. ``bank_bmc`` checks the bank property for 20 steps and serves the
deliberate test bugs.

Verilator runs
--------------

``formal/run_sva.sh`` builds each harness with its testbench
(``formal/ngb_formal_*_tb.sv``) with random initial state and runs it with a
fixed seed. Each testbench drives legal random traffic, and the harness counts
for every property the cycles that exercise it and its failures. A property
that is never exercised counts as failed. The write-master run also checks the
environment rules and every helper invariant, the blend run checks its input
rules and helper invariants, and the Gabor filter run checks its helper
invariants and that every job ends within 60,000 cycles. The filter half of
the tag proof runs with the real kernel bank on its pool ports, so its run
checks both halves of the pool contract on one system, with the helper
invariants, and that every job ends within 100,000 cycles. The testbenches of
these two Gabor harnesses share their surroundings. ``ngb_formal_gabor_traffic``
plays the frame buffer, the block map and the write master's even lane and runs
the jobs, and ``ngb_formal_gabor_odd_credit`` returns the odd lane's credits
after a random delay.

.. list-table::
   :header-rows: 1

   * - Harness
     - Stimulus
     - Checks
   * - ``wdma``
     - 32 jobs of 64 x 64, every other one in quad mode with both lanes and
       every other pair with both bit images, with random bases, a chosen byte
       in either image, either bit image, the map or just outside, random
       back-pressure, some aborts and write errors
     - 31
   * - ``kbank``
     - 12 jobs, alternately plain with kernel requests and advances and blend
       with tag assignments, reads and releases over four slots, every other
       pair with ``i_quad`` set and a random half select, four of them
       aborted, with kernel loads and window accesses of both kernel sets
       between them
     - 9
   * - ``ctl``
     - 20,000 cycles of random commands, unit busy times, errors and
       Q-channel requests
     - 8
   * - ``blend``
     - 40 runs of random foreground steps of one to four kernels with random
       signs and background steps, with random stalls, tree results of 6 to
       26 bits, fill values, output and odd shifts, offsets and quad mode
       bits, each run ended by a flush or, every fifth run, a reset, mostly in
       mid-step
     - 17
   * - ``gabor``
     - 16 jobs of 64 x 64 in plain mode, 8 of them in quad mode, with an
       all-foreground, all-background or mixed block map, random grants, a
       kernel bank that loads in a random time, credits of both images
       returned after a random delay, and some aborts and resets in mid-job
     - 8
   * - ``kbank_tag``
     - 12 jobs, alternately plain with kernel requests and advances and blend
       with held assignments of eight kernels in two transforms, releases of
       counted files and reads of any file, every other pair with ``i_quad``
       set and a random half select, four of them aborted, with kernel loads
       and window accesses of both kernel sets between them
     - 6
   * - ``gabor_tag``
     - 8 blend jobs of 64 x 64 on the real kernel bank, 6 of them with the
       seed of ``run_sva.sh`` in quad mode, the kernel SRAM filled with
       random words, a block map with random foreground share and bins from
       four orientations and four frequencies, random grants, credits of
       both images returned after a random delay, and some aborts and resets
       in mid-job
     - 13
   * - ``thin_decide``
     - 20,000 cycles of random rows of random ridge density with a random
       subiteration
     - 3
   * - ``thin``
     - 12 jobs on the real store at 64 x 64, 80 x 80, 144 x 96 and 256 x 64
       with random thresholds, polarities, iteration limits, byte gaps and
       ready inputs, two aborted in pass 3 and two in pass 4
     - 3

Deliberate test bugs
--------------------

``formal/run_mutants.sh`` applies each bug below to a copy of the RTL in
``build/formal/mutants`` and checks that the named proof no longer passes.
These are deliberate test bugs, never part of the design.

.. list-table::
   :header-rows: 1

   * - Bug
     - Proof
     - Outcome
   * - the loader targets the active file
     - ``kbank``
     - counterexample
   * - a load may take a file whose count is not zero
     - ``kbank``
     - induction fails
   * - a file's valid bit rises when its load starts
     - ``kbank``
     - induction fails
   * - a quad load ends after its even half, so the file is valid without
       its odd half
     - ``kbank.sby`` task ``bmc``
     - counterexample at step 13, the load ends without writing its odd half
   * - the odd words of a load are written into the neighbouring file
       (``file ^ 1``)
     - ``kbank.sby`` task ``bmc``
     - counterexample at step 23, a plain load's odd half reaches the active
       file
   * - the odd half of a file is never written, while a quad load still
       reads its 20 words
     - ``kbank.sby`` task ``bmc``
     - counterexample at step 23, the load ends without writing its odd half
   * - a request is accepted in the cycle of a start command
     - ``ctl_mem``
     - counterexample
   * - the denied state returns to run while the request is still low
     - ``ctl_mem``
     - counterexample
   * - the image planner does not skip the other row of the strip
     - ``wdma_address``
     - induction fails
   * - busy falls before the map is planned
     - ``wdma_write``
     - induction fails
   * - the data channel ends each burst one beat early
     - ``wdma_write``
     - induction fails
   * - the odd image is planned from ``IMAGE_BASE`` instead of ``ODD_BASE``
     - ``wdma.sby`` task ``address_bmc``
     - counterexample at step 3, the helper that ties the planners to the
       bases fails
   * - the data channel sends the second-row odd queue for the first-row one
     - ``wdma.sby`` task ``quad_data_bmc``
     - counterexample at step 19, the right-data property fails
   * - the odd image returns credits for a second-row beat without a first-row
       beat ahead
     - ``wdma.sby`` task ``quad_credit_bmc``
     - counterexample at step 23, the held-credit property fails
   * - the skeleton is planned from ``BIN_BASE`` instead of ``SKEL_BASE``
     - ``wdma_address``
     - induction fails
   * - the bit-image buffer takes skeleton words from the binary stream's
       data
     - ``wdma_data_bits``
     - induction fails
   * - busy falls before the bit images are planned
     - ``wdma_write``
     - induction fails
   * - a strip starts while the block row of its last row is still being
       normalized (``>`` becomes ``>=`` in ``ngb_gabor``)
     - ``gabor.sby`` task ``bare``
     - counterexample, a strip reads a block row before it is written back
   * - the pre-pass counts a block row as written back as soon as its first
       word reaches the product stage
     - ``gabor.sby`` task ``bare``
     - counterexample, a word is written back after a strip read its block row
   * - a blend step of ``K`` kernels is held ``K + 1`` cycles instead of
       ``2K``
     - ``gabor.sby`` task ``blend``
     - induction fails
   * - a row sum keeps the previous step's total at a first term
     - ``blend.sby`` task ``bmc``
     - counterexample at step 9, the row-sum properties fail
   * - the fill bypass takes the foreground bit one stage early
     - ``blend.sby`` task ``bmc``
     - counterexample at step 10, a property fails
   * - an output leaves after every term, not only after a row's last
     - ``blend.sby`` task ``bmc``
     - counterexample at step 10, a property fails
   * - the horizontal block's weight uses ``32 - dx`` in place of ``dx``
     - ``blend.sby`` task ``bmc``
     - counterexample at step 3, the table-weight property fails
   * - an odd term is added even when its pass is negated
     - ``blend.sby`` task ``bmc``
     - counterexample at step 10, the row-sum properties fail
   * - an odd row sum keeps the previous step's total at a first term
     - ``blend.sby`` task ``bmc``
     - counterexample at step 10, the row-sum properties fail
   * - an odd byte leaves after every odd term, not only after a row's last
     - ``blend.sby`` task ``bmc_timing``
     - counterexample at step 12, the odd-byte timing property fails
   * - a tree pass selects the file after its own (``+ 1`` on the file
       select in ``ngb_gabor_issue``)
     - ``tag.sby`` task ``bmc``
     - counterexample at step 57, the used pass reads a file of another tag
       that is not counted and loaded
   * - a half block issues without waiting for the valid bits of its files
     - ``tag.sby`` task ``bmc``
     - counterexample at step 57, the used pass reads a file not loaded
   * - the half select is inverted for every pass (``!`` on ``o_read_odd``
       in ``ngb_gabor_issue``)
     - ``tag.sby`` task ``bmc``
     - counterexample at step 57, the used pass reads the other half
   * - in a quad job every foreground pass reads the other half of its file
       (``o_read_odd`` inverted for foreground passes when ``i_quad`` is set)
     - ``tag.sby`` task ``bmc``
     - counterexample at step 57 in a quad job, the used pass reads the other
       half
   * - a half block releases its files at its second last column step
     - ``tag.sby`` task ``filter``
     - induction fails, the helper that ties the claim to the half block
   * - the plan keeps the file of every assigned kernel in kernel 0's slot
     - ``tag.sby`` task ``filter``
     - induction fails, the helper of the half block being planned
   * - the bank may give a full file
     - ``tag.sby`` task ``bank``
     - induction fails, the bank rule on full files
   * - a load may take a file whose count is not zero
     - ``tag.sby`` task ``bank``
     - induction fails, the bank rule on counted files
   * - a quad load ends after its even half
     - ``tag.sby`` task ``bank_bmc``
     - counterexample at step 13, as in ``kbank.sby``
   * - the odd words of a load are written into the neighbouring file
     - ``tag.sby`` task ``bank_bmc``
     - counterexample at step 23, as in ``kbank.sby``
   * - the odd half of a file is never written
     - ``tag.sby`` task ``bank_bmc``
     - counterexample at step 23, as in ``kbank.sby``
   * - the plan reads its own block's record from the other strip's buffer
       (``!i_plan_strip[0]`` in ``ngb_gabor_records``)
     - ``tag.sby`` task ``lookup``
     - counterexample at step 49, the foreground bits disagree
   * - the issue point takes a step's foreground bit from the block of the
       reach's last column (``LOOKUP_HIGH`` for ``LOOKUP_OUTPUT``)
     - ``tag.sby`` task ``lookup``
     - counterexample at step 53, the foreground bits disagree and a
       foreground pass lies in a background half block
   * - a half block releases only the file of its first kernel
     - ``tag.sby`` task ``filter``
     - induction fails, a count differs from the claims
   * - a half block's release reaches the port one cycle late
       (``ISSUE_TO_RELEASE`` is ``ISSUE_TO_TREE + 3``)
     - ``tag.sby`` task ``filter``
     - induction fails, the release is not on time
   * - a pixel with seven ridge neighbours may be removed (``B <= 7`` in
       ``ngb_thin_decide``)
     - ``thin_decide``
     - counterexample
   * - the two subiterations use each other's products
     - ``thin_decide``
     - counterexample
   * - a decided row of two or more words is written one row early
       (``WRITE_LAG`` is 2 in ``ngb_thin_pass``)
     - ``thin_bank``
     - induction fails, the bank property
   * - the same bug
     - ``thin.sby`` task ``bank_bmc``
     - counterexample at step 8, the bank property
   * - a decided row of one word is written one row early
       (``WRITE_LAG_SHORT`` is 4)
     - ``thin.sby`` task ``bank_bmc``
     - counterexample at step 8, the bank property

Most write-master bugs show up only after hundreds of cycles, deeper than the
base case, so they make the induction fail instead of giving a trace. A row
of the 64 x 64 frame goes out in one burst of 8 beats, which is ready only
after the 128 bytes of the strip's first 64 columns. Earlier bounded searches
of the two odd-image data bugs on the tasks ``data_quad_even`` and
``data_quad_odd`` therefore did not reach a write of the odd image. At 64 x 64
a search of 8 steps was stopped in step 7 after 4 minutes. With the frame
narrowed to 16 columns, below the specification's minimum, a search of 42
steps was still in step 33 after 48 minutes for each bug, and the same search
on the correct design had not finished step 33 after 45 minutes. The tasks
``quad_data_bmc`` and ``quad_credit_bmc`` reach the first odd burst at about
step 18 through a page boundary inside the first row, and give a trace for
each bug, run by hand with ``sby -f wdma.sby TASK`` on each copy beside other
jobs with a load average near 16. With the first-row odd queue read from the
second-row buffer, the search places the odd base 8 bytes below a page
boundary, and the right-data property fails at step 19 (57 s in all, 7 s of
them in abc). With the odd credits returned early, it places the odd base 72
bytes below a page boundary, so that a second-row burst of one beat goes
first, and the held-credit property fails at step 23 (22 s in all).
``formal/run_mutants.sh`` runs the two bugs on these tasks, and a run of
both on the write master with the folded output mux gave both traces.

The planner bug of the odd base breaks a helper at the start of the job, so
the task ``address_bmc`` finds its trace in about 30 s. The two pool bugs need
a load of 11 cycles, also deeper than the base case. A bounded run of 30
steps, made by hand on each copy and not repeated by the script, gave a trace
for each: the count bug at step 15 and the valid-bit bug at step 5.

The six odd-half bugs of the kernel bank need a quad load of 20 words, deeper
than the base case, so ``formal/run_mutants.sh`` runs them on the bounded
tasks ``bmc`` of ``formal/kbank.sby`` and ``bank_bmc`` of ``formal/tag.sby``,
searches of 26 steps that check steps 12 to 25. The loader writes the odd
half in one cycle on word 19, so the two bugs that change that write show
only at step 23. The early end of a quad load breaks the helper that a load
ends on the edge that writes its last half (step 13 in both proofs), the odd
half of a plain load goes into the active file (step 23 in both), and an odd
half that is never written breaks the same helper (step 23 in both). Run
with ``FORMAL_TIMEOUT=600 nice -n 15 formal/run_mutants.sh`` on the six
names, beside two layouts, each took 14 s to 57 s. No trace reaches the read
of a file with a stale odd half itself, which comes about 10 steps later.

The Gabor order bugs give traces that fail at steps 17 and 22. Each of them was
also built once by hand into the Verilator run of ``ngb_formal_gabor``, and
both runs stopped in the first job at an assertion of the filter itself.
``formal/run_sva.sh`` does not repeat that. The step-hold bug needs a blend
step of two or more kernels, deeper than the base case, so it makes the
induction fail. The first half block of strip 0 has one kernel, because its
left and vertical neighbours lie outside the frame, so the first step that
can have two kernels is column 8, issued near cycle 64. A bounded search of
68 steps on the order harness with only the step-hold property checked, tried
by hand, spent more than a minute on each step from step 60 and was stopped
at step 61, so the bug keeps its induction failure. Six of the blend-stage
bugs run the bounded task ``bmc``, which takes about a minute for each bug
that fails at step 9 or 10. The odd-byte timing bug shows at the first odd
term of a step of two or more kernels, at step 12. An earlier search on the
task ``bmc`` was still at step 10 when its 900 s limit ran out, and a search
with the tree result tied to 0 but every other property of ``bmc`` kept was
still at step 9 after 8 minutes, beside other jobs with a load average near
20, and was stopped. The bug therefore runs the task ``bmc_timing``, which
finds its trace in 10 s. The blend-stage bugs were not built into the
Verilator run.

The first two tag bugs break the first used pass of a job, which reaches the
file select at step 57, so the task ``bmc`` of ``formal/tag.sby`` finds their
traces. So do the two half bugs, the second of them only in a quad job.
Beside other jobs with a load average near 20, each of the four took about
3 minutes. The harness takes the quad mode in reset as well, so that the first
job may run in quad mode and its first used pass still reaches the select at
step 57. Before that change, a quad job started one step later, and the search
of the quad half bug ran past 900 s at step 57 without a result. The half bug
was also built by hand into the Verilator run of ``gabor_tag``, which then
failed the half property 39,490 times, on the used passes of its quad jobs.
``formal/run_sva.sh`` does not repeat that. The early release and the kernel slot bug
show only at a later column step or at a step of two kernels, beyond 70
steps, and the two bank bugs need seven assignments or a full load, so these
four make the induction fail. None of the tag bugs was built into the
Verilator runs.

The two lookup bugs make the plan and the issue point disagree on a half
block's foreground bit. The task ``lookup`` finds the first trace in about
30 s and the second in about 2 minutes. The two release bugs leave a claim
counted or late, which shows only after a half block's last step, so they make
the induction fail. In a run by hand, not repeated by the script, the filter
half without the foreground, count and release properties passed on the two
lookup bugs and on the first release bug, and its induction failed on the
late release.

The two decision bugs fail the per-pixel assertion at once, since the proof
has no state. The row bugs put a read and a write on one bank as soon as the
writes of the first pass begin, which no trace from reset reaches in the full
environment, because pass 3 comes first. The task ``bank_bmc`` finds each of
them in a few seconds. The first row bug was also built once by hand into a
Verilator run of ``ngb_formal_thin`` with its testbench, which stopped at the
unit's own bank assertion. ``formal/run_mutants.sh`` does not repeat that.

Limits
------

- The write-master proofs cover one frame size, 64 x 64, with an even map
  record count. The odd last map beat with strobes 0x0F is not reached.
- The write-master harness relates each data beat to an address burst in
  address order and asserts that no data beat comes before its address. The
  specification allows data before its address, so a design that sends it
  would fail that assertion although it is legal.
- The helper invariants assume that the bursts of one image row are issued in
  address order, which the specification leaves free.
- The tasks ``quad_data_bmc`` and ``quad_credit_bmc`` narrow the environment
  to odd bytes only, a slave that is always ready and no responses, and search
  26 steps at most. That the correct design passes them shows only that they
  are fair for the two odd-image bugs, not a property of the design.
- The harness does not check ``o_wlast`` against the burst length. The
  proofs show that the beat carrying the chosen byte lies inside its burst,
  and the write-master assertions that Verilator runs check the last-beat
  flag.
- The kernel-bank proof abstracts the RAM, so it says nothing about the
  coefficient values. The registered select, which shows the file named in
  one cycle on ``o_coefficients`` in the next, is checked by
  ``make unit-kbank``, not by the proof.
- The kernel-bank harness holds at most two steps at a time in the proof and
  four in the Verilator run, so the pool is never full of counted files in
  the ``kbank`` proof. Counts up to the limit of 7 are checked by
  ``make unit-kbank``, and ``kbank_tag`` proves its properties for any number
  of claims up to that limit.
- The kernel-bank proofs track, for each half of a file, the tag of the load
  that last wrote a word of it, not each word. A load that writes only some
  words of a half is not caught by them. ``make unit-kbank`` checks every
  coefficient of both halves.
- The kernel-bank proof assumes that the mode bits change only together with
  a start or an abort. A job that ends with a configuration error changes it
  without either, while the bank is idle.
- The sequencer proofs check the handshake at the sequencer's ports, after
  the synchronizer. They do not cover the synchronizer or the register
  block.
- The Gabor proofs speak of the block rows that the pre-pass counts as
  written back. Whether the pre-pass normalizes every tile that a foreground
  output reads depends on the block map, which is free here, and only the
  simulation tests check it. The pre-pass and the record fetch read each
  record apart, so a proof of it would need a block map that holds still
  during a job, and none of the proofs has one.
- The Gabor proofs assume that pass 3 starts only while the filter is idle.
  They say nothing about a start while it is busy.
- The Gabor proofs replace each clock gate by an enable and do not check the
  gate model itself.
- The Gabor harness reads registers inside ``ngb_gabor`` and
  ``ngb_gabor_prenorm`` by name. When one is renamed the harness no longer
  builds, and the proof fails.
- The Gabor cover tasks search 40 cycles from reset, so their traces show only
  the first strip reads and write-backs of a job. The bottom strips, where
  row ``2s + 8`` is clamped to ``H - 1``, are reached by the unbounded proofs
  and by the Verilator run at 64 x 64, not by a cover trace.
- The first output step of a strip issues more than 40 cycles after reset,
  so no cover trace of ``gabor_blend_cover`` reaches a blend step with an
  output. ``gabor_tag_cover`` reaches one at step 49, a step of one kernel.
  That the blend proofs are not vacuous for steps of two or more kernels
  rests on the free environment, which allows them, not on a trace.
- The step-hold property takes the kernel count from the half block at the
  issue point and counts in the width of the issue point's pass index. A
  count outside 1 to 4 is not flagged by the proof. The plan's concurrent
  assertions check the range in simulation.
- The Gabor order proofs in blend mode leave the pool ports free. The tag
  proof plays the pool through the contract instead.
- The filter half shows that every claim is released 10 cycles after the
  last pass of its half block issues. It does not show that the last pass
  ever issues, because that waits on records, normalized rows, write credits
  and loads that the environment may hold back forever. The simulation runs
  check that every job ends within their cycle watchdogs.
- The tag of a kernel is the tag that the plan formed from the block records
  at its lookup. Whether it is the right kernel for the block's bins is
  checked in simulation.
- The bank half abstracts the kernel SRAM as ``kbank`` does, so the tag proof
  speaks of the tags of the loads, not of the coefficient values, and it
  assumes, as ``kbank`` does, that the mode bit changes only with a start or
  an abort.
- The two halves are joined by the argument under Coefficient-file tags, not
  by a tool. Each half is a complete proof of its own properties under its
  assumptions. That the bank half and the filter half see the same quad mode
  is part of that argument, because the pool contract has no mode input.
- The half property covers the half select and the odd flag of the weight
  stage. The tree's add or subtract select and its zero centre come from
  separate copies of the odd flag, which the proof does not check.
  ``ngb_gabor_issue`` asserts in simulation that they follow the same flag.
  The tag proof runs in blend mode only, so the half select of a plain job
  with ``MODE.QUAD`` set is checked in simulation only.
- The filter half's bounded tasks that end on a counterexample reach the first
  used passes of a job only. ``gabor_tag_cover`` and ``lookup`` keep quad mode
  clear, so no cover trace shows an odd pass at the file select. The
  Verilator run of ``gabor_tag`` checks the half property on about 20,000 odd
  passes.
- In the Verilator run of ``gabor_tag`` no job waited for a coefficient load,
  so the run does not press the pool to a wait.
- The Verilator run of ``ngb_formal_gabor`` drives plain mode only.
- The blend stage proof lets stall cycles fall inside a column step, which
  the issue point never does. It says nothing about the tree before the
  stage or the choice between the tree's bytes and the stage's bytes in
  ``ngb_gabor``.
- The thinning decision proof covers ``ngb_thin_decide`` alone. Which rows
  and edge bits the pass engine gives it, and the zero pixels outside the
  frame, are left to the unit test ``make unit-thin``, which compares the
  skeleton with its own reference thinning.
- The bank proof abstracts the store, so it says nothing about the words
  written or read. It does not show that a row is read before it is
  rewritten, or that pass 4 ends within its cycle bound.
- No trace of the full thinning environment reaches pass 4. That the bank
  proof is not vacuous there rests on the free environment, which allows every
  job, and on the cover trace of the narrowed environment.
