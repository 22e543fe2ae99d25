Tewkesbury-TDC interface specification
======================================

Tewkesbury-TDC is the digital back end of a 64-channel time-to-digital
converter. Each channel's tapped delay line is an analog macro outside the
block that delivers one registered 384-tap snapshot per clock. The block finds
the edges in the snapshots, stamps them with a common coarse count, converts
the tap positions into calibrated fine times, and sends hit words in frames or
trigger events on a 64-bit AXI4-Stream. A host configures it over APB4.

This document states what is seen at the ports and registers. It is the
reference for the transaction-level model and the tests.

Ports
-----

Every port is synchronous to ``i_clk`` except ``i_trigger``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - 575 MHz clock (T = 1.739 ns), also clocks the delay-line macro
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_test_mode``
     - in
     - 1
     - forces every clock gate open
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1 each
     - APB4 ready and error
   * - ``i_tdl_snapshot``
     - in
     - NUM_CHANNELS x NUM_TAPS
     - registered snapshot, channel c in bits [c*NUM_TAPS +: NUM_TAPS]
   * - ``i_tdl_activity``
     - in
     - NUM_CHANNELS
     - one cycle ahead of the snapshot, set when it holds a transition or
       its tap 0 level moved
   * - ``o_tdl_enable``
     - out
     - NUM_CHANNELS
     - delay-line enable per channel
   * - ``o_tdl_half_res``
     - out
     - 1
     - odd taps disabled
   * - ``i_trigger``
     - in
     - 1
     - asynchronous trigger pulse, at least two clock periods wide
   * - ``o_coinc``
     - out
     - 1
     - registered, high for two cycles for each internal trigger
   * - ``o_axis_tdata``
     - out
     - 64
     - AXI4-Stream data
   * - ``o_axis_tvalid``, ``o_axis_tlast``
     - out
     - 1 each
     - AXI4-Stream valid, last word of a frame or event
   * - ``i_axis_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, registered

The top module is ``tw_tdc`` with parameters ``NUM_CHANNELS`` (64, 8 or 2)
and ``NUM_TAPS`` (384, or 16 for the proof build). Channels form groups of
eight (of NUM_CHANNELS when fewer).

Clock, reset and time base
--------------------------

There is one clock and one reset, so a reset always resets the whole block.
While ``i_rst_n`` is low the block accepts nothing: ``o_pready`` and
``o_axis_tvalid`` are low, and snapshots and triggers are ignored. Reset
returns every register, counter, pointer and valid bit to its reset value.
RAM contents are not reset and are never read before they are written. The
first APB access after reset is served normally, also in the first cycle
after reset. An access whose setup cycle lies in reset, or whose access
phase a reset cuts, is served as an access set up in the first cycle after
reset. A write then takes effect and a read returns its register, and
PSLVERR comes only where such an access would get it. The level of
``i_trigger`` at the last rising edge of reset counts as old, so a pulse
that is already high then makes no trigger, and the next rising edge of the
pin does.

The coarse count is 52 bits wide, a 40-bit frame number above a 12-bit cycle
within the frame. It is 0 in every cycle that ends with ``i_rst_n`` sampled
low, so a testbench reproduces it with a counter that is cleared at every
rising edge where ``i_rst_n`` is low and incremented at every other. "Cycle
n" below is the clock period in which the count is n, and its time is
measured from the rising edge that starts it. A frame is 4,096 cycles: frame
m holds cycles 4096 m to 4096 m + 4095. The frame boundary is the rising edge
that starts the first cycle of a frame.

Delay-line snapshots
--------------------

The hit signal of a channel enters its line at tap 0 and travels toward
higher taps. The macro samples the line at the rising edge that ends a cycle
and delivers the snapshot two cycles later. The snapshot on
``i_tdl_snapshot`` while the count is n therefore shows the edges of cycle
e = n - 3, and ``i_tdl_activity`` for it is on the port while the count is
n - 1.

