Verification
============

The block is checked against one transaction-level reference model. Every
testbench runs in the simulator of record and in Verilator, and the coverage
target counts the Verilator runs. The proofs and the mutants complete the
set. Which tool runs each step, and how the runs share the cores, is
described in Tools, sections Steps and Tests.

Environment and reference model
-------------------------------

The top-level testbenches share one environment in ``dv/env``. It holds the
block in its harness, the delay-line driver, the check that the outputs stay
quiet in reset, and the bus helpers. The benches check the block against
the reference model and a delay-line model.

The delay-line model has uneven bins, bubbles, metastable taps and a bin
drift as the temperature rises. Coincidences are found from the model's true
edge cycles, and the time-walk unit is checked against the correction
computed from its definition.

The model forms clusters from the leading edges as the specification
describes them, cycle by cycle. Whether a cluster gets a slot depends on
when the group's earlier slots are freed, which the specification bounds
but does not fix. The scoreboard therefore first finds which clusters the
stream shows formed (their word was received) or missed (a member's hit
word was received). It then works through each group's clusters in close
order and decides, from those outcomes, whether each one had to be formed,
had to be missed, or could be either, and CLUSTER_COUNT and
CLUSTER_MISSED must agree with that. Where a channel FIFO may hold two hits
or the group buffer may be full, a slot is not taken as surely free.

The top-level benches bind the cover points of the test plan
(``dv/coverage``) and the simulation twins of the proofs (``dv/formal``).
The 64-channel benches are the exception, because they build without
coverage counters for the reason given in their ``coverage_off`` file. The
64-channel benches share one build, and so do the eight-channel top-level
benches, with a plusarg that picks the bench (Tools, section Tests).

Testbenches
-----------

Unit testbenches:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - What it covers
   * - ``encoder``, ``edge_assembler``, ``group_buffer``, ``formatter``
     - each unit alone
   * - ``table_store``, ``table_store_one_group``
     - the table store, also at one group
   * - ``cd_engine``, ``cd_engine_two_channel``
     - the code-density engine, also at the proof build's size
   * - ``clock_gate``
     - the gate wrapper, with gated and free registers exchanging data on
       the same edge
   * - ``ram``
     - both RAM wrappers over four macro rows against an array model, with
       stray addresses and data in the idle cycles
   * - ``walk``
     - the time-walk unit alone at 64, 8 and 2 channels against the
       correction computed from its definition, with random words, widths,
       stalls, resets and host accesses of the free bank, and the bank
       state alone with frame and event numbers started just before the
       40-bit wrap
   * - ``cluster_finder``, ``cluster_finder_two``, ``cluster_finder_one``
     - the cluster finder at 8, 2 and 1 channels against a step model of
       the clustering rules written apart from the RTL, every decision,
       allocation and count compared cycle by cycle: neighbours, breaks,
       merges, second edges, late edges, every window, four clusters
       closing at once, cuts, resets in mid-traffic and long random runs
       with random slot hold times
   * - ``walk_model``
     - the reference model's correction on hand-worked cases
   * - ``reg_header``
     - the C header against the register package

