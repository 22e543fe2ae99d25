# Tewkesbury-TDC

Tewkesbury-TDC is the digital back end of a 64-channel time-to-digital
converter for time-of-flight and TOF-PET detectors. Each channel's tapped
delay line is an analog macro outside the block that delivers one registered
384-tap snapshot per clock. The block finds the edges in the snapshots,
stamps them with a common coarse count, converts tap positions into fine
times through per-channel calibration tables, and sends hit words in frames
or trigger events on a 64-bit AXI4-Stream. A host configures it over APB4. Everything runs on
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
 i_trigger ─► sync, trigger queue ─── windows and frames to every group buffer and the merger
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
  every encoder stage: the odd tap counts, the lowest offset bit of every
  segment and the lowest position bits of every search block and of the
  output (131 flops of a 384-tap channel). The other encoder registers carry
  the even taps' results, which half resolution still needs.
- Register banks that load on an enable are clocked through clock gates
  that synthesis inserts, so a bank that holds draws no clock power.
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
- Triggered readout: a synchronized, stamped trigger with a 40-bit event
  number and a 16-deep trigger FIFO, window scans from the time index with
  overlapping windows and the 20-bit stamp wrap handled inside a window,
  stale hits freed by the buffer head, windows cut at mode and latency
  changes, and event deadlines counted from the previous close.
- Frame and event headers with 40-bit numbers, trailers with hit count,
  lost count and CRC-32, and a registered skid buffer on the stream.
- APB4 register block with shadow configuration applied at frame
  boundaries, per-channel lost-hit counters and an interrupt.
- Clock gating per channel and per group, all through the one clock gate
  wrapper. A channel's gate opens on the delay line's activity flag in time
  for the snapshot it announces, and closes after PWR_CTRL.idle_cycles quiet
  cycles once its front end has drained. Disabled channels close once
  drained, and a group closes when its channels are closed and its FIFOs,
  lookup and buffer input are empty. GATED_LO/HI show the closed channels.
  Span completion, the time index and frame sequencing keep the free clock.

## Building and testing

The test command is `make ci`. It runs lint (Verilator and slang on the
three builds), every testbench in the simulator of record and in Verilator,
the elaboration check of synthesis and the mutant table. A run listed in a
testbench's `known_failing.txt` fails on a known issue below. It still runs,
and its failure is reported apart and does not fail CI. `.ci/run` installs what is missing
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
| `make power` | power of the 8-channel netlist in four runs, see below |
| `make mutants` | planted faults applied to copies of the tree, see `dv/mutants/` |
| `make resolution` | time-difference resolution target, outside CI (see below) |

Testbenches: `encoder`, `edge_assembler`, `table_store` (also at one group,
`table_store_one_group`), `cd_engine` (also at the proof build's size,
`cd_engine_two_channel`), `group_buffer` and `formatter` test those units
alone, and `clock_gate` checks the gate wrapper with gated and free registers
exchanging data on the same edge. `tdc8`, `tdc_regs` and `tdc64` test the top level against a
transaction-level reference model and a delay-line model with uneven bins,
bubbles, metastable taps and temperature drift, and `tdc2` tests the
two-channel, 16-tap proof build. The `tdc8` runs named `*_idle` and
`idle_gate*` repeat top-level tests with idle gating on and poll GATED_LO
against the gating rule of the specification. `tdc_power` (eight channels)
and `tdc_power64` test clock gating on its own: the same traffic is sent
with and without gating and the streams are compared word by word, every
GATED read is checked against a model of the gating rule, reads are timed
to each cycle around a gate's closing and around PWR_CTRL boundaries, and
the activity flag that the delay-line model drives is checked against its
snapshots.
`tdc_cal` drives the eight-channel build
through its calibration: the model builds each table from the codes it
drove and checks every calibrated hit bit for bit, across swaps in bursts,
timeouts, disables, resolution changes, resets, FROZEN and BYPASS, and
under temperature drift. Its accuracy run writes the measured table for
`dv/tb/tdc_cal/check.py`, which needs NumPy. `tdc_trig` runs triggered
readout on the eight-channel build against the reference model's events:
the requirements' bring-up script, overlapping windows, bursts of 16
triggers with a dropped 17th, TRIG_LAT and TRIG_WIN at their limits,
windows across a frame boundary and across the stamp wrap, long stream
stalls, readout-mode and TRIG_LAT changes in flight, reset in mid-event,
and rates at and above the lossless limit. `reg_header` checks the C header against
the register package.

