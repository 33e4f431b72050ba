Ningbo-GFB interface specification
==================================

Ningbo-GFB enhances the ridges of one fingerprint frame per job. A job reads a
frame of 8-bit pixels into a 16-bank frame buffer and runs three passes over it.
Pass 1 measures gradients and grey levels of every 16 x 16 block. The block
field is then finished: the orientation is smoothed and binned, the print is
segmented from the background, and each block gets its mean and gain. Pass 2
estimates the ridge frequency of foreground blocks. Pass 3 normalizes every
pixel, correlates it with the Gabor kernel chosen by its block and writes the
enhanced image and the block map over AXI4. In blend mode, selected per job,
pass 3 mixes the kernels of the four blocks around each pixel instead. In quad
mode, also selected per job and combinable with blend mode, pass 3 also
correlates each pixel with the odd (sine-phase) kernel of the same orientation
and frequency and writes a second image, the odd image, from which a minutiae
extractor takes the ridge phase. In thin mode, a third per-job choice that
combines with both, pass 3 also turns each enhanced pixel into ridge or valley,
and a fourth pass thins the resulting binary image to ridges one pixel wide. The
binary image and the skeleton are written beside the other outputs.

This document specifies what you see at the ports and in the registers, and the
algorithm bit for bit. The C model and the tests are written from it. Where the
text says that an order is free, a test must accept every order.

Builds
------

The block comes in two builds with the same engine.

.. list-table::
   :header-rows: 1

   * - Build
     - Top module
     - Frame in
     - Kernels in
   * - memory-attached
     - ``ngb_top_mem``
     - AXI4 64-bit read master
     - the same read master, from ``KERNEL_BASE`` and, for the odd kernels of
       quad mode, from ``ODD_KERNEL_BASE``
   * - sensor-attached
     - ``ngb_top_stream``
     - AXI4-Stream 16-bit slave
     - APB kernel window, and the odd kernel window for quad mode

Ports
-----

Every port is synchronous to ``i_clk``. Both tops have the ports of the common
table. ``ngb_top_mem`` adds the AXI4 read master and ``ngb_top_stream`` adds the
AXI4-Stream slave.

Common ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock, 64 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low, at least 4 cycles
   * - ``i_psel``
     - in
     - 1
     - APB4 select
   * - ``i_penable``
     - in
     - 1
     - APB4 enable
   * - ``i_pwrite``
     - in
     - 1
     - APB4 write
   * - ``i_paddr``
     - in
     - 15
     - APB4 byte address, bits 1:0 are ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error, valid with ``o_pready``
   * - ``o_awid``
     - out
     - 4
     - AXI4 write address ID, always 0
   * - ``o_awaddr``
     - out
     - 32
     - write burst address, 8-byte aligned
   * - ``o_awlen``
     - out
     - 8
     - beats minus one, 0 to 15
   * - ``o_awsize``
     - out
     - 3
     - always 3 (8 bytes)
   * - ``o_awburst``
     - out
     - 2
     - always INCR (1)
   * - ``o_awcache``
     - out
     - 4
     - always 4'b0011
   * - ``o_awprot``
     - out
     - 3
     - always 0
   * - ``o_awvalid``
     - out
     - 1
     -
   * - ``i_awready``
     - in
     - 1
     -
   * - ``o_wdata``
     - out
     - 64
     -
   * - ``o_wstrb``
     - out
     - 8
     -
   * - ``o_wlast``
     - out
     - 1
     -
   * - ``o_wvalid``
     - out
     - 1
     -
   * - ``i_wready``
     - in
     - 1
     -
   * - ``i_bid``
     - in
     - 4
     - ignored
   * - ``i_bresp``
     - in
     - 2
     - OKAY, SLVERR or DECERR (EXOKAY counts as OKAY)
   * - ``i_bvalid``
     - in
     - 1
     -
   * - ``o_bready``
     - out
     - 1
     -
   * - ``o_irq``
     - out
     - 1
     - level interrupt, active high
   * - ``i_qreqn``
     - in
     - 1
     - Q-channel request, active low, may be asynchronous
   * - ``o_qacceptn``
     - out
     - 1
     - Q-channel accept, active low
   * - ``o_qdeny``
     - out
     - 1
     - Q-channel deny
   * - ``o_qactive``
     - out
     - 1
     - Q-channel activity hint

Read master of ``ngb_top_mem``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``o_arid``
     - out
     - 4
     - always 0
   * - ``o_araddr``
     - out
     - 32
     - read burst address, 8-byte aligned
   * - ``o_arlen``
     - out
     - 8
     - beats minus one, 0 to 15
   * - ``o_arsize``
     - out
     - 3
     - always 3
   * - ``o_arburst``
     - out
     - 2
     - always INCR
   * - ``o_arcache``
     - out
     - 4
     - always 4'b0011
   * - ``o_arprot``
     - out
     - 3
     - always 0
   * - ``o_arvalid``
     - out
     - 1
     -
   * - ``i_arready``
     - in
     - 1
     -
   * - ``i_rid``
     - in
     - 4
     - ignored
   * - ``i_rdata``
     - in
     - 64
     -
   * - ``i_rresp``
     - in
     - 2
     - OKAY, SLVERR or DECERR (EXOKAY counts as OKAY)
   * - ``i_rlast``
     - in
     - 1
     -
   * - ``i_rvalid``
     - in
     - 1
     -
   * - ``o_rready``
     - out
     - 1
     -

Stream slave of ``ngb_top_stream``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_tdata``
     - in
     - 16
     - two pixels, bits 7:0 the even column, bits 15:8 the odd column
   * - ``i_tuser``
     - in
     - 1
     - start of frame, on the first beat of the frame
   * - ``i_tlast``
     - in
     - 1
     - end of line, on the last beat of every line
   * - ``i_tvalid``
     - in
     - 1
     -
   * - ``o_tready``
     - out
     - 1
     -

Clock, reset and power
----------------------

The block has one clock. APB, the stream and both AXI ports are synchronous to
it. The Q-channel request ``i_qreqn`` is the only asynchronous input. It passes
a two-flop synchronizer, so the block sees a change two or three cycles late.

``i_rst_n`` is synchronous and must be held low for at least 4 cycles. It
clears every register, counter, status bit, the error log, both ``KVALID``
bits and all control state, including the state of units whose clocks are
gated, because every clock gate is held open while reset is low. The frame
buffer, the kernel SRAM and the block map keep their contents, and none of
them is accessed while reset is low. From the first
clock edge with ``i_rst_n`` low until reset ends, ``o_pready``, ``o_tready``,
``o_rready``, ``o_bready``, ``o_arvalid``, ``o_awvalid``, ``o_wvalid`` and
``o_irq`` are low. In the first cycle after reset every port works. An APB
access whose setup phase is in that cycle completes normally. A reset in the
middle of a job abandons it and any AXI transaction in flight, because the
interconnect is expected to share the reset.

After reset the Q-channel is in the run state with ``o_qacceptn`` high,
``o_qdeny`` low and ``o_qactive`` low. Keep ``i_qreqn`` high while you release
reset. A low ``i_qreqn`` after reset is a new request.

Q-channel
~~~~~~~~~

The power controller lowers ``i_qreqn`` to ask for power-down. The block answers
from its synchronized view of the request, and drives its three outputs from
flops. ``o_qacceptn`` or ``o_qdeny`` changes on the third rising edge after
``i_qreqn`` changes, or on the fourth when the synchronizer's first flop misses
the change.

.. list-table::
   :header-rows: 1

   * - State
     - ``o_qacceptn``
     - ``o_qdeny``
     - Left when
   * - run
     - 1
     - 0
     - the request is seen low: to stopped if it can be accepted, else to denied
   * - stopped
     - 0
     - 0
     - the request is seen high again: to run
   * - denied
     - 1
     - 1
     - the request is seen high again: to run

A request is accepted only if, in the cycle it is decided, no job or kernel
load is active, no start or kernel-load command is being accepted, no kernel
window access is in progress, every bit of ``IRQ_STATUS`` is clear (whatever
``IRQ_ENABLE`` holds) and ``ERR_CAUSE`` is zero. Otherwise it is denied. A
kernel window access is in progress in every cycle of its access phase, the
first one included. A START, KLOAD or KLOAD_ODD written in the cycle a request
is decided is accepted whenever it would be accepted without the request, and
the request is denied. A request decided in the cycle a job or kernel load ends
is denied, because the status bit it sets is not yet visible. Clear
``IRQ_STATUS`` and the error log after you read them, and the next request is
accepted.

In the stopped state the START, KLOAD and KLOAD_ODD commands, writes to
``KVALID`` and accesses to either kernel window are refused with PSLVERR.
Other registers work.
``o_qactive`` is high while a job or kernel load is active, while a kernel
window access is in progress, and from the edge that ends the setup phase of an
APB access made in the stopped state until the block returns to run. It is low
at all other times. It is a flop, so it follows a kernel window access by one
cycle, and a job or kernel load with no delay. After power returns the block is
reset, so both ``KVALID`` bits are clear. Load the even kernels again before
the next job, and the odd kernels too before a quad job.

Registers
---------

