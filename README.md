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
- AXI4 master with four read and four write bursts outstanding.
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
```

The test command is `make test`. `.ci/run` installs the Python packages in a virtual
environment and runs `make ci`, which puts the model checks, lint, elab, every test
build, the formal proofs and the mutants in one pool of as many jobs as the machine has cores. The tools behind each step, with versions, are listed
in `tools/README.rst`.

| path | contents |
|---|---|
| `rtl/` | RTL, `brq_base.f` and `brq_cd.f` file lists, macro models, table generators in `rtl/gen/` |
| `dv/` | reference model, unit and top-level cocotb testbenches, bound checkers, mutation scripts |
| `doc/` | specification, microarchitecture, design review and test plan |
| `syn/` | timing constraints |
| `sw/` | register header |
| `tools/` | tool-specific make include, simulator driver and notes |

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| grids and records against the fixed-point model | bit-identical in every job test | bit-identical | `make test` (`dv/top`) |
| implementation loss, model against floating point | 40 of 40 snapshots within 0.5 dB | at least 95 % | `make test-model` |
| implementation loss, RTL against floating point | 40 of 40 snapshots within 0.5 dB | at least 95 % | `make test` (`implementation_loss`) |
| search rate, 8 contexts backlogged, 1 ms spans, mixed searches, host memory at 200 cycles | 1,142.6 cell-ms per ms (97.5 % block slots, fill share 2.5 %) | at least 1,000 cell-ms per ms | `make test` (`search_rate_one_ms`) |
| search rate, one-block jobs of one satellite, host memory at 200 cycles | 1,171.9 cell-ms per ms (every slot a block) | at least 1,000 cell-ms per ms | `make test` (`search_rate_one_block_jobs`) |
| grants per 256-slot window, sched unit, random weights and one-block jobs at 3:1 and 32:1 | every window holds exactly each quota | within one slot of the weighted share | `make test` (`dv/unit/sched`, `test_fairness`, `test_one_block_jobs_weighted`) |
| 256-slot windows at the launch port, host memory at 200 cycles | one-block jobs at 3:1 and 32:1: 17 windows each, worst 0 and within one slot; three 10-satellite contexts beside a one-satellite context: 18 windows, worst 0; eight contexts at random weights with mixed jobs: 18 windows, worst 1.47 slots (fails) | within one slot of the weighted share | `make test` (`fairness_two_contexts_three_to_one`, `fairness_two_contexts_thirty_two_to_one`, `fairness_many_satellite_jobs`, `fairness_windows`) |
| records of two contexts of one-block jobs at weights 3:1 | 22:8 (2.75) | weights show | `make test` (`weights_one_block_jobs`) |
| last slot of an aborted job after the abort | 0 cycles (sched unit, also with eight jobs held); at the top the last slot starts before the abort | at most 1,024 cycles | `make test` (`test_abort`, `test_abort_eight_jobs`, `abort_in_long_fold`) |
| other contexts' grids after an abort | bit-identical, also beside a 20 ms fold | bit-identical | `make test` (`abort_beside_running_context`, `long_and_short_contexts`) |
| records per accepted job, random soak of 8 contexts with aborts and bus errors | exactly one each | exactly one, within a bound | `make test` (`random_soak`) |
| synthesis of the base build, ASAP7 slow corner | 493,541 cells, 308 macros, 251,265 um2, worst slack +14.8 ps by the layout estimate, -209.6 ps in netlist timing before buffering (scheduler grant state into the descriptor store RAM address) | 600 MHz | `make synth` |
| netlist timing of units alone | brq_code +77.3, brq_snap +114.9, brq_fft +53.4, brq_regs +34.6, brq_axim +262.2, brq_ncacc +27.0, brq_fold +86.1, brq_det +107.1, brq_cd -91.0 ps | 600 MHz | `make synth-unit UNIT=...` |
| mutants, 30 drawn one-line faults | 25 killed by their tests, 5 proved equivalent, none waived (`dv/mutants/results.tsv`) | all killed or proved, at most two waived | `make mutants` |
| collective detection rate, cd unit bench, bias step 7 | 3.11, 3.98, 4.82 and 6.45 evaluations per slot cycle at K = 2, 5, 9 and 16 | at least 3 evaluations per cycle | `make test` (`dv/unit/cd`, `test_rate`) |
| collective detection, fixed-point model against the float search | 28 of 32 scenes agree by the rule of the test plan | agreement rule | `make test-model` (`test_cd.py`) |

## Known issues

- The CD build does not yet connect `brq_cd` at the top, and the scheduler has no CD
  job flow (grid validation, scan slots, geometry reads, the collective hand-off). A
  CD job runs as an ordinary search. The top tests of the CD build (`test_cd.py`)
  fail for that reason and are listed in `dv/known_failures.txt`.
- After an abort the scheduler releases a satellite's spectrum entry while launched
  blocks of that satellite are still ahead of the multiply. Those blocks belong to
  the killed job and are dropped before accumulation, so no record or grid changes,
  but the cache checker's rule that every read is of a referenced entry fails in
  `random_soak` seeds 1 and 2 (listed in `dv/known_failures.txt`), and the entry can
  be replaced while the dropped block still reads it.
- Netlist timing before layout buffering misses 600 MHz in the full base build
  (-209.6 ps, scheduler grant state into the descriptor store RAM address) and in
  `brq_cd` alone (-91 ps after two attempts, the lane weight products whose weight
  registers synthesis merges and the kill input into the job table). The layout
  estimate meets the clock in both. The scheduler has not been timed alone since its
  rewrite, and place and route has not been run.
- The scheduler's per-job table (eight jobs per context, about 8,450 bits over the
  eight contexts) is held in flip-flops rather than a RAM behind `brq_ram_sp`.
- No top test reaches a span failure while a later block of the same job is folded.
  The fold drops such blocks by the kill of that job, which the fold checker allows.
- The code NCO is exact only for rate words within 8 % of nominal, and validation
  rejects others with cause COUNT.
- `fairness_windows` (eight contexts, random weights, mixed jobs, host memory at 200
  cycles) fails and is listed in `dv/known_failures.txt`: in 9 of 144 window counts a
  context is more than one slot from its share, worst 1.47 slots (52 slots against a
  share of 50.53). The two-context cases at 3:1 and 32:1 and the many-satellite case
  hold every window. `fairness_disable_and_drain` counts no window, because the
  stopped contexts' fetched jobs end within the first window, and is listed too.
- `.ci/run` took 39 minutes on eight cores with 210 minutes of CPU. The mutants recorded as
  equivalent are now judged by their proofs alone, the M22 proof takes about 6 minutes, the
  top testbench clock runs outside Python and no build needs more than about 14 minutes of
  CPU. That brings the work to about 130 minutes of CPU, which a longest-first schedule on
  two cores puts at 63 to 66 minutes, so the 60-minute aim is not met yet.
- Line and branch coverage and place and route are not run yet.
