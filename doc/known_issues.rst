Known issues
============

This list holds every target the block misses, every test that fails and
stays in the suite, and every weakness found by a test, a probe or by reading
the design. A test listed here fails without failing ``make test``. The list of
top-level tests that may fail is ``dv/tb/known_issues.txt``.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Item
     - What happens
     - Measured by
   * - Normalization clock enable on a split print
     - On ``split_256x400`` (39% background, block rows split by a background
       gap) the normalization multipliers are enabled in 66.5% of pass-3 cycles
       and the adder tree in 59.3%, against the 65% target. Per-column gating
       cannot do better on this geometry, because every column within 7 pixels
       of a foreground block must be normalized. On ``partial_256x400`` (one
       contiguous background region) the figures are 61.8% and 57.8%, within
       the target.
     - ``make test``, tests ``top/gating_split`` (fails, listed) and
       ``top/gating_partial``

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
   * - Gain of nearly flat blocks
     - A block whose variance rounds down to 0 gets gain 255 even when it is
       not perfectly flat. Such pixels can reach foreground outputs within 7
       pixels of the block. This follows the specification.
   * - Read data beat count
     - The read master trusts RLAST and does not compare the beat count of a
       burst with its ARLEN.
   * - Combinational paths from APB
     - The start command and the kernel-bank clock enable of a window access
       are combinational from the APB inputs, and PREADY of a window access is
       combinational from the kernel bank.