The registers are 32 bits wide at word addresses. Reads of an unmapped address
return 0 and writes to it are ignored. Writes to read-only fields are ignored.
Bits outside the fields of the table below read as 0 and ignore writes. A write
to a read-only register other than ``ERR_CAUSE``, a counter among them,
completes without PSLVERR and changes nothing. A write takes ``i_pstrb`` into
account byte by byte. Register accesses complete with no wait state. Fields
marked S are copied into a shadow copy in the cycle a START command is
accepted, and the job reads only the shadow copy. A write during a job changes
the register you read back, not the running job.

APB takes one access at a time, so a write to a job register never meets a
START in one cycle. A write whose access phase ends on an edge before the
START's is in the shadow copy, and one that ends on a later edge is not. A
write on any later edge of the job, the edge that ends it and the cycles of an
abort drain included, changes only the register you read back and the next
job.

``KVALID`` has one bit per kernel set, bit 0 (EVEN) for the even kernels that
KLOAD loads and bit 1 (ODD) for the odd kernels that KLOAD_ODD loads. A write
to ``KVALID`` is refused with PSLVERR and changes nothing while a job or a
kernel load of either set is active, and in the stopped state. A kernel load
clears the bit of its own set on the edge that accepts it, and sets it on the
edge that sets KLOAD_DONE if the load succeeded. It leaves the bit of the
other set as it was, also when it fails. A write to ``KVALID`` whose access
phase ends on the edge that sets KLOAD_DONE is not refused. On that edge a load
that succeeded sets the bit of its set whatever the write holds, and the other
bit takes the written value, as does the bit of a load that failed.

``KERNEL_BASE`` is read on the edge that accepts KLOAD and ``ODD_KERNEL_BASE``
on the edge that accepts KLOAD_ODD. A write to either during a load changes
the register you read back and the next load, not the running one. The job
registers, ``MODE``, ``ODD_BASE`` and ``ODD_SHIFT`` among them, can be written
during a kernel load of either set and take effect at the next START.

A job filters with the kernels of both sets that the kernel SRAM holds when
its START is accepted, in every mode, whatever kernels earlier jobs used. A
kernel load or kernel window write accepted as a job ends, even an aborted
one, therefore takes effect at the next job (see the last paragraph of
Commands for the edges).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4E474233
     - identification
   * - 0x004
     - ``CTRL``
     - WO
     - 0
     - 0 START, 1 ABORT, 2 KLOAD, 3 KLOAD_ODD, read as 0
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - 0 BUSY, 1 KLOAD_BUSY, 2 KVALID, 3 STOPPED, 7:4 PHASE, 8 KVALID_ODD
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 DONE, 1 ERROR, 2 ABORTED, 3 KLOAD_DONE
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 3:0, one enable per ``IRQ_STATUS`` bit
   * - 0x014
     - ``KVALID``
     - RW
     - 0
     - 0 EVEN, even kernels valid, 1 ODD, odd kernels valid
   * - 0x018
     - ``ERR_CAUSE``
     - RO, any write clears the log
     - 0
     - 3:0 CAUSE, 8 OVERFLOW
   * - 0x01C
     - ``ERR_ADDR``
     - RO
     - 0
     - 31:0 address of the first error
   * - 0x020
     - ``WIDTH``
     - RW, S
     - 0
     - 8:0 frame width in pixels
   * - 0x024
     - ``HEIGHT``
     - RW, S
     - 0
     - 8:0 frame height in pixels
   * - 0x028
     - ``VAR_THRESHOLD``
     - RW, S
     - 0
     - 15:0 variance threshold
   * - 0x02C
     - ``COH_THRESHOLD``
     - RW, S
     - 0
     - 7:0 coherence threshold
   * - 0x030
     - ``TARGET_DEV``
     - RW, S
     - 0
     - 7:0 target deviation
   * - 0x034
     - ``DEFAULT_FREQ``
     - RW, S
     - 0
     - 2:0 default frequency bin
   * - 0x038
     - ``OUT_SHIFT``
     - RW, S
     - 0
     - 4:0 output shift
   * - 0x03C
     - ``OUT_OFFSET``
     - RW, S
     - 0
     - 7:0 output offset, unsigned
   * - 0x040
     - ``FILL_VALUE``
     - RW, S
     - 0
     - 7:0 value of background pixels
   * - 0x044
     - ``FRAME_BASE``
     - RW, S
     - 0
     - 31:0 frame address, memory-attached build only, reads 0 in the other
   * - 0x048
     - ``IMAGE_BASE``
     - RW, S
     - 0
     - 31:0 enhanced image address
   * - 0x04C
     - ``MAP_BASE``
     - RW, S
     - 0
     - 31:0 block map address
   * - 0x050
     - ``KERNEL_BASE``
     - RW
     - 0
     - 31:0 kernel address, memory-attached build only, reads 0 in the other
   * - 0x054
     - ``MODE``
     - RW, S
     - 0
     - 0 BLEND, filter with kernels blended per pixel (blend mode, see Pass 3),
       1 QUAD, also write the odd image (quad mode, see Pass 3),
       2 THIN, also write the binary image and the skeleton (thin mode, see
       Binarization and thinning)
   * - 0x058
     - ``ODD_BASE``
     - RW, S
     - 0
     - 31:0 odd image address
   * - 0x05C
     - ``ODD_SHIFT``
     - RW, S
     - 0
     - 4:0 odd output shift
   * - 0x060
     - ``ODD_KERNEL_BASE``
     - RW
     - 0
     - 31:0 odd kernel address, memory-attached build only, reads 0 in the other
   * - 0x064
     - ``THIN_CTRL``
     - RW, S
     - 0
     - 7:0 THRESHOLD, 8 POLARITY, 19:16 MAX_ITER (0 to 15)
   * - 0x068
     - ``BIN_BASE``
     - RW, S
     - 0
     - 31:0 binary image address
   * - 0x06C
     - ``SKEL_BASE``
     - RW, S
     - 0
     - 31:0 skeleton address
   * - 0x070
     - ``THIN_STATUS``
     - RO
     - 0
     - 3:0 ITERATIONS, 8 CONVERGED, of the last job with ``MODE.THIN`` set
   * - 0x080 to 0x09C
     - ``CYCLES``
     - RO
     - 0
     - job and phase cycle counters, see below
   * - 0x0A0
     - ``LOAD_WAITS``
     - RO
     - 0
     - pass 3 cycles spent waiting for a coefficient load, see below
   * - 0x0A4
     - ``CYCLES``
     - RO
     - 0
     - pass 4 cycle counter, see below
   * - 0x0C0 to 0x0EC
     - ``ENABLES``
     - RO
     - 0
     - clock-enable counters, see below
   * - 0x0F0
     - ``ENABLES``
     - RO
     - 0
     - clock-enable counter of the thinning unit, see below
   * - 0x2000 to 0x38FC
     - kernel window
     - RW
     - none
     - even kernels, sensor-attached build only, see below
   * - 0x4000 to 0x58FC
     - odd kernel window
     - RW
     - none
     - odd kernels, sensor-attached build only, see below

An access to an address from 0x4000 to 0x7FFF outside the odd kernel window
(0x5900 to 0x7FFF) is refused with PSLVERR in both builds, without a wait
state and in every state of the block, and a write there changes nothing.
Below 0x4000 the rule for unmapped addresses above holds, so 0x3900 to 0x3FFC
read as 0 and ignore writes.

The low byte of ``ID`` counts the revision of the block as an ASCII digit.
Revision 2 ("NGB2") and later have ``MODE.QUAD``, and revision 3 ("NGB3") and
later have ``MODE.THIN`` with ``THIN_CTRL``, ``BIN_BASE``, ``SKEL_BASE``,
``THIN_STATUS`` and the counters at 0x0A4 and 0x0F0. On an earlier revision
these offsets read as 0 and ignore writes.

``STATUS.BUSY`` is high while a job runs and ``STATUS.KLOAD_BUSY`` while a
kernel load of either set runs, from the edge that accepts the command. A
``STATUS`` read whose access phase ends on the edge that sets DONE, ERROR,
ABORTED or KLOAD_DONE already shows the bit low, while an ``IRQ_STATUS`` read
on that edge does not yet show the end bit. An ``IRQ_STATUS`` read after a
``STATUS`` read that shows the bit low shows the end bit. ``STATUS.KVALID``
reads as ``KVALID.EVEN``, ``STATUS.KVALID_ODD`` as ``KVALID.ODD``, and
``STATUS.STOPPED`` is high while the Q-channel is in the stopped state, that is
while ``o_qacceptn`` is low.

``STATUS.PHASE`` holds the phase code of the running job or kernel load of
either set, with the timing of BUSY: 0 idle, 1 check, 2 fill, 3 pass 1,
4 field, 5 pass 2, 6 fill-in, 7 pass 3, 8 drain, 9 abort drain, 10 kernel
load, 11 pass 4. Phase 11 appears only in a job with ``MODE.THIN`` set, between
pass 3 and the drain.

``MODE.BLEND`` chooses how pass 3 filters the job. With BLEND clear, plain
mode, every pixel is filtered with the kernel of its own block, and the output
bytes, map records and counters are those of a block without the register.
With BLEND set, each pixel is filtered with the kernels of the blocks around
it (blend mode, see Pass 3). BLEND is shadowed at START like the other job
registers, so a write during a job takes effect at the next one.

