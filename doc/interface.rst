Braemar-ACQ interface specification
====================================

Braemar-ACQ captures a 128 ms snapshot of 2-bit complex samples and searches it for
satellites by parallel code search. A job names up to 16 satellites and up to 32
cells (one satellite at one carrier Doppler). For every cell the engine folds one
coherent span of 1 to 20 code periods after carrier wipe-off, correlates the folded
block with the satellite's code in the frequency domain, and sums the squared
magnitude of N such blocks into a grid of 2,048 code phases. Detection then reports
the four strongest peaks of each satellite with refined code phase and Doppler.

Eight job contexts share the engine. Each context has a weight, a region of
accumulator cells and a window of snapshot epochs, and the hardware refuses any
access outside them.

This document defines everything that can be seen at the ports. Where two requests
can meet on one resource, the outcome is given, or the order is stated to be free.
The fixed-point arithmetic is given exactly, so that a model written from this
document matches the grids and records bit for bit.

Clock and reset
---------------

The block has one clock ``clk`` (600 MHz target) and one synchronous active-low reset
``rst_n``. Every port is sampled on the rising edge of ``clk``.

While ``rst_n`` is low, and in the cycle in which it is sampled low:

* ``s_axis_tready``, ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are
  low, so no transfer is accepted.
* ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``s_axil_bvalid``,
  ``s_axil_rvalid`` and ``irq`` are low. ``m_axi_bready`` and ``m_axi_rready`` are
  high, so responses still owed by the interconnect are drained and discarded.
* Every register returns to its reset value, every context is disabled and idle,
  capture is stopped, no code is loaded, every cached spectrum is invalid and every
  snapshot stamp is cleared.

The first cycle after reset accepts transfers on every port. There is a single
clock domain, so a reset always resets the whole block. A transfer that was in
flight on the AXI master when reset rose is abandoned. ``rst_n`` also resets the
interconnect ports that face the engine, on the AXI4 master and the AXI4-Lite slave.

Top-level ports
---------------

Parameter ``CD_BUILD`` (0 or 1) selects the base build or the build with
collective detection.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_tdata``
     - in
     - 16
     - four complex samples, see `Sample format`_
   * - ``s_axis_tuser``
     - in
     - 1
     - millisecond epoch mark on the first beat of a millisecond
   * - ``s_axis_tvalid`` / ``s_axis_tready``
     - in / out
     - 1
     - handshake; ``tready`` is high whenever the block is out of reset
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data, see `Registers`_
   * - ``m_axi_*``
     - 
     - 
     - AXI4 master, 32-bit address, 64-bit data, see `AXI master`_
   * - ``irq``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero

The AXI4-Lite slave has ``awaddr[11:0]``, ``awprot[2:0]``, ``awvalid``, ``awready``,
``wdata[31:0]``, ``wstrb[3:0]``, ``wvalid``, ``wready``, ``bresp[1:0]``, ``bvalid``,
``bready``, ``araddr[11:0]``, ``arprot[2:0]``, ``arvalid``, ``arready``,
``rdata[31:0]``, ``rresp[1:0]``, ``rvalid`` and ``rready``. The AXI4 master has the
full write and read channels with ``id`` of one bit, ``addr[31:0]``, ``len[7:0]``,
``size[2:0]``, ``burst[1:0]``, ``data[63:0]``, ``strb[7:0]``, ``last`` and
``resp[1:0]``.

Sample format
-------------

Each beat carries four complex samples. Sample ``k`` (0 to 3) of a beat is
``tdata[4k+3:4k]``: I is ``tdata[4k+1:4k]`` and Q is ``tdata[4k+3:4k+2]``. In each
2-bit value the upper bit is the sign and the lower bit the magnitude, so the codes
00, 01, 10 and 11 stand for +1, +3, -1 and -3. Sample ``k`` of a beat comes before
sample ``k+1`` in time. A millisecond is 512 beats (2,048 samples).

Capture
-------

Capture writes beats into a ring of 128 milliseconds. The ring holds 4,096 words
of 256 bits; beat ``j`` (0 to 15) of a word is bits ``[16j+15:16j]``, and epoch ``e``
occupies words ``32 (e mod 128)`` to ``32 (e mod 128) + 31``. Epochs are 16-bit
numbers and all epoch arithmetic is modulo 2\ :sup:`16`.

Normal operation:

* Writing ``CAP_CTRL.start`` arms capture with the epoch in ``CAP_EPOCH``. Beats
  before the first beat with ``tuser`` set are discarded and not counted.
* The first marked beat starts epoch ``CAP_EPOCH``. Every following millisecond
  takes the next epoch.
* A millisecond whose first beat carried the mark and which reached 512 beats is
  stamped valid when its 512th beat is written. The stamp holds the epoch, a
  valid bit and a written bit. The written bit is set when a millisecond's 512th
  beat is written, whether or not it is stamped valid.
* In count mode (``CAP_CTRL.mode`` = 1) capture stops after ``CAP_COUNT``
  milliseconds have been stamped or invalidated and raises ``cap_done``. A
  ``CAP_COUNT`` of 0 acts as 1. In continuous mode it runs until ``CAP_CTRL.stop``.

Mark errors. A mark on beat 1 to 511 of a millisecond is early: the millisecond
ends there without a valid stamp, the marked beat starts the next epoch, and
``CAP_SLIPS`` counts one. A beat 512 without a mark starts the next epoch anyway,
but that millisecond did not start on a mark and is never stamped valid; it counts
one slip, and the next mark realigns by the early-mark rule. Each slip raises
``cap_slip``.

Pinning. Before capture writes the first beat of epoch ``e`` into ring millisecond
``r = e mod 128``, it checks the stamp already there. The millisecond is pinned when
the stamp is written and its epoch lies in the window of a context that is enabled
or busy. A window is ``[WIN_START, WIN_START + WIN_LEN)``. At
a pinned millisecond capture stops in the overflow state, raises ``cap_overflow``
and counts every beat from that one on in ``CAP_DROPPED`` until the host stops and
restarts capture. A millisecond that is not pinned has its stamp cleared (valid
and written low, epoch set) at its first beat. Pin changes caused by enabling a
context or accepting a job take effect for milliseconds whose first beat arrives
four or more cycles later; for earlier ones the order is free.

