Braemar-ACQ microarchitecture
=============================

The engine is one synchronous block. Capture fills the snapshot ring at the
front-end rate, and all searching runs afterwards from the ring through a chain that
takes one 2,048-sample block per slot of 512 cycles::

    s_axis --> snap --> fold --+--> fft: fwd, x conj(C), normalize, inv --> ncacc --> det --> sched --> m_axi
                               |        ^ spectrum cache
               code (NCO) -----+--------+
    s_axil <-> regs             sched grants and launches one slot at a time
    m_axi  <-> axim             descriptors, codes, results, records

``rtl/brq_defs.vh`` holds every shared width, field and code. This note gives the
unit interfaces, the slot and tag protocol, and the rules that hold between units.
The arithmetic at every unit boundary is the one of the interface specification.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``brq_regs``
     - AXI4-Lite registers, configuration checks, interrupt
   * - ``brq_snap``
     - capture, stamps, pins, span checks, ring reads with prefetch
   * - ``brq_code``
     - code and sign memory, code loads, sign lookups, spectrum cache with
       reservation, code NCO for fill slots
   * - ``brq_fold``
     - carrier wipe-off on 16 lanes, sign wipe-off, coherent fold into two buffers,
       block normalization, chain source
   * - ``brq_fft``
     - forward transform, spectrum multiply or spectrum write, normalization buffer,
       inverse transform, tag pipeline
   * - ``brq_ncacc``
     - power, exponent alignment, slide, saturating accumulation in four banks,
       final pass to detection, detection reads
   * - ``brq_det``
     - mean, code peaks, Doppler neighbours, merge, interpolation, threshold,
       result hand-off
   * - ``brq_sched``
     - descriptor fetch and validation, spectrum reservation, arbitration, grants,
       slot launch, abort and drain, result and record writes
   * - ``brq_axim``
     - AXI4 master shared by three read clients and one write client

Slots and tags
--------------

Sched launches exactly one slot every 512 cycles from a free-running slot counter,
starting 512 cycles after reset. A launch is a one-cycle pulse ``launch_valid`` with
``launch_tag`` and, for fill slots, ``launch_code`` and ``launch_rate``. When no slot
is ready the launch carries an idle tag. The chain is therefore a continuous stream
of 512-cycle slots, and every unit downstream sees ``first`` exactly every 512
cycles once the first slot has arrived.

Fold and code start their output exactly ``BRQ_SRC_LAT`` (4) cycles after the
launch pulse and hold ``valid`` for 512 cycles. Fold drives the chain stream for
every slot: block data for a block slot and zero data for any other kind, always
with the launched tag, in which fold fills the exponent field of block slots. Code
drives the chip lanes for fill slots and zeros otherwise.

The tag (``BRQ_TAG_*``) travels with the block through fft, ncacc and det:

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``KIND``
     - idle, block, fill or scan
   * - ``CTX``, ``JOB``
     - context and the job's parity bit; a context has at most two jobs in the
       chain, the running one and the next
   * - ``CELL``
     - accumulator cell
   * - ``ORD``
     - position of the cell in the job's cell list
   * - ``SAT``
     - satellite index in the job
   * - ``CFIRST``, ``CLAST``
     - first and last block of the cell
   * - ``JFIRST``, ``JLAST``
     - first and last block of the job
   * - ``DLO``, ``DHI``
     - the cell is the first or last cell of its satellite
   * - ``SATLAST``
     - the cell belongs to the job's last satellite
   * - ``ENTRY``
     - spectrum cache entry read by the multiply, or written by a fill
   * - ``SLIDE``
     - phase slide of this block, ``s_b`` of the specification
   * - ``EXP``
     - block exponent, signed: fold writes ``sf``, fft replaces it with
       ``sf + sn + 22``
   * - ``NCLOG``
     - ``h = bitlen(N - 1)``
   * - ``THR``
     - detection threshold of the job
   * - ``GEN``
     - generation of the context and job bit, flipped by each kill of that pair

