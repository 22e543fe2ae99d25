Implementation
==============

The full design of 64 channels is synthesized and timed at the ASAP7 slow
corner and 575 MHz (``make synth``). The layout build is the eight-channel
design, which ``make pnr`` synthesizes, places, routes and checks, and whose
netlist ``make power`` measures. Which tool runs each step, its settings and
its log excerpts are described in Tools.

Synthesis
---------

Both runs below are of the clustering release. The eight-channel run is the
synthesis step of ``make pnr``, with four threads. The previous release's
figures, before clustering, are given beside them, and the last row is the
final RTL with the reset fixes of the register block and the trigger
input.

.. list-table::
   :header-rows: 1

   * - Figure
     - 64 channels (``make synth``)
     - 8 channels (``make synth-layout``)
   * - Cells
     - 856,239 (772,559 before)
     - 126,250 (116,847 before)
   * - Registers
     - 167,225 (152,789 before)
     - 27,762 (25,818 before)
   * - Area (um^2)
     - 163,686 (153,296 before)
     - 24,947 (23,638 before)
   * - Register bits behind clock gates
     - 98.7%
     - 98.6%
   * - Worst / total slack by ideal clocks, tree of the time-walk release
       before the timing work below
     - -100.8 / -8,961 ps (269 failing endpoints)
     - -50.8 / -753 ps (19 failing endpoints)
   * - The same, after the first five changes below
     - -100.6 / -2,538 ps (133 failing endpoints)
     - -37.7 / -432 ps (12 failing endpoints)
   * - The same, with the cluster fields in the package, before the last
       two changes below
     - -100.7 / -12,395 ps (634 failing endpoints)
     - -32.8 / -875 ps (45 failing endpoints)
   * - The same, release of the time-walk unit
     - -199.2 / -17,258 ps (257 failing endpoints)
     - +35.0 ps (no failing endpoint)
   * - The same, with clustering, before the clustering timing changes
       below
     - -70.8 / -1,650 ps (43 failing endpoints)
     - -22.7 / -108 ps (6 failing endpoints)
   * - The same, clustering release
     - -108.0 / -8,110 ps (142 failing endpoints)
     - -39.4 / -1,614 ps (60 failing endpoints)
   * - The same, final RTL (846,079 and 126,388 cells)
     - -50.7 / -3,177 ps (125 failing endpoints)
     - -30.1 / -30.1 ps (1 failing endpoint)

Clustering adds 83,680 cells and 14,436 registers at 64 channels, and 9,403
cells and 1,944 registers at eight. Every register of the cluster finder,
the cluster accumulator and the decision matchers is behind a clock gate.
The 64-channel run took 12 minutes and 6.7 GB on two threads.

The arbiter keeps eight copies of its count at 64 channels, one a group,
which we counted in the netlist.

Timing
~~~~~~

The figures by ideal clocks count wires by fan-out alone with no buffering,
so nets of high fan-out dominate them, and the eight-channel layout meets
the clock at both corners. How we read the two figures of a run is given in
Tools, section Timing.

These changes of earlier releases took away the families that led before:

- The register block takes a transfer's kind, write data and strobes in
  its setup cycle, so no APB input reaches a counter, an enable or a clock
  gate in the access cycle (104 endpoints at 64 channels).
- The channel FIFO's entry enables no longer wait for the pop, which
  carried the reset through the lookup's ready (62 endpoints).
- Each group keeps a copy of the arbiter's count that synthesis may not
  merge with another, and the oldest-stamp tree takes groups of four, so
  each stage has one compare level (99 endpoints).
- The trigger unit picks its room flags from compares registered a cycle
  earlier.
- The time-walk unit forms the 13 x 9 slope product as two 13 x 4 partial
  products in one stage and sums them in the next, and its base
  subtraction takes a carry select ahead of the table address.
- Every item cursor keeps the frame after next in a register, so that a
  close only selects the next frame number. The increments of a queue
  item's number start at the item register and share no adder with the
  close.
- The trigger unit reads the entry at its release pointer a cycle ahead,
  at both places that the pointer can take and with that cycle's push and
  clip applied, so the release compare starts at a register rather than
  behind the queue's read mux.

