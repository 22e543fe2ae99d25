# Tewkesbury-TDC

Tewkesbury-TDC is the digital back end of a 64-channel time-to-digital
converter for time-of-flight and TOF-PET detectors. Each channel's tapped
delay line is an analog macro outside the block that delivers one registered
384-tap snapshot per clock. The block finds the edges in the snapshots,
stamps them with a common coarse count, converts tap positions into fine
times through per-channel calibration tables, and sends hit words in frames
or trigger events on a 64-bit AXI4-Stream. Triggers come from a pin or
from coincidences between channel pairs, and the leading time of a TOT hit
can be corrected for time walk by a programmable function of its width. A
host configures it over APB4.
Everything runs on one 575 MHz clock, and the reference flow is ASAP7.

The ports, registers, word formats and rules are specified in
`doc/interface.rst`. The review of the microarchitecture and the tests that
cover each finding are in `doc/design_review.rst`. The software view of the
registers is `sw/tw_tdc_regs.h`.

This is release 1.0 with the first two later features, the coincidence
trigger and time-walk correction, and rounded calibration tables. Every
feature of the statement of work is built, and no data corruption or hang
is known. The eight-channel layout meets setup and hold at both corners
and its routed netlist is equivalent to the RTL, but the router leaves one
violation. The timing by ideal clocks, the two power targets and the CI
times are not met, and the known issues at the end say by how much.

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
                                                           time-walk correction ◄─ two table banks
                                                                            │
 leading-edge flags of every group ─► coincidence unit ─► o_coinc
                                              │ internal triggers
 i_trigger ─► sync, trigger queue ◄───────────┘
              └── windows and frames to every group buffer and the merger
 APB4 ◄──► registers and counters       coarse timer        formatter, CRC-32 ─► AXI4-Stream
