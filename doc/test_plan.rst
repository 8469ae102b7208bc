Braemar-ACQ test plan
=====================

The engine is verified against one fixed-point Python model written from
``doc/interface.rst`` (``dv/model/brq_model``). Top-level cocotb tests drive the ports
with bus models, run the same stimulus through the model and compare every record and
result word bit for bit. ``brq_fft``, ``brq_ncacc``, ``brq_sched`` and ``brq_cd`` also
have testbenches of their own. The fft and ncacc benches check every output word against
the model's arithmetic, and the sched bench surrounds the scheduler with small Python
models of fold, code and its spectrum cache, the chain, detection and host memory.
Two independent references stand beside the model: a NumPy and SciPy floating-point
correlation (``dv/model/brq_float.py``) for the implementation loss, and a brute-force
floating-point collective search (``dv/model/brq_cd_float.py``) for the CD build.
``brq_cd`` has its own unit bench because the collective scan is verified before the
CD build is integrated at the top.

The checkers in ``dv/sva`` are bound into the units of every top-level build, and each
unit bench binds the checker of its own unit. The runner charges a failed assertion to
the test that was running. The top suite simulates the base build, and its ``cd`` build
runs the collective detection tests on the CD build (see `Collective detection at the
top`_).

``make test`` runs the model tests first (``make test-model`` alone), then every suite
of ``dv/suites.txt``.

In the top-level tests every random choice comes from a seed derived from a readable
name (a SHA-256 of the name), so a failing case is rerun by its name alone. The unit
benches draw from the suite seed (``seed`` in ``suite.toml``, 1 unless the runner's
``--seed`` overrides it) plus a fixed offset per test. Inputs that the project writes
itself are in ``dv/tests/cases/``.

Known failures
--------------

A test that fails for a known reason is listed in ``dv/known_failures.txt`` with a
pattern of its own failure message and, when the message carries a figure, the bound
that figure may reach (for example ``<= 1.47`` slots of deviation or ``>= 2.54``
evaluations per cycle). Such a failure is reported and does not fail the run. A listed
test fails the run when:

* a line of its failure message does not match the pattern, as when another check of
  the same test fails as well;
* the figure that the pattern captures lies beyond the bound;
* the simulator reports an error or a failed assertion while the test runs;
* it passes.

A crash or a time-out fails its suite whatever is listed. The model checks under pytest
are listed by their id from the repository root (``dv/model/tests/FILE.py::TEST``) and
judged in the same way by their ``conftest.py``, which reports a matching failure as an
expected failure. A formal proof is listed as ``formal::NAME`` with its reason alone
(see `Formal`_).

Synthetic snapshots
-------------------

``dv/model/brq_rf.py`` makes snapshots at 2,048 samples per millisecond and packs them
into the capture beat stream with the mark on the first beat of every millisecond. It
also makes the code images and descriptor words for the satellites it placed.

* Codes are random +1/-1 sequences of 1,023 chips, drawn per code index from a named
  code set.
* A satellite has a carrier Doppler, a code phase at the first sample, a C/N0 and a
  data bit period. The code rate follows the Doppler (code Doppler is the carrier
  Doppler times 1.023/1575.42), so the correlation peak drifts by ``-2048 fd / fL1``
  samples per millisecond.
* Noise is complex Gaussian with sigma 1 per component over the 2.048 MHz band, and
  the carrier amplitude is set from C/N0 against it.
* I and Q are quantized to 2 bits with the magnitude threshold at one noise sigma.
* Data signs change only at code period boundaries. The sign bit of a snapshot
  millisecond is the sign of the code period that holds its middle sample, which is
  the period covering most of the millisecond.
* The rate word of a satellite follows its Doppler estimate, and the drift and carrier
  words follow each cell. ``estimate_error`` moves the estimate by a fraction of a
  cell spacing to stand for an assistance error.

A case file holds either a list of scenarios or a family, which expands into a
numbered set. Every member of a family draws from its own seed, so it is reproduced
alone and does not change when the count changes.

Implementation loss
-------------------

The peak-to-noise ratio (PNR) of a cell is the largest value of its grid over the mean
of all 2,048 values, in dB. The mean includes the peak. It is computed in double
precision for the float grid and for the model's integer grid alike, so the job
exponent cancels.

The float reference follows the same search as the engine with exact arithmetic:
carrier wipe-off by ``exp(-j 2 pi n FCW / 2^32)`` with the phase restarted per block,
fold with the same data signs, circular correlation by FFT against the code resampled
at the rate word, squared magnitude, the same whole-sample slide per block, and a
plain sum. Both sides see the same quantized samples, so the 2-bit loss of the front
end is not part of the figure.

A snapshot is within the target when, for every satellite, the PNR of the cell
nearest its true Doppler differs from the float PNR by at most 0.5 dB in either
direction. The requirement is at least 95 % of snapshots, and every miss is printed
with its satellites, C/N0, span, block exponents and both PNRs.

At the top the grids are not visible, so the engine's PNR is the rank-0 peak value of
each satellite over the noise mean in the same result words. That mean is the cell sum
shifted right by 11 and reads up to one unit below the exact mean.

.. list-table::
   :header-rows: 1

   * - level
     - snapshots
     - test
   * - model
     - ``implementation_loss.json``: 40 snapshots, 1 to 3 satellites (the first at
       44 to 52 dB-Hz, the others at 30 to 40 dB-Hz), Doppler within 5 kHz, spans of
       1, 2, 4, 10 and 20 ms, 2 to 4 blocks, three cells per satellite, sign wipe-off
       on, data bits of 1 or 20 ms
     - ``test_implementation_loss`` in ``dv/model/tests/test_implementation_loss.py``
   * - top
     - ``implementation_loss_top.json``: 40 snapshots as above with 1 or 2
       satellites, spans of 1, 2 and 4 ms, 2 or 3 blocks and one cell per satellite,
       to keep the simulation to about 200 block slots
     - ``implementation_loss`` in ``dv/top/test_implementation_loss.py``
   * - model
     - ``implementation_loss_many_blocks.json``: four seeds, each one 20 ms snapshot of
       eight random codes at amplitudes 0.35, 0.12 and 0.07 in turn against unit
       noise, Doppler within 4 kHz. Every satellite has a job of ``S = 1``, ``N = 10``
       and one of ``S = 4``, ``N = 5``, each on the one cell at its true Doppler, which
       gives 64 jobs.
     - ``test_implementation_loss_many_blocks`` in
       ``dv/model/tests/test_implementation_loss.py``
   * - top
     - the six jobs of the first seed's codes 0, 1 and 2, in build
       ``implementation_loss_many_blocks``
     - ``implementation_loss_many_blocks`` in ``dv/top/test_implementation_loss.py``

The many-block cases are counted per job and take the engine's PNR from the rank-0
peak over the reported mean, at the model level as at the top. The top case checks
every result word against the model as well, so its PNR is the model's.

The same file checks the references themselves:

* ``test_reference_finds_strong_satellites``: the float search puts every strong
  satellite within one sample of its simulated code phase.
* ``test_steps_match_model_job``: the chain built from the model's steps gives the
  same grids as the model's job path.
* ``test_snapshot_words_match_model``: beats, code images and descriptors decode in
  the model as they were made.
* ``test_weak_satellite_beside_strong_one`` and ``test_sign_wipe_off_restores_coherence``
  run the named scenarios of ``rf_scenarios.json`` (a 36 dB-Hz satellite beside a
  52 dB-Hz one, and data bits every millisecond over 10 ms spans).

Collective detection
--------------------

The fixed-point model of the scan is ``dv/model/brq_model/cd.py``. The job path calls
it for a CD job that is given its geometry words, and the collective words then follow
the peaks in the result block. The float reference ``dv/model/brq_cd_float.py`` shares
no code with it. It reads the same geometry words as real numbers, uses the exact sine,
reads the grids with float linear interpolation and weights each satellite by
``Gi / mu`` times ``WGT / 16`` with the float mean. It scans the same coarse grid, takes
its own best coarse candidate as the fine centre, and leaves out candidates with rho
below zero in the same way.

Scenes come from ``dv/model/brq_cd_scene.py`` with seeds derived from their names. A
receiver is placed at a known rho, bearing and clock bias, and each of ``K``
satellites gets a random azimuth and elevation, with ``h_N`` and ``h_E`` taken from
them for a rho unit of 10 m. There are two kinds of grid:

* drawn grids, the noncoherent sum of 8 blocks of unit complex noise around a
  correlation triangle of two samples at the true phase, with a post-correlation SNR
  per block of 30 for strong satellites and 0.6 to 1.4 for weak ones;
* snapshot grids, made by the model's job path from a ``brq_rf`` snapshot whose code
  phases are the true phases (4 blocks of 2 ms, strong satellites at 45 dB-Hz, weak
  ones at 27 to 31 dB-Hz).

The wrap scene puts satellite 0's ``TAUREF`` three samples below 2,048, so that its
phase at the best candidate wraps.

Agreement rule. The model's best fine candidate agrees with the float search when it
equals the float best, or when it is a neighbour of the float best on the fine grid
(bearing within ``FTSTEP``, rho within ``FRSTEP`` and bias within ``FBSTEP``) and the
float metric of the float best exceeds that of the model's candidate by less than
``B(model) + B(float)``. ``B`` is the rounding bound of the fixed-point metric at a
candidate. It is summed over the satellites from the roundings of the specification:

* the phase error ``|rho| ((|HN| + |HE|) 2^-14 / 65534 + 2^-22) + 2^-8`` samples from
  the sine table, the projection rounding and the 8-bit fraction, times the steepest of
  the three grid steps around the read;
* half a unit for the rounded interpolation;
* the scale error ``WGT (2^-(e+15) (1 + 1/mu) + 1 / (mu mean)) + 2^-(e+8)`` from the
  floor of the mean, the reciprocal and the rounded weight, times ``Gi``;
* half a unit for the rounded contribution.

The two metrics of one candidate then differ by less than ``B``, so the fixed-point
choice can lose at most ``B(model) + B(float)`` of float metric against the float
choice on the same grid. ``test_model_against_float_search`` asserts this for the
coarse best of every scene, and for the fine best when both searches share the fine
centre, and it counts the agreements.

Result. 28 of 32 scenes agree (28 drawn, 3 snapshot and the wrap scene). The other four
are not rounding faults:

* ``agree-00`` (``K = 2``), ``agree-15`` and ``agree-16`` hold a flat ridge of the
  metric, and the two best candidates lie two to five fine steps apart with float
  metrics 0.1 to 0.7 apart, inside the bound. Two satellites cannot fix three unknowns,
  so the ridge is expected at ``K = 2``.
* In ``agree-09`` two coarse candidates two bearing steps apart differ by 0.5 in
  float metric. The model and the float search pick different ones, so their fine grids do
  not overlap and the float best lies outside the model's fine grid. The fine grid
  is centred on the first coarse candidate only, and such a near tie between distant
  coarse candidates can move the final answer by more than a coarse step.

Sensitivity. ``test_truth_found_where_single_detection_fails`` runs seven scenes of 9
to 16 satellites in which at least half of the weak satellites have their largest
code peak more than two samples from the truth. The best fine candidate predicts every
satellite's phase within 1.5 samples of the truth in all seven. The scenes with strong
satellites give them a weight of 2 (1/8), because at unit weight the strong
satellites dominate the metric and the weak ones add little to it.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - measured by
     - make target
   * - search rate
     - at least 1,000 cell-ms per ms with 1 ms spans, all contexts backlogged
     - ``search_rate_one_ms`` (top): eight contexts at weight 1 kept backlogged with
       1 ms searches of 2 to 4 satellites on 2 to 4 cells and 2 to 5 blocks, one job in
       six of a single block and one in five on a new rate word.
       ``search_rate_one_block_jobs`` runs one-block jobs of one satellite only. Both
       run at the host latency of 200 cycles with stalls and count the launches over
       160 and 120 slots after a warm-up (see `Launch port`_).
       ``search_rate_two_contexts_three_to_one`` runs two contexts at weights 3 and 1
       at the default latency and prints the split of the block slots.
     - ``make test``
   * - implementation loss
     - PNR within 0.5 dB of the float reference in at least 95 % of snapshots
     - ``test_implementation_loss`` (model), ``implementation_loss`` (top)
     - ``make test`` (the model test alone under ``make test-model``)
   * - fairness
     - every context within one slot of its weighted share over every 256-slot
       window, all contexts backlogged
     - ``test_fairness`` (sched unit). At the top the windows are counted at the
       launch port in five cases (see `Launch port`_), and ``weights_one_block_jobs``
       and ``weights_many_block_jobs`` check a ratio of 2.0 to 4.5 between weights 3
       and 1 from the records. ``arb`` proves the two-context ledger (see
       `Formal`_).
     - ``make test``, ``make formal``
   * - abort
     - no slot of an aborted job starts more than 1,024 cycles after the abort, and
       other contexts' grids are bit-identical to a run without it
     - ``test_abort`` (sched unit) for the bound, ``abort_beside_running_context``,
       ``abort_in_long_fold`` and ``long_and_short_contexts`` (top) for the other
       contexts' results
     - ``make test``
   * - CD scan
     - at least three satellite-candidate evaluations per slot cycle at K = 2, 5, 9
       and 16 with the widest bias step (7 samples)
     - ``test_scan_slots_and_rate`` (model) counts the budget cycles pair by pair and
       checks ``C``, the scan-slot count and the rate on three grids, the third being
       the grid of ``cd_rate_by_satellite_count``. ``test_rate``
       (cd unit) runs one job per ``K`` through the RTL in exactly that many scan
       slots and compares its result with the model. ``test_rate_grids`` (cd unit)
       does the same on four grids of a few thousand candidates and also checks the
       slot count against ``ceil(C / 416)`` written out from the specification.
       ``cd_rate_by_satellite_count`` (top) counts the job's scan slots at the launch
       port.
     - ``make test``
   * - grids and records
     - bit-identical to the model
     - every job test of the top suite, and the output checks of the fft and ncacc
       benches
     - ``make test``
   * - coverage
     - 90 % of RTL lines and branches, and every cover point below
     - no coverage run yet
     - none yet
   * - mutants
     - 30 drawn one-line faults killed, at most two waived with a reason
     - ``dv/mutants/run.py`` over ``dv/mutants/mutants.tsv``
     - ``make mutants``
   * - timing
     - 600 MHz with no negative setup or hold slack at the slow and fast corners
     - routed design
     - none yet

The model test of the implementation loss holds 40 of 40 snapshots within 0.5 dB
(``make test-model``). With 5 and 10 blocks, 55 of 64 jobs are within 0.5 dB
(85.9 %, ``test_implementation_loss_many_blocks``), and the six jobs at the top give 5
of 6 (``implementation_loss_many_blocks``). Every miss lies 0.52 to 1.20 dB above
floating point with a reported mean of 4 to 8, which reads up to one unit below the
exact mean.