With clustering, these changes took away the families of the tree
before them:

- The group buffer keeps the stop pointer of the window being scanned in
  a register of its own, which follows both writes of the stop pointers,
  so the slot mux no longer sits in front of the end pointer (11
  endpoints at 64 channels).
- The register block's saturating counters select the high bits or
  their increment by the carry of the low bits (6 endpoints).
- The edge assembler tests the image window for each of its three bases
  and lets the restart decodes select the result (3 endpoints).
- The register block tests the refusals of an access on the address
  beside the decode, so only the final select follows the decode into
  ``sel_r`` (all 6 endpoints at eight channels).
- The cluster finder decodes its closing runs ahead of their register,
  so its slot assignment starts from flops (23 endpoints).

On the final RTL, 125 endpoints still fail at 64 channels:

- 80 start at the lookup's hit and end at the cluster accumulator's
  width sums (-50.7 ps), and 31 start at the accumulator's allocation
  flags and end at the group buffer's input hit (-49.7 ps). These are
  the only failing families that touch the clustering units.
- 11 start at the arbiter's count and end at its first-level ages
  (-1.6 ps).
- 3 more end at an encoder's count of new edges from the power
  controller's configuration delay (-49.4 ps), at the trigger unit's read
  pointer from the coarse count (-18.0 ps) and at the lookup's oldest
  stamp (-8.7 ps).

At eight channels one endpoint fails, the arbiter's count into its
first-level ages (-30.1 ps). The clustering release failed there at 60
endpoints, 52 of them the arbiter's count into the FIFO heads, which the
final RTL does not change. No endpoint of the register block fails in
either build, because its APB select picks the time-walk decision of the
setup cycle by a registered access phase rather than by the inputs. The
address decode into that select starts after the input delay of 700 ps,
and it missed the clock by up to 42.7 ps at eight channels in runs of
trees that differ from the final RTL only in other units.

Runs of two trees that differ by a few lines in one unit moved the worst
slack of unchanged units by up to 100 ps, so these figures are noisy.
Before clustering, two changes that touched neither the lookup nor the
group buffer's ready moved the family between them from -27.0 ps to
-199.2 ps. Here the arbiter's count into the FIFO heads failed at eight
channels only after changes in other units, and the 64-channel run of the
same tree before the finder change showed it and the lookup's oldest stamp
again (-116.0 ps worst). The
layout estimate of the final RTL meets the clock by 9 ps at 64 channels and
by 11 ps at eight, and its routed layout meets the clock with 147.5 ps to
spare at WC (section Layout).

Layout
------

``make pnr`` synthesizes the eight-channel build, places and routes it under
the stock OpenROAD flow scripts for ASAP7 with the settings in
``syn/pnr/``, checks the reports, and proves the routed netlist equal to the
RTL. The settings are one ``config.mk``, one SDC with separate minimum and
maximum delays on every port, and the macro placement script. The flow
itself, the report check and the earlier runs are described in Tools,
section Layout.

Floorplan
~~~~~~~~~

The floorplan is fixed, so a change of the netlist moves no macro. The die
is 190.08 x 313.92 um. ``syn/pnr/place_macros.tcl`` stands the 18 macros in
a spine of two columns back to back in the middle of the core, found by
master and sorted by hierarchical name.

- The seven register files and the first time-walk bank face west, and the
  nine table RAMs and the second bank east.
- Each pin edge faces a channel of 12.96 um that holds no rows (270 M5
  tracks for the 212 pins of a register file).
- Only the back edges, with the register files' rails, face each other. No
  macro is mirrored about the x axis, and the west column's pin edge sits
  just east of an M5 track.
- The first time-walk bank (256 x 32) fills the last 42 um of the west
  column, and the second stands above the table RAMs in the east column,
  which keeps 36 um.

The register files stay covered on M4 before detailed routing, because
without the cover the router left 2,259 violations along their pin edges on
this floorplan. The cover counts as a wire of minimum width. No row runs
under or over the spine (a halo of 8.64 um, the distance from the spine to
the core edge), because a hold buffer placed under the bottom corner of the
west column once sent a wire down the track just outside a register file's
pin edge, and its via's M4 landing reached 21 nm into the cover. Detailed
routing of that global route with the rows cut leaves no violation, and no
via between M4 and M5 in the final layout lands on a register file's pin
edge between two pins. The layout check fails on a macro that is not fixed,
overlaps another or stands in an orientation other than R0 or MY.

