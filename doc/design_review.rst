Design review
=============

The microarchitecture was reviewed before any RTL was written, by reviewers
who had only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second review of the
plan later added R14 to R18, and changes made during the RTL work
added R19 to R22. The redesign of the time index, the triggered budget and
the power structure had its own review, which added C1 to C4, and the faults
found while building it are R23 to R30. The coincidence trigger had its own
review, which added K1 and K2, and so did the time-walk correction, which
added W1 to W5. W6 was found later by reasoning about the number wrap, not
by a review. Clustering had its own review, which added L1 to L5. Each row gives the failing case, its severity,
the fix now in the design (or the reason for none), and the test or run
that covers it. A test named here is a ``make test-NAME`` testbench and its
``+TEST`` case.

.. list-table::
   :header-rows: 1
   :widths: 5 33 6 30 26

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - R1
     - Four channels enabled, the other groups idle or gated. Groups that
       never mark a frame hold every trailer to its 1,024-cycle deadline,
       and a group waking after a quiet spell scans from stale index
       entries.
     - High
     - Span completion, the time index and frame sequencing run on the
       ungated clock and use the time itself as a bound, so an empty group
       marks each frame a fixed few cycles after its end.
     - tdc8 gated_groups (every trailer within 64 cycles of its frame end, 26
       measured); group_buffer empty; tdc8 idle_gate and idle_gate_short
       (the group gate closes between sparse pulses, trailers within 64
       cycles); tdc_power64 idle_groups (groups with every channel
       gated, trailers within 64 cycles)
   * - R2
     - Continuous calibration reaches an enabled channel with no hits and
       waits for ever, so no other table is refreshed.
     - High
     - Collection timeout (CAL_TIMEOUT), the channel is abandoned and
       counted, the rotation moves on.
     - engine testbench (silent channel, timeout); tdc_cal timeout (a
       quiet enabled channel abandoned twice while the other channels get
       exact tables)
   * - R3
     - The late-edge threshold taken from the image distance S. With
       uneven bins S differs from P0 by several taps, and edges near the
       end of the period fold into the first bins.
     - High
     - P0 measured only from edges first seen within two taps of tap 0.
       S only predicts images, with an eight-tap tolerance. With even
       parity an unmatched transition is old.
     - edge_assembler directed and random runs on a line with uneven bins
       (each reported time within 60 ps of the true edge); tdc8
       span_mismatch
   * - R4
     - A swap chain across groups (channel 0 into the spare, then channel 8
       into the freed table) leaves the freed table's port driven by the
       old group, or breaks a TOT record's second read if the owner
       changes at once.
     - High
     - Owner register per table, rewritten at the swap. The old table
       stays with its group for a guard covering the lookup and the TOT
       second read before the engine gets it.
     - table_store chain and random_c (TOT reads straddling swaps);
       tdc_cal burst (TOT hits across every swap use one table, old before
       new)
   * - R5
     - The channel under calibration is disabled mid-collection and the
       next channel's codes land on the old histogram.
     - Medium
     - Every abandon or restart runs the clearing pass before sampling
       resumes, and so does reset. The build pass clears each bin as it
       reads it.
     - engine testbench (disable, mode and resolution change, reset in a
       collection and in a build pass); tdc_cal disable, resolution and
       reset (the next tables match the model bit for bit)
   * - R6
     - A channel is disabled mid-pulse in TOT mode. Its open record never
       leaves, the group never passes the frame end, and the buffer fills.
     - High
     - An open TOT record leaves with TOT_OVF on disable or on leaving TOT
       mode, and the assembler state resets on enable.
     - edge_assembler directed; tdc8 mode_change
   * - R7
     - A change from LEAD_TRAIL to TOT at a boundary meets a falling edge
       still in the front end, which is dropped as an orphan.
     - Medium
     - The configuration travels with the snapshot through the front end.
       The line enables change at the boundary.
     - edge_assembler directed and mixed; tdc8 mode_change
   * - R8
     - A hit sent in triggerless mode is sent again by a triggered window
       that reaches back over it after a mode change.
     - Medium
     - No scan starts before the buffer head. Windows are cut at the
       boundary where the readout mode or TRIG_LAT changed, and flagged.
     - tdc_trig mode_change and late_end (every hit once in its frame or
       in each matching event, cut events flagged)
   * - R9
     - At 8 MHz per channel a frame scan that chases the live write
       pointer skips the next frame's hits until its deadline, and loss
       grows to about 2.5e-3.
     - High
     - The write pointer is latched when the group passes the frame end
       and the scan stops there.
     - group_buffer steady and boundary; tdc64 hit_loss_8mhz (no hit lost)
   * - R10
     - A burst of 16 triggers whose deadlines count from arrival closes
       most events before they start.
     - High
     - The event deadline counts from the latest of arrival, window end
       and the previous close. Buffer stamps are 20 bits.
     - group_buffer windows_overlap (overlapping windows); tdc_trig burst
       (16-trigger bursts at 4 MHz, events within their close bound, losses
       counted), burst_lossless (the same at 2 MHz, no hit lost) and
       burst_drop (the seventeenth trigger dropped and counted).
       burst_strict (two 4 MHz bursts, no hit lost); tdc_trig64 burst (the
       same on 64 channels, every loss counted, events within their bound)
   * - R11
     - TRIG_LAT 5750 at 8 MHz per channel needs about 640 live hits per
       group against 512 entries.
     - Medium
     - None in the design, the buffer size is the requirements'. The
       limit is stated in the specification.
     - tdc_trig group_limit and bringup (4 MHz per channel, no hit lost),
       above_limit (8 MHz, every loss counted, events go on)
   * - R12
     - Half resolution saves only about 12% when every register is
       clocked, since the encoders are a quarter of the flops.
     - High
     - Register banks load only when written, the encoder keeps its
       even/odd split, and half resolution holds the odd half. Idle
       channels and groups are clock-gated through the gate wrapper.
     - clock_gate (gate behaviour in both simulators); tdc8 idle_gate and
       the ``*_idle`` runs (gating leaves the stream unchanged); make power
       after the even and odd encoder halves, the quiet assembler and the
       gated RAM clocks (half resolution 0.910 of full, target 0.70, and
       idle 0.205, target 0.20, both missed and listed in the README's
       known issues)
   * - R13
     - The mean offset of two tables at 2^24 codes misses the one-LSB
       target 1.4% of the time.
     - Medium
     - hits_log2 up to 26, 27-bit histogram bins.
     - ``make resolution`` at 2^25 codes per channel, seed fixed before
       the run (worst mean 0.87 LSB, worst RMS ratio 1.017)
   * - R14
     - A gated group sends its frame marker before an edge in the frame's
       last cycle has woken its channel, and the hit is neither sent nor
       counted.
     - High
     - Span completion is bounded by the count minus the full front-end
       latency from the macro's sampling, whatever the gates do, so a
       group never marks a frame before the latest hit of that frame has
       reached its FIFO.
     - tdc8 frame_edges and frame_edges_idle (hits in the last cycle of a
       frame, the second with idle gating); tdc8 idle_gate (activity in the
       first closed cycle and the cycles around it, and pulses in the last
       cycle of a frame); tdc_power long_gated (the last cycle of a frame
       after two gated frames)
   * - R15
     - A channel is disabled and enabled again, its P0 restarts from a
       TDL_SPAN that is 12 taps short, and 4% of its hits are moved to the
       previous cycle.
     - High
     - Measured S and P0 are kept through disable and enable. After reset,
       a resolution change or a TDL_SPAN change no late correction is made
       until P0 has been measured.
     - edge_assembler directed (disable and enable keep S and P0); tdc8
       span_mismatch
   * - R16
     - Records held in a stalled FIFO outlive their 16-bit stamp, pass the
       age check and leave 65,536 cycles late.
     - Medium
     - Every FIFO head is checked in every cycle, also while the arbiter
       is stalled, and dropped and counted when it reaches 2^14 cycles. A
       record taken in triggered mode and held at a full buffer is aged
       the same way.
     - Arbiter design; group_buffer windows_full (buffer full in triggered
       mode); tdc_trig stall and stall_long (stalls of 15,000 and 40,000
       cycles fill the buffer and the trigger FIFO, events close at their
       deadlines, every hit sent or counted)
   * - R17
     - A channel disabled at a boundary with an edge in the frame's last
       cycle is dropped from span completion while its record is still in
       flight, and the record is lost uncounted.
     - High
     - Span completion takes no account of enables. It is bounded by time,
       open TOT records, FIFO heads and the lookup, so a disabled channel's
       last records still hold the frame open.
     - tdc8 mode_change
   * - R18
     - The bring-up script writes TRIG_LAT, TRIG_WIN, CAL_CTRL and
       PWR_CTRL after APPLY, and they never take effect.
     - Medium
     - These registers take effect at the next frame boundary after their
       own write. APPLY captures the shadow registers at its own write.
     - tdc_regs apply (APPLY captures at its own write); the B registers'
       effects are not visible until triggered readout, calibration and
       power control are built
   * - R19
     - Triggerless, the stream stalls long enough to fill a group buffer
       while a record of the current frame still waits in a channel FIFO.
       The arbiter stalls on the full buffer, the frame can never pass, no
       entry is freed, and the group hangs until the age limit drops the
       record 2^14 cycles later, losing every FIFO's hits meanwhile.
     - High
     - In triggerless mode a full buffer drops the arbiter's record and
       counts it lost instead of stalling, so the frame passes and the
       buffer frees.
     - tdc8 long_stall, long_stall_tot and very_long_stall (the buffer
       fills, every hit is sent once or counted, frames leave within 64
       cycles again after the release)
   * - R20
     - TRIG_WIN above TRIG_LAT, so a window ends after its trigger, and
       the readout mode changes at a boundary before the window end. The
       groups have already started the window with its full end, and the
       header has left without CUT.
     - Medium
     - A trigger is released to the groups and the merger only once its
       window has ended. A boundary that cuts it finds it still in the
       trigger FIFO and shortens it there.
     - group_buffer windows_late_end and windows_wrap (late releases);
       tdc_trig late_end
   * - R21
     - A group with no window to read frees hits up to TRIG_LAT + 16
       cycles back, while a window whose end has not passed waits in the
       trigger FIFO with an older start. Its hits are freed before it is
       read.
     - High
     - The stale horizon is never later than the start of the oldest
       window not yet released, and a group uses it only once it has read
       every released window.
     - Trigger unit design; group_buffer windows_held_horizon and
       windows_late_end (fail when the horizon is not held back); tdc_trig
       late_end and frame_cross (TRIG_WIN above TRIG_LAT, no hit lost)
   * - R22
     - The stream is stalled for many frames while the host toggles the
       readout mode at every boundary. Every switch takes a place in the
       readout queue, which fills.
     - Low
     - The queue has 32 places of which triggers may take 16. A switch
       that finds it full takes effect at the next boundary with a place.
     - Assertion on the queue (no overflow); tdc_trig queue_full (20
       switches and 18 triggers behind an 82,000-cycle stall, the 20th
       switch acts at the first boundary after the release, every hit sent
       or counted)
   * - C1
     - An index word holding both a slot's start pointer and its passed
       pointer is written about 80 cycles into the next slot, but the next
       frame's scan reads it about 15 cycles after the boundary and finds
       the word of 256 slots earlier. With the buffer full the queue of
       waiting start pointers outgrows its bound.
     - High
     - The index holds only start pointers, loaded in each slot's first
       cycle with a flag that says whether span completion had passed the
       slot's start. An entry is used only when it was loaded for the slot
       asked, otherwise the scan starts at the head. Frame ends and window
       stops are latched live.
     - group_buffer boundary_scan, short_path and windows_tot (fail when
       entries are loaded late and used unchecked); tdc8 boundary_scan;
       tdc_trig boundary_scan and full_buffer
   * - C2
     - Ten triggers at TRIG_LAT 5750 with the stream stalled for 12,000
       cycles. Event 8 looks up its window start after the slot was
       rewritten, and the head frees the live hits of events 9 and 10
       uncounted.
     - High
     - A group reads a window's start pointer when the window is released
       and holds start and stop pointers for up to 16 windows. The head
       follows the oldest held start.
     - group_buffer windows_long_stall (stalls of up to 40,000 cycles with
       16 held windows); tdc_trig stall_queue (ten queued triggers, 12,000
       cycles of stall, every matched hit sent once or counted)
   * - C3
     - Assembler registers that load on valid records only freeze P0 and
       S at TDL_SPAN, because an image makes no record, and a LEAD-mode
       falling edge leaves the line level stale.
     - High
     - The tracking state loads with every snapshot that holds a
       transition, a level change or a new configuration, and only then.
       Record registers load on valid records, and a pulse's age is the
       count minus a base stored at its start.
     - edge_assembler span_mismatch (TDL_SPAN 300 against a 306-tap span,
       images at 307) and its quiet-snapshot assertions; tdc8
       span_below_tdl_span (LEAD pulses, every hit exact)
   * - C4
     - A trigger unit that holds every register in triggerless mode, with
       14 triggers queued at the change, cannot pop its queue as events
       close, and a frozen synchronizer can report a false edge on waking.
     - Medium
     - The unit goes idle only when it and the configuration are
       triggerless and every reader has read every item. It wakes at every
       frame start. The synchronizer, the edge detector and the event
       number never hold (the number has a gate of its own that opens on
       every trigger), because a trigger in triggerless mode still takes
       its number.
     - Trigger unit idle assertions; tdc_trig mode_queue (14 queued events
       at the change) and mode_queue_lead (pulses across the idle entry and
       exit, TRIG_COUNT exact, no event number repeated)
   * - R23
     - A hit converted at the old resolution and still queued after a
       resolution change's clearing pass is sampled by the new collection.
     - Medium
     - Records carry the resolution of their snapshot, and the engine takes
       a code only when it matches the collection's.
     - cd_engine stale_tag and stale_random; cd_engine_two_channel
       stale_tag; tdc_cal resolution_stall
   * - R24
     - A switch from half to full resolution while the odd half's clock is
       closed leaves the odd registers stale for the first full-resolution
       snapshot.
     - High
     - The odd taps' mask, the odd half's gate and its forced load all
       follow the configuration that travels with the snapshot.
     - encoder (back-to-back resolution switches with the odd clock closed
       and open); tdc8 resolution_switch and resolution_switch_idle
   * - R25
     - A channel's clock closes while an encoder stage or the assembler
       still holds a transition. The in-flight check saw only the
       assembler's output register.
     - Medium
     - Every encoder stage and the assembler report busy, and the power
       controller's assertion covers them all.
     - tdc_power and the tdc8 idle runs with the assertion on
   * - R26
     - RAM macros clocked every cycle draw their access energy whether
       selected or not, and a 1R1W macro whose clock closes between reads
       could lose the read data its user expects to hold.
     - Medium
     - Each macro row and port is clocked through the clock gate wrapper
       enabled by its own select. Its output register keeps the last read
       data, and the models assert they are clocked only when selected.
     - table_store, cd_engine and group_buffer; the models' assertion in
       every top-level test; make power
   * - R27
     - TRIG_WIN above TRIG_LAT with a group's buffer full. A record before
       a held window's end waits at the buffer entry until it ages out,
       while the group's other records wait or are dropped.
     - Medium
     - While the buffer is blocked by a held window whose end has not
       passed, such a record is dropped and counted at once.
     - group_buffer windows_blocked; tdc_trig late_full, full_early and
       full_early_stall
   * - R28
     - Started from an unknown state, the stream's last flag stays unknown
       for nine cycles after reset, because its register has no reset.
     - Medium
     - The last flag is qualified by the stream's valid.
     - make gate (reset run on the synthesized netlist)
   * - R29
     - Triggered readout after more than 1,024 hits of a group went
       through the buffer within the stale horizon (triggerless
       calibration traffic, then a switch to triggered readout). The
       buffer pointers repeat every 1,024 writes, so an index entry more
       than a pointer lap old looks live, and the head jumps over a held
       window's hits, which are neither sent nor counted.
     - High
     - The buffer pointers cover the index span plus the buffer depth (15
       bits), so an entry old enough to alias is never read.
     - group_buffer windows_stale_lag (fails with 10-bit pointers); tdc_cal
       resolution_stall
   * - R30
     - The register files' LEF leaves M4 open in a thin strip between their
       signal pins and their own supply rails, and the router shorts access
       vias and patches to the rails (532 violations).
     - High
     - The layout obstructs M4 over each register file before detailed
       routing and keeps a 10 um halo around the macros.
     - make pnr (no router violation, setup and hold met at both corners)
   * - R31
     - Triggered readout with a later window that ends before an earlier
       one (TRIG_WIN lowered between the triggers, a window cut to be
       empty, or TRIG_WIN 0). The later window is taken as already ended
       in the cycle in which span completion passes the earlier window's
       end. Both write a stop pointer, but only the first write was made,
       so the earlier window's scan stops at a stale pointer and a hit of
       its window is neither sent nor counted.
     - High
     - Both stop pointer writes are made. They go to different window
       slots, which an assertion checks.
     - events_span proof (fails at step 19 with one write); tdc_trig
       window_end_order
   * - K1
     - The source is switched from COINCIDENCE to EXTERNAL at a boundary
       while a channel's flag sits in its history. A clock gate that closes
       at once freezes the bit, and when the source returns a frame later a
       flag of the pair's other channel meets it and makes a trigger, an
       ``o_coinc`` pulse and an event for a coincidence that never
       happened. With the gate forced open the bit would have shifted out,
       so gating would change the stream. Waiting for empty histories
       instead keeps the gate open for ever at EXTERNAL.
     - High
     - The groups' flag registers load, and so the histories take flags,
       only while the source in force includes COINCIDENCE, so histories
       drain within nine cycles. The unit's gate closes only when every
       flag, history, decision stage, the hold-off count and ``o_coinc``
       are zero, and no coincidence with a stamp after the switch is found.
     - coinc proof (a closed gate holds only registers that would load
       their own value); tdc_coinc source_switch_gated and
       source_switch_test_mode (the same stream with every gate forced
       open)
   * - K2
     - Triggerless readout, source COINCIDENCE or EITHER, trigger queue
       empty. A trigger unit that holds its registers would miss an
       internal trigger, which then takes no number while ``o_coinc``
       pulses, and waking it with the edge-detector reload would swallow a
       pin edge in that cycle.
     - High
     - The internal trigger enters beside the pin's edge detector, whose
       synchronizer, edge detector, numbering and stamp stages run in every
       mode (the number behind a gate that opens on every trigger). The trigger unit's idle state holds only
       its queue and read ports, and nothing reloads on waking.
     - tdc_coinc asleep_pin (a pin edge in the same and the next cycle as
       an internal trigger with the unit idle, every trigger numbered) and
       triggerless (consecutive numbers in TRIG_COUNT); the trigger unit's
       assertion that an edge is numbered while idle
   * - W1
     - The table is read when a hit is corrected. The host turns MODE.walk
       off at a boundary and rewrites channel 5 while 16 queued events
       (about 4,600 stream cycles) still hold TOT hits from before the
       boundary with the walk bit set. They are corrected from a half
       written table with a new shift, and two copies of one hit in
       overlapping events can differ.
     - High
     - Two banks, each with its own table and WALK_CTRL. MODE.walk_bank
       travels in the record beside the walk bit. The host writes only a
       bank that is not busy, and the bank left at a switch stays busy
       until the unit has taken in the header of the first frame or event
       whose window starts at or after the switch, or triggered readout has
       nothing left to send. Busy accesses get PSLVERR.
     - walk random and resets (bank switches with hits of both banks in
       the pipeline); tdc_regs walk_regs (both banks busy after the switch,
       the old bank free after the first frame header, PSLVERR on the busy
       bank); tdc_walk bank_switch (16 events of old-bank hits queued
       behind a stalled stream across the switch, every word against the
       model, PSLVERR on the old bank, its release by the idle readout
       queue pinned between B + 8,208 and B + 8,212, the old bank rewritten
       as soon as it reads free), switch_back (a switch back to the bank
       still busy from the switch before, with both banks busy after it),
       overlap (copies of one hit in overlapping events across a switch),
       apply_in_flight (walk bit and bank across APPLY boundaries with hits
       in flight) and pslverr (writes set up in the cycle before and the
       cycle of the boundary that puts their bank in force); in every
       tdc_walk run each busy state shown by PSLVERR or WALK_STAT is
       checked against the busy rule worked from the stream;
       switch_triggered (the old bank freed by the first event whose
       trigger lies 8,192 cycles after the switch while the readout queue
       never drains); walk_bank proof (busy state and host accesses
       against the busy rule)
   * - W2
     - Past the last segment the residual would be 256, which a 9-bit
       signed operand cannot hold. With o = 500 and m = +100 the
       correction comes out as 400 instead of 600, and taking the operand
       as unsigned breaks every negative slope.
     - High
     - Past the last segment c = o + m is selected rather than
       multiplied. The residual is 8 bits, zero-extended into a 13 x 9
       signed multiply.
     - walk random, full_rate and stalls (widths below the base, on every
       segment start, inside segments and past the last segment, negative
       slopes and both clamps counted against the arithmetic of the
       specification); tdc_walk function (every segment edge, inside and
       just below each edge, at and past the end of the last segment,
       rising and falling slopes, both clamps and the o = 500, m = +100
       case, each word against the model) and random (random tables at
       shifts 8, 10 and 13)
   * - W3
     - A host access takes the one-port RAM in the cycle after a hit's
       read, or during a stall, and the waiting hit then uses the host's
       word, or X after a write. The formatter's one-word skid buffer
       cannot absorb four words in flight.
     - High
     - Host accesses reach only a free bank, so they never meet a hit's
       read. The RAM output is registered inside the unit, a stall in the
       cycle after a read moves it into a hold register, and the unit
       stalls as a whole on the formatter's registered ready.
     - walk host_busy and stalls (host reads and writes of the free bank
       at full rate with ready toggling, the bank output overwritten
       during a stall); the unit's assertion that no hit read meets a host
       access; tdc_walk host_traffic (reads and writes of the free bank and
       refused accesses to the bank in force during 8 MHz TOT traffic with
       ready at 50% and long stalls, every corrected word against the
       model); walk_bank proof (no hit read meets a host access)
   * - W4
     - The last stage holds o + (m r)/256 with the clamp and then f - c
       with its borrow, two dependent carry chains of about 1.9 to 2.0 ns
       against 1.739 ns.
     - Medium
     - The add and clamp have a stage of their own. The last stage keeps
       one 12-bit subtraction, with C - 1 prepared a stage earlier. The
       13 x 9 slope product, which still missed the clock at eight
       channels, is formed as two 13 x 4 partial products in one stage and
       summed in the next, so the unit has six stages and adds six cycles
       of latency.
     - make synth and make synth-layout, worst paths through the unit;
       walk proof at six stages
   * - W5
     - A reload of 2,048 words that steals one stream cycle a write, at
       8 MHz per channel on 64 channels, builds a backlog of about 1,800
       words, so frames close at their deadline with hits lost. WALK_DATA
       waiting for the RAM, or for the 2,048-cycle clearing pass, breaks
       the wait-state rule and can hold the bus for 2,048 cycles.
     - Medium
     - Host accesses reach only a free bank and take no stream cycle.
       During the clearing pass every WALK_DATA access and WALK_CTRL write
       ends at once with PSLVERR, and WALK_STAT shows the pass.
     - walk host_busy (no stream cycle taken by host accesses); tdc_regs
       walk_regs (accesses during the clearing pass refused at once, the
       wait states of every access timed); tdc_walk drain (a stream
       backlog leaves one word a cycle while the free bank is reloaded, as
       it does with no host access), reload (three whole-bank reloads
       during 8 MHz traffic on eight channels, no hit lost) and
       reset_access (accesses in the first cycle after reset and through
       the clearing pass, whose end is checked to the cycle) and
       reset_cut_access (accesses set up in reset or cut by a reset,
       refused as set up in the first cycle after reset); tdc_walk64
       walk64 (a reload of the free bank and a switch in mid-run on 64
       channels at 4 MHz a channel, the stream ready 90% of cycles, no hit
       lost); walk_bank proof (no host access during the clearing pass,
       also one set up in reset)
   * - W6
     - The bank left at a switch is freed by a header whose frame or event
       number is at least the number at the switch. After the 40-bit
       number wraps (about 90 days of frames), a header numbered near zero
       never frees a bank left near the top, and the host is refused that
       bank for good.
     - Medium
     - Numbers are compared modulo 2^40: a header frees the bank when its
       number is equal to or newer than the switch's, by the sign of the
       difference.
     - walk (its bank-state bench starts the frame and event numbers just
       before the wrap); walk_bank proof with numbers that start anywhere
       and wrap
   * - L1
     - LEAD, W = 3. Channel 4 opens a cluster in cycle 100 and channel 5
       joins in 101, but channel 5's FIFO is full and its record is
       dropped. Decisions matched to records in order then hand the
       member decision to channel 5's next record, which vanishes into a
       cluster it never belonged to, and every later decision of the
       channel is one record off. Skipping the decision instead leaves the
       slot waiting for ever, and the group never passes the frame end.
     - High
     - Each channel pairs its n-th waiting record with its n-th decision,
       whether the record was kept, dropped by the FIFO's full test or
       dropped as a third record of a snapshot, and whether the decision
       comes first (an open pulse) or the record does. A dropped member
       is reported to its slot, and a member dropped later by the age
       limit or the full-buffer rule is reported the same way, so the slot
       waits for one member fewer.
     - tdc_cluster lost_members (members lost at a full FIFO before and
       after their cluster closed, every later hit of the channel checked,
       a cluster with every member lost); cluster proof (a tracked member
       dropped at its FIFO is counted lost and never sent)
   * - L2
     - Triggered overload with the buffer full of live hits and the
       arbiter stalled. A slot holds an absorbed member inside the oldest
       open window and the other member ages out at its FIFO head. The
       slot completes but its entry has no buffer place, so the span never
       passes the window end and the group is dead.
     - High
     - A slot holds one buffer place from its first absorbed member until
       its entry is written, and the buffer's ready test counts held
       places, so a completed entry always finds its place. A completed
       entry that meets a passing hit holds new records out of the lookup
       until it is written.
     - tdc_cluster overload (TRIG_LAT 5750, showers above the lossless
       limit and a stall, members dropped at the full buffer, every loss
       counted, no hang); group_buffer held runs (held places in the
       ready test)
   * - L3
     - The enable changes at a boundary B. An edge of B - 2 reaches the
       group after B, so its flag is taken under one setting and its record
       judged under the other. Its unused decision shifts the channel's
       later records, or records from before B wait for decisions that
       never come.
     - High
     - The enable travels with the snapshot like every front-end setting,
       so an edge's flag and its record are judged by the same snapshot.
       Each flag with clustering on gets exactly one decision, and the
       finder and slots keep running until they have drained.
     - tdc_cluster enable_switch_lead and enable_switch_tot (the enable
       set and cleared at boundaries with edges on both sides)
   * - L4
     - An event closes at its deadline while the buffer holds a cluster
       entry of channels 8 to 10 whose channel 9 member was lost. One lost
       bit cannot say that two hits are now lost, and a cluster whose
       members were all lost would still write an entry with no time.
     - Medium
     - The slot and the entry keep the mask of the members that arrived,
       and a drain counts one lost hit per mask bit against that member's
       channel. A slot with no arrived member is freed without a write.
     - tdc_cluster stall_drain (entries drained after their frame's
       close, lost counts per channel) and lost_members (a cluster with
       every member lost sends no word)
   * - L5
     - TRIGGERED to TRIGGERLESS at B with channel 2 at B - 2 and channel 3
       at B + 1. Channel 3 joins the cluster stamped B - 2, which the new
       frame's scan skips and the old windows do not cover, so its hit
       leaves nowhere and is not counted.
     - Medium
     - A boundary at which any setting becomes active closes every open
       cluster after cycle B - 1, so no cluster holds edges from both
       sides.
     - tdc_cluster readout_switch (readout mode and TRIG_LAT changed with
       clusters straddling the boundary), boundaries and boundaries_tot
       (boundaries with and without a setting change)

Where the specification states the plan differently
---------------------------------------------------

The clustering rules of the plan hold, and the specification states three
details differently:

- The plan gives every decision D_CLUSTER cycles after the cluster's first
  edge at most. The finder instead delivers each edge's decision a fixed
  20 cycles after that edge's own snapshot, whatever the cluster. A
  channel's decisions then come one a cycle at most and always in the
  order of its records, and the wait of a record is the same for every
  edge.
- The plan reports a record dropped before its decision to the finder
  beside its flag. In TOT mode a short pulse's record can be dropped after
  its flag but before its decision, so the channel pairs records and
  decisions itself (L1) and reports every dropped member to its slot,
  before or after the close alike. The slot then waits for one member
  fewer, as the plan intends.
- When a slot becomes free depends on the arbitration of the group's
  FIFOs, so the specification bounds it (held for every cluster closing
  in the ten cycles after its own, free again within 64 cycles of its
  close while the group is not congested) and leaves the cases between
  open, with CLUSTER_COUNT and CLUSTER_MISSED saying which way each went.