``MODE.QUAD`` adds the odd image to a job in either mode (quad mode, see Pass
3). With QUAD clear the job writes exactly what it writes without the bit,
with the same counters. ``ODD_BASE``, ``ODD_SHIFT`` and the odd kernels are
then not used, and neither ``KVALID.ODD`` nor the alignment of ``ODD_BASE`` is
checked. With QUAD set the enhanced image and the map are byte for byte those
of the same job with QUAD clear, and the odd image is written beside them.
Pass 3 then takes longer (see Counters), and the cycle counters and clock
enables differ from those of the job with QUAD clear. All four combinations of
BLEND and QUAD work. QUAD is shadowed at START like BLEND.

``MODE.THIN`` adds binarization and thinning to a job in any combination of
BLEND and QUAD (thin mode, see Binarization and thinning). With THIN clear the
job writes exactly what it writes without the bit, with the same cycle and
clock-enable counters. ``THIN_CTRL``, ``BIN_BASE`` and ``SKEL_BASE`` are then
not used, their alignment is not checked, the counters at 0x0A4 and 0x0F0 read
0 after the job, and ``THIN_STATUS`` keeps its value. With THIN set the
enhanced image, the odd image and the map are byte for byte those of the same
job with THIN clear, and pass 3 takes the same number of cycles. Pass 4 then
follows pass 3, and the binary image and the skeleton are written beside the
other outputs. THIN is shadowed at START like BLEND, and so are the fields of
``THIN_CTRL``, ``BIN_BASE`` and ``SKEL_BASE``.

``THIN_STATUS`` reports the last job with THIN set. It is cleared on the edge
that accepts a START with ``MODE.THIN`` set, also when that job then fails its
checks, and written on the edge described in Pass 4 status when pass 4 ends
normally. A START with THIN clear, an abort, an error and a pass 4 that is
stopped leave it as it is, so a job with THIN set that ends before its pass 4
is over leaves it at zero. Reset clears it.

Commands
~~~~~~~~

You write ``CTRL`` with exactly one command bit set. A write with more than one
command bit set is refused with PSLVERR and does nothing. A write of 0 does
nothing.

.. list-table::
   :header-rows: 1

   * - Command
     - Accepted when
     - Effect
   * - START
     - no job or kernel load is active and the Q-channel is in run or denied
     - shadows the job registers, clears the counters, clears ``THIN_STATUS``
       when ``MODE.THIN`` is set, and starts a job
   * - ABORT
     - always
     - ends a running job as aborted, and is ignored when no job runs
   * - KLOAD
     - memory-attached build, no job or kernel load is active and the
       Q-channel is in run or denied
     - clears ``KVALID.EVEN`` and loads the 40 even kernels from
       ``KERNEL_BASE`` into kernel SRAM words 0 to 399
   * - KLOAD_ODD
     - memory-attached build, no job or kernel load is active and the
       Q-channel is in run or denied
     - clears ``KVALID.ODD`` and loads the 40 odd kernels from
       ``ODD_KERNEL_BASE`` into kernel SRAM words 400 to 799

A refused command is answered with PSLVERR and changes nothing. KLOAD and
KLOAD_ODD are always refused in the sensor-attached build. A write to ``CTRL``
without ``i_pstrb[0]`` carries no command and is never refused, whatever bits
it holds. ABORT during a kernel load of
either set is ignored.

KLOAD_ODD follows every rule of KLOAD in this document. One kernel load runs
at a time, so either command is refused while a load of either set or a job
is active, and START is refused while either load runs. APB takes one access
at a time, so two commands never meet in one cycle, and a command that ends
its access phase on the edge that sets KLOAD_DONE meets no running load.
KLOAD_ODD is a kernel load in every rule of the Q-channel. It ends with
KLOAD_DONE, and also with ERROR when it failed, with the causes, addresses and
read checks of KLOAD. Its ALIGN check is on ``ODD_KERNEL_BASE``. KLOAD_DONE
and the error causes do not tell which set was loaded, so remember which
command you gave, or read ``STATUS.KVALID`` and ``STATUS.KVALID_ODD`` after
KLOAD_DONE.

When a unit error and an ABORT command arrive in the same cycle, the job ends
with ERROR. At the ports this is the case when the APB access phase of the
ABORT write ends on the rising edge that takes the failing response. That
response is an R beat with an error or a protocol fault, a B response with
SLVERR or DECERR, or the stream beat that makes the frame malformed. An ABORT
one edge earlier, or any edge before that, ends the job as ABORTED, and a
failing read beat or write response taken later only reaches the log. No
stream beat is taken after the ABORT, because ``o_tready`` is low from the edge
that ends its access phase on. An ABORT one edge later, or on any later edge,
finds the job already draining for the error and is ignored, so the job ends
with ERROR.

A job runs until the edge that sets DONE in ``IRQ_STATUS``. An ABORT accepted
on any earlier edge ends the job as ABORTED, even when the last write response
has already been taken and the image and map are complete in memory. An ABORT
accepted on the edge that sets DONE, or later, is ignored and the job ends with
DONE. Only DONE tells you that the image and map, in quad mode the odd
image, and in thin mode the binary image and the skeleton, are complete.

No job runs from the edge that sets DONE, ERROR or ABORTED on. A START, KLOAD
or KLOAD_ODD whose access phase ends on that edge or later meets no running
job, and one that ends on an earlier edge is refused. The same holds for a
kernel load and the edge that sets KLOAD_DONE. A write to ``KVALID`` follows
the same rule, and so does a kernel window access by the first cycle of its
access phase. A window access whose first access cycle ends on that edge or
later is carried out, and one whose first access cycle ends on an earlier edge
is refused.

Interrupt and error log
~~~~~~~~~~~~~~~~~~~~~~~

A job ends with exactly one of DONE, ERROR or ABORTED set in ``IRQ_STATUS``. A
kernel load ends with KLOAD_DONE, and also with ERROR when it failed. ``o_irq``
is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. It is driven from a
flop and follows the status by one cycle. Writing 1 to a status bit clears it.
If a bit is set and cleared in the same cycle, it stays set.

The error log keeps the first error since it was last cleared. When an error
occurs with ``ERR_CAUSE.CAUSE`` at zero, the cause and address are stored.
When the log is already full, only ``OVERFLOW`` is set. Any write to
``ERR_CAUSE`` clears cause, overflow and ``ERR_ADDR``, whatever its strobes.

An error reported at a port is logged on the second rising edge after the edge
that took the failing R beat, B response or stream beat. A read of
``ERR_CAUSE`` whose access phase ends on that logging edge still returns the
old value, and a read ending on the next edge returns the new one. A failed
check at START, KLOAD or KLOAD_ODD is logged on the edge that sets ERROR, two
edges after the command. Every error is in the log by the edge that sets its
ERROR status bit, so when you see ERROR the log is complete. A clear whose
access phase ends on the logging edge leaves the error stored, and a clear on
any later edge removes it. This holds when the log is already full too. The
clear then removes the error held before it, and the error logged on that edge
is stored as the first one, with its cause and address and with ``OVERFLOW``
clear. An error that finds the log full sets ``OVERFLOW`` on its own logging
edge, so a read ending on that edge still shows ``OVERFLOW`` clear.

``ERR_CAUSE`` and ``ERR_ADDR`` are written on the same edge and then hold
until the log is cleared. A later error sets only ``OVERFLOW``. Read
``ERR_CAUSE`` first. If its CAUSE is zero the log was empty and ``ERR_ADDR``
means nothing, because an error logged between your two reads can show its
address beside the empty cause. If CAUSE is nonzero, ``ERR_ADDR`` read
afterwards belongs to that cause. An error logged between your read of
``ERR_CAUSE`` and your clearing write is lost, ``OVERFLOW`` included, so clear
the log when no job or kernel load is active. Such an error is one logged on
the edge that ends your read or on a later edge before the one that ends your
clear.

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - ``ERR_ADDR``
     - Raised when
   * - 1
     - SIZE
     - 0
     - at START, width not in 64 to 256 or height not in 64 to 400, or either
       not a multiple of 16
   * - 2
     - ALIGN
     - 0
     - at START, a used base address has bits 2:0 set, or at KLOAD or
       KLOAD_ODD the base of that load has
   * - 3
     - KERNELS
     - 0
     - at START, ``KVALID.EVEN`` is clear, or ``MODE.QUAD`` is set and
       ``KVALID.ODD`` is clear
   * - 4
     - READ
     - burst address
     - a frame read returned SLVERR or DECERR
   * - 5
     - KERNEL_READ
     - burst address
     - a kernel read of either set returned SLVERR or DECERR
   * - 6
     - WRITE
     - burst address
     - a write response was SLVERR or DECERR
   * - 7
     - FRAME
     - 0
     - the sensor stream sent a malformed frame
   * - 8
     - PROTOCOL
     - burst address, or 0
     - a frame or kernel read burst ended with ``i_rlast`` on another beat
       than its last, or an R beat arrived with no burst outstanding (address
       0)

The checks at START run in the order SIZE, ALIGN, KERNELS, and the first that
fails is the cause. The used base addresses are ``FRAME_BASE`` (memory-attached
build only), ``IMAGE_BASE``, ``MAP_BASE``, ``ODD_BASE`` when ``MODE.QUAD`` is
set, and ``BIN_BASE`` and ``SKEL_BASE`` when ``MODE.THIN`` is set. A failed
check ends the job two cycles after START with ERROR and no bus traffic. A
START with THIN set that fails its checks has cleared ``THIN_STATUS`` on the
edge that accepted it, so ``THIN_STATUS`` reads 0 after that job.

