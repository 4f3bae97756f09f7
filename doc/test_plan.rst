Top-level test plan
===================

The top-level testbench drives every client of ``pgt_switch`` at once and
checks what comes out against a transaction-level reference model written from
the interface specification. You run one Verilator build of the whole switch,
with the bound checkers of ``dv/checkers``, and select a test with
``+TEST=<name>``.

Testbench
---------

The testbench is module based. Each part is a model of something outside the
block.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Model
     - Behaviour
   * - MAC receive client (``pgt_rx_bfm``)
     - Sends frames on a 64-bit or 8-bit client at line rate, with the
       preamble, FCS and minimum gap accounted as 24 byte times per frame.
       It can flag an error on the last beat and keep sending through a
       receive reset.
   * - MAC merge sublayer and PHY (``pgt_tx_merge_bfm``)
     - Takes both transmit clients of a port, gives express frames the wire
       at the next frame boundary, and preempts a preemptable frame when
       preemption is active, only where both fragments are at least 64 bytes
       with their CRC. It never starts or resumes a preemptable frame while
       ``hold`` is high. Ready can be stalled or dropped at random. It
       reassembles the frames, checks the client rules (no gap inside a
       frame, stable beats, ``keep`` and ``error``), and checks every frame
       against the gate schedule (see `Gate, hold and LPI tests`_). Its PHY
       sleeps on ``lpi_req`` and must not be offered a frame until its wake
       time has passed.
   * - Time-sync unit (``pgt_tsu_bfm``)
     - Drives ``ptp_time`` from the core clock with nanoseconds wrapping
       into seconds at 10^9, and steps it with ``ptp_step``.
   * - APB4 master (``pgt_apb_bfm``)
     - Read and write tasks that check ``pslverr`` and unknown read data.
   * - Gate schedule model (``pgt_gate_model_pkg``)
     - Gates, close times, hold, silent runs and LPI of every port as a
       function of PTP time, from the lists written over APB, with swaps at
       their base times
   * - Reference model (``pgt_model_pkg``)
     - Address and stream tables with the specified set index, learning,
       filtering, flooding and the non-stream mask, the commit rules with
       queue thresholds and descriptors, FRER generation and vector recovery,
       R-tag edits by port role, the port counters, and one expected queue
       per egress port and class.

Every frame seen at an egress client must match the head of a queue of the
same port and path, which checks content, port, path and order within a
queue. Frames that the model cannot time exactly (cut by a reset, or dropped
at a threshold under random backpressure) are marked optional, so they may be
missing, but they must not appear out of order. At the end of a test every
port counter is read over APB and compared with the model, and
``FREE_CELLS`` and ``FREE_DESC`` must read 1,016 and 2,048 (each receive
bridge keeps one cell in reserve).

Each test writes one pcap file per egress client (``portN_express.pcap`` and
``portN_preempt.pcap``) and the model's expected list ``expected.txt`` into
``build/top/<test>/``. A record holds the frame as seen at the client followed
by an FCS that the testbench computes. ``dv/scripts/check_pcap.py`` decodes the
files with tshark and compares the destination, VLAN ID, PCP and R-tag
sequence number of every record with the list. The test calls it at the end,
and you can also run it alone on a test folder.

Input frames come from ``dv/tests/cases/gen_frames.py``, which builds them with
scapy and writes one list per test. Run it again after you change it.

Running
-------

