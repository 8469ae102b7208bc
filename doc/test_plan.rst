Braemar-ACQ test plan
=====================

The engine is verified against one fixed-point Python model written from
``doc/interface.rst`` (``dv/model/brq_model``). Top-level cocotb tests drive the ports
with bus models, run the same stimulus through the model and compare every record and
result word bit for bit. Only ``brq_fft``, ``brq_ncacc`` and ``brq_sched`` get
testbenches of their own. Two independent references stand beside the model: a NumPy
and SciPy floating-point correlation (``dv/model/brq_float.py``) for the
implementation loss, and a brute-force collective search for the CD build, which is
not written yet.

Every random choice comes from a seed derived from a readable name (a SHA-256 of the
name), so a failing case is rerun by its name alone. Inputs that the project writes
itself are in ``dv/tests/cases/``.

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
     - no test yet
     - ``make test``
   * - implementation loss
     - PNR within 0.5 dB of the float reference in at least 95 % of snapshots
     - ``test_implementation_loss`` (model), ``implementation_loss`` (top)
     - ``make test`` for the top; the model test runs under
       ``python3 -m pytest dv/model/tests``
   * - fairness
     - every context within one slot of its weighted share over every 256-slot
       window, all contexts backlogged
     - no test yet, and the formal share bound for two contexts
     - ``make test``, ``make formal``
   * - abort
     - no slot of an aborted job starts more than 1,024 cycles after the abort, and
       other contexts' grids are bit-identical to a run without it
     - no test yet
     - ``make test``
   * - CD scan
     - at least three satellite-candidate evaluations per cycle at K = 2, 5 and 16
     - no test yet
     - ``make test``
   * - grids and records
     - bit-identical to the model
     - every job test in ``dv/top/test_jobs.py`` and ``implementation_loss``
     - ``make test``
   * - coverage
     - 90 % of RTL lines and branches, and every cover point below
     - coverage run of the test suite
     - ``make coverage``
   * - mutants
     - 30 drawn one-line faults killed, at most two waived with a reason
     - ``dv/mutants/run.py`` over ``dv/mutants/mutants.tsv``
     - ``make mutants``
   * - timing
     - 600 MHz with no negative setup or hold slack at the slow and fast corners
     - routed design
     - ``make pnr``

Features
--------

Model tests check the rules of the specification on the model alone. They do not
cover the RTL, and a feature whose only test is a model test is listed as such.

