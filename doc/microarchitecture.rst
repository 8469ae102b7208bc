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
   * - ``brq_cd``
     - weights, geometry read, collective scan of the job's cells in scan slots,
       candidate lists, result hand-off (CD build)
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
     - bits
     - meaning
   * - ``KIND``
     - 1:0
     - idle, block, fill or scan
   * - ``CTX``, ``JOB``
     - 4:2, 7:5
     - context and the job number (0 to 7, fetch order modulo 8); a context has at
       most eight jobs from fetch to record
   * - ``CELL``
     - 12:8
     - accumulator cell
   * - ``ORD``
     - 17:13
     - position of the cell in the job's cell list
   * - ``SAT``
     - 21:18
     - satellite index in the job
   * - ``CFIRST``, ``CLAST``
     - 22, 23
     - first and last block of the cell
   * - ``JFIRST``, ``JLAST``
     - 24, 25
     - first and last block of the job
   * - ``DLO``, ``DHI``
     - 26, 27
     - the cell is the first or last cell of its satellite
   * - ``SATLAST``
     - 63
     - the cell belongs to the job's last satellite
   * - ``ENTRY``
     - 32:28
     - spectrum cache entry read by the multiply, or written by a fill
   * - ``SLIDE``
     - 43:33
     - phase slide of this block, ``s_b`` of the specification
   * - ``EXP``
     - 50:44
     - block exponent, signed: fold writes ``sf``, fft replaces it with
       ``sf + sn + 22``
   * - ``NCLOG``
     - 54:51
     - ``h = bitlen(N - 1)``
   * - ``THR``
     - 62:55
     - detection threshold of the job
   * - ``GEN``
     - 64
     - generation of the context and job number, flipped by each kill of that pair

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
* Reservation: ``res_req`` (valid/ready) names context, job, code and rate of one
  satellite. Exactly one ``res_rsp_valid`` pulse follows, four cycles after the
  request was taken, with ``res_rsp_entry``. An entry already tagged with that code and
  rate (pending, granted or valid) gains a reference. Otherwise a free entry is taken,
  the lowest index first, or when none is free the unreferenced valid entry that was
  released longest ago. That entry is tagged, made pending and gets one reference.
  Sched keeps the entries held below 32, so a miss always finds an entry.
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
  already written.
