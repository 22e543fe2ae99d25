# Tewkesbury-TDC

Tewkesbury-TDC is the digital back end of a 64-channel time-to-digital
converter for time-of-flight and TOF-PET detectors. Each channel's tapped
delay line is an analog macro outside the block that delivers one registered
384-tap snapshot per clock. The block finds the edges in the snapshots,
stamps them with a common coarse count, converts tap positions into fine
times through per-channel calibration tables, and sends hit words in frames
on a 64-bit AXI4-Stream. A host configures it over APB4. Everything runs on
one 575 MHz clock, and the reference flow is ASAP7.

The ports, registers, word formats and rules are specified in
`doc/interface.rst`. The review of the microarchitecture and the tests that
cover each finding are in `doc/design_review.rst`. The software view of the
registers is `sw/tw_tdc_regs.h`.

## Block diagram

```
 i_tdl_snapshot ─► encoder ─► edge assembler ─► channel FIFO ─┐  x8 a group
                                                               ▼
                                   group arbiter ─► lookup ─► group buffer ─┐  x8 groups
                                                     ▲  │                   │
                                                     │  ▼                   ▼
                                        table store ◄─ code-density   frame merger
                                    (65 tables, 1 spare)  engine            │
                                                                            ▼
 APB4 ◄──► registers and counters       coarse timer        formatter, CRC-32 ─► AXI4-Stream
```

## Features

- 64 channels in groups of eight, one snapshot per channel and cycle, no
  dead time. The build sizes are parameters: 64 channels (the product),
  8 channels (the layout build) and 2 channels with 16 taps (the proof
  build).
- Bubble-tolerant encoder with segmented ones counting over 16-tap segments,
  up to two transitions a snapshot, and an error flag for patterns it cannot
  resolve. Half resolution ignores the odd taps and holds the odd half of
  the counting logic.
- Edge assembly that reports every edge once, measures the line's span per
  channel, moves late-seen edges back to their own cycle, and supports
  leading edge, leading and trailing edge, and time over threshold with
  overflow.
- Eight-deep channel FIFOs, round robin per group, and an age limit on
  stalled records.
- Table store with one table per channel and a spare, owner registers and a
  guarded swap, and a per-group lookup that converts codes to 12-bit fine
  times (raw codes while a table is not valid or calibration is bypassed).
- Code-density calibration in the background. One shared histogram of 384
  bins counts 2^12 to 2^26 codes of one channel at a time, the cumulative
  table is built into the spare and swapped in, and the rotation moves
  through the enabled channels. A channel that stays silent is abandoned
  after a programmable timeout and counted in CAL_STAT.
- 512-hit group buffers with a time index. Frames of 4,096 cycles close when
  every group has passed their end or 1,024 cycles after it. Late hits are
  counted, never delayed.
- Frame headers with 40-bit frame numbers, trailers with hit count, lost
  count and CRC-32, and a registered skid buffer on the stream.
- APB4 register block with shadow configuration applied at frame
  boundaries, per-channel lost-hit counters and an interrupt.

## Building and testing