Build once from the repository root::

    verilator --binary --timing --assert --x-initial unique -Wno-fatal \
      -Wno-lint -Wno-style --top-module pgt_tb_top -j 4 \
      --Mdir build/top/obj -CFLAGS -O2 --output-split-cfuncs 5000 \
      -o Vpgt_tb_top -Irtl/include -f dv/tb/top/pgt_tb.f \
      -f rtl/pgt_switch.f dv/checkers/*.sv

Run a test from the repository root::

    build/top/obj/Vpgt_tb_top +TEST=smoke +verilator+rand+reset+2 \
      +verilator+seed+1 +verilator+error+limit+100000 +WATCHDOG=4000000

The error limit lets a failed assertion be counted instead of stopping the
simulation, so the test still prints its verdict. The test reads the
simulator's error count at the end and fails if any assertion fired, and it
reports failures during the first reset apart from later ones.

A test prints its progress and ends with exactly one line, ``PASS <name>`` or
``FAIL <name>: <reason>``. A watchdog (``+WATCHDOG=<cycles>``, 2,000,000 core
cycles by default) fails a hung test. ``+PPM=<n>`` spreads the port clocks
over ±n ppm of their nominal frequency. Port clocks share one phase
unless you give ``+SPREAD_PHASE``, because every distinct edge time costs a full
evaluation of the design. ``+TRACE`` prints every frame at the clients and every
model decision. ``+NO_PCAP_CHECK`` skips the tshark step, which otherwise fails
the test if tshark or a file is missing.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Test
     - Stimulus and checks
     - Cover points
   * - ``smoke``
     - Port 3 sends to an unknown station, then port 2 sends to the station
       just learned on port 3. Only port 3 receives the second frame.
     - Learn then forward, one 1G port to another
   * - ``flood``
     - Unknown unicast from a 1G and a 10G port and a broadcast, under 20%
       random backpressure
     - FLOODED, flood mask less the ingress port
   * - ``xg``
     - 40 frames of 60 to 1,518 bytes each way between ports 0 and 1,
       tagged and untagged, with 25% and 40% backpressure
     - 64-bit ``keep`` on every last-beat length
   * - ``vlan_pcp``
     - Frames of every PCP, untagged with a default PCP and priority
       tagged (VID 0), queued behind a stalled port 5 whose classes 0 to 3
       are preemptable. After release, each path must send in strict
       priority after the frame already in progress.
     - Class from PCP, default PCP, PVID, class path map, strict priority
   * - ``errors``
     - Error flag, runts of 40 and 59 bytes, 60 and 1,524 bytes, oversize
       of 1,525 and 1,600 bytes
     - RX_ERROR, RUNT, OVERSIZE, ``IRQ_STATUS[12]``
   * - ``limits``
     - Six broadcasts of 3 cells with port 4 stalled and its class 0
       threshold at 9 cells, then 90 frames of 1,518 bytes from port 0 into
       a stalled port 1
     - One replica dropped while its twin is delivered, DROP_QUEUE, NO_CELL,
       FREE_CELLS under load
   * - ``descriptors``
     - 300 broadcasts of 260 bytes from port 0 with every port stalled
     - DROP_DESC, FREE_DESC near 0, sent plus dropped equals offered
   * - ``replicate``
     - Broadcasts from every port with random backpressure
     - Replication to seven ports
   * - ``order``
     - 400 random frames between all ports, random classes and lengths,
       30% backpressure, preemptable classes on ports 0 and 6 with
       preemption active
     - Order within every queue, both paths, preemption at the merge
   * - ``reset_core``
     - Core reset in mid-traffic. The access phase of an ID read falls in
       the first cycle after the release.
     - Counters and PORT_ENABLE cleared, frames dropped while disabled,
       audit after the reset
   * - ``reset_rx``
     - Receive reset of port 3 200 cycles into a 1,000-byte frame, with the
       tail still arriving after the release, then a frame whose first beat
       falls in the first cycle after a second reset
     - TRUNCATED counted twice for the cut frame, frame after the reset
       received
   * - ``reset_tx``
     - Transmit reset of port 4 with frames queued behind a stall
     - Queued frames kept, at most the frames in progress lost, first
       frame within ``L_max`` of the release
   * - ``audit``
     - The ``order`` traffic with 50% backpressure and 20-cell thresholds,
       so replicas are dropped at random
     - FREE_CELLS 1,016 and FREE_DESC 2,048 after the drain
   * - ``rtag``
     - Zone strap. A talker stream from edge port 2 to both backbone ports
       with sequence generation, a listener stream from both planes to
       edge port 5 with recovery, and R-tagged unicast from port 1 to edge
       port 3
     - R-tag insertion on backbone ports, removal on edge ports, FRER
       counters and the next generated number
   * - ``rate``
     - Minimum-size frames on all eight ports at line rate for 20 µs
       (``+WINDOW_NS``), each port paired with another of its speed
     - Measured lookup rate against 38.7 Mpps, no frame lost
   * - ``regs``
     - Reset values, PSLVERR on partial writes and unmapped or unaligned
       addresses, read-only registers and reserved bits
     - Register map reset column

Gate, hold and LPI tests
------------------------

Every top-level test runs a wire monitor in the MAC merge model. It checks each
frame against the gate schedule model (``pgt_gate_model_pkg``) in PTP time, with
the edge tolerance ``G = 2 Tp``:

* an express frame's wire time, from its first beat for ``D``, lies inside an
  open window of its class,
* a preemptable frame starts with its class open and hold low, and its first
  ``min(D, Np)`` (relaxed rule) or whole ``D`` (whole-frame rule) ends before
  its class closes and before hold rises,
* a paused fragment resumes only while the schedule has hold low,
* ``lpi_req`` rises only with both clients idle, and no frame is offered while
  the PHY model sleeps or wakes.

The merge model preempts only where the fragment sent and the rest are each at
least 60 client bytes (64 with their CRC), and it resumes after hold falls. The
PHY model sleeps when ``lpi_req`` is high with both clients idle and takes the
time set by the test to wake after ``lpi_req`` falls, which is ``WAKE_LEAD - 2
G``. Frames started within 1.33 µs plus ``L_max`` of a time step are not
judged. Violations count as client rule violations, so they fail any test.

At the end of each gate test, every hold and LPI edge at the clients is
compared with the model's schedule, and the first express frame waiting for each
opening is timed from the opening. The test prints one line with the worst
figures. The gate tests build their frames in the testbench (tagged, with a
serial number in the payload) rather than from a scapy list.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Stimulus and checks
     - Covers
   * - ``gate_all_open``
     - All eight ports open class 7 at one edge with an express frame waiting
       and class 0 preemptable traffic in progress. Every opening within ``G``.
     - Review R14
   * - ``guard_paused``
     - Port 3 saturated with preemptable 1,518-byte frames, hold 2 µs before
       a 2 µs window. Every 64-byte express frame is sent in its window.
     - R15
   * - ``swap_close``
     - A 1,518-byte express frame at the head 1 µs before a swap whose entry
       0 keeps class 7 open for 2 µs. It is sent in the new list's reopening.
     - R16, swap while frames are in flight
   * - ``swap_wake``
     - An old silent run spans the base time. The PHY is awake and the waiting
       frame starts within ``G`` when new entry 0 opens.
     - R16
   * - ``silent_hold``
     - Open and silent plain set-gates entries, preemptable class 0 saturated.
       Frames flow in every open entry, hold follows the model.
     - R18
   * - ``hold_before_silence``
     - Set-and-hold window, then 700 µs of silence. LPI covers at least 90% of
       every run.
     - R19
   * - ``guard_close``
     - Six 700-byte express frames into a window that fits five, and a long
       class 0 frame into a class 7 window with preemption off.
     - R1
   * - ``guard_hold``
     - Preemptable classes under a set-and-hold window with a 4 µs advance
     - R2
   * - ``long_open``
     - Class 7 open across 24 short entries and the cycle wrap, 16 short
       silent entries, a hold advance longer than an entry
     - R3
   * - ``guard_silence``
     - Preemptable frames before an 85 µs silent run with preemption active.
       LPI covers at least 90% of each run.
     - R4
   * - ``edge_spread``
     - 28 openings on 10G port 0 with preemptable traffic and express frames
       of varied length. Every opening within ``G``.
     - R5
   * - ``swap_all_ports``
     - All eight ports swap at one base time with preemptable streams and
       long express frames queued just before it
     - R6, swap while frames are in flight
   * - ``step_edge``
     - Eight steps of +600 ns and -900 ns across the close of class 7 on all
       ports. Port 7 realigned within 1.33 µs.
     - PTP step across a gate edge
   * - ``lpi_arrival``
     - A frame arrives around the start of a 45 µs silent run. It waits for
       the next opening, within ``G``, without waking the PHY early.
     - Frame for a port entering LPI
   * - ``gate_random``
     - Random lists on all ports, random paths and preemption, 60 random frames
     - Random lists
   * - ``express_latency``
     - 1,000 openings (``+OPENINGS``) on 10G port 0 with about 92% preemptable
       load of 1,200 to 1,518 bytes at a random phase. Worst latency from the
       opening to the express client.
     - Target 40 Tc + 3 Tp (85.9 ns)
   * - ``lpi_coverage``
     - 1G port 4 silent for 70% of a 100 µs cycle, ``WAKE_LEAD`` 5 µs,
       ``MIN_SLEEP`` 10 µs. Worst LPI coverage of a silent run, and every
       waiting frame within ``G`` of its opening.
     - Target 90%

Gate scheduler testbench
------------------------

``dv/tb/gate/pgt_gate_tb.sv`` drives ``pgt_gate_sched`` alone and compares its
outputs with the schedule model in every core cycle. A value is judged only
where the model holds it steady over ``G`` on either side. Hold and LPI may lead
the schedule by up to 5 port cycles (their synchronizer latency). Close and hold
times must be within ``G`` of the model, and a close the model flags for the
whole-frame rule must be flagged. Spare flags are counted but not failed. The
earliest next event must not be later than the next model edge. Run one test
with ``make test-one BENCH=gate TEST=<name>``.

===============  =================================================================
Test             Stimulus
===============  =================================================================
``annotate``     40 entries on all ports: class 7 open over 20 short entries, 12
                 silent entries of 600 ns, a hold advance of 3 µs over 600 ns entries
``silent_hold``  An open and a silent entry without any release entry
``lpi_runs``     Silent runs at, below and above ``WAKE_LEAD + MIN_SLEEP``, one
                 across the cycle wrap, on three wake leads
``swap_future``  All ports swap at one future base time inside an old hold window
``swap_past``    A base time 107 µs in the past moves to the next cycle start
``step``         Steps forward and back across a close, and seven cycles forward
``random``       Three rounds of random lists on all ports, one time step
``disable``      Clearing the enable cancels an armed swap and opens all gates
===============  =================================================================

Cases waiting for the gate scheduler
------------------------------------

These cases become directed tests when the gate scheduler is built. Each one
failed on an earlier form of the architecture, and the specification now
states the rule that avoids it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus and expected outcome
   * - ``gate_all_open``
     - All eight gates open together with an express frame at every head.
       No 10G frame ends with the error flag, and every frame starts within
       two port cycles of its gate edge.
   * - ``guard_paused``
     - A 1G port with preemption active, saturated with 1,518-byte
       preemptable frames, hold raised 2 µs before an express window. A
       64-byte express frame is sent in the window.
   * - ``swap_close``
     - The old list keeps class 7 open, the new entry 0 keeps it open for
       2 µs. A 1,518-byte express frame at the head 1 µs before the base
       time is held back until the new list reopens the class.
   * - ``swap_wake``
     - A silent run of the old list spans the base time. The PHY is awake
       when the new entry 0 opens.
   * - ``silent_hold``
     - A list of an open entry and a silent entry, both plain set-gates, with
       preemptable class 0. Preemptable frames resume when entry 0 returns.
   * - ``hold_before_silence``
     - A set-and-hold window followed by a 700 µs silent run on a 1G port
       saturated with preemptable frames. LPI covers at least 90% of the
       silent run in every cycle.
   * - ``guard_close``, ``guard_hold``
     - An express frame that would end after its close is not started, and
       a preemptable frame is never started while hold is high.
   * - ``step_edge``
     - A PTP time step across a gate edge. No express frame crosses a closed
       gate during the realignment.
   * - ``lpi_arrival``
     - A frame arrives for a port that is just entering low-power idle. It is
       sent at its next open gate and is not delayed by the wake lead.
   * - ``idle_slices``
     - All ports idle with lists running. The slice clock enables are active
       in fewer than 5% of core cycles.

The FRER unit's directed cases, derived from the Murphi models, are listed in
the model-checking document under "FRER directed cases".

Status
------

Results of ``make test`` on seed 1, from a clean clone. Every top-level test
passes except ``rtag``, which needs the FRER unit. The ``order`` test on seed 2
with ``+PPM=300 +SPREAD_PHASE`` and the ``xg`` test on seed 3 with ``+PPM=500``
were also run once by hand and matched the model. No assertion fired.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Test
     - Result
     - Notes
   * - ``smoke``, ``flood``, ``xg``, ``vlan_pcp``, ``errors``, ``limits``,
       ``descriptors``, ``replicate``, ``order``, ``audit``, ``regs``
     - pass
     - Traffic, order, counters, ``FREE_CELLS`` and ``FREE_DESC`` match
   * - ``reset_core``, ``reset_rx``, ``reset_tx``
     - pass
     - The first queued frame after a transmit reset reached the client
       64 ns after the release
   * - ``rate``
     - pass
     - 782 frames in 20 µs, 39.1 Mpps against 38.7 Mpps, none lost
   * - ``rtag``
     - fail
     - The FRER unit is not built. No sequence number is generated and twins
       are not eliminated. R-tag removal at edge ports works.

Not yet covered: gate schedules, hold and LPI (the merge model checks only
their client rules), time steps, egress timestamp records, aging at the top
level, address-table APB commands at the top level, bank sleep, and a receive
FIFO overflow, which no stimulus at the ports can force while the core keeps
up with line rate.