Lane order. Fold output, code chips and the forward input carry, at cycle ``t`` (0
to 511) of a slot, samples ``512 l + t`` in lane ``l``. The forward output and the
spectrum cache use the same lane order: at cycle ``c`` lane ``l = 2 l1 + l0`` carries
element ``{c[8:1], l1, c[0], l0}`` of the forward output, whose bin is the 11-bit
reversal of that index. The inverse output
carries code phase ``512 l + t`` in lane ``l`` at cycle ``t``. Complex lane words are
``{Q, I}`` with I in the low half; lane ``l`` is bits ``[32 l +: 32]``.

Interfaces
----------

All valid/ready pairs follow AXI-Stream rules: a transfer happens in a cycle with
both high, and valid with its payload holds until then. Pulses last one cycle.

regs to the rest
~~~~~~~~~~~~~~~~

Per-context buses are flat, context ``c`` in bits ``[c W +: W]``. ``ctx_abort`` is a
one-cycle pulse per context. ``ctx_enable``, ``ctx_drain`` and the configuration
buses are register outputs. Capture and code commands are one-cycle pulses with
their operands held in registers. Event inputs (``ev_*``) are one-cycle pulses that
set ``IRQ_STATUS`` bits. ``stamp_rd_idx`` selects a stamp and ``stamp_rd_data`` returns
it in the next cycle.

snap
~~~~

* Span check: ``chk_req`` (valid/ready) with context, first epoch and length in
  milliseconds. Exactly one ``chk_rsp_valid`` pulse follows for each request with
  ``window_ok`` and ``capture_ok``. It may take up to ``len + 8`` cycles, one
  millisecond per cycle.
* Ring read: ``rd_req`` (valid/ready) with context, first epoch and span. Snap
  returns either ``32 S`` words on ``rd_data`` (valid/ready, ``last`` on the final one)
  or, when the span is refused, a single beat with ``err`` and ``last`` set. Requests
  are served in order. ``rd_cancel`` drops every request and every word not yet
  delivered. Snap checks the span against the window of ``rd_req_ctx`` and the stamps.
* Capture never stalls the stream: ``s_axis_tready`` is high out of reset.

code
~~~~

* ``code_loaded``: loaded mask as seen by validation. ``code_in_use`` from sched:
  codes named by any accepted job, held until the job's entries have been released. A load request drops the loaded bit, waits two
  cycles and then checks ``code_in_use``.
* Sign lookup for fold: ``sign_req_valid`` with code and epoch; ``sign_rsp_valid``
  and the bit follow exactly two cycles later. One request per cycle.
* Sign check for validation: ``sgn_chk_valid`` with code, first epoch and length;
  ``sgn_chk_rsp_valid`` and ``sgn_chk_ok`` follow exactly two cycles later.
* Reservation: ``res_req`` (valid/ready) with context, job bit, satellite count,
  codes and rates. One ``res_rsp_valid`` pulse follows with ``ok`` and the entry of
  each satellite. With ``ok`` low nothing changed in the cache. With ``ok`` high each
  entry is referenced by the job: an entry already tagged with that code and rate
  (valid or pending) is shared, and a missing one is taken from the unreferenced
  entries, least recently released first, tagged and made pending.
* ``entry_valid`` and ``entry_fillable`` (pending, referenced and no fill granted)
  per entry. ``fill_grant_valid`` with an entry marks the fill granted from the next
  cycle on. Sched sends it when it grants the fill slot. A granted fill always
  completes, because neither a release nor a code load stops it. An entry invalidated
  while its fill runs is freed when the fill ends.
* Fill: on a launch of kind fill, code streams the chips of ``launch_code`` at
  ``launch_rate`` on ``m_fill_chips`` (bit 1 is chip value -1), four per cycle in
  lane order, from ``BRQ_SRC_LAT`` cycles after launch for 512 cycles.
* Spectrum port: ``spec_en``, ``spec_we``, ``spec_addr`` (entry times 512 plus cycle)
  and ``spec_wdata``; ``spec_rdata`` is valid ``BRQ_SPEC_RD_LAT`` (2) cycles after a
  read. Each 64-bit word is four bins of ``{Q[7:0], I[7:0]}``, lane ``l`` in bits
  ``[16 l +: 16]``. A fill writes each word in the same cycle of its slot as a block
  reads it, so a block in the slot after the fill reads every word 512 cycles after
  it was written.