Counters
~~~~~~~~

Every counter is 32 bits, cleared when a START is accepted, and holds its value
after the job. They count cycles while ``STATUS.BUSY`` is high, so a kernel
load neither clears nor advances them. A START that fails its checks is
accepted and clears them, and a refused START clears nothing. A job that leaves
pass 3 for the abort drain stops counting pass 3 cycles and ``LOAD_WAITS``, so
both keep the count up to the ABORT or error. A job that leaves pass 4 for the
abort drain likewise stops counting pass 4 cycles. A read of a counter returns its
value in the access phase, without a cycle counted on the edge that ends the
access, so reads on successive edges differ by at most one.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counts cycles
   * - 0x080
     - of the whole job
   * - 0x084
     - in the fill phase
   * - 0x088
     - in pass 1
   * - 0x08C
     - in the field phase
   * - 0x090
     - in pass 2
   * - 0x094
     - in the fill-in phase
   * - 0x098
     - in pass 3
   * - 0x09C
     - in the drain phase (including an abort drain)
   * - 0x0A0
     - in pass 3 in which a strip waits at the filter's issue point because a
       coefficient file it needs is not yet assigned or not yet loaded
       (``LOAD_WAITS``). A cycle in which the strip also waits for block
       records, normalized rows or write space is not counted. Always 0 in
       plain mode, with ``MODE.QUAD`` set or clear
   * - 0x0C0 + 4u
     - with the clock enable of unit u high: 0 fill, 1 frame buffer,
       2 grad, 3 orient, 4 segm, 5 freq, 6 kernel bank, 7 gabor, 8 write DMA,
       9 block map
   * - 0x0A4
     - in pass 4 (phase 11). Always 0 with ``MODE.THIN`` clear
   * - 0x0E8
     - with the gabor adder-tree clock enable high
   * - 0x0EC
     - with the gabor normalization clock enable high
   * - 0x0F0
     - with the clock enable of unit 10, the thinning unit, high. Always 0
       with ``MODE.THIN`` clear

The job cycle count minus the fill count is the figure of the cycle target,
which is measured with every ``MODE`` bit clear.

With ``MODE.THIN`` set the pass 3 count equals that of the same job with THIN
clear. The thinning unit's clock is enabled in every cycle of pass 3 and of
pass 4, and in the first cycle of the abort drain. The counter at 0x0F0 is
therefore the sum of the pass 3 and pass 4 counts, plus 1 when the job entered
the abort drain, whichever phase it left for it. The write DMA clock (unit 8) is
also enabled in every cycle of pass 4. Pass 4 cycles are bounded in Pass 4
cycles.

Pass 3 begins with a normalization pre-pass. It normalizes each tile of 16 rows
by 8 columns that a foreground output reads, in about 19 cycles per tile,
writes it back to the frame buffer, and skips the other tiles. Only block row 0
is normalized before the first strip. The later block rows are normalized in
the frame-buffer cycles that the strips leave free. With the write channel
always ready the pass 3 count is therefore 2W + 28 cycles per strip plus the
time of block row 0 and a short tail. In blend mode an output column whose
pixels use ``K`` distinct kernels takes ``2K`` cycles instead of 2, and a
column of a background block takes 2, so a strip takes 28 plus the sum of
``2K`` over its ``W`` columns, plus any cycles it waits for a coefficient load.
In quad mode a foreground output column takes 4 cycles in plain mode and
``4K`` in blend mode, and a column of a background block still takes 2, so a
strip takes 28 plus the sum over its ``W`` columns of ``P(c)``, with ``P = 2``
for a background column and ``4K`` for a foreground one (``K = 1`` in plain
mode), plus any cycles it waits for a coefficient load. The normalization
enable is high only while the pre-pass works, before and during the strips.

Strip ``s`` computes output rows ``2s`` and ``2s + 1`` from rows ``2s - 7`` to
``2s + 8``, clamped to the frame. Every tile of the block row that holds row
``min(2s + 8, H - 1)``, and of every block row above it, is written back before
strip ``s`` reads its first tile.

Kernel window
~~~~~~~~~~~~~

In the sensor-attached build the even kernels appear at 0x2000 to 0x38FC.
Byte offset ``a = PADDR - 0x2000`` addresses SRAM word ``a / 16``, 32-bit lane
``(a / 4) mod 4`` (lane 0 is bits 31:0). Writes honour ``i_pstrb``. A read
returns the lane as written, ignored bits included. An access that is carried
out takes 3 wait states. A reset on the edge that ends the
setup phase of a window write, or on either of the next two edges, leaves the
word unchanged. From the third edge on, the write has reached the SRAM, and the
word is written although the transfer does not complete. It is refused with PSLVERR while a job is active and
in the stopped state, and in the memory-attached build it is always refused. A
refused access completes without a wait state and changes nothing. Writing the
window does not change ``KVALID``. Set ``KVALID.EVEN`` once all 400 words are
written.

The odd kernels appear at 0x4000 to 0x58FC under the same rules, in the
sensor-attached build only. Byte offset ``a = PADDR - 0x4000`` addresses SRAM
word ``400 + a / 16``, lane ``(a / 4) mod 4``, so odd kernel ``q``, word ``w``
is at ``0x4000 + 16 (10 q + w)``. Writing it does not change ``KVALID.ODD``.
Set that bit once all 400 odd words are written. A window access of either set
is refused during a job, also one that the job would not read.

The odd window takes the addresses that a 14-bit interconnect would have
folded onto the registers. An address ``0x4000 + r``, with ``r`` a register
offset, is an odd kernel word and never reaches register ``r``. A write to
0x4004, for example, writes lane 1 of SRAM word 400 and starts no job. Make
sure that the interconnect passes all 15 address bits.

Job sequence
------------

A job runs these phases in order. Each starts when the one before has ended.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
   * - check
     - configuration checks, one cycle
   * - fill
     - the frame enters the frame buffer
   * - pass 1
     - gradients and block sums, at 4 pixels per cycle
   * - field
     - orientation smoothing of the last blocks, close and open of the mask
   * - pass 2
     - frequency of every foreground block
   * - fill-in
     - frequency of failed blocks from their neighbours, final bins written
   * - pass 3
     - normalization of block row 0 written back to the frame buffer, then
       Gabor filter and image writes (in quad mode of both images), with the
       later block rows normalized beside the strips
   * - pass 4
     - with ``MODE.THIN`` set only, thinning passes over the binary image,
       with the writes of the binary image and the skeleton
   * - drain
     - image and bit-image bursts still in the write buffer, map writes, last
       write responses

When a read or write error occurs, or ABORT is written, the job leaves its
phase for the abort drain. No new AXI burst is issued, issued write bursts get
all their data, and every outstanding response is collected. The job enters the
abort drain on the edge that accepts an ABORT, and no new address appears on AR
or AW after that edge, although one can still appear on it. After an error no
new address appears from the edge that takes the failing read beat or write
response, and the job enters the abort drain on the next edge. An address that
is already valid stays valid until it is accepted. The job then ends with ERROR
or ABORTED. What was written before is left in memory. An error whose response
is taken after the edge of the ABORT only reaches the error log, and an ABORT
written during the drain that follows an error is ignored, so that job ends
with ERROR.

A job that ends with DONE has written every byte of the image and the map,
in quad mode of the odd image, and in thin mode of the binary image and the
skeleton, exactly once and nothing else.

Memory formats
--------------

Frame
~~~~~

In the memory-attached build the frame is ``H`` rows of ``W`` bytes from
``FRAME_BASE``, with no gap between rows. Pixel (row ``y``, column ``x``) is at
byte ``FRAME_BASE + y * W + x``.

Image
~~~~~

The enhanced image has the same layout from ``IMAGE_BASE``. In quad mode the
odd image has the same layout from ``ODD_BASE``, one two's complement byte per
pixel. The images, the bit images of thin mode, the map and, in the
memory-attached build, the frame must not overlap and must not wrap past the
top of the 32-bit address space. The block does not check this.

Bit images
~~~~~~~~~~

In thin mode the binary image is written from ``BIN_BASE`` and the skeleton
from ``SKEL_BASE``. Both hold 1 bit per pixel, 1 for ridge and 0 for valley or
background. A row takes ``R = 8 * ceil(W / 64)`` bytes, so 8, 16, 24 or 32.
Row ``y`` starts at ``base + y * R`` with no gap between rows, and pixel ``x``
of the row is bit ``x mod 8`` of byte ``x / 8``. A 64-bit little-endian beat
therefore holds 64 pixels, pixel ``x`` at bit ``x mod 64``. The bits past
``W`` in the last beat of a row are 0, and they are written. Each bit image is
``H * ceil(W / 64)`` beats long. At 80 x 80, for example, a row is one full
beat and one beat with pixels 64 to 79 in bits 15:0 and zeros above.

Map
~~~

The map holds ``(W / 16) * (H / 16)`` records of 32 bits in raster block order
from ``MAP_BASE``, little endian. When the count is odd, the last beat has
strobes 0x0F.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - orientation bin
   * - 6:4
     - frequency bin
   * - 7
     - foreground
   * - 15:8
     - coherence
   * - 23:16
     - block mean
   * - 31:24
     - block gain, unsigned with 5 fraction bits