A ``CAP_CTRL`` write with both start and stop set re-arms capture, and so does
``CAP_CTRL.start`` alone. Stopping by ``CAP_CTRL.stop`` takes effect at the next
beat. The millisecond in progress is left without a valid stamp. A stop also ends
the overflow state at that beat, and ``CAP_DROPPED`` stops counting there.
``CAP_STATUS`` shows capture running until the beat at which a stop takes effect.
Restarting resets the epoch to ``CAP_EPOCH``.

Ring reads. The engine reads a span of ``S`` milliseconds from epoch ``e0`` as
``32 S`` consecutive words starting at word ``32 (e0 mod 128)``, wrapping from word
4,095 to word 0 with no gap. A read for a context is refused when any millisecond of
the span is not stamped valid with the expected epoch or lies outside that context's
window. Capture writes and engine reads share the single-port ring; a capture
write always wins, and reads never starve because capture writes at most one word
in 16 cycles.

Collisions. A read of a millisecond while capture writes it cannot occur for an
accepted job, because its window is pinned. If the host restarts capture over an
unpinned millisecond that an unaccepted descriptor names, the descriptor is
rejected at validation with cause CAPTURE.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses. ``wstrb`` is ignored and
every write is a full-word write. A read or write of an address that is not in the
map answers SLVERR, with read data zero, and an address with bits 1:0 not zero is
outside the map. Bits outside a register's fields, and address bits below a stated
alignment (``CODE_ADDR`` 2:0, ``DRING_BASE`` 8:0, ``RRING_BASE`` 3:0), read as zero
and ignore writes. A write to a read-only register is ignored and answers OKAY. A write and a read in the same cycle are independent;
their order is free. Reset values are zero unless given.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x42525131
   * - 0x004
     - ``BUILD``
     - RO
     - [0] collective detection present, [7:4] contexts minus one (7), [15:8] cells (32)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - [7:0] record written for context c, [15:8] error of context c, [16] code load
       done, [17] code load refused in use, [18] code load bus error, [19] capture
       overflow, [20] epoch slip, [21] capture done, [31:24] drained for context c
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - same bits as ``IRQ_STATUS``
   * - 0x020
     - ``CAP_CTRL``
     - RW
     - [0] start (write 1, reads 0), [1] stop (write 1, reads 0), [2] mode (0 continuous, 1 count)
   * - 0x024
     - ``CAP_COUNT``
     - RW
     - [15:0] milliseconds to capture in count mode
   * - 0x028
     - ``CAP_EPOCH``
     - RW
     - [15:0] epoch of the first captured millisecond
   * - 0x02C
     - ``CAP_STATUS``
     - RO
     - [0] armed or running, [1] overflow, [2] aligned, [31:16] epoch being written
   * - 0x030
     - ``CAP_DROPPED``
     - RW
     - beats dropped after overflow; any write clears it
   * - 0x034
     - ``CAP_SLIPS``
     - RW
     - mark errors; any write clears it
   * - 0x040
     - ``CODE_CMD``
     - RW
     - [4:0] code index, [31] go (write 1, reads 0)
   * - 0x044
     - ``CODE_ADDR``
     - RW
     - host byte address of the code image, 8-byte aligned
   * - 0x048
     - ``CODE_STATUS``
     - RO
     - [0] busy, [1] last load done, [2] last load refused in use, [3] last load bus error
   * - 0x04C
     - ``CODE_LOADED``
     - RO
     - bit c set while code c is loaded

Counters saturate at all ones. When a clearing write meets a hardware increment in
the same cycle, the clear is applied first, so the register then reads 1. When a W1C
write meets a hardware set of the same bit, the set wins.

A ``CODE_CMD`` write with go while a load is busy answers SLVERR and changes nothing.

Context registers
~~~~~~~~~~~~~~~~~

Context ``c`` (0 to 7) has a block at ``0x100 + 0x40 c``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``CTX_CTRL``
     - RW
     - [0] enable, [1] abort (write 1, reads 0), [2] drain
   * - 0x04
     - ``CTX_STATUS``
     - RO
     - [0] busy (fetching a descriptor or holding a fetched one that has no record yet), [1] error, [2] drained, [3] aborting, [7:4] accepted jobs held (0 to 8)
   * - 0x08
     - ``CTX_WEIGHT``
     - CFG
     - [5:0] weight, 1 to 32, reset 1
   * - 0x0C
     - ``CTX_REGION``
     - CFG
     - [4:0] first cell, [13:8] cell count (0 to 32), first + count at most 32
   * - 0x10
     - ``CTX_WINDOW``
     - CFG
     - [15:0] start epoch, [23:16] length in milliseconds, 0 to 128
   * - 0x14
     - ``DRING_BASE``
     - CFG
     - descriptor ring byte address, 512-byte aligned
   * - 0x18
     - ``DRING_LOG2``
     - CFG
     - [3:0] ring size 2\ :sup:`n` descriptors, 0 to 8
   * - 0x1C
     - ``DRING_HEAD``
     - RW
     - [15:0] producer index, written by the host
   * - 0x20
     - ``DRING_TAIL``
     - RO
     - [15:0] consumer index, advanced when a descriptor has been fetched
   * - 0x24
     - ``RRING_BASE``
     - CFG
     - record ring byte address, 16-byte aligned
   * - 0x28
     - ``RRING_LOG2``
     - CFG
     - [3:0] ring size 2\ :sup:`n` records, 0 to 8
   * - 0x2C
     - ``RRING_HEAD``
     - RO
     - [15:0] producer index, advanced when a record write is answered OKAY. A record
       write that gets a bus error leaves it unchanged, so the next record is written to
       the same slot.
   * - 0x30
     - ``RRING_TAIL``
     - RW
     - [15:0] consumer index, written by the host
   * - 0x34
     - ``ERR_INFO``
     - RO
     - [15:0] descriptor index of the failing fetch, or job id bits [15:0] of the failing record write; [16] 0 fetch, 1 record write