## Measured results

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Hit loss, 64 channels, Poisson 4 MHz each, LEAD, stream ready 90% | no loss | 0 of 13,727 hits lost | `make test-tdc64` |
| Hit loss, 64 channels, Poisson 8 MHz each, LEAD, stream ready 90% | below 1e-3, every loss counted | 0 of 19,327 hits lost | `make test-tdc64` |
| Hit loss, as above in TOT mode (reported beside the target) | none stated | 0 of 12,889 hits lost | `make test-tdc64` |
| Trailer after the frame end, four channels enabled, stream ready | within 64 cycles | 26 cycles | `make test-tdc8` (gated_groups) |
| Trailer after the frame end, groups with every channel gated, stream ready | within 64 cycles | 40 cycles (64 channels), 42 (8 channels) | `make test-tdc_power64` (idle_groups), `make test-tdc_power` |
| Stream with idle gating against the same traffic without it | identical | identical in every compared run | `make test-tdc_power` (compare_*) |
| Triggered, TRIG_LAT 5750, TRIG_WIN 575, 8 channels at 4 MHz | no loss (inside the lossless limit) | no hit lost | `make test-tdc_trig` (group_limit) |
| Triggered, 8 channels at 8 MHz (above the lossless limit) | every loss counted | 379 hits lost, every one counted | `make test-tdc_trig` (above_limit) |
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

Synthesis of the 64-channel design (`make synth`) gives 607,859 cells,
136,676 of them registers, with an area of 125,511 um^2. It clocks 131,394
of the register bits (96.1%) through clock gates, its own or the channel
and group gates of the power controller: every bit of the encoders, edge
assemblers, channel FIFOs, lookups and time indexes, 92.6% of the group
buffers and 16.5% of the arbiters. The report (`results.rpt`) lists the
share per unit. By ideal clocks before repair the worst slack is -68.3 ps
(total -212.7 ps), which is listed below, and by the synthesis tool's
estimate of the layout the 575 MHz clock is met with 35 ps to spare. The
run takes about 8.5 minutes of CPU. The eight-channel build
(`make synth-layout`) gave 92,332 cells, 22,036 of them registers, with an
area of 19,586 um^2, a worst slack of -26.3 ps by ideal clocks and 56 ps to
spare by the layout estimate, before the loss sum's input register was
added.

## Power

`make power` measures the eight-channel netlist at the typical corner. The
netlist is synthesized with every module kept, so that each cell belongs to
its unit. The simulator runs it with the kit's cell models, a testbench
configures the block over APB and drives snapshots from the delay-line
model, and OpenSTA turns the activity of a 1,500-cycle window into power.
The window starts 600 cycles after the first frame boundary, where the
configuration takes effect. Every run sets PWR_CTRL.idle_gate with
idle_cycles at 64, the setting a user brings the block up with. The runs
without hits read GATED_LO at the window start and fail unless every
channel's gate is closed. The figures below were measured before the loss
sum's increments got their input register (24 flops in this build).

| Run | Stimulus | Cells (mW) | Cells against full | Target |
|-----|----------|------------|--------------------|--------|
| full | Poisson pulses at 8 MHz on every channel, full resolution, LEAD | 7.055 | 1.000 | |
| half | the same in half resolution | 7.057 | 1.000 | at most 0.70 |
| idle | every channel enabled, no hits | 1.223 | 0.173 | at most 0.20 |
| off | every channel disabled | 1.205 | 0.171 | none stated |

In the full run the encoders draw 2.58 mW, the edge assemblers 1.76 mW,
the channel FIFOs 0.60 mW, the trigger unit 0.39 mW, the channel clock
gates 0.37 mW, the arbiters 0.28 mW and the lookups 0.22 mW. In the idle
run the channel and group gates are closed, and the trigger unit, the
arbiters, the time indexes and the group buffers draw most of what is
left. The idle target is met and the half-resolution target is missed, see
the known issues.

We compare the standard cells, because the platform's RAM models charge the
same energy at every clock edge whether the RAM is selected or not
(37.64 mW in every run, 9.67 mW of it in the calibration histogram), which
no real SRAM does. With the macros the ratios are 0.869 (idle) and 1.000
(half). The four runs took 16 minutes with `make -j3 power` on a shared
three-core machine, most of it in the static timing tool, so they stay
outside CI.

## Known issues

