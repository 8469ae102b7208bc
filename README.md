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
- Spectrum cache of 32 entries with all-or-nothing reservation in acceptance order,
  fill slots and least-recently-released replacement.
- Carrier wipe-off with a 32-bit NCO, sign wipe-off and a coherent fold of 1 to 20 ms.
- Forward and inverse 2,048-point four-lane radix-2-squared transforms with block
  floating point and the spectrum multiply, one block per 512-cycle slot.
- Noncoherent accumulation with one exponent per job, saturation flag and drift slide.
- Detection of the four strongest peaks per satellite with code-phase and Doppler
  refinement and a threshold on the cell mean.
- Descriptor and record rings per context, validation with rejected records, abort,
  drain and weighted arbitration over a 256-slot frame.

The collective detection build (`CD_BUILD=1`) elaborates and lints, but holds no
collective detection unit yet: a CD job runs as an ordinary search.

## Building and testing

```
make lint    # Verible format check, then Verilator -Wall and slang on every unit and both builds
make test    # model checks, then the cocotb suites on the simulator
make elab    # synthesis lint: no latch, combinational loop, undriven or multiply driven net
make mutants # the drawn RTL faults against their tests, and the equivalence proofs
make synth   # synthesis of the base build with a timing report (not run in CI)
```

The test command is `make test`. `.ci/run` installs the Python packages in a virtual
environment and runs lint, test, elab and mutants. The tools behind each step, with versions, are listed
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
| search rate, 8 contexts backlogged, 1 ms spans, mixed searches | 1,151 cell-ms per ms (98 % of the slot limit) | at least 1,000 cell-ms per ms | `make test` (`search_rate_one_ms`) |
| search rate, one-block jobs of one satellite | 1,171.9 cell-ms per ms (every slot) | at least 1,000 cell-ms per ms | `make test` (`search_rate_one_block_jobs`) |
| grants per 256-slot window, 8 contexts, random weights, sched unit | every window holds exactly each quota | within one slot of the weighted share | `make test` (`dv/unit/sched`, `test_fairness`) |
| 256-slot windows at the top, 8 contexts, random weights | 363 windows, none surely outside the share by more than one slot, worst 0.53 slots in the 24 windows counted exactly | within one slot of the weighted share | `make test` (`fairness_windows`) |
| last slot of an aborted job after the abort | 0 cycles (sched unit); at the top the last slot starts at least 266 cycles before the abort | at most 1,024 cycles | `make test` (`test_abort`, `abort_in_long_fold`) |
| other contexts' grids after an abort | bit-identical, also beside a 20 ms fold | bit-identical | `make test` (`abort_beside_running_context`, `long_and_short_contexts`) |
| records per accepted job, random soak of 8 contexts with aborts and bus errors | exactly one each, worst 46 % of the derived bound | exactly one, within a bound | `make test` (`random_soak`) |
| synthesis of the base build, ASAP7 slow corner | 475,445 cells, 308 macros, 248,797 um2, worst slack +18.5 ps by the layout estimate, -213 ps in netlist timing before buffering | 600 MHz | `make synth` |
| netlist timing of brq_code, brq_snap and brq_fft alone | +113, +115 and +4 ps | 600 MHz | `make synth-unit UNIT=...` |
| mutants, 30 drawn one-line faults | 25 killed by their tests, 5 proved equivalent, none waived | all killed or proved, at most two waived | `make mutants` |
| collective detection rate | not built | at least 3 evaluations per cycle | none yet |

## Known issues

- `weights_one_block_jobs` in `dv/top/test_contexts.py` fails and is listed in
  `dv/known_failures.txt`. A context holds at most two jobs from descriptor fetch to
  record, and a one-block job takes about five slots from fetch to record, so two
  contexts of one-block jobs are seldom backlogged and weights 3:1 give 12:11 records.
  Eight such contexts still fill every slot (`search_rate_one_block_jobs`).
- A job whose only slot left is its last block is granted even while detection has
  no free result buffer, and then holds the launch queue. With eight buffers this
  happens only when a result hand-off ends more than about 3,600 cycles after the
  launch decision, which needs a slow host.
- A failed job's folded blocks are discarded without a fold error, which the fold
  checker forbids. No test reaches this path yet.
- In the cycle after a release the spectrum cache does not yet see the released
  entries as oldest, so a cached spectrum can be evicted ahead of them.
- The collective detection unit is not built. The CD build elaborates and lints, and
  runs a CD job as an ordinary search.
- Netlist timing before layout buffering still misses 600 MHz in the full build
  (-213 ps, the fold buffer select fanning out to its RAM macros) and in brq_ncacc,
  brq_fold, brq_det and brq_sched alone (-172, -157, -36 and -35 ps). The layout
  estimate meets the clock, and place and route has not been run.
- The code NCO is exact only for rate words within 8 % of nominal, and validation
  rejects others with cause COUNT.
- Some shared widths are written as numbers rather than names from `rtl/brq_defs.vh`,
  and `rtl/brq_det_back.v` is past the split size of about 600 lines of logic.
- Line and branch coverage, the formal proofs and place and route are not run yet.