Access CFG means writable only while the context is disabled and not busy.
A write at any other time answers SLVERR and changes nothing. A weight outside 1 to
32, a region with first + count over 32, a window length over 128 or a ring size over
8 also answers SLVERR and changes nothing. Ring indices are free-running 16-bit
counters; slot ``i`` of a ring of size 2\ :sup:`n` is at base + (``i`` mod 2\ :sup:`n`)
times the entry size.

Enabling. A write that sets ``enable`` is refused with SLVERR, and changes nothing,
when the context's region overlaps the region of any other context that is enabled
or busy. Two regions overlap when they share a cell; a region of zero
cells overlaps nothing. Setting ``enable`` while it is clear also clears the error
state; writing 1 to an enabled context changes nothing. Clearing ``enable``
stops descriptor fetches at once. A descriptor already being fetched is validated as
usual, and every fetched descriptor still ends with its record.

Abort. Writing ``abort`` ends every accepted job of the context that has not reached
its commit point; see `Abort and drain`_. Fetching continues while the context is
enabled and not draining.

Drain. While ``drain`` is set the context starts no descriptor fetch. A fetch already
under way completes, and its descriptor is validated and gets its record as usual. ``CTX_STATUS.drained``
is high while drain is set and the context is not busy; its rising edge
raises ``drained`` in ``IRQ_STATUS``.

Snapshot stamps
~~~~~~~~~~~~~~~

``STAMP[r]`` at ``0x400 + 4 r`` (r = 0 to 127, read-only): [15:0] epoch, [16] valid,
[17] written.

Code image
----------

A code load is started by writing ``CODE_ADDR`` and then ``CODE_CMD`` with go. The
engine reads 19 words of 64 bits from ``CODE_ADDR``:

.. list-table::
   :header-rows: 1

   * - word
     - content
   * - 0
     - [15:0] base epoch of the sign sequence
   * - 1, 2
     - sign bits: bit ``i`` of word 1 is the data sign of epoch base + ``i``, bit ``i``
       of word 2 that of epoch base + 64 + ``i``; 1 means multiply by -1
   * - 3 to 18
     - chips: bit ``i`` of word ``3 + j`` is chip ``64 j + i``; bit 63 of word 18 is
       unused; 1 means -1, 0 means +1

The load is refused when an accepted job of any context names the code: the refusal
sets ``CODE_STATUS`` bit 2 and raises ``code_refused``, and the code stays loaded
as it was. Otherwise the load goes ahead: the code's loaded bit drops, every cached
spectrum of the code is invalidated, and the bit rises again only when all 19 words
have arrived with OKAY, which raises ``code_done``. A bus error on any word ends
the load with the code not loaded, sets bit 3 and raises ``code_error``.

Load against validation. The in-use check is made two cycles after the loaded bit
drops. A descriptor that is accepted in those two cycles makes the load refused,
and the loaded bit rises again. A descriptor validated after the bit has dropped is
rejected with cause CODE. Either way no job ever uses a partly loaded code. A job
names its codes for the in-use check from its acceptance until its record is
written.

Descriptors
-----------

Each descriptor is a slot of 64 words of 64 bits (512 bytes) in the context's
descriptor ring. The engine reads words 0 to 3, then the words up to
``1 + NSAT + NCELL``, and in the CD build the three words after them when ``CD`` is
set (see `CD descriptor words`_). For a descriptor that is rejected, the words read
after words 0 to 3 are free.

Word 0:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - ``EPOCH``
     - first epoch of the job's span
   * - 20:16
     - ``SPAN``
     - coherent span ``S`` in milliseconds, 1 to 20
   * - 31:24
     - ``NC``
     - noncoherent count ``N``, 1 to 255
   * - 37:32
     - ``NCELL``
     - cells, 1 to 32
   * - 44:40
     - ``NSAT``
     - satellites, 1 to 16
   * - 48
     - ``SIGN``
     - sign wipe-off on
   * - 49
     - ``CD``
     - collective detection job
   * - 63:56
     - ``THR``
     - detection threshold, unsigned with 4 fraction bits

Word 1: [31:0] ``JOBID`` (echoed in the record), [63:32] ``RESADDR`` (byte address of
the result block, 16-byte aligned).

Words 2 to ``1 + NSAT`` are satellite words: [4:0] code index, [63:32] code-rate word
``RATE`` (code chips per sample times 2\ :sup:`32`; nominal 1,023/2,048 is
0x7FE00000).

Words ``2 + NSAT`` to ``1 + NSAT + NCELL`` are cell words, in processing order:
[3:0] satellite index, [12:8] accumulator cell, [31:16] code drift ``D`` (signed,
samples per millisecond times 2\ :sup:`12`), [63:32] carrier frequency word ``FCW``
(signed, Doppler in cycles per sample times 2\ :sup:`32`). Other bits are ignored.

Validation
~~~~~~~~~~

A fetched descriptor is checked in the order below, and the first failing check
gives the cause of a rejected record. A rejected job runs no slot and writes no
result.

.. list-table::
   :header-rows: 1

   * - cause
     - code
     - check
   * - COUNT
     - 1
     - ``S`` in 1 to 20, ``N`` at least 1, ``NCELL`` in 1 to 32, ``NSAT`` in 1 to 16,
       ``N S`` at most 128, every ``RATE`` in 0x75555556 to 0x8AAAAAAA (nominal
       rate within 8 %); in the CD build with ``CD`` set also ``NSAT`` at least 2,
       ``NTOP`` in 1 to 8, ``THLOG`` at most 8, ``NRHO`` in 1 to 64, ``BSTEP`` in 1
       to 7, ``NBIAS`` even and in 2 to 256, ``FBSTEP`` in 1 to 56, and the scan
       length ``C`` at most 2\ :sup:`20` cycles
   * - CD
     - 8
     - ``CD`` set in the base build
   * - ORDER
     - 7
     - every cell's satellite index is below ``NSAT``; satellite indices never
       decrease along the cell list; every satellite has a cell; no accumulator cell
       appears twice; no code index appears twice; in the CD build with ``CD`` set
       also ``NCELL`` equal to ``NSAT`` and cell word ``k`` naming accumulator cell
       ``c0 + k``, where ``c0`` is the cell of cell word 0
   * - REGION
     - 2
     - every accumulator cell lies in the context's region
   * - WINDOW
     - 3
     - epochs ``EPOCH`` to ``EPOCH + N S - 1`` lie in the context's window
   * - CAPTURE
     - 4
     - each of those epochs has a valid stamp with that epoch
   * - CODE
     - 5
     - every satellite's code is loaded
   * - SIGN
     - 6
     - with ``SIGN`` set, each epoch of the span lies in ``[base, base + 128)`` of
       each satellite's sign sequence

