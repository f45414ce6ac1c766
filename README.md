# Bracken-RSP

Bracken-RSP is a radar signal processor for contactless fall sensors. It sits
between the four ADC lanes of a 60 GHz FMCW front end and the sensor's CPU,
computes range profiles, removes static clutter, beamforms up to eight track
slots, keeps a 128-point micro-Doppler spectrogram per slot and releases a
fall decision a fixed number of cycles after every 3.2 ms hop.

```
ADC lanes ──► ingest ──► range FFT ──► clutter ──► channel vectors ──┬──► beamformer ──► rings ──► STFT ──► features ──► events ──► m_axis_evt, irq
                timeline, window         background      hop power ──► tracker ──► track table ──┘                          └──► m_axis_spec
s_apb ──► registers: shadow and active sets, status, counters
```

## Builds

| Parameter set | TX x RX | Samples per ramp | Range bins | Track slots |
|---|---|---|---|---|
| Large: `NUM_TX=2, SAMPLES_PER_RAMP=512, NUM_SLOTS=8` | 2 x 4 | 512 | 256 (9.6 m) | 8 |
| Small: `NUM_TX=1, SAMPLES_PER_RAMP=256, NUM_SLOTS=2` | 1 x 4 | 256 | 128 (4.8 m) | 2 |

The file lists `rtl/brk_large.f` and `rtl/brk_small.f` select the build. Any
other parameter set stops elaboration with a message.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, registers, number formats, streams and timing |
| `doc/design.rst` | Units and their hand-offs |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `doc/known_issues.rst` | Failing tests, missed targets and features not yet built |
| `sw/brk_rsp_regs.h` | Register header for software |
| `tools/README.rst` | Which tool runs each step, and their versions |

## Running

`make lint test elab` is the test command, and `.ci/run` installs the Python
packages it needs and calls it. The steps and the tools behind them are listed
in `tools/README.rst`.

## Status

The specification, the top level with every unit's port contract, the
constant tables and the build flow are in place. The units are being built;
`doc/known_issues.rst` lists what does not work yet, and no measured result
is claimed here until a make target has measured it.
