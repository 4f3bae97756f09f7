Design review
=============

Before design work started, the architecture of the block was checked against
concrete cases, each worked step by step, and it was fixed where a case
failed. The table keeps each failing case, its severity, the fix, and the
test or run that covers it. A covering test that still fails is named as
such, and it is listed among the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 1G express frame that starts while the previous express frame is
       still in the transmit FIFO is checked against the time left from now,
       not from when the wire is free, and ends after its gate closes. The
       same happens behind a long preemptable frame when preemption is off.
     - high
     - The selector tests the guard band from a projected wire-free time that
       counts frames already released on either path and the part of a
       preemptable frame that cannot be preempted.
     - Top-level tests guard_close, gate_random and step_at_offer, with the
       guard-band assertion of the egress checker.
   * - R2
     - A preemptable frame passes the relaxed rule just before its gate
       closes, but hold is already high. The MAC merge sublayer holds it back,
       and it is sent after the release inside another class's window.
     - high
     - For a preemptable frame the deadline is the next hold rise, and no
       preemptable frame starts while hold is high.
     - Top-level test guard_hold, and the egress checker's assertion that no
       preemptable frame starts while hold is high.
   * - R3
     - Close times seen only one entry ahead are too short when a class stays
       open over many short entries, so long frames never start. A long
       silent window made of short entries never looks long enough for LPI,
       and a hold advance longer than one entry is raised late.
     - high
     - At list commit a backward pass stores with each entry the time to the
       end of its silent run, to the next hold rise and, per class, to the
       next close. Nothing looks ahead at run time.
     - Gate unit tests annotate and lpi_runs, and top-level test long_open.
   * - R4
     - A preemptable frame started under the relaxed rule before a long
       silent window is paused by hold and stays paused, so the transmit side
       is never idle and LPI covers none of the window.
     - high
     - A close that starts a silent run long enough for LPI applies the
       whole-frame rule to preemptable frames.
     - Top-level tests hold_before_silence and guard_silence.
   * - R5
     - One fixed output delay for all edges cannot fit a start latency that
       varies by about 20 ns at 10G, so a frame either arrives before its gate
       opens or ends after it closes.
     - high
     - The specification derives ``L_min`` and ``L_max`` from the read
       priority order. The guard band uses ``L_max``, and hold and LPI edges
       use their own synchronizer latency.
     - Top-level tests gate_all_open, edge_spread and express_latency_1 to
       express_latency_4.
   * - R6
     - All eight ports swap lists at one base time. A serial modulo per port
       with gates closed meanwhile keeps the last port closed for about 1 µs,
       and a frame started under the old list crosses a close of the new one.
     - high
     - A future base time flips the bank at position zero after entry 0 has
       been fetched, with no modulo and no closed gates. An armed swap ends
       every close time at the base time unless the new entry 0 keeps the
       class open.
     - Gate unit test swap_future, and top-level test swap_all_ports.
   * - R7
     - Seven replicas of a broadcast end in seven successive cycles, and each
       decrements the same reference count from a stale value. A cell leaks
       per broadcast, or the chain is freed twice.
     - high
     - Every reference count update goes through one read-modify-write
       pipeline that forwards from every stage. Queue counts change at one
       place per cycle.
     - Buffer testbench, test burst7
   * - R8
     - A header word loses to data writes and bank conflicts while its frame
       is already queued, selected and read, so the previous frame's header is
       sent. A bridge's last data words can also still be waiting when its
       commit arrives.
     - high
     - The bridge commits only after its last word is written. Header writes
       have top priority and win bank conflicts, and the enqueue waits for the
       header write.
     - Buffer testbench, tests bank_conflict and held_word
   * - R9
     - A receive reset carried into the core drops the first-cell pointer of a
       partly stored frame, and its cells leak. A lookup response in flight is
       taken by the next frame. A core reset cuts a transmit frame with no
       error flag, so the MAC sends it with a good FCS.
     - high
     - Only the FIFO pointers and the port-side datapath reset together. The
       core side ends the frame as truncated, returns its cells and discards
       stale lookup responses. A core reset reaches the transmit side as an
       abort that ends the frame with the error flag.
     - Top-level tests reset_rx, reset_tx and reset_core
   * - R10
     - A frame with a bad FCS on one plane passes recovery first and is then
       discarded by the buffer, so its good twin on the other plane is
       eliminated as a duplicate and the frame is lost on both.
     - high
     - Commits with a bad status bypass sequence generation, recovery and the
       FRER counters.
     - Murphi message model (``make model``), FRER unit test directed_cases and
       top-level test bad_status_then_good_twin.
   * - R11
     - With all ports idle and lists running, only the event comparators in
       the gated scheduler slice can see an event coming, so that slice's
       enable stays on in every cycle.
     - high
     - An always-on comparator holds the earliest next event of all ports,
       less a fixed lead, and wakes the slice, as does the time step strobe.
       Close times are computed only for ports with a queue that is not empty.
     - Top-level test idle.
   * - R12
     - Replicas from a stream mask are not reduced by port enable, so a
       disabled backbone port keeps getting replicas after its flush, and
       their cells are never freed.
     - medium
     - At commit the destination mask is reduced by every disabled port.
     - Buffer testbench, test flush
   * - R13
     - The write-port budget assumed 203 M words/s. Frames of 65 bytes take 6
       words each, 229 M words/s in all.
     - low
     - Budget corrected. It is still below the 300 M words/s that each side
       keeps in a contested bank.
     - Top-level test rate (minimum-size frames on all ports at line rate)
   * - R14
     - All eight gates open at once with an express frame at each head. The
       first words of all starts outrank frames in progress, so a 10G frame
       runs dry and is sent bad, and the last port starts well over two port
       cycles after its edge. Tests that open one port at a time pass.
     - high
     - Openings are evaluated ``L_max`` early, every start preloads enough
       words to cover the worst read wait, and the port side presents the
       frame at the gate time.
     - Top-level test gate_all_open, and the transmit checker's assertion that
       no timed frame is presented before its release less ``G``.
   * - R15
     - On a 1G port saturated with preemptable frames, a frame paused by hold
       keeps its projected end in the future, so a short express frame fails
       the guard band for its whole window although the wire is free.
       Afterwards the error reverses.
     - high
     - An express candidate counts only earlier express frames and the part
       of a preemptable frame that cannot be preempted. A preemptable
       candidate counts the unsent remainder of a paused frame.
     - Top-level test guard_paused.
   * - R16
     - An armed swap keeps using the old list's annotations beyond the base
       time. A long express frame starts just before the swap and crosses the
       new list's first close by about 9 µs, and a wake placed by the old list
       leaves the PHY asleep when the new entry 0 opens.
     - high
     - While a swap is armed, every close, hold rise, silent run length and
       wake after the base time comes from the base time and the new list.
     - Top-level tests swap_close and swap_wake.
   * - R17
     - A zone instance floods an unknown unicast frame to both planes. The
       copies meet the far zone instance, which floods them back across the
       other plane, and they circle the ring for good.
     - high
     - A per-ingress mask for non-stream frames, whose reset value at the zone
       strap confines them to plane A.
     - Lookup testbench, test nonstream, for the mask. Top-level test regs for
       the reset value under every strap.
   * - R18
     - A list with an open entry and a silent entry, both plain set-gates,
       raises hold at the silent entry and never releases it, because no
       set-and-release entry follows. Preemptable traffic stops for good.
     - high
     - Silent-run hold is kept apart from programmed hold, the output is
       their OR, and silent-run hold falls when the run ends.
     - Top-level test silent_hold.
   * - R19
     - A preemptable frame started just before a hold that stays raised into
       a long silent run is paused through the run, so the transmit side never
       goes idle and LPI covers none of it, every cycle.
     - high
     - The whole-frame rule also applies before any hold that is not released
       before the next silent run long enough for LPI. The commit-time pass
       marks those entries.
     - Top-level test hold_before_silence, and the gate unit test random,
       which checks the flag after a swap.
   * - R20
     - A 1G port enters an 800 µs silent run of the old list, and a swap is
       armed 15 µs later whose entry 0 opens a queued class. The old run is
       judged long enough for LPI, the PHY sleeps, and the frame due at the
       base time waits. A set-and-hold new entry 0 likewise needs hold one
       advance before the base time.
     - high
     - While a swap is armed the silent run and the hold distance end at the
       base time like the close times, and LPI is judged on the shortened
       run (Commit and swap in the interface specification).
     - Top-level tests swap_in_silence, swap_hold_entry and hold_entry_first.
   * - R21
     - A base time a few hundred nanoseconds after the commit, or moved there
       by a step, passes while the annotation pass still runs with all
       engines reading, so the swap starts late or waits for a time that has
       gone.
     - high
     - A commit lead of 8 µs, plus the wake lead while LPI is requested, is
       taken from the commit write, a closer base time is treated as past,
       and an armed swap is checked again after a step.
     - Top-level tests base_time_lead, commit_lead_past and step_in_commit.
   * - R22
     - At 10G a base time 30 ns after an old entry starts needs new entry 0's
       opening, evaluated early, before that old entry is current. Fetched
       on demand, it reaches the client about 20 ns late.
     - medium
     - The engine holds the armed new entry 0.
     - Top-level test swap_near_entry_xg.
   * - R23
     - A time step lands in entry 63 while a commit pass runs. A walk from
       entry 0 summing intervals takes up to 64 reads per port and breaks the
       realignment bound.
     - medium
     - Each entry stores its start offset and realignment finds the entry by
       a binary search of at most seven reads.
     - Top-level tests step_in_commit and step_early_commit.
   * - R24
     - A 3 s cycle that is 70% silent. A run ending past 2^32 ns wraps as a
       32-bit offset and LPI is dropped at once, and an all-silent list summed
       twice around wakes the PHY mid-cycle.
     - medium
     - The cycle time is used as at most 2^31 - 1 ns, the annotation sums
       saturate, and an all-silent list is one run that never ends.
     - Top-level tests long_cycle_lpi, long_cycle_entry and all_silent.
   * - R25
     - The gate scheduler slice sleeps while the switch is idle. An engine
       that computes close times from the time base keeps the values of its
       last clocked cycle, so a 1,518-byte frame queued 10 µs into a 15 µs
       class 7 window of a 1G port starts and ends after the close. The same
       happens after a step that realigns 12 µs into the entry, and after a
       swap armed inside the entry whose new entry 0 closes the class.
     - high
     - Close times are 0 while every queue is empty and until the elapsed
       time has been computed again after a queue fills. After a realignment
       or an arming they come from the new position or the armed list before
       any start is offered.
     - Top-level test dr19_sleep_queue, and the gate close checker in every
       top-level test.
   * - R26
     - With 14-bit close distances a class open for 300 µs reads the
       saturated value for most of its window. Taken as unlimited, it lets a
       full-size frame cross the close. Saturated once at the entry start and
       never counted down, it stops frames about 16 µs early.
     - high
     - A saturated distance is taken as that many nanoseconds and counts down
       only once the close is nearer. The largest value, 16,383 ns, exceeds
       ``L_max + D + G`` of the longest 1G frame (12,858.7 ns).
     - Top-level test dr20_long_window, and the gate close checker.
   * - R27
     - A 10G opening comes 700 µs after its class closed, far beyond a 14-bit
       distance. An engine that places the opening's lead point from the
       saturated distance evaluates the opening late, and the waiting frame
       reaches the client more than ``G`` after the opening.
     - medium
     - Opening lead points are taken from the entry end in PTP time, and only
       close and hold distances saturate.
     - Top-level test dr22_long_closed.
   * - R28
     - After a step, an all-silent list or a silent run entered in its middle
       is realigned from its entry. If the run's end is measured from the
       realignment, or the all-silent list is taken as a run with an end,
       ``lpi_req`` stays low or falls early for the rest of the run.
     - medium
     - Realignment takes the silent end stored with the entry, measured from
       the entry start, and never for an all-silent list, so ``lpi_req``
       returns when the realignment ends.
     - Top-level test dr23_all_silent.
   * - R29
     - A list of set-gates entries has one silent entry. Silent hold rises at
       the run's start, and with no set-and-release entry in the list nothing
       lowers it, so no preemptable frame starts again.
     - high
     - Silent hold is kept apart from programmed hold and falls at the end of
       the run, as the list outputs of the interface specification define.
     - Top-level tests dr24_silent_hold and silent_hold.
   * - R30
     - A search reads set ``SA`` of a key that lives in ``SB``. Software then
       moves the key, writing it into ``SA`` and clearing its way in ``SB``,
       before the search reads ``SB``. Neither read sees the key, and the
       frame is forwarded as a non-stream frame.
     - high
     - A search reads ``SA`` and ``SB`` in consecutive cycles, and the issue
       hold keeps every table write out of that pair. Software writes the new
       way before it clears the old one.
     - Lookup unit test stream_move, with the stream checker's assertions
       that no write falls between the two reads of a search and that a key
       present throughout a lookup hits.
   * - R31
     - A first list is armed while 1,518-byte preemptable frames saturate a
       10G port. Every close is flagged for the whole-frame rule, so the first
       starts set one express limit that is unset only when ``Rp`` reaches
       zero. With preemptable frames starting back to back it never does, and
       no express frame starts while the preemptable queue lasts.
     - high
     - Each preemptable start keeps its own limit, which binds express starts
       only while that frame's guarded part is unsent. The selector keeps the
       pending limits in a short queue, oldest first.
     - Top-level test express_after_armed, with the egress checker's pending
       frames and the egress guard proof.
   * - R32
     - An express frame E2 is offered after a preemptable frame P admitted
       against the projection of an earlier express frame. The MAC sends E2
       first, and P's guarded part ends after its close, with preemption on
       (relaxed rule) or off (whole-frame rule).
     - high
     - The express test counts the unsent guarded part of every pending
       preemptable frame against that frame's limit, with preemption on or
       off, and from ``max(t + L_max, Ex)`` when preemption is off.
     - Top-level tests guard_express_push and gate_random.
   * - R33
     - Under that rule a frame drains, and a later preemptable start that
       leaves a gap raises ``Rp`` by the gap. Read literally, the drained
       frame is pending again with its limit in the past, and every express
       frame fails for up to ``L_max``.
     - medium
     - A frame stops binding once its guarded part has first drained, and a
       later rise of ``Rp`` does not bring it back.
     - Top-level test express_after_armed, with the guard model's pending
       list.
   * - R34
     - With preemption active, ``Pp`` stands still from each express decision
       to ``Ex``, a span that holds ``L_max`` and ``min(Rp, Np)`` besides the
       express wire time, and in a burst each frame adds ``Np`` again. ``Pp``
       runs microseconds ahead of the wire, the kept limits never drain, the
       short queue of limits fills, and preemptable frames wait on an idle
       wire until the buffer drops frames.
     - high
     - An express start adds its wire time and the cut overhead ``Nc`` to a
       future ``Pp`` instead, and a preemptable start that finds every limit
       kept joins the newest one rather than waiting.
     - Top-level tests preempt_burst, guard_join, preempt_load,
       preempt_load_step, preempt_tx_reset and step_at_offer, with the room
       assertion of the egress checker and the egress guard proof.
   * - R35
     - With preemption, ``Wx = max(t + L_max, Ex) + min(Rp, Np)`` adds ``Np``
       for every frame of a back-to-back express burst, so ``Ex`` runs 16 µs
       ahead of the wire after 16 frames of 64 bytes at 1G. Preemptable
       frames project from it, miss closes they would fit, and keep their
       limits for as long.
     - medium
     - An express frame waits for a preemptable fragment only from its own
       arrival, so ``Wx = max(t + L_max + min(Rp, Np), Ex)``.
     - Top-level tests preempt_burst and guard_join, with the egress guard
       proof.
   * - R36
     - A port is disabled after a time step and enabled again before its turn
       to realign. The realignment still takes the port at its turn and loads
       it although the disable cleared its freeze, so the port shows a
       realignment without a list, or swaps a list committed after the enable
       long before its base time. A set that the engine holds for the next
       entry stays valid across the load.
     - medium
     - A disable drops the port's pending realignment. A port whose freeze
       was cleared is passed over at its turn, and a realignment that has
       already chosen the port neither loads it nor swaps its list.
     - Gate bench tests enable_before_realign and rearm_before_realign, with
       the gate checker's assertion that a realignment loads only a frozen
       port.
   * - R37
     - A port is disabled for one cycle in the cycle that the list reader
       grants one of its fetches. The engine discards the granted set but
       keeps waiting for it, so after the enable a new commit never swaps
       until a time step or another disable.
     - medium
     - A stop leaves the engine's wait flags clear, also when a fetch is
       granted in the same cycle.
     - Gate bench test disable_in_fetch, with the gate checker's assertion
       that no wait flag is set in the cycle after a stop. Whether a one-cycle
       disable can arise from the register file was not checked.