Kernels
~~~~~~~

The 40 canonical kernels take 6,400 bytes. Kernel ``q = 8 * o + f`` has
canonical orientation ``o`` (0 to 4) and frequency bin ``f`` (0 to 7) and fills
128-bit words ``10q`` to ``10q + 9``. Word ``w`` holds coefficients ``12w`` to
``12w + 11``, coefficient ``12w + j`` in bits ``10j + 9 : 10j`` as a two's
complement number. Bits 127:120 of words 0 to 8 are ignored. Word 9 holds
coefficients 108 to 112 and its upper bits are ignored. A word is 16
little-endian bytes at byte offset ``16 * (10q + w)``, in memory from
``KERNEL_BASE`` and in the kernel window.

The 40 odd kernels have the same order and format, in memory from
``ODD_KERNEL_BASE`` and in the odd kernel window, and fill kernel SRAM words
400 to 799. An odd kernel is point-antisymmetric, so coefficients 0 to 111
describe it. Its coefficient 112, the centre, is ignored and taken as 0.

AXI and stream behaviour
------------------------

Read master
~~~~~~~~~~~

The frame is read in INCR bursts of at most 16 beats of 8 bytes, in ascending
address order. A burst never crosses a 4 KB boundary or the end of a frame row.
At most 4 bursts are outstanding (address accepted, last beat not yet
received). ``o_rready`` is high whenever the read master is active. A kernel
load reads 6,400 bytes from ``KERNEL_BASE``, or from ``ODD_KERNEL_BASE`` for
KLOAD_ODD, under the same rules without row ends. When a beat returns SLVERR or
DECERR, the address of its burst is logged once, however many of its beats
fail. Later failing beats of that burst do not set ``OVERFLOW``. A failing beat
of another burst is a new error and sets it. Beats before the first failing
beat are written, and the failing beat and the later beats are not. No further
burst is issued, the outstanding bursts are received and discarded, and the job
or load ends with an error. A failing frame beat, the last one included, ends
the job before pass 1, so the pass 1 counter stays 0. A failed kernel load
leaves the ``KVALID`` bit of its set clear. A successful one sets that bit and
KLOAD_DONE.

The read master counts the beats of every burst against its ``o_arlen``. A
burst ends at its last beat by count or at the first beat with ``i_rlast``,
whichever comes first. If the two differ, because ``i_rlast`` is set on an
earlier beat or missing on the last one, the burst has a protocol error. A beat
that arrives while the read master is active but no burst is outstanding is a
protocol error too, and is discarded. A protocol error is logged once with
cause PROTOCOL and the address of its burst (0 for a beat with no burst
outstanding). If a beat has both a protocol error and an error response, the
cause is PROTOCOL. Such a beat is one error, so it is logged once and does not
set ``OVERFLOW``. Beats of the failing burst up to the one that showed the
error are written to their own addresses, and nothing is written after it. A
failing beat that also returned SLVERR or DECERR is not written. In a kernel
load, under either kind of error, the SRAM takes whole 16-byte words, and a
word is written only together with its second beat. A word whose first beat
shows the error, or whose second beat is not written or never comes, is not
written. The master then issues no further burst, receives and discards the
outstanding bursts by the same rule, and the job or kernel load ends with
ERROR. A kernel load that fails this way leaves the ``KVALID`` bit of its set
clear.

Write master
~~~~~~~~~~~~

Image rows and odd image rows are written in INCR bursts of at most 16 beats
that never cross a 4 KB boundary or the end of a row. The map is written in
INCR bursts of at most 16 beats that never cross a 4 KB boundary and may span
block rows. Beats of both images have all strobes set. At most 4 bursts are
outstanding (address issued, response not yet received), shared by the image,
the odd image, the bit images and the map, all with ID 0. An address is issued
only when all the data of its burst is in the write buffer, so every issued
burst completes. Write data may appear before its address. The order of bursts
is free, between the two images and the map as well as within each, but every
burst's data follows the order of the addresses. ``o_bready`` is high whenever
the write master is active.

In thin mode the binary image and the skeleton are written under the same rules
in INCR bursts of 1 to 16 beats that never cross a 4 KB boundary. Their rows
are contiguous, so a bit-image burst may span rows. Every beat has all strobes
set. The bursts of each bit image are issued in address order, and their order
relative to the bursts of the other images is free. The map keeps its place in
the job. Its bursts start in the drain phase, after pass 4, as they do after
pass 3 with THIN clear. A full write channel stalls pass 4 and never pass 3.
On SLVERR or DECERR the burst address is logged, no further address is issued,
the issued bursts complete and their responses are collected, and the job ends
with ERROR. Every failing response is an error of its own, so a second one sets
``OVERFLOW``.

Sensor stream
~~~~~~~~~~~~~

``o_tready`` is high only while a job is in its fill phase. Beats that arrive
before the first beat with ``i_tuser`` are dropped. From that beat on, ``H``
lines of ``W / 2`` beats are taken. ``i_tlast`` must be set on the last beat of
every line and on no other beat, and ``i_tuser`` on the first beat only. A beat
that breaks either rule makes the frame malformed: the capture stops,
``o_tready`` falls, and the job ends with ERROR and cause FRAME before pass 1,
so nothing is written. Beats after the last line are not taken.

An ABORT stops the capture at once. ``o_tready`` is low from the rising edge
that ends the APB access phase of the ABORT write until the fill phase of the
next job, so that edge is the last one that can take a beat of the aborted
job. A beat taken on it is checked like any other, and when it makes the
frame malformed the job ends with ERROR, as the Commands section describes. A
beat offered after that edge is left waiting for the next job, and the
aborted job logs nothing for it.

Algorithm
---------

All arithmetic is exact integer arithmetic. ``>>`` on a signed value is an
arithmetic shift (floor). ``W`` and ``H`` are the shadowed width and height,
``BW = W / 16`` and ``BH = H / 16``. Block ``(br, bc)`` holds pixels ``16br`` to
``16br + 15`` by ``16bc`` to ``16bc + 15`` and has index ``b = br * BW + bc``.
``p(y, x)`` is the frame pixel. ``P(y, x) = p(clamp(y, 0, H - 1), clamp(x, 0,
W - 1))`` replicates the border.

Angle convention
~~~~~~~~~~~~~~~~

``x`` is the column and grows to the right, ``y`` is the row and grows
downward. Angles are measured from +x toward +y. A ridge direction of 0 degrees
means horizontal ridges. Orientation bin ``k`` (0 to 15) is centred on a ridge
direction of ``11.25 * k`` degrees.

Pass 1 sums
~~~~~~~~~~~

For every pixel of the frame::

    gx = P(y-1,x+1) + 2 P(y,x+1) + P(y+1,x+1) - P(y-1,x-1) - 2 P(y,x-1) - P(y+1,x-1)
    gy = P(y+1,x-1) + 2 P(y+1,x) + P(y+1,x+1) - P(y-1,x-1) - 2 P(y-1,x) - P(y-1,x+1)

For every block, over its 256 pixels: ``GXX = sum gx^2``, ``GYY = sum gy^2``,
``GXY = sum gx * gy``, ``S1 = sum p``, ``S2 = sum p^2``.

Block vector and coherence
~~~~~~~~~~~~~~~~~~~~~~~~~~

::

    vx = (GXX - GYY) >> 10
    vy = (2 * GXY) >> 10
    t  = (GXX + GYY) >> 10

The coherence is ``coh = 0`` if ``t = 0``, else ``min(255, floor(155 * m / t))``
where ``m`` is the magnitude from the CORDIC below applied to ``(vx, vy)``.

CORDIC
~~~~~~

The CORDIC takes integers ``(x, y)`` and gives a magnitude ``m`` and a 16-bit
angle ``z`` in units of 360/65536 degrees::

    if x < 0: x, y, z = -x, -y, 32768  else: z = 0
    for i in 0 .. 13:
        if y >= 0: x, y, z = x + (y >> i), y - (x >> i), z + A[i]
        else:      x, y, z = x - (y >> i), y + (x >> i), z - A[i]
    m = x, z = z mod 65536

with ``A = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1``.
Both assignments of each step use the values from before the step.

Smoothing and orientation bin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each block's vector is smoothed with the weights ``w(i) w(j)``,
``w = 1, 2, 3, 2, 1``, over the 5 x 5 blocks around it. Blocks outside the
frame are left out of the sum::

    sx = sum over di, dj in -2..2 of w(di+2) w(dj+2) vx(br+di, bc+dj)
    sy = the same for vy

If ``sx = sy = 0`` the orientation bin is 0. Otherwise the CORDIC is applied to
``(sx, sy)`` and the bin is ``((z + 34816) mod 65536) >> 12``. The doubled
angle ``z`` maps to the ridge direction ``z / 2 + 90`` degrees, so the bins are
centred on multiples of 11.25 degrees, an angle exactly on a bin edge belongs
to the upper bin, and bin 15 wraps to bin 0. Note that the CORDIC angle is
always odd while the bin edges are even, so no vector lands exactly on an edge.
The nearest angles are one unit either side of it.

Segmentation
~~~~~~~~~~~~