```

## Features

- 64 channels in groups of eight, one snapshot per channel and cycle, no
  dead time. The build sizes are parameters: 64 channels (the product),
  8 channels (the layout build) and 2 channels with 16 taps (the proof
  build).
- Bubble-tolerant encoder with segmented ones counting over 16-tap segments,
  up to two transitions a snapshot, and an error flag for patterns it cannot
  resolve. It is built as an even-tap and an odd-tap half from its input,
  and full resolution adds the halves' counts. In half resolution the odd
  taps are masked and the odd half's clock is closed (241 register bits of
  a 384-tap channel).
- Every register bank that loads on an enable is clocked through a clock
  gate, and no register outside the encoder loads in a quiet cycle of an
  awake channel: the edge assembler's tracking state loads only on
  snapshots with a transition or a level change, and record registers load
  on valid records.
- Edge assembly that reports every edge once, measures the line's span per
  channel, moves late-seen edges back to their own cycle, and supports
  leading edge, leading and trailing edge, and time over threshold with
  overflow.
- Eight-deep channel FIFOs behind one clock gate each, round robin per
  group, and an age limit on stalled records.
- Table store with one table per channel and a spare, owner registers and a
  guarded swap, and a per-group lookup that converts codes to 12-bit fine
  times (raw codes while a table is not valid or calibration is bypassed).
- Code-density calibration in the background. One shared histogram of 384
  bins counts 2^12 to 2^26 codes of one channel at a time, the cumulative
  table is built into the spare and swapped in, and the rotation moves
  through the enabled channels. Table entries are rounded to the nearest
  fine LSB, so single calibrated times carry no half-LSB offset. A
  channel that stays silent is abandoned
  after a programmable timeout and counted in CAL_STAT. Records carry the
  resolution of their snapshot, so no code captured before a resolution
  change reaches the new histogram.
- 512-hit group buffers with a time index of 128 slots of 128 cycles in
  flops. Frames of 4,096 cycles close when every group has passed their end
  or 1,024 cycles after it. Late hits are counted, never delayed.
- Triggered readout: a synchronized, stamped trigger with a 40-bit event
  number and a 16-deep trigger FIFO. Each group takes a window's start from
  the time index when the window is released and latches its stop when it
  passes the window end, and holds both for up to 16 windows, so an event
  reads only its own window's hits. Overlapping windows, the 20-bit stamp
  wrap inside a window, windows cut at mode and latency changes, event
  deadlines counted from the previous close, and an immediate counted drop
  of a record that a blocked buffer cannot take in time.
- Coincidence trigger: up to 32 channel pairs (COINC_PAIR) fire when the
  leading edges of both channels lie within COINC_CTRL.window cycles (0 to
  7), in every edge mode. A coincidence makes an internal trigger stamped
  t = e + 12 (e the cycle of its later edge) outside a programmable
  hold-off, counted in COINC_COUNT and shown on `o_coinc` for two cycles.
  COINC_CTRL.source takes the pin, the coincidences or either, and an
  internal trigger follows every rule of triggered readout. The unit has
  its own clock gate, and at the reset source EXTERNAL none of its
  registers loads.
- Time-walk correction between the frame merger and the formatter. A TOT
  hit taken with MODE.walk set, and with RAW and TOT_OVF clear, leaves
  with its leading time moved back by c, a piecewise-linear function of its
  width over 32 segments per channel (offset and slope a segment, each
  segment 2^shift output LSBs wide above a base). WALK (bit 50) marks a
  corrected hit and BEFORE (bit 49) one whose corrected time falls in the
  cycle before its frame or window start. The tables sit in two banks of
  one RAM macro each, picked by MODE.walk_bank in the hit's cycle, with
  base and shift in WALK_CTRL0 and WALK_CTRL1. The host reads and writes a
  bank through WALK_ADDR and WALK_DATA only while it is free: a bank is
  busy while in force and, after a switch, until no word from before the
  switch can reach the unit (WALK_STAT), and a busy access gets PSLVERR.
  A clearing pass writes zero into both banks after every reset. The unit
  adds five cycles to every word's latency, takes and sends one word a
  cycle and stalls as a whole with the stream, so host accesses never take
  a stream cycle. With MODE.walk off only its pass-through registers load.
- Frame and event headers with 40-bit numbers, trailers with hit count,
  lost count and CRC-32, and a registered skid buffer on the stream.
- APB4 register block with shadow configuration applied at frame
  boundaries, per-channel lost-hit counters and an interrupt. An APPLY
  that changes the readout mode waits with all its values for a boundary
  where the readout queue has a free place, and a further APPLY replaces
  the waiting values.
- Clock gating per channel and per group, all through the one clock gate
  wrapper. A channel's gate opens on the delay line's activity flag in time
  for the snapshot it announces, and closes after PWR_CTRL.idle_cycles quiet
  cycles once every encoder stage and the assembler have drained. Disabled
  channels close once drained, and a group closes when its channels are
  closed and its FIFOs, lookup and buffer input are empty. GATED_LO/HI show
  the closed channels. Span completion, the time index and frame sequencing
  keep the free clock. The trigger unit holds its registers while the
  block is triggerless and its queue is drained, and every RAM macro is
  clocked only in the cycles it is read or written. The group buffer RAM's
  write port is clocked behind the group clock, so an idle group toggles
  none of its gates. Its read port, the calibration tables and the
  histogram keep the free clock, because the buffer scans and the engine
  run while a group is closed.

## Building and testing

The test command is `make ci`. It runs lint (Verilator and slang on the
three builds), every testbench in the simulator of record and in Verilator,
the elaboration check of synthesis, the coverage target over the Verilator
runs, the proofs and the mutant table. A run listed in a testbench's
`known_failing.txt` fails on a known issue below. The `tdc_walk` runs and
`tdc_regs` walk_regs are listed today, for the bank switch issue.
`.ci/run` installs what is missing and calls `make ci`. The tests, builds
and runs share the cores through one scheduler that starts the longest
paths first and never runs more jobs than cores (`JOBS`, by default the
core count). The tools behind
each step, their versions and the commands are described in
`tools/README.rst`.

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on the full, layout and proof builds |
| `make test` | every testbench in `dv/tb/`, in both simulators |
| `make test-NAME` | one testbench, e.g. `make test-tdc8` |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, over `make test` |
| `make formal` | proofs at the proof build's size, see `dv/formal/README.rst` |
| `make mutants` | planted faults applied to copies of the tree, see `dv/mutants/` |
| `make synth` | synthesis of the 64-channel design at the ASAP7 slow corner |
| `make synth-layout` | synthesis of the 8-channel build |
| `make power` | power of the 8-channel netlist in six runs, see below |
| `make pnr` | synthesis, layout of the 8-channel build at both corners, report check and equivalence of the routed netlist, outside CI |
| `make gate` | the synthesized 8-channel netlist (or the routed one, `GATE_NETLIST=.../6_final.v`) from an unknown state: reset and a triggerless run, outside CI |
| `make resolution` | time-difference resolution target, outside CI (see below) |

Testbenches: `encoder`, `edge_assembler`, `table_store` (also at one group,
`table_store_one_group`), `cd_engine` (also at the proof build's size,
`cd_engine_two_channel`), `group_buffer` and `formatter` test those units
alone, `clock_gate` checks the gate wrapper with gated and free
registers exchanging data on the same edge, and `ram` checks both RAM
wrappers over four macro rows against an array model, with stray
addresses and data in the idle cycles. The top-level testbenches share
one environment in `dv/env` (the block in its harness, the delay-line
driver, the quiet-outputs-in-reset check and the bus helpers) and check the
block against a transaction-level reference model and a delay-line model
with uneven bins, bubbles, metastable taps and temperature drift. `tdc8`
covers the main path, edge modes, mode and resolution changes with hits in
flight, span mismatch, late-corrected edges beside a second edge, stalls,
reset under traffic and idle gating, and
`tdc_regs` the registers and counters. `tdc64` measures hit loss on 64
channels and runs CONTINUOUS calibration under the 64-channel load, and
`tdc2` tests the two-channel, 16-tap proof build. `tdc_power` (eight
channels) and `tdc_power64` send the same traffic with and without gating,
in both resolutions, compare the streams and check every GATED read against
a model of the gating rule. `tdc_cal` drives calibration and checks every
table and calibrated hit bit for bit, across swaps in bursts, timeouts,
disables, resolution changes (also with the stream stalled at the change),
resets, FROZEN, BYPASS and drift. Its accuracy run writes the measured
table for `dv/tb/tdc_cal/check.py`, which needs NumPy. `tdc_trig` (and
`tdc_trig64` on 64 channels) runs triggered readout against the reference
model's events: the bring-up script, overlapping windows, 16-trigger bursts,
TRIG_LAT and TRIG_WIN at their limits, windows across a frame boundary and
the stamp wrap, long stalls with queued events, a full readout queue,
full buffers, readout-mode changes with queued events, further APPLY
writes while a readout switch waits for a queue place, reset in
mid-event, later windows that end at or before an earlier one's end, and
rates at and above the lossless limit. `tdc_coinc` runs
the coincidence trigger on eight channels against the reference model's
coincidences, found from the delay-line model's true edge cycles: pairs at
every difference up to the window plus one in both orders, late-corrected
edges at the window limit, several pairs in one cycle, hold-off bursts,
pin edges beside internal triggers, windows around the coincidence,
gated channels, triggerless numbering, source and pair changes at a
boundary with flags in flight (also with `i_test_mode` forcing every gate
open), the trigger unit asleep, a full trigger FIFO and reset in
mid-traffic. `tdc_coinc64` runs 32 time-of-flight pairs on 64 channels in
triggered readout. `walk` tests the time-walk unit alone at 64, 8 and 2
channels against the correction computed from its definition, with random
words, widths, stalls, resets and host accesses of the free bank, and
`walk_model` checks the reference model's correction on hand-worked cases.
`tdc_walk` runs the correction on eight channels with every word checked
against the model: widths below the base, at and inside every segment and
past the last, both clamps and slope signs, borrows with BEFORE at a
frame's and a window's first cycle, untouched RAW, TOT_OVF, LEAD and
walk-off words, hits copied into overlapping events, bank switches with 16
events queued behind a stalled stream and switches back, free-bank
traffic and reloads during TOT traffic with the stream toggling, every
PSLVERR case, accesses in the first cycle after reset and through the
clearing pass, APPLY with hits in flight and reset in mid-traffic. Every
busy state that a PSLVERR or a WALK_STAT read shows is checked against the
busy rule worked out from the stream. `tdc_walk64` runs TOT hits with the
correction at 4 MHz a channel on 64 channels with the stream ready 90% of
cycles, a bank switch and a reload of the free bank, and `walk_measure`
measures the correction (below). The 64-channel runs of `tdc64`, `tdc_trig64`,
`tdc_power64`, `tdc_coinc64` and `tdc_walk64` share one testbench build, and a plusarg
picks the bench. `reg_header` checks the C
header against the register package. The top-level benches bind the test
plan's cover points (`dv/coverage`) and the simulation twins of the proofs
(`dv/formal`), except the 64-channel ones, which build without coverage
counters for the reason given in their `coverage_off` file.

## Measured results

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Hit loss, 64 channels, Poisson 4 MHz each, LEAD, stream ready 90% | no loss | 0 of 13,734 hits lost | `make test-tdc64` |
| Hit loss, 64 channels, Poisson 8 MHz each, LEAD, stream ready 90% | below 1e-3, every loss counted | 0 of 19,233 hits lost | `make test-tdc64` |
| Hit loss, as above in TOT mode (reported beside the target) | none stated | 0 of 12,825 hits lost | `make test-tdc64` |
| Trailer after the frame end, groups with every channel gated, stream ready | within 64 cycles | 41 cycles (64 channels), 32 (8 channels) | `make test-tdc_power64` (idle_groups), `make test-tdc_power` (idle_groups) |
| Stream with idle gating against the same traffic without it, both resolutions | identical | identical in every compared run (order across channels within a frame is free) | `make test-tdc_power` (compare_*) |
| Triggered, TRIG_LAT 5750, TRIG_WIN 575, two bursts of 16 triggers, 8 channels at 4 MHz | no loss | 0 of 1,055 hit and event pairs lost, 47.5 read cycles an event for 32 hit words | `make test-tdc_trig` (burst_strict) |
| The same bursts on 64 channels | every loss counted | 0 of 7,954 pairs lost, 244 read cycles an event for 241 hit words | `make test-tdc_trig64` (burst) |
| Triggered, TRIG_LAT 5750, TRIG_WIN 575, 8 channels at 4 MHz | no loss (inside the lossless limit) | no hit lost | `make test-tdc_trig` (group_limit) |
| Triggered, 8 channels at 8 MHz (above the lossless limit) | every loss counted | 371 hits lost, every one counted | `make test-tdc_trig` (above_limit) |
| Calibration accuracy, 2^14 codes, largest INL over the 268 codes of one period | within 3 x the predicted code-density error (48.5 LSB) | 30.8 LSB (RMS 10.0 LSB) | `make test-tdc_cal` (accuracy) |
| Calibrated error after a 4% bin drift, refreshed by CONTINUOUS | back within 3 x the predicted error (58 LSB) | channel 0: 19 LSB before, 103 after the drift, 16 after its refresh; channel 1: 25, 109, 35 | `make test-tdc_cal` (drift) |
| Time-difference resolution, 14 steps from 0 to 1 us, tables from 2^25 codes | mean within 1 LSB, RMS at most 1.15 x the NumPy limit | worst mean 0.78 LSB, worst RMS ratio 1.018 | `make resolution` |
| Mean offset of a single channel's calibrated times, 2,000 drawn tables of 2^25 codes | none stated | +0.002 LSB rounded (+0.505 LSB when truncated) | `make resolution` (`resolution_offset.py`) |
| Coincidence trigger, 64 channels, 32 time-of-flight pairs, triggered readout | every event matched, every loss counted | 92 coincidences, 76 internal triggers, 78 events, all 850 hit words matched, none lost | `make test-tdc_coinc64` (tof_pairs) |
| Internal trigger stamp and `o_coinc`, 8 channels, pairs at every difference up to window + 1 | t = e + 12, `o_coinc` in t + 3 and t + 4 | as specified in every run | `make test-tdc_coinc` |
| Time-walk correction, 64 channels, TOT at 4 MHz each, stream ready 90%, a bank switch and a reload of the free bank | every word matched, no hit lost | 18,871 words matched, 681 hits corrected, none lost | `make test-tdc_walk64` (walk64) |
| Walked pulses against a reference channel, time difference before and after correction | none stated (each segment's mean within 1 LSB plus three standard errors of the fit error) | before: mean 381.5 LSB, RMS 506.0 LSB; after: mean -2.4 LSB, RMS 27.6 LSB; every segment within its bound | `make test-walk_measure` |

`walk_measure` runs two channels of the two-channel top in TOT mode. One
channel sees pulses whose leading edge is delayed by a smooth function of
their random width, A s / (w + s), and the other is the reference.
The bench programs one bank with the function's values at the segment
ends, and `dv/tb/walk_measure/check.py` computes the piecewise-linear
fit's error over each segment with NumPy and checks the mean of every
segment with at least 20 pairs, before and after correction, against the
walk and against the fit error. The fit error is largest in the first
segment, where the function is steepest (mean -59.5 LSB, at most 90.3
LSB), and its mean stays below 5 LSB from the fourth segment on. The
measurement's own RMS error is 20.9 LSB, with tables from 2^14 codes.

The hit-loss, trailer and 8-channel triggered figures are release 1.0's
runs in the simulator of record, and the same runs pass on this release
with their checks. The 64-channel burst, the calibration and the
coincidence figures are this release's runs. The 64-channel burst lost no hit
with this seed, although its load lies above the lossless limit that the
specification states for 64 channels.

`make resolution` runs outside CI. It builds the two-channel top with 384
taps in Verilator (`-O3`, no waveform) with a snapshot driver that takes
the delay-line model's bins (widest bin 2.26 and 2.29 times the average)
and builds each snapshot from their cumulative delays. The engine in the
RTL builds both tables from 2^25 codes per channel at uniform phases (seed
1, fixed before the run), calibration is then FROZEN, and each time
difference is measured on 8,192 pairs at random phases.
`dv/scripts/resolution_check.py` computes the quantization limit from the
same bins with NumPy (7.7 to 8.2 LSB, 3.3 to 3.5 ps). The run takes about
84 million cycles, 28 minutes of simulation on one core, and ran on the
final RTL. The calibration edges stop when the measurement starts, so the
line never holds more edges than the encoder resolves, and
`dv/scripts/resolution.sh` fails on a nonzero exit, on any fatal or error
line and on a testbench failure in any of its logs.

Every step's mean error lies between 0.54 and 0.78 LSB, one offset that
the two tables share across the steps. `dv/scripts/resolution_offset.py`
(run by `make resolution`) finds its cause from the same bins and the
engine's formula. With the rounded F(k) a single channel's calibrated times
carry a mean offset of +0.002 LSB over 2,000 drawn tables, where the
truncated formula of release 1.0 gave +0.505 LSB. The offset of a
difference is the code-density error of two tables of 2^25 codes: over
2,000 drawn table pairs it has a spread of 0.289 LSB (T / sqrt(6 N) =
0.289), and 6% of the pairs reach 0.535 LSB, the smallest step's mean. The
measured offset is such a draw and not a bias of the formula, so rounding
leaves it in place.

## Synthesis and layout

| Figure | 64 channels (`make synth`) | 8 channels (`make synth-layout`) |
|--------|----------------------------|----------------------------------|
| Cells | 753,410 | 113,040 |
| Registers | 148,755 | 25,500 |
| Area (um^2) | 151,017 | 23,212 |
| Register bits behind clock gates | 96.5% | 96.3% |
| Worst / total slack by ideal clocks | -100.8 / -8,961 ps (269 failing endpoints) | -50.8 / -753 ps (19 failing endpoints) |
| Failing endpoints in the time-walk unit | none | 2, the slope multiply (-18.9 ps) |
| The same on the tree before time-walk correction | -53.8 / -5,311 ps (205 failing endpoints) | -74.0 / -13,164 ps (305 failing endpoints) |
| Clock by the synthesis tool's estimate of the layout | met, 24 ps to spare | met, 48 ps to spare |

Both runs are of the final RTL at the ASAP7 slow corner and 575 MHz. The
figures by ideal clocks count wires by fan-out alone with no buffering, so
nets of high fan-out dominate them, and the eight-channel layout meets the
clock at both corners (below). Runs of two trees that differ by a few
lines in one unit moved the worst slack of unchanged units by up to 100
ps, so the figures are noisy. At 64 channels the failing endpoints are the
APB write strobe into the lost counters' clock gates (-100.8 ps), the
arbiter's oldest-stamp compares, the reset into the channel FIFOs and the
trigger unit's room flag, none of them in the time-walk unit. At eight
channels they are the reset into one channel FIFO and the time-walk
unit's 13 x 9 slope multiply, a ripple of about 20 adders in one stage
(-18.9 ps). The latest path of the layout estimate in both builds is the
unit's table address, from the merger's word register through the base
subtraction and the segment shift into the bank's macro (24 and 48 ps to
spare). The time-walk feature adds about 8,200 cells and 2,800 registers at
64 channels and 4,000 cells and 1,000 registers at eight. The register
block decides the time-walk access errors from their own address matches,
which took its select decode off the path into `pslverr_r` (-169 ps at
eight channels before). The coincidence unit has 230 registers in the
eight-channel build, every one behind its clock gate. The channel FIFOs
hold their entries behind one gate each.

The layout build is the eight-channel design. `make pnr` synthesizes it,
places and routes it under the stock OpenROAD flow scripts for ASAP7 with
the settings in `syn/pnr/` (one `config.mk`, one SDC with separate minimum
and maximum delays on every port, and the macro placement script), checks
the reports, and proves the routed netlist equal to the RTL.

The floorplan is fixed, so a change of the netlist moves no macro. The die
is 190.08 x 313.92 um. `syn/pnr/place_macros.tcl` stands the 18 macros in a
spine of two columns back to back in the middle of the core, found by
master and sorted by hierarchical name. The seven register files and the
first time-walk bank face west, and the nine table RAMs and the second
bank east, each pin edge across a channel of 12.96 um
that holds no rows (270 M5 tracks for the 212 pins of a register file).
Only the back edges, with the register files' rails, face each other, no
macro is mirrored about the x axis, and the west column's pin edge sits
just east of an M5 track. The register files stay covered on M4 before
detailed routing, because without the cover the router left 2,259
violations along their pin edges on this floorplan. The first time-walk
bank (256 x 32) fills the last 42 um of the west column, and the second
stands above the table RAMs in the east column, which keeps 36 um. The
layout check fails on a macro that is not fixed, overlaps another or
stands in an orientation other than R0 or MY. Hold is repaired with
50 ps in hand, because the extracted clock tree reaches the output
registers earlier at the fast corner than the estimate that repair works
on.

| Figure | Result | Make target |
|--------|--------|-------------|
| Nets routed | every net, no open or wiring fault | `make pnr` |
| Router DRC violations | 1, a short of one M4 wire into the M4 cover at the pin edge of the group buffer's first register file (below) | `make pnr` |
| DRC violations of the filled layout | 0 | `make pnr` |
| Setup slack, WC / BC | +63.8 ps / +407.3 ps, no failing endpoint | `make pnr` |
| Hold slack, WC / BC | +58.3 ps / +10.6 ps, no failing endpoint | `make pnr` |
| Utilization of the core | 46.8% (20,987 um^2 of cells, 5,919 um^2 of macros) | `make pnr` |
| Cells after layout | 161,195 (taps included, fill left out) | `make pnr` |
| Routed netlist against the RTL | equivalent | `make pnr` |
| Synthesized netlist from an unknown state | every control output known after reset, 48 of 48 hits matched | `make gate` |
| Routed netlist from an unknown state | the same | `make gate GATE_NETLIST=.../6_final.v` |

These are the figures of the final RTL, and `make pnr` fails on its one
router violation. The router reports it as a short between a signal wire
and the M4 obstruction that covers the register file, 21 nm inside the
macro's west edge at (81.23, 20.30) um. A run of the tree before the
bank state fix, with the register block as it is now, left the same
violation at the same place. The run of the same floorplan on the tree
before the register block's two time-walk changes and the bank state fix
(113,412 cells) routed with no violation and met setup by +30.6 / +406.4
ps and hold by +50.6 / +9.5 ps at WC / BC, with the routed netlist
equivalent and `make gate` passing on both netlists. The final run took
19 minutes on two cores of a shared machine, of which the layout took 11
and the equivalence check 8.

## Verification figures

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Line coverage of the RTL | at least 90% | 96.4% (2,597 of 2,695 lines) | `make coverage` |
| Branch coverage of the RTL | at least 90% | 96.7% (3,127 of 3,233 branches) | `make coverage` |
| Cover points of the test plan | every one hit | 20 of 20 | `make coverage` |
| Proofs at the proof build's size | every one passes | 16 of 16 pass: 12 unbounded by induction (among them the time-walk unit's order and once-only passage, the time-walk banks' busy rule, the table store's, the coincidence unit's, the stamp order of the edge assembler and the lost counts of both readouts), the frames and events span proofs bounded at 20 cycles and their stream proofs at 17 | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 70 rows: 63 killed, 6 proved equivalent, 1 waived | `make mutants` |
| `make ci` on eight cores | half an hour | 35 minutes, all 637 checks passing | `.ci/run` |
| `make ci` on two cores | well inside two hours | not measured on the final tree; its test and coverage steps alone took 102 minutes on two pinned cores of a loaded machine | `make test coverage JOBS=2` |

`make coverage` fails below 90% of lines or branches and on any cover
point that no run hits, and it runs in `make ci`. The coverage report
(`build/test/coverage.txt`) gives the figure per unit. Every unit is at or
above 90% except `tw_coarse_timer` (67.9% of lines), `tw_formatter`
(75.0%) and `tw_edge_assembler` (89.5%), whose missed lines are mostly
property declarations of the assertion sections and the formatter's CRC
matrix functions, which run at elaboration. `tw_coinc`, `tw_walk` and
`tw_walk_busy` are at 100%. No exclusion
is used (`dv/coverage/exclusions.tsv` would hold one with its reason), and
the cover points with the run that hits each are in
`dv/coverage/cover_points.tsv`. The proofs, what each covers and assumes,
and their depths are in `dv/formal/README.rst`.

The coverage and proof figures are those of the eight-core `.ci/run`
below, on the final RTL, and the mutant figures those of its mutant step
run again after the stale row left the table. Each simulator's job of a run removes
and writes only its own outputs, and the coverage step fails, naming the
run, when a Verilator run of a bench built with counters has left no
coverage file, so every run is counted. The benches built without counters
are listed in the report with their reason.

The mutant rows are deliberate test bugs, each applied to a copy of the
tree. 63 rows are killed by their tests, d1-17, d10-01, d11-01, d12-02,
d13-04 and d16-07 are proved equivalent by k-induction on a miter of the unit and its
mutated copy with the unit's whole hierarchy read, and d1-23 is waived as
equivalent, as `dv/mutants/README.rst` describes. `make mutants` fails on
any other survivor.

On eight cores, `bash .ci/run` on a clean clone of the final tree with an
empty HOME took 51 minutes (3,086 s), while a power run kept one other
core busy: lint, elab and the 16 proofs 4 minutes (`events_span` 235 s),
the 520 test runs and coverage 41 minutes, and the mutants 6 minutes. 637
checks passed and one failed. The bank state fix had moved the line of
mutant row d16-12, and the runner refused the row as stale (its text no
longer on its line), as it must. The line is gone, so the row left the
table, and `make mutants` was run again on the same clone with the
updated table: all 70 rows passed (63 killed, 6 proved equivalent, 1
waived) in 287 s. A second `bash .ci/run` on a clean clone of the
landed tree, with the machine otherwise idle, then passed all 637 checks
in 35 minutes (2,110 s). The tree before the time-walk correction took 47
minutes the same way on a loaded machine.

On two cores the final tree was not measured as a whole. `make test
coverage JOBS=2`, pinned to two cores while the other six ran synthesis,
layout, power and proof jobs at a load average of 7 to 16, took 102
minutes (6,130 s) for the 514 runs of the tree before the last tests were
added, so `make ci` on two cores would pass two hours on such a machine.
The tree before the time-walk correction took 105 minutes for all of
`make ci` on two cores loaded the same way. `tools/test_times.tsv`
records the job times of that two-core test run.

## Power

`make power` measures the eight-channel netlist at the typical corner. The
netlist is synthesized with every module kept, so that each cell belongs to
its unit. The simulator runs it with the kit's cell models, a testbench
configures the block over APB and drives snapshots from the delay-line
model, and OpenSTA turns the activity of a 1,500-cycle window into power.
The window starts 600 cycles after the first frame boundary, where the
configuration takes effect. Every run sets PWR_CTRL.idle_gate with
idle_cycles at 64 and leaves COINC_CTRL.source at EXTERNAL. The runs
without hits read GATED_LO at the window start and fail unless every
channel's gate is closed. The first four runs keep the stimulus and window
of release 1.0, and the figures are of the final RTL. No table is complete
within these runs, so their hits leave RAW.

The tot and walk runs send the same Poisson pulses in TOT mode, with
calibrated hits, so that the time-walk correction has words to correct:

- The testbench first feeds each channel in turn with pulses until the
  code-density engine has built its table from 4,096 codes (about 57,000
  cycles), and the traffic starts at the frame boundary after the last swap.
- Bank 1 holds a falling correction per channel (base 4,096 LSBs, shift 11,
  offsets from 3,200 to 3,480 LSBs at the base, falling to a few hundred at
  the widest pulses), and both runs put it in force. Only MODE.walk differs
  between them.
- Both runs fail if a hit word of the traffic leaves RAW. The walk run fails
  unless at least half of its hit words carry WALK, and the others fail if
  any does. In the walk run all 200 hit words of the traffic were corrected.

| Run | Stimulus | Total with macros (mW) | Against full | Cells (mW) | Against full | Target |
|-----|----------|------------------------|--------------|------------|--------------|--------|
| full | Poisson pulses at 8 MHz on every channel, full resolution, LEAD | 7.617 | 1.000 | 4.961 | 1.000 | |
| half | the same in half resolution | 7.147 | 0.938 | 4.492 | 0.905 | at most 0.70 |
| idle | every channel enabled, no hits | 3.579 | 0.470 | 1.252 | 0.252 | at most 0.20 |
| off | every channel disabled | 3.559 | 0.467 | 1.233 | 0.248 | none stated |
| tot | the full run's pulses in TOT mode, calibrated, MODE.walk clear | 8.078 | 1.061 | 5.072 | 1.022 | |
| walk | the same with MODE.walk set | 8.255 | 1.084 | 5.094 | 1.027 | |

The requirement's figure is the total with the macros. Both targets are
missed, see the known issues. Release 1.0 measured 7.618 mW (full), 7.148
(half), 3.137 (idle) and 3.118 (off) with the same stimulus, and the tree
before the time-walk correction 7.151, 6.682, 3.273 and 3.253 mW.

Per unit (mW, macros included where a unit holds them):

| Unit | full | half | idle | tot | walk |
|------|------|------|------|-----|------|
| encoder shared part (8 channels) | 1.019 | 0.990 | 0.005 | 1.020 | 1.020 |
| encoder even halves | 0.538 | 0.538 | 0.005 | 0.538 | 0.538 |
| encoder odd halves and their gates | 0.454 | 0.016 | 0.004 | 0.456 | 0.456 |
| edge assemblers | 0.701 | 0.699 | 0.027 | 0.717 | 0.718 |
| channel FIFOs | 0.142 | 0.142 | 0.003 | 0.146 | 0.146 |
| clock gates (channels and RAMs) | 0.393 | 0.393 | 0.005 | 0.396 | 0.397 |
| table RAMs and group buffer RAM | 1.973 | 1.973 | 1.681 | 2.296 | 2.296 |
| time-walk banks (two macros) | 0.258 | 0.258 | 0.258 | 0.258 | 0.413 |
| calibration histogram | 0.427 | 0.427 | 0.390 | 0.456 | 0.456 |
| group buffer | 0.433 | 0.432 | 0.357 | 0.445 | 0.445 |
| arbiter | 0.270 | 0.270 | 0.229 | 0.289 | 0.289 |
| trigger unit | 0.225 | 0.225 | 0.225 | 0.195 | 0.195 |
| lookup | 0.163 | 0.163 | 0.001 | 0.204 | 0.204 |
| power controller | 0.176 | 0.176 | 0.090 | 0.177 | 0.177 |
| register block | 0.060 | 0.060 | 0.060 | 0.060 | 0.060 |
| time-walk unit, cells | 0.064 | 0.064 | 0.028 | 0.076 | 0.097 |
| time-walk bank state | 0.007 | 0.007 | 0.007 | 0.008 | 0.008 |
| merger | 0.028 | 0.028 | 0.019 | 0.031 | 0.032 |
| formatter | 0.043 | 0.043 | 0.008 | 0.051 | 0.050 |
| coincidence unit | 0.001 | 0.001 | 0.001 | 0.001 | 0.001 |

The tot run differs from the full run in more than the edge mode. Its hits
are calibrated, each TOT hit reads two codes from the table RAMs and the
histogram, and its window lies in a later frame, so it is compared with the
walk run only.

The coincidence trigger at its reset source EXTERNAL was compared with the
same RTL with the feature taken out (a scratch tree that is not part of
the product), in the same four runs. Before the time-walk correction the
RTL drew 0.003 mW more in the full run (7.151 against 7.148 mW) and 0.006
mW more idle, where the earlier RTL drew 0.126 and 0.129 mW more. The feature's 1,147 registers
(230 in the coincidence unit, 899 in the register block for its
configuration, pending flag and COINC_COUNT, 16 leading-edge flags and
two bits of the trigger unit's previous-frame source) are all behind
gates that synthesis inserted, and none of the feature's signals changes
in the window except the free clock inputs of its three clock gates. The
added cells draw 1.9 uW: 0.5 uW of leakage, 0.7 uW at the three gates'
clock pins, and the rest one transition per net that the activity file
counts at its end. The remaining few microwatts per unit, up and down,
are synthesis mapping the same logic differently in the two trees.

An idle group still clocks its buffer's index, its arbiter's stamps and
the trigger unit, which take most of the idle figure besides the macros.
Half resolution saves 0.47 mW, almost all of the odd halves. The six
runs stay outside CI, because each takes many minutes in the static timing
tool.

### Time-walk correction with MODE.walk clear

The runs full and idle were repeated on the tree before the time-walk
correction (a scratch tree that is not part of the product), with the same
stimulus and the same pulses. Per unit (mW):

| Unit | full before | full now | change | idle before | idle now | change |
|------|-------------|----------|--------|-------------|----------|--------|
| RAM macros | 2.397 | 2.656 | +0.258 | 2.068 | 2.327 | +0.258 |
| time-walk unit, cells | | 0.064 | +0.064 | | 0.028 | +0.028 |
| time-walk bank state | | 0.007 | +0.007 | | 0.007 | +0.007 |
| register block | 0.048 | 0.061 | +0.012 | 0.048 | 0.060 | +0.012 |
| encoders, shared part | 0.960 | 1.019 | +0.058 | 0.005 | 0.005 | +0.000 |
| edge assemblers | 0.662 | 0.701 | +0.039 | 0.030 | 0.027 | -0.003 |
| channel FIFOs | 0.132 | 0.142 | +0.010 | 0.003 | 0.003 | +0.000 |
| power controller | 0.171 | 0.176 | +0.005 | 0.086 | 0.090 | +0.004 |
| lookup | 0.162 | 0.163 | +0.001 | 0.001 | 0.001 | +0.000 |
| group buffer | 0.434 | 0.433 | -0.001 | 0.358 | 0.357 | -0.001 |
| merger | 0.028 | 0.028 | +0.000 | 0.018 | 0.019 | +0.000 |
| formatter | 0.043 | 0.043 | +0.000 | 0.008 | 0.008 | +0.000 |
| clock gates | 0.387 | 0.393 | +0.006 | 0.004 | 0.005 | +0.001 |
| coarse timer | 0.014 | 0.016 | +0.002 | 0.014 | 0.016 | +0.002 |
| all other units | 1.713 | 1.717 | +0.004 | 0.628 | 0.626 | -0.002 |
| total | 7.151 | 7.617 | +0.466 | 3.273 | 3.579 | +0.306 |

The rise is 0.466 mW in the full run and 0.306 mW idle. The half and off
runs rise by 0.465 and 0.306 mW against 6.682 and 3.253 mW, as full and
idle do, and were not repeated per unit on the older tree. We trace the
rise as follows:

- The two bank macros draw 0.258 mW, of which 0.2578 mW is their leakage
  (128.9 uW each, like every macro of the kit) and 0.6 uW the internal
  power of their clock pins. Their clock gates stay closed, because no hit
  is corrected, the host does not access the table and the clearing pass
  ends before the window.
- The time-walk unit's cells draw 64 uW in the full run and 28 uW idle.
  Its 460 registers are the five 64-bit stages that every word passes and
  the correction stages, which load only for a word to correct. In the
  full run 35 uW are registers and 27 uW the 70 clock gates that synthesis
  inserted for them, whose clock pins take the free clock in every cycle.
  Idle, the registers draw 11 uW (leakage and the 11 registers without a
  gate) and the gates 17 uW. The bank state adds 7 uW (3 uW of registers and
  4 uW at its 20 gates).
- The register block draws 12 uW more for WALK_CTRL0, WALK_CTRL1,
  WALK_ADDR and the walk bits of MODE. These are 73 registers, nearly all
  behind 13 gates that synthesis inserted, whose clock pins take the free
  clock.
- The hit record carries the walk selection from the edge assembler to the
  group buffer, and the front-end configuration carries it from the
  register block through the power controller and the encoder. With hits
  this costs 58 uW in the encoders, 39 uW in the edge assemblers, 10 uW in
  the channel FIFOs, 5 uW in the power controller and 1 uW in the lookups.
  Most of it is in registers clocked in every cycle of an awake channel:
  the encoder's configuration stages (8 registers a channel, see the known
  issues) and the assembler's copies, of which the configuration and the
  new edges load with every snapshot (14 registers and 4 inserted gates a
  channel). Idle, the channels are gated and only the power controller's
  4 uW remain.
- The clock gates draw 6 uW more in the full run and 0.5 uW more idle. The
  two bank gates take the free clock, and the channel clocks drive the
  added registers. The coarse timer draws 2 uW more in both runs with the
  same registers and gates, which we did not trace further. The remaining
  few microwatts per unit, up and down, are synthesis mapping the same
  logic differently in the two trees.

### Time-walk correction with MODE.walk set

The walk run draws 0.177 mW more than the tot run (8.255 against 8.078 mW,
cells 5.094 against 5.072 mW):

| Part | tot | walk | change |
|------|-----|------|--------|
| bank 1 macro, internal power | 0.000 | 0.155 | +0.155 |
| time-walk unit registers | 0.041 | 0.051 | +0.010 |
| time-walk unit logic | 0.007 | 0.016 | +0.009 |
| time-walk unit clock gates | 0.028 | 0.032 | +0.004 |
| clock gates of the banks | | | +0.001 |

The bank in force is read once for each of the 200 corrected hits, about
2.0 pJ a read. Bank 0 stays unclocked. Apart from these, no unit changes
by more than 0.5 uW.

## Known issues

- Timing by ideal clocks is not met. `make synth` (64 channels) has a
  worst slack of -100.8 ps and a total of -8,961 ps over 269 endpoints,
  and `make synth-layout` (8 channels) -50.8 and -753 ps over 19. At 64
  channels the APB write strobe into the lost counters' clock gates
  (-100.8 ps) and the reset into the channel FIFOs are fan-out that
  buffering serves, and the arbiter's two 15-bit compares in series and
  the trigger unit's distance into its room flag (-89.0 ps) are logic
  depth. No path through the time-walk unit fails at 64 channels. At 8
  channels the time-walk unit's slope multiply, a 13 x 9 product in one
  stage, fails by 18.9 ps on two endpoints. This is the miss after two
  attempts at the unit's timing: splitting the multiply across the table
  stage passed at 8 channels but failed stage 2 by 133 ps at 64, and a
  sixth stage would change the latency that the specification states.
  The same logic fails in one build and passes in the other, and runs of
  trees a few lines apart moved unchanged units by up to 100 ps, so these
  figures are noisy. The tool's layout estimate meets the clock by 24 and
  48 ps, and the routed layout meets it by 63.8 ps.
- `make pnr` fails on one router violation on the final RTL: an M4 wire
  shorts into the M4 cover of the group buffer's first register file,
  21 nm inside its pin edge, while the filled layout shows no violation
  and setup, hold and equivalence pass. The same floorplan routed clean
  on the tree before the register block's two time-walk changes. This is
  listed after two layout runs at the committed settings, the first on
  the tree before the bank state fix, with the violation at the same
  place.
- The layout's hold slack at the fast corner is +10.6 ps, at the outputs
  (`o_tdl_half_res` and the other outputs under 20 ps). Hold is repaired on global route wires, and the
  extracted clock tree reaches the output registers up to 42 ps earlier
  than that estimate while the port delays' clock is ideal, so a small
  change of the netlist can take the outputs below zero. The 50 ps margin
  that keeps them positive costs 19,733 hold buffers, against 4,901 at 10
  ps, and raised the core's utilization from 41.5% to 43.7%. `make power`
  measures the synthesized netlist, so the power of these buffers and of
  the clock tree is not in its figures.
- At EXTERNAL the coincidence trigger draws more than its cells' leakage
  (0.5 uW): its three clock gates take the free clock, and their clock pins
  draw 0.7 uW. Clocking the group's leading-edge flag gate from the group
  clock would save most of that share, but puts one gate behind another.
- The synthesis constraints (`syn/constraints.sdc`) give `o_coinc` no
  output delay, so synthesis leaves that port untimed. The layout
  constraints time it.
- Half resolution draws 0.938 of full resolution with the macros (0.905 of
  the cells), against at most 0.70. The odd encoder halves fall from 0.45
  to 0.02 mW, but the saving of half resolution lies mostly in the delay
  line and its sampling flops, outside this netlist, and the back end
  handles the same hits in both resolutions. The target is out of reach
  for a design that gates its logic on activity.
- Idle channels draw 0.470 of the 8 MHz figure with the macros (0.252 of
  the cells), against at most 0.20. Each of the kit's 18 fake RAM macros
  leaks 129 uW whatever its size, 2.32 mW in all, which alone is 0.30 of
  the full figure, so the ratio with the macros cannot be met. The cells'
  idle power is 1.25 mW against 1.07 mW in release 1.0 and 1.20 mW before
  the time-walk correction, while the full figure fell from 5.22 to 4.96
  mW. Most of the idle cell power is in the group buffers, the arbiters,
  the trigger unit and the histogram, which keep the free clock. Release
  1.0 has no per-unit idle figures, so the rise since then was not traced
  unit by unit. The rise of the time-walk correction is traced in the
  power section.
- The encoder's configuration stages are clocked in every cycle of an
  awake channel. Each stage loads only when its input differs from it,
  which leaves the same value as loading it always, so synthesis drops the
  enable and inserts no gate for these 100 registers a channel. The walk
  selection's 8 registers a channel added 58 uW at 8 MHz, so the stages
  take an estimated 0.7 mW of the encoders' shared 1.02 mW. A clock gate
  of their own, open while any stage differs from the one before it, would
  remove that share. It changes every power figure and was neither built
  nor measured.
- `make ci` takes 35 minutes on eight cores of an idle machine (51 with
  one other job running), against the half hour it aims at. On two cores its test and coverage steps alone took 102
  minutes on a loaded machine, so the whole of `make ci` would pass the
  two hours of CI there. Every run keeps its seed, load, length and checks
  in both simulators, and the 520 runs carry most of the cost. The final
  tree was not measured on two cores.
- "Every accepted hit leaves exactly once" is proved from the channel FIFO
  write to the merger's output at reduced sizes (a 16-entry buffer, a
  4-slot index of 1,024 cycles). The lost counts are proved without bound
  in both readouts, but the span and stream properties only to 20 and 17
  cycles, which covers the shortest frame or event from reset and not
  frames or events held back by a stalled stream, a full buffer, a long
  window or a wrap of the count. In the events proofs a queue model stands
  in for the trigger unit. `dv/formal/README.rst` gives each proof's
  assumptions and depth.
- `events_span` passed in 295 s alone on a shared core, but ran past
  `FORMAL_TIMEOUT` (600 s of wall-clock time) twice in its last step in a
  `make formal` at a load average of 8 to 12, so a heavily loaded machine
  can time it out.
- The `walk_bank` proof assumes the readout's side of the busy rule: a
  corrected hit reaches the time-walk unit only while its bank is in force
  or not yet freed. Its simulation twin checks that in every two- and
  eight-channel run.
- The `ram` testbench checks the rows of 128 x 64 macros only. The
  single 2,048 x 39 and 256 x 32 macros of the time-walk banks are
  checked through the unit and top-level benches, and the 2,048 x 39 one
  only in the 64-channel build, which has no coverage counters.
- The delay-line model makes no ENC_ERR edges, so no corrected hit carries
  ENC_ERR in the tests. In `tdc_walk` host_traffic two of the eight
  channels are calibrated, so only their hits are corrected, and borrows
  inside event windows are checked against the model but not counted.
- The busy release by a header is checked from the ports to a bound, not
  a cycle: busy while eight or more words ahead of the header wait, free
  from the cycle after it is transferred. During a run the accesses are
  checked with a six-cycle margin and the exact rule at the end of each
  epoch.
- `walk_measure` checks each segment's mean to 1 LSB plus three standard
  errors, which is loose where a segment holds few pairs (segment 11: 42
  pairs, mean -10.0 LSB against a fit error of -0.2 LSB, within its
  bound).
- The table order proof assumes that a build pass reads at most 2^N codes.
- The coincidence proof covers the unit alone: the assembler's flag timing
  is checked by a simulation assertion and the trigger unit's stamp by the
  top-level tests. Its reference rebuilds edge cycles the way the unit's
  history does. The copies of the source and hold-off that load with each
  selection are left out of the unit's gate condition, which we argue is
  harmless and did not prove.
- The delay-line model makes no ENC_ERR edges, so a leading edge flagged
  ENC_ERR makes a coincidence only in `tdc_regs` (counters). The streams of
  `tdc_coinc` source_switch_gated and source_switch_test_mode were seen to
  be equal, and each run is checked against the model, but no check
  compares the two runs.
- The resolution tag of a record is the resolution itself, so a code
  captured before a change and a change back, and still queued after both
  (within the 2^14-cycle age limit), counts in the new collection. The line
  and resolution are then the same as when the code was captured.
- The 64-channel testbenches build without coverage counters, so code that
  only a build with several groups elaborates is not counted in the
  coverage figures.
- In triggerless mode a full group buffer drops and counts the arbiter's
  records instead of stalling, which only happens after the stream has been
  stalled for thousands of cycles. In triggered mode the record waits in
  its channel FIFO, or is dropped and counted at once when a held window
  blocks the buffer. An aged record that wins the round robin is dropped
  and its grant is lost for that cycle.
- An event reads up to one index slot before its window and two after it.
- The time index is kept in flops, 128 entries of 15 bits a group (15,360
  flops in the 64-channel build).
- The RAM clock gates ignore test mode and reset, since the macros are not
  scanned and hold no reset.
- The 32-bit counters' saturation is not simulated (it needs 2^32 events),
  COINC_COUNT's included.
- The reference model does not count readout queue places itself. The
  APPLY runs tell it which boundaries find the queue full, and the rule
  that places are counted in a frame's last cycle is not tested.
- More than two new edges in one snapshot right after a snapshot with a new
  edge are reported as two edges without ENC_ERR, because the image of the
  earlier edge hides behind the encoder's third-transition flag. The
  specification states this limit.
- In the top-level tests late-corrected edges are checked within two taps
  of the model's code, and the 8 MHz hit-loss run lost no hit, so counted
  losses are exercised by `tdc8` backpressure, `tdc_regs` counters and the
  triggered runs above the lossless limit.
- Synthesis merges equal registers, so a per-group copy of a shared
  register survives only if synthesis is told to keep it.