Hold is repaired with a margin of 20 ps, because register-to-register paths
lost up to 9 ps from the estimate to the extracted layout. The paths into
the output ports get 60 ps more while global route repairs hold, set before
it and taken off after it, because the extracted clock tree reached an
output register 47 ps earlier than the estimate while the port delays'
clock is ideal. Signoff reads the unchanged SDC.

Constraints
~~~~~~~~~~~

Both SDCs give every port a minimum and a maximum delay, and every
exception states its reason beside it. There are two:

- The reset's paths are left out of the layout SDC until placement has
  buffered the reset, and timed from clock tree synthesis on.
- The trigger pin is asynchronous, so no setup or hold check against
  ``i_clk`` means anything at the first flop of its synchronizer
  (``u_trigger.u_sync``, register ``chain_r`` bit 0, the pin's only load).
  Its hold check is left out. In place of the setup check, the route from
  the pin to that flop is bounded to 435 ps, a quarter period, with the
  clock latency left out (``set_max_delay -ignore_clock_latency``). The
  flop's setup time counts against the bound.

The stamp rule of the interface specification (section Triggered events)
takes the pin's own edge, so it holds only while this route is short. The
trigger's input delays are 0 ps against ``i_clk``, which has no source
latency. Against ``io_clk``, OpenSTA counts that clock's 300 ps of source
latency at the launch even with the latency left out, and the bound would
no longer measure the route. The path's slack is part of the synthesis
results and of the layout report at both corners, and the layout check
fails when it is missing or negative.

Results
~~~~~~~

The clustering release routed on this floorplan and these settings
unchanged, on its first RTL (the table below), on its RTL with the timing
changes and the accumulator's gate, and on the final RTL with the reset
fixes and the bounded trigger route. The final run gave 157,696 standard
cells, 47.4% utilization, 6,857 hold buffers (4,349 after the clock tree,
2,508 after global route), 0 router violations, 0 violations in the
filled layout, setup slack +147.5 ps at WC and +375.2 ps at BC and hold
slack +31.2 ps at WC and +9.7 ps at BC, and the routed netlist was proved
equal to the RTL. The trigger pin reached its synchronizer in 20.2 ps at
WC, with +400.9 ps of slack against its bound at WC and +418.8 ps at BC.
The run took 6.7 minutes on four cores of a machine that was running
simulations beside it, the equivalence check included. The table
gives the figures of the first run beside those of the run before
clustering:

.. list-table::
   :header-rows: 1

   * - Figure
     - Clustering release
     - Before clustering
   * - Cells from synthesis
     - 126,250 (27,762 registers)
     - 115,262
   * - Cells after layout
     - 158,887 standard cells (323,690 instances with taps, fill left out)
     - 143,269 (305,383)
   * - Utilization of the core
     - 47.6% (21,436 um^2 of cells, 5,919 um^2 of macros)
     - 44.4% (19,582 um^2 of cells)
   * - Hold buffers
     - 8,897 (6,155 after the clock tree, 2,742 after global route)
     - 6,264 (4,006 and 2,258)
   * - Router violations
     - 0 (11,883 in the first round, 37 in the fifth)
     - 0
   * - Worst hold slack at an output port, BC
     - +33.1 ps
     - +54 ps

The worst setup path at WC runs from ``i_paddr[4]`` to ``u_regs.sel_r[0]``,
the APB select that fails by ideal clocks in synthesis. The worst hold path
at BC runs from ``u_buffer.in_hit_r[25]`` of group 0 into row 2 of its RAM,
and the worst at an output port from ``u_regs.active_apply_r[24]`` to
``o_tdl_enable[0]``. The equivalence check proved ``6_final.v`` equal to
the RTL in 82 s with 4.0 GB.

In the run before clustering, about 3,200 of the hold buffers sat on logic
fed by ``i_tdl_snapshot``, whose paths ended with +67 ps of hold slack at
WC and +176 ps at BC. The snapshot is
launched by an ideal clock at the same latency at both corners, while the
encoder's registers are clocked through a tree whose delay changes with
the corner, so those paths are over-repaired. The right launch time is the
delay line macro's own clock insertion, which the interface budget does
not yet state.

The run took 14 minutes on four cores of a shared machine at a load
average of 10 to 19, from synthesis to the end of the equivalence check:
synthesis 1.5, floorplan and placement 4, clock tree synthesis and its
repair 3.6, global and detailed routing 2.2, and the equivalence check with
its reference 1.4.

Power
-----

``make power`` measures the eight-channel netlist at the typical corner.
The netlist is synthesized with every module kept, so that each cell belongs
to its unit. The simulator runs it with the kit's cell models, a testbench
configures the block over APB and drives snapshots from the delay-line
model, and OpenSTA turns the activity of a 1,500-cycle window into power.
The window starts 600 cycles after the first frame boundary, where the
configuration takes effect. The tool commands are given in Tools, section
Power.

Every run sets PWR_CTRL.idle_gate with idle_cycles at 64 and leaves
COINC_CTRL.source at EXTERNAL. Every run but cluster leaves clustering off,
and fails if a cluster word leaves or CLUSTER_COUNT is not zero after the
window. The runs without hits read GATED_LO at the window start and fail
unless every channel's gate is closed. The first four runs keep the
stimulus and window of release 1.0. No table is complete within these four
runs or the cluster run, so their hits leave RAW.

The tot and walk runs send the same Poisson pulses in TOT mode, with
calibrated hits, so that the time-walk correction has words to correct:

- The testbench first calibrates every channel in turn (Tools, section
  Power), and the traffic starts at the frame boundary after the last swap.
- Bank 1 holds a falling correction per channel (base 4,096 LSBs, shift 11,
  offsets from 3,200 to 3,480 LSBs at the base, falling to a few hundred at
  the widest pulses), and both runs put it in force. Only MODE.walk differs
  between them.
- Both runs fail if a hit word of the traffic leaves RAW. The walk run fails
  unless at least half of its hit words carry WALK, and the others fail if
  any does. In the walk run all 200 hit words of the traffic were corrected.

The cluster run sends showers over neighbouring channels in LEAD mode at
full resolution, with clustering on:

- CLUSTER_CTRL is written with the other settings (enable, a window of two
  cycles, no CLUSTER_BREAK bit), so it takes effect at the first frame
  boundary.
- Each shower, at a Poisson time, fires a run of two to four neighbouring
  channels, drawn at random within the group. Each edge lies within two
  clock periods of the shower's time, and the pulses are 2 to 20 ns wide as
  in the full run. The shower rate gives the eight channels a mean of
  8 MHz each.
- The run fails unless at least half of the traffic's hits leave as members
  of cluster words. In the window 61 cluster words carried 182 members and
  3 hits left as hit words. CLUSTER_COUNT read 62 and CLUSTER_MISSED 0.
- 187 pulses were placed against 206 in the full run, because a channel
  that is still inside a pulse refuses the next one.

Runs
~~~~

The now columns are of the final RTL. The requirement's figure is the
total with the macros, and the ratios against the two targets are given in
Tewkesbury-TDC, section Measured results. The before columns are the same
runs of the release before clustering.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Total with macros, before / now (mW)
     - Cells, before / now (mW)
   * - full
     - Poisson pulses at 8 MHz on every channel, full resolution, LEAD
     - 6.326 / 6.374
     - 3.671 / 3.721
   * - half
     - the same in half resolution
     - 5.860 / 5.910
     - 3.205 / 3.256
   * - idle
     - every channel enabled, no hits
     - 2.917 / 2.918
     - 0.590 / 0.592
   * - off
     - every channel disabled
     - 2.897 / 2.899
     - 0.570 / 0.572
   * - tot
     - the full run's pulses in TOT mode, calibrated, MODE.walk clear
     - 6.885 / 6.934
     - 3.879 / 3.931
   * - walk
     - the same with MODE.walk set
     - 7.069 / 7.116
     - 3.908 / 3.960
   * - cluster
     - showers of two to four neighbouring channels, 8 MHz a channel on
       average, LEAD, clustering on with a window of two cycles
     - 6.544
     - 4.093

Idle draws 0.159 of the full run's cells and 0.458 with the macros. Half
resolution draws 0.875 of the cells and 0.927 with the macros. The 18
macros draw 2.327 mW idle (2.32 mW of it their leakage of 129 uW each,
whatever their size), which alone is 0.36 of the full total.

Per unit (mW), measured before the accumulator's own gate, which took the
accumulator to 0.027 mW in the full run and 0.102 mW in the cluster run
and changed no other unit by more than a few uW. The before columns are
the full and idle runs of the release before clustering, repeated on that
tree (a scratch copy that is not part of the product), where they gave
6.326 and 2.917 mW again:

.. list-table::
   :header-rows: 1

   * - Unit
     - full before
     - full
     - idle before
     - idle
     - half
     - off
     - tot
     - walk
     - cluster
   * - encoder shared part (8 channels)
     - 0.256
     - 0.255
     - 0.005
     - 0.005
     - 0.227
     - 0.003
     - 0.253
     - 0.253
     - 0.259
   * - encoder even halves
     - 0.511
     - 0.509
     - 0.005
     - 0.005
     - 0.509
     - 0.003
     - 0.507
     - 0.507
     - 0.515
   * - encoder odd halves
     - 0.307
     - 0.305
     - 0.004
     - 0.004
     - 0.007
     - 0.003
     - 0.306
     - 0.306
     - 0.329
   * - edge assemblers
     - 0.669
     - 0.673
     - 0.026
     - 0.025
     - 0.671
     - 0.025
     - 0.684
     - 0.685
     - 0.679
   * - channel FIFOs
     - 0.140
     - 0.144
     - 0.003
     - 0.003
     - 0.144
     - 0.003
     - 0.149
     - 0.149
     - 0.151
   * - decision matchers
     -
     - 0.001
     -
     - 0.001
     - 0.001
     - 0.001
     - 0.001
     - 0.001
     - 0.031
   * - cluster finder
     -
     - 0.001
     -
     - 0.001
     - 0.001
     - 0.001
     - 0.001
     - 0.001
     - 0.244
   * - cluster accumulator
     -
     - 0.129
     -
     - 0.001
     - 0.129
     - 0.001
     - 0.130
     - 0.130
     - 0.151
   * - RAM macros (tables, group buffers, time-walk banks)
     - 2.232
     - 2.230
     - 1.940
     - 1.940
     - 2.230
     - 1.940
     - 2.551
     - 2.704
     - 2.046
   * - calibration histogram (three macros)
     - 0.426
     - 0.426
     - 0.388
     - 0.388
     - 0.426
     - 0.388
     - 0.455
     - 0.455
     - 0.407
   * - group buffer
     - 0.296
     - 0.292
     - 0.133
     - 0.134
     - 0.292
     - 0.134
     - 0.312
     - 0.312
     - 0.217
   * - arbiter
     - 0.179
     - 0.181
     - 0.092
     - 0.091
     - 0.181
     - 0.091
     - 0.267
     - 0.267
     - 0.217
   * - trigger unit
     - 0.027
     - 0.027
     - 0.027
     - 0.027
     - 0.027
     - 0.027
     - 0.027
     - 0.027
     - 0.027
   * - lookup
     - 0.163
     - 0.179
     - 0.001
     - 0.001
     - 0.179
     - 0.001
     - 0.229
     - 0.229
     - 0.164
   * - power controller
     - 0.120
     - 0.120
     - 0.001
     - 0.001
     - 0.120
     - 0.001
     - 0.121
     - 0.121
     - 0.131
   * - register block
     - 0.063
     - 0.065
     - 0.063
     - 0.065
     - 0.065
     - 0.065
     - 0.065
     - 0.065
     - 0.067
   * - code-density engine
     - 0.026
     - 0.026
     - 0.022
     - 0.022
     - 0.025
     - 0.009
     - 0.027
     - 0.027
     - 0.024
   * - time-walk unit, cells
     - 0.075
     - 0.075
     - 0.032
     - 0.032
     - 0.075
     - 0.032
     - 0.088
     - 0.116
     - 0.050
   * - time-walk bank state
     - 0.007
     - 0.007
     - 0.007
     - 0.007
     - 0.007
     - 0.007
     - 0.008
     - 0.008
     - 0.007
   * - item cursors (three)
     - 0.010
     - 0.014
     - 0.010
     - 0.014
     - 0.014
     - 0.014
     - 0.014
     - 0.014
     - 0.014
   * - merger
     - 0.028
     - 0.028
     - 0.018
     - 0.018
     - 0.028
     - 0.018
     - 0.032
     - 0.032
     - 0.023
   * - formatter
     - 0.043
     - 0.043
     - 0.008
     - 0.008
     - 0.043
     - 0.008
     - 0.051
     - 0.050
     - 0.022
   * - clock gate wrappers (every named gate)
     - 0.624
     - 0.630
     - 0.013
     - 0.013
     - 0.494
     - 0.014
     - 0.636
     - 0.637
     - 0.664


Half resolution saves 0.47 mW, almost all of it in the odd halves. The
saving of half resolution lies mostly in the delay line and its sampling
flops, outside this netlist, and the back end handles the same hits in
both resolutions. The tot run differs from the full run in more than the
edge mode. Its hits are calibrated, each TOT hit reads two codes from the
table RAMs and the histogram, and its window lies in a later frame, so it
is compared with the walk run only.

The gated registers that still load in an idle cycle, because their values
follow the coarse count, are the arbiter's count chain beside the ages and
its oldest stamp, the group buffer's input count, oldest stamps and scan
pointers, and the code-density engine's timeout count while it waits for
codes. The histogram's idle 0.388 mW is the leakage of its three macros.

The seven runs stay outside CI, because each takes minutes in the static
timing tool (5 to 13 minutes each on a shared machine, two at a time).

Clustering off
~~~~~~~~~~~~~~

The first measurement of the clustering RTL showed the runs with hits
0.163 to 0.171 mW above the release before it, most of it (0.129 mW) in
the cluster accumulator: its 70 inserted clock gates took the group clock
in every awake cycle, and the inputs of 192 of its registers followed the
lookup's hit bus. The accumulator's slot registers now sit behind a gate
of their own, open only in a cycle with a member, a counted loss, an
allocation, a completed slot or a pending write, and the member fields
reach them only with a member. That took the accumulator from 0.129 to
0.027 mW in the full run and the full run from 6.489 to 6.385 mW.

The full run of the clustering release was still 0.059 mW above the
release before clustering (0.048 mW on the final RTL), more than the added
cells' leakage (1.4 uW over the netlist), so clustering is not free while
it is off. Measured on the clustering release:

- The accumulator's loss-report stage (34 flops of report slots) stays on
  the group clock with enable multiplexers, 0.020 mW, because moving it
  behind the new gate would put the 17 report valids into the gate's
  enable in the cycle they arrive, on the arbiter's age-check path, which
  the layout has not been checked for. Three inserted gates draw 3.2 uW
  and the new gate 1.1 uW.
- The lookup draws 0.016 mW more, because each converted hit now carries
  its cluster decision. The channel FIFOs, edge assemblers, arbiter and
  named gates add 0.002 to 0.007 mW each with hits, because every record
  now carries its cluster flags.
- Without hits, the three item cursors draw 1.3 to 1.4 uW more each, the
  register block 1.9 uW more for the cluster registers and the top level's
  own cells 1.9 uW more. The cursors changed with the timing work, not
  with clustering.

Clustering on
~~~~~~~~~~~~~

The cluster run drew 6.520 mW on the clustering release (6.544 mW on the
final RTL), 0.135 mW more than the full run at a similar rate. Before the accumulator's gate it drew 6.571 mW, with the
finder at 0.244 mW, the accumulator at 0.152 mW (0.102 mW after the gate)
and the decision matchers at 0.031 mW. The RAM macros
draw 0.184 mW less and the group buffer 0.076 mW less, because 64 words
leave in the window instead of the full run's 203 hit words. The
formatter, merger and time-walk unit draw 0.021, 0.006 and 0.026 mW less
for the same reason.

Coincidence trigger at EXTERNAL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coincidence trigger at its reset source EXTERNAL was compared with the
same RTL with the feature taken out (a scratch tree that is not part of the
product), in the same four runs. Before the time-walk correction the RTL
drew 0.003 mW more in the full run (7.151 against 7.148 mW) and 0.006 mW
more idle, where the earlier RTL drew 0.126 and 0.129 mW more.

The feature's 1,147 registers are all behind gates that synthesis inserted:
230 in the coincidence unit, 899 in the register block for its
configuration, pending flag and COINC_COUNT, 16 leading-edge flags and two
bits of the trigger unit's previous-frame source. None of the feature's
signals changes in the window except the free clock inputs of its three
clock gates. The added cells draw 1.9 uW, of which 0.5 uW is leakage,
0.7 uW is at the three gates' clock pins, and the rest is one transition
per net that the activity file counts at its end. The remaining few
microwatts per unit, up and down, are synthesis mapping the same logic
differently in the two trees.

Time-walk correction with MODE.walk clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs full and idle were repeated on the tree before the time-walk
correction (a scratch tree that is not part of the product), with the same
stimulus and the same pulses. Per unit (mW):

.. list-table::
   :header-rows: 1

   * - Unit
     - full before
     - full now
     - change
     - idle before
     - idle now
     - change
   * - RAM macros
     - 2.397
     - 2.656
     - +0.258
     - 2.068
     - 2.327
     - +0.258
   * - time-walk unit, cells
     -
     - 0.064
     - +0.064
     -
     - 0.028
     - +0.028
   * - time-walk bank state
     -
     - 0.007
     - +0.007
     -
     - 0.007
     - +0.007
   * - register block
     - 0.048
     - 0.061
     - +0.012
     - 0.048
     - 0.060
     - +0.012
   * - encoders, shared part
     - 0.960
     - 1.019
     - +0.058
     - 0.005
     - 0.005
     - +0.000
   * - edge assemblers
     - 0.662
     - 0.701
     - +0.039
     - 0.030
     - 0.027
     - -0.003
   * - channel FIFOs
     - 0.132
     - 0.142
     - +0.010
     - 0.003
     - 0.003
     - +0.000
   * - power controller
     - 0.171
     - 0.176
     - +0.005
     - 0.086
     - 0.090
     - +0.004
   * - lookup
     - 0.162
     - 0.163
     - +0.001
     - 0.001
     - 0.001
     - +0.000
   * - group buffer
     - 0.434
     - 0.433
     - -0.001
     - 0.358
     - 0.357
     - -0.001
   * - merger
     - 0.028
     - 0.028
     - +0.000
     - 0.018
     - 0.019
     - +0.000
   * - formatter
     - 0.043
     - 0.043
     - +0.000
     - 0.008
     - 0.008
     - +0.000
   * - clock gates
     - 0.387
     - 0.393
     - +0.006
     - 0.004
     - 0.005
     - +0.001
   * - coarse timer
     - 0.014
     - 0.016
     - +0.002
     - 0.014
     - 0.016
     - +0.002
   * - all other units
     - 1.713
     - 1.717
     - +0.004
     - 0.628
     - 0.626
     - -0.002
   * - total
     - 7.151
     - 7.617
     - +0.466
     - 3.273
     - 3.579
     - +0.306

The half and off runs rise by 0.465 and 0.306 mW against 6.682 and 3.253
mW, as full and idle do, and were not repeated per unit on the older tree.
We trace the rise as follows:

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
  gate) and the gates 17 uW. The bank state adds 7 uW (3 uW of registers
  and 4 uW at its 20 gates).