* ``fill_done_valid`` (from fft) makes the entry valid. It follows the fill's last
  write by one cycle, so the entry turns valid during the reads of a block that
  takes the next slot. Until then that block reads a granted entry whose words are
  already written. ``rel_mul_valid`` (from fft,
  when a block with ``JLAST`` has passed the multiply) and ``rel_sched_valid`` (from
  sched, for jobs that end any other way) release every entry the job references.
  A release of a job that holds no entry does nothing, so a second release is
  harmless. Both can arrive in one cycle for different jobs.
* A code load that goes ahead invalidates every entry of that code that no job
  references. An entry of the code that a job references cannot exist, because
  such a load is refused.

fold
~~~~

* Commands: ``cmd`` (valid/ready) with the block's tag, first epoch, span, carrier
  word, sign enable and code; fold accepts a command when it has a free buffer
  or command slot, reads the span from snap and folds it.
* ``blk_ready`` is high when the oldest command's block is folded and can be
  launched, ``blk_err`` when snap refused it, and ``blk_tag`` is its tag. Sched
  launches the head block only with ``blk_ready``; on ``blk_err`` it pulses
  ``blk_discard``, which drops the head. Blocks are launched in command order.
* ``kill_valid`` with ``kill_ctx`` drops every command, fold in progress and folded
  block of that context that has not been launched, and cancels its ring read.
  Sched drops the same blocks from its own queue in the same cycle.

fft
~~~

* Input: ``s_first``, ``s_valid``, ``s_tag``, ``s_data`` from fold, and the fill chips
  from code in the same cycles. For fill slots the forward input is the chips as
  +-16383; for every other kind it is fold's data.
* Output: ``m_first``, ``m_valid``, ``m_tag``, ``m_data`` with a fixed latency
  from input to output, documented in ``brq_fft``. Slots leave in the order they
  entered, every 512 cycles, with their tags; ``EXP`` holds the block exponent.
* For a block slot the forward output is multiplied by ``conj(C)`` of entry
  ``ENTRY``. For a fill slot the forward output is written, quantized, into entry
  ``ENTRY`` and ``fill_done_valid`` follows the last write; the inverse then sees a
  zero block. For idle and scan slots the inverse sees zeros.
* ``rel_mul_valid`` with the context and job bit pulses once when a block slot
  with ``JLAST`` has had its last spectrum read.

ncacc
~~~~~

* Input is fft's output stream. For block slots it accumulates the power into
  cell ``CELL`` under the job's exponent, at index ``(t - SLIDE) mod 2048``.
* The job exponent is kept per context and job bit, set by the block with ``JFIRST``.
* ncacc and det keep a generation bit per context and job bit, reset to zero and
  flipped by every ``kill_valid`` that names the pair (``kill_ctx``, ``kill_jobs``).
  Sched flips its own copy in the same cycle and stamps it into ``GEN`` of every
  later slot of that pair. A block whose ``GEN`` differs from the current generation
  belongs to a killed job: it writes nothing and produces no final pass. Because
  the rule needs no clearing event, a killed job's first block that is still in the
  transform when the kill arrives is dropped like the rest.
* For a block with ``CLAST`` the final sums stream to det on ``m_*``: 512 cycles, four
  words per cycle with their grid indices in ``m_phase``, lane ``l`` sequential in
  the index and the lanes 512 indices apart, with ``m_first`` and ``m_last`` on the
  first and last cycle, the block's tag, the job's exponent ``m_aexp`` and the job's
  saturation flag ``m_sat`` so far.
* ``blk_done_valid`` with the tag pulses once per block slot when its last write is
  done or it was dropped.
* Detection reads: ``rd_valid`` with cell and grid index; ``rd_rsp_valid`` and the
  word follow within ``BRQ_DET_RD_MAX`` cycles, in request order. At most one read
  per cycle. Reads take priority over stream writes and never break the stream.

