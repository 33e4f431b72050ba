Known issues
============

This list holds every target the block misses, every test that fails and
stays in the suite, and every weakness found by a test, a probe or by reading
the design. A test listed here fails without failing ``make test``. The list of
top-level tests that may fail is ``dv/tb/known_issues.txt``.

Missed targets and failing tests
--------------------------------

None at present.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - What happens
   * - Orientation near cores and in dry patches
     - Over all synthetic prints 97.2% of contact blocks are within one bin of
       the analytic orientation, meeting the target. Two prints miss it on
       their own: ``dry_256x400`` at 89.5% and ``small_80x80`` at 92.0%. The
       misses sit near the core and in low-contrast patches, where the 5 x 5
       smoothing averages over a turning field. Measured by ``make targets``.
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
   * - Kernel word at a protocol error
     - A kernel word takes two beats. When the protocol error is on the first
       beat of a word, that beat is not written, because the kernel SRAM is
       written one whole word at a time. The load fails and ``KVALID`` stays
       clear.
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
   * - Combinational paths from APB
     - The start command and the kernel-bank clock enable of a window access
       are combinational from the APB inputs, and PREADY of a window access is
       combinational from the kernel bank.