- The register block draws 12 uW more for WALK_CTRL0, WALK_CTRL1, WALK_ADDR
  and the walk bits of MODE. These are 73 registers, nearly all behind 13
  gates that synthesis inserted, whose clock pins take the free clock.
- The hit record carries the walk selection from the edge assembler to the
  group buffer, and the front-end configuration carries it from the
  register block through the power controller and the encoder. With hits
  this costs 58 uW in the encoders, 39 uW in the edge assemblers, 10 uW in
  the channel FIFOs, 5 uW in the power controller and 1 uW in the lookups.
  Most of it is in registers clocked in every cycle of an awake channel:
  the encoder's configuration stages (8 registers a channel, see section
  Gating) and the assembler's copies, of which the configuration and the
  new edges load with every snapshot (14 registers and 4 inserted gates a
  channel). Idle, the channels are gated and only the power controller's
  4 uW remain.
- The clock gates draw 6 uW more in the full run and 0.5 uW more idle. The
  two bank gates take the free clock, and the channel clocks drive the
  added registers. The coarse timer draws 2 uW more in both runs with the
  same registers and gates, which we did not trace further. The remaining
  few microwatts per unit, up and down, are synthesis mapping the same
  logic differently in the two trees.

Time-walk correction with MODE.walk set
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walk run draws 0.177 mW more than the tot run:

.. list-table::
   :header-rows: 1

   * - Part
     - tot
     - walk
     - change
   * - bank 1 macro, internal power
     - 0.000
     - 0.155
     - +0.155
   * - time-walk unit registers
     - 0.041
     - 0.051
     - +0.010
   * - time-walk unit logic
     - 0.007
     - 0.016
     - +0.009
   * - time-walk unit clock gates
     - 0.028
     - 0.032
     - +0.004
   * - clock gates of the banks
     -
     -
     - +0.001

The bank in force is read once for each of the 200 corrected hits, about
2.0 pJ a read. Bank 0 stays unclocked. Apart from these, no unit changes by
more than 0.5 uW.

Gating
------

The gates that the block has and when each opens are specified in the
interface specification, section Power, and in the power subsections of
Coincidence trigger, Time-walk correction and Clustering. These are the choices behind
them:

- Every register bank that loads on an enable is clocked through a clock
  gate, and no register outside the encoder loads in a quiet cycle of an
  awake channel. The edge assembler's tracking state loads only on
  snapshots with a transition or a level change, and record registers load
  on valid records. Synthesis inserts the gates of enabled banks (Tools,
  section Synthesis).
- The encoder is built as an even-tap and an odd-tap half from its input,
  and full resolution adds the halves' counts. In half resolution the odd
  taps are masked and the odd half's clock is closed (241 register bits of
  a 384-tap channel).