CD scan rate from the scan length and scan-slot count of the specification, in
evaluations per slot cycle (``test_scan_slots_and_rate``):

.. list-table::
   :header-rows: 1

   * - ``K``
     - 64 x 16 x 64 coarse, 7 x 7 x 7 fine
     - 64 x 16 x 24 coarse (scenes)
     - 32 x 16 x 32 coarse (cd unit)
   * - 2
     - 3.22 (80 slots)
     - 3.14 (31 slots)
     - 3.11 (21 slots)
   * - 5
     - 4.05 (159 slots)
     - 3.99 (61 slots)
     - 3.98 (41 slots)
   * - 9
     - 4.87 (238 slots)
     - 4.81 (91 slots)
     - 4.82 (61 slots)
   * - 16
     - 6.47 (318 slots)
     - 6.44 (121 slots)
     - 6.45 (81 slots)

The bench gives the job exactly this many scan slots, so the unit figures hold for
the RTL when ``test_rate`` matches the model, which it does at every ``K``. The RTL
reads the banks in ``C - 64`` budget cycles for these grids (no reads in the gap
between the grids), and the last read of ``K = 16`` falls at cycle 431 of the last
scan slot.

On grids of a few thousand candidates the target is missed. ``test_rate_grids`` counts
the rate in the same way, ``K`` times the candidates over 512 cycles per scan slot, and
in every case the RTL matches the model in exactly ``ceil(C / 416)`` scan slots:

.. list-table::
   :header-rows: 1

   * - grid
     - ``K``
     - coarse, fine
     - candidates
     - ``C``
     - scan slots
     - evaluations per slot cycle
   * - ``biases24``
     - 2
     - 8 x 16 x 24, 5 x 5 x 7
     - 3,247
     - 1,760
     - 5
     - 2.54
   * - ``bearings64``
     - 2
     - 64 x 8 x 4, 5 x 5 x 5
     - 2,173
     - 2,272
     - 6
     - 1.41
   * - ``b256_k2``
     - 2
     - 256 x 1 x 2, 15 x 15 x 15
     - 3,887
     - 10,056
     - 25
     - 0.61
   * - ``b256_k9``
     - 9
     - 256 x 1 x 2, 15 x 15 x 15
     - 3,887
     - 13,656
     - 33
     - 2.07

The four are listed in ``dv/known_failures.txt`` with these figures as lower bounds.

Features
--------

Model tests check the rules of the specification on the model alone. They do not
cover the RTL, and a feature whose only test is a model test is listed as such. Top
test files are in ``dv/top`` and model test files in ``dv/model/tests``. A unit test
is marked with its bench: (fft unit) for ``dv/unit/fft/test_brq_fft.py``, (ncacc
unit) for ``dv/unit/ncacc/test_brq_ncacc.py``, (sched unit) for
``dv/unit/sched/test_brq_sched.py`` and (cd unit) for ``dv/unit/cd/test_brq_cd.py``,
``dv/unit/cd/test_brq_cd_kill.py``, ``dv/unit/cd/test_brq_cd_slots.py`` and
``dv/unit/cd/test_brq_cd_slot_change.py``. ``test_fairness`` is in
``dv/unit/sched/test_brq_sched_fair.py``, which runs the scheduler with 64-cycle
slots (``SLOT_CYCLES``) so that its 700 grants per weight set stay short.