Jobs
----

A context grants the slots of one job at a time, in ring order. A job's cells are
processed in descriptor order. Cells of one satellite are consecutive and must be
listed in Doppler order, because detection treats neighbouring cells of a satellite
as neighbouring Doppler bins. For each cell the engine runs blocks ``b = 0`` to
``N - 1``; block ``b`` covers epochs ``EPOCH + b S`` to ``EPOCH + b S + S - 1``.

A context holds up to eight jobs from descriptor fetch to record. A descriptor is
fetched only when the context is enabled, not draining and not in error,
``DRING_HEAD`` differs from ``DRING_TAIL``, the context holds fewer than eight jobs,
and the record ring has a free record slot that is not already reserved. The slot is
reserved for that descriptor, so every accepted job's record can be written. Fetches
run ahead of the slots: the next descriptor is fetched and validated while the
current job is granted, and jobs whose slots have all been granted wait for their
results and records while later jobs take slots. Each fetched descriptor takes the
next job number of its context (0 to 7, in fetch order modulo 8), which names its
slots in the chain until its record is written. Records are written in ring order.

Commit point. A job reaches its commit point when detection hands its result over.
A CD job reaches it when the scheduler's record writer takes up cd's offer of the
collective result, before the first word is transferred. From then on the job
completes normally even if aborted. An abort that reaches the scheduler in the cycle
of the commit point comes first, and the job ends aborted.

Results. After the commit point the engine writes the result block (``NSAT`` times 4
peaks of two words) to ``RESADDR``, waits for every write response, then writes the
record, waits for its response and advances ``RRING_HEAD``, which raises the
context's record interrupt bit.

Records
-------

A record is two words at ``RRING_BASE + 16 (i mod 2``\ :sup:`n`\ ``)``.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31:0
     - ``JOBID`` from the descriptor
   * - 0
     - 33:32
     - status: 0 completed, 1 rejected, 2 aborted, 3 failed
   * - 0
     - 39:36
     - cause (rejected and failed), else 0
   * - 0
     - 40
     - accumulator saturation in some cell of the job
   * - 0
     - 52:48
     - ``NSAT``
   * - 0
     - 63:56
     - accumulator exponent ``A`` of the job (signed), 0 unless completed
   * - 1
     - 15:0
     - descriptor index (the ``DRING_TAIL`` value at which it was fetched)

A rejected record is written when validation fails. A failed record (cause SPAN, 9)
is written when the ring refuses a span after acceptance, a failed record
(cause RESULT, 10) when a result write gets a bus error, and a failed record (cause
GEOMETRY, 11) when a geometry read gets a bus error. An aborted record has
cause 0.

Result block
~~~~~~~~~~~~

Satellite ``s`` (descriptor order), rank ``k`` (0 strongest to 3) is at
``RESADDR + 64 s + 16 k``:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 23:0
     - peak value ``G``
   * - 0
     - 40:24
     - code phase, 11 integer and 6 fraction bits
   * - 0
     - 45:41
     - cell ordinal: position of the peak's cell in the job's cell list
   * - 0
     - 52:46
     - Doppler offset in 1/64 of a cell spacing, signed
   * - 0
     - 53
     - detected: above threshold
   * - 0
     - 54
     - Doppler edge: no Doppler refinement was possible
   * - 0
     - 55
     - valid: the rank holds a peak
   * - 1
     - 23:0
     - noise mean of the peak's cell

A rank with no peak is written as two zero words.

Fixed-point processing
----------------------

All shifts below are arithmetic. ``x >> k`` rounds toward minus infinity.
``bitlen(m)`` is the number of bits of the unsigned number ``m`` (``bitlen(0) = 0``).

Carrier wipe-off
~~~~~~~~~~~~~~~~