Top-level testbenches:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - What it covers
   * - ``tdc8``
     - the main path, edge modes, mode and resolution changes with hits in
       flight, span mismatch, late-corrected edges beside a second edge,
       stalls, reset under traffic and idle gating
   * - ``tdc_regs``
     - the registers and counters, also back-to-back transfers with no
       idle cycle (a write then a read, chained writes, a counter clear
       then a read), and transfers set up in the last reset cycle or cut
       by a reset of one to five cycles
   * - ``tdc64``
     - hit loss on 64 channels, and CONTINUOUS calibration under the
       64-channel load
   * - ``tdc2``
     - the two-channel, 16-tap proof build
   * - ``tdc_power``, ``tdc_power64``
     - the same traffic with and without gating, in both resolutions, on
       eight and 64 channels; the streams are compared and every GATED
       read is checked against a model of the gating rule
   * - ``tdc_cal``
     - every table and calibrated hit bit for bit, across swaps in bursts,
       timeouts, disables, resolution changes (also with the stream stalled
       at the change), resets, FROZEN, BYPASS and drift
   * - ``tdc_trig``, ``tdc_trig64``
     - triggered readout against the model's events: the bring-up script,
       overlapping windows, 16-trigger bursts, TRIG_LAT and TRIG_WIN at
       their limits, windows across a frame boundary and the stamp wrap,
       long stalls with queued events, a full readout queue, full buffers,
       readout-mode changes with queued events, further APPLY writes while
       a readout switch waits for a queue place, reset in mid-event, later
       windows that end at or before an earlier one's end, rates at and
       above the lossless limit, trigger pulses across the end of reset,
       and on 64 channels a switch to triggerless behind six queued events
   * - ``tdc_coinc``
     - the coincidence trigger on eight channels: pairs at every difference
       up to the window plus one in both orders, late-corrected edges at
       the window limit, several pairs in one cycle, hold-off bursts, pin
       edges beside internal triggers, windows around the coincidence,
       gated channels, triggerless numbering, source and pair changes at a
       boundary with flags in flight (also with ``i_test_mode`` forcing
       every gate open), the trigger unit asleep, a full trigger FIFO and
       reset in mid-traffic
   * - ``tdc_coinc64``
     - 32 time-of-flight pairs on 64 channels in triggered readout
   * - ``tdc_walk``
     - the correction on eight channels with every word checked against the
       model: widths below the base, at and inside every segment and past
       the last, both clamps and slope signs, borrows with BEFORE at a
       frame's and a window's first cycle, untouched RAW, TOT_OVF, LEAD and
       walk-off words, hits copied into overlapping events, bank switches
       with 16 events queued behind a stalled stream and switches back,
       free-bank traffic and reloads during TOT traffic with the stream
       toggling, every PSLVERR case, accesses in the first cycle after
       reset and through the clearing pass, accesses set up in reset or
       cut by a reset of one to five cycles, APPLY with hits in flight and
       reset in mid-traffic
   * - ``tdc_cluster``
     - clustering on eight channels with every word checked against the
       model: two and three neighbours in every edge mode, a break bit,
       merging open clusters, second edges of member channels, every
       window with neighbours at W and W + 1, boundaries with and without a
       setting change, all slots held in LEAD and TOT mode, clustering
       switched on and off with late-corrected edges at the boundary,
       readout and TRIG_LAT changes, overlapping windows, members lost at a
       full FIFO, entries drained after a long stall, triggered overload,
       random showers with tready toggling and reset in mid-traffic. The
       directed runs also check the model's clusters and slot verdicts
       against those worked out by hand.
   * - ``tdc_walk64``
     - TOT hits with the correction at 4 MHz a channel on 64 channels with
       the stream ready 90% of cycles, a bank switch and a reload of the
       free bank
   * - ``tdc_cluster64``
     - clustering on 64 channels with every word checked against the
       model: showers of one to four neighbouring channels at 4 MHz a
       channel in LEAD mode with break bits set and the stream ready 90% of
       cycles, the same traffic and seed with clustering off to count the
       words saved, and clusters over every group boundary (runs cut at
       channels 7 and 8, 15 and 16, and so on, with and without the unused
       break bits) in LEAD mode and in TOT mode, where TOT traffic at
       1.5 MHz a channel adds width sums and one saturates
   * - ``walk_measure``
     - the measurement of the correction (section Time-walk correction
       below)

In ``tdc_walk`` every busy state that a PSLVERR or a WALK_STAT read shows is
checked against the busy rule worked out from the stream.

Coverage
--------

``make coverage`` merges the counts of the Verilator runs and fails below
90% of lines or branches, and on any cover point that no run hits. It runs
in ``make ci``. The report (``build/test/coverage.txt``) gives the figure
per unit. Every unit is at or above 90% except these:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
   * - ``tw_coarse_timer``
     - 67.9%
   * - ``tw_formatter``
     - 75.0%
   * - ``tw_edge_assembler``
     - 89.5%

Their missed lines are mostly property declarations of the assertion
sections and the formatter's CRC matrix functions, which run at
elaboration. ``tw_coinc``, ``tw_walk`` and ``tw_walk_busy`` are at 100%.

No exclusion is used. ``dv/coverage/exclusions.tsv`` would hold one with its
reason, and ``dv/coverage/cover_points.tsv`` lists the cover points with the
run that hits each. Each simulator's job of a run removes and writes only
its own outputs. The coverage step fails, naming the run, when a Verilator
run of a bench built with counters has left no coverage file, so every run
is counted. The benches built without counters are listed in the report
with their reason.