.. list-table::
   :header-rows: 1

   * - feature (specification section)
     - tests
   * - reset values, outputs in reset, SLVERR on unmapped addresses, read-only
       writes (Clock and reset, Registers)
     - ``reset_values``, ``unmapped_and_read_only``, ``read_write_fields`` in
       ``test_regs.py``; ``outputs_in_power_up_reset``, ``reset_in_mid_traffic`` in
       ``test_reset.py``; ``reset_from_random_state`` in ``test_random_start.py``
   * - configuration ranges and the CFG lock (Context registers)
     - ``configuration_ranges``, ``configuration_locked_while_enabled`` in
       ``test_regs.py``; a region write refused while the context is disabled but
       busy in ``overlap_refused_while_busy`` (``test_contexts.py``)
   * - refusal of an enable on an overlapping region (Enabling)
     - ``region_overlap_on_enable`` in ``test_regs.py`` for enabled contexts,
       ``overlap_refused_while_busy`` in ``test_contexts.py`` for a disabled context
       whose job still runs
   * - W1C, counter clears and the interrupt line (Registers)
     - ``interrupt_status_and_counters``, ``read_and_write_together`` in
       ``test_regs.py``. A W1C write meeting a hardware set and a clear meeting an
       increment in the same cycle have no directed test.
   * - mark alignment, stamps, early and late marks (Capture)
     - ``marks_early_and_late`` in ``test_capture.py``; model:
       ``test_capture_waits_for_mark_and_stamps``, ``test_early_mark_ends_millisecond``,
       ``test_late_mark_costs_two_slips`` in ``test_engine.py``
   * - count mode, stop and restart (Capture)
     - ``count_mode``, ``stop_and_restart``, ``stop_at_the_next_beat``,
       ``start_right_after_stop`` in ``test_capture.py``
   * - pinning and overflow (Capture)
     - ``overflow_at_pinned_window``, ``start_right_after_stop`` in
       ``test_capture.py``, for continuous capture and an enabled context. A pin in
       count mode and a pin held by a disabled context with a running job have no
       test yet.
   * - code load, refusal in use, reload at the same rate, bus error, busy
       refusal (Code image)
     - ``reload_refused_in_use_then_same_rate``, ``reload_right_after_busy``,
       ``load_bus_error_and_busy`` in ``test_codes.py``
   * - load against validation (Code image)
     - ``reload_right_after_busy`` in ``test_codes.py`` issues the load as busy rises
       and checks whichever outcome follows. A descriptor accepted inside the two
       cycles before the in-use check is not forced.
   * - validation causes and their order (Validation)
     - ``reject_causes``, ``capture_restart_over_named_epoch`` in
       ``test_rejects.py``; ``test_reject_causes``, ``test_rate_bounds`` (sched
       unit, rate words at and just outside both bounds); model:
       ``test_validation_causes``, ``test_validation_order_first_failure_wins``,
       ``test_capture_and_sign_causes``, ``test_window_wraps_epoch_space`` in
       ``test_engine.py``
   * - wipe-off, fold, transforms, spectrum, normalization (Fixed-point processing)
     - ``one_job_end_to_end``, ``jobs_back_to_back`` in ``test_jobs.py``;
       ``test_random_blocks``, ``test_patterns``, ``test_mixed_slots``,
       ``test_accuracy`` (fft unit); model: ``test_arithmetic.py``
   * - sign wipe-off (Fold)
     - ``sign_wipe_off`` in ``test_jobs.py``
   * - rate words shared by cells, several satellites (Jobs)
     - ``many_satellites_one_rate`` in ``test_jobs.py``
   * - accumulation, job exponent, slide and saturation (Noncoherent accumulation)
     - ``span_across_ring_end`` in ``test_jobs.py``; ``test_accumulate_slides``,
       ``test_same_cell_back_to_back``, ``test_saturation``,
       ``test_saturated_entry_next_cycle`` (ncacc unit); model:
       ``test_job_exponent_and_alignment``, ``test_slide_rounding_and_wrap``,
       ``test_accumulate_moves_phase_and_saturates`` in ``test_arithmetic.py``
   * - detection and refinement (Detection)
     - model: ``test_detection.py``. In the RTL every result word of the top job
       tests is compared with the model, and ``test_previous_cell_after_next_job``
       (ncacc unit) checks the reads of the previous cell. Detection has no bench
       of its own.
   * - several contexts sharing the chain (Arbitration)
     - ``two_contexts_at_once`` in ``test_contexts.py``
   * - busy from fetch to record (Context registers)
     - ``test_disable_at_fetch_start`` (sched unit, busy rises only for a fetch
       started while enabled and falls with the record);
       ``overlap_refused_while_busy``, ``drain_with_jobs_posted`` in
       ``test_contexts.py``
   * - records, result blocks, record-slot reservation (Jobs, Records)
     - job tests above for completed records, ``reject_causes`` for rejected ones,
       ``result_write_error`` in ``test_bus_errors.py`` for a failed record
       (RESULT), ``test_failures`` (sched unit) for failed records (SPAN and
       RESULT), ``span_refused_behind_folded_block`` in ``test_spans.py`` (SPAN at the
       top), ``abort_beside_running_context`` in ``test_contexts.py`` and
       ``test_abort`` (sched unit) for aborted records. Full record rings:
       ``two_record_slots_slow_host`` in ``test_records.py``;
       ``test_record_ring_one_slot``, ``test_record_ring_of_two``,
       ``test_record_ring_two_slots_slow_host``, ``test_record_ring_four_slots``
       (sched unit). A result block split at 4 KB: ``test_one_job`` (sched unit).
   * - abort (Abort and drain)
     - ``abort_beside_running_context`` in ``test_contexts.py``; ``test_abort``
       (sched unit); ``test_kill``, ``test_kill_first_in_flight`` (ncacc unit)
   * - drain (Abort and drain)
     - ``drain_with_jobs_posted`` in ``test_contexts.py``; ``test_drain`` (sched
       unit)
   * - quotas and weighted deficit round robin (Arbitration)
     - ``test_fairness``; ``weights_one_block_jobs`` and ``weights_many_block_jobs``
       in ``test_contexts.py``; the launch-port windows (`Launch port`_)
   * - a disabled or draining context keeps its quota while a fetched job has slots
       left (Arbitration)
     - ``disable_with_second_job_accepted`` and ``fairness_disable_and_drain`` in
       ``test_contexts.py``
   * - last block held for a detection result buffer (Arbitration)
     - ``test_result_space`` (sched unit); ``last_blocks_held_by_slow_host`` in
       ``test_contexts.py`` for the other contexts' slots
   * - spectrum reservation per satellite, pending entries, fills, replacement (Arbitration)
     - ``test_reservation_bound``, ``test_one_job`` (fills before the first block)
       and ``test_back_to_back`` (spectra kept across jobs) in the sched unit;
       ``test_mixed_slots`` (fft unit, a fill and then a block on its entry); two
       contexts on shared spectra in ``two_contexts_at_once`` and
       ``abort_beside_running_context`` in ``test_contexts.py``; a new tag shared by
       two contexts at four posting offsets (``fill_shared_by_two_contexts``), the
       filling job aborted around its fill (``abort_beside_shared_fill``), spectra
       reused and retagged across jobs (``spectrum_reused_across_jobs``) and 33 tags
       in two contexts, where the third job's fill takes its context's next slot
       (``thirty_three_tags_two_contexts``) in ``test_spectra.py``.
       Which context takes a fill is not visible at the ports, so the order of the
       grants in these tests follows from the posting times and weights only
   * - bus errors on each transfer kind (Errors)
     - ``descriptor_fetch_error``, ``result_write_error``, ``record_write_error``,
       ``record_write_error_with_jobs_behind``, ``record_write_error_during_fetch``,
       ``record_write_error_then_enabled`` in ``test_bus_errors.py``,
       ``load_bus_error_and_busy`` in ``test_codes.py``;
       ``test_bus_errors``, ``test_failures`` and
       ``test_record_error_with_jobs_behind`` (sched unit). A geometry fetch error:
       ``test_geometry_bus_error`` (cd unit), which ends in one ``geo_done_valid``
       with the error set. The GEOMETRY record: ``geometry_bus_error`` in
       ``test_cd.py``.
   * - backpressure on every AXI channel and the sample stream
     - ``every_channel_stalled`` in ``test_backpressure.py``
   * - AXI master burst rules (AXI master)
     - checked on every transfer by the memory model in ``dv/top/axi_memory.py`` and
       by ``dv/sva/brq_axim_chk.sv``
   * - CD descriptor words, geometry words and the CD validation causes
       (Collective detection, Validation)
     - model: ``test_validation_causes``, ``test_scan_length_limit_edge`` and
       ``test_cd_job_result_follows_peaks`` in ``test_cd.py``; top:
       ``refused_cd_descriptors`` and ``cd_job_rejected_by_base_build`` in
       ``dv/top/test_cd.py``
   * - projections, phase stepping, interpolated reads, reciprocal, weights and
       contributions (Predicted code phase, Metric)
     - model: ``test_sine_table_and_projection_width``,
       ``test_stepping_equals_closed_form``,
       ``test_interpolated_read_lies_between_values_and_wraps``,
       ``test_reciprocal_weight_and_contribution`` in ``test_cd.py``
   * - coarse scan order, sorted insertion and its tie rule, fine grid with rho below
       zero and bearing wrap (Coarse grid, Candidate lists)
     - model: ``test_insertion_keeps_scan_order_among_equals``,
       ``test_coarse_and_fine_scan_against_scalar_loop``,
       ``test_fine_grid_at_rho_zero_wraps_bearing_and_skips_negative_rho`` in
       ``test_cd.py``. In the RTL every result word of every cd unit test is compared
       with the model.
   * - result words of a CD job (Result block of a CD job)
     - model: ``test_result_words_layout``, ``test_cd_job_result_follows_peaks``;
       every hand-off of the cd unit bench; every completed CD job of
       ``dv/top/test_cd.py``
   * - scan slots, budget and scan-slot count (Scan slots)
     - ``test_scan_slots_and_rate`` (model); ``test_rate`` (cd unit), which also
       checks that bank reads fall only in cycles 96 to 511 of scan slots and that
       the result is offered between cycles 512 and 1,024 of the last scan slot
   * - scan states, geometry reads and state reuse (Commit, geometry reads and
       errors)
     - ``test_two_jobs_back_to_back``, ``test_three_jobs_back_to_back`` (the third
       job waits for the first job's state, whose hand-off is held) and
       ``test_two_contexts_interleave`` (cd unit)
   * - kills of a CD job (Commit, geometry reads and errors)
     - ``test_kill_during_scan`` (with a stale scan slot after the kill),
       ``test_kill_before_first_scan``,
       ``test_kill_with_geometry_outstanding_then_bus_error`` and
       ``test_kill_during_handoff`` (two to four of 41 words taken before the kill)
       in the cd unit. Each is followed by a job in the same state, whose result must
       match the model. ``test_kill_of_queued_read_keeps_read_order`` (cd unit) holds
       one geometry read, queues the reads of jobs A and D, puts a job C behind A in
       A's state and kills A, and fails unless the reads are taken in the order held
       job, D, C.
       ``test_kill_of_other_job_at_read_pop`` kills a job number that cd does not hold
       in the cycle of a lone job's entry and in each of the three after, when the
       read queue pops that job, and fails unless the job is read and scanned.
   * - a scan's working state across a slot change (Scan slots)
     - ``test_first_cells_in_different_lanes`` (two jobs of two contexts whose first
       cells lie in different bank lanes, scan slots A, B, A, B, B, four lane
       pairings), ``test_pairs_straddle_budget_interleaved`` (two ``K = 10`` jobs in
       alternate slots, eight random grids of three or four scan slots with the
       signal on the pair that a budget end cuts) and
       ``test_satellite_words_of_straddling_pair`` (``K = 9`` on flat cells, so that
       the first fine candidate, whose pair straddles the budget, keeps rank 0) in the
       cd unit. ``test_brq_cd_slot_change.py`` covers the same three cases from other
       inputs: ``test_first_cells_in_other_lanes`` (cells 4 and 10, ``K = 2``, four
       drawn scenes), ``test_open_pairs_interleaved`` (two ``K = 10`` jobs on four
       random grid pairs of three or four scan slots, each with at least one budget
       end inside a pair), ``test_open_pairs_of_unequal_weights`` (flat cells with
       ``WGT`` 255 in one job and 16 in the other, both budget ends of each job inside
       a pair) and ``test_satellite_words_of_open_fine_pair`` (the ``K = 9`` case on
       cells 3 to 11 of state 1). Every word is compared with the model. At the top,
       ``cd_first_cells_in_other_lanes`` (see `Collective detection at the top`_).
   * - kills around a slot change and the hand-off (cd port timing)
     - In the cd unit a job A (``K = 2``) of context 0 scans one full budget, a job B
       (``K = 3``) of context 1 scans in the slot behind it, and A is killed in one
       cycle, counted from A's ``scan_first``. Each kill cycle runs after a reset of its
       own. ``test_kill_cancels_next_slot_load`` kills in cycles 512 to 516,
       ``test_kill_at_budget_end_spares_next_lists`` in 501, 502 and 511 over eight
       pairs of scenes, ``test_kill_sweep_over_slot_end`` in every cycle from 440 to
       520 and ``test_kill_sweep_over_handoff`` in every cycle from 556 to 580 (A's
       state is popped in 565 and its first word offered in 568). Each fails when B's
       words differ from the model or come later than cycle 1,024 of its scan slot, A
       offers a word after its kill, a state stays busy, or a job has other than one
       ``geo_done_valid``. ``test_kill_at_pop_alone`` kills a lone job in cycle 565.
       ``test_kill_at_pop_with_waiting_job`` holds the hand-off of a job X of context
       1 while jobs A and B of context 0 queue and a job C waits for A's state, and
       kills A in the cycle after X's last word, when A's state is popped. B and then C
       must hand off the model's words. ``test_kill_at_first_word`` kills A in the
       cycle in which its first word is taken, with B queued, and fails on any checker
       message. At the top (CD build), ``abort_at_slot_change_spares_next_context`` and
       ``abort_swept_over_first_collective_write`` in ``test_cd.py``.
   * - collective search against the float reference, and sensitivity
     - ``test_model_against_float_search``,
       ``test_truth_found_where_single_detection_fails`` in ``test_cd.py``
       (see Collective detection above)

Collective detection at the top
-------------------------------

``dv/top/test_cd.py`` runs CD jobs through ``brq_top`` in the ``cd`` build of the top
suite (``CD_BUILD=1``, ``rtl/brq_cd.f`` and the checkers of ``dv/sva``). The
``cd_on_base`` build runs the same module on the base build. Each test is skipped on
the build it does not need, as read from the ``CD_BUILD`` parameter, and fails when
``BUILD`` bit 0 disagrees with that parameter.

A snapshot holds satellites with random codes at zero Doppler, each at a drawn code
phase. Two to four of them are strong (amplitude 0.3 against unit noise) and the rest
weak (0.08). The geometry table of a job is made for a drawn candidate, so that every
satellite's predicted phase there is its true phase, with ``h_N`` and ``h_E`` taken
from a random azimuth and elevation for a rho unit of 10 m. A CD job has one cell per
satellite on consecutive cells, 1 ms spans and one to three blocks. Unless a test says
otherwise the coarse grid has 16 bearings, 8 rho steps of 24 units and 24 bias steps of
one sample, and the fine grid 5 x 5 x 5 candidates around the best. It takes 5 scan
slots at ``K = 4`` and 8 at ``K = 5``.

Every CD record is compared with the model, and for a completed job so are the peaks
and all ``32 + K`` words of the collective result. A result block with no collective
words ends the test at once. A job that ends aborted or failed may have its peaks
written but none of its collective words. CD result blocks and geometry tables have
host areas of their own, because a 16-satellite block is longer than the 1 KB spacing
of the ordinary result blocks.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - fails when
   * - ``cd_job_against_model_and_float``
     - one job of six satellites, two strong, with ``GEOADDR`` bits 6:0 set
     - a record or result word differs from the model, the geometry is not read as one
       burst of six beats from the table, the scan-slot count differs from the
       specification, or the engine's best fine candidate does not agree with the
       float search by the agreement rule of `Collective detection`_
   * - ``cd_phase_wraps``
     - five strong satellites, the candidate at rho 144 and bearing 0, satellite 0
       with ``TAUREF`` about 15 samples below 2,048 and its phase there about 21
       samples past it
     - satellite 0's phase word does not wrap at the model's best candidate (the case
       did not run), or a word differs from the model
   * - ``cd_rate_by_satellite_count``
     - one job each at ``K`` = 2, 5, 9 and 16 with ``BSTEP`` 7, a coarse grid of 16 x
       16 x 64 and a fine grid of 3 x 3 x 3, one at a time in one context
     - the job's scan slots at the launch port differ from ``ceil(C / 416)`` (21, 40,
       60 and 80), the evaluations over 512 cycles per scan slot are below 3 (the
       model gives 3.05, 4.01, 4.81 and 6.41), or the scan slots do not follow the last
       block slot by slot
   * - ``two_cd_jobs_back_to_back``, ``three_cd_jobs_back_to_back``
     - jobs of four satellites in one context, each with its own geometry and grid,
       alternating between two sets of four cells, so that the second job's geometry
       is read while the first scans and the third reuses the first job's scan state
     - a word differs from the model, a job's geometry is not read exactly once, or a
       job's geometry is read only after the record of the job ahead (the case did not
       run)
   * - ``cd_jobs_of_two_contexts``
     - two jobs of four satellites in context 4 and one of six in context 6, posted
       together
     - a word differs from the model, or the scan slots of the two contexts switch
       fewer than two times
   * - ``cd_first_cells_in_other_lanes`` (``cd_lanes`` build)
     - two jobs of ``K`` = 2 and 4 in each of contexts 2 and 5 at weights 1:1, first
       cells in lanes 1 and 0 and in lanes 2 and 3, ``WGT`` 16, 128, 40 and 88, a
       coarse grid of 8 x 8 x 24 and a fine grid of 5 x 5 x 7 (three scan slots)
     - a word differs from the model, or fewer than two scan slots directly follow a
       scan slot of the other context (the case did not run)
   * - ``abort_during_scan``
     - a four-satellite job with three blocks per cell beside a search of another
       context, aborted about one slot into its scan, then two CD jobs in the context,
       so that each scan state serves one after the abort
     - the aborted record comes more than 1,024 + 8 x 512 cycles after the abort, a
       slot of the job starts more than 1,024 cycles after it, the context has other
       than one record, or the other context's result or a later job differs from the
       model
   * - ``abort_before_first_scan``
     - as above, aborted within a slot after the job's last block is launched
     - as above, or no geometry read was issued before the abort, or a scan slot was
       launched before it (the case did not run)
   * - ``abort_with_geometry_held_then_bus_error``
     - as above, with the geometry burst held by the memory model, the abort written
       while it is held, and the burst then released with SLVERR on every beat
     - a record is written while the burst is held or before its last beat, the
       context has other than one record (aborted), a scan slot is launched, or the
       other context's result or a later job differs from the model
   * - ``disable_during_scan_with_job_behind``
     - a CD job of four satellites with a two-cell search accepted behind it, beside a
       context of one-block jobs at weight 1, at the host latency of 200 cycles with
       continuous capture, disabled after its first scan slot
     - either record comes later after the disable than the bound of
       ``disable_with_second_job_accepted`` counted over the scan slots and blocks
       left, the context is still busy after both, or after the stream the ring
       milliseconds of its window do not hold the new epochs, or capture is in
       overflow
   * - ``scan_beside_two_cell_jobs``
     - a five-satellite job run alone, then again while another context at the same
       weight runs one-block jobs of two cells
     - the two collective results differ from each other or from the model, or no
       scan slot directly follows a block of the other context (the case did not run)
   * - ``cd_fairness_one_to_one``, ``cd_fairness_three_to_one``
     - a context of four-satellite CD jobs with one block per cell and 5 scan slots
       beside a context of one-block jobs, at weights 1:1 and 3:1, with the windows of
       `Launch port`_ and scan slots counted as the context's work
     - as in `Launch port`_, or no scan slot is launched in the first 32 slots
   * - ``geometry_bus_error``
     - SLVERR on the geometry burst of a four-satellite job, then the same job twice,
       the second in the failed job's scan state
     - the record is not failed with cause GEOMETRY (11), a scan slot is launched,
       the context enters its error state or raises its error interrupt, or a later
       job differs from the model
   * - ``geometry_error_around_decision`` (``cd_geometry_error`` build)
     - a job J of two satellites on new rate words (cells 4 and 5, ``N`` = 2) with a
       good CD job behind it, and SLVERR on beat 1 of J's geometry read, taken at each
       cycle from 8 before to 4 after the launch of J's second fill, then a one-block
       job of another context. The 13 offsets run in one simulation with a reset
       between them.
     - J has other than one record (failed, GEOMETRY) within 8 slots or launches a scan
       slot, a later job has no record within its bound or differs from the model, a
       checker fires, or beat 1 misses its offset or J launches no fill (the case did
       not run)
   * - ``refused_cd_descriptors``
     - ``K`` = 1, ``NTOP`` 0 and 9, ``THLOG`` 9, ``NRHO`` 0 and 65, ``BSTEP`` 0 and 8,
       ``NBIAS`` 15 and 258, ``FBSTEP`` 0 and 57 and ``C`` above 2\ :sup:`20` (cause
       COUNT), ``NCELL`` above ``NSAT``, cells not consecutive and cells descending
       (ORDER), then an accepted job of one scan slot
     - a record differs from the model, a refused job reads its geometry or writes its
       result, or the accepted job differs from the model
   * - ``cd_scans_of_two_contexts_in_different_lanes`` (``cd_slot_changes`` build)
     - contexts 2 and 5 at weight 1:1 with two jobs each (``K`` = 3 and 2) on a coarse grid
       of 8 x 8 x 24 and a fine grid of 5 x 5 x 7 (3 scan slots), first cells in lanes 1,
       2, 0 and 3, ``WGT`` 16 in context 2 and 24 to 64 in context 5, and one strong
       satellite in the scene. The jobs of the two contexts match in block count, so
       their scan slots alternate slot by slot
     - a word differs from the model, or fewer than four scan slots at cd follow one of
       the other context directly
   * - ``abort_at_slot_change_spares_next_context`` (``cd_slot_changes`` build)
     - contexts 0 and 1 at weight 1:1 with one ``K = 2`` job each, A with two scan slots
       and B with three. Context 0 is aborted so that the kill reaches cd in cycle 513,
       514 or 515 of A's last scan slot, aimed at each in turn over at most six pairs,
       with B's scan slot next. Each abort is timed from the latency measured on the one
       before. In our runs kills reached cd in odd cycles of the slot only, so 514 was
       aimed at but not reached
     - B has no record within its job bound at a share of one half, a record or word
       differs from the model, or no kill reaches cd in those cycles with B's scan slot
       next (the case did not run)
   * - ``abort_swept_over_first_collective_write`` (``cd_write_sweep`` build)
     - a two-satellite job of one scan slot in context 3, once for reference, then with
       the abort written in every cycle from 16 before to 6 after the reference's first
       offer at cd (cycle 568 of its scan slot), which puts the kill at cd in cycles 557
       to 579. The first collective write lands in cycle 596
     - a job has other than one record, an aborted job has collective words written or
       no kill at cd, a completed job differs from the model or writes its collective
       block in another cycle than the reference, the sweep does not cross the commit
       point, or any checker fires
   * - ``cd_job_rejected_by_base_build`` (``cd_on_base`` build)
     - on the base build, a CD job, a CD job of one satellite (both cause CD) and one
       with a span of 0 (COUNT first), then an ordinary search
     - a record differs from the model, a rejected job reads its geometry or writes
       its result, or the search differs from the model

Each test stops at its first CD job with a clear cause when the CD words are missing:
no collective words behind the peaks, no geometry read, a record before the first scan
slot, a completed record where GEOMETRY was due, or a completed record for a refused
descriptor. Every test of the CD build passes with every checker quiet, and
``cd_job_rejected_by_base_build`` passes on the base build.
``geometry_error_around_decision`` passes at all 13 offsets in 145 CPU seconds. The CD
builds (``cd``, ``cd_rate`` and ``cd_fairness``) took 1,500 to 1,810 CPU seconds in all
on a loaded machine, for 782,000 simulated cycles, in a run before the scan-slot and kill
changes of brq_cd. The figures were:

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``cd_job_against_model_and_float``
     - the engine's best fine candidate equals the float best, and the geometry is one
       burst of six beats
   * - ``cd_rate_by_satellite_count``
     - 21, 40, 60 and 80 scan slots at ``K`` = 2, 5, 9 and 16, which is 3.05, 4.01,
       4.81 and 6.41 evaluations per slot cycle
   * - ``abort_during_scan``, ``abort_before_first_scan``
     - aborted record 1,517 and 2,142 cycles after the abort write
   * - ``abort_with_geometry_held_then_bus_error``
     - record 11 cycles after the last beat of the failed burst
   * - ``disable_during_scan_with_job_behind``
     - records 6,837 and 12,392 cycles after the disable, against a bound of 14,848
   * - ``scan_beside_two_cell_jobs``
     - 8 of 8 scan slots directly behind a two-cell block
   * - ``cd_fairness_one_to_one``, ``cd_fairness_three_to_one``
     - 17 windows each, every one at the quota (128 and 128, 192 and 64)

An earlier run of the same tests found two faults, both fixed in the scheduler before
the run above. The spectrum hold of a CD job outlived its record (``a_hold_occupied``
of the sched checker), and the second of two back-to-back jobs on other cells reported
a wrong collective result.

In the last run of ``abort_at_slot_change_spares_next_context`` the kills of A reached
cd in cycles 509, 515, 515, 513, 513 and 515 of its last scan slot, with B's scan slot
next in every pair but the first, and every B job completed with the model's words. In
that of ``abort_swept_over_first_collective_write`` the kills reached cd in every odd
cycle from 557 to 571, the pop in 565 included, and those jobs ended aborted with no
collective word written. Aborts written from cycle 567 on came after the commit point,
and those jobs completed with their collective block in cycle 596 like the reference.
The two builds (``cd_slot_changes`` and ``cd_write_sweep``) took 76 and 135 CPU
seconds. On the same RTL ``abort_during_scan``, ``abort_before_first_scan``,
``abort_with_geometry_held_then_bus_error`` and ``disable_during_scan_with_job_behind``
passed with the figures above.

