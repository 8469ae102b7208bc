# Braemar-ACQ

Braemar-ACQ is an assisted GNSS acquisition engine in Verilog-2005. It captures a
128 ms snapshot of 2-bit complex samples and searches it by parallel code search:
carrier wipe-off and coherent fold on 16 lanes, 2,048-point forward and inverse
transforms around a conjugate code-spectrum multiply, 24-bit noncoherent
accumulation in 32 cells, and peak detection with three-point refinement. Eight job
contexts share the chain under weighted deficit round robin, each with its own
region of accumulator cells and its own window of snapshot epochs.

```
 s_axis --> snap --> fold --+--> fft: fwd, x conj(C), normalize, inv --> ncacc --> det --+
                            |        ^ spectrum cache                                     |
            code (NCO) -----+--------+                                                    v
 s_axil <-> regs                   sched: fetch, validate, arbitrate, launch, records <---+
 m_axi  <-> axim                   descriptors, code images, results, records
 irq    <-- regs
```

The specification is `doc/interface.rst` (ports, registers, host memory formats and
the exact fixed-point arithmetic). `doc/microarchitecture.rst` gives the unit
interfaces and the slot and tag protocol, `doc/design_review.rst` the review findings
and `doc/test_plan.rst` the tests.

## Features

- Capture of the AXI4-Stream sample stream into a 1 Mbit ring with epoch stamps,
  mark alignment, count and continuous modes, window pins and overflow counting.
- Code loads over the AXI4 master, sign sequences, refusal of a load of a code in use.
- Spectrum cache of 32 entries with a reference count per entry, reserved one
  satellite at a time as its first slot is granted, fill slots and
  least-recently-released replacement.
- Carrier wipe-off with a 32-bit NCO, sign wipe-off and a coherent fold of 1 to 20 ms.
- Forward and inverse 2,048-point four-lane radix-2-squared transforms with block
  floating point and the spectrum multiply, one block per 512-cycle slot.
- Noncoherent accumulation with one exponent per job, saturation flag and drift slide.
- Detection of the four strongest peaks per satellite with code-phase and Doppler
  refinement and a threshold on the cell mean.
- Descriptor and record rings per context with up to eight jobs held from descriptor
  fetch to record, validation with rejected records, abort, drain and weighted
  arbitration over a 256-slot frame, with a result buffer promised at the grant of
  each job's last block.
- AXI4 master that accepts up to four read and four write bursts outstanding. The
  engine's clients keep at most one read burst each and two write bursts outstanding.
- Collective detection in the CD build (`CD_BUILD=1`): validation of the grid words with
  the scan length and scan-slot count, a geometry read per job, scan slots granted from
  the job's own share behind its last block, a polar rho-theta and clock-bias scan of the
  accumulator cells in four bank lanes with interpolation and per-satellite weights over
  the cell mean, coarse and fine candidate lists, and the collective result block as the
  job's commit point. The base build contains none of it and refuses CD jobs.

## Building and testing

```
make lint    # Verible format check, then Verilator -Wall and slang on every unit and both builds
make test    # model checks, then the cocotb suites on the simulator
make elab    # synthesis lint: no latch, combinational loop, undriven or multiply driven net
make mutants # the drawn RTL faults against their tests, and the equivalence proofs
make formal  # the formal proofs of the release queue, the spectrum cache and the arbiter
make synth   # synthesis of the base build with a timing report (not run in CI)
make synth-cd # the same for the CD build (not run in CI)
make pnr     # layout of every unit, equivalence of each routed netlist, netlist runs (not run in CI)
make gates   # the synthesized base netlist in the simulator (make gates-cd for the CD build)
```

Both builds are far past 40,000 cells, so `make pnr` lays out every unit on its own at
full size, from one flow configuration (`syn/layout/config.mk`) and the constraints of
synthesis (`syn/brq.sdc`): the ten units of the base build, and `brq_regs` and
`brq_sched` again with `CD_BUILD=1` for the CD build, twelve layouts in all. Each must
have every net routed, no DRC violation and no negative setup or hold slack at the slow
and fast corners, and its routed netlist must be proved equal to its RTL. The
synthesized netlists of `make synth` and `make synth-cd` then run one top-level job
test and a reset from unknown state (`make gates`, `make gates-cd`). `make pnr` needs the
Python packages that `.ci/run` installs, OpenROAD-flow-scripts in `$FLOW_HOME` and about
25 GB of disk. A full run took 70 minutes on eight cores shared with other work.