* Releases drop one reference each. ``rel_mul_valid`` with ``rel_mul_entry`` comes
  from fft for a block slot with ``DHI`` and ``CLAST`` (the satellite's last block),
  whether or not its job was killed. ``rel_sched_valid`` with ``rel_sched_entry``
  comes from sched for a reserved satellite whose last block will never reach the
  multiply. Both can pulse in one cycle, also for one entry, which then drops two
  references. Fill slots release nothing.
* A code load that goes ahead invalidates every entry of that code that has no
  references. Such a load is refused while a job names the code, but a job can leave
  ``code_in_use`` a few cycles before its last release arrives, so an entry of the
  code that is still referenced is marked stale instead. A stale entry is never
  shared again and is freed at its last release.

The reservation runs as a short pipeline, counted in cycles after the request is
taken. Each stage holds at most a 21-bit equality compare or a 32-entry pick.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 1
     - tag compare, code with the low rate half and the high rate half apart
   * - 2
     - hit, free entry and oldest released entry, from the state of this cycle
   * - 3
     - commit: tag, state and count written at the end of the cycle; the next
       request can be taken
   * - 4
     - ``res_rsp_valid``

Each entry has a 6-bit reference count. A context references an entry for the
satellite it is granting and for its granted slots that have not passed the
multiply, so a count stays far below 63. The checker asserts that no count wraps
and that a miss finds a free or unreferenced valid entry.

Release order. Each release is taken into a register, then decoded and applied in the
next cycle, where the count and the entry's place in the release order change at the same
clock edge. When the count reaches zero the entry becomes the most recently released
one. It stays valid if it was valid, and a pending entry is freed so that no fill is
spent on it. The order is a matrix of one bit per pair of entries, so the oldest
unreferenced valid entry is found in one stage without a search. Entries released in
the same cycle keep their previous order among themselves.

Release and miss in the same cycle. The pick in cycle 2 sees every release pulsed at
least two cycles before it. A release pulsed later counts as after the miss: the miss
does not take that entry, and the entry is placed as released after it. If the last
reference of a hit entry is released between the compare and the commit, the commit
references it again, and a pending entry that was freed meanwhile becomes pending
again with its tag unchanged.

fold
~~~~

* Commands: ``cmd`` (valid/ready) with the block's tag, first epoch, span, carrier
  word, sign enable and code; fold accepts a command when it has a free buffer
  or command slot, reads the span from snap and folds it.
* ``blk_ready`` is high when the oldest command's block is folded and can be
  launched, ``blk_err`` when snap refused it, and ``blk_tag`` is its tag. Sched
  launches the head block only with ``blk_ready``; on ``blk_err`` it pulses
  ``blk_discard``, which drops the head. Blocks are launched in command order.
* ``kill_valid`` with ``kill_ctx`` and the job mask ``kill_jobs`` drops every
  command, fold in progress and folded block of those jobs that has not been
  launched. Blocks of the context's other jobs stay. Fold has at most one ring read
  outstanding, so when the fold being read belongs to a killed job, ``rd_cancel``
  clears the read port of snap and no other request is lost. Sched drops the same
  blocks from its own queue in the same cycle, and discards only blocks with
  ``blk_err``.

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
* ``rel_mul_valid`` with ``rel_mul_entry`` pulses once, three cycles after the last
  spectrum read of a block slot whose tag has ``DHI`` and ``CLAST``, naming the
  slot's ``ENTRY``.

ncacc
~~~~~

* Input is fft's output stream. For block slots it accumulates the power into
  cell ``CELL`` under the job's exponent, at index ``(t - SLIDE) mod 2048``.
* The job exponent is kept per context and job number, set by the block with ``JFIRST``.
* ncacc and det keep a generation bit per context and job number, reset to zero and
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
* Scan slots write nothing, make no final pass and no ``blk_done``. In the cycle in
  which ncacc takes the first sample of any slot it pulses ``scan_first`` with the
  slot's tag on ``scan_tag``, so cd counts its slot cycles from the same cycle 0.
* ncacc registers every input before any logic and takes a sample, kill or read from
  those registers, a cycle after it is at the port. Cycle 0 of a slot is therefore the
  cycle after the first sample arrives. A final pass still ends in the cycle after a
  kill of its job, because its valid also sees the kill at the port.
* ncacc leaves reset a cycle after ``rst_n`` rises. Nothing can reach it in that
  cycle, because the first slot is launched 512 cycles after reset, no kill comes
  before a job has been accepted, and det and cd read only after slots have arrived.
  The checker asserts it.
* Scan reads: in cycles 96 to 511 of a scan slot (the budget) cd owns the four bank
  ports. Lane ``l`` names a cell of bank ``l`` and a row ``r``, and the read takes the
  even and the odd macro of that bank that hold rows ``r`` and ``(r + 1) mod 256``,
  which may lie in different quarters. The 16 words are on ``bank_rd_data`` three
  cycles later, with no valid.
* The stream of the slot before has written its last row by cycle 96, det's
  previous-cell reads are issued in cycles 29 to 32, and the slot after loads no row
  before cycle 512. The checker asserts that no stream access is asked for in the
  budget and that cd reads only there. A det read reaches its macro two cycles after
  it is asked for, a cycle later than a scan read, so the checker also asserts that no
  det read is asked for from cycle 95 on. Scan reads are therefore not arbitrated,
  which keeps them off the row caches' grant path. Should another access ever meet a
  scan read, that access keeps the macro and the scan read returns another row.

det
~~~

* Input is ncacc's final-pass stream with no backpressure. Det follows the
  detection rules of the specification, taking the neighbours in Doppler from the
  stream of the next cell and from reads of the previous cell right after each
  stream, so it holds no cell once a cell's stream and its reads are done.
* After the stream of a block with ``JLAST`` det merges, refines and hands the result
  to sched on ``m_res`` (valid/ready): first a summary word laid out like record
  word 0 (``NSAT``, saturation flag, ``A``), then ``NSAT`` times four peaks of two words
  in result-block order, ``last`` on the final word, with context and job number. The
  acceptance of the summary word is the job's commit point, except for a CD job.
* ``res_space`` is the number of free job result buffers (0 to 8, see Result
  buffers below). Det takes a buffer at the first cycle of the final pass of a
  job's last cell. It frees the buffer when the last result word is accepted, when
  the job is killed before it reaches the result queue, or when a killed job leaves
  the head of the queue. Sched does not launch the last block of a job while
  ``res_space`` is less than or equal to the number of jobs whose last block has
  been launched and has not yet been reported by ``blk_done``.
* Previous-cell reads. Det issues at most four reads of cell ``d - 1`` between 14
  and 17 cycles after the last cycle of cell ``d``'s final pass. ncacc answers each in
  four cycles and writes none of a slot's rows to the banks earlier than 41 cycles
  after the slot's first sample, so the reads see cell ``d - 1`` as it was even when
  the next job starts on that cell in the following slot.
* ``kill`` drops the job's state and any result not yet handed off. A finished job
  of the pair stays in the result queue, marked dead, until it reaches the head,
  where it is dropped unless its summary has already been accepted. A head job
  killed before its commit point is dropped in the cycle after the kill, with
  ``m_res_valid`` already low in that cycle. A job that finished in the cycle of its
  kill is marked by its generation and dropped one cycle later than that.
* CD jobs. Sched sets the tag bit ``CD`` (68) on every block slot of a CD job. For
  the final pass of such a block det sends the cell mean to cd on ``mean_valid`` with
  the context, job number and ``ORD`` (the satellite ``k``), eight cycles after the
  pass's last word. The pass ends in cycle 15 of the next slot at ncacc, so the mean
  arrives in cycle 23, well ahead of cd's deadline at cycle 40. A pass that was cut
  or whose job has been killed sends no mean.
* ``m_res_cd`` is set with every word of a CD job's peaks. That hand-off is not the
  commit point, so det never marks the job committed, and a kill stops its words in
  the kill's own cycle, with ``m_res_valid`` low from the next. Sched takes the
  commit point from cd's offer.

cd
~~

cd exists in the CD build only. It computes each CD job's weights from det's cell
means, reads the job's geometry over read client 2 of axim, and scans the job's
cells in the budget of its scan slots (cycles 96 to 511 at ncacc, see the interface
specification). It hands the collective result to sched, which writes it behind
the peaks.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - from / to
     - meaning
   * - ``job_valid``
     - 1
     - sched
     - pulse: a CD job's first block has been granted
   * - ``job_ctx``, ``job_job``
     - ``BRQ_CTX_W``, ``BRQ_JOB_W``
     - sched
     - context and job number of the job
   * - ``job_state``
     - 1
     - sched
     - scan state of the context (0 or 1) that the job uses
   * - ``job_k``
     - ``BRQ_SAT_W + 1``
     - sched
     - ``K``, 2 to 16
   * - ``job_cell``
     - ``BRQ_CELL_W``
     - sched
     - first cell ``c0``, with satellite ``k`` in cell ``c0 + k``
   * - ``job_grid``
     - ``3 BRQ_AXI_DW``
     - sched
     - CD descriptor words ``{G2, G1, G0}``, G0 in bits 63:0
   * - ``geo_done_valid``
     - 1
     - to sched
     - pulse: the job's geometry has arrived, failed, or is no longer owed
   * - ``geo_done_ctx``, ``geo_done_state``
     - ``BRQ_CTX_W``, 1
     - to sched
     - context and scan state of that job
   * - ``geo_done_err``
     - 1
     - to sched
     - a beat of the geometry read had ``err`` set
   * - ``mean_valid``
     - 1
     - det
     - pulse: cell mean of one satellite of a CD job
   * - ``mean_ctx``, ``mean_job``
     - ``BRQ_CTX_W``, ``BRQ_JOB_W``
     - det
     - context and job number of the cell's job
   * - ``mean_ord``
     - ``BRQ_SAT_W``
     - det
     - satellite ``k`` (the cell's ``ORD``)
   * - ``mean_value``
     - ``BRQ_ACC_W``
     - det
     - ``mu``
   * - ``scan_first``
     - 1
     - ncacc
     - pulse: a slot's first sample enters ncacc (cycle 0 of the slot)
   * - ``scan_tag``
     - ``BRQ_TAG_W``
     - ncacc
     - tag of that slot
   * - ``bank_rd_valid``
     - ``BRQ_LANES``
     - to ncacc
     - bit ``l``: read of bank ``l`` in this cycle
   * - ``bank_rd_cell``
     - ``BRQ_LANES BRQ_CELL_W``
     - to ncacc
     - cell of lane ``l`` in bits ``[5 l +: 5]``, always a cell of bank ``l`` (cell mod 4 is ``l``)
   * - ``bank_rd_row``
     - ``BRQ_LANES (BRQ_PHASE_W - 3)``
     - to ncacc
     - row ``r`` of lane ``l`` in bits ``[8 l +: 8]``, and the read covers rows ``r`` and ``(r + 1) mod 256``
   * - ``bank_rd_data``
     - ``16 BRQ_LANES BRQ_ACC_W``
     - ncacc
     - word ``j`` (0 to 15) of lane ``l`` in bits ``[384 l + 24 j +: 24]`` is ``G[(8 r + j) mod 2048]``
   * - ``geo_rd_req_valid``, ``geo_rd_req_ready``
     - 1, 1
     - axim client 2
     - geometry read request
   * - ``geo_rd_req_addr``, ``geo_rd_req_len``
     - ``BRQ_AXI_AW``, 4
     - axim client 2
     - ``GEOADDR`` with bits 6:0 cleared, and ``K - 1``
   * - ``geo_rd_valid``, ``geo_rd_ready``
     - 1, 1
     - axim client 2
     - geometry beats
   * - ``geo_rd_data``, ``geo_rd_last``, ``geo_rd_err``
     - ``BRQ_AXI_DW``, 1, 1
     - axim client 2
     - geometry word ``k`` on beat ``k``, last beat, bus error of the beat
   * - ``m_res_valid``, ``m_res_ready``
     - 1, 1
     - to sched
     - collective result words
   * - ``m_res_data``, ``m_res_last``
     - ``BRQ_AXI_DW``, 1
     - to sched
     - result word, ``last`` on the final word of a job
   * - ``m_res_ctx``, ``m_res_job``
     - ``BRQ_CTX_W``, ``BRQ_JOB_W``
     - to sched
     - context and job number, constant over a job's words
   * - ``kill_valid``
     - 1
     - sched
     - pulse: drop every named job
   * - ``kill_ctx``, ``kill_jobs``
     - ``BRQ_CTX_W``, ``BRQ_NJOB``
     - sched
     - context, and the mask of its job numbers

Port timing. Cycle ``c`` of a slot is counted from the cycle of its ``scan_first``
pulse (cycle 0). Every valid/ready pair follows the AXI-Stream rules above.

* Jobs. ``job_valid`` names the state that sched assigned, alternating per context.
  It may arrive while the state still holds the previous job of that state. The new
  job then waits, at most one per state, and the state stays busy throughout.
  A state is busy from the cycle after ``job_valid``. It is freed in the cycle after
  the last result word of the state's job is accepted, or in the cycle after a kill
  of that job once no geometry beat is owed, unless a job waits for the state. The
  waiting job takes the state one cycle later.
* Geometry. When no other read is waiting, ``geo_rd_req_valid`` rises two cycles
  after ``job_valid`` if the state holds no other job, and otherwise four cycles
  after the state is freed. cd has at most one read outstanding and issues the next
  request only after the last beat of the previous read. Reads are served in the
  order in which their jobs take a state.
  A request once offered is held until accepted, even when its job is killed, and
  its beats are then owed. ``geo_rd_ready`` is low for 16 cycles (cycles 4 to 19 of
  an accepted scan slot) while the slot's geometry is loaded.
* ``geo_done_valid`` pulses exactly once per ``job_valid``: two cycles after the
  job's last beat is accepted, with ``geo_done_err`` set when any beat of the read had
  ``err``, or, for a job killed before that, two cycles after the kill when no beat
  is owed and otherwise two cycles after the last owed beat, with ``geo_done_err``
  low. Events that fall due together are sent one per cycle, so a kill that names
  several jobs of a context can delay some of them by a few cycles.
* Means. det sends exactly one mean per satellite of the job, after the job's
  ``job_valid``, and at most one mean in any 64 cycles. The job's last mean must
  arrive no later than cycle 40 of its first scan slot. Means of a job that neither
  holds nor waits for a scan state are ignored.
* Scan slots. ``scan_first`` may pulse for every slot, and cd acts only on kind
  SCAN with the job's current ``GEN``. Pulses are at least 512 cycles apart. A job's
  scan slots carry ``SFIRST`` on the first, ``SLAST`` on the last and the job's state
  in ``SSTATE``, number exactly ``ceil(C / 416)`` and start only after the job's
  ``geo_done_valid`` without error. Other slots may lie between them.
* Bank reads. ``bank_rd_valid`` is high only in cycles 96 to 511 of a scan slot. The
  data of a read in cycle ``n`` must be on ``bank_rd_data`` in cycle ``n + 3``, in
  request order. There is no valid with the data. Reads of a killed job stop within
  three cycles of the kill.
* Results. A job's words are 16 words of the fine list, 16 of the coarse list and
  ``K`` satellite words, in result-block order, with ``last`` on the final one. They
  are offered no earlier than cycle 512 of the job's last scan slot, and no later
  than cycle 1,024 of it when the hand-off of an earlier job is not still waiting on
  ``m_res_ready``. Jobs hand off in the order of their last scan slots, never
  interleaved, and ``m_res_valid`` can be low between the words of a job.
* Kill. A kill takes effect in its own cycle: the named jobs, running or waiting,
  lose their state, and a hand-off of a named job stops, with ``m_res_valid`` low from
  the next cycle. A word accepted in the cycle of the kill is the last one sched sees.
  Scan slots of a killed job that are still in the chain are ignored because of their
  stale ``GEN``.

Scan tag. Sched launches a scan slot with kind SCAN, the job's ``CTX``, ``JOB``
and ``GEN``, and three of the spare bits: ``SFIRST`` (65) and ``SLAST`` (66) on the
job's first and last scan slot and ``SSTATE`` (67) naming the scan state. The other
fields are zero. ncacc writes nothing for a scan slot and grants cd its bank ports
in the budget. A checker asserts that no stream write or det read meets the budget.
A scan slot whose ``GEN`` is stale is ignored by cd, like a killed block.

Scan states. There are 16 states, two per context, and one active state whose
working values are held in registers. Each state is spread over these stores:

.. list-table::
   :header-rows: 1

   * - store
     - size
     - contents
   * - job table
     - flip-flops
     - job number, ``K``, ``c0`` and the used fields of G0 to G2, for the running and
       the waiting job of each state, and the state of its geometry read
   * - position table
     - 16 x 135 bits, flip-flops
     - grid phase (coarse, gap, fine, done), bearing, row, pair and pair cycle, cycle
       count, ``t``, ``rho`` and bias of the next pair, and the best coarse candidate
   * - geometry memory
     - 256 x 64 bits, ``brq_ram_sp``
     - geometry word ``k`` of state ``s`` at ``16 s + k``
   * - weight memory
     - 256 x 21 bits, ``brq_ram_sp``
     - ``R`` and ``e`` of satellite ``k`` of state ``s`` at ``16 s + k``
   * - result memory
     - 256 x 256 bits, ``brq_ram_sp``
     - at ``16 s``: four words of the fine list, four of the coarse list and four of
       satellite words, laid out as the result words
   * - carry memory
     - 64 x 472 bits, ``brq_ram_sp``
     - at ``4 s + q``: the outputs of the four lanes (``Gi``, ``c_k`` and phase of both
       candidates) in cycle ``q`` of a pair left open at the state's last budget end

The ``tau`` bases, steps and projections are not stored. They are computed again
from the position whenever a state becomes active. A scan slot is loaded and stored
on a fixed schedule, counted from its ``scan_first``:

.. list-table::
   :header-rows: 1

   * - cycles
     - step
   * - 2
     - position of the previous active state saved
   * - 3
     - position of the slot's state restored
   * - 4 to 19
     - geometry words read into registers
   * - 22 to 37
     - projections of the current bearing, which also give the ``tau`` base of the
       current row
   * - 24
     - lane vectors (active, cell, weight and shift per lane and pair cycle) follow the
       slot's state from here on
   * - 40 to 55
     - projections of the next bearing, and ``R`` and ``e`` read to make the weights
   * - 91 to 93
     - the cycles of an open pair that were issued in an earlier slot are replayed
       from the carry memory, one per cycle, ending just before the first issue
   * - 94 to 509
     - the sequencer issues one pair cycle per cycle, two cycles ahead of the bank
       ports
   * - 16 to 18 cycles after the budget
     - the lane outputs of the budget's last three issue cycles are written to the
       carry memory
   * - 40 cycles after the budget
     - the lists and satellite words of the state that ran are stored (12 words),
       then those of the next state are loaded (12 words)

The lists are stored about 40 cycles into the next slot, after the last insertion of
the budget, and the next state's lists are loaded well before its first insertion.
Scan slots of different contexts can therefore follow each other in any order.

Slot change. The last pairs of a budget stay in the pipeline until about cycle 26 of
the next slot, and a pair can be cut by the budget end. Every value that such a pair
still reads or writes is kept with its state:

* The lanes pick a pair's weight 12 cycles and its shift 17 cycles after the issue,
  which for the last pair of a budget is cycle 9 and cycle 14 of the next slot. The
  lane vectors are therefore held from the end of the budget until cycle 24 and only
  then follow the next slot's job, whose first cell can lie in another bank lane.
* The sequencer stops at the budget end even inside a pair, and the pair cycle is part
  of the saved position. The lane outputs of the last three issue cycles are written
  to the carry memory at ``{state, pair cycle}``. An open pair has at most three
  cycles issued, and they are the last ones written at their addresses. Because the
  budget, the bearing minimum and the gap are multiples of 4 cycles, only pairs of
  three cycles (``K`` = 9 to 12) are ever cut, after one or two cycles.
* When a state resumes inside a pair, the sequencer raises ``issue_replay`` for the
  cycles already issued, in cycles 91 to 93, with no lane issue. The tail reads the
  carry memory two cycles ahead and puts the words where the lane outputs would
  stand, so the pair sum starts on the replayed ``q = 0`` and the kept outputs hold
  every cycle of the pair. The replayed contributions reach the sum by an OR with the
  lanes, which are idle in those cycles.
* Lists, ``K``, ``c0`` and ``NTOP`` of the tail change only at the list load, after
  the last insertion of the budget.

The scan length ``C`` and the scan-slot count therefore do not depend on where the
budgets cut the pairs.

Geometry. cd issues the read as soon as the job's state is free. In ordinary
operation that is at ``job_valid``. The state is freed by the hand-off of its
previous job or by the kill of that job after its read is complete. Beats of a read
whose job has been killed are discarded, and their error does not reach sched as a
second event. Reads are served in the order in which their jobs took a state.

Job entry. The flags of the job table (running, waiting, killed, geometry state) are
set in the cycle of ``job_valid``, so the busy flags and the read request keep their
timing. The job's fields pass through entry registers and are written into the table
one cycle later. In that cycle kills, means and the read request take the fields
from the entry registers. The clear of the state's position and lists is sent from
the entry registers too, one cycle after ``job_valid``.

Weights. A mean is turned into ``e`` and ``R`` by a restoring divider with a 24-bit
divisor, which takes two cycles per quotient bit because the trial subtraction is
split into halves with a registered borrow. ``R`` and ``e`` are ready 35 cycles
after the mean and are written to the weight memory. ``w = (WGT R + 128) >> 8`` and
``s = e + 7`` are made when a state is loaded, in four stages: the operands, four 8x4
partial products, the two byte products, and their sum with the rounding. A mean that arrives after the load
(the last cell's mean, by cycle 40) is also written straight into the active
registers, so its weight is ready by cycle 80.

Scan pipeline. A pair of bias candidates takes ``Q = ceil(K/4)`` cycles. In cycle
``q`` of a pair, lane ``l`` serves satellite ``k = 4q + ((l - c0) mod 4)`` when it
is below ``K``, whose cell lies in bank ``l``, and is idle otherwise. An idle lane
contributes 0. Stages are counted from the sequencer's issue.

.. list-table::
   :header-rows: 1

   * - stages
     - work
   * - 1
     - ``tau`` of both candidates from the satellite's base plus ``b 2``\ :sup:`18`,
       which leaves bits 17:0 unchanged and needs only a 14-bit add
   * - 1
     - rows ``r = i >> 3`` and ``r + 1`` (mod 256) of cell ``c0 + k``, read issued
   * - 3
     - bank read
   * - 1
     - ``G[i]`` and ``G[i+1]`` of each candidate selected from the 16 phases read,
       which hold all four because the second candidate's ``i`` is at most 7 above
       the first
   * - 7
     - interpolation: difference in two 12-bit halves, product with ``f`` in four
       byte partial products, three rounding adds of at most 16 bits, and the sum with
       ``G[i]``
   * - 7
     - ``Gi w`` as six 8x8 partial products and four adds of at most 16 bits,
       shift by ``s - 1``, then rounding and clamp
   * - 5
     - sum over the four lanes and over the ``Q`` cycles of the pair, the 20-bit
       running sum in two halves with the upper half a cycle behind
   * - 4
     - sorted insertion of the pair: the two candidates are ordered (2 stages), then
       both are compared in 10-bit halves with all eight entries and with the pair
       ahead, and both go in at once

The tau bases and ``rho`` step by 32-bit and 24-bit sums whose upper half adds a
cycle after the lower one, so each row and bearing change is issued one cycle before
the pair that needs it. Compares take the order of the list before the pair ahead
went in, and the insertion stage moves them to the ranks that pair left. A
candidate goes ahead of an entry only with a strictly larger metric, and the second
candidate of a pair goes ahead of the first only with a strictly larger one, which
keeps equal metrics in scan order.

Projection. One projection unit serves the active state, one satellite per cycle,
in 13 stages: the table lookups, the eight 8x8 partial products of ``HN COS[t]`` and
``HE SIN[t]``, their rounded sum in four stages that add by byte position across both
products, then the step
``STEP p`` and ``rho_0 p`` from 8x8 partial products summed in three stages, and the
row start ``(TAUREF 2``\ :sup:`8` ``+ rho_0 p) mod 2``\ :sup:`32`, whose low half is
added as soon as the low half of ``rho_0 p`` is known. It works on the next
bearing while the current one is scanned, which is why a bearing takes at least 32
budget cycles. In the gap between the grids the best coarse candidate is read 30
cycles after the last coarse pair, when its insertion has settled, and the first
fine bearing is projected before the gap ends. The projection starts two cycles after
that read, when the fine start values have settled, so that with 16 satellites the
last base arrives in the last cycle of the gap. ``SIN`` is a generated quarter-wave
table of 257 entries (``rtl/gen/gen_cd_sin.py``).

Satellite words. Each lane keeps its outputs (``tau``, ``c_k`` and ``Gi`` of both
candidates) for 12 cycles, which covers the time from a lane output to the pair's
insertion. When a fine candidate takes rank 0, the kept values of its satellites
replace the satellite words. The hand-off then needs no bank read. For a pair that
resumed in a later slot, the replayed cycles stand in the kept outputs in the place
of the cycles issued in the earlier slot.

Hand-off. A state whose scan has finished is queued once its lists are stored. cd
reads the result memory when the list store and load leave it free and offers on
``m_res`` 16 words of the fine list, 16 of the coarse list and ``K`` satellite words,
``last`` on the final one. The state stays busy until the last word is accepted.

Kills. A job waiting for a killed job's state holds it two cycles after the kill, so
after a kill cd reads no flag of that state on the killed job's behalf:

* The sequencer takes two kills apart. A kill of the active state's job stops its
  scan and its position is not saved. A kill of the job whose slot is being loaded
  stops the load and the restore. Until the restore in cycle 3 the active state is
  still that of the slot before, so a kill of that job leaves the new slot's load
  alone.
* A kill of the slot's job ends the slot's budget from the next cycle.
* A killed job's lists are not stored, but the drain after its budget still runs its
  40 cycles, so the next state's lists are cleared or loaded only after the killed
  job's last pairs have left the pipeline.
* Each entry of the hand-off queue is struck off by a kill of its job, also in the
  cycle in which the entry is popped. A hand-off therefore starts only for the
  state's present job.
* Each entry of the geometry read queue is struck off by a kill of its job, so that
  a job that takes the freed state is read in its own turn.

Both queues keep the states killed in a cycle in a register and clear the entries of
those states in the next cycle, which keeps the kill inputs off the 16 entry selects.
In that cycle the head test masks the head with the same register, and the strike
takes effect from the kill's own cycle. A read queue slot written for a new job in the
cycle of the kill is not struck. The kill mask meets each state's job, and the kill bits
meet the hand-off queue's head and hand-off state, as decoded words in AND-OR terms.

Sched for CD jobs:

* At acceptance it computes the scan length ``C`` and the scan-slot count by an
  iterative multiply and a restoring division by 416, and rejects the job when
  ``C`` exceeds 2\ :sup:`20`. The context's CD jobs take states 0 and 1 in turn.
* ``job_valid`` goes out with the grant of the job's first block.
* The scan slots are granted behind the job's last block. The first one waits for
  ``geo_done_valid`` without error and for the state's previous job to have handed
  off, and the context is not backlogged while it waits.
* Det's peaks are written when det hands them off. cd's words follow at
  ``RESADDR + 64 NSAT``, and the record waits for every write response of both.
* A geometry bus error kills the job like a span failure and gives a failed record
  with cause GEOMETRY. Every end of a CD job waits for its ``geo_done_valid`` before
  the record is written and the state is counted free.

Rate. In every scan slot the budget holds 416 cycles, so ``2K / Q`` evaluations per
budget cycle give at least 3.25 per slot cycle for any ``K`` from 2 to 16 while the
pairs fill the budget. The 32-cycle minimum per bearing, the 64-cycle gap and the last
partial slot come out of that margin, and on grids of a few thousand candidates they
can take more than all of it, so such a scan can fall well below 3 evaluations per
slot cycle. The minimum binds whenever ``NRHO NBIAS Q / 2`` is below 32, as with a
short bias range and many bearings, and the gap and the partial slot weigh most on
scans of a few slots.

sched
~~~~~

* Validation uses the span check of snap, the loaded mask and sign check of code,
  and its own checks of counts, order, region and build.
* Each context holds up to eight jobs from descriptor fetch to record (see `Job
  depth`_). A job number (0 to 7) is given at fetch and carried in the tag.
* The cell loader of a context reserves the entry of a satellite when it loads the
  first cell of that satellite (one ``res_req`` per satellite, answered within four
  cycles). The context holds that entry until it grants the satellite's last block
  (``DHI`` and ``CLAST``), which hands the reference on to the multiply. A held entry
  whose job is killed or failed, or a satellite end that leaves the launch queue
  without a launch, goes to a release queue of 16 entries that sends one
  ``rel_sched`` pulse per cycle. A request waits until that queue is empty, and a
  kill waits while the queue holds more than 6 releases or the loader may be
  reserving.
* A context's cursor passes to the job at the grant pointer only while no grant decision
  and no cell load of that context is in flight, and only once the old job's kill has been
  issued. A job that fails before its kill therefore keeps its cursor, and its held entry
  is dropped between decisions. Picks, fill grants and cell loads name the cursor's job,
  never the pointer's. A decision whose job has ended by the cycle before the pick grants
  nothing. A pick in the cycle the job ends still names that job, cell and entry, and the
  kill drops the block with its reference.
* Blocks of a satellite that are already launched still read its entry up to the
  multiply, also when their job is killed. The release queue therefore remembers the
  context, job and entry of the last three launched blocks. A release at the head of
  the queue that matches one of them is moved to one of four holding places and sent
  after the third launch pulse after that block. A job names each code once, so the
  match is exactly a satellite with a block in the chain. A request does not wait for
  held releases, but a job ends only once they are sent.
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
  until ``blk_done`` has been seen for every launched slot of those jobs and every
  release, held ones included, has been sent before it writes the aborted records.
  Fill grants stay in the queue and are launched, so the entry is filled for every
  other holder.
* Writes: one record write at a time waits for its response while the next job's
  result bursts are issued. Responses return in request order, so the record's comes
  first. A result burst still waits for its own response before the next burst, and
  a job's record is written only after every response of its result block.
  Descriptor fetches are one at a time.
* A summary is taken only while its context has no kill pending, from an abort,
  refused span or CD failure of the context until the kill has been issued. A refused
  span's kill waits for the launch queue to hold no block of the context, and the
  context's summaries wait with it. The commit point of a job therefore never falls
  between an abort of it and its kill.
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
   * - launched block not past the multiply, as its satellite end or through a held
       release
     - 3

A block's last spectrum read comes about 1,055 cycles after its launch (the source
latency, 540 cycles to the first read and 512 reads), so at most three launched
blocks are short of the multiply. The multiply releases a satellite end, and a held
release is sent after the third launch pulse, so each of these blocks holds at most
one entry. Releases in the release queue still count, but a reservation is only
requested with that queue empty and no held release due, so the bound of 13 holds at
every reservation and only falls between them. 13 is well below the 32 entries. The
bound checker counts the references that sched owns and the satellite ends of the
last three launches, and asserts 13 at every reservation.

Job depth
^^^^^^^^^

A context keeps two kinds of job state:

* Two descriptor slots hold the full state of the job being granted and of the next
  one (fields of words 0 and 1, and the satellite and cell words in the descriptor
  store). The low bit of the job number picks the slot. The next job is fetched,
  validated and reserved while the current one is granted, and it may take slots as
  soon as the current job's last slot has been granted.
* A job table of eight entries, indexed by job number, holds what a job needs after
  its last grant: its flags, launched-block count, job id, result address, ``NSAT``,
  status, cause, saturation bit, exponent and codes in use. A job keeps its entry
  from fetch to record, so up to six jobs with every slot granted wait there for
  their results and records.

The fetch of job ``n`` waits until job ``n - 2`` has every slot granted, its kill
issued (when it was killed) and its satellite entry handed on or dropped, because
only then has the grant unit let go of its descriptor slot. It also waits while the
context holds eight jobs or the record ring has no free slot. Records leave in ring
order from a record pointer that follows the job numbers, and the descriptor index of
each record is counted at the record pointer. Blocks of one context leave the chain
in grant order, so results arrive in job order and no reordering is needed.

An abort marks every accepted job of the context that is not past its commit point,
up to eight, and sends one kill with all of their numbers. Each of them leaves with
an aborted record once its launched blocks are done, none of its blocks is left in
the launch queue and its entries are released. A refused span marks only its own
job.

We sized the depth from the time a one-block job of one satellite is held with host
memory answering 200 cycles after each address. The chain and write figures come
from `Result buffers`_ and axim.

.. list-table::
   :header-rows: 1

   * - interval
     - cycles
   * - fetch of words 0 to 3 in one burst
     - about 210
   * - validation and cell load
     - about 50
   * - wait behind the previous job's slot, then grant to launch
     - about 1,024
   * - launch to the last result word accepted
     - 2,220
   * - result burst and record write, each awaiting its response
     - about 420
   * - fetch to record
     - about 3,920

A job is therefore held for about eight slots. A context that is to take every slot
with such jobs needs about eight jobs in hand, and two contexts at 3:1 need about
six in the larger one. Eight jobs fit the 3-bit job number. A job table entry has
132 bits, so the table of one context has 1,056 bits. That is well below the 4,096
bits from which a table goes into a RAM macro, so the table is kept in flip-flops
beside the context state.

Descriptor fetches are one at a time for all contexts, so the fetch must keep up with
one job per slot. The first burst of a fetch reads words 0 to 3, which hold the
whole descriptor of a job of one satellite and one cell, and the rest follows in
a second burst only when there is more. With two bursts for every descriptor, the
sched unit bench (64-cycle slots) showed a context of weight 32 beside one of weight 1
losing a slot per window at start-up, while the first fetches of the two contexts
alternated.

Register stages
^^^^^^^^^^^^^^^

Netlist timing at the slow corner, for sched alone and in both full builds, found the sched
paths below short of 600 MHz. Each now has a register stage. The three rows after them are
det's, whose kill input and result port had little margin left, the next is fold's head,
which reached sched's failure marks, the next three are cd's scan, which missed in the CD
build, the next three are ncacc's and the last eight are code's. Laid out alone, ncacc and
code missed setup on paths from their inputs, because every input port carries hold buffers
against the clock tree's insertion delay and these buffers sat in series with logic:

.. list-table::
   :header-rows: 1

   * - path
     - stage
     - latency added
   * - cell loader and fill grant into the descriptor store address
     - the address is registered before the RAM, and the data are used two cycles
       after the request
     - 1 to 3 cycles per cell load, 1 cycle per fill grant
   * - span multiply of the cell loader
     - the drift is shifted one place per step in its own register, so no shifter
       sits in front of the add
     - none
   * - cell and job end of the winner
     - compared from the arbiter's answer in the cycle before the pick
     - none
   * - epoch step of the cell cursor
     - operands taken out of the cursor array at the pick and added in the next
       cycle, as for the slide
     - none
   * - cursor job into the loader's next-cell compare and start epoch
     - every cursor forms both from its own job, and the loader's context selects
       among them
     - none
   * - quota floor sum
     - each floor is added in the cycle after its last quotient bit
     - none
   * - launch queue pop
     - entries stay in their slot from push to pop and a head pointer names the oldest,
       so a pop moves only valid bits, the pointer and a short key of each entry
     - none
   * - launch queue head into the release queue, the grant unit and the contexts
     - kind, job, entry and end flags are kept by age beside the slots, and only the
       launch registers read a slot through the head pointer
     - none
   * - launch queue discard into the release queue
     - the last port's word is written behind the other pushes in every cycle, and its
       valid moves only the count
     - none
   * - kill into the launch queue's drops
     - each entry's match with the kill is formed from ``kill_next`` a cycle ahead and
       moves with the keys, and the drops into the release queue leave from registers
     - none
   * - launch queue refusal into the contexts' failure marks
     - the refusal leaves without the job table lookup, which each context makes against
       its own killed jobs, and every context takes a copy of it with gates of its own
     - none
   * - launch into the count of launched blocks
     - the count takes a launch from the launch registers, and the launch pulse keeps the
       job from counting as finished in that cycle
     - 1 cycle on the count
   * - refused span and summary into the job table
     - the record fields are written from registered events, while failed and committed
       are still marked at once
     - 1 cycle on the record fields
   * - kill requests into summary acceptance
     - a registered cover of every kill request of the context
     - see the summary rule above
   * - job table into the kill request
     - the flags behind a kill target are formed as next values, and the request leaves
       from two registers that say whether a hard or a fail target will be present
     - none
   * - result port's job into the result address and length
     - the first burst of a summary is set up in the cycle after the acceptance from
       the job table, read with the registered job number, in place of the length step
       that a later burst takes
     - none
   * - record ring address
     - summed per context ahead of the context select
     - none
   * - cd's hand-off job into the writer
     - the job and context are decoded into registers a cycle ahead, and the result is
       taken only while the hand-off still names the decoded job
     - none, because cd sets the job two cycles before it offers the result
   * - collective result address
     - the job table is read in one step and the offset of 64 NSAT added in the next
     - 1 cycle per collective result
   * - cursor job into the release queue
     - a failed cursor's job number, kill bit and held entry are registered in the cycle
       that chooses the kill, and the grant and kill states have registered copies
     - none
   * - code check of validation
     - the result leaves a cycle after the decision, when the lost-code flag has taken
       the loaded-code vector of the decision cycle, so that vector never reaches the
       job table
     - 1 cycle per descriptor
   * - order and CD field checks
     - registered a cycle ahead of the decision, which the end of the fetch always
       leaves room for
     - none
   * - CD scan length product
     - operands shifted in registers, the bearing minimum applied to the settled sum
       after an extra step in each Q state, and the coarse cycles shifted by ``THLOG`` in
       the gap step ahead of the sum
     - 2 cycles of CD validation
   * - kill into det's result queue
     - the drop at the head is taken from the live bits, which the kill strikes in the
       next cycle, and the kill itself only ends the offer
     - 1 cycle on the drop and the buffer's release
   * - det's result port into sched's ready and back into det's state
     - the offer is read from the held head register, which is the head in every state
       but idle, and the next state is formed for both values of the ready
     - none
   * - generation check of det's head into the end of the offer
     - checked a cycle ahead on both head candidates against the generations that the
       kill leaves, and picked by a copy of the head's load flag
     - none
   * - fold's head block into sched's discard and failure marks
     - the oldest command slot is found in the queue state of the next cycle and held in
       registers
     - none
   * - scan weight product ``WGT R``
     - four 8x4 partial products, each with its own copy of ``WGT``, summed into the two
       byte products in the next stage
     - 1 cycle on the weights, which are written by cycle 60 of the slot
   * - fine rho extent ``FRN FRSTEP``
     - summed from its partial terms in two stages
     - 1 cycle on the fine rho start, which is first read in cycle 40
   * - ``rst_n`` into the scan position
     - only the phase and its two flags are reset, and the position registers, which
       every scan slot restores, are written without regard to ``rst_n``
     - none
   * - ncacc inputs into the slot drop, the bank grant and the scan addresses
     - every input is registered before any logic, and the scan read's macro addresses
       are formed from the registered row in the access cycle
     - 1 cycle from fft to det and to ``blk_done``, 1 cycle on det reads (answered in four
       cycles, within ``BRQ_DET_RD_MAX``), none on scan reads
   * - ncacc's slot start into cd
     - ``scan_first`` is formed from copies of the valid and first inputs that drive
       nothing else
     - none
   * - ncacc reset
     - ``rst_n`` is registered and resets the unit a cycle later
     - the unit leaves reset a cycle after ``rst_n`` rises
   * - ``rst_n`` into the reset of every register of code
     - a register of the unit's own drives its reset, and the status and valid outputs
       are held low while it is asserted
     - the unit enters and leaves reset 1 cycle after the block
   * - sign lookup and sign check operands
     - taken into registers in every cycle, with the table reads in the second cycle.
       The lookup offset is formed for every code beside the code select, and each
       group of 32 signs reads with copies of the code of its own. The check is split at
       bit 7, where the borrow of the low bits picks between the high epoch bits and
       these bits less one, formed beside the table read
     - none
   * - reservation request, releases, fill grants and fill ends
     - taken into registers in every cycle and decoded in the next, where a grant or an
       end is applied to the state that the update of its own cycle left
     - none
   * - fill grant and fill end into the new entry of a miss
     - the free pick is a prefix in doubling steps, and the commit chooses between the
       registered free and oldest picks by two flags that the pick registers in a copy
       for each quarter of the entries
     - none
   * - load command and ``code_in_use``
     - taken into registers, with busy, the cleared status and the dropped loaded bit
       shown from the command register
     - 1 cycle on the refusal or invalidation of a load
   * - read request and beats of a code load
     - the transfer of the request and each beat are taken into registers and acted on
       in the next cycle, a chip beat is offered to the chip memory from them, and each
       burst is planned in the state before its request, from a next page formed a cycle
       ahead. The beat data is taken in every cycle and a waiting chip beat is held apart,
       so ``rd_ready`` drives no data enable. The check of ``code_in_use`` leaves the
       address alone, and the sign tables take the code from a copy of their own
     - none on the read channel, 1 cycle on the end of a load after a bus error
   * - fill launch into the code NCO
     - the launch port is taken into registers. In the next cycle the start phase of
       every lane is added into registers of its own, with the upper bits of each long
       sum for both carries, and the lanes load it with the first word of their window
       a cycle later. The two start reads take their bank row from rate bit 31 alone
     - none, the chips still start ``BRQ_SRC_LAT`` cycles after the launch
   * - spectrum read word into ``spec_rdata``
     - the one-hot group select is registered in the read cycle of the macros
     - none

The reset of code is safe in both directions. Every request input of code (``code_load_go``,
``rd_valid``, ``sign_req_valid``, ``sgn_chk_valid``, ``res_req_valid``, ``fill_grant_valid``,
``fill_done_valid``, the two releases, ``launch_valid`` and ``spec_en``) comes from a register
of a unit that rst_n resets, or from its reset state, so every one of them is low in the
first cycle after reset, when code is still in reset. After a reset of a single cycle, code
runs one more cycle and is reset in the first cycle of the other units. Its status and valid
outputs are held low in that cycle, so no unit sees a transfer or an event from it. The
checker of code asserts both rules in every top-level test.

A cell load takes about 15 cycles with its reservation, most of it the span
multiply, and runs between grant decisions. Decisions stay one slot ahead of the
launch behind the launch queue of two, so no launch moves and arbitration still makes
one decision per slot with the same quotas. A kill waits for the grant state machine
to be idle and for a reservation under way, which takes at most three cycles longer
than before, so the 1,024-cycle abort bound keeps its margin.

CD jobs
^^^^^^^

In the CD build the scheduler runs a CD job as its blocks followed by its scan slots. The
flow sits in ``brq_sched_cd`` and ``brq_sched_cd_check`` beside the context trackers, and
the base build has none of it, so it rejects a CD job with cause CD.

* Validation. The fetch reads G0 to G2 behind the cell words. The check keeps them, tests
  the grid fields and the cell order, and then computes the scan length ``C`` by shift and
  add, one partial product per cycle: ``NRHO`` times ``NBIAS / 2``, times ``Q``, at least
  32, shifted by ``THLOG``, and the same for the fine grid. The final sum is split at bit 16
  with a registered carry. A ``C`` over 2\ :sup:`20` is a COUNT failure, and otherwise a
  restoring division by 416, one quotient bit per cycle, gives the scan slot count. A CD job
  takes about 50 cycles more to validate than an ordinary one.
* States and flags. Each accepted CD job takes the next scan state of its context (0, 1, 0
  and so on). The grid words, ``c0`` and the slot count are kept per descriptor slot, and
  the CD flag, the state and the geometry and peak flags per job number.
* Start. ``job_valid`` goes to cd with ``K``, ``c0`` and G0 to G2 three cycles after the
  grant of the job's first block, because the job table is looked up in registered steps. A
  job that has ended by then is not sent, so a kill of a sent job always comes after its
  ``job_valid``. Every block of a CD job carries tag bit ``CD``.
* Scan slots. From the job's last block on, the context loads no cell and grants no block.
  It has a scan slot to grant once the job's ``geo_done_valid`` has arrived without error,
  and it is not backlogged before that. A scan slot is arbitrated, charged and queued like a
  block, with the job's context, number and generation and ``SFIRST``, ``SLAST`` and
  ``SSTATE``, and no fold command. The last scan slot is the job's last grant. A scan slot
  of a job that has ended leaves the launch queue at its slot boundary, and an idle slot is
  launched in its place.
* Results. Det's peaks of a CD job are written at det's hand-off, but that is not the commit
  point. The writer takes up cd's offer in its idle state, and that take-up is the commit
  point. The first take follows six cycles later, after the collective offset, address and
  burst request steps, and later still while the address channel stalls. cd's words are
  taken only after the job's peaks have been written. They go to ``RESADDR + 64 NSAT``, and
  the record follows their last write response. An abort in the cycle of the take-up comes
  first.
* Ends. A bus error on a write of the peaks fails the job like a refused span, with cause
  RESULT. A bus error on the geometry read fails it with cause GEOMETRY and kills it at once.
  That error comes before the job's last grant, and the cursor moves on only after the kill,
  so the launch queue holds no block of a later job that the kill could drop. A kill that
  cuts the peaks leaves det with no last word, so the writer pads the open burst with zero
  words and ends the peaks there. The record of a CD job waits for its ``geo_done_valid``
  and for every launched scan slot to reach ncacc. ncacc gives no ``blk_done`` for scan
  slots, so their ``scan_first`` pulse is counted in its place.
* Disable and drain have no effect on a job in its scan, which keeps its quota like any job
  with a slot left to grant.

axim
~~~~

Three read clients (0 descriptors, 1 code loads, 2 geometry) and one write client.
A read request names an address and ``len`` (beats minus one, at most 15) that never
crosses 4 KB. The data return on the client's ``rd`` stream with ``last`` and an
``err`` bit per beat. A write request names address and length. The client then
sends the beats on ``wr_data``, and one ``wr_done_valid`` pulse with ``err`` follows
the write response.

Read requests are granted round robin among the clients, one grant every two cycles
at most. Each grant places the client number in a four-entry owner queue, and the
beats coming back through the read slice go to the client at the head of that queue,
which is popped when the last beat is taken. A client may therefore have several
requests outstanding and gets its data back in request order, and a bus error reaches
the client whose burst it was. Write requests place their length in a four-entry
queue, the data beats follow in request order with ``last`` set from that length,
and ``wr_done_valid`` pulses in request order, so the write client may issue its next
request before the previous ``wr_done_valid``.

We keep at most four bursts outstanding in each direction. A request is taken only
while fewer than four bursts of its direction are owed (a read is owed until its
last beat is taken by the client, a write until its response arrives), and while the
address register is free.

Response beats that arrive when no address has been taken belong to transfers that
were abandoned at reset. They are accepted and dropped, because ``bready`` is always
high and the read slice is empty while no read is owed.

The depth was sized for one-block jobs of one satellite in every slot with host
memory answering 200 cycles after each address is taken. A burst is in flight for the
latency, its beats and about four cycles of register stages.

.. list-table::
   :header-rows: 1

   * - transfer
     - bursts
     - beats
     - cycles in flight
   * - descriptor fetch
     - 1 read per slot
     - 4
     - 208
   * - result block
     - 1 write per slot
     - 8
     - 212
   * - record, after the result block's response
     - 1 write per slot
     - 2
     - 206
   * - code load
     - 2 reads per load
     - 16 and 3
     - 220 and 207

On average 0.4 read bursts and 0.8 write bursts are in flight (bursts per slot times
cycles in flight, over 512). One burst outstanding would keep up on average, with
little to spare. The record write waits for the result block's response, so one job
keeps the write channel busy for about 410 of the 512 cycles, and the read channel
must take the descriptor prefetches of several contexts and the two bursts of a code
load in the same slots. Each burst that queues behind another costs another 200
cycles. In practice the clients keep fewer bursts outstanding than the master
allows. Sched fetches descriptors one at a time for all contexts, a code load and a
geometry read each issue one burst at a time, and a result burst waits for its own
response, so at most one burst per read client (two in the base build, three in the
CD build) and two write bursts (a result burst and a record) are outstanding. The
depth of four leaves room for a client that pipelines its requests. The owner and
length queues and the 3-bit counters are small, so we did not trim the depth to two.

Result buffers
--------------

Det keeps every finished job in a result queue until sched has accepted its last
result word. A queue entry holds the summary fields and the number of the job's
result area, and jobs leave the queue in the order in which they finished. The
areas hold the ranked peaks, 64 entries of 91 bits each (16 satellites times four
ranks), in one memory of 16 areas (1,024 x 91 bits behind ``brq_ram_sp``). A context
uses one area for the job whose cells are being decided, and each queue entry keeps
its job's area until it leaves, so the memory needs one area per context and one
per queue entry. The queue has eight entries of 26 bits in flip-flops.

The depth follows from the chain timing of a job's last block. We measured these
times in the top testbench with one-block jobs of one satellite, counted from the
launch pulse:

.. list-table::
   :header-rows: 1

   * - event
     - cycles after launch
   * - final pass of the last cell reaches det, buffer taken
     - 1,626
   * - ``blk_done`` of the last block
     - 2,136
   * - job enters the result queue
     - 2,202
   * - last result word accepted by sched
     - 2,220

The first three are fixed by the pipeline. The last one depends on the write client
and host memory.

At the slot decision for a last block, sched counts the last blocks still in flight.
With a last block in every slot these are the blocks launched one to four slots
earlier, because 2,136 cycles is less than five slots. The one launched four slots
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