- The top-level tests other than `tdc_cal` keep the reset value of
  hits_log2 (2^16 codes), so no table is swapped in during their runs and
  every hit they check leaves RAW.
- A hit captured before a resolution change and still queued in its
  channel FIFO after the clearing pass has ended is sampled by the new
  collection. It takes a stream stall of hundreds of cycles at the change.
- An event's scan reads every hit buffered from its window start, so with
  TRIG_LAT 5750 a group spends about rate x (TRIG_LAT + TRIG_WIN) cycles per
  event (about 420 at the lossless limit) on reads it mostly skips.
  Triggers closer together than that wait, and their wait adds to the
  buffer's live span. The read ends at the write pointer seen when the
  group starts it, because the pointer at which the group passed the window
  end is not kept. A second index of that pointer per 64-cycle slot would
  end it at the window.
- With TRIG_WIN above TRIG_LAT and a group's buffer full, a record whose
  window has not passed can wait at the buffer entry until it ages out
  (2^14 cycles), and the group's other records wait or are dropped at
  their FIFOs meanwhile. Every such hit is counted lost.
- The time index sits behind the RAM wrapper as 256 entries of 10 bits a
  group, without the former tags and valid flags. At 2,560 bits the wrapper
  keeps it in flops, since it maps only arrays over 4,096 bits to macros.
  Frame scans only ever read four of its entries, so synthesis used to
  prune the rest. Windows read any entry, so all 20,480 flops of the
  64-channel build are now kept. Two 128 x 64 register-file macros a group
  would hold it in less area.
- Half resolution draws 1.000 of full resolution in `make power`
  (7.057 mW against 7.055 mW of cells, target 0.70). Split by cell kind
  on the same activity, the encoders' held odd banks save 0.21 mW in their clock gates and 0.27 mW in their
  flops, but the combinational logic draws 0.49 mW more (0.61 mW against
  0.12 mW). The odd taps still reach the stage-1 counters and the compare
  against the held odd counts, and in half resolution the delay-line model
  lets them float, so they toggle at random every cycle. Masking them with
  the snapshot's resolution would recover that 0.49 mW only. The rest of
  the channel does not depend on resolution. Of the 390 flops of an edge
  assembler, 211 sit behind the channel's gate alone and load every cycle
  while it is open, and the assemblers draw 1.76 mW in both runs. The
  channel FIFOs' clock gates draw 0.52 mW. To reach 0.70, half resolution
  must save 2.12 mW, which the encoders (2.58 mW) could only give at 18%
  of their full figure while still encoding the even taps, so the
  assemblers' clocking must come down as well.
- The clock tree and the gate enable timing are unchecked, because no
  layout has been run.
- Timing is not met by ideal clocks before repair. After the encoder's
  transition select got a stage of its own and the loss sum's increments a
  register, the worst slack of `make synth` is -68.3 ps (total -212.7 ps),
  and the layout estimate meets the clock with 35 ps to spare. The failing
  paths start at the arbiters' `count_r` and run through the age compare
  that drops a record and the lost-hit increments into the register
  block: the HIT_LOST bit of `irq_status_r` (-68.3 ps) and the enable of a
  clock gate that synthesis put in front of the per-channel lost counters
  (-55.0 ps). Registering the increments once at the top, for the register
  block as for the loss sum, is the next step. The eight-channel build
  missed by 26.3 ps by ideal clocks before that change, on the group
  buffer cursor's `frame_next_r` and the trigger unit's `pending_r`. No
  layout has been run.
- Layout (`make pnr`), equivalence checking, the gate-level test from an
  unknown state, the coverage target and the formal proofs are not written
  yet.
- In triggerless mode a full group buffer drops and counts the arbiter's
  records instead of stalling, which only happens after the stream has been
  stalled for thousands of cycles. In triggered mode the record waits in
  its channel FIFO. The choice follows the readout mode at the record's own
  stamp.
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
  losses are exercised by `tdc8` backpressure, `tdc_regs` counters and the
  triggered runs above the lossless limit.
- Two bursts of 16 triggers a few cycles apart, with every channel of a
  group at 4 MHz, TRIG_LAT 5750 and TRIG_WIN 575, lose about 160 hits. Every
  loss is counted and every event closes within its bound, but design
  review R10 asks for no loss. The cause is the scan length described
  above. `tdc_trig` run `burst_strict` requires no loss and is listed in
  `known_failing.txt`; `burst` checks the counting at 4 MHz and
  `burst_lossless` loses nothing at 2 MHz.
