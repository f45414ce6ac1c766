# Bracken-RSP

Bracken-RSP is a radar signal processor for contactless fall sensors. It sits
between the four ADC lanes of a 60 GHz FMCW front end and the sensor's CPU,
computes range profiles, removes static clutter, tracks and beamforms up to
eight occupants, keeps a 128-point micro-Doppler spectrogram per occupant and
releases a fall decision a fixed number of cycles after every 3.2 ms hop.

```
ADC lanes ──► ingest ──► range FFT ──► clutter ──► channel vectors ──┬──► beamformer ──► rings ──► STFT ──► features ──► events ──► m_axis_evt, irq
              timeline,   two lanes     background     hop power ──► tracker ──► track table ──┘                  │ centroids      └──► m_axis_spec
              window      per frame                                                  ▲                            │
s_apb ──► registers: shadow and active sets, status, counters                        └────────────────────────────┘
```

## Features

- Two builds from one RTL: large (2 TX x 4 RX, 512 samples, 256 range bins,
  8 track slots) and small (1 TX x 4 RX, 256 samples, 128 range bins, 2 track
  slots). Any other parameter set stops elaboration with a message.
- Ramp timeline that free-runs on the ramp spacing, re-centred by each
  accepted strobe, with missing, early, wrong-TX, cut-short and overrun ramps
  kept as gaps in their slow-time positions, and re-anchoring after a
  restarted sequence.
- Radix-2² single-path delay feedback FFTs with convergent rounding, a
  two-for-one real range FFT, exponential clutter filter (alpha 2^-4 to
  2^-10) and 56-bit hop power, with the background, channel vectors and hop
  power in one-port SRAM macros.
- Smallest-of CA-CFAR tracker with a minimum range, up to two angles per
  range peak, gated nearest association, birth and death counts, manual slots
  and held slots, and a bound on how long a slot may stay shadowed by a
  stronger occupant; per-slot generation numbers.
- Beamformer with centre-referenced steering and the TX1 phase correction by
  each slot's Doppler centroid.
- Block-floating-point STFT with each column scaled from its windowed
  samples and its input energy,
  features (energies, centroid, spread, 10% and 90% envelopes, swing) and a
  fall state machine with hysteresis and timers in hops.
- Channel-vector groups owned by their slow-time sample, and slots and ramp
  windows held while the clutter filter or the beamformer falls behind, so
  that below the minimum ramp spacing chirps become gaps and hops are
  released late, never with corrupted data and never waiting for good.
- APB4 registers with shadow sets applied at hop boundaries and reset values
  at the detection operating point, so that software that sets only the
  enables gets the measured detection figures. AXI4-Stream record and column
  streams drop whole items instead of stalling, at entry cycles that the
  specification gives. One interrupt.

## Measured results

The latency, accuracy, coverage, mutant, proof and run-time rows were
measured by `.ci/run` on commit `aa09643`, and the synthesis and gate-level
rows by `make synth-small`, `make synth-large`, `make gls-small` and `make
gls-large` on commit `ce6e285`, whose synthesized RTL is that of `aa09643`. The layout and joined-timing rows were measured
on the RTL of `ce6e285` with the layout settings of `65a58cc`
(`doc/layout.rst`, Results). Later commits change documents, checkers, tests and that layout
setting only. The
detection rows were measured by `make detect` through the model of commit
`4d8b10d`. The model has changed since in its paced replay below the minimum
spacing, in starts that wait for BUSY and in strobes in the start cycle, and
`make detect` was not run again.

