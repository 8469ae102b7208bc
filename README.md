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
make lint    # Verilator -Wall and slang on every unit and on both builds of the top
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
| grants per 256-slot window, 8 contexts, random weights | every window holds exactly each quota | within one slot of the weighted share | `make test` (`dv/unit/sched`, `test_fairness`) |
| last slot of an aborted job after the abort | 0 cycles | at most 1,024 cycles | `make test` (`dv/unit/sched`, `test_abort`) |
| abort write to aborted record, beside a running context | 1,346 cycles, other context bit-identical | other grids bit-identical | `make test` (`abort_beside_running_context`) |
| synthesis of the base build, ASAP7 slow corner | 438,063 cells, 305 macros, 243,197 um2, worst slack +3 ps by the layout estimate | 600 MHz | `make synth` |
| mutants, 30 drawn one-line faults | 25 killed by their tests, 5 proved equivalent, none waived | all killed or proved, at most two waived | `make mutants` |
| search rate, all contexts backlogged | not measured yet | at least 1,000 cell-ms per ms | none yet |
| collective detection rate | not built | at least 3 evaluations per cycle | none yet |

## Known issues

- With one-block jobs the two detection result buffers allow only about two jobs per
  chain latency (about four slots), so such jobs leave most slots idle and their
  weights do not show. `weights_one_block_jobs` in `dv/top/test_contexts.py` fails
  for this reason and is listed in `dv/known_failures.txt`. Jobs of many blocks are
  not affected (`weights_many_block_jobs` measures exactly 3:1).
- The collective detection unit is not built. The CD build elaborates and lints, and
  runs a CD job as an ordinary search.
- Netlist timing without layout buffering misses 600 MHz in several units, mostly on
  high-fanout nets into RAM macro address pins (worst -742 ps on the spectrum cache
  address). The layout estimate of `make synth` meets the clock; place and route has
  not been run.
- The stock open flow counts the 16 kbit twiddle tables as memories and refuses them,
  so layout must start from the synthesized netlist.
- The code NCO is exact only for rate words within 8 % of nominal; validation rejects
  others with cause COUNT.
- Line and branch coverage, the formal proofs and place and route are not run yet.