For block sample ``n`` (0 to ``2048 S - 1``, counted from the block's first epoch) the
carrier phase is ``phi = (n FCW) mod 2``\ :sup:`32` and ``i = phi[31:26]``. With the
tables

``COS = 7,7,7,7,6,6,6,5,5,4,4,3,3,2,1,1,0,-1,-1,-2,-3,-3,-4,-4,-5,-5,-6,-6,-6,-7,-7,-7,-7,-7,-7,-7,-6,-6,-6,-5,-5,-4,-4,-3,-3,-2,-1,-1,0,1,1,2,3,3,4,4,5,5,6,6,6,7,7,7``

``SIN = 0,1,1,2,3,3,4,4,5,5,6,6,6,7,7,7,7,7,7,7,6,6,6,5,5,4,4,3,3,2,1,1,0,-1,-1,-2,-3,-3,-4,-4,-5,-5,-6,-6,-6,-7,-7,-7,-7,-7,-7,-7,-6,-6,-6,-5,-5,-4,-4,-3,-3,-2,-1,-1``

(``round(7 cos(2 pi i / 64))`` and ``round(7 sin(2 pi i / 64))``), the wiped sample is
``yI = sI COS[i] + sQ SIN[i]`` and ``yQ = sQ COS[i] - sI SIN[i]``.

Fold
~~~~

``F[k] = sum over m = 0 .. S-1 of sigma_m y[2048 m + k]`` for ``k`` = 0 to 2,047, where
``sigma_m`` is -1 when ``SIGN`` is set and the satellite's sign bit of epoch
``EPOCH + b S + m`` is 1, else +1. Every component of ``F`` fits in 12 bits.

Fold normalization: ``M`` is the largest ``|F_I|`` or ``|F_Q|`` of the block. If ``M = 0``
the block is zero with ``sf = 0``. Otherwise ``sf = bitlen(M) - 14`` and the transform
input is ``x[k] = F[k] << (-sf)``.

Code samples
~~~~~~~~~~~~

A spectrum is made from the code resampled at ``RATE``: sample ``n`` (0 to 2,047) uses
chip ``floor(n RATE / 2``\ :sup:`32`\ ``) mod 1023``, and the transform input is
``x[n] = 16383`` for chip bit 0 and ``-16383`` for chip bit 1, with zero Q.

Forward transform
~~~~~~~~~~~~~~~~~

Every transform input component lies in [-16384, 16384]. Two operations are used on
complex integers:

* ``half(a, b) = ((a + b + 1) >> 1)``, per component.
* ``tw(z, m, L)``: for ``m mod L = 0`` it returns ``z`` unchanged; otherwise with
  ``wr = round(32767 cos(2 pi m / L))`` and ``wi = -round(32767 sin(2 pi m / L))``
  (round half away from zero) it returns
  ``((zr wr - zi wi + 16384) >> 15, (zr wi + zi wr + 16384) >> 15)``.

The forward transform works in place on ``x[0..2047]`` in natural order. A radix-2\
:sup:`2` pair of size ``L`` acts on every group of ``L`` consecutive elements; with
``j`` the index inside the group:

1. for ``j < L/2``: ``(x[j], x[j+L/2]) = (half(x[j], x[j+L/2]), half(x[j], -x[j+L/2]))``
2. for ``3L/4 <= j < L``: ``x[j] = (xQ, -xI)`` (multiply by -j)
3. in each half, for ``j < L/4``: ``(x[j], x[j+L/4]) = (half(x[j], x[j+L/4]), half(x[j], -x[j+L/4]))``
4. for quarter ``q`` (0 to 3) and ``j1 < L/4``: ``x[q L/4 + j1] = tw(x[q L/4 + j1], j1 mq, L)``
   with ``mq = 0, 2, 1, 3`` for ``q = 0, 1, 2, 3``.

The pairs run with ``L`` = 2048, 512, 128, 32 and 8, and a last stage applies step 1
with ``L = 2``. Element ``p`` then holds bin ``bitrev11(p)`` of the DFT with kernel
``exp(-j 2 pi n k / 2048)``, scaled by 2\ :sup:`-11`.

Spectrum
~~~~~~~~

The cached spectrum of a code and rate is ``C = clamp((y + 8) >> 4, -127, 127)`` per
component, where ``y`` is the forward transform of the code samples.

Multiply and normalization
~~~~~~~~~~~~~~~~~~~~~~~~~~

For each element ``P = Y conj(C)``: ``PI = YI CI + YQ CQ`` and ``PQ = YQ CI - YI CQ``.
``M`` is the largest ``|PI|`` or ``|PQ|`` of the block. If ``M = 0`` the block is zero
with ``sn = 0``. Otherwise ``sn = bitlen(M) - 14``; for ``sn > 0`` the inverse input is
``(P + 2``\ :sup:`sn-1`\ ``) >> sn`` and for ``sn <= 0`` it is ``P << (-sn)``.

Inverse transform
~~~~~~~~~~~~~~~~~

The inverse works in place on the normalized product in forward output order and
undoes the forward stages in reverse order with conjugate twiddles:

1. a stage applying ``half`` to elements ``(2i, 2i+1)``;
2. pairs with ``L`` = 8, 32, 128, 512 and 2048, each:
   ``x[q L/4 + j1] = tw(x[q L/4 + j1], -j1 mq, L)``; then the butterflies of step 3
   of the forward pair; then ``x[j] = (-xQ, xI)`` (multiply by +j) for
   ``3L/4 <= j < L``; then the butterflies of step 1.

Element ``t`` then holds the circular correlation at code phase ``t``, scaled by
2\ :sup:`-22` against the mathematical correlation of the normalized inputs.

The block exponent is ``E = sf + sn + 22``.

Noncoherent accumulation
~~~~~~~~~~~~~~~~~~~~~~~~

For each correlation output ``r[t]`` the power is ``p = rI`` :sup:`2` ``+ rQ``
:sup:`2`. The job's accumulator exponent is ``A = 2 E0 + 6 + h``, where ``E0`` is the
exponent of the job's first block and ``h = bitlen(N - 1)``. With ``k = A - 2E`` for a
block of exponent ``E``, the block contributes ``c = p`` for ``k = 0``,
``c = (p + 2``\ :sup:`k-1`\ ``) >> k`` for ``k > 0`` (0 when ``k`` exceeds 31), and
``c = min(p << (-k), 2``\ :sup:`24`\ ``- 1)`` for ``k < 0``. The shift rounds to
nearest, because truncation would lower the noise mean by about half a unit per
block and cost up to 0.8 dB of peak-to-noise ratio where a strong satellite sets
the scale.

Block ``b`` of a cell with drift ``D`` has slide ``s_b = ((b S D + 2048) >> 12) mod
2048``. Its output at code phase ``t`` goes to grid index ``g = (t - s_b) mod 2048``.
The first block of a cell writes ``G[g] = min(c, 2``\ :sup:`24`\ ``- 1)``; every
later block writes ``G[g] = min(G[g] + c, 2``\ :sup:`24`\ ``- 1)``. Any clamp sets the
job's saturation flag.

Detection
~~~~~~~~~

For each cell, after its last block:

* mean ``mu = (sum of G[g] over g) >> 11``;
* ``g`` is a code peak when ``G[g] > G[g-1]`` and ``G[g] >= G[g+1]``, indices modulo
  2,048;
* the cell keeps its four largest code peaks, larger value first and lower ``g``
  first among equals.

For a kept peak at index ``g`` in the cell at ordinal ``d`` of its satellite, ``Gl`` and
``Gh`` are the values at ``g`` of the satellite's previous and next cell. The peak is
a candidate when (there is no previous cell or ``G > Gl``) and (there is no next cell
or ``G >= Gh``). The candidates of all cells of a satellite are ranked by value,
then by lower cell ordinal, then by lower ``g``, and the first four are reported.

Refinement of a candidate uses ``f(a, b, c) = floor((64 (c - a) + den) / (2 den))`` with
``den = 2 b - a - c``:

* code phase: ``(64 g + f(G[g-1], G[g], G[g+1])) mod 131072``;
* Doppler offset: ``f(Gl, G, Gh)`` when the satellite has both a previous and a next
  cell, else 0 with the Doppler edge bit set.

``den`` is positive for every candidate and ``f`` lies in [-32, 32]. The detected bit is
set when ``16 G > mu THR``.

Collective detection
--------------------

In the CD build a descriptor with ``CD`` set is a collective detection job. It names
``K = NSAT`` satellites (2 to 16) with exactly one cell each, and first runs its
blocks like any other job, so that every cell holds its noncoherent grid and det
reports its peaks as usual. The engine then scans a grid of candidate receiver
positions and clock biases. The horizontal position is searched on a polar grid of
range ``rho`` and bearing ``theta`` around the assistance position. For each candidate
the engine predicts every satellite's code phase from linearized geometry, reads the
satellite's grid at that phase with linear interpolation, scales it by the
satellite's weight over its cell mean, and sums over the satellites. The coarse grid
is scanned first, and a fine grid is then scanned around its best candidate. The
method follows "New Methods and Architectures for High Sensitivity Hybrid GNSS
Receivers in Challenging Environments", chapter 5 (Collective Detection of
Multi-GNSS Signals).