After the mend of a pair in flight across a slot change (review row R33), the 12 tests
of the ``cd`` build, ``cd_rate_by_satellite_count``, both ``cd_fairness`` tests,
``cd_first_cells_in_other_lanes`` and ``cd_scans_of_two_contexts_in_different_lanes``
were run again and all pass, and the figures that they print are those above. ``cd_first_cells_in_other_lanes``
launched its 12 scan slots alternating between the contexts, 10 of them directly
behind a scan slot of the other context. On the RTL before the mend it fails at
context 5 job 1, fine rank 0 word 0 (``0x8000003c210003e4`` where
``0x800000b408000449`` is due).

Launch port
-----------

The scheduler launches one slot every 512 cycles into the chain. A monitor in
``dv/top/launches.py`` watches ``launch_valid`` and ``launch_tag`` of the scheduler
instance in ``brq_top`` and records each slot's kind, context and job number, with the
tag fields read from ``rtl/brq_defs.vh``. The monitor only observes, so the tests still
drive and check the top at its ports. A block or fill slot is charged to the context in
its tag, and an idle slot to none.

These tests run at a host memory latency of 200 cycles on every burst, with a stall
probability of 0.1 on every channel on top. The host keeps 12 descriptors posted per
context in rings of 16 and checks every record and result block against the model.

Backlog is taken from what the host has rung. From 16 slots after the doorbell, which
cover the first fetches and fills, a context counts as backlogged at a slot while it has
launched fewer blocks than the descriptors it may still run hold: every descriptor rung
while it is enabled and not draining, and once it stops fetching, only those fetched
(``DRING_TAIL`` read four slots after the write).

We count every window of 256 consecutive launches, idle slots included, in which every
context of the case is backlogged in every slot. A window with a context not
backlogged is excluded and counted as excluded. In each counted window the block and
fill slots of every context must lie within one slot of its share ``256 w / W``, and
the launches must stay exactly 512 cycles apart. Counts that differ from the quota
are printed but do not fail, and every test prints its worst deviation, its windows
counted and excluded, and its simulated cycles. Windows are counted over the 272 slots
after the first 16, so that 17 windows are counted when nothing is excluded. A failure
names the worst deviation of any counted window, which the known-failure entries bound.
``fairness_start_up`` and ``fairness_start_up_five_contexts`` count instead the 64
windows that begin in the first 64 slots from the first busy slot after the doorbell, so
that they include every window that begins during the start-up repayment. Each runs six
starts in one build, with a reset between them. Every start has its own scene, its own
descriptor ring addresses (moved by 0x1200 per start) and its own doorbell phase against
the slot grid (0, 85, 171, 256, 341 and 427 cycles). Every start rings all contexts at
once, so that all are backlogged before the first decision, in index order from member
``3n`` modulo the number of contexts. For eight contexts starts 0 to 5 ring contexts 0,
3, 6, 1, 4 and 7 first.

The search rate is the block slots over all slots of the measured interval times
1,171.875, because a block slot of a 1 ms span is one cell-ms and 1 ms holds 1,171.875
slots. The fill share (fill slots over all slots) and the job mix are printed beside it.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - fails when
   * - ``fairness_two_contexts_three_to_one``
     - two contexts of one-block jobs of one satellite at weights 3 and 1
     - a counted window is outside a share by more than one slot, or no window is
       counted
   * - ``fairness_two_contexts_thirty_two_to_one``
     - the same at weights 32 and 1 (quotas 248 and 8)
     - as above
   * - ``fairness_windows``
     - eight contexts of four cells at random weights from 1 to 32, jobs of 1 to 4
       satellites on 1 to 4 cells with 1 to 3 blocks
     - as above
   * - ``fairness_light_context_first``
     - two contexts of one-block jobs at weights 1 and 10, the lighter one rung first,
       so that it takes the first decisions alone (see `Start-up debt`_)
     - as above
   * - ``fairness_start_up``
     - eight contexts of one-block jobs of one satellite at weights 13, 3, 8, 8, 2, 8,
       32 and 1, descriptors posted before the doorbell, windows from the first busy
       slot, six starts (build ``throughput_start_up``)
     - as above, in any start
   * - ``fairness_start_up_five_contexts``
     - the same jobs on contexts 2 to 6 at weights 13, 16, 21, 13 and 13 (build
       ``throughput_start_up_five``)
     - as above, in any start
   * - ``fairness_many_satellite_jobs`` (``test_contexts.py``)
     - three contexts of ten cells running ten-satellite jobs, each satellite at a new
       rate word so that it takes a new entry and a fill, beside a context of
       one-satellite jobs, all at weight 1. Three 16-satellite contexts would need 48
       cells, so the jobs are cut to the ten cells that each context can hold.
     - as above
   * - ``fairness_disable_and_drain`` (``test_contexts.py``)
     - four contexts at weights 2, 1, 1 and 1. Contexts 0 and 1 run four-block jobs,
       contexts 2 and 3 jobs of three cells and six blocks. 192 slots into the counted
       slots context 2 is disabled and context 3 set to drain, and both keep their quota
       while their fetched jobs have slots left. A context holds the slots of at most
       its current job and the next, so each still holds at least 18 blocks at the stop,
       which at its quota of 51 lasts past the end of the first counted windows. The
       window rule stays as it is, because the share bound only holds while every
       context is backlogged, so the stop lies inside every counted window.
     - as above, or a fetched block of the two is not launched within 256 slots of
       the stop, or a fetched job has no record
   * - ``search_rate_one_ms``
     - mixed searches in eight contexts at weight 1
     - below 1,000 cell-ms per ms
   * - ``search_rate_one_block_jobs``
     - one-block jobs of one satellite in eight contexts
     - below 1,000 cell-ms per ms
   * - ``disable_with_second_job_accepted`` (``test_contexts.py``)
     - context 0 runs a 16-block job with a 6-block job fetched behind it beside a
       context of one-block jobs at weight 1, and is disabled four blocks into the
       first job while capture runs in continuous mode
     - either record comes later after the disable write than the bound, a third
       descriptor is fetched, the context is still busy after both records, or when
       the stream ends the ring milliseconds of the context's window do not hold valid
       stamps of the epochs 128 later, or capture is in overflow
   * - ``last_blocks_held_by_slow_host`` (``test_contexts.py``)
     - two contexts of one-block jobs beside a 64-block search at weight 1 each. The
       host then stalls every channel with probability 0.999 for 40 slots, so result
       writes stop and the result buffers fill with last blocks.
     - a slot is idle during the hold while the search still has blocks other than
       its last, or the short contexts never waited 16 slots in a row with a fetched
       job unlaunched (the case did not run), or a job has no record afterwards

These tests were written for the scheduler that holds eight jobs per context and have
so far run only against the RTL that holds two, with this result:

* ``search_rate_one_ms`` passes with 1,149.9 cell-ms per ms (3 fills in 160 slots),
  ``search_rate_one_block_jobs`` with 1,171.9 (no fill, no idle slot), and
  ``search_rate_two_contexts_three_to_one`` splits the block slots 106:50.
* ``disable_with_second_job_accepted`` passes. The records are written 10,607 and
  14,703 cycles after the disable against a bound of 23,040.
* The two-context cases fail with 72 to 74 slots per context in every window at
  either weight and 122 idle slots in 288, because two one-block jobs per
  context do not cover a fetch at the host latency.
* ``fairness_windows`` fails with 16 counts of 144 outside the share, the worst by
  1.53 slots, and ``fairness_many_satellite_jobs`` gives the one-satellite context 13
  to 16 slots per window against a share of 64.
* ``fairness_disable_and_drain`` counts no window, because the stopped contexts hold
  only six blocks when they stop fetching, and in ``last_blocks_held_by_slow_host``
  the short contexts never hold a fetched job during the hold, so the case does not
  run.

Against the RTL that holds eight jobs:

* ``fairness_disable_and_drain`` passes with 88 windows counted, every count at its
  quota and the worst deviation 0.60 slots. The stopped contexts held 31 and 32 blocks
  at the stop.
* ``fairness_windows`` fails with 9 of 144 counts outside the share, the worst 52
  slots against 50.53. All of them lie in the five windows that start 16 to 20 slots
  after the doorbell, and every window from slot 21 on holds exactly each quota.
  ``fairness_light_context_first`` fails the same way in the window from slot 16
  alone, with 22 slots against 23.27 for the lighter context and 234 against 232.73.
* ``span_refused_behind_folded_block`` passes. The read was refused while both blocks
  of satellite 0 were folded and not yet reported done.

Start-up debt
~~~~~~~~~~~~~

We replayed the deficit rule (``Deficits`` in the model) with the contexts that had a
slot to grant at each decision, taken from the descriptor reads on the AXI master. A
job can be granted about 50 cycles after the last beat of its descriptor read, and a
decision is taken whenever the launch queue holds fewer than two grants. The replay
gives the launched owner of all 288 slots of ``fairness_windows`` and of
``fairness_light_context_first``, so the scheduler follows the rule and the counts are
those of the rule. In both runs a backlogged context had nothing to grant only at the
first eight decisions or fewer.

All contexts are rung together, but their first descriptors are fetched one at a time,
so they become grantable 200 to 400 cycles apart, and the empty launch queue takes two
decisions at once. A context that wins while the others are backlogged with nothing to
grant pays the sum of the quotas added, 256, against its own quota ``q``. It repays the
difference at ``q`` per decision, so for up to ``(256 - q) / q`` decisions after each
such win it is granted less than on the steady sequence and the others more:

* In ``fairness_light_context_first`` context 0 (quota 23) wins the first two decisions
  alone and stands at -466 against +466 for context 1. Its next slot is slot 27 instead
  of about slot 12, and the window from slot 16 holds 22 of its slots.
* In ``fairness_windows`` context 2 (quota 5) wins the decision for slot 5, with five
  contexts still waiting for their descriptors, and drops to -231. It takes 46 decisions to
  repay that.

A window that starts while such a debt is repaid is not bound to the quota, even though
every context has a slot to grant at every decision inside it. In ``fairness_windows``
and ``fairness_light_context_first`` such windows hold one slot off the quota, which is
more than one slot from the share when the quota was rounded the other way, as 52
against 50.53 for a quota of 51.

A context of quota ``q`` that wins ``n`` decisions alone stands at ``n (q - 256)``, and a
window that begins right after those wins can hold up to ``n`` slots less than its quota.
``n`` is 2 when the second context's first read completes before the first slot boundary,
and 3 when the boundary comes first. The model check ``test_start_up_fairness.py`` sweeps
the start-ups of the two top-level cases through the rule. Every context is backlogged
from the doorbell. The contexts become grantable in every order, at the decisions that
first reads 200 to 400 cycles apart reach against any phase of the slot grid, and stay
grantable once read. The first two decisions are taken at once and the later ones at slot
boundaries. Windows are counted from the first slot.

.. list-table::
   :header-rows: 1

   * - case
     - worst window in the first 64 slots
     - worst window from slot 64
   * - eight contexts at weights 13, 3, 8, 8, 2, 8, 32, 1
     - 3.31: context 2 (quota 27) read first wins decisions 0 to 2 alone and stands at
       -687, so the window from slot 3 gives it 24 slots against a share of 27.31
     - 1.63: context 7 (quota 4) read first wins decisions 0 and 1 alone and stands at
       -504, which takes 126 decisions to repay, so the window from slot 77 gives context
       0 46 slots against 44.37. Every window from slot 162 holds each share within one
       slot.
   * - contexts 2 to 6 at weights 13, 16, 21, 13, 13
     - 2.79: context 5 (quota 44) read first wins decisions 0 to 2 alone and stands at
       -636, so the window from slot 3 gives it 41 slots against 43.79
     - 0.74, every window within one slot

Each start of ``fairness_start_up`` and ``fairness_start_up_five_contexts`` rings every
context at once with another context first. Each gives a worst window that the sweep
finds for that context first, with that context winning decisions 0 and 1 alone:

.. list-table::
   :header-rows: 1

   * - case
     - worst window of starts 0 to 5
   * - eight contexts, contexts 0, 3, 6, 1, 4 and 7 first
     - 1.37, 2.31, 1.63, 2.24, 1.83 and 1.63
   * - contexts 2 to 6, contexts 2, 5, 3, 6, 4 and 2 first
     - 1.79, 1.79, 1.21, 1.79, 1.74 and 1.79

The worst cases of the sweep need three early wins of the first context, and therefore
three of its one-block jobs read before the second context's first, which no top-level
start has shown.

The fairness target therefore cannot hold under this rule for windows that begin within
about ``n (256 - q) / q`` decisions of the start-up. The statement of the specification
that every window holds exactly each quota when every backlogged context has a slot to
grant needs that condition to have held since the deficits last settled. The start-up
tests and the model check stay listed in ``dv/known_failures.txt`` until the rule or the
bound is changed.