The test command is `make test`. `.ci/run` installs the Python packages in a virtual
environment and runs `make ci`, which puts the model checks, lint, elab, every test
build, the formal proofs and the mutants in one pool of as many jobs as the machine has cores. The tools behind each step, with versions, are listed
in `tools/README.rst`.

| path | contents |
|---|---|
| `rtl/` | RTL, `brq_base.f` and `brq_cd.f` file lists, macro models, table generators in `rtl/gen/` |
| `dv/` | reference model, unit and top-level cocotb testbenches, bound checkers, mutation scripts |
| `doc/` | specification, microarchitecture, design review and test plan |
| `syn/` | timing constraints, layout configuration and final layout checks |
| `sw/` | register header |
| `tools/` | tool-specific make include, simulator driver and notes |

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| grids and records against the fixed-point model | bit-identical in every job test | bit-identical | `make test` (`dv/top`) |
| implementation loss, model against floating point | 40 of 40 snapshots within 0.5 dB | at least 95 % | `make test-model` |
| implementation loss, RTL against floating point | 40 of 40 snapshots within 0.5 dB | at least 95 % | `make test` (`implementation_loss`) |
| implementation loss with 5 or 10 noncoherent blocks, strong and weak satellites, model against floating point | 55 of 64 jobs within 0.5 dB (85.9 %), every miss 0.52 to 1.20 dB above floating point at a reported noise mean of 4 to 8 (fails) | at least 95 % | `make test-model` (`test_implementation_loss_many_blocks`) |
| the same, RTL against the model and floating point, six jobs | result words equal to the model; 5 of 6 within 0.5 dB (fails) | at least 95 % | `make test` (`implementation_loss_many_blocks`) |
| search rate, 8 contexts backlogged, 1 ms spans, mixed searches, host memory at 200 cycles | 1,142.6 cell-ms per ms (97.5 % block slots, fill share 2.5 %) | at least 1,000 cell-ms per ms | `make test` (`search_rate_one_ms`) |
| search rate, one-block jobs of one satellite, host memory at 200 cycles | 1,171.9 cell-ms per ms (every slot a block) | at least 1,000 cell-ms per ms | `make test` (`search_rate_one_block_jobs`) |
| grants per 256-slot window, sched unit, random weights and one-block jobs at 3:1 and 32:1 | every window holds exactly each quota | within one slot of the weighted share | `make test` (`dv/unit/sched`, `test_fairness`, `test_one_block_jobs_weighted`) |
| 256-slot windows at the launch port, host memory at 200 cycles | one-block jobs at 3:1: worst 0, at 32:1: worst 0.76; three 10-satellite contexts beside a one-satellite context: worst 0; a disabled and a draining context finishing their jobs: 88 windows, worst 0.60; a CD context beside one-block jobs at 1:1 and 3:1: 17 windows each, worst 0; eight contexts at random weights with mixed jobs: worst 1.47 in the windows that start during the start-up repayment (fails); weights 1 and 10 with the light context first: worst 1.27 (fails); eight contexts at weights 13, 3, 8, 8, 2, 8, 32 and 1 counted from the first busy slot, six starts: worst 2.31 with context 3 rung first (25 slots against a share of 27.31 from slot 2), 1.63 with context 6 or 7 first (context 0 with 46 slots against 44.37) (fails); contexts 2 to 6 at weights 13, 16, 21, 13 and 13, six starts: worst 1.79 with context 2, 5 or 6 rung first (42 slots against 43.79 from slot 2) (fails) | within one slot of the weighted share | `make test` (`fairness_two_contexts_three_to_one`, `fairness_two_contexts_thirty_two_to_one`, `fairness_many_satellite_jobs`, `fairness_disable_and_drain`, `cd_fairness_one_to_one`, `cd_fairness_three_to_one`, `fairness_windows`, `fairness_light_context_first`, `fairness_start_up`, `fairness_start_up_five_contexts`) |
| 256-slot windows in the first 64 slots under the deficit rule, every order of the first descriptor reads at 200 to 400 cycles apart | eight contexts at weights 13, 3, 8, 8, 2, 8, 32 and 1: worst 3.31, context 2 read first with 24 slots against 27.31 from slot 3, and windows up to slot 161 still 1.63 off; contexts 2 to 6 at weights 13, 16, 21, 13 and 13: worst 2.79, context 5 read first with 41 slots against 43.79 from slot 3 (both fail) | within one slot of the weighted share | `make test-model` (`test_start_up_fairness.py`) |
| records of two contexts of one-block jobs at weights 3:1 | 22:8 (2.75) | weights show | `make test` (`weights_one_block_jobs`) |
| last slot of an aborted job after the abort | 0 cycles (sched unit, also with eight jobs held); at the top the last slot starts before the abort | at most 1,024 cycles | `make test` (`test_abort`, `test_abort_eight_jobs`, `abort_in_long_fold`) |
| other contexts' grids after an abort | bit-identical, also beside a 20 ms fold and beside CD scans | bit-identical | `make test` (`abort_beside_running_context`, `long_and_short_contexts`, `abort_during_scan`) |
| records per accepted job, random soak of 8 contexts with aborts and bus errors | exactly one each, seeds 1 to 3 | exactly one, within a bound | `make test` (`random_soak`) |
| records after a record write bus error | the jobs behind it and a descriptor being fetched each get exactly one record, in ring order from the failed slot, also when the context is enabled again meanwhile | exactly one, within a bound | `make test` (`test_record_error_with_jobs_behind`, `record_write_error_with_jobs_behind`, `record_write_error_during_fetch`, `record_write_error_then_enabled`) |
| a geometry bus error at each cycle from 8 before to 4 after a slot decision | one failed record for the job, the next job and another context's job equal to the model, no spectrum released twice | exactly one record, bit-identical grids | `make test` (`geometry_error_around_decision`, `test_cd_geometry_error_at_decision`, `test_cd_geometry_error_at_load`) |
| collective results across scan-slot changes and kills | equal to the model with two contexts scanning at once from other bank lanes, with pairs cut by a budget end, and with kills swept over the end of a scan slot and over the hand-off | bit-identical | `make test` (`dv/unit/cd`, `test_brq_cd_slots`, `test_brq_cd_slot_change`; `cd_scans_of_two_contexts_in_different_lanes`, `cd_first_cells_in_other_lanes`, `abort_at_slot_change_spares_next_context`, `abort_swept_over_first_collective_write`) |
| collective detection rate at the top, bias step 7, counted over the scan slots' cycles | 3.05, 4.01, 4.81 and 6.41 evaluations per cycle at K = 2, 5, 9 and 16 (21, 40, 60 and 80 scan slots) | at least 3 evaluations per cycle | `make test` (`cd_rate_by_satellite_count`) |
| collective detection rate, cd unit bench, bias step 7 | 3.11, 3.98, 4.82 and 6.45 evaluations per slot cycle at K = 2, 5, 9 and 16 | at least 3 evaluations per cycle | `make test` (`dv/unit/cd`, `test_rate`) |
| collective detection rate, cd unit bench, grids of a few thousand candidates | 2.54 (K = 2, 8 x 16 x 24, 5 scan slots), 1.41 (K = 2, 64 x 8 x 4, 6 slots), 0.61 (K = 2, 256 x 1 x 2, 25 slots) and 2.07 (K = 9, 256 x 1 x 2, 33 slots) evaluations per slot cycle (fails) | at least 3 evaluations per cycle | `make test` (`dv/unit/cd`, `test_rate_grids`) |
| collective detection, fixed-point model against the float search | 28 of 32 scenes agree by the rule of the test plan; at the top the engine's best candidate equals the float best | agreement rule | `make test-model` (`test_cd.py`), `make test` (`cd_job_against_model_and_float`) |
| synthesis of the base build, ASAP7 slow corner | 507,547 cells, worst slack +5.7 ps by the layout estimate, +45.8 ps in netlist timing before buffering (no failing endpoint; worst path in a forward transform twiddle multiply) | 600 MHz | `make synth` |
| synthesis of the CD build, ASAP7 slow corner | 655,638 cells, +6.6 ps by the layout estimate, +17.2 ps in netlist timing before buffering (no failing endpoint; worst path in cd's job table) | 600 MHz | `make synth-cd` |
| layout of every unit alone at full size, ASAP7, worst setup and hold slack at the slow (WC) and fast (BC) corners | brq_regs setup +448.7 WC / +528.5 BC, hold +27.5 / +18.0 ps; brq_regs CD +393.7 / +502.1, +41.3 / +16.4; brq_snap +109.4 / +430.0, +37.8 / +6.2; brq_code +53.7 / +414.0, +45.6 / +9.8; brq_fold +134.7 / +389.6, +30.2 / +2.1; brq_fft +298.0 / +774.7, +26.4 / +1.8; brq_ncacc +284.9 / +729.8, +38.5 / +7.0; brq_det +410.9 / +784.5, +31.3 / +5.6; brq_sched +60.9 / +361.7, +47.5 / +2.6; brq_sched CD +74.0 / +354.7, +53.5 / +9.3; brq_axim +369.0 / +497.1, +22.3 / +17.0; brq_cd +61.0 / +657.2, +5.8 / +2.5; every layout with every net routed, no DRC violation and its routed netlist proved equal to its RTL | no negative slack, 600 MHz, every net routed, no DRC violation, routed netlist equal to RTL | `make pnr` (`make pnr-sched` and `make pnr-cd` for the last hold setting of those two) |
| synthesized top netlists in the simulator | base and CD netlists each pass one job test (`span_across_ring_end`, `cd_phase_wraps`) and leave reset from unknown state with all 23 control outputs known | one test passes, control outputs known after reset | `make pnr` (`make gates`, `make gates-cd`) |
| netlist timing of units alone | brq_sched +82.4, brq_sched_check +285.9, brq_cd +12.1 (the kill input into the job table, see known issues), brq_code +263.3, brq_snap +226.6, brq_fft +136.3, brq_regs +198.9, brq_axim +242.2, brq_ncacc +87.6, brq_fold +88.4, brq_det +196.9 ps | 600 MHz | `make synth-unit UNIT=...` |
| mutants, 39 one-line faults (30 drawn, 6 drawn in brq_cd, 3 chosen by hand on cd's kill strike) | 33 killed by their tests, 6 proved equivalent (M01, M22, M25, M27, M29, M40), none waived (`dv/mutants/results.tsv`) | all killed or proved, at most two waived | `make mutants` |
| formal proofs | twelve proofs pass: spectrum cache ownership at 4 and 8 entries, least-recently-released choice at 8 entries, the arbiter's 256-decision quota for any two contexts, and for two contexts validation keeping every accepted cell in its region and the grant unit tagging blocks only with cells of their context's region (unbounded); cache answers (24 cycles), release queue with held releases (18 cycles, reduced widths), span checks of accepted descriptors in their own window (45 cycles), one record per job in ring order (24 and 34 cycles) and the record writer's 59-cycle wait (90 cycles) (bounded) | every proof passes | `make formal` |

## Known issues

- Netlist timing before layout buffering meets 600 MHz in both builds with small margins
  (+45.8 ps base, +17.2 ps CD). The top is synthesized flat, and with many paths within
  about 100 ps of the clock a change in one unit moves the netlist timing of others by up
  to about 200 ps, often through a net of large load such as `rst_n` that is not buffered
  before layout. The figures hold for this RTL only. Synthesized alone, `brq_cd` has
  +12.1 ps, where it had +13.0 ps before the scan's position registers left the reset
  block. Its worst path, from the kill input into the job table, did not change and moved
  with the netlist. The requirements allow the layout unit by unit past 40,000 cells, and
  every unit laid out alone meets the clock at both corners (`make pnr`), but the whole
  top has not been laid out, so the port delays of each unit are against an ideal clock
  and every input of a large unit carries hold buffers.
- The fairness target holds in every counted window of the two-context, many-satellite,
  disable-and-drain and CD cases, but not in windows that begin while a start-up debt is
  repaid. Contexts become grantable one at a time at start-up, and a context that wins
  while the others wait for their first descriptors pays the whole quota sum for one
  slot. The windows that begin during the repayment are not bound to the quota. Under the
  deficit rule the worst such window lies 3.31 slots from the share for eight contexts at
  weights 13, 3, 8, 8, 2, 8, 32 and 1 (context 2 read first and granted the first three
  decisions alone, 24 slots against 27.31 from slot 3), and 2.79 for contexts 2 to 6 at
  weights 13, 16, 21, 13 and 13 (context 5 read first, 41 against 43.79). Windows up to
  slot 161 can still be 1.63 off when context 7 is read first. These figures come from
  the model sweep of `make test-model` (`test_start_up_fairness.py`). At the ports
  `make test` measures 2.31 in `fairness_start_up` with context 3 rung first (25 slots
  against 27.31 from slot 2), 1.79 in `fairness_start_up_five_contexts`, 1.47 in
  `fairness_windows` and 1.27 in `fairness_light_context_first`. The test plan (Start-up
  debt) gives the arithmetic, and every case is listed in `dv/known_failures.txt`. A rule
  that gives such slots away without a debt breaks the windows that contain them instead.
- Implementation loss misses 0.5 dB in 9 of 64 jobs of 5 or 10 noncoherent blocks
  (`test_implementation_loss_many_blocks`, 85.9 %, and 1 of 6 at the top). With such block
  counts the job exponent leaves the noise floor in the lowest bits of the accumulator,
  and the reported mean (cell sum >> 11) drops up to one unit below the exact mean, so
  the engine's peak-to-noise ratio lies 0.52 to 1.20 dB above floating point. The
  specification's arithmetic is unchanged.
- The collective detection rate misses 3 evaluations per cycle on grids where a scan
  bearing has fewer pairs than the 32-cycle bearing minimum (NRHO NBIAS Q / 2 below 32,
  for example a short bias range with many bearings), and on scans of a few slots, where
  the 64-cycle gap and the last partial slot weigh (`test_rate_grids`, 0.61 to 2.54).
- The two-context proofs do not cover the record bound of a job that ends by an abort, a
  refused span or a geometry failure, the path from the fetch into a context's store
  area, or the CD build's paths. The record proofs are bounded (24 and 34 cycles), and the
  writer's bound assumes instant memory, one satellite per job and no write errors. The
  test plan (Formal, Two contexts) lists every assumption.
- The scheduler's per-job table (eight jobs per context, about 8,450 bits over the
  eight contexts) and `brq_sched_cd`'s grid words (about 3,000 flip-flops) are held in
  flip-flops rather than a RAM behind `brq_ram_sp`.
- The span-failure test with a block of the same job folded refuses the span by forcing
  the epoch of one ring read inside the top, because no port sequence can refuse the span
  of an accepted job.
- The release queue proof is bounded (18 cycles) at reduced widths, and its assumption of
  at most three releases between two launches is not derived from the scheduler. The
  quota computation has no proof.
- The code NCO is exact only for rate words within 8 % of nominal, and validation
  rejects others with cause COUNT.
- `.ci/run` does not meet the 60-minute aim on two cores. The last run on a clean clone
  with eight cores, shared with two other simulation runs, took 85 minutes of wall time
  (216 tests passed, every known failure matched, formal 12 of 12, mutants 33 killed and
  6 proved), of which the formal proofs took about 30 minutes in the same pool. The two
  six-start fairness builds take about 2,800 CPU seconds each. Two cores would need well
  over two hours. A run on a two-core machine has not been made.
- Two margins rest on timing that no test or checker isolates. cd writes the means of a
  job that waits for a scan state into that state's weight rows while the running job
  still holds it, which is safe only because the scheduler grants the next job's blocks
  after the running job's last scan slot. Validation does not cancel the product step of
  N and S at a new allocation, which is safe only because a fetch leaves at least five
  cycles after word 0 and after its end. The replay of a pair cut by a budget end has no
  checker assertion of its own.
- Four timing repairs rest on an argument that no test or proof reaches. The transform
  pairs after the first take their phase from the slot count alone, which differs from
  the exact phase only in the cycle after a start that breaks the 512-cycle grid, and
  starts keep that grid after the first. The grant unit kills with the cursor's job
  number of the cycle that chooses the kill, which differs from the next cycle's only if
  the job slot is allocated again in that cycle, where the cursor is stale and is
  overwritten at the hand-over before any use. cd's scan clears its projection pipeline
  at each scan slot's start in place of an epoch check of every word, which drops the same
  words only because starts lie at least 512 cycles apart. The writer takes cd's result
  only while the hand-off names the job it decoded a cycle before, which never delays a
  take only because cd sets the job two cycles before it offers the result.
- Each unit is laid out with the port delays of `syn/brq.sdc` against the ideal clock,
  while its clock tree adds 200 to 450 ps of insertion delay, so every input path of a
  large unit carries hold buffers. The brq_sched layout with `CD_BUILD=1` keeps the least
  setup margin (+32.9 ps), and the hold margin at the fast corner is smallest in brq_fft
  (+1.8 ps). The results of a layout are repeatable for the same netlist, but a change to
  a unit's RTL can move them by tens of picoseconds.
- code and ncacc leave reset a cycle after `rst_n`, so after a reset of a single cycle
  code runs one more cycle with its outputs held low. Their checkers assert that no
  request arrives and no output is raised in that cycle, in every test, but no test drives
  a reset of a single cycle, so the second rule has not been exercised.
- Line and branch coverage is not run yet.