- Each channel FIFO holds its entries behind one gate of its own.
- Every RAM macro is clocked only in the cycles it is read or written. The
  group buffer RAM's write port is clocked behind the group clock, so an
  idle group toggles none of its gates. Its read port, the calibration
  tables and the histogram keep the free clock, because the buffer scans
  and the engine run while a group is closed. The histogram once had a
  gate in front of its row gates, and every RAM clock now passes one gate
  level, at the cost of a small power at the row gates' clock pins while
  the engine waits.
- The trigger unit holds its registers, behind a gate of its own, while
  the block is triggerless and its queue is drained.
- The register block's trigger count and calibration abandon count each
  have a gate of their own, open in the cycle of their event, because
  synthesis can fold the event into the increment and leave a count on
  the free clock. In some runs it did so with the abandon count (16 bits)
  and the time-walk unit's clearing-pass count (9 bits), which has no gate
  of its own.
- The group's leading-edge flag gate of the coincidence trigger takes the
  free clock. Clocking it from the group clock would save most of the
  0.7 uW at the three gates' clock pins, but puts one gate behind another.

The encoder's configuration stages once loaded each only when its input
differed from it, which leaves the same value as loading it always, so
synthesis dropped the enable and clocked these 100 registers a channel in
every awake cycle. They now shift together behind a gate of their own, open
while any stage differs from the one before it. The power controller's
configuration delay is the same circuit, so both are one module
(``tw_cfg_delay``) with the type and depth of its stages as parameters.

The trigger unit's queue had about 17 inserted gates an entry on the free
clock, and its pointers and pending flags had none, so holding the queue by
enables saved nothing. One gate of the unit's own now clocks the queue, its
readers, the windows and the stale horizon, and is closed while the block
is triggerless with the queue drained. The arbiter's oldest-stamp tree
loads only while its inputs can hold an age, and the group buffer's time
index, held windows and read stages, the code-density engine's increment
stages and build pass, and the power controller's configuration
delay and idle state each have gates of their own. The count chain beside
the arbiter's ages and the group buffer's span registers still load every
cycle, because their values follow the coarse count.