Satellite ``k`` (0 to ``K - 1``) is the satellite of descriptor satellite word ``k``,
and its cell is cell word ``k``.

CD descriptor words
~~~~~~~~~~~~~~~~~~~

A CD job has three more words right after its cell words, G0 to G2 at words
``2 + NSAT + NCELL`` to ``4 + NSAT + NCELL`` of the slot, and the engine reads them
with the rest of the descriptor. A job without ``CD`` has no such words.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - G0
     - 31:0
     - ``GEOADDR``
     - byte address of the geometry table, with bits 6:0 taken as zero
   * - G0
     - 35:32
     - ``NTOP``
     - candidates reported, ``T``, 1 to 8
   * - G0
     - 43:40
     - ``THLOG``
     - theta count ``NTH = 2``\ :sup:`THLOG`, ``THLOG`` 0 to 8
   * - G0
     - 55:48
     - ``NRHO``
     - rho count, 1 to 64
   * - G1
     - 15:0
     - ``RSTEP``
     - coarse rho step, rho units, unsigned
   * - G1
     - 23:16
     - ``BSTEP``
     - coarse bias step in samples, 1 to 7
   * - G1
     - 40:32
     - ``NBIAS``
     - bias count, even, 2 to 256
   * - G2
     - 15:0
     - ``FRSTEP``
     - fine rho step, rho units, unsigned
   * - G2
     - 18:16
     - ``FRN``
     - fine rho extent, 0 to 7
   * - G2
     - 31:24
     - ``FTSTEP``
     - fine theta step in table steps (1/1,024 turn)
   * - G2
     - 34:32
     - ``FTN``
     - fine theta extent, 0 to 7
   * - G2
     - 45:40
     - ``FBSTEP``
     - fine bias step in 1/8 sample, 1 to 56
   * - G2
     - 50:48
     - ``FBN``
     - fine bias extent, 0 to 7

Other bits are ignored. The rho unit is the host's choice, and the geometry
coefficients below are given per rho unit.

Geometry table
~~~~~~~~~~~~~~

The geometry table holds one 64-bit word per satellite, word ``k`` at ``GEOADDR + 8 k``.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 23:0
     - ``TAUREF``
     - code phase predicted at the assistance position with zero bias, unsigned, 11
       integer and 13 fraction bits, in samples
   * - 39:24
     - ``HN``
     - north coefficient ``h_N``, signed, 14 fraction bits, samples of code phase per
       rho unit
   * - 55:40
     - ``HE``
     - east coefficient ``h_E``, same format
   * - 63:56
     - ``WGT``
     - weight, unsigned, 4 fraction bits (16 is unity)

Predicted code phase
~~~~~~~~~~~~~~~~~~~~

Bearings are indices ``t`` (0 to 1,023) of a constant table
``SIN[t] = round(32767 sin(2 pi t / 1024))``, rounded half away from zero, with
``COS[t] = SIN[(t + 256) mod 1024]``. The projection of satellite ``k`` at bearing
``t`` is

``p_k(t) = (HN COS[t] + HE SIN[t] + 128) >> 8``

a signed value with 21 fraction bits that fits in 24 bits. A candidate is a rho
``rho`` (signed integer, rho units), a bearing ``t`` and a bias ``b`` (signed integer,
1/8 sample). Its predicted code phase for satellite ``k`` is the 32-bit word

``tau_k = (TAUREF 2``\ :sup:`8` ``+ rho p_k(t) + b 2``\ :sup:`18`\ ``) mod 2``\ :sup:`32`

with 11 integer and 21 fraction bits, so the phase wraps modulo 2,048 samples.
The engine steps ``tau_k`` by additions modulo 2\ :sup:`32`, which gives the same
bits. Along the coarse rho loop the step is
``d_k = (RSTEP p_k(t)) mod 2``\ :sup:`32` from the start value ``TAUREF 2``\ :sup:`8`,
and along the bias loop it is ``BSTEP 2``\ :sup:`21`.

Metric
~~~~~~

The grid value of satellite ``k`` at ``tau_k`` is read with ``i = tau_k[31:21]`` and
``f = tau_k[20:13]`` from the satellite's cell ``G`` as

``Gi = G[i] + ((f (G[(i + 1) mod 2048] - G[i]) + 128) >> 8)``

which lies between the two values read. The weight uses the cell mean ``mu`` of
Detection. For ``mu = 0`` the weight is ``w = 0``. Otherwise, with ``e = bitlen(mu)``,
the reciprocal is

``R = floor((2``\ :sup:`e+15` ``- 1) / mu)``

which lies in 32,767 to 65,535 and is the quotient of a 16-bit restoring division.
The weight is ``w = (WGT R + 128) >> 8`` (16 bits), and the contribution of the
satellite is

``c_k = min((Gi w + 2``\ :sup:`s-1`\ ``) >> s, 65535)`` with ``s = e + 7``

which is the ratio ``Gi / mu`` times the weight ``WGT / 16``, with 4 fraction bits. A satellite whose
weight is zero contributes 0. The metric of a candidate is ``M = sum over k of c_k``.
It is 20 bits wide and cannot overflow.