The bound of ``disable_with_second_job_accepted`` is derived from slot counts. With
both contexts backlogged at weight 1 the deficit rule grants the ``n`` blocks left at
the disable within ``S(n)`` slots from any phase of its 256-slot sequence, where
``S(n)`` is found by running the model's rule. One slot is added for the decision
under way and eight for the chain, detection, the result burst and the record write,
so the bound is ``(S(n) + 9) 512`` cycles after the disable write.

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - a span crossing the ring end
     - ``span_across_ring_end`` in ``test_jobs.py``
   * - drift sliding the phase index across the 2,047-to-0 wrap
     - ``span_across_ring_end`` in ``test_jobs.py``; ``test_same_cell_back_to_back``
       and ``test_accumulate_slides`` (ncacc unit); model:
       ``test_drift_slide_moves_peak_across_wrap`` in ``test_engine.py``
   * - an abort while a context's blocks are inside the FFT
     - ``test_abort`` (sched unit); ``test_kill`` (the kill cuts a final pass) and
       ``test_kill_first_in_flight`` (the job's first block is still in the
       transform) in the ncacc unit
   * - an abort beside another running context
     - ``abort_beside_running_context`` in ``test_contexts.py``; ``test_abort``
       (sched unit)
   * - a span refused for a later satellite of a job while an earlier block of the job
       is folded and not yet accumulated
     - ``span_refused_behind_folded_block`` in ``test_spans.py``. The span of an
       accepted job is pinned, so the test forces the epoch of that one read out of the
       window between fold and snap. It passes when the job gets a failed record with
       cause SPAN in ring order and no result block, the context's next job and another
       context's two jobs match the model bit for bit, and snap answered exactly one read
       with an error while a block of the job was folded and not yet reported done.
   * - enable cleared as a descriptor fetch starts
     - ``test_disable_at_fetch_start`` (sched unit), over nine offsets on both
       sides of the fetch start
   * - drain set with the next descriptor already fetched
     - ``drain_with_jobs_posted`` in ``test_contexts.py``
   * - detection reading the previous cell while the next job starts on it
     - ``test_previous_cell_after_next_job`` (ncacc unit)
   * - an entry saturated at the last sample of a slot, added to in the next cycle
     - ``test_saturated_entry_next_cycle`` (ncacc unit)
   * - a geometry bus error while the grant decision for the failing job's next slot
       or a cell load of the job is under way, with the context's next job accepted
     - ``geometry_error_around_decision`` in ``test_cd.py``;
       ``test_cd_geometry_error_at_decision`` and ``test_cd_geometry_error_at_load`` in
       ``dv/unit/sched/test_brq_sched_cd.py`` (CD build of the sched unit). In the unit
       tests the failing job has two satellites and two blocks a cell, and a good CD job
       of the same context waits behind it. The error is answered 1 to 8 cycles after
       each of the first three grant snapshots after the job's start (24 cases), and 1
       to 14 cycles after the start of its next cell load, across the reservation of the
       second satellite (14 cases). A job of another context is posted after the error.
       Each case passes when the failed job's record has cause GEOMETRY, the two other
       jobs complete, the cache model sees no fill or release of an entry without a
       reference, and every granted block names a cell, satellite and entry of its own
       job.
   * - a CD candidate whose predicted phase wraps modulo the code period
     - model: ``test_wrap_scene_best_phase_wraps`` in ``test_cd.py``; ``test_wrap``
       (cd unit); ``cd_phase_wraps`` in ``dv/top/test_cd.py``
   * - a reload of a code that is in use
     - ``reload_refused_in_use_then_same_rate``, ``reload_right_after_busy`` in
       ``test_codes.py``
   * - reset in mid-traffic, and an access in the first cycle after reset
     - ``reset_in_mid_traffic``, ``access_in_first_cycle`` in ``test_reset.py``;
       ``test_reset`` (fft unit); ``test_first_cycle_after_reset`` (ncacc unit), which
       sends a block, a kill and a read in the first cycle after the unit's own reset
   * - a record write bus error with jobs accepted behind it and a descriptor fetch
       under way, with and without enable cleared and set before the fetch ends
     - ``test_record_error_with_jobs_behind`` (sched unit, in
       ``test_brq_sched_results.py``). Four one-block jobs are posted, the second
       record's write gets SLVERR once, and the fifth descriptor's read is held for
       150 cycles across the error response. The three jobs behind the failed one must
       get one record each in ring order from the failed slot on, each within
       ``(n + 9) 512`` cycles of the error plus the held read, with ``n`` = 3 blocks
       left. ``RRING_HEAD`` must end at 4, ``ERR_INFO`` must name the failed job, and
       the error state must stay set unless the context was enabled again. In the
       last run the records came 1,493 to 3,555 cycles after the error, against a
       bound of 6,294.
   * - record rings of one, two and four entries with a slow host
     - ``two_record_slots_slow_host`` in ``test_records.py``;
       ``test_record_ring_one_slot``, ``test_record_ring_two_slots_slow_host``,
       ``test_record_ring_four_slots`` (sched unit)
   * - a capture stop on the 512th beat, and a start right after a stop
     - ``stop_at_the_next_beat``, ``start_right_after_stop`` in ``test_capture.py``
   * - an abort at every cycle from 20 before to 20 after the first result write
     - ``abort_around_commit_point`` in ``test_aborts.py`` (41 runs of one context in
       one simulation, each rung at the same slot phase with its spectrum cached, the
       outcome switches once from aborted to completed, and every next job matches);
       ``test_abort_around_commit`` (sched unit)
   * - an abort while result writes wait on a slow host
     - ``abort_with_results_outstanding`` in ``test_aborts.py``, at the first and at
       the last result write, with a second job accepted behind
   * - an abort in a 20 ms fold, and 20 ms and 1 ms contexts side by side
     - ``abort_in_long_fold``, ``long_and_short_contexts`` in ``test_aborts.py``
   * - eight contexts with random weights, job sizes, aborts, disables and slow or
       failing host memory
     - ``random_soak`` in ``test_aborts.py`` (seeds 1 to 3): one record per accepted
       job, in ring order, each within a bound summed from the slots, folds and write
       bursts of the jobs live at the same time
   * - a second context's block granted before the first context's fill of a shared
       tag, and an abort of the context that would take the fill
     - ``blocks_before_shared_fill``, ``abort_before_shared_fill`` in
       ``test_cache_races.py``
   * - a job's first block in the slot right after its own fill
     - ``fill_then_block_on_its_entry``, ``fill_then_block_on_a_cached_entry`` in
       ``test_cache_races.py``
   * - 34 tags through 32 entries, with a job accepted behind two jobs of 16 new tags
     - ``more_tags_than_entries`` in ``test_cache_races.py``. The newcomer must be
       granted within six slots of its acceptance and write its results before the
       running job, and no slot may be idle while a job has slots left.
   * - a code reload placed at every cycle across a job's validation
     - ``load_against_validation`` in ``test_cache_races.py``. Validation is not
       visible at the ports, so the reload is placed relative to the descriptor's
       last read beat.
   * - a pinned window in count mode, and a pin held by a disabled context
     - ``count_mode_stops_at_pinned_window``, ``pin_held_by_disabled_context`` in
       ``test_pins.py``
   * - the next job's result summary offered in the cycle after the last result word
     - ``test_brq_sched_drain`` (sched unit), after a normal last burst and after a
       write error, with slow and fast write data
   * - a record write bus error with other jobs of the context accepted behind it
     - ``record_write_error_with_jobs_behind``, ``record_write_error_during_fetch`` and
       ``record_write_error_then_enabled`` in ``test_bus_errors.py``, each in a build of
       its own. Four one-block jobs are posted at once to a context of four cells with
       rings of 16, and the second record write answers SLVERR once. The test fails
       when the context is not in its error state with ``ERR_INFO`` naming that job and
       the error interrupt up, when the other records are not written in ring order
       from the failed slot on within 21,312 cycles (the bench's bound from doorbell to
       record for one such job), when ``RRING_HEAD`` counts the failed record, or when a result block or record differs from the model, the
       failed job's result block included. The first test then checks that no
       descriptor is fetched until enable is cleared and set, and runs one more job.
       The second holds the fetch of a fifth descriptor in the memory model until
       after the error and expects its record as well. The third clears and sets
       enable before the records of the jobs behind are written and posts one more
       job at once.
   * - fill slots at the rate words 0x75555556, 0x75555557, 0x7FFFFFFF, 0x80000000,
       0x8AAAAAA9 and 0x8AAAAAAA, and rates just outside the range
     - ``rate_words_at_range_ends`` in ``test_jobs.py``. One job names six codes, each at
       one of these rates, on a snapshot in which every millisecond repeats the code's
       2,048 samples at that rate, so each satellite peaks at its own delay. Lanes 1 to 3
       start in chip words 3, 7 and 11 below 0x80000000 and in words 4, 8 and 12 from
       there, and at the range ends lane 3 starts on the first chip of word 11 and on the
       last of word 12. The first chip of each lane differs from its neighbours and from
       the chips a word away, so a lane that starts one word off reads another value in
       its first sample. Three descriptors at 0x75555555 or 0x8AAAAAAB, one of them on its
       second satellite, must be rejected with cause COUNT.
   * - the SIGN check at offsets 0, 127 and 128 from the sign base, offset plus length 128
       and 129 within a block and over two blocks, and first epochs below the base, across
       the wrap of the epoch counter
     - ``sign_sequence_edges`` in ``test_rejects.py``. 16 ms are captured from epoch
       0xFFF8, and every case has a code of its own whose base sits the case's offset
       below the first epoch. A job whose second satellite lies at offset 128 is rejected
       as well. The accepted jobs carry the data signs of their codes and are compared
       with the model.
   * - code loads with the 4 KB boundary after each of 0 to 19 words of the image,
       ``CODE_ADDR`` written with bits 2:0 set, an image that ends at the top of the
       address space, and a bus error on the first burst of a split load followed at once
       by the same load
     - ``loads_across_4k_boundaries`` in ``test_codes.py``, at a host latency of 24 to 48
       cycles. Each load that goes ahead must read every word of its image exactly once
       and no other address. Two jobs with sign wipe-off then use all 22 codes, with
       spans over sign bit 63 of word 1 and bit 0 of word 2.
   * - the entry that a miss takes: the last free one beside 31 valid entries, the one
       released longest ago, and the next one while another context holds the oldest
     - ``miss_takes_free_then_oldest_released`` in ``test_cache_races.py``. Two jobs
       fill 31 entries, and one-satellite probes of two blocks then run back to back in
       one context, so a miss shows as a record one slot later than a hit. The hits and
       misses follow from the reservation rule of code in the microarchitecture
       description. A job of another context then holds the oldest entry across a probe's
       miss, which must replace the next entry, and later probes must miss on that one and
       hit on the held one.

The last four cases run together in the ``code_edges`` build, which took 181 CPU seconds,
so that a change to the arithmetic of code is checked at the ports by
``python dv/run_tests.py 'dv/top[code_edges]'``. In the load test the engine ended a burst
at every boundary and at 16 beats, so it read an image in three bursts when 1, 2, 17 or 18
of its words lay below the boundary and in two otherwise.

Job ends beside register stages
-------------------------------

A register stage between the unit that sees an event and the unit that acts on it opens a
cycle in which the two disagree. The paths at risk carry a job's end: the launch of its last
block into the count of blocks not yet done, the launch queue head into the record writer,
the cursor owner into the release queue, validation into the cause and the CD grid words,
and cd's lists, tail flags and job queue. The tests below place an abort, a refused span or
a second validation in the cycles around such an event and compare every record and result
word with the model. They run in the ``hazards`` build (``test_hazards.py``) and, for CD
jobs, in the ``cd_hazards`` build (``test_cd_hazards.py``).

.. list-table::
   :header-rows: 1

   * - test
     - case
     - fails when
   * - ``abort_at_last_launch``
     - a one-block job in context 0 and jobs of two and four blocks in contexts 1 and 2,
       whose exponents differ (34, 35 and 38), rung at one slot phase. Context 0 is
       aborted in every cycle from 14 before to 4 after the launch of its block in a
       reference round, with a round of the same jobs for each offset.
     - a context has other than one record in a round, the aborted job writes a result
       or its record comes less than 1,028 cycles after the launch of its block, a
       record or result word of the other contexts differs from the model, or the
       aborts do not fall on both sides of the launch (the case did not run)
   * - ``other_abort_at_last_launch``
     - as above, with context 1 aborted in every cycle from 10 before to 6 after the
       launch of context 0's block
     - as above, or context 0's job does not complete with the model's words
   * - ``causes_back_to_back``
     - two contexts with ten descriptors each, accepted one-block jobs between
       descriptors rejected for CODE, WINDOW, REGION, COUNT, ORDER and CAPTURE, rung
       together at a host latency of one cycle so that validations of the two contexts
       follow each other
     - a record has the cause of another descriptor or differs from the model, or the
       fetches of the two contexts do not interleave (the case did not run)
   * - ``failed_span_on_shared_spectrum``
     - a job rejected for CODE, then a job whose satellite 1 (code 6) has the ring read
       of its first or last block refused, then a job on code 6 in the same context,
       beside a job on code 6 in another context. Later jobs reuse both spectra, and
       code 6 is then reloaded and used once more.
     - a record or word differs from the model, the other context has no block left
       after the refusal (the case did not run), the first jobs take other than two fill
       slots, the later jobs take any, or the job after the reload takes other than one
   * - ``fine_pass_from_own_coarse_list``
     - three CD jobs of one context back to back. The first (``K = 4``) and the third
       (``K = 4`` on another grid) have their truth at the last coarse candidate, and
       the second (``K = 3``) at an inner one.
     - a collective word differs from the model, a job reads its geometry other than
       once as ``K`` beats from its own table, or the model's best coarse candidate of
       the first or third job is not in the last bearing (the case did not run)
   * - ``cd_causes_back_to_back``
     - two contexts, each with four CD descriptors refused for grid words (COUNT), cell
       order, region or a missing code, each next to a good CD job or an ordinary job.
       The good CD jobs alternate between two grids.
     - as ``causes_back_to_back``, or a refused descriptor reads its geometry
   * - ``other_abort_at_cd_report``
     - a CD job X of one scan slot in context 3 and a job Y of four blocks and two scan
       slots in context 1. Context 1 is aborted in every cycle from 10 before to 6 after
       X's first offer at cd in a reference round.
     - X does not complete with the model's words or writes its first collective word in
       another cycle than the reference, Y has other than one record or a collective
       word, no kill of context 1 reaches cd, or a later CD job of either context in
       either scan state differs from the model
   * - ``own_abort_at_cd_report``
     - as above with a job W of two scan slots queued behind X in context 3's other scan
       state, and context 3 aborted
     - as above for X, or X's outcome does not change once from aborted to completed over
       the sweep, W does not end aborted, or Y differs from the model

All nine cases pass with every checker quiet. The ``hazards``
build took 210 CPU seconds and the ``cd_hazards`` build 286.

* In ``abort_at_last_launch`` the block of context 0 was taken out of the launch queue
  for abort writes up to 4 cycles before its launch and launched from 3 cycles before.
  Writes 13 and 14 cycles before it came ahead of the grant decision of the slot, which
  then went to context 1. Every aborted record came at least 1,028 cycles after a
  launched block.
* In ``other_abort_at_last_launch`` context 0's block was launched and its job completed
  at every offset, while context 1's job ended aborted with none of its blocks launched.
* ``causes_back_to_back`` fetched the 20 descriptors with 11 changes of context, the
  closest 15 cycles apart.
* In ``fine_pass_from_own_coarse_list`` the model's best coarse candidates lie at
  bearings 960, 128 and 896 (the first and third in the last bearing and at the largest
  rho), and the RTL gives the model's words for all three jobs.
* In ``own_abort_at_cd_report`` X ended aborted for abort writes up to cycle 566 of its
  scan slot (kill at cd in cycle 570) and completed from cycle 567 (kill in 571), with
  its first collective write in cycle 596 like the reference. W ended aborted and Y
  completed in every round. In ``other_abort_at_cd_report`` X completed in every round.

The base tests run alone as
``python dv/run_tests.py dv/top -k test_hazards`` and the CD tests as
``python dv/run_tests.py dv/top -k test_cd_hazards``.

Result blocks and records
-------------------------

The scheduler's writer takes a job's summary from detection, writes the result block to
``RESADDR`` in bursts that stop at every 4 KB boundary, waits for their responses and
then writes the record. These tests place the blocks of neighbouring jobs in different
64 KB regions, at different offsets and lengths, so that a block written with another
job's address, length or upper address half, or split at a boundary taken from another
job, is seen. Every write burst of the master is judged as it was taken: it must fall
inside one job's result block or one record slot, each result word must equal the model
and be written exactly once, and a job without a result must write none. Every record is
compared with the model, and a record burst must follow the responses of every result
burst of its job. The tests run in the ``summaries`` build (``test_summaries.py``).