An edge at time tau after the start of cycle e has travelled k taps when it
is sampled, where k is the number of taps whose cumulative delay is below
T - tau. Taps 0 to k - 1 then hold the signal's new level. k is the raw
code. One clock period spans between 193 and 384 taps of the line at every
corner, so an edge is visible in at most two successive snapshots: first at
k, then at about k + P in the next one when that is still on the line (P is
the line's span in taps).

The block finds transitions by counting the ones in segments of 16 taps. A
segment that is all ones or all zeros is clean. A partial segment holds a
transition, and its code is the segment's first tap plus the number of its
taps that hold the newer level (the level on the tap 0 side). A transition
at a segment boundary leaves two clean segments of different level and is
reported at the boundary tap. Bubbles are absorbed this way: where taps
within three taps of a transition are swapped so that each level keeps its
count, the code is the clean k. A bubble across a segment boundary shows as
two neighbouring partial segments between clean neighbours of different
level, and is merged into one transition counted over both. Metastable taps
next to a transition move the code by the number of taps that resolved to
the other level.

A bubble is merged across a boundary only while each of the two segments
holds at most three taps of the other segment's clean level. When segment 0
is partial, the tap 0 level is the level that fills more of the segment's
lower half than of its upper half. A partial last segment always counts as
one transition. Metastable start taps show as a transition at a code no
higher than the number of taps that resolved to the new level, which the
block cannot tell from a real edge at tap 1 to 3.

In half resolution the odd taps carry no information and are ignored. Only
even taps are counted, and the code is the segment's first tap plus twice
the number of its even taps that hold the newer level. Codes are then even,
an edge at an odd k is reported at k + 1, and an edge at the last tap is
not seen.

The encoder reports the level at tap 0 and the two transitions nearest tap
0. A snapshot it cannot resolve is counted as an encoder error (register
ENC_ERR) and flagged on its hits. The patterns that are resolved exactly
are:

- no transition, or transitions in different segments with at least one
  clean segment between them;
- a transition whose bubbles are at most three taps wide;
- an edge at tap 0 (no transition yet, the tap 0 level shows it) or at the
  last tap.

A partial segment between clean neighbours of the same level holds two
transitions (a pulse narrower than a segment) and is an encoder error. The
transitions of an unresolved segment are not reported. The snapshot's other
transitions are reported with ENC_ERR set.

Edges
-----

Every edge of the hit signal is reported once, from the first snapshot that
shows it. The edge assembler of each channel decides which transitions are
new from these facts:

- the number of new edges is odd exactly when the tap 0 level changed since
  the previous snapshot;
- an edge reported at code r in one snapshot appears again at about r + S in
  the next, where S is the channel's measured image distance, and is then
  old. A transition matches when its distance from r lies between
  min(S, P0) - 12 and max(S, P0) + 12 taps (P0 only once measured). The
  tolerance covers the spread of the image distance along an uneven line.

Everything else nearest tap 0 is new, up to two per snapshot. When the
parity says no edge is new, an unmatched transition is taken as old. Any
other disagreement, or a third new edge, is an encoder error, and the edges
are still reported with ENC_ERR set. A third new edge is seen only from the
transitions the encoder reports: when an image of the previous snapshot's
edge lies beyond the second transition, two new edges explain the snapshot
as well as four, and no error is flagged.

An edge whose start taps were metastable at the sampling edge can be missed
in its own snapshot and first seen in the next at a code at or beyond P0,
the number of taps one period spans from tap 0. Such a late edge is moved
back to its own cycle e and P0 is subtracted from its code, so every
reported code lies in [0, P0).

S and P0 start from TDL_SPAN after reset, after a change of resolution and
after an applied change of TDL_SPAN. A sample q - r is taken when the tap 0
level is unchanged, exactly one transition q is visible with no error, and
the previous snapshot had exactly one new edge r below q. S follows every
sample with a weight of 1/16. P0 follows only samples with r of two taps or
less: the first such sample sets it, and later ones are weighted 1/4. S and
P0 are kept with four and two fraction bits. Both start at TDL_SPAN + 1/2,
the first P0 sample sets P0 to that sample + 1/2, and a later sample moves X
to X + (sample - floor(X)) / 16 for S and / 4 for P0. The rules use floor(S)
and floor(P0). Until P0 has been measured no late correction is made, so a
late edge seen before that keeps its code and is reported one cycle late. A
channel keeps its measured S and P0 when it is disabled and enabled again.

The first enabled snapshot after reset or after a disabled one has no
history, so every transition it shows is new (a third one is an encoder
error). This includes the image of an edge from the disabled cycle before
it, which is then handled as a late edge.

Two edges of one channel are resolved exactly when they are at least 32
taps apart on the line, which is about 200 ps.

The 16-tap proof build keeps these rules. Its line shows an edge only while
the code is 1 to 15, and never an image. An edge that only moves the tap 0
level is a parity disagreement, so it is counted as an encoder error and
gives no hit.

Edge modes
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - MODE.edges
     - Hits
   * - LEAD (0)
     - one LEAD hit per rising edge
   * - LEAD_TRAIL (1)
     - one LEAD hit per rising edge and one TRAIL hit per falling edge
   * - TOT (2)
     - one TOT hit per pulse, with the time of the rising edge and the
       width to the next falling edge

In TOT mode a pulse overflows when a snapshot's cycle e minus the rising
edge's cycle exceeds TOT_MAX, with TOT_MAX taken from that snapshot's
configuration. It then leaves at once as a TOT hit with TOT_OVF set and the
width field all ones (2^21 - 1), and the falling edge that later ends it is
dropped without an error. A falling edge that comes more than TOT_MAX cycles
after its rising edge gives the same overflow hit. A late falling edge
counts at its corrected cycle, so a pulse that it ends within TOT_MAX
cycles of the rising edge leaves as a normal TOT hit. A rising edge while a
pulse is open closes that pulse as an overflow hit and opens a new one. A
falling edge with no open rising edge is dropped and counted as an encoder
error. When a channel is disabled, or leaves TOT mode, an open pulse leaves
at once as a TOT hit with TOT_OVF. ENC_ERR on a TOT hit is set when the
snapshot of its rising edge or the snapshot that closed it had an error.

Conversion
----------

Each channel has a calibration table F of 384 entries of 12 bits, built by
the code-density engine. F(k) is the time from the edge to the sampling
edge in units of T/4096, clamped to [1, 4095]. A hit is converted as
follows.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Case
     - Fine field
     - Width field (TOT hits)
   * - calibrated
     - 4096 - F(k)
     - cycles x 4096 + F(k_lead) - F(k_trail), at least 0
   * - raw (table not valid, or calibration bypassed)
     - k, flag RAW
     - cycles in bits 23:12, k_trail in bits 11:0
   * - TOT_OVF
     - as for the leading edge
     - 2^21 - 1

cycles is the trailing edge's cycle minus the leading edge's cycle. The hit
time is (e + fine / 4096) T from the start of cycle 0. Both edges of a TOT
hit are converted with the same table. After reset no table is valid, so
every hit is RAW until the engine has swapped in the channel's first table.

A hit is processed entirely under the configuration in force during its
cycle e (before a late correction moves it), whatever the registers say
when it reaches later stages.

Output stream
-------------

Words
~~~~~

Every word is 64 bits with a type tag in bits 63:62. Tag 00 marks a cluster
word (section Clustering).

.. list-table:: Hit word (tag 10)
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 63:62
     - 10
   * - 61:56
     - channel
   * - 55:54
     - edge: 0 LEAD, 1 TRAIL, 2 TOT
   * - 53
     - RAW
   * - 52
     - ENC_ERR
   * - 51
     - TOT_OVF
   * - 50
     - WALK: corrected for time walk
   * - 49
     - BEFORE: the corrected time lies before the frame or window start
   * - 48
     - 0
   * - 47:36
     - coarse: cycle within the frame (e mod 4096), or offset from the
       window start in an event
   * - 35:24
     - fine
   * - 23:0
     - width (TOT hits), 0 otherwise

.. list-table:: Header word (tag 01)
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 63:62
     - 01
   * - 61
     - 0 frame, 1 event
   * - 60
     - CUT: the event window was cut at a configuration change
   * - 59:40
     - trigger stamp, bits 19:0 of the trigger's cycle (0 for frames)
   * - 39:0
     - frame number or event number

.. list-table:: Trailer word (tag 11)
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 63:62
     - 11
   * - 61
     - 0 frame, 1 event
   * - 60
     - LOST_SAT: the lost count saturated
   * - 59:46
     - hit word count of the frame or event
   * - 45:32
     - lost count, saturating at 2^14 - 1 (LOST_SAT is set only when more
       hits than that were lost)
   * - 31:0
     - CRC-32

The CRC is the IEEE 802.3 CRC-32 (reflected, initial value all ones, final
inversion), the same as zlib's, over the header and hit words of the frame
or event, each word taken as eight bytes with bits 7:0 first. ``tlast`` is
set on every trailer and on no other word.

Triggerless frames
~~~~~~~~~~~~~~~~~~

In triggerless mode the block sends every frame, from frame 0 after reset,
with no frame number skipped, also when no channel is enabled: a header,
the hit words of every hit whose cycle e lies in the frame, and a trailer.
Within a frame the order of the hit words is not specified. The hits of one
channel and edge type never leave in an order other than their time order,
except a late-corrected edge, which may follow a later edge of its channel.

A frame is closed when every group has passed its end and the merger has
taken the group's hits of the frame, or 1,024 cycles after its end,
whichever is first. The merger takes a hit only when the output can accept
a word, so hits that a stalled stream keeps in the group buffers past the
deadline are counted lost. A group has passed the end of frame m when
every hit with a cycle before 4096 (m + 1) has reached its buffer. In LEAD
and LEAD_TRAIL modes that is a fixed few cycles (FE_LATENCY, 12, plus the
lookup) after the frame end; in TOT mode an open pulse holds it back until
the pulse ends or overflows. With the stream ready and no backlog, the
trailer of a frame leaves within 64 cycles of its end in LEAD and
LEAD_TRAIL modes.

A hit that reaches the merger after its frame was closed is never sent. It
is counted lost. While the stream is stalled, frames still close at their
deadlines, and are sent later with their late hits counted lost. The output
sends one word a cycle whenever a word is ready and ``tready`` is high.

Triggered events
~~~~~~~~~~~~~~~~

A rising edge of ``i_trigger`` is synchronized and stamped with its cycle
t, the cycle that ends with the first rising edge of ``i_clk`` at which the
pin is high. An edge that arrives within the setup time of that clock edge
may be stamped t + 1. That setup time is counted at the pin. It is the
route from the pin to the synchronizer's first flop and the flop's own
setup, and the route is held below a quarter period (435 ps, clock
latency left out) at every corner. The pin must stay high for at least two cycles and
low for at least two cycles between triggers. Every trigger taken takes the
next 40-bit event number (the count of triggers taken since reset, from 0, in
either readout mode), so TRIG_COUNT holds the low 32 bits of the next
trigger's number, and a dropped trigger shows as a gap. With COINC_CTRL at
its reset value every rising edge of the pin is taken. Internal triggers
and the choice of source are described in section Coincidence trigger.

A trigger makes an event only when the readout mode in force in its cycle
t is TRIGGERED. A trigger in triggerless mode uses up its number and is
otherwise ignored. The window of a trigger is the cycles [t - TRIG_LAT,
t - TRIG_LAT + TRIG_WIN), with TRIG_LAT and TRIG_WIN in force in cycle t.
TRIG_WIN 0 gives an empty event.

An event is a header, the hit words of every hit whose cycle e lies in the
window, and a trailer. The header holds the event number, bits 19:0 of t
and the CUT flag. A hit word's coarse field is (e - s) mod 2^20, where s is
the start of the window after any cut. It is below TRIG_WIN and fits the
12-bit field. A hit lying in several windows is sent once in each of their
events, and events leave in trigger order. A hit that no window matches is
discarded and not counted.

Windows are cut at the frame boundaries where the active MODE.readout or
TRIG_LAT changed, so a hit is only matched with triggers taken under its
own configuration:

- a window that starts before the last such boundary at or before t starts
  at that boundary instead;
- a window that ends after the first such boundary after t ends at that
  boundary instead;
- a window that lies wholly before its cut is empty.

A cut event has CUT set in its header. A change of TRIG_WIN alone cuts
nothing.

When the readout mode changes to TRIGGERED at boundary B, the frames that
end at or before B are sent, then the events of the triggers from B on.
When it changes to TRIGGERLESS at B, the events of the triggers before B
are sent, then every frame from the one that starts at B. No frame is sent
for the cycles in triggered mode. The events and frames around a change
share the order rules above, so a frame after a run of events waits for
the last event's close.

An event closes when every group has passed its window end (as for frames)
and the merger has taken the group's hits of the event, or at its deadline,
whichever is first. Hits that a stalled stream keeps in the group buffers
past the deadline are counted lost, as for frames. The deadline is
TRIG_WIN + 1,024 cycles after the latest of the trigger's arrival, its
window's end and the previous event's close, so each of a burst of queued
events gets its full time. We count the arrival at cycle t + 7 and let the window end and
the previous close add up to eight cycles, so an event is closed at the
latest TRIG_WIN + 1,032 cycles after the latest of t, its window end and the
close of the event or frame before it. Hits that reach the output after the
close are counted lost. An event whose window ends after t is released to
the readout only once its window has ended, so its header also waits for
that.

A trigger waits in a 16-deep FIFO from its detection until its trailer has
left the merger and every group has read its window. A trigger in
triggered mode that finds 16 triggers waiting is dropped, counted in
TRIG_LOST and raises IRQ_STATUS.TRIG_LOST. Its event number is used up. A
switch of readout mode also takes a place in the same queue, which has 32,
and counts against the 16. A switch frees its place when the trailer of
the frame or event before it has left the merger. While the stream is
stalled, the stages after the merger (the six stages of the time-walk unit
and the formatter's output and skid registers) hold up to eight words. The
count is taken two cycles before the push, so a place freed in those cycles
is only seen by a later trigger.
In the corner where 32 places are taken (the stream stalled for many frames
while the mode keeps changing), the APPLY that changes the mode waits with
all its values for the next boundary with a free place, as section Registers
describes. The places are counted in the last cycle of the frame before the
boundary, so a place freed in the last three cycles of a frame is only seen
at the boundary after.

Each group keeps its hits in a latency buffer of 512 hits, in the order
they arrive. A time index records the buffer's write pointer at the start
of every 128-cycle slot, over the last 128 slots, and whether the group had
then passed the start of the slot before. When a window is released, each
group takes from the index the pointer at the start of the window's slot
and holds it as the window's start. The window's stop is held as follows:

- a group that passes the window end after the release holds its write
  pointer at that moment;
- a group that had passed the window end before the release holds the
  index pointer at the second slot start after the window's last cycle,
  when that entry exists and the group had passed the slot start before
  it, and otherwise its write pointer at the release.

The group reads the event from the held start to the held stop at one hit
a cycle. The read covers the window's own hits, at most one slot before
the window, at most two slots after it, and the hits that reached the
buffer out of time order around the window's edges. A group holds up to
16 windows, one for each trigger that can wait.

The buffer frees hits from its oldest end only. While a group holds
windows, no hit at or after the oldest held start is freed. While it holds
none, the buffer frees every hit stamped more than TRIG_LAT + 16 cycles
before the current cycle, at the resolution of the index, but none at or
after the start of a window that waits for its end. The held pointers do
not depend on how long the events then wait for the stream.

Triggered operation is lossless while a group's hit rate times
(TRIG_LAT + TRIG_WIN + the output time of the events queued ahead) stays
below about 420 hits, while the stream takes each event before its
deadline. The output time of the events queued ahead is the
time the stream takes to send the events of earlier triggers that are still
waiting when a window starts. At TRIG_LAT 5750 and TRIG_WIN 575:

- with no events queued, the limit is about 4.7 MHz per channel on a group
  of eight channels;
- a burst of 16 triggers at 4 MHz per channel stays lossless on one group,
  because its events add about 600 cycles of output;
- on 64 channels the same burst adds about 16 x 287 cycles of stream time,
  about 600 live hits a group, so hits are lost and every loss is counted.

A record taken in triggerless mode that finds its group's buffer full is
dropped and counted lost at once. A record taken in triggered mode waits in
its channel FIFO while the buffer can still free an entry for it. It is
dropped and counted lost at once when the oldest window its group holds
has not yet been passed and the record's cycle lies before that window's
end, because the buffer then frees nothing until the record itself is
gone. The readout mode that decides is the one in force at the record's
own cycle. Hits that find a channel FIFO full are dropped and counted lost.

Lost hits
~~~~~~~~~

A hit is lost, and counted against its channel in STAT_LOST and in exactly
one trailer, when:

- its channel FIFO (eight hits) is full;
- a third edge is due from one snapshot, which happens only when a channel
  leaves TOT mode with a pulse open and the next snapshot holds two new
  edges;
- it has waited 2^14 cycles in its channel FIFO, or, taken in triggered
  mode, at the entry of its group's full buffer;
- it finds its group's buffer full and the full-buffer rule of triggered
  events drops it, which in triggerless mode happens only when the stream
  has been stalled for thousands of cycles;
- its frame or event was closed before the merger took it.

Every hit found by the front end is sent exactly once in its frame, or once
in every matching event, or is counted lost. With clustering, a member of a
cluster word is sent in that word (section Clustering). A hit that misses
several events is counted once for each of them. A lost hit is counted in
the first trailer formed after the loss reaches the output stage, normally a
few cycles after the loss. In triggered mode, a hit that no window matches
is discarded and not counted.

Coincidence trigger
-------------------

Besides the trigger pin, the block can make its own triggers from pairs of
channels whose leading edges fall close together in time, as double-ended
bars and start-stop pairs need. We call such a trigger internal. An
internal trigger is handled like a pin trigger in every respect (event
number, TRIG_COUNT, window, cuts, the trigger FIFO and its drops, the close
deadline and the order of events), and ``o_coinc`` shows it to the board.

Pairs and coincidences
~~~~~~~~~~~~~~~~~~~~~~

A leading edge is every rising edge that the edge rules report as new, in
every edge mode: the edge of a LEAD hit, and in TOT mode the rising edge of
a pulse when it is found, not when its hit completes. Edges with ENC_ERR
count, and so do edges whose hit is later lost (full FIFO, a third edge, age,
full buffer, late close). The cycle of a leading edge is its reported cycle e,
after any late correction. Several leading edges of one channel in one cycle
count as one.

Pair i (COINC_PAIR[i], i = 0 to 31) is valid when its enable bit is set, its
channels A and B differ, and both are below NUM_CHANNELS. A channel that is
disabled reports no edges, so a pair with a disabled channel never fires
either. A valid pair fires in cycle e when one of its channels has a leading
edge in cycle e and the other has one in a cycle of [e - W, e], W being
COINC_CTRL.window (0 to 7). The order of A and B does not matter.

A coincidence is a cycle e in which at least one pair fires. Several pairs
firing in one cycle make one coincidence, and a pair fires at most once per
cycle. The stamp of a coincidence is

    t = e + D_COINC, with D_COINC = 12,

where e is the cycle of its later edge. Some examples with W = 2: edges of A
in cycle 100 and B in cycle 102 give one coincidence with t = 114; A and B
both in cycle 100 give one with t = 112; A in 100, B in 102 and A again in
104 give two, with t = 114 and t = 116; A in 100 and B in 103 give none.

Which configuration decides
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

COINC_CTRL and COINC_PAIR are B registers, so they change only at frame
boundaries. Two rules place every edge and every coincidence on one side of
a boundary:

- An edge takes part only when the COINC_CTRL.source in force in cycle
  s + 9 includes COINCIDENCE, where s is the edge's cycle before a late
  correction moves it (s = e, or s = e + 1 for a late-corrected edge). An
  edge that does not take part never fires a pair, also after the source
  has changed back.
- A coincidence with stamp t is found with the source, window, holdoff and
  COINC_PAIR values in force in cycle t, and only when that source includes
  COINCIDENCE.

When the source leaves COINCIDENCE at boundary B, edges that took part before
B make no coincidence with t at or after B, and they are gone from the unit
nine cycles after their own cycle. When the source returns at a later
boundary, only edges from the new period take part, because boundaries are
4,096 cycles apart. A change of window or pairs at B acts on the
coincidences with t at or after B, and edges on both sides of B pair with
each other.

Internal triggers and hold-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every coincidence is counted in COINC_COUNT. A coincidence makes an internal
trigger with stamp t unless it falls in the hold-off of an earlier internal
trigger: with t0 the stamp of the last internal trigger and H the
COINC_CTRL.holdoff in force in cycle t0, a coincidence with
t0 < t < t0 + H makes no trigger. Coincidences in the hold-off do not extend
it. The stamps of two internal triggers therefore differ by at least H, and
H is never below 4.

``o_coinc`` is high in cycles t + 3 and t + 4 for every internal trigger with
stamp t, and low in every other cycle and while ``i_rst_n`` is low. It pulses
in either readout mode, also for an internal trigger that is dropped at the
full trigger FIFO. Between two pulses it is low for at least two cycles.

Sources and the trigger pin
~~~~~~~~~~~~~~~~~~~~~~~~~~~

COINC_CTRL.source selects the triggers the block takes. The source in force
in a trigger's cycle t decides, for the pin as for internal triggers.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Source
     - Triggers taken
   * - EXTERNAL (0, reset)
     - pin edges only, as in release 1.0; no coincidence is found
   * - COINCIDENCE (1)
     - internal triggers only; a pin edge is ignored, takes no number and
       is not counted
   * - EITHER (2)
     - pin edges and internal triggers

Every trigger taken gets the next event number and is counted in
TRIG_COUNT, in either readout mode. A pin edge and an internal trigger with
the same stamp t make one trigger with one number, counted once. It counts
as an internal trigger, so ``o_coinc`` pulses and the hold-off starts. A pin
edge and an internal trigger with different stamps make two triggers, in
the order of their stamps with consecutive numbers, also when the stamps
are adjacent. Stamps of the triggers taken always rise. The trigger FIFO
takes one trigger a cycle, and a trigger pushed in either of the two cycles
before a push counts against its 16 places.

The edge detection of the pin and the numbering of triggers never stop, also
while triggered readout is idle in triggerless mode, so an internal trigger
in triggerless mode takes its number, and a pin edge in the same or a nearby
cycle is detected and numbered as well. The event number is clocked through
a gate of its own, open in every cycle with a trigger and forced open by
reset and ``i_test_mode``.

Counters
~~~~~~~~

COINC_COUNT counts coincidences, at most one per cycle, whether they made a
trigger or fell in the hold-off. A coincidence or a trigger with stamp t is
seen in COINC_COUNT and TRIG_COUNT by a read whose first access cycle is
t + 4 or later.

Power of the coincidence trigger
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each group registers, per channel and cycle, a flag for a leading edge of
the snapshot's own cycle and one for a late-corrected leading edge of the
cycle before. These flag registers load only while the source in force
includes COINCIDENCE (and once more to clear when it stops). The unit keeps
a nine-cycle history of every channel, which loads only while it holds a
flag. The unit has its own clock gate, open in every cycle in which a flag,
a history, a decision stage, the hold-off count or ``o_coinc`` is not zero,
and forced open by reset and ``i_test_mode``. Gating never changes what the
unit does. With the source at EXTERNAL and the unit empty, none of these
registers loads.

The flag registers of a group share one clock gate, open while a flag is set
or about to be. The written and active copies of COINC_CTRL and COINC_PAIR,
their pending flag and COINC_COUNT share one clock gate in the register
block, open in the cycle of a write to one of these registers, at the
boundary that applies a write and in a cycle with a coincidence to count.
Both gates are forced open by reset and ``i_test_mode``.

Reset clears the histories, the decision stages, the hold-off and
``o_coinc``, so an edge seen before a reset never takes part after it. After
reset the source is EXTERNAL.

Time-walk correction
--------------------

A leading-edge discriminator fires later on a small pulse than on a large
one, and the width of a TOT hit measures the pulse's size. The block can
subtract from the leading time of a TOT hit a piecewise-linear function of
its width that the host programs per channel, so the stream carries
walk-corrected times. Frame and event membership stay with the uncorrected
time: a corrected hit leaves in the frame or event it was matched to.

Which hits
~~~~~~~~~~

MODE.walk (bit 12) and MODE.walk_bank (bit 13) are A registers. A hit takes
both from the configuration in force in its cycle e, like every other
setting, and keeps them however long it waits. A hit is corrected when all
of these hold:

- it is a TOT hit;
- MODE.walk was set in its cycle e;
- RAW and TOT_OVF are clear.

It is then corrected with the table and WALK_CTRL of the bank that
MODE.walk_bank named in its cycle e. ENC_ERR does not prevent the
correction. Every other word, header and trailer words included, passes
unchanged. A hit that several overlapping events hold is corrected the same
way in each of them.

Correction function
~~~~~~~~~~~~~~~~~~~

Each bank holds 32 segments per channel. A segment holds an offset o
(12 bits, unsigned) and a slope m (13 bits, two's complement), the change
of the correction across the segment in output LSBs. The bank's WALK_CTRL
holds base and shift. With w the width field of the hit (bits 20:0):

- d = max(w - base, 0) and s = d >> shift;
- if s < 32, the segment is s, r = (d >> (shift - 8)) mod 256 and
  c = o + ((m r + 128) >> 8), with the shift taken as a floor (towards
  minus infinity);
- if s >= 32, the segment is 31 and c = o + m, the end of the last
  segment;
- c is then clamped to [0, 4095].

o and m are those of the hit's channel and segment s (or 31). A segment
spans 2^shift output LSBs, from 109 ps at shift 8 to 445 ns at shift 20.
Widths below base use segment 0 with r = 0, so c = o there.

Corrected word
~~~~~~~~~~~~~~

With C the hit word's coarse field and f its fine field, the corrected time
is C x 4096 + f - c. Because c < 4096 and f >= 1 it moves back by at most
one cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - Coarse, fine
     - Flags
   * - f >= c
     - C, f - c
     - WALK
   * - f < c, C > 0
     - C - 1, f - c + 4096
     - WALK
   * - f < c, C = 0
     - 4095, f - c + 4096
     - WALK, BEFORE

BEFORE (bit 49) says that the corrected time lies in the cycle before the
frame or the window start. WALK (bit 50) is set on every corrected hit,
also when c is 0. Every other field, the width included, is unchanged. Bits
50:48 are 0 in every word that is not corrected. The trailer's word count
and CRC cover the words as they are sent, corrected or not.

Table banks
~~~~~~~~~~~

There are two banks, 0 and 1. Each holds NUM_CHANNELS x 32 segments and has
its own WALK_CTRL register (WALK_CTRL0, WALK_CTRL1). The host reaches a
segment through WALK_ADDR (bank, channel, segment) and WALK_DATA.

A bank is busy in these cycles:

- while the clearing pass runs (both banks);
- while it is the bank in force, that is while the active MODE.walk_bank
  names it, whether MODE.walk is set or not;
- after the frame boundary B at which MODE.walk_bank leaves it, until the
  first of the events below.

The events that free the bank left at B are:

1. the time-walk unit takes in the header of a frame whose number is at
   least B / 4096;
2. the unit takes in the header of an event whose trigger cycle t is at
   least B + 8,192;
3. a cycle from B + 8,208 on in which the output is in triggered readout
   and nothing waits in the readout queue: the merger has sent the events
   of every trigger taken so far, every group has read their windows, and
   no readout switch is pending.

The bank is free at most four cycles after the event. No hit from before B
can reach the unit after any of these events, because frames and events
leave in order, window starts never go back, and a window never starts
more than 8,191 cycles before its trigger.

Frame and event numbers wrap at 2^40, so the unit compares them modulo
2^40. Of two numbers less than 2^39 apart, the newer is the one that lies
less than 2^39 ahead of the other, and "at least" in event 1 means equal
or newer. Event 2 is decided the same way, with the header's number
against the number of the first trigger at or after B + 8,192. A bank is
freed within a few frames of its switch, far inside 2^39 frames or
triggers, so the compare holds across the wrap.

Seen from the stream, the unit takes in a header when at most seven words
ahead of it remain to be transferred (its six stages and the formatter's
output register, because the formatter's skid register is empty whenever
the unit takes a word). So the bank is free once that header has been
transferred, and busy while eight or more words ahead of the header wait.
Under event 3 the bank is free at most 16 cycles after the last trailer
has been transferred, and busy while nine or more words ahead of that
trailer wait. The readout queue can empty while the trailer still waits
in front of the unit, with eight words ahead of it.

A change of MODE.walk alone frees and takes no bank. A later switch back,
before the bank left at B is free, makes that bank the bank in force
again, and the other bank is then busy after the new boundary by the same
rules. WALK_STAT bits 0 and 1 show each bank's busy state in the cycle of
the read's first access cycle, and bit 2 the clearing pass.

To change the function, the host writes the free bank, switches
MODE.walk_bank with APPLY, and waits for WALK_STAT to show the old bank
free before writing it again. A bank that is free is read by no hit, so
host accesses never wait for the stream and take no stream cycle.

Host access
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Outcome
   * - WALK_DATA write, bank free
     - the segment at WALK_ADDR takes offset and slope from the written
       word, whatever the byte strobes; WALK_ADDR steps on
   * - WALK_DATA read, bank free
     - returns the segment at WALK_ADDR; WALK_ADDR steps on
   * - WALK_DATA read or write, bank busy or clearing pass running
     - PSLVERR, nothing changes, WALK_ADDR stays
   * - WALK_DATA read or write, WALK_ADDR.channel not below NUM_CHANNELS
     - PSLVERR, nothing changes, WALK_ADDR stays
   * - WALK_CTRL0 or WALK_CTRL1 write, its bank busy or clearing pass
       running
     - PSLVERR, nothing changes
   * - WALK_CTRL read, WALK_ADDR read or write, WALK_STAT read
     - served at any time
   * - WALK_STAT write
     - PSLVERR, as for every read-only register

The state that decides busy is the one of the access's setup cycle (the
cycle before its first access cycle). An access whose setup cycle lies in
reset is decided in the first cycle after reset, which lies in the clearing
pass (section Clock, reset and time base). WALK_ADDR steps on at
the end of the access: the segment field counts up, and from segment 31 it
goes to segment 0 of the next channel, and from channel NUM_CHANNELS - 1 to
channel 0. The bank bit does not change. A WALK_DATA read that succeeds has
two wait states: ``o_pready`` is high in its third access cycle. Every other
WALK_DATA access completes as other registers do.

Clearing pass
~~~~~~~~~~~~~

After every reset a clearing pass writes zero into every segment of both
banks, in cycles 0 to NUM_CHANNELS x 32 - 1 (2,048 cycles at 64 channels,
256 at eight and 64 at two). Until it ends, WALK_STAT reads 7 and every
WALK_DATA access and WALK_CTRL write gets PSLVERR, also in the first cycle
after reset. The pass ends before the first frame boundary, so no hit is
corrected from a segment it has not cleared. After it, WALK_STAT reads 1
(bank 0 in force). WALK_CTRL0 and WALK_CTRL1 reset to base 0 and shift 12,
and WALK_ADDR to 0.

Latency
~~~~~~~

The unit sits between the frame merger and the formatter and adds six
cycles to the latency of every word, corrected or not. It takes one word a
cycle and sends one word a cycle, and it stalls as a whole while the stream
stalls, so corrections never delay the stream. The close deadlines and
every other limit are unchanged.

Power of the time-walk unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit's registers load only for valid words, and its correction
registers only for hits it corrects. A bank's RAM is clocked only in the
cycles of a hit's read, a host access to it or the clearing pass. With
MODE.walk off in every hit, only the pass-through registers load.

Clustering
----------

A particle or a gamma often fires several neighbouring channels within a
few nanoseconds, for example through light shared between the SiPMs of one
crystal or charge shared between strips. With clustering on, the block
replaces the hits of such a set of channels by one cluster word that gives
where the cluster lies, its earliest time and, in TOT mode, its summed
width. Hits that belong to no cluster leave as hit words, as before.
Clusters are formed within a group of eight channels and never cross a
group boundary.

Which edges take part
~~~~~~~~~~~~~~~~~~~~~

The edges are the leading edges of section Coincidence trigger: every
rising edge that the edge rules report as new, in every edge mode, with
ENC_ERR edges and edges whose hit is later lost included. An edge takes
part when CLUSTER_CTRL.enable was set in its cycle s, the cycle before a
late correction moves it (s = e, or s = e + 1 for a late-corrected edge),
as for every other setting. Its hit is then a member candidate: in LEAD
and LEAD_TRAIL modes its LEAD hit, in TOT mode the TOT hit of its pulse.
TRAIL hits never take part.

Channels c and c + 1 of one group are neighbours unless bit c of
CLUSTER_BREAK is set. The bits of the last channel of each group (7, 15,
and so on) are unused, because channels of different groups are never
neighbours. W is CLUSTER_CTRL.window (0 to 7 cycles).

Forming clusters
~~~~~~~~~~~~~~~~

The block takes the edges cycle by cycle in their own cycle e, after the
late correction. A channel is a member while it belongs to an open
cluster. In cycle e:

- The first edge of a channel in cycle e is free when the channel is not a
  member. Of two edges of one channel in one cycle, which happens only
  outside the limits of section Edges, the one from the earlier snapshot is
  the first.
- Every other edge of the cycle belongs to no cluster. This is a second
  edge on a member channel, or the second edge of a channel in the cycle.
- The free edges and the open clusters are then joined along neighbours:
  a free edge joins a free edge of a neighbour channel and an open cluster
  that has a member on a neighbour channel. Each set joined this way is one
  open cluster from then on. Open clusters that a free edge joins together
  merge and keep the earliest e0 among them. A set of free edges only is a
  new cluster with e0 = e.
- Every open cluster with e >= e0 + W then closes.

So a cluster holds the edges of cycles e0 to e0 + W, at most one per
channel, and its members are always a run of neighbouring channels: the
first channel and the size (2 to 8) describe which channels belong to it.
For example, with W = 2 and no break bit set, edges on channels 3 and 4 in
cycle 100 and on channel 5 in cycle 102 make one cluster of size 3. An edge
on channel 6 in cycle 103 opens a new cluster, because the first one closed
after cycle 102, and a second edge on channel 4 in cycle 101 belongs to no
cluster. Edges on channels 2 and 4 in cycle 100 open two clusters, and an
edge on channel 3 in cycle 101 merges them into one of size 3 with
e0 = 100.

At a frame boundary B at which any setting becomes active (an APPLY, even
with unchanged values, or a write of any B register), every cluster still
open after cycle B - 1 closes there. Edges of cycles before B and edges of
cycles from B on therefore never share a cluster. W and CLUSTER_BREAK are
those in force in cycle e, and since they change only at such a boundary,
every cluster is formed under one value of them.

Slots and decisions
~~~~~~~~~~~~~~~~~~~

A closed cluster of one edge is no cluster, and its hit leaves as a hit
word. A closed cluster of two or more edges needs one of the four slots of
its group. It is formed when a slot is free and counted in CLUSTER_COUNT;
otherwise it is missed, counted in CLUSTER_MISSED, and its member
candidates leave as hit words. Clusters of one group that close in one
cycle take the free slots in order of their first channel.

A slot is held from its cluster's close until the cluster's word has been
written into the group buffer, or until every member has been lost. The
exact cycle in which it becomes free depends on the arbitration of the
group's channel FIFOs, so these two rules are what is specified:

- A slot is held for every cluster of its group that closes in the ten
  cycles after its own close, and in TOT mode also until the last member's
  pulse has ended (its falling edge or its overflow).
- A slot is free again at most 64 cycles after its cluster's close, or in
  TOT mode after the end of its last member's pulse if that is later,
  while no channel FIFO of the group holds more than one hit and the group
  buffer is not full.

Between the two, a cluster may find its slots held or free, and the counts
in CLUSTER_COUNT and CLUSTER_MISSED say which happened.

The hit of a member waits in its channel FIFO until the decision of its
edge is known, in TOT mode from the end of its pulse on. The decision of an
edge whose snapshot cycle is s reaches its channel in cycle
s + D_CLUSTER, with D_CLUSTER = 20, whatever the cluster and the window,
so a member hit leaves its FIFO no earlier than cycle s + D_CLUSTER + 1.
The frame close and the loss limits are therefore measured with clustering
off. With clustering on in LEAD and LEAD_TRAIL modes, the trailer of a
frame leaves within 64 + D_CLUSTER cycles of its end when the stream is
ready and nothing is backlogged.

Cluster word
~~~~~~~~~~~~

A formed cluster leaves as one cluster word with tag 00 in place of the hit
words of its members.

.. list-table:: Cluster word (tag 00)
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 63:62
     - 00
   * - 61:56
     - first channel of the cluster
   * - 55:53
     - size - 1 (1 to 7 for 2 to 8 members)
   * - 52:50
     - offset of the earliest member from the first channel
   * - 49
     - RAW, set when any arrived member is RAW
   * - 48
     - ENC_ERR, set when any arrived member has ENC_ERR
   * - 47
     - TOT_OVF, set when any arrived member has TOT_OVF
   * - 46:35
     - coarse of the earliest member, as for a hit word
   * - 34:23
     - fine of the earliest member, as for a hit word
   * - 22:15
     - mask of the members that arrived: bit i for channel first + i
   * - 14:10
     - 0
   * - 9:0
     - width sum: the sum of the width fields of the arrived members
       divided by 4,096 and rounded down (units of one clock period),
       saturating at 1,023; 0 outside TOT mode

A member arrives when its hit reaches the group buffer's input, that is
when it is not lost on the way (section Lost hits). Bits of the mask at or
above the size are 0, and a member missing from the mask was lost and
counted. The earliest member is the arrived member with the earliest
calibrated time (cycle e, then fine), the lowest channel winning a tie.
When any arrived member is RAW, it is instead the arrived member with the
earliest cycle e, the lowest channel winning a tie, because raw codes do
not order times within a cycle. Coarse and fine are then that member's, as
its hit word would carry them, so the fine field of a RAW member is its raw
code.

A cluster word belongs to the frame or event of its earliest member's
cycle e: a frame holds the cluster words whose earliest member lies in
the frame, and an event those whose earliest member lies in its window, so
a cluster word can hold members outside the window. A cluster word lying in
several windows is sent once in each of their events, with the same fields
in each but the coarse field, which is the offset from each window's
start.
Cluster words count in the trailer's word count and CRC like hit words.
They pass the time-walk unit unchanged, so a cluster's time is never
walk-corrected, and WALK and BEFORE have no place in the word.

Losses in clusters
~~~~~~~~~~~~~~~~~~

A member whose hit is lost before it arrives (a full channel FIFO, a third
edge, the age limit, the full-buffer rule) is counted lost against its
channel as any hit is, and the cluster word goes out without it. A cluster
whose members were all lost leaves no word, and it still counts in
CLUSTER_COUNT. A cluster word that reaches the merger after its frame or
event was closed is counted lost once for every member in its mask,
against that member's channel, in STAT_LOST and in the next trailer.

Every hit found by the front end is therefore sent exactly once in its
frame, or once in every matching event, either as a hit word or as a bit
in the mask of exactly one cluster word, or it is counted lost.

Setting changes and reset
~~~~~~~~~~~~~~~~~~~~~~~~~

CLUSTER_CTRL, CLUSTER_BREAK_LO and CLUSTER_BREAK_HI are B registers. When
clustering is switched off, the clusters of edges from before the switch
still close and leave as described, because each edge is judged by its own
cycle. Reset frees every slot and clears every open cluster, so no edge
from before a reset is clustered after it.

CLUSTER_COUNT counts formed clusters and CLUSTER_MISSED missed ones, each
32-bit and saturating. A cluster whose last edge is in cycle e closes at
the latest after cycle e + 7 and is counted by a read whose first access
cycle is e + 32 or later.

Power of clustering
~~~~~~~~~~~~~~~~~~~

The leading-edge flag registers of a group (section Power of the
coincidence trigger) also load while the edge's own cycle s has clustering
on. A group's gate stays open while it holds an open cluster, a decision on
its way or a held slot. The finder and the slots of a group load only while
a flag arrives, a cluster is open, a decision is on its way, a member or a
loss arrives or a slot is written, so with clustering off and nothing left
to drain none of their registers loads.

Calibration
-----------

The code-density engine calibrates one channel at a time. It counts exactly
2^N codes of that channel in a histogram of NUM_TAPS bins, N being
CAL_CTRL.hits_log2, builds the table
F(k) = clamp((2 C_k + h_k + 2^(N - 12)) >> (N - 11), 1, 4095), where h_k is
the number of codes k and C_k the number of codes below k, writes it into the
spare table and swaps it in. The added 2^(N - 12) rounds the quotient to the
nearest integer, with halves rounded up, so a channel's calibrated times
carry no systematic offset of half an LSB. F is monotonic in k. No hit is
converted with a partly written table, and a hit converted before the swap
uses the old table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - CAL_CTRL.mode
     - Behaviour
   * - CONTINUOUS (0)
     - rotates through the enabled channels, one table after every
       2^hits_log2 codes of the sampled channel
   * - FROZEN (1)
     - keeps every table, nothing is counted, written or swapped
   * - BYPASS (2)
     - every hit leaves RAW with its code, nothing is counted, written or
       swapped

Sampled codes
~~~~~~~~~~~~~

Codes are sampled at the group's lookup as they are read from the table, so
a code is sampled whether the channel's table is valid or not. The lookup
reads one code a cycle, and only one channel is sampled at a time, so at
most one code is counted per cycle. We sample:

- the code of every hit: rising edges in LEAD mode, rising and falling
  edges in LEAD_TRAIL mode;
- both codes of a TOT hit (a TOT_OVF hit has no trailing code);
- edges moved back by the late correction, with their corrected code. Their
  true position is near tap 0, and leaving them out would thin the first
  bins and shift every entry of the table.

We do not sample hits flagged ENC_ERR, whose code may be wrong, nor hits
captured while CAL_CTRL.mode was BYPASS, which can still be queued when
calibration is switched back on. In half resolution only even codes occur,
so the odd bins stay empty and the formula needs no change. The two codes
of a TOT hit are read, and counted, leading code first.

Every record carries the MODE.res of its snapshot (for a TOT hit, that of
its leading edge), and a code is counted only when this resolution equals
the active MODE.res. A code captured before a resolution change is thus
never counted by a collection that starts after the change, however long
it waits in its FIFO.

Engine states
~~~~~~~~~~~~~

CAL_STAT.state and CAL_STAT.channel are registers of the engine and
describe the current cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - State
     - Value
     - Meaning
   * - IDLE
     - 0
     - no collection: FROZEN, BYPASS or no channel enabled
   * - CLEAR
     - 1
     - the clearing pass writes every bin to zero, NUM_TAPS cycles
   * - COLLECT
     - 2
     - codes of CAL_STAT.channel are counted
   * - BUILD
     - 3
     - the table is built into the spare and swapped in

A code is counted exactly when, in the cycle it is read at the lookup, the
state is COLLECT, the code belongs to CAL_STAT.channel, it was captured at
the active resolution, and fewer than 2^N codes have been counted in this
collection. N is the hits_log2 value of
the cycle before the first COLLECT cycle, so a change of hits_log2 applies
to the next collection. The cycle that counts the 2^N-th code is the last
COLLECT cycle, and BUILD follows.

Rotation
~~~~~~~~

In CONTINUOUS mode the engine starts a collection whenever it is IDLE, ends
a clearing pass or swaps a table, and some channel is enabled. It takes the
first enabled channel after the previous one (the last channel calibrated
or abandoned), wrapping round to the previous one itself when no other is
enabled. After reset the search starts at channel 0, which is taken if it
is enabled. With no channel enabled the engine is IDLE and shows the
previous channel.

The build pass clears every bin it reads, so the next collection begins in
the cycle after the swap.

Build pass
~~~~~~~~~~

The pass waits until the last count has been written and the spare table is
free. It then reads bins 0 to NUM_TAPS - 1, one a cycle, and writes the table
to the spare four entries a word in increasing address order. The swap
follows in the cycle after the last write. BUILD lasts NUM_TAPS + 11 cycles,
and longer only while the spare table is still held after the previous
swap. The swap sets the channel's valid bit and IRQ_STATUS.TABLE_SWAP.

Abandons
~~~~~~~~

A collection or a build pass is abandoned on these conditions.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Condition
     - COLLECT
     - BUILD
   * - CAL_CTRL.mode leaves CONTINUOUS
     - abandoned
     - abandoned
   * - MODE.res changes
     - abandoned
     - abandoned
   * - the channel under calibration is disabled
     - abandoned
     - swapped as normal
   * - timeout
     - abandoned
     - not applied

Counting the first COLLECT cycle of a collection as cycle 0, the timeout
abandons it in cycle CAL_TIMEOUT x 4,096 unless it has ended before. The
active CAL_TIMEOUT is compared in every cycle, so lowering it below the time
already spent abandons the collection at once. CAL_TIMEOUT 0 never times
out.

An abandon in cycle c raises the abandon count in CAL_STAT by one
(saturating at 65,535) and leads to no swap. The state is CLEAR from cycle
c + 1 for NUM_TAPS cycles. The next collection takes the next enabled
channel after the abandoned one. When an abandon condition meets the 2^N-th
code in one cycle, the abandon wins. The spare table may be left partly
written, and the next build writes it again.

A change of MODE.res also clears every table's valid bit, in any state,
within three cycles of the frame boundary where it becomes active. Hits
looked up after that leave RAW until their channel has a new table. After
reset the engine runs the clearing pass, because RAM contents are unknown,
so CAL_STAT reads 0x100 for the first NUM_TAPS cycles. Leaving FROZEN or
BYPASS continues the rotation after the previous channel.

A hit captured before a resolution change can still wait in its channel
FIFO when the new collection starts, if the stream has been stalled for
longer than the clearing pass. Its resolution differs from the active one,
so its code is not counted. A change back to the first resolution within
the FIFO age limit lets such a code count again, which is harmless because
it was captured on the same line at the same resolution.

At the ports of the engine (``tw_cd_engine``), ``i_snoop_res`` carries the
resolution of each sampled code and is compared with ``i_res`` of the cycle
before. ``o_abandon`` is high in the
first CLEAR cycle after an abandon, ``o_invalidate`` in the cycle after
``i_res`` changes, and ``o_swap`` with ``o_table_swap`` in the cycle after
the last write. While ``i_spare_ready`` is low the build pass holds and
writes nothing, and it goes on where it stopped when the spare is ready
again.

Power
-----

``o_tdl_enable`` follows the active CH_EN bits and ``o_tdl_half_res`` the
active MODE.res, both changing at the frame boundary where the new
configuration becomes active.

Every channel and every group has its own clock gate. A channel's gate
clocks its encoder and edge assembler. A group's gate clocks the group's
channel FIFOs, the arbiter's grant and output register, the lookup, and the
input stage, write pointer and RAM write port of the group buffer. Each
channel FIFO has one more gate of its own behind the group's gate, open in
the cycles with a write or a pop. The encoder's configuration stages have a
gate behind the channel's gate, open while a configuration change passes
through them. The coarse timer, the registers, span completion, the buffer
scans with the RAM read port, the merger, the formatter and the table store
with its RAMs keep the free clock, so a group whose gate is closed still
passes every frame end on time. Some register banks on the free clock have a
gate of their own, open only in the cycles in which they can change:

* the group buffer's time index, in the two cycles of each index slot that
  load it;
* the group buffer's held windows, while a window comes in or is held;
* the group buffer's read stages and output queue, while a read or marker
  is issued or in flight and while a word leaves;
* the code-density engine's increment stages while a code is counted, its
  build pass in BUILD and the cycle that enters it, and the histogram RAM in
  the cycles that read or write it;
* the power controller's configuration delay while a configuration change
  passes through it, and its wake-up flags, idle counters and gated status
  while one of them changes.

None of these gates changes what a port or register shows. The
coincidence trigger, its registers and the trigger unit's event number have
gates of their own, described in their sections.
The coarse timer's frame number has a gate that opens at every frame end,
and TRIG_COUNT one that opens on every counted trigger. Both are forced
open by reset and ``i_test_mode``.

Gating never changes the stream. With any PWR_CTRL setting the block sends
the same words, and counts the same losses and encoder errors, as with every
gate open.

Channel gate
~~~~~~~~~~~~

A channel wakes up in cycle n when ``i_tdl_activity`` is high in cycle n for
a snapshot the channel is enabled for (the snapshot then on the port in
cycle n + 1). Its gate is open in cycle n + 1, so the announced snapshot is
captured. The activity flag of a snapshot the channel is disabled for is
ignored. A change of the channel's front-end configuration (its CH_EN bit,
MODE.edges, MODE.res, TOT_MAX, TDL_SPAN, or whether CAL_CTRL.mode is BYPASS)
that becomes active at boundary B wakes the channel in cycle B + 2, when the
first snapshot under the new configuration is announced. Reset counts as
such a change at cycle 0.

A snapshot is in flight from its capture until its records are in the
channel FIFO. The front end is D = 7 stages deep (four in the encoder and
three in the edge assembler), so the last snapshot that showed activity and
the quiet one after it have left it D cycles after the first of them was
captured. An open TOT pulse is in flight until its record has left the
assembler. No gate closes with anything in flight.

With a the cycle of the channel's last wake-up, its gate is closed as
follows. "Enabled" is the channel's CH_EN bit in the configuration of the
snapshot on the port, and the PWR_CTRL fields are those active in the cycle
before, so a PWR_CTRL change acts from the cycle after its boundary.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Channel
     - Gate closed from cycle
   * - enabled, idle_gate set, no open TOT pulse
     - a + 3 + max(idle_cycles, D)
   * - enabled, idle_gate clear
     - never
   * - disabled
     - a + 3 + D, whatever idle_gate says

The gate thus stays open for max(idle_cycles, D) + 1 cycles after the last
announced snapshot is captured. While a TOT pulse is open the gate stays
open, and it closes at the earliest two cycles after the pulse's record has
left the assembler. A closed gate stays closed until the next wake-up, also
when PWR_CTRL changes meanwhile. Only clearing idle_gate opens the gates of
the enabled channels, from the cycle after the boundary where it becomes
active. After reset every channel is disabled and its gate is closed from
cycle 12.

Bit c of GATED_LO or GATED_HI is set in a read whose first access cycle is r
exactly when channel c's gate was closed in cycle r - 1. A wake-up in cycle
n therefore clears the bit for reads from cycle n + 2 on.

Group gate
~~~~~~~~~~

A group's gate is open in every cycle in which the gate of any of its
channels is open, and while its FIFOs, arbiter, lookup or buffer input hold
a record or hit. It closes in the first cycle in which all of these are
empty and every channel gate of the group is closed. No register shows it.

Test mode and reset
~~~~~~~~~~~~~~~~~~~

While ``i_test_mode`` is high every gate is open and GATED_LO and GATED_HI
read 0. While ``i_rst_n`` is low every gate is open too, because the reset
is synchronous and must reach every gated register.

Registers
---------

The APB4 slave has a 12-bit byte address and 32-bit data. Writes complete
without a wait state (``o_pready`` high in the first access cycle). Reads
have one wait state: ``o_pready`` is low in the first access cycle and high
in the second. A WALK_DATA read that succeeds has two. ``i_pprot`` is
ignored. Byte strobes apply to read-write fields, APPLY and IRQ_STATUS, and
a clamp applies to the value that the strobed bytes give. Unused bits read
as 0 and ignore writes. A read returns the register values of its first
access cycle.

The block takes a transfer's address, direction, write data and strobes in
its setup cycle, as APB4 holds them from setup to the end of the access,
and an access cycle must follow every setup cycle. A write takes effect at
the rising edge that ends its access cycle, so a transfer that follows it,
back to back or later, finds the write done.

``o_pslverr`` is set, with ``o_pready``, for an unmapped address, an address
that is not a multiple of four, a STAT_LOST entry of a channel the build
does not have, a write to a read-only register, and the WALK_CTRL and
WALK_DATA accesses that section Time-walk correction lists. Such an access
changes nothing.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 16 10 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x54574443
   * - 0x004
     - PARAMS
     - RO
     - 7:0 NUM_CHANNELS, 17:8 NUM_TAPS, 31:24 version (1)
   * - 0x010
     - CH_EN_LO
     - RW, A
     - enable of channels 31:0
   * - 0x014
     - CH_EN_HI
     - RW, A
     - enable of channels 63:32
   * - 0x018
     - MODE
     - RW, A
     - 0 readout (0 TRIGGERLESS, 1 TRIGGERED), 5:4 edges (0 LEAD,
       1 LEAD_TRAIL, 2 TOT), 8 res (0 FULL, 1 HALF), 12 walk, 13 walk_bank
   * - 0x01C
     - TOT_MAX
     - RW, A
     - 8:0 cycles, reset 255
   * - 0x020
     - TDL_SPAN
     - RW, A
     - 8:0 taps per period, stored clamped to [193, 384], reset 268
   * - 0x024
     - APPLY
     - W, R
     - write 1 to bit 0: apply the A registers; read: bit 0 set from an
       APPLY write until its values are active
   * - 0x030
     - TRIG_LAT
     - RW, B
     - 12:0 cycles, reset 0
   * - 0x034
     - TRIG_WIN
     - RW, B
     - 11:0 cycles, reset 0
   * - 0x038
     - CAL_CTRL
     - RW, B
     - 1:0 mode (0 CONTINUOUS, 1 FROZEN, 2 BYPASS), 12:8 hits_log2 stored
       clamped to [12, 26], reset 16
   * - 0x03C
     - CAL_TIMEOUT
     - RW, B
     - 15:0 in units of 4,096 cycles, 0 never, reset 64
   * - 0x040
     - PWR_CTRL
     - RW, B
     - 0 idle_gate (reset 0), 23:8 idle_cycles (reset 64)
   * - 0x044
     - COINC_CTRL
     - RW, B
     - 1:0 source (0 EXTERNAL, 1 COINCIDENCE, 2 EITHER), 6:4 window in
       cycles, 27:16 holdoff in cycles stored clamped to [4, 4095], reset 4
   * - 0x048
     - WALK_CTRL0
     - RW
     - bank 0: 20:0 base in output LSBs, 28:24 shift stored clamped to
       [8, 20], reset 12; PSLVERR on a write while bank 0 is busy
   * - 0x04C
     - WALK_CTRL1
     - RW
     - bank 1, as WALK_CTRL0
   * - 0x050
     - FRAME_LO
     - RO
     - current frame number, bits 31:0
   * - 0x054
     - FRAME_HI
     - RO
     - current frame number, bits 39:32
   * - 0x058
     - CAL_STAT
     - RO
     - 5:0 channel under calibration, 9:8 state (0 IDLE, 1 CLEAR,
       2 COLLECT, 3 BUILD, reset 1), 31:16 abandon count, saturating
   * - 0x05C
     - GATED_LO
     - RO
     - clock-gated channels 31:0
   * - 0x060
     - GATED_HI
     - RO
     - clock-gated channels 63:32
   * - 0x064
     - ENC_ERR
     - RO, C
     - erroneous snapshots over all channels
   * - 0x068
     - TRIG_COUNT
     - RO
     - triggers taken, bits 31:0
   * - 0x06C
     - TRIG_LOST
     - RO, C
     - triggers dropped at the full trigger FIFO
   * - 0x070
     - IRQ_STATUS
     - W1C
     - 0 HIT_LOST, 1 TRIG_LOST, 2 ENC_ERR, 3 TABLE_SWAP
   * - 0x074
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS, reset 0
   * - 0x078
     - COINC_COUNT
     - RO, C
     - coincidences found
   * - 0x080
     - WALK_ADDR
     - RW
     - 4:0 segment, 10:5 channel, 16 bank; steps on after every WALK_DATA
       access that succeeds
   * - 0x084
     - WALK_DATA
     - RW
     - 11:0 offset o, 28:16 slope m (two's complement) of the segment at
       WALK_ADDR; PSLVERR while that bank is busy or the channel is not
       in the build
   * - 0x088
     - WALK_STAT
     - RO
     - 0 bank 0 busy, 1 bank 1 busy, 2 clearing pass running
   * - 0x090
     - CLUSTER_CTRL
     - RW, B
     - 0 enable, 6:4 window in cycles
   * - 0x094
     - CLUSTER_BREAK_LO
     - RW, B
     - bit c set: channels c and c + 1 are no neighbours, channels 31:0
   * - 0x098
     - CLUSTER_BREAK_HI
     - RW, B
     - as CLUSTER_BREAK_LO, channels 63:32
   * - 0x09C
     - CLUSTER_COUNT
     - RO, C
     - clusters formed
   * - 0x0A0
     - CLUSTER_MISSED
     - RO, C
     - clusters not formed for want of a slot
   * - 0x100 + 4 c
     - STAT_LOST[c]
     - RO, C
     - lost hits of channel c
   * - 0x200 + 4 i
     - COINC_PAIR[i]
     - RW, B
     - pair i = 0 to 31: 5:0 channel A, 13:8 channel B, 31 enable

Access codes: A, a shadow that APPLY makes active; B, active at the next
frame boundary after the write; C, a 32-bit saturating counter that any
write clears (the write does not raise PSLVERR). Reset values are 0 unless
given. Read-write registers read back the written value, not the active
one. The reserved value 3 of MODE.edges, CAL_CTRL.mode and COINC_CTRL.source
is stored as 0. CH_EN bits of channels the build does not have read as 0.
CLUSTER_BREAK bits read back as written, also for channels the build does
not have.
The channel fields of COINC_PAIR read back as written, also for channels the
build does not have, and all 32 pairs exist in every build. TRIG_COUNT
counts the triggers taken in either readout mode, which with COINC_CTRL at
its reset value are the rising edges of ``i_trigger``. GATED_LO and GATED_HI
follow the rules of section Power.

An event in cycle c is seen by a read whose first access cycle is c + 2 or
later (c + 3 for ENC_ERR). An event in the cycle of a clearing write is
kept. Whether an event in the two cycles before a clearing write is cleared
with the count or kept is not specified.

Writing 1 to APPLY captures the values that the A registers hold at that
write, and they become active together at the next frame boundary. A
register written after APPLY joins the next APPLY. B registers take effect
at the next frame boundary after their own write, without APPLY, so the
host can write them in any order. A write whose access completes at the
rising edge that is itself a frame boundary takes effect at the boundary
after it.

An APPLY that changes MODE.readout also needs a place in the readout queue
at its boundary (section Triggered events). When no place is free there,
none of its values becomes active. They wait, with APPLY reading 1, and all
become active together at the first boundary with a free place. Until then
the values active before stay in force, and B registers take effect at
their own boundaries as usual. A further APPLY while values wait behaves as
the later of two APPLY writes before one boundary: its values replace the
waiting ones. If they keep the active readout mode, they need no place and
become active at the next boundary, so no mode change takes place.

``o_irq`` is high, one cycle after the event, while any IRQ_STATUS bit is
set whose IRQ_ENABLE bit is set. It follows a write of IRQ_ENABLE or
IRQ_STATUS one cycle after the write. IRQ_STATUS.HIT_LOST and ``o_irq`` are
set one cycle later for a lost hit, two cycles after the loss.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Requests
     - Outcome
   * - Counter write and increment in one cycle
     - the counter holds that cycle's increment; an increment of the two
       cycles before may be cleared or kept
   * - IRQ_STATUS clear and a new event of the same bit in one cycle
     - the bit stays set
   * - Two APPLY writes before one boundary
     - the values captured by the later one become active
   * - Readout mode change at a boundary where the readout queue has no
       free place
     - no value of that APPLY becomes active, all wait for the first
       boundary with a free place and APPLY reads 1 until then
   * - APPLY while an earlier APPLY waits for a place in the readout queue
     - the later values replace the waiting ones and become active
       together, at the next boundary if they keep the active readout
       mode, otherwise at the first boundary with a free place
   * - APPLY in the cycle before a boundary
     - the boundary after that one
   * - Two edges of one channel in one cycle, one FIFO slot free
     - the earlier edge is kept, the later one is lost and counted
   * - Hits of several channels or groups ready in one cycle
     - served round robin, order within a frame not specified
   * - A table swap while hits of the channel are being converted
     - hits looked up before the swap use the old table, later ones the
       new one; both edges of a TOT hit use one table
   * - A configuration change while hits are in flight
     - each hit uses the configuration of its own cycle e
   * - Frame deadline and the last marker in one cycle
     - the frame closes once, its trailer counts what was sent
   * - Trigger when the trigger FIFO is full
     - the trigger is dropped and counted in TRIG_LOST, its event number
       is used up
   * - Trigger in the cycle of a boundary that changes the readout mode
     - the mode in force in the trigger's cycle t decides
   * - Windows of several triggers holding one hit
     - the hit is sent once in every event whose window holds it
   * - Pin edge and internal trigger with the same stamp t
     - one trigger, one number, counted once in TRIG_COUNT; it is internal,
       so ``o_coinc`` pulses and the hold-off starts
   * - Pin edge and internal trigger with different stamps, adjacent or
       a few cycles apart
     - two triggers in stamp order with consecutive numbers, each with its
       own event in triggered mode
   * - Pin edge while the source in force at its t is COINCIDENCE
     - ignored, no number, not counted
   * - Several pairs firing in one cycle
     - one coincidence, counted once
   * - Coincidence in the hold-off of an internal trigger
     - counted in COINC_COUNT, no trigger, no ``o_coinc`` pulse, the
       hold-off is not extended
   * - Internal trigger when the trigger FIFO is full
     - dropped and counted in TRIG_LOST, its number is used up, ``o_coinc``
       pulses and the hold-off starts
   * - Internal trigger in triggerless mode, also while triggered readout
       is idle
     - takes its number and is counted, ``o_coinc`` pulses, no event; a pin
       edge in the same or a nearby cycle is numbered as well
   * - Change of COINC_CTRL or COINC_PAIR at a boundary B with edges in
       flight
     - an edge takes part by the source in force in cycle s + 9; a
       coincidence uses the values in force in its cycle t (section
       Coincidence trigger)
   * - Source leaves COINCIDENCE with edges in the histories, and returns
     - no coincidence with t at or after the change; edges from before it
       never pair with edges after the return
   * - MODE.walk or MODE.walk_bank changes at a boundary with hits in
       flight
     - each hit is corrected, or not, by the values of its own cycle e,
       however long it waits; the bank left stays busy as section
       Time-walk correction states
   * - APPLY of MODE.walk or MODE.walk_bank in the last cycle of a frame
     - as for every APPLY whose access ends at a boundary, the values become
       active one boundary later, so every hit of the frame that starts
       there still uses the old ones
   * - APPLY switching back to a bank that is still busy from the switch
       before
     - it becomes the bank in force at once; the other bank is busy from
       the new boundary by the same rules
   * - WALK_DATA access or WALK_CTRL write while hits wait in a stalled
       stream
     - a free bank is served at once, without waiting for the stream; a
       busy bank gets PSLVERR; the waiting hits keep the table words they
       have read
   * - WALK_DATA access or WALK_CTRL write in the cycle a bank becomes
       free or busy
     - the state of the access's setup cycle decides, and PSLVERR shows
       which way it went
   * - WALK_DATA access or WALK_CTRL write during the clearing pass,
       also in the first cycle after reset
     - PSLVERR at once, nothing changes
   * - Cluster closing while every slot of its group is held
     - the cluster is missed and counted in CLUSTER_MISSED, its member
       candidates leave as hit words
   * - Several clusters of one group closing in one cycle, fewer slots free
     - the clusters with the lower first channels take the free slots
   * - Setting change at a boundary B with a cluster open
     - the cluster closes after cycle B - 1; edges from B on start new
       clusters
   * - A member's hit lost before it arrives
     - counted lost against its channel, missing from the cluster word's
       mask; a cluster with no member left sends no word
   * - Cluster word reaching the merger after its frame or event closed
     - counted lost once for each member in its mask, against that
       member's channel
   * - Clustering switched off with clusters open
     - the open clusters still close and leave by the rules of their edges

Limits
------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Limit
   * - line span per clock period
     - 193 to 384 taps
   * - edges per channel
     - two per clock period, at least 32 taps apart
   * - channel FIFO
     - 8 hits
   * - records taken from a group's channel FIFOs
     - one a cycle, a TOT record two cycles (one table read for each edge)
   * - stamp age in a FIFO
     - 2^14 cycles
   * - TOT_MAX
     - 511 cycles
   * - TRIG_LAT, TRIG_WIN
     - 8,191 and 4,095 cycles
   * - latency buffer
     - 512 hits a group
   * - time index
     - 128 slots of 128 cycles
   * - windows held by a group
     - 16
   * - triggered, lossless
     - group hit rate x (TRIG_LAT + TRIG_WIN + output time of the events
       queued ahead) below about 420 hits, while the stream takes each
       event before its deadline
   * - triggers waiting for their event
     - 16
   * - coincidence pairs, window
     - 32 pairs, 0 to 7 cycles
   * - internal trigger spacing
     - COINC_CTRL.holdoff, 4 to 4,095 cycles
   * - event close
     - TRIG_WIN + 1,032 cycles after the latest of t, the window end and
       the previous close
   * - frame close
     - 1,024 cycles after the frame end
   * - hit word count, lost count in a trailer
     - 2^14 - 1, the lost count saturating with LOST_SAT
   * - WALK_CTRL.shift
     - 8 to 20, so a segment spans 2^8 to 2^20 output LSBs
   * - time-walk correction c
     - 0 to 4,095 output LSBs, so a hit moves back by at most one cycle
   * - stream latency added by the time-walk unit
     - 6 cycles
   * - clustering
     - 4 slots a group, window 0 to 7 cycles, 2 to 8 members within a
       group, width sum saturating at 1,023 periods
   * - decision of a clustering edge at its channel
     - D_CLUSTER = 20 cycles after its snapshot cycle s