The test command is `make ci`. It runs lint (Verilator and slang on the
three builds), every testbench in the simulator of record and in Verilator,
and the elaboration check of synthesis. `.ci/run` installs what is missing
and calls it. The tools behind each step, their versions and the
commands are described in `tools/README.rst`.

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on the full, layout and proof builds |
| `make test` | every testbench in `dv/tb/`, in both simulators |
| `make test-NAME` | one testbench, e.g. `make test-tdc8` |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make synth` | synthesis of the 64-channel design at the ASAP7 slow corner |
| `make synth-layout` | synthesis of the 8-channel build |
| `make mutants` | planted faults applied to copies of the tree, see `dv/mutants/` |
| `make resolution` | time-difference resolution target, outside CI (see below) |

Testbenches: `encoder`, `edge_assembler`, `table_store` (also at one group,
`table_store_one_group`), `group_buffer` and `formatter` test those units
alone. `tdc8`, `tdc_regs` and `tdc64` test the top level against a
transaction-level reference model and a delay-line model with uneven bins,
bubbles, metastable taps and temperature drift, and `tdc2` tests the
two-channel, 16-tap proof build. `tdc_cal` drives the eight-channel build
through its calibration: the model builds each table from the codes it
drove and checks every calibrated hit bit for bit, across swaps in bursts,
timeouts, disables, resolution changes, resets, FROZEN and BYPASS, and
under temperature drift. Its accuracy run writes the measured table for
`dv/tb/tdc_cal/check.py`, which needs NumPy. `reg_header` checks the C header against
the register package.

## Measured results

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Hit loss, 64 channels, Poisson 4 MHz each, LEAD, stream ready 90% | no loss | 0 of 13,727 hits lost | `make test-tdc64` |
| Hit loss, 64 channels, Poisson 8 MHz each, LEAD, stream ready 90% | below 1e-3, every loss counted | 0 of 19,327 hits lost | `make test-tdc64` |
| Hit loss, as above in TOT mode (reported beside the target) | none stated | 0 of 12,889 hits lost | `make test-tdc64` |
| Trailer after the frame end, four channels enabled, stream ready | within 64 cycles | 26 cycles | `make test-tdc8` (gated_groups) |
| Calibration accuracy, 2^14 codes, largest INL over the 268 codes of one period | within 3 x the predicted code-density error (48.5 LSB) | 32.4 LSB (RMS 13.6 LSB, 13.1 predicted) | `make test-tdc_cal` (accuracy) |
| Calibrated error after a 4% bin drift, refreshed by CONTINUOUS | back within 3 x the predicted error (58 LSB) | channel 0: 27 LSB before, 109 after the drift, 27 after its refresh; channel 1: 39, 126, 22 | `make test-tdc_cal` (drift) |
| Time-difference resolution, 14 steps from 0 to 1 us, tables from 2^25 codes | mean within 1 LSB, RMS at most 1.15 x the NumPy limit | worst mean 0.87 LSB, worst RMS ratio 1.017 | `make resolution` |

The hit-loss figures are the simulator of record's runs of 8, 6 and 4
frames. The calibration figures are the simulator of record's runs of
`tdc_cal` (seeds 109 and 110).

`make resolution` runs outside CI. It builds the two-channel top with 384
taps in Verilator (`-O3`, no waveform) with a snapshot driver that takes
the delay-line model's bins (widest bin 2.26 and 2.29 times the average)
and builds each snapshot from their cumulative delays. The engine in the
RTL builds both tables from 2^25 codes per channel at uniform phases (seed
1, fixed before the run), calibration is then FROZEN, and each time
difference is measured on 8,192 pairs at random phases.
`dv/scripts/resolution_check.py` computes the quantization limit from the
same bins with NumPy (7.7 to 8.2 LSB, 3.3 to 3.5 ps). The run takes about
84 million cycles, 46 minutes of simulation on a shared eight-core machine
plus 3 to 6 minutes of build. Every step's mean error lies between 0.62
and 0.87 LSB, the offset between the two tables. That is 2.5 times the
spread of T / sqrt(6 N) = 0.29 LSB that code density predicts, so a small
systematic part may remain.

Synthesis of the 64-channel design (`make synth`) gives 545,347 cells,
91,282 of them registers, with an area of 83,608 um^2. By the synthesis
tool's estimate of the layout the 575 MHz clock is met with 82 ps to spare.
By ideal clocks before repair the worst slack is -46.0 ps (total -241 ps),
which is listed below. The eight-channel build (`make synth-layout`) has
71,602 cells.

## Known issues

- The top-level tests other than `tdc_cal` keep the reset value of
  hits_log2 (2^16 codes), so no table is swapped in during their runs and
  every hit they check leaves RAW.
- `tdc_cal` random fails in Verilator (seed 108, it passes in the simulator
  of record). Channel 3 sends one RAW TRAIL hit at code 275 in cycle 0 of
  frame 16, where an APPLY took effect, that no edge of the model explains.
  It looks like the image of an edge from the end of frame 15 taken for a
  new edge, which is the edge assembler's business rather than
  calibration's, and is not explained yet.
- A hit captured before a resolution change and still queued in its
  channel FIFO after the clearing pass has ended is sampled by the new
  collection. It takes a stream stall of hundreds of cycles at the change.
- Triggered readout is not built. MODE.readout = TRIGGERED, TRIG_LAT and
  TRIG_WIN have no effect and the block keeps sending frames. TRIG_LOST stays
  0. Design review rows R8, R10, R11 and R16 have no test yet.
- The power controller is not built. No clock is gated, `i_tdl_activity`
  and `i_test_mode` are unused, PWR_CTRL has no effect and GATED_LO/HI read
  0. The power targets are not measured. The encoder keeps its even/odd
  split only through its first stage, so half resolution still clocks about
  170 flops per channel that it could hold.
- Timing is not met by ideal clocks before repair. After two rounds of
  restructuring (edge assembler output stage and classification loop, group
  arbiter, lookup accept, CRC) the worst slack of `make synth` is -46.0 ps,
  on a few encoder output registers, with a total of -241 ps. The layout
  estimate meets the clock with 82 ps to spare. No layout has been run.
- Layout (`make pnr`), equivalence checking, the gate-level test from an
  unknown state, the coverage target and the formal proofs are not written
  yet.
- In triggerless mode a full group buffer drops and counts the arbiter's
  records instead of stalling, which only happens after the stream has been
  stalled for thousands of cycles. Triggered mode will have to stall
  instead, and the choice must then follow each record's own readout mode,
  not the live register, or a mode change with a full buffer hangs the
  group again.
- A group buffer scan that lags more than four frames behind the count
  starts at the buffer head, which loses nothing but keeps the buffer full
  longer.
- The 32-bit counters' saturation is not simulated (it needs 2^32 events).
- More than two new edges in one snapshot right after a snapshot with a new
  edge are reported as two edges without ENC_ERR, because the image of the
  earlier edge hides behind the encoder's third-transition flag. The
  specification states this limit.
- In the top-level tests late-corrected edges are checked within two taps
  of the model's code, and the 8 MHz hit-loss run lost no hit, so counted
  losses are exercised only by `tdc8` backpressure and `tdc_regs` counters.
- Verilator stops at the first `$error`, so a failing Verilator log shows
  only the first mismatch. The simulator of record's log shows all of them.
