Braemar-ACQ design review
=========================

The architecture plan was reviewed against the requirements before any RTL was
written. Each finding is a concrete case that the plan got wrong, worked through step
by step. A second review of the interface specification added five cases (R16 to
R20). The fix of every row is now part of ``doc/interface.rst`` and
``doc/microarchitecture.rst``.

The last column names the test that exercises the fix in the RTL. Where only the
Python model checks the rule so far, the model test is named and the RTL is marked as
not yet covered. The top-level tests named here are written but had not run against
the complete engine when this table was written.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - label
     - failing case
     - severity
     - fix in the design
     - covered by
   * - R1
     - Smooth deficit arbitration repeats every W slots, so a 256-slot window holds a
       partial period. With weights 2,1,1,1,1,1,1,1 context 0 received 58 slots in
       one window against a share of 56.9.
     - serious
     - Quotas of a 256-slot frame by largest remainder, so every 256-slot window
       holds exactly each quota, which is within one slot of the share.
     - not yet covered
   * - R2
     - With the record ring full, a fetched descriptor could be neither run nor
       rejected without overwriting an unread record.
     - serious
     - A descriptor is fetched only when a record slot is free and not reserved,
       and that slot is reserved for it.
     - ``two_record_slots_slow_host`` (``dv/top/test_records.py``)
   * - R3
     - An abort during a CD scan released the cells while the scan went on, and an
       abort racing a completion with result writes in flight gave two records.
     - serious
     - Commit point at the hand-off of the result. An abort before it cancels
       fold, det, the scan and pending result writes and waits for each, then writes
       one aborted record. A job past it completes normally.
     - not yet covered
   * - R4
     - Disabling a context unpinned its window while its job still read the ring,
       and count-mode capture had no pin at all.
     - serious
     - A window is pinned while its context is enabled or has accepted jobs, in both
       capture modes. A span refused after acceptance ends the job with a failed
       record (cause SPAN).
     - partly: ``overflow_at_pinned_window`` (``dv/top/test_capture.py``) for
       continuous capture and an enabled context. Count mode and a disabled context
       with a running job not yet covered.
   * - R5
     - A code reloaded while unused kept its cached spectra, so the next job at the
       same rate correlated against the old chips.
     - serious
     - A code load that goes ahead invalidates every cached spectrum of that code.
     - ``reload_refused_in_use_then_same_rate`` (``dv/top/test_codes.py``)
   * - R6
     - A context's next job could need a fill while the previous job still held its
       entries, asking for a 33rd spectrum entry.
     - serious
     - A job reserves all its entries before its first slot, all or nothing, and
       releases them when its last block has passed the multiply.
     - not yet covered
   * - R7
     - Two contexts sharing a new code and rate could have the second one's block
       granted before the first one's fill, and an abort before the fill left the
       entry unfilled.
     - serious
     - Entries are pending until filled, no block on a pending entry is ready, any
       job using the entry can take the fill, and a granted fill always completes.
     - not yet covered
   * - R8
     - Per-cell exponents let det compare words on different scales. True values
       60, 100, 60 with one cell a step lower read 120, 100, 60 and moved the peak.
     - serious
     - One accumulator exponent per job, ``A = 2 E0 + 6 + h``, set by the job's
       first block.
     - model rule only: ``test_job_exponent_and_alignment``
       (``dv/model/tests/test_arithmetic.py``). RTL not yet covered.
   * - R9
     - One fold engine cannot refill a buffer within a slot at spans of 4 ms and
       more, and a 20 ms fold kept an aborted job's slot 2,560 cycles away.
     - serious
     - Spans up to 3 ms keep the chain full and longer spans leave idle slots. An
       abort cancels a fold in progress and every granted slot not yet started, so
       no slot starts more than 1,024 cycles after the abort.
     - not yet covered
   * - R10
     - With one read per lane per cycle, five satellites put two on one bank and
       the CD scan reached 2.5 evaluations per cycle.
     - serious
     - Clock bias is the inner loop and each lane evaluates two bias candidates
       from one 16-phase read, giving ``2K / ceil(K/4)``, at least 3 for K from 2
       to 16.
     - not yet covered
   * - R11
     - Jobs of four satellites with one cell each and new rate words spent one slot
       in five on fills and reached 937.5 cell-ms per ms.
     - serious
     - One rate word per satellite shared by its cells, and spectra kept across jobs
       with least-recently-released replacement. A new tag still costs one fill slot.
     - not yet covered
   * - R12
     - A det hold on cells reused by the next job took a context out of arbitration
       for about four slots. With weights 8,1,1,1,1,1,1,1 context 0 got 127 slots
       per window against 136.5.
     - serious
     - Det takes Doppler neighbours from the next cell's stream and from reads right
       after each stream, so it holds no cell. A CD job before its scan and a job
       waiting for spectrum entries are not backlogged.
     - not yet covered
   * - R13
     - Fill writes lagged the multiply's reads by the pipeline offset, so a fill
       followed by a block met on the single-port spectrum cache.
     - minor
     - Fill writes and multiply reads use the same pipeline phase.
     - not yet covered
   * - R14
     - A 20 ms block holds the fold for five slot times but is charged one slot.
     - minor
     - No change, because fairness is defined in FFT slots. The specification
       states that the chain is fold-bound beyond 3 ms.
     - not yet covered
   * - R15
     - A bus error that stopped a context left its accepted jobs without records.
     - minor
     - The errors table of the specification gives the outcome for each kind of
       transfer.
     - ``descriptor_fetch_error``, ``result_write_error``, ``record_write_error``
       (``dv/top/test_bus_errors.py``) and ``load_bus_error_and_busy``
       (``dv/top/test_codes.py``). Geometry fetch not yet covered.
   * - R16
     - Two contexts enabled on overlapping regions write the same accumulator
       cells.
     - serious
     - Setting ``enable`` is refused with SLVERR when the region overlaps that of a
       context that is enabled or has accepted jobs.
     - ``region_overlap_on_enable`` (``dv/top/test_regs.py``) for enabled contexts.
       A context with accepted jobs not yet covered.
   * - R17
     - All-or-nothing spectrum reservation let small jobs reserve ahead of a large
       one indefinitely, so the large job starved.
     - serious
     - Reservations are served in acceptance order, and no later job reserves while
       an earlier one waits.
     - not yet covered
   * - R18
     - Doppler interpolation on a peak that is not a Doppler maximum can meet
       ``den = 0`` and divide by zero.
     - serious
     - A candidate must be a Doppler maximum at its code phase (``G > Gl`` and
       ``G >= Gh``) as well as a code peak, so ``den`` is always positive.
     - model rule only: ``test_doppler_candidates_and_refinement`` and
       ``test_interpolation_limits`` (``dv/model/tests/test_detection.py``). RTL
       not yet covered.
   * - R19
     - A job accepted during a code reload could run on a half-loaded code.
     - serious
     - The loaded bit drops when the load is accepted and rises only after all 19
       words arrive with OKAY. The in-use check is made two cycles after the drop,
       so a job accepted in between refuses the load, and a later one is rejected
       with cause CODE.
     - not yet covered
   * - R20
     - A minimum quota of one slot broke the fairness target when uneven weights made
       a share smaller than one slot.
     - serious
     - Weights are limited to 1 to 32, so W is at most 256 and every share is at
       least one slot without a minimum rule.
     - not yet covered

R14 is the only row without a design change. The rows marked not yet covered are
listed in ``doc/test_plan.rst`` with the test that is planned for each.
