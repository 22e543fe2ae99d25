# Tewkesbury-TDC

Tewkesbury-TDC is the digital back end of a 64-channel time-to-digital
converter for time-of-flight and TOF-PET detectors. Each channel's tapped
delay line is an analog macro outside the block that delivers one registered
384-tap snapshot per clock. The block finds the edges in the snapshots,
stamps them with a common coarse count, converts tap positions into fine
times through per-channel calibration tables, and sends hit words in frames
or trigger events on a 64-bit AXI4-Stream. Triggers come from a pin or
from coincidences between channel pairs, the leading time of a TOT hit
can be corrected for time walk by a programmable function of its width, and
the hits of neighbouring channels can be replaced by one cluster word. A
host configures it over APB4.
Everything runs on one 575 MHz clock, and the reference flow is ASAP7.

This is release 1.0 with the first three later features, the coincidence
trigger, time-walk correction and clustering of neighbouring channels, and
rounded calibration tables. Every feature of release 1.0 is built, the
multi-lane output link and triple-redundant configuration are not, and no
data corruption or hang is known. The targets that are missed stand in the known issues at the end.

| Document | Contents |
|----------|----------|
| [Interface specification](doc/interface.rst) | ports, registers, word formats, rules and limits |
| [Design review](doc/design_review.rst) | the review of the microarchitecture and the tests that cover each finding |
| [Verification](doc/verification.rst) | testbenches, reference model, coverage and the measurements |
| [Implementation](doc/implementation.rst) | synthesis, timing, layout, power and clock gating |
| [Formal proofs](dv/formal/README.rst), [Mutants](dv/mutants/README.rst) | each proof and each mutant row |
| [Tools](tools/README.rst) | the tools behind each step, their versions and commands |
| [Register header](sw/tw_tdc_regs.h) | the software view of the registers |

## Block diagram