.. list-table::
   :header-rows: 1

   * - feature (specification section)
     - tests
   * - reset values, SLVERR on unmapped addresses, read-only writes (Registers)
     - ``reset_values``, ``unmapped_and_read_only``, ``read_write_fields`` in
       ``dv/top/test_regs.py``
   * - configuration ranges and the CFG lock (Context registers)
     - ``configuration_ranges``, ``configuration_locked_while_enabled`` in
       ``dv/top/test_regs.py``
   * - refusal of an enable on an overlapping region (Enabling)
     - ``region_overlap_on_enable`` in ``dv/top/test_regs.py``
   * - W1C against a hardware set, clear against an increment, interrupt line
     - ``interrupt_status_and_counters``, ``read_and_write_together`` in
       ``dv/top/test_regs.py``
   * - mark alignment, stamps, early and late marks (Capture)
     - ``marks_early_and_late`` in ``dv/top/test_capture.py``; model:
       ``test_capture_waits_for_mark_and_stamps``, ``test_early_mark_ends_millisecond``,
       ``test_late_mark_costs_two_slips`` in ``dv/model/tests/test_engine.py``
   * - count mode, stop and restart (Capture)
     - ``count_mode``, ``stop_and_restart`` in ``dv/top/test_capture.py``
   * - pinning and overflow (Capture)
     - ``overflow_at_pinned_window`` in ``dv/top/test_capture.py``
   * - code load, refusal in use, reload at the same rate, bus error, busy
       refusal (Code image)
     - ``reload_refused_in_use_then_same_rate``, ``load_bus_error_and_busy`` in
       ``dv/top/test_codes.py``; a descriptor accepted in the two cycles before the
       in-use check has no test yet
   * - validation causes and their order (Validation)
     - ``reject_causes``, ``capture_restart_over_named_epoch`` in
       ``dv/top/test_rejects.py``; model: ``test_validation_causes``,
       ``test_validation_order_first_failure_wins``, ``test_capture_and_sign_causes``,
       ``test_window_wraps_epoch_space`` in ``dv/model/tests/test_engine.py``
   * - wipe-off, fold, transforms, spectrum, normalization (Fixed-point processing)
     - ``one_job_end_to_end``, ``jobs_back_to_back`` in ``dv/top/test_jobs.py``;
       ``test_random_blocks``, ``test_patterns``, ``test_mixed_slots``,
       ``test_accuracy`` in ``dv/unit/fft/test_brq_fft.py``; model:
       ``dv/model/tests/test_arithmetic.py``
   * - sign wipe-off (Fold)
     - ``sign_wipe_off`` in ``dv/top/test_jobs.py``
   * - rate words shared by cells, several satellites (Jobs)
     - ``many_satellites_one_rate`` in ``dv/top/test_jobs.py``
   * - accumulation, slide and saturation (Noncoherent accumulation)
     - ``span_across_ring_end`` in ``dv/top/test_jobs.py``; model:
       ``test_slide_rounding_and_wrap``, ``test_accumulate_moves_phase_and_saturates``
   * - detection and refinement (Detection)
     - model only: ``dv/model/tests/test_detection.py``; RTL through the job tests
       above, which compare every result word
   * - records, result blocks, record-slot reservation (Jobs, Records)
     - job tests above for completed records, ``reject_causes`` for rejected ones,
       ``two_record_slots_slow_host`` in ``dv/top/test_records.py`` for a full record
       ring, ``result_write_error`` for a failed record (RESULT); a failed record
       (SPAN) and aborted records have no test yet
   * - abort and drain (Abort and drain)
     - no test yet
   * - quotas and weighted deficit round robin (Arbitration)
     - no test yet
   * - spectrum reservation in acceptance order, pending entries, fills (Arbitration)
     - no test yet
   * - bus errors on each transfer kind (Errors)
     - ``descriptor_fetch_error``, ``result_write_error``, ``record_write_error`` in
       ``dv/top/test_bus_errors.py``, ``load_bus_error_and_busy`` in
       ``dv/top/test_codes.py``; geometry fetch has no test yet
   * - backpressure on every AXI channel and the sample stream
     - ``every_channel_stalled`` in ``dv/top/test_backpressure.py``
   * - AXI master burst rules (AXI master)
     - checked on every transfer by the memory model in ``dv/top/axi_memory.py``
   * - collective detection (CD build)
     - no test yet

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - a span crossing the ring end
     - ``span_across_ring_end`` in ``dv/top/test_jobs.py``
   * - drift sliding the phase index across the 2,047-to-0 wrap
     - ``span_across_ring_end`` in ``dv/top/test_jobs.py``; model:
       ``test_drift_slide_moves_peak_across_wrap``
   * - an abort while a context's blocks are inside the FFT
     - no test yet
   * - a CD candidate whose predicted phase wraps modulo the code period
     - no test yet
   * - a reload of a code that is in use
     - ``reload_refused_in_use_then_same_rate`` in ``dv/top/test_codes.py``
   * - reset in mid-traffic, and an access in the first cycle after reset
     - ``reset_in_mid_traffic``, ``access_in_first_cycle`` in ``dv/top/test_reset.py``;
       ``test_reset`` in ``dv/unit/fft/test_brq_fft.py``
   * - a record ring of two entries with a slow host
     - ``two_record_slots_slow_host`` in ``dv/top/test_records.py``

Cover points
------------

Each point is counted by the coverage run and must be hit at least once.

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

Mutants
-------

``dv/mutants/draw.py`` draws 30 one-line faults once, with ``shuf`` over the candidate
lines of the unit files and a random source expanded from a fixed seed name. The top
level, constant tables and macro models are left out. Half the faults are in control
logic (state machines, handshakes, counters, conditions) and half in the datapath.
Each line's fault comes from a fixed list of operators: invert a condition, swap
``==`` and ``!=``, change a constant by one, replace ``&&`` with ``||``, swap ``<``
and ``<=``, drop a term, swap ``+`` and ``-``, and swap ``&`` and ``|``. The table
``dv/mutants/mutants.tsv`` gives each fault's unit, line, old and new text, class and
the test expected to catch it.

``dv/mutants/run.py`` applies one fault to a copy of the tree in the build folder and
runs its test there through ``dv/run_tests.py``, with no known failures. A test is
named as a suite folder and a filter on test names (``dv/top::test_regs\.``), and
``dv/mutants/tests.json`` gives the test of each unit. A failed test case is a kill,
including a failure from the testbench's cycle watchdog or from an assertion that the
simulator reports. A build error, a run with no test case and a time-out are not kills.
``--baseline`` first runs each named test on the unchanged tree, where it must pass.

Known issues
------------

* ``test_implementation_loss`` (model) fails: 37 of 40 snapshots are within 0.5 dB
  (92.5 % against 95 %). The model's PNR is higher than the float PNR in every miss.
  The alignment ``c = p >> (A - 2E)`` truncates, which lowers the noise mean by about
  half a unit per block, and the mean is only 6 to 12 units in the cells that miss.
  The transform arithmetic alone stays within 0.28 dB on the same snapshots.
* ``implementation_loss`` (top) has not run, because the top level is not complete.