det
~~~

* Input is ncacc's final-pass stream with no backpressure. Det follows the
  detection rules of the specification, taking the neighbours in Doppler from the
  stream of the next cell and from reads of the previous cell right after each
  stream, so it holds no cell once a cell's stream and its reads are done.
* After the stream of a block with ``JLAST`` det merges, refines and hands the result
  to sched on ``m_res`` (valid/ready): first a summary word laid out like record
  word 0 (``NSAT``, saturation flag, ``A``), then ``NSAT`` times four peaks of two words
  in result-block order, ``last`` on the final word, with context and job bit. The
  acceptance of the summary word is the job's commit point.
* ``res_space`` is the number of free job result buffers (0 to 8, see Result
  buffers below). Det takes a buffer at the first cycle of the final pass of a
  job's last cell. It frees the buffer when the last result word is accepted, when
  the job is killed before it reaches the result queue, or when a killed job leaves
  the head of the queue. Sched does not launch the last block of a job while
  ``res_space`` is less than or equal to the number of jobs whose last block has
  been launched and has not yet been reported by ``blk_done``.
* Previous-cell reads. Det issues at most four reads of cell ``d - 1`` between 14
  and 17 cycles after the last cycle of cell ``d``'s final pass. ncacc answers each in
  three cycles and writes none of a slot's rows to the banks earlier than 41 cycles
  after the slot's first sample, so the reads see cell ``d - 1`` as it was even when
  the next job starts on that cell in the following slot.
* ``kill`` drops the job's state and any result not yet handed off. A finished job
  of the pair stays in the result queue, marked dead, until it reaches the head,
  where it is dropped unless its summary has already been accepted.

sched
~~~~~

* Validation uses the span check of snap, the loaded mask and sign check of code,
  and its own checks of counts, order, region and build.
* Each context holds two jobs from descriptor fetch to record, in two slots of the
  descriptor store. A job number (0 to 7) is given at fetch and carried in the tag,
  and its low bit picks the slot.
* The cell loader of a context reserves the entry of a satellite when it loads the
  first cell of that satellite (one ``res_req`` per satellite, answered within four
  cycles). The context holds that entry until it grants the satellite's last block
  (``DHI`` and ``CLAST``), which hands the reference on to the multiply. A held entry
  whose job is killed or failed, or a satellite end that leaves the launch queue
  without a launch, goes to a release queue of 16 entries that sends one
  ``rel_sched`` pulse per cycle. A request waits until that queue is empty, and a
  kill waits while the queue holds more than 6 releases or the loader may be
  reserving.
* Arbitration, grants and launch follow the specification. A grant of a block slot
  sends a fold command; a grant of a fill slot sends ``fill_grant``. Grants wait in a
  launch queue in grant order; the head is launched at the next slot boundary when
  it is a fill, or a block with ``blk_ready``; otherwise an idle slot is launched.
* A context whose current satellite's entry is fillable takes the fill when it wins
  a slot. Any holder of the entry can take it. A block is ready when its entry is
  valid or no longer fillable, which means that the fill has been granted. The cache
  marks the grant one cycle after ``fill_grant_valid``, so sched itself counts the
  entry as granted in that cycle. The fill's grant is ahead
  of the block's in the launch queue, so the block is launched at the earliest in
  the slot after the fill.
* Kill: an abort pulses ``kill_valid`` with the context and the mask of its accepted
  job numbers, removes the context's block grants from the launch queue, and waits
  until ``blk_done`` has been seen for every launched slot of those jobs and the
  release queue is empty before it writes the aborted records. Fill grants stay in
  the queue and are launched, so the entry is filled for every other holder.
* Writes: one record write at a time waits for its response while the next job's
  result bursts are issued. Responses return in request order, so the record's comes
  first. A result burst still waits for its own response before the next burst, and
  a job's record is written only after every response of its result block.
  Descriptor fetches are one at a time.
* The last block of a job is granted only while ``res_space`` exceeds the last
  blocks granted and not yet done (less those dropped from the launch queue), so
  the launch never waits for a result buffer.