```
 i_tdl_snapshot ─► encoder ─► edge assembler ─► channel FIFO ─┐  x8 a group
                                   │ flags             ▲ decisions
                                   └─► cluster finder ─┘   ▼
                                   group arbiter ─► lookup ─► cluster slots ─► group buffer ─┐
                                                     ▲  │                                    │
                                                     │  ▼                    x8 groups       ▼
                                        table store ◄─ code-density                   frame merger
                                    (65 tables, 1 spare)  engine                             │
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
- Bubble-tolerant encoder with segmented ones counting over 16-tap
  segments, up to two transitions a snapshot, and an error flag for
  patterns it cannot resolve. Half resolution masks the odd taps and stops
  the clock of the encoder's odd half.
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
  bins counts 2^12 to 2^26 codes of one channel at a time, and the table,
  rounded to the nearest fine LSB, is built into the spare and swapped in.
  The rotation moves through the enabled channels and abandons a silent
  channel after a programmable timeout, counted in CAL_STAT.
- 512-hit group buffers with a time index of 128 slots of 128 cycles in
  flops. Frames of 4,096 cycles close when every group has passed their end
  or 1,024 cycles after it. Late hits are counted, never delayed.
- Triggered readout with a synchronized, stamped trigger, a 40-bit event
  number and a 16-deep trigger FIFO. Each group takes a window's start from
  the time index when the window is released, latches its stop when it
  passes the window end and holds both for up to 16 windows, so an event
  reads only its own window's hits. Overlapping windows, the stamp wrap,
  cuts, deadlines and drops follow the
  [interface specification](doc/interface.rst) (Triggered events).
- Coincidence trigger over up to 32 channel pairs, in every edge mode, with
  a programmable hold-off, COINC_COUNT and the `o_coinc` output. An
  internal trigger follows every rule of triggered readout.
- Time-walk correction of TOT hits by a piecewise-linear function of their
  width, 32 segments per channel, in two table banks that the host
  reprograms while the other is in force. The unit adds six cycles of
  latency and never takes a stream cycle.
- Clustering of neighbouring channels within a group of eight: edges of
  neighbouring channels within a window of 0 to 7 cycles, cut where
  CLUSTER_BREAK says, leave as one cluster word with the first channel,
  size, the earliest member's time, the summed TOT width and the mask of
  the members that arrived. Four slots a group, every loss counted per
  member, CLUSTER_COUNT and CLUSTER_MISSED.
- Frame and event headers with 40-bit numbers, trailers with hit count,
  lost count and CRC-32, and a registered skid buffer on the stream.
- APB4 register block with shadow configuration applied at frame
  boundaries, per-channel lost-hit counters and an interrupt.
- Clock gating per channel and per group, all through the one clock gate
  wrapper, and every RAM macro clocked only in the cycles it is read or
  written.

## Building and testing

The test command is `make ci`. It runs lint (Verilator and slang on the
three builds), every testbench in the simulator of record and in Verilator,
the elaboration check of synthesis, the coverage target over the Verilator
runs, the proofs and the mutant table. A run listed in a testbench's
`known_failing.txt` fails on a known issue below. `.ci/run` installs what is
missing and calls `make ci`. The tests, builds and runs share the cores
through one scheduler (`JOBS`, by default the core count). The tools behind
each step, their versions and the commands are described in
[Tools](tools/README.rst), and each testbench in
[Verification](doc/verification.rst).

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on the full, layout and proof builds |
| `make test` | every testbench in `dv/tb/`, in both simulators |
| `make test-NAME` | one testbench, e.g. `make test-tdc8` |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, over `make test` |
| `make formal` | proofs at the proof build's size, see [Formal proofs](dv/formal/README.rst) |
| `make mutants` | planted faults applied to copies of the tree, see [Mutants](dv/mutants/README.rst) |
| `make synth` | synthesis of the 64-channel design at the ASAP7 slow corner |
| `make synth-layout` | synthesis of the 8-channel build |
| `make power` | power of the 8-channel netlist in seven runs, see [Implementation](doc/implementation.rst) |
| `make pnr` | synthesis, layout of the 8-channel build at both corners, report check and equivalence of the routed netlist, outside CI |
| `make gate` | the synthesized 8-channel netlist (or the routed one, `GATE_NETLIST=.../6_final.v`) from an unknown state: reset and a triggerless run, outside CI |
| `make resolution` | time-difference resolution target, outside CI, see [Verification](doc/verification.rst) |

## Measured results

How each figure was measured, and on which tree, is described in
[Verification](doc/verification.rst) and
[Implementation](doc/implementation.rst). The bounds that the
specification states are in the [interface specification](doc/interface.rst).

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Hit loss, 64 channels, Poisson 4 MHz each, LEAD, stream ready 90% | no loss | 0 of 13,734 hits lost | `make test-tdc64` |
| Hit loss, 64 channels, Poisson 8 MHz each, LEAD, stream ready 90% | below 1e-3, every loss counted | 0 of 19,233 hits lost | `make test-tdc64` |
| Hit loss, as above in TOT mode (reported beside the target) | none stated | 0 of 12,825 hits lost | `make test-tdc64` |
| Trailer after the frame end, groups with every channel gated, stream ready | the specification's bound | 41 cycles (64 channels), 32 (8 channels) | `make test-tdc_power64` (idle_groups), `make test-tdc_power` (idle_groups) |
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
| Internal trigger stamp and `o_coinc`, 8 channels, pairs at every difference up to window + 1 | as specified | as specified in every run | `make test-tdc_coinc` |
| Time-walk correction, 64 channels, TOT at 4 MHz each, stream ready 90%, a bank switch and a reload of the free bank | every word matched, no hit lost | 18,871 words matched, 681 hits corrected, none lost | `make test-tdc_walk64` (walk64) |
| Walked pulses against a reference channel, time difference before and after correction | none stated (each segment's mean within 1 LSB plus three standard errors of the fit error) | before: mean 381.5 LSB, RMS 506.0 LSB; after: mean -2.4 LSB, RMS 27.6 LSB; every segment within its bound | `make test-walk_measure` |
| Timing by ideal clocks, 64 channels, slow corner | no negative slack | worst -50.7 ps, total -3,177 ps, 125 failing endpoints, 80 of them the lookup's hit into the cluster accumulator's width sums, none in the register block (clustering release -108.0 ps, -8,110 ps, 142) | `make synth` |
| Timing by ideal clocks, 8 channels, slow corner | no negative slack | worst -30.1 ps, total -30.1 ps, 1 failing endpoint, the arbiter's count into its first-level ages, none in the register block (clustering release -39.4 ps, -1,614 ps, 60) | `make synth-layout` |
| Clock by the estimate of the layout in synthesis | met | met, 9 ps to spare (64 channels), 11 ps (8 channels) | `make synth`, `make synth-layout` |
| Routing of the 8-channel layout | every net routed, no router DRC violation | every net routed, 0 router violations, 0 in the filled layout (47.4% utilization, 157,696 standard cells) | `make pnr` |
| Setup slack of the layout, WC / BC | no negative slack | +147.5 ps / +375.2 ps | `make pnr` |
| Hold slack of the layout, WC / BC | no negative slack | +31.2 ps / +9.7 ps, with 6,857 hold buffers | `make pnr` |
| Route from `i_trigger` to its synchronizer's first flop, WC / BC | at most 435 ps, a quarter period | 20.2 ps at WC, slack +400.9 ps / +418.8 ps (+410.3 ps by ideal clocks in synthesis) | `make pnr`, `make synth-layout` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized and routed netlists from an unknown state | every control output known after reset | both: every control output known, 48 of 48 hits matched | `make gate`, `make gate GATE_NETLIST=.../6_final.v` |
| Power, half resolution against full, 8 MHz a channel, total with the macros | at most 0.70 | 0.927 (0.875 of the cells; full 6.374 mW, 6.326 before clustering) | `make power` |
| Power, idle but enabled channels against 8 MHz a channel, total with the macros | at most 0.20 | 0.458 with the macros, 0.159 of the cells (idle 2.918 mW, 2.917 before clustering) | `make power` |
| Power with clustering off against the release before it, full run | no rise beyond the added cells' leakage (1.4 uW) | +0.048 mW (+0.059 mW on the clustering release, 0.020 mW of it the accumulator's loss-report flops); the cluster run draws 6.544 mW | `make power` |
| Line coverage of the RTL | at least 90% | 96.5% (3,270 of 3,388 lines) | `make coverage` |
| Branch coverage of the RTL | at least 90% | 96.8% (3,897 of 4,027 branches) | `make coverage` |
| Cover points of the test plan | every one hit | 20 of 20 | `make coverage` |
| Proofs at the proof build's size | every one passes | 17 of 17 pass: 13 unbounded by induction (the cluster proof among them, k = 2), the frames and events span proofs bounded at 20 cycles and their stream proofs at 17 | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 78 rows: 71 killed, 7 proved equivalent, none waived | `make mutants` |
| Clustering, 64 channels, clustered Poisson 4 MHz a channel, LEAD, stream ready 90% | every word matched, every loss counted | 6,233 words sent against 10,927 for the same traffic with clustering off (43% fewer), 3,129 cluster words carrying 7,823 hits, none lost | `make test-tdc_cluster64` (cluster64, cluster64_off) |
| Clustering, 8 channels, the cases of the specification | every word matched against the model | 27 of 27 runs in both simulators | `make test-tdc_cluster` |
| Cluster finder against an independent model of the rules, 8, 2 and 1 channels | every output matched cycle by cycle | 28 of 28 runs in both simulators | `make test-cluster_finder`, `test-cluster_finder_two`, `test-cluster_finder_one` |
| `make ci` on eight cores | half an hour | 21 minutes on a clean clone with an empty HOME (8 cores), 806 of 806 checks passing | `.ci/run` |
| `make ci` on two cores | well inside two hours | 61 minutes on a clean clone with an empty HOME, pinned to two cores, 806 of 806 checks passing | `JOBS=2 .ci/run` |

## Known issues

Each missed target names its row of the measured results, which holds the
figure.

- The last two later features of the statement of work (a multi-lane
  output link and triple-redundant configuration) are not built yet,
  because they come one at a time, each with its tests and sign-off.
- The calibrated-time rule for a cluster's earliest member is not
  exercised by any committed test, because no calibration table is swapped
  in within the clustering runs, so every member there is RAW and the RAW
  rule decides.
- Where a group's FIFOs may hold two hits or its buffer may be full, the
  specification leaves open whether a closing cluster finds a free slot,
  so in the random, stall and overload runs of `tdc_cluster` many clusters
  are checked only for a consistent outcome and counters.
- Timing by ideal clocks is missed in both builds (Measured results), on
  the lookup's hit into the cluster accumulator's width sums (-50.7 ps),
  the accumulator's allocation into the group buffer's input (-49.7 ps)
  and four smaller families at 64 channels, and on the arbiter's count
  into its first-level ages (-30.1 ps) at eight, because these families
  were not reworked, and their slack moves by up to 170 ps between runs of
  trees that differ elsewhere ([Implementation](doc/implementation.rst),
  Timing).
- The APB address decode into the register block's select passes in both
  builds of the final RTL, but it starts after the input delay of 700 ps,
  and in runs of trees that differ only in other units it missed the clock
  by up to 42.7 ps at eight channels.
- With clustering off the full power run is 0.048 mW above the release
  before clustering, more than the added cells' leakage, mostly in the
  lookup and record fields that carry the cluster decision and in the
  accumulator's loss-report flops, which stay on the group clock until
  the layout has checked the age-check path that gating them would
  lengthen ([Implementation](doc/implementation.rst), Power). The
  time-walk unit adds 0.006 mW of it, because synthesis leaves the count
  of its clearing pass on the free clock in this tree.
- The cluster proof follows a hit only to the group buffer's input, as a
  hit word or in its slot's entry, at two channels in LEAD mode and
  triggerless readout; the rest of the way to the stream is checked by
  its simulation twin only ([Formal proofs](dv/formal/README.rst)).
- The layout's hold slack at the fast corner (Measured results) relies on
  60 ps of extra margin into the output ports during global route repair,
  because the extracted clock tree reached an output register 47 ps
  earlier than the estimate while the port delays' clock is ideal, and a
  deeper tree could take more.
- About 3,200 hold buffers sit on the snapshot paths with 67 ps or more of
  hold slack left, because the snapshot's launch is modelled at one ideal
  latency for both corners, and the delay-line macro's clock insertion is
  not yet in its interface budget.
- `make power` measures the synthesized netlist, so the power of the hold
  buffers and of the clock tree is not in its figures.
- Half resolution misses its power target (Measured results), because its
  saving lies mostly in the delay line and its sampling flops outside this
  netlist, so the target is out of reach for a design that gates its logic
  on activity.
- Idle channels miss their power target with the macros and meet it for
  the cells (Measured results), because the kit's 18 RAM macros leak
  129 uW each whatever their size, 0.37 of the full figure, so the ratio
  with the macros cannot be met by the RTL
  ([Implementation](doc/implementation.rst), Power).
- An idle group still clocks its arbiter's count chain and oldest stamp
  and its buffer's input count, oldest stamps and scan pointers, because
  their values follow the coarse count, and reworking them onto the shared
  count would re-time logic that the span proofs cover.
- At EXTERNAL the coincidence trigger draws 0.7 uW at its three clock
  gates' clock pins beyond its cells' 0.5 uW of leakage, because clocking
  the group's flag gate from the group clock would put one gate behind
  another.
- "Every accepted hit leaves exactly once" is proved at reduced sizes, and
  its span and stream properties only to 20 and 17 cycles with a queue model
  for the trigger unit in the events proofs, so frames or events held back
  by stalls, full buffers, long windows or a count wrap are not covered
  ([Formal proofs](dv/formal/README.rst), Not proved).
- `events_span` (295 s alone on a shared core) ran past `FORMAL_TIMEOUT`
  (600 s of wall-clock time) twice at a load average of 8 to 12, so a
  heavily loaded machine can time it out.
- The `walk_bank` proof assumes the readout's side of the busy rule, which
  its simulation twin checks in every two- and eight-channel run.
- The table order proof assumes that a build pass reads at most 2^N codes.
- The coincidence proof covers the unit alone, with the assembler's flag
  timing checked by a simulation assertion and the trigger unit's stamp by
  the top-level tests, and its reference rebuilds edge cycles the way the
  unit's history does.
- The copies of the coincidence source and hold-off that load with each
  selection are left out of the unit's gate condition, which we argue is
  harmless and did not prove.
- The `ram` testbench checks only the rows of 128 x 64 macros, so the
  time-walk banks' 2,048 x 39 and 256 x 32 macros are checked through the
  unit and top-level benches, the 2,048 x 39 one only in the 64-channel
  build without coverage counters.
- No corrected hit carries ENC_ERR in the tests, and a flagged leading edge
  makes a coincidence only in `tdc_regs` (counters), because the delay-line
  model makes no ENC_ERR edges.
- In `tdc_walk` host_traffic only two of the eight channels are calibrated,
  so only their hits are corrected, and borrows inside event windows are
  checked against the model but not counted.
- No committed test takes a group's end markers while the merger's close
  cursor pops a switch to events, which the merger's item assertion
  allows. Only a probe outside the tree reached it, with the stream
  stalled for 45,000 cycles while the readout mode changed at three
  boundaries.
- The gate-level runs hold `i_trigger` low, so the synchronizer without
  reset and its mask are simulated only in the RTL.
- The busy release by a header is checked from the ports to the
  specification's bound rather than to the cycle, with a six-cycle margin
  during a run and the exact rule at the end of each epoch.
- `walk_measure` checks each segment's mean to 1 LSB plus three standard
  errors, which is loose where a segment holds few pairs (segment 11: 42
  pairs, mean -10.0 LSB against a fit error of -0.2 LSB).
- The streams of `tdc_coinc` source_switch_gated and source_switch_test_mode
  were seen to be equal and each run is checked against the model, but no
  check compares the two runs.
- A code captured before a resolution change and a change back, and still
  queued after both (within the 2^14-cycle age limit), counts in the new
  collection, because the record's tag is the resolution itself, with line
  and resolution then the same as at capture.
- The 64-channel testbenches build without coverage counters, so code that
  only a build with several groups elaborates is not counted in the
  coverage figures.
- In triggerless mode a full group buffer drops and counts the arbiter's
  records instead of stalling, which only happens after the stream has been
  stalled for thousands of cycles.
- In triggered mode a record waits in its channel FIFO, or is dropped and
  counted at once when a held window blocks the buffer, and an aged record
  that wins the round robin is dropped and its grant lost for that cycle.
- An event reads up to one index slot before its window and two after it.
- The time index is kept in flops, 128 entries of 15 bits a group (15,360
  flops in the 64-channel build).
- The RAM clock gates ignore test mode and reset, since the macros are not
  scanned and hold no reset.
- The 32-bit counters' saturation is not simulated, COINC_COUNT's included,
  because it needs 2^32 events.
- The reference model does not count readout queue places itself, so the
  APPLY runs tell it which boundaries find the queue full, and the rule
  that places are counted in a frame's last cycle is not tested.
- Four new edges in one snapshot right after a snapshot with a new
  edge are reported as two edges without ENC_ERR, because the image of the
  earlier edge hides behind the encoder's third-transition flag, a limit
  that the specification states.
- In the top-level tests late-corrected edges are checked within two taps
  of the model's code.
- The 8 MHz hit-loss run lost no hit, so counted losses are exercised by
  `tdc8` backpressure, `tdc_regs` counters and the triggered runs above the
  lossless limit.
- Synthesis merges equal registers, so a per-group copy of a shared
  register survives only if synthesis is told to keep it.