.. list-table::
   :header-rows: 1

   * - test
     - case
     - fails when
   * - ``result_blocks_back_to_back``
     - four contexts of five jobs each, rung together, with 1, 2, 3 or 5 satellites of
       one cell each so that neighbouring blocks differ in length. Every ``RESADDR`` has
       its own upper half. Eleven blocks cross a 4 KB boundary, three of them a 64 KB
       boundary, and three end exactly at a boundary, one at the top of the address
       space. Each record ring starts 32 bytes below a 4 KB boundary in a region of its
       own, with two, four or eight slots, and three of the rings wrap. Run with the
       ordinary host and at 200 cycles with 30 % stalls.
     - a write falls outside the blocks and record slots or runs past a block, a word
       differs from the model or is written other than once, a record comes before the
       responses of its block or out of ring order, no two jobs of different contexts end
       in neighbouring slots, or on the slow host no summary waited for the writer (the
       case did not run)
   * - ``abort_around_other_result``
     - host at 300 cycles with no stalls. A job of two satellites in context 1, whose
       block takes two bursts across a 4 KB boundary, and a one-block job in context 4
       that ends in the next slot, so its summary waits about 100 cycles for the writer.
       Context 4 is aborted in every cycle from 6 before to 4 after context 1's first
       result burst in a reference round, with a round of both jobs for each offset.
     - context 4's job completes, context 1's job differs from the model or its result
       bursts start in another cycle than in the reference, or either context has other
       than one record burst in a round
   * - ``abort_around_own_summary``
     - as above, with context 4 aborted in every cycle from 10 before to 2 after its own
       first result burst
     - as above for context 1, context 4's outcome does not change once from aborted to
       completed over the sweep, or it ends aborted after its result bursts started
   * - ``result_error_at_split``
     - the same two jobs, with a bus error on the part of context 1's block above its
       4 KB boundary while context 4's summary waits, then on the part of context 4's
       block above its 64 KB boundary
     - the failing job's record is other than failed with cause RESULT (saturation bit
       not compared), a word it wrote differs from the model or is written twice, the
       other job differs from the model, or the error was not given (the case did not run)

All five cases pass on the present RTL with every checker quiet, and the build took
236 CPU seconds.

* In ``result_blocks_back_to_back`` seven (ordinary host) and nine (slow host) pairs of
  last blocks of different contexts were launched in neighbouring slots, and on the slow
  host three summaries waited for the writer.
* In ``abort_around_own_summary`` context 4's job ended aborted for abort writes up to
  5 cycles before its first result burst and completed from 4 cycles before. In
  ``abort_around_other_result`` it ended aborted at every offset, and context 1's
  result bursts started in the reference cycle in every round.

The cases run alone as ``python dv/run_tests.py dv/top -k test_summaries``.

Kills at cd's queues
--------------------

Two queues in cd hold an entry for a job that may be killed while it waits. The hand-off
queue holds a state whose lists have been stored until its words are offered, and the
geometry read queue holds a job that has a free state until its read is requested. A kill
strikes every entry of its jobs, also one that is popped in the kill's cycle, so that a
killed job is never handed off or read and a job behind it gets its turn. The tests below
put an abort next to the events of these queues, with other jobs queued or waiting behind,
and compare every record, peak and collective word with the model. They run in the
``cd_kills`` build (``test_cd_kills.py``) with the host at 200 cycles of latency and no
stalls, so that a round repeats the cycles of the one before.

Each test first runs a round that fills the spectra and then a reference round with no
abort. The rounds are timed from cd's ports: scan slots, kills with their job masks, job
entries, geometry requests and last beats, the first offer of each job's words, sched's
first take of them and the last word. The abort is timed by its ``ctx_abort`` pulse at
sched. The host never stalls in these tests, so the writer's take-up of a job's offer
(the commit point) is placed six cycles before the first take in the reference round.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - fails when
   * - ``abort_of_chain_over_hand_off``
     - context 3 holds X0 (``K = 8``, two scan slots), X1 and X2 (``K = 2``, one scan
       slot each), and X2 is granted before X0's last scan slot reaches cd, so it waits
       for X0's scan state. Context 1 runs Y (``K = 2``, two scan slots) beside them.
       Context 3 is aborted with its kill reaching cd at the start of X0's last scan slot
       and two cycles before X0's first offer, and with its abort reaching sched in the
       cycle of the writer's take-up of X0's offer in the reference round and in the
       cycle after.
     - a record or word differs from the model, X1 or X2 does not end aborted, Y does not
       complete, X0 completes with its first take or first collective write in another
       cycle than the reference, X0 completes although the abort reached sched by the
       cycle of the take-up or ends aborted although it reached sched later, X0's first
       take comes less than six cycles after its offer, a completed job reads its
       geometry other than once, a later job of either scan state differs, or X2 does
       not wait for X0's state, X0's last scan slot comes in another cycle than foreseen,
       the sweep does not cross the commit point or no abort reaches sched in the cycle
       of the take-up and in the cycle after (the case did not run)
   * - ``abort_beside_queued_hand_off``
     - X (``K = 10``, one scan slot) and W behind it in context 1, and Z of the same shape
       in context 3, rung together. X's 80 peak words hold its first take back until Z's
       lists are stored, so Z waits in the hand-off queue behind X. Context 1's kill
       reaches cd in the cycle of Z's first offer, which pops Z's entry, and its abort
       reaches sched in the cycle of the writer's take-up of X's offer and in the cycle
       after.
     - Z does not complete with the model's words, W does not end aborted, X completes
       with its first take in another cycle than the reference, X completes although the
       abort reached sched by the cycle of the take-up or ends aborted although it
       reached sched later, X's first take comes less than six cycles after its offer, a
       completed job reads its geometry other than once, or Z did not wait behind X in
       the reference round or no abort reaches sched in the cycle of the take-up and in
       the cycle after (the case did not run)
   * - ``abort_with_geometry_read_queued``
     - context 5 holds X0, X1 and X2 as above, so X2's geometry is read when X0's hand-off
       ends. Context 6 rings V (``K = 2``) whole slots later than in the reference round,
       so that V enters cd while X2's read is outstanding. Context 6 is aborted while V
       waits in the read queue, and two CD jobs of context 6 are posted at once and take
       its two scan states.
     - V's table is read, V does not end aborted, a job of context 5 or a new job of
       context 6 differs from the model or reads its geometry other than once, or V's
       entry does not fall within X2's read (the case did not run)

The three cases pass with every checker quiet. The ``cd_kills`` build took 434 CPU
seconds. Cycles below are counted from ``scan_first`` of the last scan slot of X0 or X.

* In ``abort_of_chain_over_hand_off`` X2 entered cd 573 cycles before X0's last scan
  slot. In the reference round X0's words were first offered in cycle 568 and first taken
  in cycle 574, which places the take-up in the cycle of the offer, and its first
  collective write came in cycle 597. Aborts that reached sched in cycles -2, 564 and 568
  ended X0 aborted. The abort that reached sched in cycle 569 had its kill at cd in cycle
  572 with X1 and X2 only, and X0 completed with the model's words. X1 and X2 ended
  aborted and Y completed in every round.
* In ``abort_beside_queued_hand_off`` X's words were first offered in cycle 568 and taken
  from cycle 1,631 to 2,054, so the writer took them up in cycle 1,625. Z, whose scan
  slot came next, was offered in cycle 2,058. The abort that reached sched in cycle 1,625
  ended X aborted, its kill at cd in cycle 1,628 struck X's hand-off, and Z was offered in
  cycle 1,632. The abort that reached sched in cycle 1,626 had its kill at cd in the same
  cycle 1,628 with W only, and X completed. The kill in cycle 2,058 named W only. Z
  completed with the model's words and W ended aborted in every round.
* In ``abort_with_geometry_read_queued`` X2's read was requested in cycle 997, four
  cycles after X0's last word, and its last beat came in cycle 1,200. V entered cd in
  cycle 1,014 and the kill of context 6 reached it in cycle 1,024. V's table was never
  read, and the two new jobs were read in cycles 1,530 and 2,501 and completed with the
  model's words.

The tests run alone as ``python dv/run_tests.py dv/top -k test_cd_kills``.

Cover points
------------

Each point is counted by the coverage run and must be hit at least once. No coverage
run has been made yet, so none of them is counted.

* every validation cause, and every record status (completed, rejected, aborted,
  failed with SPAN and with RESULT)
* spans of 1, 3, 4 and 20 ms, and noncoherent counts of 1 and 255
* a slide crossing the wrap in each direction, and a ring read wrapping from word
  4,095 to 0
* accumulator saturation reported in a record
* a rank written as two zero words, a Doppler edge peak, and a detected and an
  undetected peak
* quota ties broken by the lower context index, and a context enabled or disabled
  while others are backlogged
* an abort before the fetch, during a fold, with blocks in the FFT, during result
  writes and in the cycle of the commit point
* the drained interrupt, a W1C write meeting a hardware set, and a counter clear
  meeting an increment
* a code load that goes ahead, is refused and ends in a bus error, and a descriptor
  accepted in the two cycles before the in-use check
* a bus error on each kind of transfer (descriptor fetch, code load, geometry fetch,
  result write, record write)
* capture overflow, an early mark and a missing mark
* a descriptor ring index wrapping, and a burst split at a 4 KB boundary

Checkers
--------

.. list-table::
   :header-rows: 1

   * - file
     - checks
   * - ``brq_regs_chk.sv``
     - register slave channels, outputs in reset, interrupt level, configuration
       held and in range while a context is enabled or busy, no overlap between the
       regions of enabled or busy contexts
   * - ``brq_snap_sva.sv``
     - span-check and ring-read handshakes, prefetch queue, capture
   * - ``brq_code_sva.sv``
     - code loads and their outcome, sign lookups, reservation, cache entry states,
       spectrum port, fill stream, no request and no output event while the unit's own
       reset lags the block's
   * - ``brq_fold_sva.sv``
     - commands, head block, slot timing, ring reads and signs, fold buffers
   * - ``brq_fft_sva.sv``
     - one block per 512 cycles, fixed latency, tag order, spectrum port runs,
       scaling ranges
   * - ``brq_ncacc_sva.sv``
     - stream timing, final pass, writes of killed jobs, detection reads, banks, no
       input in the last cycle of the unit's own reset
   * - ``brq_det_sva.sv``
     - final pass, previous-cell reads, result hand-off, result buffers, killed jobs
   * - ``brq_sched_sva.sv``
     - slot launch, handshakes, kill generations, result space, bursts, quotas
       summing to 256, record ring room
   * - ``brq_sched_part_sva.sv``
     - accepted descriptors inside their context's region and window, launched cells
       inside their context's region, records in ring order with their job ids, record
       requests served in turn (see `Two contexts`_)
   * - ``brq_axim_chk.sv``, ``brq_axim_slice_chk.sv``
     - AXI master bursts and client handshakes, register slice order
   * - ``brq_ram_sp_chk.sv``
     - addresses of every single-port RAM

The cover properties in these files are not yet collected.

Formal
------

We prove the properties that simulation reaches least easily with SymbiYosys on one
core each: the release queue of sched, the spectrum cache of code and its release order,
the deficit arbiter of sched, and partition isolation and single completion in sched
for two contexts (see `Two contexts`_). Each proof puts its unit in a
harness in ``dv/formal/`` that drives the inputs only as the neighbouring units may, and
the same properties run in every simulation as concurrent assertions of the bound
checkers. The Yosys frontend reads no SVA sequences or implications, so a formal
property is an immediate assertion or a clocked assertion of one expression over harness
state.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - property
     - engine and depth
     - time
   * - ``release``
     - ``brq_sched_release`` with 2 push ports and 6 entries, 2-bit entries and 2-bit
       job numbers (context and job)
     - every release is sent exactly once. A release that matches none of the last
       three launches is sent in the cycle after it reaches the head, so these keep
       push order (port 0 first within a cycle). A held release is sent only after the
       third launch pulse after its newest matching block, within 8 cycles of the cycle
       after that pulse and by the fourth cycle without a send from the queue. A hold always finds a free
       place. ``empty``, ``idle`` and ``room`` are exact
     - bounded, 18 cycles (bitwuzla)
     - 303 s
   * - ``cache``
     - ``brq_code_cache`` with ``brq_code_lru``, 4 entries, 2-bit code and rate fields
     - every answer comes 4 cycles after its request, a referenced entry is never given
       to another satellite or given again after a reload of its code, and it keeps its
       spectrum, or its pending fill, until its last release
     - k-induction of depth 20 (bitwuzla), unbounded
     - 30 s
   * - ``cache_answer``
     - as ``cache``
     - the answered entry is valid, fillable or being filled, and a request for a
       satellite whose entry is referenced is answered with that entry
     - bounded, 24 cycles (bitwuzla)
     - 32 s. Before the fix of the stale mark it failed at cycle 18: a reservation
       that took an unreferenced valid entry in the cycle in which a reload of that
       entry's old code was applied marked the new entry stale, so the entry was
       answered pending but never became fillable
   * - ``lru``
     - ``brq_code_lru``, 8 entries
     - the pick is the candidate released longest ago, where entries released in one
       cycle keep their order and reset orders the entries by index, and none when
       there is no candidate
     - k-induction of depth 4 (bitwuzla), unbounded
     - 54 s
   * - ``arb``
     - ``brq_sched_arb``, 8 contexts
     - with two member contexts backlogged and a slot to grant at every decision, the
       first context's ledger (below) stays in [-128, 128), and every decision ends 5
       cycles after its start and names one of the two
     - k-induction of depth 12 (bitwuzla), unbounded
     - 28 s
   * - ``check_region``
     - ``brq_sched_check``, 2 contexts
     - every decision belongs to the context and job slot of its allocation, and an
       accepted descriptor has every cell in its context's region
     - k-induction of depth 8 (bitwuzla), unbounded
     - 3 s
   * - ``check_window``
     - as ``check_region``
     - an accepted descriptor has a span check answer of its own that found its span
       in its context's window and captured
     - bounded, 45 cycles (bitwuzla)
     - 171 s
   * - ``grant_region``
     - ``brq_sched_grant`` with an arbiter stand-in, 2 contexts
     - every pushed block tag and every fold command names a cell of its own
       context's region
     - k-induction of depth 4 (bitwuzla), unbounded
     - 2 s
   * - ``record``
     - both ``brq_sched_ctx`` trackers with ``brq_sched_write``, 2 contexts
     - every fetched job gets exactly one record, in ring order, with its own job id
       and descriptor index. A job leaves without a record only if its context had
       a record write fail while it was held
     - bounded, 24 cycles (bitwuzla)
     - 50 s
   * - ``record_clean``
     - as ``record``, with no write error
     - as ``record``, and a rejected job or one whose result block is written asks
       for its record in the same cycle once it is the oldest of its context
     - bounded, 34 cycles (bitwuzla)
     - 378 s
   * - ``write_bound``
     - ``brq_sched_write``, 2 contexts
     - while a context asks for a record, at most 2 result blocks are taken and at
       most 1 record of the other context is written before its own, and its record
       is answered within 59 cycles
     - bounded, 90 cycles (bitwuzla)
     - 56 s