Coarse grid
~~~~~~~~~~~

The coarse candidates are, in scan order:

* bearing index ``m`` from 0 to ``NTH - 1`` (outer loop), with ``t = m 2``\ :sup:`10 - THLOG`;
* rho index ``n`` from 0 to ``NRHO - 1``, with ``rho = n RSTEP``;
* bias index ``j`` from 0 to ``NBIAS - 1`` (inner loop), with ``b = 8 j BSTEP``.

The coarse grid starts at rho 0 and bias 0, so the host places the start of its
bias search in ``TAUREF``. Bearing counts are powers of two, which makes the bearings
equally spaced table indices over the full turn. At rho 0 every bearing gives the
same candidate, and the tie rule below keeps the one at bearing 0.

Candidate lists
~~~~~~~~~~~~~~~

The engine keeps the ``T`` best coarse candidates by sorted insertion. A candidate
enters the list ahead of every entry with a smaller metric and behind every entry
with an equal or larger one, so that among equal metrics the earlier candidate in
scan order ranks first. A candidate that would rank ``T`` or lower is dropped.

The fine grid is centred on the first coarse candidate ``(rho*, t*, b*)``. Its
candidates are, in scan order:

* ``v`` from ``-FTN`` to ``FTN`` (outer loop), with ``t = (t* + v FTSTEP) mod 1024``;
* ``u`` from ``-FRN`` to ``FRN``, with ``rho = rho* + u FRSTEP``;
* ``w`` from ``-FBN`` to ``FBN`` (inner loop), with ``b = b* + w FBSTEP``.

Bearings wrap modulo the full turn. A candidate with ``rho`` below zero is scanned
but not entered in the list, so the scan length does not depend on the best
candidate. The fine list is kept by the same insertion rule and is the final
ranking. The metric of the centre equals that of the best coarse candidate.

Scan slots
~~~~~~~~~~

The scan reads the accumulator cells in scan slots. A scan slot is a slot of kind
SCAN that passes fold and the transforms as a bubble and carries the job's context,
job number and generation in its tag. Cycle ``c`` of a slot at ncacc is counted
from the cycle in which ncacc takes the slot's first sample. In every scan slot cd
owns the four bank ports in the budget, cycles 96 to 511, which is 416 cycles. By
cycle 96 the last bank write of the slot before and det's previous-cell reads after
it are done, and the slot after a scan slot writes no bank before cycle 512. No
other access meets cd's reads, so a scan never depends on other traffic.

Each lane reads rows ``r`` and ``r + 1`` (16 consecutive phases from ``8 r``) of one
cell per cycle, so one read serves two consecutive bias candidates of the
satellite. With ``Q = ceil(K/4)`` a pair of bias candidates takes ``Q`` budget
cycles, which gives ``2K / Q`` evaluations per budget cycle. A bearing always takes
at least 32 budget cycles, because the projections of the next bearing are made
meanwhile. In the fine grid the ``2 FBN + 1`` bias candidates of a row take ``FBN +
1`` pairs, and the second candidate of the last pair is discarded. In the coarse
grid bias indices ``2 i`` and ``2 i + 1`` form a pair. The scan takes

``C = NTH max(NRHO NBIAS Q / 2, 32) + 64 + (2 FTN + 1) max((2 FRN + 1)(FBN + 1) Q, 32)``

budget cycles, where the 64 cycles lie between the coarse and the fine grid, and the
job has ``ceil(C / 416)`` scan slots. A descriptor whose ``C`` exceeds 2\ :sup:`20`
is rejected.

Sched grants the scan slots from the context's own share, in order, directly behind
the job's last block, so they count against the context's quota like blocks and the
job is backlogged from its last block to its last scan slot. Scan slots of different
contexts interleave in whatever order arbitration gives, and each scan continues
where it stopped. The first scan slot's budget starts at cycle 96 like every other.
Det delivers the mean of the job's last cell by cycle 40 of that slot, and cd has
the last weight by cycle 80.

The job's cells belong to it until its last scan slot. A later job of the context
that names one of them may be granted a block in any slot after that scan slot,
because that block writes no bank before cycle 512 of the scan slot.

Result block of a CD job
~~~~~~~~~~~~~~~~~~~~~~~~

A CD job writes the peaks of its satellites as every job does, and behind them, from
``RESADDR + 64 NSAT``, the collective result:

.. list-table::
   :header-rows: 1

   * - byte offset from ``RESADDR + 64 NSAT``
     - content
   * - ``16 r`` (``r`` = 0 to 7)
     - fine candidate of rank ``r``
   * - ``128 + 16 r``
     - coarse candidate of rank ``r``
   * - ``256 + 8 k``
     - satellite ``k`` at the first fine candidate

Candidate entry (two words):

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 19:0
     - metric ``M``
   * - 0
     - 29:20
     - bearing index ``t``
   * - 0
     - 55:32
     - ``rho``, signed
   * - 0
     - 63
     - valid: the rank holds a candidate
   * - 1
     - 15:0
     - bias ``b``, signed, 1/8 sample

A rank of ``T`` or more, or one that the list did not fill, is two zero words.

Satellite word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 18:0
     - predicted code phase ``tau_k[31:13]`` (11 integer and 8 fraction bits)
   * - 35:20
     - contribution ``c_k``
   * - 63:40
     - interpolated value ``Gi``

The record is written after the whole block has been written, as for every job.

Commit, geometry reads and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The commit point of a CD job is the record writer's take-up of cd's offer of the
collective result after the fine grid. Det's hand-off of the job's peaks is not a
commit point, and the peaks may be written before it. If the job then ends without
completing, the result block holds whatever was written and the record tells the
outcome.

