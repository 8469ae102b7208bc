Braemar-ACQ design review
=========================

The architecture plan was reviewed against the requirements before any RTL was
written. Each finding is a concrete case that the plan got wrong, worked through step
by step. A second review of the interface specification added five cases (R16 to
R20). A review of the revised plan (eight jobs per context, reservation per
satellite, several bursts outstanding and collective detection in detail) added
R21 to R25. R26 is a fault of the RTL that followed from the fix of R15. R27 to R31
are faults of the collective detection unit's kill handling, R32 a fault of the
scheduler's grant unit and R33 a fault of the collective detection unit's scan across
a slot change, all found in simulation. The fix of every row is now part of
``doc/interface.rst`` and ``doc/microarchitecture.rst``.

The last column names the tests that exercise the fix in the RTL, with the suite of
each (top, or the sched, ncacc or fft unit bench). All of them run under ``make test``.
A row marked partly names the part of the failing case that still has no test.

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
     - ``test_fairness`` (sched unit): every 256-slot window holds each quota, for
       weights 2,1,1,1,1,1,1,1 and a random set. The formal proof ``arb`` (arbiter,
       any two member contexts, any quotas that sum to 256, both always grantable)
       shows unbounded that every 256 consecutive decisions grant exactly each quota.
       The quota computation itself is not covered by a proof.
   * - R2
     - With the record ring full, a fetched descriptor could be neither run nor
       rejected without overwriting an unread record.
     - serious
     - A descriptor is fetched only when a record slot is free and not reserved,
       and that slot is reserved for it.
     - ``two_record_slots_slow_host`` (top); ``test_record_ring_one_slot``,
       ``test_record_ring_of_two``, ``test_record_ring_two_slots_slow_host``,
       ``test_record_ring_four_slots`` (sched unit)
   * - R3
     - An abort during a CD scan released the cells while the scan went on, and an
       abort racing a completion with result writes in flight gave two records.
     - serious
     - Commit point at the hand-off of the result. An abort before it cancels
       fold, det, the scan and pending result writes and waits for each, then writes
       one aborted record. A job past it completes normally.
     - partly: ``abort_around_commit_point`` (top, the abort at every cycle from 20
       before to 20 after the first result write), ``abort_with_results_outstanding``
       and ``random_soak`` (top), ``abort_beside_running_context`` (top),
       ``test_abort`` and ``test_abort_around_commit`` (sched unit), ``test_kill``,
       ``test_kill_first_in_flight`` (ncacc unit). An abort during a CD scan is not
       covered, because the unit is not built.
   * - R4
     - Disabling a context unpinned its window while its job still read the ring,
       and count-mode capture had no pin at all.
     - serious
     - A window is pinned while its context is enabled or busy, in both
       capture modes. A span refused after acceptance ends the job with a failed
       record (cause SPAN).
     - ``overflow_at_pinned_window`` (top) for continuous capture and an enabled
       context, ``count_mode_stops_at_pinned_window`` and
       ``pin_held_by_disabled_context`` (top) for count mode and a disabled context
       with a running job, ``test_failures`` (sched unit) for the SPAN record
   * - R5
     - A code reloaded while unused kept its cached spectra, so the next job at the
       same rate correlated against the old chips.
     - serious
     - A code load that goes ahead invalidates every cached spectrum of that code.
     - ``reload_refused_in_use_then_same_rate`` (top)
   * - R6
     - A context's next job could need a fill while the previous job still held its
       entries, asking for a 33rd spectrum entry.
     - serious
     - A job reserves a satellite's entry when that satellite's first slot is about
       to be granted and releases it when the satellite's last block has passed the
       multiply. The entries held stay below a bound well under 32, so a reservation
       never waits.
     - ``test_reservation_bound`` (sched unit, eight contexts with the cache model
       cut to the entry bound), ``more_tags_than_entries`` (top, 34 tags in two
       contexts, the later job never waits and finishes first) and
       ``thirty_three_tags_two_contexts`` (top), with the reservation checks of
       ``brq_code_sva.sv`` in every top test
   * - R7
     - Two contexts sharing a new code and rate could have the second one's block
       granted before the first one's fill, and an abort before the fill left the
       entry unfilled.
     - serious
     - Entries are pending until their fill is granted, no block on an entry whose
       fill is not granted is ready, any job using the entry can take the fill, and a
       granted fill always completes.
     - ``blocks_before_shared_fill`` (top, the second context granted first) and
       ``abort_before_shared_fill`` (top, the context that would take the fill
       aborted before it), ``fill_shared_by_two_contexts`` and
       ``abort_beside_shared_fill`` (top), with the cache checks of
       ``brq_code_sva.sv`` (a block reads only bins that its entry's fill has
       written, or a valid entry) in every top test
   * - R8
     - Per-cell exponents let det compare words on different scales. True values
       60, 100, 60 with one cell a step lower read 120, 100, 60 and moved the peak.
     - serious
     - One accumulator exponent per job, ``A = 2 E0 + 6 + h``, set by the job's
       first block.
     - ``test_accumulate_slides``, ``test_same_cell_back_to_back`` (ncacc unit,
       blocks of one job at different exponents); model rule
       ``test_job_exponent_and_alignment``
   * - R9
     - One fold engine cannot refill a buffer within a slot at spans of 4 ms and
       more, and a 20 ms fold kept an aborted job's slot 2,560 cycles away.
     - serious
     - Spans up to 3 ms keep the chain full and longer spans leave idle slots. An
       abort cancels a fold in progress and every granted slot not yet started, so
       no slot starts more than 1,024 cycles after the abort.
     - ``test_abort`` (sched unit) measures the 1,024-cycle bound with blocks in
       flight. ``abort_in_long_fold`` and ``long_and_short_contexts`` (top) abort a
       20 ms fold and mix a 20 ms context with 1 ms contexts.
   * - R10
     - With one read per lane per cycle, five satellites put two on one bank and
       the CD scan reached 2.5 evaluations per cycle.
     - serious
     - Clock bias is the inner loop and each lane evaluates two bias candidates
       from one 16-phase read, giving ``2K / ceil(K/4)``, at least 3 for K from 2
       to 16.
     - not yet covered: the collective detection unit is not built
   * - R11
     - Jobs of four satellites with one cell each and new rate words spent one slot
       in five on fills and reached 937.5 cell-ms per ms.
     - serious
     - One rate word per satellite shared by its cells, and spectra kept across jobs
       with least-recently-released replacement. A new tag still costs one fill slot.
     - ``many_satellites_one_rate`` (top) for a rate word shared by cells,
       ``test_back_to_back`` (sched unit) for spectra kept across jobs, and
       ``search_rate_one_ms`` (top, 1,151 cell-ms per ms with about 1.4 % of the
       slots taken by fills)
   * - R12
     - A det hold on cells reused by the next job took a context out of arbitration
       for about four slots. With weights 8,1,1,1,1,1,1,1 context 0 got 127 slots
       per window against 136.5.
     - serious
     - Det takes Doppler neighbours from the next cell's stream and from reads right
       after each stream, so it holds no cell. A CD job before its scan and a job
       waiting for spectrum entries are not backlogged.
     - ``test_fairness`` (sched unit, jobs reusing their own cells with
       det modelled by the bench), ``test_previous_cell_after_next_job`` (ncacc
       unit), ``weights_many_block_jobs`` and ``fairness_windows`` (top).
       A context now holds eight jobs from descriptor fetch to record, and
       ``test_one_block_jobs_weighted`` (sched unit) holds each quota exactly at 3:1
       and 32:1 with one-block jobs.
   * - R13
     - Fill writes lagged the multiply's reads by the pipeline offset, so a fill
       followed by a block met on the single-port spectrum cache.
     - minor
     - Fill writes and multiply reads use the same pipeline phase, and a block on a new
       entry is ready once its fill has been granted, so it can take the slot right
       after the fill.
     - ``test_mixed_slots`` (fft unit, a fill and then a block on its entry),
       ``fill_then_block_on_its_entry`` (top, a job's first block in the slot after
       its fill), the cache port checks of ``brq_fft_sva.sv`` and the spectrum port
       checks of ``brq_code_sva.sv`` (a block reads only bins that its entry's fill
       has written, or a valid entry) in every top test
   * - R14
     - A 20 ms block holds the fold for five slot times but is charged one slot.
     - minor
     - No change, because fairness is defined in FFT slots. The specification
       states that the chain is fold-bound beyond 3 ms.
     - no design change, so nothing to cover
   * - R15
     - A bus error that stopped a context left its accepted jobs without records.
     - minor
     - The errors table of the specification gives the outcome for each kind of
       transfer.
     - partly: ``descriptor_fetch_error``, ``result_write_error``,
       ``record_write_error``, ``load_bus_error_and_busy`` (top); ``test_bus_errors``,
       ``test_failures`` (sched unit). Geometry fetch not yet covered.
   * - R16
     - Two contexts enabled on overlapping regions write the same accumulator
       cells.
     - serious
     - Setting ``enable`` is refused with SLVERR when the region overlaps that of a
       context that is enabled or busy (fetching or holding a job with no record yet).
     - ``region_overlap_on_enable`` (top) for enabled contexts,
       ``overlap_refused_while_busy`` (top) for a disabled context whose job runs,
       and the region check of ``brq_regs_chk.sv`` in every top test
   * - R17
     - All-or-nothing spectrum reservation let small jobs reserve ahead of a large
       one indefinitely, so the large job starved.
     - serious
     - Reservation is per satellite at grant time and never waits, so no job can be
       kept from its entries by others. This replaced the acceptance-order rule.
     - ``test_reservation_bound`` (sched unit), ``more_tags_than_entries`` (top)
   * - R18
     - Doppler interpolation on a peak that is not a Doppler maximum can meet
       ``den = 0`` and divide by zero.
     - serious
     - A candidate must be a Doppler maximum at its code phase (``G > Gl`` and
       ``G >= Gh``) as well as a code peak, so ``den`` is always positive.
     - partly: model rule ``test_doppler_candidates_and_refinement`` and
       ``test_interpolation_limits``; in the RTL every result word of the top job
       tests matches the model, with no directed case of a peak that is not a
       Doppler maximum.
   * - R19
     - A job accepted during a code reload could run on a half-loaded code.
     - serious
     - The loaded bit drops when the load is accepted and rises only after all 19
       words arrive with OKAY. The in-use check is made two cycles after the drop,
       so a job accepted in between refuses the load, and a later one is rejected
       with cause CODE.
     - ``load_against_validation`` (top) sweeps the reload cycle by cycle across the
       descriptor's validation and sees each outcome switch once,
       ``reload_right_after_busy`` (top) a load under a running job
   * - R20
     - A minimum quota of one slot broke the fairness target when uneven weights made
       a share smaller than one slot.
     - serious
     - Weights are limited to 1 to 32, so W is at most 256 and every share is at
       least one slot without a minimum rule.
     - ``configuration_ranges`` (top) for weights outside 1 to 32;
       ``test_fairness`` (sched unit) at random weights up to 32
   * - R21
     - Two CD jobs in one context: the second job's geometry, read at its acceptance,
       overwrote the context's one store while the first job scanned, and an abort
       just after acceptance could write the aborted record with the geometry burst
       still outstanding, so a late SLVERR asked for a second, failed record.
     - serious
     - Two scan states per context, used in turn, each filled once its job is being
       granted and reused only after its scan has ended. Every end of a CD job waits
       for its geometry read, and late data or errors for an ended job are
       discarded.
     - ``test_two_jobs_back_to_back``, ``test_three_jobs_back_to_back`` and
       ``test_kill_with_geometry_outstanding_then_bus_error`` (cd unit). At the top
       (CD build), ``two_cd_jobs_back_to_back`` and ``three_cd_jobs_back_to_back``
       read each job's geometry once, the next job's while the job ahead still holds
       its state, and ``abort_with_geometry_held_then_bus_error`` gives one aborted
       record after the last beat of the failed burst. All pass.
   * - R22
     - A CD context with K = 4 beside one-block jobs at 1:1 sat idle for about four
       slots after each last block and got about 105 slots per window against 128. A
       context whose two jobs needed 16 new spectra each held all 32 entries and
       stalled a one-satellite job of another context.
     - serious
     - Scan slots are granted directly behind the last block, and the first budget
       starts after the last mean and weight are ready. Spectrum entries are reserved
       per satellite.
     - ``fairness_many_satellite_jobs`` (top, three contexts of ten-satellite jobs
       beside a one-satellite context, launch-port windows; three 16-satellite
       contexts would need 48 cells), ``fairness_two_contexts_three_to_one`` and
       ``fairness_two_contexts_thirty_two_to_one`` (top). The CD half is covered by
       ``cd_fairness_one_to_one`` and ``cd_fairness_three_to_one`` (top, CD build),
       which count scan slots as the CD context's work. Every counted window holds each
       quota exactly.
   * - R23
     - A context disabled during a CD scan was never granted again, so the job got
       no record, its configuration stayed locked and its pinned window stopped
       continuous capture for every context.
     - serious
     - A context that is disabled or draining keeps its quota while it has an
       accepted job with a slot left, scan slots included.
     - ``disable_with_second_job_accepted`` and ``fairness_disable_and_drain``
       (top), ``test_disabled_and_draining_finish`` (sched unit). The scan half is
       ``disable_during_scan_with_job_behind`` (top, CD build). All pass.
   * - R24
     - cd's usable cycles in a scan slot varied with det's reads and ncacc's write
       tail from another context's slot before it, so a scan-slot count fixed at
       acceptance could fall short and a CD result could depend on other traffic.
     - serious
     - A fixed budget in every scan slot, cycles 96 to 511 at ncacc, after the
       latest write and det read of the slot before.
     - the cd unit's checker asserts that no bank read leaves the budget, and
       ``scan_beside_two_cell_jobs`` (top, CD build) compares a collective result
       scanned while another context runs two-cell jobs, with scan slots directly
       behind their blocks, against the same job run alone. Both pass.
   * - R25
     - ``2K / ceil(K/4)`` gives 2 at K = 1, and a bias step over 7 samples gives one
       candidate per read, so K = 1, 2 and 5 fell to 1, 2 and 2.5 evaluations per
       cycle.
     - serious
     - Validation rejects a CD job with K below 2 or a bias step over 7 samples with
       cause COUNT. Such a step would also step over the correlation peak.
     - ``test_rate`` (cd unit, K = 2, 5, 9 and 16 at bias step 7) and the model's
       validation checks. At the top (CD build), ``cd_rate_by_satellite_count``
       counts the scan slots at the launch port and ``refused_cd_descriptors`` the
       COUNT and ORDER refusals. Both pass.
   * - R26
     - The fix of R15 let a bus error on one record write end every other job of the
       context without a record. With four one-block jobs and SLVERR on the second
       record, jobs 3 and 4 wrote their results and got no record, and neither did
       a descriptor whose fetch was under way, even after the context was enabled
       again.
     - serious
     - Only the failed job goes without a record. ``RRING_HEAD`` stays, so the next
       record is written to the same slot, and the other jobs and the fetch under
       way end with their records in ring order, in the error state or not.
     - ``test_record_error_with_jobs_behind`` (sched unit, with and without enable
       cleared and set before the fetch ends), ``test_bus_errors`` (sched unit),
       ``record_write_error_with_jobs_behind``, ``record_write_error_during_fetch``
       and ``record_write_error_then_enabled`` (top). All pass.
   * - R27
     - A kill of a CD job in cycles 1 to 3 of the next job's scan slot, before that
       slot's state was restored, cancelled the next slot's load. The next job
       scanned nothing and never handed off.
     - serious
     - The sequencer takes a kill of the active state's job and a kill of the job
       being loaded apart, and only the second stops the load. The budget follows the
       slot's own flag, which a kill of its job ends, and no longer the state's ready
       flag, which a job that took the freed state can set.
     - ``test_kill_cancels_next_slot_load`` (cd unit, kills in cycles 512 to 516). At
       the top (CD build), ``abort_at_slot_change_spares_next_context`` times the abort
       so that the kill reaches cd in cycles 513 and 515 with the other context's scan
       slot next. Both pass.
   * - R28
     - A kill near the end of a budget ended the drain of the lists at once. The next
       state's lists were cleared or loaded in about cycle 5 of the next slot, while
       the killed job's last pairs stayed in the pipeline until about cycle 25, and
       they entered the next job's lists.
     - serious
     - A kill drops only the store of the killed job's lists. The drain runs its
       full 40 cycles, so the next state's lists wait for the pipeline to empty.
     - ``test_kill_at_budget_end_spares_next_lists`` and
       ``test_kill_sweep_over_slot_end`` (cd unit, every kill cycle from 440 to 520).
       Both pass.
   * - R29
     - A kill in the cycle in which cd popped a state for its hand-off was missed, and
       all the killed job's words were offered. A queued state of a killed job could
       also be handed off under the number of the job that had taken the state since.
     - serious
     - Each entry of the hand-off queue is struck off by a kill of its job, also in
       the cycle of its pop, so a hand-off starts only for the state's present job.
     - ``test_kill_at_pop_alone``, ``test_kill_sweep_over_handoff`` and
       ``test_kill_at_pop_with_waiting_job`` (cd unit). At the top (CD build),
       ``abort_swept_over_first_collective_write`` sweeps the abort over cd's pop and
       the commit point. All pass.
   * - R30
     - The cd checker reported interleaved hand-offs when a job was killed in the cycle
       in which its first word was accepted, although that word is the job's last.
     - minor
     - The checker's hand-off ends with a word accepted in the cycle of its job's kill.
     - ``test_kill_at_first_word`` (cd unit), which passes
   * - R31
     - A job killed while its geometry read waited in cd's read queue left its entry
       there, and the job that took the freed state was read at that entry's place,
       ahead of reads queued before it.
     - minor
     - Each entry of the read queue is struck off by a kill of its job.
     - ``test_kill_of_queued_read_keeps_read_order`` (cd unit), which passes
   * - R32
     - A geometry bus error four cycles before a launch failed a CD job while a grant
       decision for it was in flight. The grant pointer moved to the next job, the
       failed job's held entry was dropped, and the pick built a block from the old
       cursor under the next job's number. The kill dropped that block and released
       the entry a second time. The next job never started, and a later job of
       another context got a wrong exponent.
     - serious
     - A context's cursor and held entry pass to the next job only between grant
       decisions and cell loads, and the cursor only after the old job's kill. Picks,
       fill grants and cell loads name the cursor's job, and a decision whose job has
       ended by the cycle before the pick grants nothing.
     - ``geometry_error_around_decision`` (top, CD build, beat 1 of the geometry read
       at each cycle from 8 before to 4 after a launch, every record and result
       compared with the model). ``test_cd_geometry_error_at_decision`` (sched unit,
       the error 1 to 8 cycles after each of three grant snapshots) and
       ``test_cd_geometry_error_at_load`` (sched unit, 1 to 14 cycles into a cell
       load with a reservation) check the records, every release and the cell,
       satellite and entry of every granted block. All three pass.
   * - R33
     - A pair still in flight at the end of a budget lost part of its state to the
       next scan slot. The lanes took its weight and shift from vectors already set
       for the next slot's job, so with first cells in other bank lanes they used
       another satellite's weight. A pair cut by the budget end resumed on a sum that
       another state's pairs had overwritten, and its satellite words lacked the
       cycles issued in the earlier slot.
     - serious
     - The lane vectors follow the slot's state only from cycle 24. The lane outputs
       of the last three issue cycles of a budget go to a carry memory per state and
       pair cycle, and a state that resumes inside a pair replays them just ahead of
       its first issue. ``C`` and the scan-slot count are unchanged.
     - ``test_first_cells_in_other_lanes``, ``test_open_pairs_interleaved``,
       ``test_open_pairs_of_unequal_weights``,
       ``test_satellite_words_of_open_fine_pair``,
       ``test_first_cells_in_different_lanes``,
       ``test_pairs_straddle_budget_interleaved`` and
       ``test_satellite_words_of_straddling_pair`` (cd unit). At the top (CD build),
       ``cd_first_cells_in_other_lanes`` and
       ``cd_scans_of_two_contexts_in_different_lanes`` run two contexts whose scan
       slots alternate with first cells in other lanes. All pass.

R14 is the only row without a design change. The parts still without a test are
listed in ``doc/test_plan.rst``.