::

    mean     = (S1 + 128) >> 8
    variance = (256 * S2 - S1^2) >> 16
    raw      = variance >= VAR_THRESHOLD and coh >= COH_THRESHOLD

The raw mask of ``BH x BW`` bits is closed, then opened, with a 3 x 3 square:
``final = D(E(E(D(raw))))``. The dilation ``D`` sets a block if any block of
its 3 x 3 neighbourhood inside the frame is set. The erosion ``E`` sets a block
if every block of its 3 x 3 neighbourhood inside the frame is set. Blocks
outside the frame take no part in either operation. The final bit is the
record's foreground bit. Orientation, coherence, mean and gain are computed
and written for background blocks as for any other.

Gain
~~~~

The gain is ``target deviation / sqrt(variance)`` with 5 fraction bits. If
``variance = 0`` the gain is 255. Otherwise choose ``e`` in -4 to 2 so that
``m = variance << (-2e)`` for ``e <= 0``, or ``m = variance >> (2e)`` for
``e > 0``, lies in 256 to 1023. Then::

    y0   = R[(m >> 4) - 16]
    a    = y0 * y0
    b    = (m * a) >> 16
    y1   = (y0 * (196608 - b)) >> 17
    gain = min(255, (TARGET_DEV * y1 + 2^(10+e)) >> (11 + e))

The table ``R`` holds ``round(65536 / sqrt(16 i + 8))`` for ``i`` = 16 to 63::

    4033 3917 3809 3710 3619 3533 3454 3380 3310 3245 3183 3124 3069 3017 2967 2919
    2874 2831 2789 2750 2712 2675 2641 2607 2574 2543 2513 2484 2456 2429 2403 2377
    2353 2329 2306 2283 2261 2240 2219 2199 2180 2161 2142 2124 2106 2089 2072 2056

Frequency
~~~~~~~~~

Pass 2 visits the final foreground blocks. Block ``(br, bc)`` with orientation
bin ``k`` is sampled on a 32 x 16 grid centred at ``cx = 16bc + 8``,
``cy = 16br + 8``, with ``i`` running across the ridges and ``j`` along them::

    u = i - 16, v = j - 8           for i in 0..31, j in 0..15
    X = clamp((256 cx + u S[k] + v C[k] + 128) >> 8, 0, W - 1)
    Y = clamp((256 cy - u C[k] + v S[k] + 128) >> 8, 0, H - 1)
    sig[i] = sum over j of p(Y, X)

with ``C[k] = round(256 cos(11.25 k degrees))`` and ``S[k] = round(256 sin(11.25
k degrees))``::

    C = 256 251 237 213 181 142 98 50 0 -50 -98 -142 -181 -213 -237 -251
    S = 0 50 98 142 181 213 237 251 256 251 237 213 181 142 98 50

The signature is smoothed, ``s[i] = sig[i-1] + 2 sig[i] + sig[i+1]`` for ``i``
= 1 to 30. Position ``i`` in 2 to 29 is a peak if ``s[i] > s[i-1]`` and
``s[i] >= s[i+1]``. Let ``n`` be the number of peaks and ``span`` the distance
from the first to the last. The block fails if ``n < 2``, if ``4 span < 20 (n -
1)`` or if ``4 span > 60 (n - 1)``. Otherwise its bin is the number of edges
``E = 25, 30, 35, 40, 45, 50, 55`` with ``4 span >= E (n - 1)``. Bin ``f`` thus
covers mean ridge periods from ``5 + 1.25 f`` to ``6.25 + 1.25 f`` pixels.

The fill-in then runs 4 iterations over all blocks. A block is valid if it is
foreground and has a bin. In each iteration every foreground block that is not
valid looks at the valid blocks among its 8 neighbours inside the frame, as
they were at the start of the iteration. If there are ``c > 0`` of them with bin
sum ``s``, it takes the bin ``floor((2s + c) / (2c))`` and is valid from the
next iteration on. After the 4 iterations every foreground block still not
valid takes ``DEFAULT_FREQ``. Every background block has frequency bin 0.

Kernel of a block
~~~~~~~~~~~~~~~~~

A foreground block with orientation bin ``k`` and frequency bin ``f`` uses
canonical kernel ``q = 8 o + f`` under transform ``t``:

.. list-table::
   :header-rows: 1

   * - Bins ``k``
     - ``o``
     - ``t``
   * - 0 to 4
     - ``k``
     - 0
   * - 5 to 8
     - ``8 - k``
     - 1
   * - 9 to 12
     - ``k - 8``
     - 2
   * - 13 to 15
     - ``16 - k``
     - 3

The kernel coefficient at window offset ``(dr, dc)``, each in -7 to 7, is the
canonical coefficient at offset ``(sr, sc)``:

.. list-table::
   :header-rows: 1

   * - ``t``
     - ``(sr, sc)``
   * - 0
     - ``(dr, dc)``
   * - 1
     - ``(dc, dr)``
   * - 2
     - ``(dc, -dr)``
   * - 3
     - ``(-dr, dc)``
   * - 4
     - ``(-dr, -dc)``
   * - 5
     - ``(-dc, -dr)``
   * - 6
     - ``(-dc, dr)``
   * - 7
     - ``(dr, -dc)``

Canonical offset ``(sr, sc)`` has index ``s = 15 (sr + 7) + (sc + 7)``. If
``s > 112`` the coefficient is number ``224 - s``, else number ``s``.
Transforms 4 to 7 equal 0 to 3 on point-symmetric kernels and are not used by
the bin table.

Odd kernel of a block
^^^^^^^^^^^^^^^^^^^^^

In quad mode a foreground block also uses the odd canonical kernel ``q`` of
the same ``o`` and ``f``, under the same transform. Its coefficient at window
offset ``(dr, dc)`` is ``sigma(k) * C(s)``, with ``(sr, sc)`` and ``s`` from
the tables above and ``C(s)`` from the odd canonical kernel:

.. list-table::
   :header-rows: 1

   * - ``s``
     - ``C(s)``
   * - 0 to 111
     - odd coefficient number ``s``
   * - 112
     - 0
   * - 113 to 224
     - minus odd coefficient number ``224 - s``

An odd coefficient stored as -512 is read as -511, so that every odd
coefficient keeps its magnitude when the table above or the bin sign below
negates it.

The bin sign ``sigma(k)`` makes the odd kernel of every bin take the ridge
normal of the bin's own direction, so that its sign runs continuously over
bins 0 to 15. Transforms 1 and 2 turn the canonical normal into the opposite
of the bin's normal, so they negate.

.. list-table::
   :header-rows: 1

   * - Bins ``k``
     - ``t``
     - ``sigma(k)``
   * - 0 to 4
     - 0
     - +1
   * - 5 to 8
     - 1
     - -1
   * - 9 to 12
     - 2
     - -1
   * - 13 to 15
     - 3
     - +1

Between bin 15 (168.75 degrees) and bin 0 the normal turns by 180 degrees,
because an orientation is only known modulo 180 degrees. In plain mode the odd
responses of two neighbouring blocks on either side of that seam therefore have
opposite signs for the same ridge.

Pass 3
~~~~~~

Every pixel is normalized with the mean and gain of its own block::

    n(y, x) = clamp((((p(y, x) - mean) * gain) + 16) >> 5, -128, 127)

For an output pixel ``(y, x)`` in a background block the output is
``FILL_VALUE``. In a foreground block with kernel ``K``::

    acc = sum over dr, dc in -7..7 of K(dr, dc) * n(clamp(y + dr, 0, H - 1), clamp(x + dc, 0, W - 1))
    r   = acc                                   if OUT_SHIFT = 0
    r   = (acc + 2^(OUT_SHIFT - 1)) >> OUT_SHIFT  otherwise
    out = clamp(r + OUT_OFFSET, 0, 255)

``acc`` fits 26 bits. The neighbourhood of an output may reach into background
blocks, whose pixels are normalized like any other.

In quad mode each output pixel also has an odd byte. For a pixel of a
background block it is 0. In a foreground block, ``acc_o`` is the ``acc``
above computed with the block's odd kernel (see Odd kernel of a block), and::

    r_o = acc_o                                    if ODD_SHIFT = 0
    r_o = (acc_o + 2^(ODD_SHIFT - 1)) >> ODD_SHIFT   otherwise
    odd = clamp(r_o, -128, 127)

``acc_o`` fits 26 bits, as ``acc`` does. ``odd`` is written as a two's
complement byte at the pixel's place in the odd image. There is no offset, and
``FILL_VALUE`` does not apply to the odd image.

Blend mode
^^^^^^^^^^

In blend mode each foreground output mixes the kernels of the four blocks
around it, so the filter no longer changes abruptly at a block edge where the
bins change. You select it per job with ``MODE.BLEND`` (register 0x054, bit 0,
shadowed). With the bit clear every output byte is the plain-mode byte above.
The block records, the normalization, the window and the border replication are
the same in both modes. Of what the block writes, only the output bytes of
foreground blocks change.

Take output pixel ``(y, x)`` in block ``(br, bc)`` and let ``u = y mod 16`` and
``v = x mod 16``. The pixel's distances from the centre of its block, in 32nds
of a block, are ``dy = |2u - 15|`` and ``dx = |2v - 15|``, odd numbers from 1
to 15. The four terms of the pixel are these blocks, with weights in 1,024ths:

.. list-table::
   :header-rows: 1

   * - Term
     - Block
     - Weight
   * - own
     - ``(br, bc)``
     - ``(32 - dy) (32 - dx)``
   * - horizontal
     - ``(br, bc - 1)`` if ``v < 8``, else ``(br, bc + 1)``
     - ``(32 - dy) dx``
   * - vertical
     - ``(br - 1, bc)`` if ``u < 8``, else ``(br + 1, bc)``
     - ``dy (32 - dx)``
   * - diagonal
     - the row of the vertical block and the column of the horizontal block
     - ``dy dx``

The weights of every pixel sum to 1,024. A pixel at a block corner
(``u, v`` in 0 and 15) has 289, 255, 255 and 225, and one of the four pixels at
the centre (``u, v`` in 7 and 8) has 961, 31, 31 and 1.

Each term takes the kernel ``K_j`` of its block, chosen from the block's bins
as in Kernel of a block. A neighbour outside the frame or a background block
takes the kernel of the own block. With ``acc_j`` the ``acc`` of plain mode
computed with ``K_j``::

    S   = sum over the four terms j of W_j * acc_j
    r   = (S + 2^(OUT_SHIFT + 9)) >> (OUT_SHIFT + 10)
    out = clamp(r + OUT_OFFSET, 0, 255)

``S`` fits 37 bits signed. The shift is at least 10, so ``S`` is rounded even
with ``OUT_SHIFT = 0``. Two kernels are equal when their canonical kernel and
transform are equal, which is when the two blocks have the same orientation
and frequency bins. Terms with equal kernels can be merged into one term that
carries the sum of their weights, and ``S`` does not change, because the
products are exact integers. A pixel may therefore use one to four distinct
kernels. An output pixel of a background block is ``FILL_VALUE``, as in plain
mode.

In quad mode the odd byte of a foreground output in blend mode is::

    S_o = sum over the four terms j of sigma_j * W_j * acc_o_j
    r_o = (S_o + 2^(ODD_SHIFT + 9)) >> (ODD_SHIFT + 10)
    odd = clamp(r_o, -128, 127)

``acc_o_j`` is ``acc_o`` computed with the odd kernel of term ``j``, and the
weights are those of ``S``. ``sigma_j`` is -1 when the orientation bin ``k_j``
of the term and the bin ``k`` of the own block differ by more than 8, ``|k_j -
k| > 8``, so that the normals of the two are more than 90 degrees apart, and +1
otherwise. Two neighbours across the 0/180-degree seam then add instead of
cancelling. A term whose block is outside the frame or in the background takes
the own block's kernel and also its bin, so its ``sigma_j`` is +1. The bin
stored for a background block is never used. Equal kernels have equal bins,
so terms with equal kernels have equal ``sigma_j`` and merge as in ``S``.
``S_o`` fits 37 bits signed, as ``S`` does, and is rounded even with
``ODD_SHIFT = 0``. The odd byte of a background block is 0.

When the four kernels of a pixel are equal, ``S = 1024 acc`` and the output
equals the plain-mode byte at every ``OUT_SHIFT``. A frame whose foreground
blocks all use one kernel gives the same image in both modes, and so does every
block whose foreground neighbours inside the frame all use its kernel.

The example below is pixel (53, 108) of the test case ``loop_256x400`` with
``VAR_THRESHOLD`` 100, ``COH_THRESHOLD`` 40, ``TARGET_DEV`` 40,
``DEFAULT_FREQ`` 3, ``OUT_SHIFT`` 13 and ``OUT_OFFSET`` 128, as the C model
computes it. Here ``u = 5`` and ``v = 12``, so ``dy = 5`` and ``dx = 9``.

.. list-table::
   :header-rows: 1

   * - Term
     - Block
     - Bins ``(k, f)``
     - Kernel ``(q, t)``
     - Weight
   * - own
     - (3, 6)
     - (15, 4)
     - (12, 3)
     - 621
   * - horizontal
     - (3, 7)
     - (15, 2)
     - (10, 3)
     - 243
   * - vertical
     - (2, 6)
     - (15, 4)
     - (12, 3)
     - 115
   * - diagonal
     - (2, 7)
     - (15, 2)
     - (10, 3)
     - 45

Kernel (12, 3) carries 621 + 115 = 736 and gives ``acc`` = -278,620. Kernel
(10, 3) carries 243 + 45 = 288 and gives ``acc`` = -130,085. So
``S`` = 736 x (-278,620) + 288 x (-130,085) = -242,528,800, ``r`` =
(-242,528,800 + 2^22) >> 23 = -29, and the output byte is 99. Plain mode
gives 94 for the same pixel, from (-278,620 + 2^12) >> 13 = -34.

The odd example below is the same job with ``MODE.QUAD`` set and
``ODD_SHIFT`` 13, as the C model computes it. Pixel (53, 140) has the same
``u``, ``v`` and weights as the pixel above, and its block lies at the
0/180-degree seam. The horizontal and diagonal terms have bin 0, which differs
from the own bin 15 by more than 8, so they take ``sigma_j = -1``.

.. list-table::
   :header-rows: 1

   * - Term
     - Block
     - Bins ``(k, f)``
     - Kernel ``(q, t)``
     - Weight
     - ``sigma_j``
   * - own
     - (3, 8)
     - (15, 2)
     - (10, 3)
     - 621
     - +1
   * - horizontal
     - (3, 9)
     - (0, 2)
     - (2, 0)
     - 243
     - -1
   * - vertical
     - (2, 8)
     - (15, 2)
     - (10, 3)
     - 115
     - +1
   * - diagonal
     - (2, 9)
     - (0, 2)
     - (2, 0)
     - 45
     - -1

Odd kernel (10, 3) carries 621 + 115 = 736 and gives ``acc_o`` = 576,837.
Odd kernel (2, 0) has ``acc_o`` = -594,363 and carries 243 + 45 = 288 with
sign -1. So ``S_o`` = 736 x 576,837 - 288 x (-594,363) = 595,728,576,
``r_o`` = (595,728,576 + 2^22) >> 23 = 71, and the odd byte is 71. With
``sigma_j = +1`` on every term the two kernels would nearly cancel and give
30. Plain mode gives 70 for the same pixel, from (576,837 + 2^12) >> 13.

Binarization and thinning
~~~~~~~~~~~~~~~~~~~~~~~~~

In thin mode (``MODE.THIN``, register 0x054, bit 2, shadowed) the job also
writes a binary image of ridges and valleys and its skeleton, ridges one pixel
wide, for a minutiae extractor that follows ridges and finds endings and
bifurcations by the crossing number. Pass 3 binarizes each enhanced pixel as it
is written. Pass 4 then thins the binary image in place with the
two-subiteration rule of Zhang and Suen and writes both bit images (see Bit
images). The enhanced image, the odd image and the map do not change, and pass
3 takes the cycles it takes with THIN clear.

Binarization
^^^^^^^^^^^^

Let ``e`` be the enhanced byte of pixel ``(y, x)``, the blended byte in blend
mode. With ``T`` = ``THIN_CTRL.THRESHOLD``, the binary pixel is::

    b(y, x) = 0        if the pixel's block is a background block
    b(y, x) = e < T    if the block is foreground and POLARITY = 0
    b(y, x) = e > T    if the block is foreground and POLARITY = 1

The block is that of the pixel itself, with the final foreground bit of the
map record. A background pixel is 0 whatever ``FILL_VALUE`` holds. The odd
image plays no part. With POLARITY 0 and ``T`` = 0, or POLARITY 1 and ``T`` =
255, the binary image is all 0.

Thinning rule
^^^^^^^^^^^^^

For a pixel ``P1`` at ``(y, x)`` the eight neighbours are named:

.. list-table::
   :header-rows: 1

   * - Name
     - Position
     - Direction
   * - ``P2``
     - ``(y - 1, x)``
     - north
   * - ``P3``
     - ``(y - 1, x + 1)``
     - north-east
   * - ``P4``
     - ``(y, x + 1)``
     - east
   * - ``P5``
     - ``(y + 1, x + 1)``
     - south-east
   * - ``P6``
     - ``(y + 1, x)``
     - south
   * - ``P7``
     - ``(y + 1, x - 1)``
     - south-west
   * - ``P8``
     - ``(y, x - 1)``
     - west
   * - ``P9``
     - ``(y - 1, x - 1)``
     - north-west

A neighbour outside the frame is 0. ``B`` is the number of neighbours that are
1, and ``A`` is the number of 0-to-1 steps in the cyclic sequence ``P2, P3,
P4, P5, P6, P7, P8, P9, P2``. A pixel that is 1 is removed (set to 0):

- in the first subiteration when ``2 <= B <= 6``, ``A = 1``,
  ``P2 P4 P6 = 0`` and ``P4 P6 P8 = 0``,
- in the second subiteration when ``2 <= B <= 6``, ``A = 1``,
  ``P2 P4 P8 = 0`` and ``P2 P6 P8 = 0``.

A pixel that is 0 stays 0. Every decision of a subiteration is taken on the
image as it was at the start of that subiteration, so the pixels removed in a
subiteration do not change the other decisions of the same subiteration. An
iteration is the first subiteration followed by the second. It removes a pixel
when either of its subiterations does.