Spectrum entry bound. Every referenced entry is held for one of these:

.. list-table::
   :header-rows: 1

   * - holder
     - entries at most
   * - current satellite of each context
     - 8
   * - satellite end granted and waiting in the launch queue (depth 2)
     - 2
   * - satellite end launched and not past the multiply
     - 3

A block's last spectrum read comes about 1,055 cycles after its launch (the source
latency, 540 cycles to the first read and 512 reads), so at most three launched
blocks are short of the multiply. Releases in the release queue still count, but a
reservation is only requested with that queue empty, so the bound of 13 holds at
every reservation and only falls between them. 13 is well below the 32 entries, and
the bound checker asserts the eight plus two that sched owns.

axim
~~~~

Three read clients (0 descriptors, 1 code loads, 2 geometry) and one write client.
A read request names an address and ``len`` (beats minus one, at most 15) that never
crosses 4 KB; the data return on the client's ``rd`` stream with ``last`` and an
``err`` bit per beat. A write request names address and length; the client then
sends the beats on ``wr_data``, and one ``wr_done_valid`` pulse with ``err`` follows
the write response. Read requests are served round robin among clients, one burst
outstanding at a time; writes one burst at a time.

Result buffers
--------------

Det keeps every finished job in a result queue until sched has accepted its last
result word. A queue entry holds the summary fields and the number of the job's
result area, and jobs leave the queue in the order in which they finished. The
areas hold the ranked peaks, 64 entries of 91 bits each (16 satellites times four
ranks), in one memory of 16 areas (1,024 x 91 bits behind ``brq_ram_sp``). A context
uses one area for the job whose cells are being decided, and each queue entry keeps
its job's area until it leaves, so the memory needs one area per context and one
per queue entry. The queue has eight entries of 24 bits in flip-flops.

The depth follows from the chain timing of a job's last block. We measured these
times in the top testbench with one-block jobs of one satellite, counted from the
launch pulse:

.. list-table::
   :header-rows: 1

   * - event
     - cycles after launch
   * - final pass of the last cell reaches det, buffer taken
     - 1,625
   * - ``blk_done`` of the last block
     - 2,135
   * - job enters the result queue
     - 2,201
   * - last result word accepted by sched
     - 2,219

The first three are fixed by the pipeline. The last one depends on the write client
and host memory.

At the slot decision for a last block, sched counts the last blocks still in flight.
With a last block in every slot these are the blocks launched one to four slots
earlier, because 2,135 cycles is less than five slots. The one launched four slots
earlier has also taken its buffer, so it is counted twice for about 510 cycles.
Older jobs hold a buffer only until their hand-off ends. The wait therefore never
binds when the buffers outnumber these five counts plus the jobs launched five or
more slots earlier that have not been handed off. With the measured hand-off no
such job is left, and six buffers would be enough. We use eight. The wait then binds
only when a hand-off ends more than 3,584 cycles after its launch decision (about
1,450 cycles after ``blk_done``), which leaves room for the record writes of other
contexts and for slow host memory. Eight buffers also make 16 areas, which fills the
4-bit area number.

Jobs with more blocks or more satellites launch fewer last blocks per slot, so
one-block jobs of one satellite are the worst case for the buffers. Sched promises a
buffer at the grant of a last block, which comes at most two slots before its launch
(the launch queue depth), so the wait binds about two slots earlier than a check at
launch. With eight buffers it still binds only when hand-offs fall behind.

Memories
--------

Every memory sits behind ``brq_ram_sp`` (single port, one read or one write per
cycle, read data one cycle after the read, no write mask), which maps arrays over
4,096 bits to the PDK's fakeram macros and keeps smaller ones in flip-flops.
Constant tables are generated modules with a registered or combinational lookup,
committed with their generators in ``rtl/gen/``. They are not placed behind a shared
ROM wrapper, because fold needs 16 carrier lookups per cycle and every twiddle stage
of the transforms needs its own table, so each table is built as logic next to its
users. The twiddle tables are 512 x 32 bits each, and a synthesis flow that counts
such tables as memories must be told to build them as logic.