| Figure | Small build | Large build | Target | Make target |
|---|---|---|---|---|
| Chirp latency, last sample to last clutter output | 1,062 cycles | 2,093 cycles | 1,500 and 2,600 | `make test-top-small-static`, `make test-top-large-eight-slots` |
| Decision latency, identical on every hop | 2,432 cycles | 5,120 cycles, eight slots live | 3,200 and 8,000 | same, and `make test-top-large-trk-eight-live` |
| Worst setup slack at 600 MHz, ASAP7 slow corner, flattened synthesis | +331 ps | +279 ps | 0 or more | `make synth-small`, `make synth-large` |
| Cells, macros included | 206,712 (25 macros) | 250,446 (63 macros) | | same |
| Registers | 51,267 | 60,320 | | same |
| Area, macros included | 40,913 um² | 62,007 um² | | same |
| Spectrogram bins within 40 dB of the peak against float64 | within 0.25 dB on every column, full or partly filled, of every top-level test that reaches its accuracy step | same | 0.25 dB | `make test` (accuracy step of each top-level test) |
| Synthesized netlist from unknown values | passes `small_reset`, control outputs known | passes `large_pair_gap`, control outputs known | | `make gls-small`, `make gls-large` |
| Unit layouts: every net routed, no router violation, setup and hold met at the slow (WC) and fast (BC) corners against the port budgets, routed netlist proved equal to the RTL | 13 of 13 layouts of 9 units pass, worst WC setup +5.8 ps, BC hold +21.6 ps | 14 of 14 layouts of 9 units pass, worst WC setup +24.0 ps, BC hold +10.9 ps | every unit | `make pnr`, `make pnr-report` |
| Joined timing of the routed units, every path of the block with the wires between units estimated | fails: WC setup -251.0 ps, WC hold +41.2 ps, BC setup +566.6 ps, BC hold +22.0 ps | fails: WC setup -398.7 ps, WC hold +47.8 ps, BC setup +537.9 ps, BC hold +13.8 ps | no negative slack | `make pnr-join BUILD=...`, `make pnr-report` |
| RTL line and branch coverage | 99.9% and 99.2% | 98.2% and 97.8% | 90% | `make check` (or `make coverage`) |
| Mutants: 34 one-line RTL faults drawn across the units | 29 killed by their tests, 5 proved equivalent, none waived; the TX1 correction test bug killed (one set for both builds) | same set | at most 2 waived | `make mutants` |
| Formal proofs (k-induction, the beamformer bounded at 110 cycles) | 9 proofs, all pass | same proofs on the large build's parameters where a unit differs | | `make formal` |
| Falls alarmed, evaluation set | 24 of 26 | 17 of 18 | at least 90% | `make detect` |
| False alarms per 50 non-fall activities, same set | 3.3 (4 in 60) | 9.5 (8 in 42) | at most 1 | `make detect` |
| Time of `.ci/run` on 8 cores | 18.5 minutes, both builds | | half an hour | `.ci/run` |

Timing details are in `doc/timing.rst` and the layouts in `doc/layout.rst`.
Each build is past 40,000 cells, so `make pnr` lays it out unit by unit from
one `pnr/config.mk` and one `syn/constraints.sdc`, and units past 40,000
cells in pieces along their own submodules. The figures of each layout cover
the paths inside it, timed against port budgets of 400 ps and a wire load on
every output, and the joined
timing covers every path of the block on the routed units, those across
units included, with the wires between units estimated and the top not laid
out.

The detection figures come from all 146 scenarios of the evaluation set, run
once on the present plant and model with the reset values of the second
choice and every register but `TRACK_EN` at reset (`doc/verification.rst`,
Detection figures). The false-alarm target is missed in both builds after
two attempts at the reset values, and the decision rules themselves are not
yet changed.

This is not release 1.0. `doc/known_issues.rst` lists the missed joined
timing at the slow corner, the missed false-alarm target, the failing
crossing case with drawn breathing and every other open item.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, registers, number formats, streams and timing |
| `doc/design.rst` | Units and their hand-offs, with one guide per unit (`doc/<unit>.rst`) |
| `doc/design_review.rst` | Review findings and verification findings, their fixes and the tests that cover them |
| `doc/verification.rst` | Test plan, cover points and cycle budgets |
| `doc/model.rst` | The bit-exact reference model |
| `doc/formal.rst`, `doc/coverage.rst`, `doc/gls.rst`, `doc/timing.rst` | Proofs, coverage, gate-level run and synthesis results |
| `doc/layout.rst` | Unit layouts, how to run them and their results |
| `dv/mutants/README.rst` | The deliberate one-line test bugs and what kills each |
| `doc/known_issues.rst` | Failing tests, missed or unmeasured targets, features not yet built |
| `sw/brk_rsp_regs.h` | Register header for software |
| `tools/README.rst` | Which tool runs each step, and their versions |

## Running

`make check lint elab` is the test command: every unit and top-level test
once in the simulator (bit-exact against the Python model in `dv/model`, with
the plant in `dv/plant` writing the ADC files) together with the Verilator
coverage run of each test that coverage takes and the coverage report, the
Verilator and slang lint of both builds, and the synthesis read of the whole
design for latches, loops and undriven or multiply driven nets. `make test`
and `make coverage` run the tests and the coverage alone. `make mutants` and
`make formal` run the mutants and the proofs. `.ci/run` installs the Python
packages it needs and runs all of them in one make call with a job slot per
core (`make -k -j$(nproc) mutants formal check lint elab`). Outside CI, `make
synth-small` and `make synth-large` synthesize each build, `make pnr` lays out
the units, `make gls-small` and `make gls-large` run a synthesized netlist,
and `make detect` and `make model-full-length` run full-length scenarios
through the model. The steps and the tools behind them are listed in
`tools/README.rst`.