Each context has two scan states, which its CD jobs use in turn in acceptance order.
A state stays with its job until the job's hand-off or end. Once the job's first
block has been granted and its state is free, the geometry table is read over the
master into the state as one burst of ``K`` beats. The first scan slot is granted
only when the geometry has arrived, and the context is not backlogged while it
waits. The wait does not occur in ordinary operation. The first block is granted at
least ``K`` slots before the first scan slot, and the state's previous job had its
last scan slot at least six slots before that, which leaves its hand-off several
hundred cycles to spare. The wait binds only while host memory or the result writes
fall behind the chain, and it ends at most one host read after that hand-off.

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - bus error on a geometry read
     - the job ends before its scan with a failed record, cause GEOMETRY (11)
   * - abort with a geometry read outstanding
     - the aborted record waits until the read's last beat has returned. Data and
       errors of a read whose job has ended are discarded.
   * - abort or result write error during the scan
     - cd drops the scan state, no later scan slot of the job is launched, and the
       job gets one record as in `Errors`_
   * - context disabled or draining during the scan
     - no effect; the job keeps its quota and completes
   * - abort in the cycle in which the writer takes up cd's offer
     - the abort comes first and the job ends aborted

Abort and drain
---------------

Abort ends the context's accepted jobs that have not reached their commit point.
No slot of an aborted job starts more than 1,024 cycles after the abort write is
accepted. Blocks of the job already in the chain are dropped before they write any
cell, pending result writes are cancelled, and when every unit has let go of the job
it gets one aborted record, in ring order, and its cells and spectra are released.
A job past its commit point is not affected. Other contexts' slots, cells, spectra
and results are not affected in any way: their grids are bit-identical to a run
without the abort. A refused span fails only its own job, which gets a failed record
in ring order, and the context's next job continues.

A context that is disabled or draining keeps its quota while it has an accepted job
with a slot left to grant, so that job completes at its weighted share.

Arbitration
-----------

The chain takes one block per slot of 512 cycles. Each slot is granted to one
context, as a block slot (one block of one cell) or a fill slot (one new spectrum).
A slot in which no context is backlogged is idle.

Quotas. Over the contexts that are enabled or still hold a fetched job, with
weights ``w``, ``W = sum w`` and the quota of each is ``floor(256 w / W)`` plus one for the contexts with the largest remainders
``(256 w) mod W``, ties to the lower context index, so that the quotas sum to 256.
Quotas are recomputed when that set changes. A context disabled while its job runs
keeps its quota until its last accepted job ends, so that job always completes.

Backlog. A context is backlogged while it has an accepted job with a slot left to
grant, or while it is enabled, not draining and not in error with a descriptor
waiting in its ring (``DRING_HEAD`` differs from ``DRING_TAIL``). Two waits take a
context out of the backlog:

* a full record ring, which stops its next descriptor fetch;
* a job whose next slot is its last block while no detection result buffer can be
  promised to it.

The job depth, a descriptor fetch in flight, record writes and spectrum entries do
not. A backlogged context can therefore have no slot to grant at a decision, for
example while its next descriptor is being read.

Result buffers. The last block of a job is granted only when detection will have a
result buffer for it: ``res_space`` must exceed the number of last blocks granted
and not yet reported done by the chain. A granted last block is never held back at
launch. Detection has enough buffers for the chain with 1 ms spans, even with a last
block in every slot, so this wait binds only while result writes fall behind.

Weighted deficit round robin. At each decision:

* every backlogged context whose deficit is at most 256 adds its quota to its
  deficit; a backlogged context above 256 keeps its deficit;
* a context that is not backlogged has deficit zero;
* among the backlogged contexts with a slot to grant, the largest deficit wins,
  ties to the lowest index;
* the winner's deficit drops by the sum of the quotas added at this decision.

A backlogged context with nothing to grant therefore gains its quota without paying,
and takes the slots it saved once it can be granted again, up to one frame of
credit. A decision at which no context has a slot to grant changes no deficit and
the slot is idle. When every backlogged context has had a slot to grant at every
decision since the deficits last settled, every window of 256 consecutive slots holds
exactly each context's quota, which is within one slot of its weighted share
``256 w / W``. A context that wins while others are backlogged with nothing to grant,
as at start-up while their first descriptors are read, pays the whole quota sum for one
slot and repays the difference at its quota per decision. A window that begins during
that repayment is not bound to the quota, and a context's count in it can differ by more
than one slot from its quota and from its share. A context of one-block jobs fills its
share as long as the host keeps its descriptor ring ahead and takes its records,
because a context holds up to eight jobs from fetch to record.

Spectrum entries. The engine caches 32 spectra. A job reserves the entry of a
satellite when its first cell of that satellite is loaded, just before the
satellite's first slot is granted, and the entry is released when the satellite's
last block has passed the multiply, or when that block will never be launched. A
spectrum that is not cached costs one fill slot, charged to the context that takes
it. The entries held stay below 32 (microarchitecture description, sched), so a
reservation never waits.

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - descriptor fails validation
     - no slot runs; rejected record with cause
   * - bus error on a descriptor fetch
     - no job accepted; the context enters its error state, ``ERR_INFO`` names the
       descriptor index, error interrupt; ``DRING_TAIL`` does not advance
   * - bus error on a result write
     - failed record, cause RESULT
   * - bus error on a record write
     - That job has no record, and ``RRING_HEAD`` does not advance. The context
       enters its error state, ``ERR_INFO`` names the job and the error interrupt
       rises. Every other accepted job of the context, and a descriptor whose fetch
       is under way, still gets exactly one record in ring order and as soon as it
       would without the error, whether or not the context is enabled again
       meanwhile.
   * - span refused after acceptance
     - failed record, cause SPAN
   * - bus error on a geometry read
     - failed record, cause GEOMETRY
   * - code load of a code in use
     - refused; ``CODE_STATUS`` bit 2; interrupt
   * - bus error during a code load
     - code not loaded; ``CODE_STATUS`` bit 3; interrupt
   * - capture overflow or mark error
     - counted; status and interrupt; the millisecond is not valid
   * - accumulator saturation
     - flag in the record
   * - write to a busy context's configuration
     - SLVERR, no change

AXI master
----------

The master issues INCR bursts of 64-bit beats (``size`` 3, ``len`` at most 15,
``id`` 0, all strobes set) at 8-byte aligned addresses, and never crosses a 4 KB
boundary. It keeps at most four read bursts and at most four write bursts
outstanding. Every burst has ID 0, so the interconnect must return read data and write
responses in the order of the requests. A response other than OKAY on any beat is a bus
error for the transfer that issued it.