The release harness keeps its own queue of the pushed job and entry pairs and its own
list of the last three launch pulses. The head of that queue is decided in every cycle:
it is expected on ``rel_sched`` in the next cycle, or it is held with the number of
pulses seen since its newest matching block, and it is due once three pulses have passed.
A send that the queue does not explain must be a held release that was due in the cycle
before, which is then removed. ``empty`` must mean that nothing is queued, sent or due,
``idle`` that nothing is queued, sent or held, and ``room`` that at most
``DEPTH - 2 * PORTS`` releases are queued.

The harness assumes of the neighbours:

* no push or launch in reset, and after a cycle with ``room`` at most two cycles of
  pushes on every port until ``room`` is seen again, which is what a kill and the drops
  of its cycle need
* launch pulses at least 5 cycles apart, at most one per slot as the specification
  gives, scaled down with the queue
* at most 3 releases pushed from one launch pulse to the next, so the queue drains
  between pulses
* a pushed job and entry pair is never queued or held already, nor pushed on another
  port of the cycle, because a job names each code once

The queue logic is the same at any number of ports and entries. The proof at the size of
sched (5 ports, 16 entries) reached only 11 cycles in a minute, and the k-induction needs
invariants that tie every holding place to the harness, which we have not written, so
the proof is bounded. The simulation checker asserts the same properties with a reference
queue at full size, the 512-cycle slot and a send within 24 cycles of the third pulse,
and it also asserts that the launch pulses are at least 64 cycles apart (the short-slot
build of the sched tests) and that no push repeats a held pair.

The cache harness lets sched hold a request until it is taken and release only a
referenced entry (one entry in both ports of a cycle only with two references). A fill
is granted by a holder to a fillable entry and ends on a granted one. A reload never
names the code of a request in flight, because that code is in use. At each request the
referenced entries, the entries with a fill running and the requests in flight number
fewer than the entries, which is the spectrum entry bound of the microarchitecture
description scaled to 4 entries. One entry, picked freely at reset, is watched. The
cache logic is the same at any number of entries, and 4 entries with 16 tags already
reach a full cache, hits, misses, replacement by release order, reloads and stale
entries. The same proof at 8 entries, 3-bit codes and 4-bit rates (``cache8``,
k-induction of depth 12) passes in 28 s.

The inductions carry invariants that tie the unit to the harness: the cache's counts,
states, tags, compare stage and release order against the references answered and
released, and the order matrix of ``brq_code_lru`` against a ranked list of the entries.
The list model needs no reduction in principle, but at 16 and 32 entries the induction
gave no answer within five minutes, so the ``lru`` proof runs at 8. The arbiter proof picks both contexts and the first
quota freely (each quota at least 1, the two summing to 256) and ties the two deficits
to the ledger and its negation between decisions.

The ledger gives the share rule of the specification. Each decision adds the first quota
``q`` to the ledger and each grant to the first context takes off 256. Over any 256
consecutive decisions the ledger changes by 256 times ``q`` less 256 times the grants,
and as it stays in a range of 256 the change is zero, so every such window grants
exactly ``q``. The arbiter checker asserts the same ledger in simulation, where other
members may be idle: there each grant takes off the sum ``S`` of the two quotas and
twice the ledger stays in [-S, S). We did not prove that the quota unit gives quotas
within one slot of the weighted share: a bounded run from reset to its first quotas
(about 62 cycles of division with free weights) gave no answer within four minutes with
either solver. ``a_quota_sum`` and ``a_quota_positive`` check the quotas in simulation,
and ``test_fairness`` counts the windows.

A fault planted in a scratch copy of each unit makes its proof fail:

.. list-table::
   :header-rows: 1

   * - proof
     - planted fault
     - result
   * - ``release``
     - the head is compared with the two newest launches only
     - ``a_held_send`` fails at cycle 13, where a release matching the third launch back
       is sent at once
   * - ``cache``
     - the release-order pick takes referenced valid entries too
     - ``a_counts`` fails at cycle 18, where a referenced entry is taken again
   * - ``lru``
     - entries released in one cycle lose their order
     - ``a_oldest`` fails at cycle 3
   * - ``arb``
     - ties go to the higher context index
     - ``a_ledger`` fails at cycle 8
   * - ``check_region``
     - the region of context 0 is used for every descriptor
     - ``a_region`` fails at cycle 9
   * - ``grant_region``
     - a loaded cell is written to the winner's cursor instead of the loader's
     - ``a_push_cell`` and ``a_fold_cell`` fail at cycle 27
   * - ``record_clean``
     - a context asks for a record before its job's fields are final
     - ``a_record_job`` fails at cycle 10
   * - ``record_clean``
     - a record request also waits for an empty release queue
     - ``a_record_asked`` fails at cycle 8
   * - ``write_bound``
     - a record request yields to every result summary that detection offers
     - ``a_record_turn`` fails at cycle 31

Two contexts
~~~~~~~~~~~~

Partition isolation and single completion are proved on the sched units with two
contexts. ``dv/formal/brq_two_contexts.vh`` is read ahead of the units as one
compilation unit and sets ``BRQ_NCTX`` to 2 and ``BRQ_CTX_W`` to 1. Every other size is
the real one (eight job numbers, 32 cells). Each harness drives its units at their
ports and states its properties there. The invariants of the two inductions
(``check_region`` and ``grant_region``) also name registers inside the units, so a
change there may need them updated.

* The validation harness decodes word 0 itself and collects the cells of the words
  that the descriptor format makes cell words. It certifies the span when snap answers
  a request that was taken after the descriptor's allocation and names the
  descriptor's context, epoch and ``N S``. ``check_region`` and ``check_window`` share
  it and keep different assertions.
* The grant harness answers every descriptor store read in the next cycle with a word
  whose cell field lies in the region of the context named by the address. Invariants
  tie the cursors, the loader, the held fold command and the arbiter's stages to the
  regions. ``brq_sched_arb`` is built for eight contexts, so
  ``dv/formal/brq_sched_arb_free.sv`` stands in for it. It answers five cycles after
  the start with any context that was live at the start, which is the timing and
  choice that ``arb`` proves.
* The record harness runs both trackers with the writer. Each context numbers its
  fetched jobs, the harness gives job ``n`` of a context the job id ``n``, and a record
  response must name the oldest fetched job of its context without a record, in word 0
  and in the descriptor index of word 1. It must move the context's record index on by
  one. The index may move without a record only past jobs that the context held when
  one of its record writes failed, as the interface specification, Errors, allows.
  Without write errors a job that was rejected, or whose result block has been
  written, must also have its record requested while it is the oldest.
* The writer harness counts, for each waiting record request, the cycles, the result
  blocks taken and the records of the other context.

The harnesses assume the following of the neighbouring units. An assumption marked
*not derived* is a choice of the harness, not a property of the design.

.. list-table::
   :header-rows: 1

   * - proofs
     - assumption
     - reason
   * - ``check_*``
     - a descriptor is allocated only while validation is idle, the previous fetch
       has ended and at least five cycles have passed since its end
     - ``brq_sched_fetch`` allocates from its idle state with ``check_busy`` low and
       passes through two gap cycles after a fetch
   * - ``check_*``
     - word 0 comes first, at least three cycles after the allocation, and later
       words come with rising indices
     - the fetch addresses and requests before the first beat and counts its beats
   * - ``check_*``
     - the fetch ends once, in a cycle without a word and at least five cycles after
       word 0
     - the first burst has four words, and words 2 and 3 wait for the count check
   * - ``check_*``
     - the region of the context under check does not change
     - the region is writable only while the context is disabled and not busy
       (interface specification, Context registers), which ``brq_regs_chk.sv`` checks
   * - ``check_*``
     - snap answers every request it took once, at least three cycles later, and code
       answers only sign checks it was sent
     - ``brq_snap_span`` walks at least one epoch before it answers
   * - ``grant_region``
     - the arbiter answers five cycles after its start with a context that was live
       at the start
     - ``arb`` proves the timing, and the choice for two backlogged members. The
       choice in general is checked in simulation by ``a_arb_winner_grantable``
   * - ``grant_region``
     - the regions do not change during the run (*not derived*)
     - a region only changes while its context holds no job, but a run in which it
       does is left out
   * - ``grant_region``
     - every word of a context's store area has a cell of that context's region
       (*not derived*)
     - validation admits only such cell words (``check_region``). That fetch writes a
       descriptor only into the area of its own context and slot, and that the
       tracker grants only accepted jobs, is not proved. Satellite words lie in the
       same area, so a loader that took a satellite word for a cell word would not
       be seen here
   * - ``record*``
     - one descriptor at a time is allocated, fetched and then validated, only for a
       context whose ``fetch_want`` is high. A fetch that ends without error has
       delivered words 0 and 1
     - the fetch waits for validation to be idle, and its first burst holds words 0
       to 3
   * - ``record*``
     - word 1 of job ``n`` has job id ``n`` and a result address below 2\ :sup:`30`,
       and every record ring base lies in [2\ :sup:`31`, 2\ :sup:`31` +
       2\ :sup:`30`) (*not derived*)
     - a record names its job, and record bursts are told from result bursts by
       address
   * - ``record*``
     - detection offers a summary only for an accepted job whose last block was
       granted
     - detection hands a job off after its last block
   * - ``record*``
     - memory answers only bursts it has taken, in order
     - AXI write responses
   * - ``record_clean``, ``write_bound``
     - no write fails (*not derived*)
     - separates the ring order from the record write errors that ``record`` finds
   * - ``write_bound``
     - a context holds its record request until its record response
     - the tracker's record pointer moves only at a record or, after a record write
       error, a silent end
   * - ``write_bound``
     - memory takes every request and beat at once and answers within two cycles of
       a burst's last beat. Detection streams a taken job's words without gaps, and
       every job has one satellite (*not derived*)
     - these only set the cycle bound. The counts of result blocks and records hold
       for any timing

The grant, launch, kill, release and chain inputs of the record harness and the kill
and abort inputs of the writer harness are free. The CD paths (``cd_hold``, the CD
commit and the geometry failure) are tied off.

The 59 cycles of ``write_bound`` are tight. With a limit of 58 the run fails at cycle
62, where the waiting context sees a two-burst result block, the other context's record,
a second result block taken while that record's response is owed, and then its own
record. The same harness did not close by k-induction of depth 70, so the proof is
bounded.

``check_window`` covers review row R34, a span check answer that met the next
allocation. ``record`` covers the same cycle of a rejection and a failed record write,
which before the repair of R26 let the writer write a record for a job not yet
validated.

With ``record_clean`` and ``write_bound`` together, the record response of a rejected
or completed job that is the oldest of its context comes within 60 cycles of its last
event (the rejection or the last result response), under the ``write_bound``
assumptions.

These proofs do not cover:

* the completion bound of a job that ends by an abort, a refused span or a geometry
  failure, whose last event is the last of its kill, block completions, launch queue
  drops and releases
* the path from the fetch into a context's store area, and the tracker's gate that
  grants only accepted jobs. The launch checker below checks the whole path in
  simulation
* the CD build's paths in validation, the tracker and the writer

In simulation ``dv/sva/brq_sched_part_sva.sv`` asserts the same properties at full size.
It is bound into ``brq_sched_check``, ``brq_sched``, every ``brq_sched_ctx`` and
``brq_sched_write``, and runs in the sched unit bench and in every top-level build.

.. list-table::
   :header-rows: 1

   * - assertions
     - proofs
   * - ``a_part_decision``, ``a_part_region``, ``a_part_window``
     - ``check_region``, ``check_window``
   * - ``a_part_launch``, ``a_part_fold_cmd``: every launched block and fold command
       names a cell of its context's region, at the ports of ``brq_sched``
     - ``grant_region``, and the path from validation to the launch
   * - ``a_rec_job``, ``a_rec_step``, ``a_rec_single_step``, ``a_rec_silent``,
       ``a_rec_asked``, with the job ids that the fetch delivered
     - ``record``, ``record_clean``
   * - ``a_rec_turn``: at most ``NCTX`` result blocks and ``NCTX - 1`` records of other
       contexts while a record request waits
     - ``write_bound``, without the cycle bound, which depends on the memory

``make formal`` runs every proof and prints the result and wall time of each. Its last
run took 14 min 35 s and 13 min 23 s of CPU time in all, and the times of the
two-context proofs above are from it, except that of ``record_clean``, which was run
again after ``a_record_asked`` was added. It fails on an error, a time-out (600 s, and 1,500 s for
``record_clean``) or any result other than PASS, except for a proof listed in ``dv/known_failures.txt`` as
``formal::NAME``, which must end with a counterexample.

Mutants
-------

``dv/mutants/draw.py`` draws 30 one-line faults once, with ``shuf`` over the candidate
lines of the unit files and a random source expanded from a fixed seed name. The top
level, constant tables, macro models and reset branches are left out. Half the faults
are in control logic (state machines, handshakes, counters, conditions) and half in
the datapath. Each line's fault comes from a fixed list of operators: invert a
condition, swap ``==`` and ``!=``, change a constant by one, replace ``&&`` with
``||``, swap ``<`` and ``<=``, drop a term, swap ``+`` and ``-``, and swap ``&`` and
``|``. The table ``dv/mutants/mutants.tsv`` gives each fault's unit, line, class,
operator, old and new text, and the test expected to catch it. A row leaves the table
only when it does not build or its line is gone, and later draws only add rows
(``draw.py --add``).

An RTL edit moves lines, so after one we run ``dv/mutants/follow.py``. It maps the line
of every row through ``git diff -U0`` from a revision (``HEAD`` unless ``--rev`` names
another) to the tree and rewrites the line column only. A row whose own line was changed
or deleted is reported and left as it is, and the script then exits with 1, because the
row either needs its line restored or leaves the table.

``dv/mutants/run.py`` applies one fault to a copy of the tree in the build folder and
runs its test there through ``dv/run_tests.py``, with no known failures. A test is
named as a suite folder and a filter on test names (``dv/top::test_regs\.``), and
``dv/mutants/tests.json`` gives the test of each unit. A failed test case is a kill,
including a failure from the testbench's cycle watchdog or from an assertion that the
simulator reports. A build error, a run with no test case and a time-out are not kills.
``--baseline`` first runs each named test on the unchanged tree, where it must pass.

Results and the make target
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The outcome of every row is kept in ``dv/mutants/results.tsv``.

.. list-table::
   :header-rows: 1

   * - column
     - contents
   * - ``verdict``
     - killed, equivalent or waived
   * - ``method``
     - ``test``, ``checker`` (the equivalence checker of ``tools/``), ``eqy`` or ``miter``
   * - ``evidence``
     - the test case that failed, or the module and parameters that the proof covers
   * - ``command``
     - the command that repeats the verdict
   * - ``reason``
     - why the fault is equivalent, or why it is waived