The coverage and proof figures of the release are those of the eight-core
``.ci/run`` described under CI run times, on the final RTL.

Proofs
------

The proofs run at the proof build's size. What each one covers and assumes,
its depth and what is not proved are given in Formal proofs, sections
Results and Not proved.

Mutants
-------

The mutant table, the run of each row, the rows proved equivalent and the
waived row are given in Mutants, sections Equivalence proofs and Results.
The mutant figures of the release are those of the mutant step of the
eight-core ``.ci/run`` below, run again after the stale row left the table.

Measurements
------------

Hit loss and triggered readout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hit-loss, trailer and eight-channel triggered figures are release 1.0's
runs in the simulator of record, and the same runs pass on this release with
their checks. The 64-channel burst, the calibration and the coincidence
figures are this release's runs. The 64-channel burst lost no hit with its
seed, although its load lies above the lossless limit that the
specification states for 64 channels.

Calibration accuracy
~~~~~~~~~~~~~~~~~~~~

The accuracy run of ``tdc_cal`` writes the measured table for
``dv/tb/tdc_cal/check.py``, which needs NumPy and checks it against the
code-density error that it predicts.

Time-difference resolution
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make resolution`` runs outside CI. It builds the two-channel top with 384
taps in Verilator (``-O3``, no waveform), with a snapshot driver that takes
the delay-line model's bins (widest bin 2.26 and 2.29 times the average) and
builds each snapshot from their cumulative delays. The engine in the RTL
builds both tables from 2^25 codes per channel at uniform phases (seed 1,
fixed before the run). Calibration is then FROZEN, and each time difference
is measured on 8,192 pairs at random phases. ``dv/scripts/resolution_check.py``
computes the quantization limit from the same bins with NumPy (7.7 to 8.2
LSB, 3.3 to 3.5 ps).

The run takes about 84 million cycles, 28 minutes of simulation on one core,
and ran on the final RTL. The calibration edges stop when the measurement
starts, so the line never holds more edges than the encoder resolves.
``dv/scripts/resolution.sh`` fails on a nonzero exit, on any fatal or error
line and on a testbench failure in any of its logs.

Every step's mean error lies between 0.54 and 0.78 LSB, one offset that the
two tables share across the steps. ``dv/scripts/resolution_offset.py`` (run
by ``make resolution``) finds its cause from the same bins and the engine's
formula:

- With the rounded F(k), a single channel's calibrated times carry a mean
  offset of +0.002 LSB over 2,000 drawn tables, where the truncated formula
  of release 1.0 gave +0.505 LSB.
- The offset of a difference is the code-density error of two tables of
  2^25 codes. Over 2,000 drawn table pairs it has a spread of 0.289 LSB
  (T / sqrt(6 N) = 0.289), and 6% of the pairs reach 0.535 LSB, the smallest
  step's mean.

The measured offset is such a draw and not a bias of the formula, so
rounding leaves it in place.

Time-walk correction
~~~~~~~~~~~~~~~~~~~~

``walk_measure`` runs two channels of the two-channel top in TOT mode. One
channel sees pulses whose leading edge is delayed by a smooth function of
their random width, A s / (w + s), and the other is the reference. The
bench programs one bank with the function's values at the segment ends.
``dv/tb/walk_measure/check.py`` computes the piecewise-linear fit's error
over each segment with NumPy, and checks the mean of every segment with at
least 20 pairs, before and after correction, against the walk and against
the fit error.

The fit error is largest in the first segment, where the function is
steepest (mean -59.5 LSB, at most 90.3 LSB), and its mean stays below 5 LSB
from the fourth segment on. The measurement's own RMS error is 20.9 LSB,
with tables from 2^14 codes.

CI run times
------------

``bash .ci/run`` on a clean clone of the final tree with an empty HOME and
an otherwise idle machine passed all 806 checks (lint, elaboration, 17
proofs, the test runs in both simulators, coverage and 78 mutant rows)
in 21 minutes on eight cores, and in 61 minutes pinned to two cores, where
the core count sets the jobs.

``tools/test_times.tsv`` holds the measured time of each job, which the
scheduler uses to start the longest jobs first.
