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
  2^-10), 56-bit hop power.
- Smallest-of CA-CFAR tracker with a minimum range, up to two angles per
  range peak, gated nearest association, birth and death counts, manual slots
  and held slots; per-slot generation numbers.
- Beamformer with centre-referenced steering and the TX1 phase correction by
  each slot's Doppler centroid.
- Block-floating-point STFT with each column scaled from its windowed
  samples and its input energy,
  features (energies, centroid, spread, 10% and 90% envelopes, swing) and a
  fall state machine with hysteresis and timers in hops.
- Channel-vector groups owned by their slow-time sample, so that below the
  minimum ramp spacing chirps become OVERRUN gaps and hops are released late,
  never with corrupted data.
- APB4 registers with shadow sets applied at hop boundaries and reset values
  at the detection operating point, so that software that sets only the
  enables gets the measured detection figures. AXI4-Stream record and column
  streams drop whole items instead of stalling. One interrupt.

## Measured results

| Figure | Small build | Large build | Target | Make target |
|---|---|---|---|---|
| Chirp latency, last sample to last clutter output | 1,062 cycles | 2,093 cycles | 1,500 and 2,600 | `make test-top-small-static`, `make test-top-large-eight-slots` |
| Decision latency, identical on every hop | 2,432 cycles | 5,120 cycles, eight slots live | 3,200 and 8,000 | same, and `make test-top-large-trk-eight-live` |
| Worst setup slack at 600 MHz, ASAP7 slow corner | +89 ps | +252 ps | 0 or more | `make synth-small`, `make synth-large` |
| Cells, macros included | 198,204 (31 macros) | 240,982 (89 macros) | | same |
| Registers | 50,668 | 59,623 | | same |
| Area, macros included | 39,559 um² | 62,476 um² | | same |
| Spectrogram bins within 40 dB of the peak against float64 | within 0.25 dB on every column, full or partly filled, of every top-level test that reaches its accuracy step | same | 0.25 dB | `make test` (accuracy step of each top-level test) |
| Synthesized netlist from unknown values | passes `small_reset`, control outputs known | passes `large_pair_gap`, control outputs known | | `make gls-small`, `make gls-large` |
| Unit layouts: every net routed, no router violation, setup and hold met at the slow (WC) and fast (BC) corners, routed netlist proved equal to the RTL | 8 of 9 units pass (12 layouts), `brk_clutter` fails routing | 8 of 9 units pass (13 layouts), `brk_clutter` fails routing | every unit | `make pnr`, `make pnr-report` |
| Worst layout slack of the passing units, WC setup and BC hold | +34.9 ps and +21.0 ps | +14.1 ps and +20.4 ps | 0 or more | same |
| RTL line and branch coverage | 99.9% and 99.4% | 97.9% and 97.5% | 90% | `make coverage` |
| Mutants: 30 one-line RTL faults drawn across the units | 25 killed by their tests, 5 proved equivalent, none waived; the TX1 correction test bug killed (one set for both builds) | same set | at most 2 waived | `make mutants` |
| Formal proofs (k-induction, the beamformer bounded at 110 cycles) | 8 proofs, all pass | same proofs on the large build's parameters where a unit differs | | `make formal` |
| Falls alarmed, evaluation set (see below) | 26 of 26 | 17 of 18 | at least 90% | `make detect` |
| False alarms per 50 non-fall activities, evaluation set (see below) | 1.7 (2 in 60) | 10.7 (9 in 42) | at most 1 | `make detect` |

Timing details are in `doc/timing.rst`. The detection figures come from all
146 scenarios of the evaluation set, run once after the second choice of reset
values, with every register but `TRACK_EN` at reset (`doc/verification.rst`,
Detection figures). The false-alarm target is missed in both builds after two
attempts. Each build is past 40,000 cells, so `make pnr` lays it out unit by
unit from one `pnr/config.mk` and one `syn/constraints.sdc`, and units past
40,000 cells in pieces along their own submodules (`doc/layout.rst`).
`doc/known_issues.rst` lists the misses and every other open item.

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

`make lint test elab` is the test command: Verilator and slang lint of both
builds, every unit and top-level test (bit-exact against the Python model in
`dv/model`, with the plant in `dv/plant` writing the ADC files), and the
synthesis read of the whole design for latches, loops and undriven or
multiply driven nets. `make mutants`, `make formal` and `make coverage` run
the mutants, the proofs and the coverage measurement. `.ci/run` installs the
Python packages it needs and runs all of them. Outside CI, `make synth-small`
and `make synth-large` synthesize each build, `make pnr` lays out the units,
`make gls-small` and `make gls-large` run a synthesized netlist, and `make
detect` and `make model-full-length` run full-length scenarios through the
model. The steps and the tools behind them are listed in `tools/README.rst`.