``make mutants`` runs the baseline and then every row, ``MUTANT_JOBS`` at a time (4 by
default), with its output in ``MUTANT_BUILD``. The target passes only when each row is
killed, proved equivalent by its recorded proof, or waived, and no more than two rows
are waived. A row that does not build fails the target until it is removed from the
table. A time-out, a proof that fails or cannot run, and a row that is killed although
it is recorded as equivalent fail it as well.

To save time, a row recorded as killed first runs only the test case named in its
evidence (the runner's ``-k`` filter). If that case fails, the row is killed. Otherwise
its whole test runs as before, and a time-out, a build error or a run with no test case
is still not a kill. The baseline runs each such case alone on the unchanged tree as
well, and a case that does not pass there is not used. ``run.py --full`` runs the whole
test of every row.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``dv/mutants/prove.py`` applies the fault to a copy of ``rtl/`` and compares that copy
with the tree for the recorded module. The checker of ``tools/`` takes RTL only as the
reference, so ``tools/equivalence.py`` synthesizes the mutant and runs two checks from
reset: the original RTL against that netlist, then the mutant RTL against the same
netlist. Together they show that the two versions behave alike after reset. Registers
without a reset may hold any value after it, and the memory macros are compared at
their pins.

Where the checker gives no answer, eqy compares the two RTL trees directly, with the
macros as black boxes, SAT on each partition and sby on what SAT leaves. eqy pairs
registers by name and assumes them equal, so it cannot prove a changed reset value.

The ``miter`` method proves a changed reset value without the checker. Yosys reads
each tree (``read_slang``), flattens the module and cuts every memory macro out, so
that its input pins become outputs and its read data an input. Each register is split
into a register and a multiplexer that shows a power-up input in the first cycle, and
reset is asserted in that cycle. ABC then builds the miter of the two sides, with
every input shared and every output compared in every cycle. It merges the register
pairs that it proves equal by induction (``lcorr``) and runs PDR on what is left, while
BMC looks for a difference beside it. The proof therefore assumes the following:

* both versions power up in the same state, registers without reset included
* reset is asserted in the first cycle, and every input is free but shared after it
  (reset included)
* each macro returns the same read data to both sides, which holds because its pins
  are compared in every cycle

A passed proof is kept in the build folder under a hash of the RTL, the row, the
scripts and the tool versions, and it runs again when any of them changes. The checker
and eqy were checked on faults that the tests kill (M15 with eqy, M21 with the
checker), and both reported a difference. The miter was checked the same way on two
faults in ``brq_sched``:

* a scratch fault that resets the fetch round-robin pointer (``last_ctx_reg``) to
  context 0 instead of 7, where BMC found a difference in cycle 4 (102 s in all)
* M17 with ``SLOT_CYCLES=16``, where BMC found a difference in cycle 56 (18 minutes in
  all). A block leaves the launch queue only at a slot boundary, so with the default
  512-cycle slot the difference lies deeper, and neither engine answered within
  10 minutes.

The proof of M22 covers the whole scheduler, because the fetch block's own outputs
differ until its first allocation. The checker took about 9 minutes on 4 threads for
it and once gave no answer within 30 minutes in CI, so M22 moved to the miter.
On two cores the miter proves it in about two minutes (105 s within a
``make mutants MUTANT_JOBS=2`` run). Most of that time goes to Yosys lowering the two
sides, and PDR needs a few seconds once ``lcorr`` has merged the equal register pairs.
It is run on the base build only, since ``CD_BUILD`` changes nothing in the scheduler
but the CD cause of the check. A miter proof that gives no answer within 20 minutes
fails its row.

Outcome
~~~~~~~

The first run killed 20 rows and left 9 alive. M18 did not build, because its new text
``wire any_clamp =;`` has no expression, so it left the table and M31 was drawn with
``draw.py --add --count 1``. A count of one gives a control row, so the table now holds
16 control and 14 datapath rows.

Five survivors are equivalent and proved. The other four needed new tests, and so did
M31, which also survived its first run:

* M09 runs the idle counter of a row-cache way while the way is in use rather than
  while it is free, so the last rows of the last cell are never written back. The
  existing reads check a cell only while later cells keep the cache turning over.
  ``test_brq_ncacc_idle`` (ncacc unit) lets the stream go idle after a job and then
  reads every index of both its cells.
* M19, M24 and M28 are in the span check and the ring read sequencer of snap, which
  the capture tests never reach. Their test column now names ``test_spans`` (top,
  ``jobs`` build). It posts jobs at the first and last epoch of a window and of the
  captured range, one epoch past each, and a span across both the epoch wrap and the
  end of the ring. Every record and result block is compared with the model.
* M31 ends the drain after a failed result write at once, before detection has handed
  over the rest of the result. ``test_brq_sched_results`` (sched unit) fails the first
  of two result bursts and then expects the failed record, every remaining word taken
  from detection, and a whole record and result for the next job.

No row is waived. The tests for ``brq_snap`` in ``tests.json`` now include
``test_spans``, so that later draws in snap reach the span reads. ``make mutants`` also
fails a row that has no entry in ``results.tsv``, so a new draw has to be recorded.

M02 left the table later, when the detection result queue rewrote its line in
``brq_det_out``, and M32 (a control row in ``brq_sched_resv``) was drawn in its place.
The abort test of the sched unit kills it.

In the last full run every row passed. The tests kill 25 rows, each one with its
recorded case alone, and the proofs cover the other five: the checker proves M27
and M29, eqy proves M01 and M25 and the miter proves M22. Since code took its launch
inputs into registers, the checker found no relation for M01's netlist of
``brq_code_nco`` within its 1,800 s budget, while eqy, which compares the two RTL trees,
proves it in about a minute. No row is waived. On two cores
``make mutants MUTANT_JOBS=2`` took 27 minutes, of which the baseline took 9, the rows
16 and the proofs 3.

M42, M44 and M45 were not drawn. We chose them by hand on the lines of cd's late strike
of its queues. The hand-off queue and the geometry read queue strike a killed state's
entries a cycle after the kill from ``killed_reg``, the head tests mask with that
register in between, a slot written for a new job in the kill's cycle is spared
(``fresh_reg``), and the kill meets each state's job as a decoded word.

* M42 drops ``killed_reg`` from the hand-off head test. An entry that reaches the head
  in the cycle after its kill is popped live and the killed job's result is offered.
  The hand-off kill sweep of the slots build kills it with the kill one cycle before
  the pop.
* M44 inverts the spared-slot term, so only a fresh slot is struck and every other
  strike is lost. The killed job's entry then reads the job that takes its state out
  of turn, which ``test_kill_of_queued_read_keeps_read_order`` catches.
* M45 turns the AND of ``kill_jobs`` and the head's decoded job into an OR. Any kill in
  the head's context in the cycle of a read queue pop then stops that read, although
  the head's job is alive, so the job never gets its geometry done event and never
  scans. No earlier test reached it. ``test_kill_of_other_job_at_read_pop`` kills a job
  number that cd does not hold in the cycle of a lone job's entry and in each of the
  three after, and expects the job's read, geometry event and result.

A fourth fault was chosen and left out of the table: dropping the pending strike from
the read queue's head test. We hold it to be equivalent, because a state struck in this
cycle held a live job that was killed in the cycle before, so its ``occ_alive_reg`` is
already clear. No proof closed. The checker and eqy pair registers and cannot use this
invariant, and the miter of ``brq_cd_jobs`` gave no answer within 20 minutes, so the
row would fail ``make mutants`` on every run.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - class
     - verdict
     - catching test or proof
   * - M01
     - brq_code
     - control
     - equivalent
     - eqy proof of ``brq_code_nco``
   * - M03
     - brq_sched
     - control
     - killed
     - ``unit/sched[slot512]::test_brq_sched.test_abort``
   * - M04
     - brq_fold
     - control
     - killed
     - ``top[jobs]::test_jobs.jobs_back_to_back``
   * - M05
     - brq_code
     - control
     - killed
     - ``top[jobs]::test_codes.reload_refused_in_use_then_same_rate``
   * - M06
     - brq_sched
     - control
     - killed
     - ``unit/sched[slot512]::test_brq_sched.test_abort``
   * - M07
     - brq_snap
     - control
     - killed
     - ``top[registers]::test_capture.count_mode``
   * - M08
     - brq_snap
     - control
     - killed
     - ``top[registers]::test_capture.count_mode``
   * - M09
     - brq_ncacc
     - control
     - killed
     - ``unit/ncacc::test_brq_ncacc_idle.test_rows_written_back_when_idle``
   * - M10
     - brq_sched
     - control
     - killed
     - ``unit/sched[slot512]::test_brq_sched.test_abort``
   * - M11
     - brq_sched
     - control
     - killed
     - ``unit/sched[slot512]::test_brq_sched.test_abort``
   * - M12
     - brq_sched
     - control
     - killed
     - ``unit/sched[slot512]::test_brq_sched.test_abort``
   * - M13
     - brq_ncacc
     - control
     - killed
     - ``unit/ncacc::test_brq_ncacc.test_accumulate_slides``
   * - M14
     - brq_ncacc
     - control
     - killed
     - ``unit/ncacc::test_brq_ncacc.test_accumulate_slides``
   * - M15
     - brq_ncacc
     - control
     - killed
     - ``unit/ncacc::test_brq_ncacc.test_accumulate_slides``
   * - M16
     - brq_code
     - datapath
     - killed
     - ``top[jobs]::test_codes.reload_refused_in_use_then_same_rate``
   * - M17
     - brq_sched
     - datapath
     - killed
     - ``unit/sched[slot512]::test_brq_sched.test_abort``
   * - M19
     - brq_snap
     - datapath
     - killed
     - ``top[jobs]::test_spans.span_across_epoch_and_ring_wrap``
   * - M20
     - brq_regs
     - datapath
     - killed
     - ``top[registers]::test_regs.read_write_fields``
   * - M21
     - brq_regs
     - datapath
     - killed
     - ``top[registers]::test_regs.configuration_locked_while_enabled``
   * - M22
     - brq_sched
     - datapath
     - equivalent
     - miter proof of ``brq_sched``
   * - M23
     - brq_fold
     - datapath
     - killed
     - ``top[jobs]::test_jobs.jobs_back_to_back``
   * - M24
     - brq_snap
     - datapath
     - killed
     - ``top[jobs]::test_spans.span_across_epoch_and_ring_wrap``
   * - M25
     - brq_fft
     - datapath
     - equivalent
     - eqy proof of ``brq_fft_norm``
   * - M26
     - brq_sched
     - datapath
     - killed
     - ``unit/sched[slot512]::test_brq_sched.test_abort``
   * - M27
     - brq_regs
     - datapath
     - equivalent
     - checker proof of ``brq_regs_ctx``
   * - M28
     - brq_snap
     - datapath
     - killed
     - ``top[jobs]::test_spans.span_across_epoch_and_ring_wrap``
   * - M29
     - brq_sched
     - datapath
     - equivalent
     - checker proof of ``brq_sched_arb``
   * - M30
     - brq_det
     - datapath
     - killed
     - ``top[jobs]::test_jobs.jobs_back_to_back``
   * - M31
     - brq_sched
     - control
     - killed
     - ``unit/sched[slot512]::test_brq_sched_results.test_result_error_before_last_burst``
   * - M32
     - brq_sched
     - control
     - killed
     - ``unit/sched[slot512]::test_brq_sched.test_abort``
   * - M42
     - brq_cd
     - control
     - killed
     - ``unit/cd[slots]::test_brq_cd_slots.test_kill_sweep_over_handoff``
   * - M44
     - brq_cd
     - control
     - killed
     - ``unit/cd::test_brq_cd_kill.test_kill_of_queued_read_keeps_read_order``
   * - M45
     - brq_cd
     - datapath
     - killed
     - ``unit/cd::test_brq_cd_kill.test_kill_of_other_job_at_read_pop``

Not yet tested
--------------

* line, branch and cover-point coverage (no coverage run yet)
* the share bound of the quota unit by a formal proof (see `Formal`_)
* by a formal proof, the record bound of a job that ends by a kill, and the path from
  the fetch to the grant of a context's cells (see `Two contexts`_)

Defects found by these tests
----------------------------

Each was fixed at its cause, and its test stays in the suite.

* cd read the banks in cycles 98 to 513 of a scan slot, counted from ``scan_first``,
  instead of 96 to 511, so its last two reads fell in cycles 0 and 1 of the next slot
  (every cd unit case). The results were bit-identical to the model. The scan is now
  issued two cycles ahead of the bank ports.

* An abort that reached the scheduler while the kill of another job waited could
  lose to a result hand-off in the next cycles, so the job completed
  (``test_abort_around_commit``, sched unit). The hand-off now waits for a pending
  abort of its context.
* The record writer kept taking result words after the job's last one while it
  finished a result block, and so swallowed the next job's summary word
  (``test_brq_sched_drain``, sched unit).
* A bus error on one record write ended every other job of the context without a
  record, a descriptor being fetched at the time included, even when the context was
  enabled again before that fetch ended (``test_record_error_with_jobs_behind``, sched
  unit). Only the failed job now goes without a record.
* An abort marked the next job dead a few cycles before its kill, and in between the
  launch queue discarded that job's folded block without a fold error
  (``abort_with_results_outstanding``, top, fold checker ``a_discard_err``).
* A block on a new spectrum waited until its entry was valid, about two slots after
  its fill, instead of taking the slot after the fill
  (``fill_then_block_on_its_entry``, top).
* With two detection result buffers, one-block jobs used about one slot in three,
  fairness windows lost about 6 % of the slots, and the one-block search rate was
  476 cell-ms per ms (``search_rate_one_block_jobs``, ``fairness_windows``, top).
  Detection now holds eight finished jobs.

Known issues
------------

The model test of the implementation loss passes since the accumulation shift rounds
to nearest. ``dv/known_failures.txt`` lists ``fairness_windows``,
``fairness_light_context_first``, ``fairness_start_up``,
``fairness_start_up_five_contexts`` and three cases of ``test_start_up_fairness.py``
(see `Start-up debt`_), and ``test_implementation_loss_many_blocks`` and ``implementation_loss_many_blocks``, whose
reported noise mean is too coarse for 0.5 dB once 5 to 10 blocks leave it at 4 to 8. The
four grids of ``test_rate_grids`` are listed because their CD scan rate is below 3.

Weaknesses of the RTL:

* A failed job's other folded blocks are dropped by a kill of that job, which the fold
  checker allows. ``span_refused_behind_folded_block`` reaches this path at the top
  only by moving one read out of the window, because no port sequence refuses the
  span of an accepted job.
* The scheduler's per-job table of eight jobs per context is held in flip-flops
  (about 8,450 bits over the eight contexts), not in a RAM behind ``brq_ram_sp``.
* No coverage run has been made yet.
* The code NCO is exact only for rate words within 8 % of nominal, which validation
  enforces (cause COUNT, ``test_rate_bounds`` in the sched unit and
  ``rate_words_at_range_ends`` at the top).