With ``M`` = ``THIN_CTRL.MAX_ITER``, iterations are run one after another
until an iteration removes no pixel or ``M`` iterations have run, whichever
comes first. The image after the last iteration is the skeleton. With ``M`` =
0 no iteration runs and the skeleton equals the binary image. An isolated
pixel (``B = 0``) and the end of a line one pixel wide (``B = 1``) are never
removed, and a line one pixel wide with a right-angle corner is kept whole.
Note that a 2 x 2 square is removed completely in the first subiteration,
because each of its four pixels has ``B = 3`` and ``A = 1``. A bar 3 pixels
high and 7 long, away from the frame edge, loses 10 pixels in the first
subiteration and 7 in the second, and leaves its middle row without the first
pixel and the last two. The next iteration removes nothing, so ITERATIONS is 1
and CONVERGED 1.

Pass 4 status
^^^^^^^^^^^^^

When pass 4 ends normally, ``THIN_STATUS`` is written with:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ITERATIONS (3:0)
     - the number of iterations that removed at least one pixel
   * - CONVERGED (8)
     - 1 when the last iteration run removed no pixel, else 0

With ``n`` iterations run, ITERATIONS is ``n - 1`` and CONVERGED 1 when the
last one removed nothing, and ITERATIONS is ``n`` and CONVERGED 0 when all
``n = M`` iterations removed pixels. With ``M`` = 0 both fields are 0. A binary
image that is all 0 with ``M`` >= 1 gives ITERATIONS 0 and CONVERGED 1. An
image that still changes in iteration ``M`` gives CONVERGED 0 even when
iteration ``M + 1`` would have removed nothing.

``THIN_STATUS`` is written on the edge before the one that ends pass 4 (the
edge on which ``STATUS.PHASE`` turns from 11 to 8, or to 9 when an ABORT is
accepted on it), provided the job is still in pass 4 in the cycle that this
edge ends. Otherwise it keeps the 0 that the
START gave it.

Pass 4 passes
^^^^^^^^^^^^^

Pass 3 writes the binary image into an internal store of 1 bit per pixel, and
pass 4 runs a number of passes over the store, one word of 64 pixels per cycle.
Each pass feeds at most one bit image to the write master, because both share
the one write channel. Every pixel of the binary image comes from pass 3 of the
same job, so no earlier job shows through.

.. list-table::
   :header-rows: 1

   * - ``MAX_ITER``
     - Passes
     - What each pass does and feeds
   * - 0
     - 2
     - pass A reads the store and feeds the binary image, pass B reads it and
       feeds the skeleton, and neither writes the store
   * - 1 to 15
     - ``2 n + 1``, for ``n`` iterations run
     - passes 1 to ``2 n`` are the subiterations in order (odd passes the
       first subiteration of an iteration, even passes the second). Pass 1
       feeds the binary image from the pixels it reads, before its removals.
       The last pass only reads and feeds the skeleton

So pass 4 runs 2 passes with ``MAX_ITER`` 0, at least 3 otherwise, and at most
31 at ``MAX_ITER`` 15. With CONVERGED 1 the iterations run are ITERATIONS + 1,
and with CONVERGED 0 they are ITERATIONS.

Pass 4 cycles
^^^^^^^^^^^^^

With the write channel always ready, one pass over the store takes at most::

    B_pass = H * (ceil(W / 64) + 1) + 32

cycles. When pass 4 begins, up to a strip of image beats from pass 3 can still
be waiting in the write master, and they go out on the W channel first. With
``Q`` such beats of the enhanced and odd images still to be sent when pass 4
begins, the pass 4 count (counter 0x0A4) is at most ``P * B_pass + Q`` for
``P`` passes. At 256 x 400, for example, ``B_pass`` = 2,032, and a job with 4
iterations run (9 passes) is bounded by 18,288 + ``Q`` cycles. These figures
are not part of the cycle target.

A write channel that is not ready stalls pass 4 until the bit-image words can
be taken, and stalls neither pass 3 nor any result. The bit images are then
written later but are the same.

Pass 4 under errors, abort, reset and power
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Pass 4 is a running phase like pass 3, and the rules of Commands and Job
sequence apply to it. The table gives the outcome of each event in pass 3 and
in pass 4 of a job with THIN set.

.. list-table::
   :header-rows: 1

   * - Event
     - In pass 3
     - In pass 4
   * - write error (SLVERR or DECERR), on any burst including one of a bit
       image
     - logged with cause WRITE and the burst address, no new AW, issued
       bursts completed, pass 4 does not start, job ends with ERROR
     - logged the same way, no new AW, issued bursts completed, pass 4 stops
       at once and the job goes to the abort drain on the next edge, ends with
       ERROR
   * - ABORT
     - pass 3 stops, pass 4 does not start, issued bursts completed, job ends
       as ABORTED
     - pass 4 stops, issued bursts completed, job ends as ABORTED
   * - ABORT and a write error on the same edge
     - job ends with ERROR
     - job ends with ERROR
   * - reset
     - job abandoned, as in any phase
     - job abandoned, as in any phase, ``THIN_STATUS`` cleared
   * - Q-channel request
     - denied, a job is active
     - denied, a job is active
   * - register write
     - changes the register, not the running job
     - changes the register, not the running job
   * - START, KLOAD or KLOAD_ODD
     - refused with PSLVERR, a job is active
     - refused with PSLVERR, a job is active

A job that leaves pass 3 for the abort drain, or pass 4 before
``THIN_STATUS`` is written, leaves ``THIN_STATUS`` at 0. Bit-image bursts issued before the stop complete. What was written of
either bit image stays in memory, and the rest is not written. The pass 4
counter keeps the cycles up to the stop, and stays 0 when pass 4 did not start.

Where requests meet at the end of pass 4, the outcomes are these, with ``E``
the edge that writes ``THIN_STATUS`` and ``E + 1`` the edge that ends pass 4:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ABORT accepted on the edge that ends pass 3
     - the ABORT wins, pass 4 does not start and its counter stays 0, job
       ends ABORTED, ``THIN_STATUS`` 0
   * - write response with an error taken on the edge that ends pass 3
     - the job stops in the first cycle of pass 4, so the pass 4 counter
       reads 1, job ends with ERROR, ``THIN_STATUS`` 0
   * - ABORT accepted in pass 4 before ``E``
     - job ends ABORTED, ``THIN_STATUS`` 0
   * - ABORT accepted on ``E`` or on ``E + 1``
     - the ABORT wins over the end of pass 4, job ends ABORTED from pass 4,
       ``THIN_STATUS`` holds the result
   * - ABORT accepted in the drain, before the edge that sets DONE
     - job ends ABORTED, ``THIN_STATUS`` holds the result
   * - write response with an error taken on ``E - 2`` or earlier
     - job ends with ERROR, ``THIN_STATUS`` 0
   * - write response with an error taken on ``E - 1`` or later
     - job ends with ERROR, ``THIN_STATUS`` holds the result
   * - error response on the last skeleton burst
     - job ends with ERROR and cause WRITE with that burst's address.
       ``THIN_STATUS`` holds the result, because that burst's address is
       issued only after its last word has been handed over, so its
       response is taken after ``E``
   * - START with THIN set that fails its checks
     - ``THIN_STATUS`` cleared on the accepting edge, job ends with ERROR,
       no pass 4, nothing written
   * - START with THIN clear after a job with THIN set
     - ``THIN_STATUS`` keeps the earlier job's result
   * - Q-channel request in the cycle pass 4 ends
     - denied, the job still runs until DONE

A write error acts one edge after it is taken, as described in Commands, while
an ABORT acts on the edge that accepts it. An ABORT and an error response on
the same edge ``E - 1`` therefore end the job with ERROR and leave
``THIN_STATUS`` at 0.

Kernel set used by the tests
----------------------------

The block works with any kernel set in the format above. The tests, the filter
target and the examples use the set written by ``dv/py/ngb_kernels.py``. Its
canonical kernel ``(o, f)`` has ridge direction ``theta = 11.25 o`` degrees and
ridge period ``lambda = 5.625 + 1.25 f`` pixels::

    g(dr, dc) = exp(-(dr^2 + dc^2) / 32) * cos(2 pi (dc sin(theta) - dr cos(theta)) / lambda)
    g0        = g - env * sum(g) / sum(env),   env = exp(-(dr^2 + dc^2) / 32)
    k         = g0 * 511 / max |g0|

The unquantized kernel is ``k`` and the stored coefficient is ``k`` rounded
half away from zero. The odd kernel of the same ``(o, f)`` uses the sine of
the same argument and the scale of the even kernel, so that the two kernels of
a pair have about the same gain::

    h(dr, dc) = exp(-(dr^2 + dc^2) / 32) * sin(2 pi (dc sin(theta) - dr cos(theta)) / lambda)
    k_o       = h * 511 / max(max |g0|, max |h|)

The second term of the maximum keeps the odd kernel within 10 bits. It decides
only for kernels (2, 7), (3, 7) and (4, 7), whose ``h`` would otherwise peak
above 511. ``h`` sums to zero, so it needs no mean removal. Its stored
coefficients are ``k_o`` rounded half away from zero, and its centre is 0.
With a shift of 13, a stripe of amplitude 40 after normalization that matches
the direction and period of a kernel pair gives about 105 to 155 LSB from
either kernel of the pair (orientation 0, all 8 frequency bins).
