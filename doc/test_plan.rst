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
       into seconds at 10^9, and steps it with ``ptp_step``. A test can lower
       the core clock for a phase (``set_core_clock``), and the time then
       advances by the new period, so it still follows real time.
   * - APB4 master (``pgt_apb_bfm``)
     - Read and write tasks that check ``pslverr`` and unknown read data.
       ``write_then_read`` gives the read its setup phase in the first cycle
       after the write's access phase.
   * - Start offer monitor (``pgt_offer_mon``)
     - Bound into every egress selector beside its checker. Logs each core
       cycle in which an offer waits for ``start_ready`` and each offer that
       is dropped before it is taken, while the port is enabled and was not
       aborting in the cycle before, with the cycle count of the time-sync
       model. Every test prints both totals at its end.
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
``FREE_CELLS`` must read 1,024 less one cell for each enabled port (its
receive bridge keeps one in reserve) and ``FREE_DESC`` 2,048.

At a queue threshold the model counts a frame in its queue until its last beat
leaves the client and decides at the last receive beat, where the design counts
it until its last word is read and decides at the commit. A replica is
therefore optional when the threshold is passed only with the cells of frames
at the head of the queue whose rest fits in the transmit FIFO (16 words at
10G, 4 at 1G), two words of read pipeline and the bytes the client sends in
100 ns, or only with the cells of other optional replicas. The 100 ns is the
commit order bound of the Buffer and drops section. Such a replica counts in
DROP_QUEUE until it is sent, and every other threshold decision is exact. A
drain that ends with one of them unsent polls ``FREE_CELLS`` until the buffer
is idle or the count stops changing for 40 reads, so a replica that the design
kept is sent before the counters are read.

Each test writes one pcap file per egress client (``portN_express.pcap`` and
``portN_preempt.pcap``) and the model's expected list ``expected.txt`` into
``build/top/<test>/``. A record holds the frame as seen at the client followed
by an FCS that the testbench computes. ``dv/scripts/check_pcap.py`` merges the
files into one capture with an interface per file (mergecap), decodes it in one
tshark run and compares the destination, VLAN ID, PCP and R-tag
sequence number of every record with the list. The test calls it at the end,
and you can also run it alone on a test folder.

Input frames come from ``dv/tests/cases/gen_frames.py``, which builds them with
scapy and writes one list per test. Run it again after you change it.

Running
-------

Build once from the repository root::

    make build/top/obj/Vpgt_tb_top

It takes about three minutes with seven jobs and under 1 GiB per process.
The tests call the reference model through the static methods of
``pgt_model_pkg::calls``. Verilator inlines a package function at every call
but compiles a class method once, so a new test should call the model the same
way. ``COVERAGE=`` leaves out the coverage instrumentation.

Run a test from the repository root::

    build/top/obj/Vpgt_tb_top +TEST=smoke +verilator+rand+reset+2 \
      +verilator+seed+1 +verilator+error+limit+100000 +WATCHDOG=4000000

The error limit lets a failed assertion be counted instead of stopping the
simulation, so the test still prints its verdict. The test reads the
simulator's error count at the end and fails if any assertion fired, and it
reports failures during the first reset apart from later ones.

A test prints its progress and ends with exactly one line, ``PASS <name>`` or
``FAIL <name>: <reason>``. Every bound checker arms once its reset has been low
at a clock edge and is then released. A checker that never armed prints its
own ``FAIL`` line when the simulation ends, so the test fails even after
``PASS``. A watchdog (``+WATCHDOG=<cycles>``) fails a hung test. ``make``
gives it 4,000,000 core cycles, and the testbench takes 2,000,000 without the
plusarg. ``+PPM=<n>`` spreads the port clocks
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
     - TRUNCATED counted once for the cut frame and not for its tail, frame
       after the reset received
   * - ``reset_tx``
     - Transmit reset of port 4 with frames queued behind a stall
     - Queued frames kept, at most the frames in progress lost, first
       frame within ``L_max`` of the release
   * - ``reset_mid_frame``
     - Transmit reset of port 4 after 750 bytes of a 1,518-byte frame have
       transferred, with a second frame queued. Then a core reset after 300
       bytes of a frame on the port 5 client, while port 3 is receiving
       another, with the access phase of an ID read in the first cycle after
       the release.
     - The queued frame offered within ``L_max`` of the release with the MAC
       ready from the first cycle, the cut frame not counted, one frame ended
       with ``last`` and ``error`` at the core reset, counters and
       ``PORT_ENABLE`` cleared, ``FREE_CELLS`` after each reset, the next
       frames forwarded whole
   * - ``reset_mid_frame_xg``
     - The ``reset_mid_frame`` stimulus on the 10G ports. Transmit reset of
       port 0 after 94 beats of a 1,518-byte frame from port 1, then a core
       reset after 37 beats of a frame on the port 1 client while port 0 is
       receiving another.
     - As for ``reset_mid_frame``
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
     - Minimum-size frames on all eight ports at line rate, each port paired
       with another of its speed, with every port clock 500 ppm fast. The
       rate counts the frames whose first beat entered in a window of 30
       periods of 672 ns (``+RATE_PERIODS``), so each port contributes a
       whole number of frames.
     - Every offered frame forwarded, rate at least 38.7 Mpps with no
       tolerance
   * - ``regs``
     - Reset values of every mapped register for each of the four straps,
       with an ID read in the first core cycle after each reset. Ones, zeros
       and a random pattern through every read-write register. Table and
       FRER commands through their data registers. PSLVERR and a zero read
       on unmapped and unaligned addresses and on partial writes. Writes to
       read-only registers. A receive reset of every port with a frame
       starting in its first cycle, and a transmit reset of every port with a
       frame queued behind the cut one.
     - Register map reset column, ``NONSTREAM_MASK`` at the zone strap,
       reserved bits, commands, each reset alone
   * - ``reset_xg``
     - The ``reset_rx`` and ``reset_tx`` stimulus on the 10G ports in
       mid-traffic: a receive reset of port 0 40 beats into a 1,000-byte
       frame with its tail arriving after the release and a frame starting
       in the first cycle after a second reset, then a transmit reset of
       port 1 with frames queued behind a stall
     - TRUNCATED once for the cut frame, the frame after the reset
       received, the first transmit beat within ``L_max`` of the release
       with the MAC ready in the first cycle
   * - ``rx_reset_after_short``
     - On ports 0 and 3, a 60 or 64-byte frame with a receive reset of 1, 2
       or 4 cycles starting 0 to 8 cycles after its last beat, and once 48
       cycles after it. Then resets of 1, 2 and 4 cycles 12 beats (10G) or
       40 beats (1G) into a longer frame that keeps arriving through them.
     - The short frame received and delivered, or counted once in TRUNCATED
       and not delivered, with nothing else counted. Received when the reset
       comes 48 cycles later. A frame cut by a short reset counted once in
       TRUNCATED, its tail not again. The next frame on every port received whole.
   * - ``tx_count_at_reset``
     - A core reset asserted from 8 port cycles before to 2 cycles after the
       transfer of the last beat of an express frame, at ports 4 (1G, 300
       bytes) and 1 (10G, 1,000 bytes), nine resets each
     - The frame delivered whole or ended once with ``last`` and ``error``,
       no beat offered afterwards while the port is disabled, every counter 0
       after the release, TX_EXPRESS counted from 0 for the next frames.
       Then a transmit reset from 1 cycle before to 1 cycle after the last
       beat, and a disable written 1 to 3 cycles before it, at both ports,
       with TX_EXPRESS counting the frame exactly when it ended without the
       error flag.
   * - ``step_two_seconds``
     - Ports 1 and 3 close class 7 for the first 4 µs of an 8 µs cycle. A
       class 7 frame is queued for each, and 150 ns before the opening the
       time steps by +2 s, then -2 s in the next cycle, twice each.
     - No frame offered before the step, each held frame presented within 6
       Tp and 4 Tc of the strobe plus ``G`` rather than at its opening
   * - ``frer_end_to_end``
     - Zone strap. A talker stream of 64 frames from edge port 2 is numbered
       and split onto both backbone ports. The testbench keeps both planes'
       output, restarts the switch as a listener and feeds the planes back
       into ports 0 and 1, with loss, duplication, a swap and a delay of two
       numbers on plane B and a few losses on plane A
     - Every number reaches port 5 exactly once, FRER counters and port
       counters of both instances
   * - ``frer_wrap_reset``
     - Numbers 0xFFFC to 0xFFFF on both planes, a recovery reset by command
       at 0xFFFF, numbers across the wrap, then a reset by timeout just past
       the wrap and numbers from before it again
     - TakeAny after each reset whatever the number, twins eliminated
       across the wrap, RESETS
   * - ``frer_replica_drop``
     - Talker frames of 12 cells with plane B stalled at a one-frame
       threshold, then the listener fed with the lone plane A replicas. Then
       the listener queue stalled at a one-frame threshold
     - DROP_QUEUE at the plane, the twin delivered, one number taken per
       frame, LOST only behind the first pass, and at the listener the twin
       of a dropped pass discarded
   * - ``frer_timeout``
     - A tick of 10 µs and a timeout of 2 ticks. Twins within a tick, then a
       late replica after an idle period, then idle periods in TakeAny
     - RESETS once per idle period, the late replica passed again
   * - ``frer_latent``
     - A tick of 5 µs, latent test every tick with a threshold of 2. Five
       numbers on plane A alone, then both planes after the bit is cleared
     - LATENT, ``IRQ_STATUS[9]`` and ``irq`` raised once and cleared
   * - ``bad_status_then_good_twin``
     - Eight numbers, every second one with a bad FCS on plane A ahead of its
       good twin on plane B
     - Every number delivered once, bad replicas outside TAGGED
   * - ``frer_tick_bound``
     - Zone strap. ``FRER_TICK`` written with 1, 511, 0, 512, 513 and 100,
       then a listener stream with a timeout of 8 ticks passes one number.
       Then the ticks are stopped with a write of 0 while another number
       passes, and started again with 512.
     - Read-back of 512, 512, 0, 512, 513 and 512, the timeout reset 7 to 8
       ticks of 512 cycles after the pass, no reset while the ticks are
       stopped, RESETS and the FRER counters

   * - ``idle``
     - One broadcast from every port, then every port enabled and idle with
       a two-entry list of 10 µs intervals on every port, the ports' base
       times 1,253 ns apart so that their entry edges fall apart, learning and aging
       on, and one handle with recovery and a timeout of 2 ticks. The
       enables are counted over 1.2 ms with no APB traffic, and the duty of
       every slice is printed.
     - Every ``slice_clk_en`` bit high in fewer than 5% of core cycles
   * - ``idle_phases``
     - Every port commits a two-entry list of random gates in turn, each with
       its base time 12 µs after its own commit. Four ports run entries of
       10 µs and four run entries of 10 to 30 µs. The enables are counted
       over 150 µs with no APB traffic and every other register at its reset
       value.
     - Every ``slice_clk_en`` bit high in fewer than 5% of core cycles
   * - ``idle_sweep``
     - Every port runs two entries of 10 µs, entry 0 with at least one gate
       open, with set operations, hold advance and wake lead 0, and every
       other register at its reset value. New lists are committed for each
       phase, with the ports' bases one spacing apart modulo 10 µs in a
       shuffled order: 1,253 ns, which spreads the edges apart, and 40 ns.
       The enables are counted over 100 µs per phase with no APB traffic.
       ``+SWEEP_LONG`` sweeps 17 spacings from 0 to 1,253 ns.
     - Every ``slice_clk_en`` bit high in fewer than 5% of core cycles at
       every phase. Each phase's figures are printed, and the worst figure
       with its phase at the end.
   * - ``bank_sleep``
     - Every bank woken by a low mark above the buffer, then the reset marks
       written back with a hold-off of 200 cycles. Nine bursts of ten
       1,518-byte frames from port 0 into a stalled port 1, then the drain.
     - Idle banks 0 and 1 awake, first sleep no earlier than the hold-off
       after the marks write and highest bank first, awake set after every
       burst as the marks give it, ``BANK_STATUS`` against ``bank_sleep``,
       NO_CELL only when the buffer is full, FREE_CELLS after every burst
   * - ``bank_wake_burst``
     - The awake banks filled to two cells above a low mark of 16, once with
       three and once with six banks awake, then a 500-byte frame started
       on seven ports in one cycle
     - Requests wait for the waking bank, no frame cut, one more bank awake
   * - ``rx_overflow``
     - 20 µs of minimum frames with one idle cycle between them on every
       port (47 Mpps against a lookup rate of 40 Mpps), then 40 full frames
       on each 10G port with a low mark of 1 and a wake lead of 255 cycles.
       Then the core clock is lowered to 100 MHz, and each 10G port receives
       24 frames of 1,518 and 300 bytes in turn with one idle cycle between
       them, followed by one 400-byte frame once the FIFO has emptied. One
       frame per port follows at 600 MHz.
     - Every frame received or counted once in TRUNCATED, at least one
       truncation on each 10G port at 100 MHz, RX_OCTETS from the received
       frames only, no cut frame at a client, ``FREE_CELLS`` 1,016 after the
       drain, ``IRQ_STATUS[12]``, the next frame received whole
   * - ``edge_traffic``
     - Frame pairs on ports 0 and 2 whose second frame follows after 1 to 48
       idle port cycles
     - Frames arriving as the ingress enable falls, none lost
   * - ``edge_table``
     - Address table write and find with 0 to 23 idle cycles before each
       command and read
     - Commands arriving as the lookup and register file enables fall
   * - ``edge_counters``
     - RX_FRAMES of port 2 read 0 to 31 cycles after each frame ends
     - Counter reads as the register file enable falls, no increment lost
   * - ``edge_gate``
     - A three-entry list of 1,003, 1,511 and 877 ns with a set-and-hold and
       a set-and-release entry on port 2, watched for 30 µs
     - Every hold edge within 2 Tp of the schedule while the scheduler
       enable falls between events
   * - ``mixed``
     - Eight frames from every port to its neighbour, every class, both
       paths on ports 0, 1, 6 and 7, preemption on ports 0 and 6, 30%
       backpressure
     - Quick catching test for the receive and transmit bridges and egress
       selection
   * - ``ets``
     - One frame at a time on both paths of a 10G and a 1G port, before and
       after a time step of one second
     - Egress and ingress stamps within 7 ns of ``ptp_time`` at the first
       beat, class and path fields, record removal
   * - ``ets_wrap``
     - A step to 2.5369 s, so that the nanoseconds field is above 2^29, and
       a step to 10 µs before the next second. Frames on a 10G and a 1G
       port follow each step, and a 1,000-byte frame on 1G port 2 starts
       before the boundary and leaves port 3 after it.
     - Egress and ingress stamps within 7 ns of ``ptp_time`` at the first
       beat, with the seconds carried at the boundary
   * - ``cmd_reset``
     - Four core resets alone. A FRER read, a FRER configuration write, a
       stream table read and an address table read are each started in
       the first cycles after a release.
     - No PSLVERR on the first command, PSLVERR on a second write while the
       first is busy, reset values of the command registers, FRER state of
       a reset handle, cleared table entries, no assertion failure
   * - ``ets_step``
     - Eight time steps of one second. After each, a frame starts on port 0
       and port 2 with its first beat 6 to 7 port cycles and 4 core cycles
       after the strobe.
     - Ingress stamps within 7 ns of the time once the follower bound after
       a step has passed
   * - ``gate_regs``
     - INDEX set to 61 and four entries written on ports 0, 3 and 6
     - INDEX advance and wrap, ENTRY and INTERVAL read-back
   * - ``gate_quick``
     - A two-entry list on port 3 that closes class 7 for 4 µs, class 7
       frames sent in and out of the window
     - Swap, STATUS entry, no start before the gate reopens
   * - ``apb_wake``
     - No traffic. ``AGE_PERIOD`` written and read back eight times, each
       access after 40 to 3,000 idle core cycles, so that most accesses find
       the register file asleep.
     - Register file enable high in every access phase, the written value
       read back, the enable low before at least one access
   * - ``apb_work_after_access``
     - No traffic, so no timestamp record waits. Register writes and reads
       after idle gaps of 2 to 1,000 cycles, then FRER, address table and
       stream table commands each left to finish with no access for 1,000
       cycles before their results are read.
     - Register file enable high in every setup and access cycle of an APB
       transfer, low again after each command, command results loaded while
       the bus is idle
   * - ``first_event_after_reset``
     - A core reset alone, then a four-entry list on port 5 committed in the
       first accesses, with a silent entry of 13 µs at the base time, a
       set-and-hold and a set-and-release entry, a hold advance of 1 µs and a
       wake lead of 2 µs. A class 7 frame waits through the silent entry and
       a class 0 frame through the held one.
     - Hold and ``lpi_req`` edges from the swap on within ``G`` plus one
       core cycle of the schedule, the scheduler enable high in the
       microsecond before each event, both frames at their openings, the
       bank flip and ``IRQ_STATUS[10]``
   * - ``disabled_ports_sleep``
     - Port 1 stalled while port 0 sends ten full frames before each other
       port sends one short frame, which spreads the ports' reserve cells
       over the banks. After the drain every port is disabled, then enabled
       again, 300 µs of idle each.
     - With every port disabled, ``FREE_CELLS`` 1,024 and two banks awake
       at the reset marks. With both marks then at zero, every bank asleep.
       With the reset marks restored, bank 0 alone awake. Every slice enable
       below 5% of cycles disabled and enabled, ``FREE_CELLS`` back at 1,016
       after enabling
   * - ``paused_frame_resume``
     - Every class of port 4 on the preemptable path. A 1,500-byte frame from
       port 2 is paused at the MAC 200 beats in (``tx_p_ready`` low), the
       port is disabled 3 port cycles later, and the MAC resumes 2 µs after
       the write.
     - ``port_clk_en[4]`` and ``tx_p_valid`` high while the frame is paused,
       the error beat within 100 port cycles of the resume, ``port_clk_en[4]``
       low 2 µs after it, never falling with a transmit frame open, and
       exactly one frame ended with the error flag
   * - ``ets_after_reset``
     - No traffic after the reset, every record interrupt enabled, then one
       flooded class 3 frame from port 0, whose record is read at each of
       the other seven ports
     - STATUS, DATA3 and ``IRQ_STATUS[7:0]`` read 0 and ``irq`` is low after
       the reset, the first record of each port is that frame's (stamps
       within 7 ns of ``ptp_time`` at the first beats, class and path), and
       DATA3 reads 0 once the record is removed
   * - ``ets_without_access``
     - Aging and the FRER tick stopped, then three class 5 frames from port
       4 to port 5. Each record is read after 1 µs with no APB access.
     - ``irq`` high in each idle gap while a record is held, each record
       read in order with stamps within 7 ns of ``ptp_time`` at the first
       beats, ``irq`` low once all are read
   * - ``rx_reset_behind_short``
     - On ports 0 and 3, a 64-byte frame with a receive reset asserted in the
       cycle after its last beat, and a 400-byte (10G) or 200-byte (1G) frame
       whose first beat arrives during that reset. The reset ends after 1, 4,
       all but two, all but one or all of its beats. The same again without
       the short frame, and a 100-byte frame after each reset.
     - The short frame received or counted once in TRUNCATED. The long frame
       counted once in TRUNCATED when it still runs in the first cycle after
       the reset, and not at all when it ends inside it. Never forwarded. The
       next frame received whole, every counter against the model.
   * - ``access_after_port_reset``
     - Eight receive resets and eight transmit resets of ports 1 and 4, each
       followed by a counter read whose access phase falls from the second to
       the ninth core cycle after the release, a write and read back of the
       port's ``NONSTREAM_MASK`` and a read of TX_EXPRESS. Then a 100-byte
       frame each way on both ports.
     - Reads against the model, the mask written, traffic after the resets
   * - ``ets_late_record``
     - Aging and the FRER tick stopped and the transmit clock of port 5 at
       10 MHz, then six class 5 frames from port 4 to port 5, which fill the
       register file, the crossing and the path's waiting record. Five
       records are read in full, and the sixth only after 2 µs with no APB
       access.
     - All six records held, ``irq`` high in the idle gap before the last
       record is read, each record read in order with its class, path and
       an ingress stamp within 7 ns of ``ptp_time`` at the first beat,
       ``irq`` low once all are read
   * - ``stream_fill``
     - 256 random keys with random masks and handles placed by the stream
       table driver, which computes both candidate sets, finds the key and
       reads ``STBL_FIND``, writes a free way of the emptier set and, when
       both are full, moves entries to their other set (bucketed cuckoo
       placement, at most 4 moves and 64 sets searched, each move written
       to its new way before the old way is cleared). Every non-stream mask
       is 0, so a frame that misses the stream table is dropped. One
       tagged frame per key from ports 2 to 5.
     - Every find and every read (command word, data, ``STBL_FIND``) equal
       to the model's table, all 512 ways read back, each frame forwarded
       by its entry's mask
   * - ``stream_move_traffic``
     - 64-byte frames at line rate for 30 µs (``+STREAM_TRAFFIC_NS``) on
       ports 0 and 1 (three keys each) and 2 to 4 (two keys each), each
       egress port fed by one sender, while the driver moves every key to
       its other set and back in turn. Port 1 sends R-tagged frames to a
       recovering handle with every eighth number repeated, and ports 2 and
       3 send to generating handles.
     - No frame misses its key: each reaches its mask with the R-tag and
       number of its handle, duplicates are discarded, and the FRER
       counters of the five handles match the model
   * - ``stream_capacity``
     - 150 background keys, then keys found by searching the CRCs whose
       both sets lie in set 17, in sets 40 and 41, and in sets 90 to 92,
       one more than four per set
     - The driver places a key exactly when the capacity rule allows it
       over every subset of the chosen sets, reports no room otherwise and
       writes nothing then. The table reads back as the model's, every
       placed key is found and forwarded, and frames to refused keys are
       dropped.
   * - ``stream_reset_cmd``
     - Three rounds of 42 keys placed, then a write, a find or a read cut
       by a core reset 0, 1 or 3 cycles after it, with a find or a read
       whose access phase falls in the first core cycle after the release.
       The find looks for the all-zero key (the reset clears the data
       registers), and the read targets a key whose set A is set 127, both
       placed before the reset.
     - The first command stays busy until the background clear has ended,
       then misses or reads zeros, with ``STBL_FIND`` giving every way
       free. All 512 ways read zero after each reset, new keys placed
       after it are forwarded, and keys from before it are dropped.
   * - ``stream_move_offsets``
     - A key with two distinct sets moved from one to the other and back,
       with a 64-byte frame to it from port 0 sent from 60 core cycles
       after to 60 cycles before (``+STREAM_OFFSET_LAST``) the start of
       each move, in steps of one core cycle, so that the frame's lookup
       meets every cycle around the write and the clear
     - Every frame forwarded to port 1 with its generated number
   * - ``stream_rate``
     - The ``rate`` test, with 48 stream keys of unrelated VIDs moved,
       removed and placed again by the driver throughout the measurement
       window
     - As for ``rate``, at least 38.7 Mpps with every offered frame
       forwarded, and at least one stream table write in the window
   * - ``apb_first_cycle``
     - Core resets, each with one access whose setup phase falls in the last
       core cycle of the reset and whose access phase falls in the first
       cycle after it: reads of ID under two straps, CTRL, FREE_DESC, an
       unmapped and a misaligned address, and a write of CTRL.
     - One wait cycle, then the reset value (ID with the strap, CTRL 0x3,
       FREE_DESC 0x800), PSLVERR with 0 for the two bad addresses, and the
       written CTRL read back
   * - ``rx_reset_after_first_beat``
     - 32 frames from port 3 to port 2 (64 bytes) and from port 0 to port 1
       (90 bytes), each cut by a receive reset 0.25 ns to 15.75 ns after the
       edge that takes its first beat, in steps of 0.5 ns. The reset lasts
       until 10 to 30 port cycles after the frame ends, and a 64-byte frame
       follows the release.
     - TRUNCATED one higher 600 core cycles after each release, and the
       next frame received
   * - ``ets_full_order``
     - Classes 0 to 3 of port 3 on the preemptable path and 50% random
       ``ready`` on both its clients, then 24 frames of random length and
       class from ports 2 and 4 with no record read until the end
     - No checker assertion (``a_push_held_when_full`` among them), 5 to 7
       records read in order of their egress stamps, the first five within
       7 ns of the port's first five first beats
   * - ``disable_paused_frame``
     - Every class of port 4 on the preemptable path. A 1,000-byte frame is
       paused 200 beats in by holding ``tx_p_ready`` low, the port is
       disabled 20 ns later, and the client is held for 1,200 core cycles
       more.
     - ``port_clk_en[4]`` high while the frame is paused, one error beat
       after the release and ``port_clk_en[4]`` low after it, then traffic
       through the port once it is enabled again
   * - ``clock_stop_restart``
     - Eight rounds on ports 3, 0, 6 and 1: the port is disabled, both its
       clocks are stopped for 1,000 to 20,000 core cycles, started again,
       and the port is enabled. An 80-byte frame then goes each way between
       the port and its neighbour.
     - Clocks still while stopped, ``port_clk_en`` low throughout, no
       checker assertion (``a_snapshot_spacing`` among them), both frames
       received
   * - ``clock_stop_short``
     - Static address table entries link ports 0 and 1 and ports 3 and 2.
       Eight rounds on ports 0 and 3 in turn: the port is disabled, both its
       clocks stop once ``port_clk_en`` falls, for about 25 to 220 core
       cycles (four rounds under 128), and start again as ``port_clk_en``
       rises at the enabling write. 18 port cycles after the write a 64-byte
       frame arrives at the port for its neighbour and one at the neighbour
       for the port, and both egress timestamp records are read.
     - Each egress stamp and ingress nanoseconds field within 7 ns of
       ``ptp_time`` at the frame's first beat. A stamp of 0 fails, because
       every beat comes more than 12 port cycles after the restart.
   * - ``rx_reset_between_edges``
     - Six frames on each of ports 3 (200 bytes) and 0 (400 bytes), each with
       a receive reset of 0.6 ns centred on a port edge 2 to 27 beats in,
       placed so that no core edge falls inside it. The client keeps sending
       the frame through the reset.
     - No checker assertion (``a_not_released_late`` among them), each frame
       counted once in TRUNCATED, and the next frame received
   * - ``disable_at_start``
     - 64-byte frames at 10G line rate from port 0 to port 1, with port 1
       disabled at a random moment 20 times and enabled 700 core cycles
       later each time
     - No checker assertion (``a_start_enabled`` among them), and a frame
       forwarded to port 1 once the buffer is empty. The model takes a
       frame's mask at its last beat. A frame that ended while port 1 was
       disabled, up to 2 µs before the enabling write, may reach port 1,
       because its commit can follow the write. Once one such frame is sent,
       every later one of the same ingress port and write must be sent too,
       because a port's frames are committed in the order of their last
       beats. DROP_NO_PORT of port 0 is not compared.
   * - ``rx_reset_pulse_count``
     - Three frames on each of ports 3 (200 bytes) and 0 (400 bytes), each
       cut by a receive reset of 0.6 ns around a port edge 2, 7 or 27 beats
       in, at least 0.4 ns from every core edge. TRUNCATED is polled for
       5 µs, then a 100-byte frame follows.
     - Each cut frame counted once in TRUNCATED, at the latest when the next
       frame starts, and the next frame received. The test prints how many
       counts waited for the next frame.

The ports return their reserve cells within 512 core cycles of the disabling
write, in an order that the reference model does not follow. A bank that
empties early can go to sleep while a later bank still holds a reserve cell,
so which two banks stay awake at the reset marks depends on that order.
``disabled_ports_sleep`` therefore checks only what the specification fixes:
the number of banks awake at the reset marks, and that no bank stays awake for
a disabled port once the marks no longer keep any.

Every test that carries a recovered stream also checks, in the reference
model, that no number passed by recovery reaches a port twice between two
resets of its stream.

Resets
~~~~~~

Each reset is applied alone, in mid-traffic, and is followed by an access in
the first cycle after it ends. The tests below do this for a 10G and a 1G port
in every domain.

==================  ===========================================  ==============================================
Reset               10G port                                     1G port
==================  ===========================================  ==============================================
Core                ``reset_core`` (all ports),                  ``reset_core`` (all ports),
                    ``reset_mid_frame_xg`` (ports 0 and 1)       ``reset_mid_frame`` (ports 3 and 5)
Port receive        ``reset_xg`` (port 0)                        ``reset_rx`` (port 3)
Port transmit       ``reset_xg`` (port 1),                       ``reset_tx``, ``reset_mid_frame`` (port 4)
                    ``reset_mid_frame_xg`` (port 0)
==================  ===========================================  ==============================================

After a core reset the access is an ID read whose access phase falls in the
first core cycle after the release. After a receive reset it is a frame whose
first beat arrives in the first port cycle after the release. After a
transmit reset the MAC is ready from the first port cycle, and the next queued
frame is timed against ``L_max``. A beat cannot transfer in that first cycle,
because the next frame is presented only once its preload is in. ``regs``
repeats the receive and transmit resets on every port outside traffic.

``access_after_port_reset`` adds APB accesses after the port resets, on ports
1 and 4. The port reset reaches the core through a synchronizer, so the
accesses are swept over the first core cycles after each release.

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
opening is timed from the opening. The model's LPI at the clients rises only
after the last beat of a frame that was on either client at the start of the
run, because such a frame keeps ``lpi_req`` low, and a paused fragment can keep
it low through a whole run. The test prints one line with the worst
figures. The gate tests take their frames from the ``gate`` list that
``gen_frames.py`` builds with scapy. Phase 0 of the list teaches the stations,
phase 1 holds a pool of tagged frames (VID 1) for every source, destination,
PCP and length the tests send, and phase 2 holds the random traffic of
``gate_random`` with the wait after each frame in its gap field. A test that
asks for a frame the pool lacks stops with a failure. The time-sync model can
place a step in a chosen core cycle (``step_on_cycle``), and the schedule
model is told about each step, so that an armed swap is judged again as the
specification requires.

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
     - Preemptable frames before an 85 µs silent run with preemption active,
       and a 400-byte class 7 frame in the 5 µs window before it. LPI covers
       at least 90% of each run.
     - R4
   * - ``edge_spread``
     - 28 openings on 10G port 0 with preemptable traffic and express frames
       of varied length. Every opening within ``G``.
     - R5
   * - ``swap_all_ports``
     - All eight ports swap at one base time with preemptable streams and
       long express frames queued just before it (1,518 bytes at 10G and
       300 bytes at 1G, so that each fits a window of its class)
     - R6, swap while frames are in flight
   * - ``step_edge``
     - Eight steps of +600 ns and -900 ns across the close of class 7 on all
       ports, with class 7 frames of 1,000 bytes at 10G and 250 bytes at 1G
       that fit the 3 µs window. Port 7 realigned within 1.33 µs.
     - PTP step across a gate edge
   * - ``step_at_offer``
     - An express frame waits for the class 7 opening on all eight ports
       under short preemptable frames from 1G ports, and a time step of 3 ns
       falls between 460 and 311 ns before the opening, 1 ns later in each of
       150 rounds
     - Starts offered as the realignment closes the gates
   * - ``lpi_arrival``
     - A frame arrives around the start of a 45 µs silent run. It waits for
       the next opening, within ``G``, without waking the PHY early.
     - Frame for a port entering LPI
   * - ``gate_random``
     - Random lists on all ports, random paths and preemption, 60 random frames
     - Random lists
   * - ``express_latency_1`` to ``express_latency_4``
     - Port 1 keeps three or four preemptable frames of 1,518 bytes waiting
       for 10G port 0, so its preemptable path never runs empty. Class 7
       opens for 1 µs in a 3.6 µs cycle, and an express frame of 64 to 160
       bytes from a 1G port is stored early in every closed window. Each
       part runs 250 openings (``+OPENINGS``) with the stream at its own
       phase to the list, and the random express lengths move that phase
       from one opening to the next. Each part prints its worst latency from
       the opening to the express client, and the figure for the 1,000
       openings is the worst of the four.
     - Target 40 Tc + 3 Tp (85.9 ns) with no tolerance, every opening
       measured, the express frame stored before the opening is evaluated,
       the preemptable path busy at every opening
   * - ``express_latency_mixed``
     - 250 openings of class 7 for 1 µs in a 4 µs cycle on port 0. In every
       cycle port 1 sends an express frame of 64 to 300 bytes and three
       preemptable frames of 1,200 to 1,518 bytes at a random phase.
     - Guard bands of preemptable starts under a load that leaves gaps,
       opening edges within ``G``
   * - ``preempt_load``
     - Every port runs class 0 preemptable and class 7 express with
       preemption active, under the list [0x01, 2 µs][0x81, 2 µs] of set
       operations in a 4 µs cycle. Each port receives a 64-byte class 0
       frame every 80 ns (10G, 88% of the line) or 1,000 ns (1G, 70%), and
       at every cycle start a 64-byte express frame that waits for its
       opening. The two 10G ports feed each other and each 1G port feeds the
       one below it (port 7 feeds port 2). The express frames come from the
       10G ports, four from each, which keeps every ingress line at 95% or
       less. The test runs 150 cycles (``+CYCLES``) and drains. A class 0
       frame can start once ``L_max`` and the commit bound of 100 ns have
       passed since its last receive beat, and while one waits the wire may
       be idle for no more than ``G``. Every drop counter reads zero. The
       test prints per port the longest such idle time and the most frames
       queued, also up to the first scoreboard error.
     - Preemptable starts under a steady load with guard limits pending,
       the join of a start to the newest kept limit
   * - ``preempt_load_step``
     - The load of ``preempt_load`` with a step of +3 ns and -3 ns in turn,
       460 to 311 ns before each opening and 1 ns later in each of 150
       cycles. A realigning port keeps its gates closed, so no frame counts
       as waiting from the step until ``L_max`` after the port's
       realignment bound of 100 (p + 1) core cycles.
     - The same load with steps as express starts are offered
   * - ``preempt_tx_reset``
     - 1G port 4 with preemption active and no list receives class 0 frames
       of 64 to 600 bytes from ports 2 and 5 and class 7 frames of 64 to
       300 bytes from port 3. Each of 12 rounds (``+ROUNDS``) builds a
       backlog, puts an express frame on the wire shortly before the reset,
       and holds the transmit reset for 0.5 to 3 µs at a random moment, with
       no frame arriving during the reset. The first five frames of each
       queue (its four descriptors and the frame being read) may have been
       started, so they are optional. From ``L_max`` after the release the
       wire may be idle for no more than ``G`` while a frame waits, and
       every drop counter reads zero.
     - Port transmit reset with both paths busy and a paused fragment
   * - ``lpi_coverage``
     - 1G port 4 silent for 70% of a 100 µs cycle, ``WAKE_LEAD`` 5 µs,
       ``MIN_SLEEP`` 10 µs. Worst LPI coverage of a silent run, and every
       waiting frame within ``G`` of its opening.
     - Target 90%
   * - ``swap_in_silence``
     - 1G port 5 runs 5 µs of class 7 and 45 µs of silence, and three swaps
       are armed from inside silent runs with ``lpi_req`` high. The first
       keeps a base time 20 µs into the run, the second asks for one inside
       the commit lead that the old ``WAKE_LEAD`` lengthens, and the third,
       under a ``MIN_SLEEP`` of 30 µs, shortens the run below its LPI
       threshold. A class 7 frame waits for each new entry 0.
     - No LPI that delays the frame due at the base time, the lead with LPI
       up, ``lpi_req`` falling at the arming of a shortened run
   * - ``swap_hold_entry``
     - 1G port 6 under a preemptable stream swaps to a list whose entry 0 is
       set-and-hold with a 2 µs advance, then back to an open list, then to
       the hold list again
     - Hold rising ``HOLD_ADVANCE`` before the base time while the old list
       is in force, hold edges within ``G``
   * - ``base_time_lead``
     - Every port runs eight entries of 512 ns. All eight commit at once with
       base times 20, 30, 100 and 300 ns inside and outside the commit lead.
       Then eight swaps are armed and the time steps 3 µs forward, which
       brings the even ports' base times within the lead, and then eight
       more and the time steps 3 µs back. The operating bank of every port
       is polled.
     - Commit pass within 4,000 cycles, swap at the base time or one cycle
       later as the model says, swap at the realignment within ``100 * (p
       + 1)`` cycles, never late or hung
   * - ``swap_near_entry_xg``
     - 10G port 0 with hold up and a preemptable stream swaps 30 ns after an
       entry that opens class 6 starts, four times, each commit made while
       no swap is armed. New entry 0 opens class 7 for a waiting frame and
       releases hold.
     - Every commit taken, an express frame measured at each of the four
       openings, no earlier than ``G`` before it and no later than
       ``L_max`` less 30 ns after it, hold edges within ``G``, and the
       preemptable stream's drops at the class 0 threshold of port 0,
       among them frames that arrive as a paused frame ahead ends
   * - ``step_in_commit``
     - Every port runs 64 entries of 512 ns with a silent stretch and a hold
       entry. Port 7 commits a second 64-entry list and the time steps into
       entry 63 in the next core cycle.
     - Port ``p`` realigned within ``100 * (p + 1)`` cycles, port 7 within
       the commit bound plus its own, the swap still armed, edges after it
       within ``G``
   * - ``long_cycle_lpi``
     - ``CYCLE`` of 3 s on 1G port 4, class 7 open for 0.9 s. The time steps
       to 30 µs before the silent run and to 60 µs before the cycle ends,
       because seconds of core cycles are too slow to simulate.
     - ``CYCLE`` reads back 3 s and the commit uses 2^31 - 1 ns, LPI covers
       90% of the run simulated after each realignment, the opening at
       2^31 - 1 ns within ``G``
   * - ``all_silent``
     - A three-entry list with every entry silent on 1G port 4 over six
       cycles
     - ``lpi_req`` rises at the base time and never falls at a cycle start
   * - ``withdrawn_offer``
     - Eight express frames wait for one class 7 opening, one per port.
       Four openings run with the buffer quiet and four with a 64-byte
       broadcast from every port committed around the opening's evaluation.
       The next 16 openings add a 1 ns step, forward and back in turn, from
       8 cycles after the evaluation to 7 cycles before it, one cycle
       earlier each opening.
     - Each express frame presented once, at its opening or after its
       port's realignment, every broadcast against the model. No offer
       waits for ``start_ready`` and none is withdrawn, counted by the start
       offer monitor
   * - ``guard_wait_limit``
     - All eight ports open class 7 at one instant for a window 9 ns longer
       than ``D + G`` of their waiting frame (1,000 bytes at 10G, 200 bytes
       at 1G), so that the starts wait for the buffer. In the next cycle the
       1G frames are one byte longer, and a 25 µs window follows in each
       cycle.
     - Guard band with the decision cycle of a start for an opening, where
       ``t + L_max`` lies 4 to 8 ns after the opening and ``Uc`` may be 1 ns
       short: the frames at the limit start in their window, the longer ones
       wait for the long window, no wire interval crosses a close
   * - ``mix_random_1``, ``mix_random_2``
     - Zone strap, seeds 1701 and 2903. Random lists and path maps with
       preemption active on every port, the random traffic of the gate
       list, a talker stream of 48 frames from port 2 split onto both 10G
       ports, and a time step of 300 to 3,000 ns either way halfway through
     - Every frame against the model, both planes carry every talker frame
       with the model's numbers, FRER counters, wire intervals, hold and LPI
       edges after the step within ``G``
   * - ``guard_side_hold``
     - Preemption on ports 0 to 3, because with it off no express frame can
       pass over a projected preemptable frame while hold is high. In each
       36 µs (10G) or 40 µs (1G) cycle a relaxed preemptable class 0 frame
       P1 opens the round, and its first ``Np`` drains before an express
       class 6 frame E1 starts over the rest of it and pushes ``Pp``. Hold
       rises after E1 has started, and an express class 7 frame E2 starts
       while hold is high over the same projection, which leaves ``Pp`` as
       it is. Hold falls while E2 is still ahead, so ``Pp`` becomes
       ``Ex + Rp``. A 64-byte preemptable class 1 frame P2 waits for an
       opening after the fall and is decided while its wire-free time comes
       from that ``Pp``. At 10G, E1 cuts P1 and hold rises about 180 ns
       before P1 ends, so the paused rest is already in the transmit FIFO
       and P2 can be offered once hold has fallen. E2 has 1,518 bytes, and
       hold falls 512 ns and P2 opens 1,024 ns after the opening of E2. At
       1G, hold falls 1,400 ns after the opening of E2 and P2 opens 1,150 ns
       after the fall. Class 7 stays open until P2's window closes. The
       reference model steps ``Ex``, ``Pp`` and the limits of the started
       preemptable frames through the core cycles of the round by the PTP
       time the core sees pass in each cycle, and sets the close of P2's
       window so that P2 just fits at its decision with ``Uc`` 1 ns short
       (ports 0 and 2), or fits in no cycle of the window with ``Uc`` exact
       (ports 1 and 3). The stimulus is rejected unless E2 is more than
       ``G`` ahead at the fall and, where P2 fits, a selector that still
       added the wire time and ``Nc`` of E2 under hold would project ``Pp``
       later than P2's slack with ``Uc`` exact. Two rounds. ``+WIDEN=n``
       widens P2's window by ``n`` ns on ports 0 and 2, to measure how much
       more a failing selector needs.
     - Every start offered in the decision cycle of its opening, seen by the
       offer monitor. P2 offered at its decision where it fits, and not before
       its window ends where it does not. Wire intervals, hold edges
   * - ``guard_side_hold_short``
     - The case of ``guard_side_hold`` with three frames at 10G port 0 and
       1G port 2, in one round. A relaxed preemptable class 0 frame P1 opens
       the round (1,518 bytes at 10G, 200 at 1G), and hold rises about 180
       ns (10G) or 100 ns (1G) before its projected end, so ``Rp`` stands
       from there. An express class 7 frame E2 (1,518 bytes at 10G, 100 at
       1G) opens ``HOLD_ADVANCE`` after the rise (600 ns at 10G, 1,500 ns at
       1G) and starts under hold. Hold falls 512 ns after the opening of E2,
       while E2 is still ahead, so ``Pp`` becomes ``Ex + Rp``, and a 64-byte
       preemptable class 1 frame P2 opens 512 ns after the fall. The guard
       model closes P2's window where P2 just fits at its decision with
       ``Uc`` 1 ns short. ``+WIDEN=n`` moves that close by ``n`` ns.
     - P1 and E2 offered in the decision cycles of their openings. P2
       offered in its decision cycle where the model lets it fit, and not
       before its window ends where it does not. The egress checker's offer
       check fires in the decision cycle of P2 when it is not offered. Wire
       intervals, hold edges
   * - ``guard_accept_idle``
     - Preemption on ports 0 to 3. P1 (1,518 bytes at 10G, 1,000 at 1G) opens
       the round, an express class 7 frame E starts over it with no express
       frame projected and adds its wire time and ``Nc`` to ``Pp``, and P2
       (1,518 bytes whole-frame before a long silent run at 10G, 200 bytes
       relaxed at 1G) waits for an opening after E has ended. P2 can be
       offered only once P1 has been read out, and it must be decided while
       ``Pp`` still lies beyond ``t + L_max`` and ``Ex``. At 10G, E therefore
       opens 1,080 ns after P1, when the rest of P1 fits in the transmit
       FIFO, and P2 opens 950 ns after E, between ``Ex`` and ``Pp``. At 1G, E
       opens 2,000 ns after P1 and P2 is decided about 490 ns before ``Pp``,
       after the FIFO has taken the last word of P1. At 10G that silent run is
       the next hold, so P1 also has a window for its whole frame. That window
       ends 600 ns after P2's opening, so that the limit of P1 leaves E room
       over the rest of P1. The boundaries are set as in ``guard_side_hold``.
     - As for ``guard_side_hold``
   * - ``guard_fit_margin``
     - Ports 0 to 3, one list of two parts. In part A, with preemption off,
       a preemptable class 6 frame (1,000 bytes at 10G, 200 at 1G) waits
       alone for its opening. In part B, with preemption on, a preemptable
       class 0 frame P1 opens the round, an express class 7 frame E starts
       over it and adds its wire time and ``Nc`` to ``Pp``, and a 64-byte
       preemptable class 1 frame P2 waits for an opening after E has ended.
       E (500 to 504 bytes at 10G, 100 at 1G) and P2 open 1,080 ns and 1,630
       ns (10G) or 600 ns and 2,900 ns (1G) after P1, so that P2 is decided
       from ``Pp`` once P1 has been read out, as in ``guard_accept_idle``.
       The 10G length of E is the first that puts the hold rise in range,
       because the fraction of a nanosecond in P2's need depends only on the
       lengths.
       The guard model places the hold rise after the last frame of each part so that its
       whole frame fits at its decision with 1 to 1.5 ns to spare (ports 0
       and 2, so it still fits with ``Uh`` 1 ns short) or 2.5 to 3.5 ns
       (ports 1 and 3).
     - Every start offered in the decision cycle of the model, seen by the
       offer monitor. Wire intervals, hold edges
   * - ``guard_offer_cycle``
     - An express class 7 frame of 1,000 bytes on port 0 and one of 200
       bytes on port 2 wait at the head of their queues for a 2 µs class 7
       window. The cycle of 30,017 ns moves the opening across the phases
       of ``ptp_time``. Four openings.
     - Each start offered in the decision cycle of its opening, seen by the
       offer monitor, where ``t + L_max`` lies 4 to 8 ns after the opening.
       Openings within ``G``
   * - ``guard_express_push``
     - E1 (class 7) starts at an opening that class 6 shares on ports 0 and
       2, and E2 (class 6) waits behind it for the express path. A
       preemptable class 1 frame P opens while E1 is on the wire and passes
       with 3 to 4 ns to spare before its close, by the whole-frame rule with
       preemption off (part A) and by the relaxed rule with it on (part B).
       The express path is free for E2 after P's start and before P reaches
       the wire.
     - E2 offered only in a cycle where the guard model, replayed over the
       offers seen, passes it against P's limit. P presented, and its guarded
       part ended with any express frame sent ahead of it, before class 1
       closes
   * - ``express_after_armed``
     - Classes 0 to 6 preemptable, with preemption on at 10G port 0 and 1G
       port 2 and off at 10G port 1. Each port commits a first list 12 µs
       ahead, classes 0 to 6 with a release and then all classes with a hold
       (6 µs and 2 µs in an 8 µs cycle, ``HOLD_ADVANCE`` 151 ns at 10G, 14 µs
       and 6 µs with 1,100 ns at 1G), and its partner port at once sends 60
       (10G) or 10 (1G) preemptable frames of 1,518 bytes. A second list
       (4.5 µs and 2.5 µs, or 10 µs and 5 µs) is swapped in while those
       frames are still in flight. An express frame of 60 to 260 bytes is
       queued from a 1G port 3 µs before every class 7 opening of both
       lists.
     - Every express frame presented within 40 Tc + 3 Tp (85.9 ns) of its
       opening at 10G and within ``G`` at 1G, where the hold advance covers
       ``Np`` and the lead. Every express start passes, within ``G``, the
       guard model replayed over the starts seen. Wire intervals, hold edges
   * - ``preempt_burst``
     - 1G port 3 with preemption active, classes 0 to 3 on the preemptable
       path and 4 to 7 express, and the gate scheduler disabled. 10G port 1
       sends 12 preemptable frames of 64 to 463 bytes back to back, and once
       the first of them is on the preemptable client, 16 express frames of
       64 bytes and 12 more preemptable frames. Three rounds, each drained
       before the next.
     - Every frame against the model, none dropped. Every preemptable frame
       presented one port cycle or more after the first beat of every
       express frame whose start was taken in an earlier core cycle. The
       wire of port 3 is never idle for more than ``G`` while a frame that
       could have started has not ended. A frame can start ``L_max`` and the 100 ns commit bound
       after the port samples its last receive beat. The test prints the
       longest such idle time.
   * - ``guard_join``
     - 1G port 3 as in ``preempt_burst``, under a 60 µs list that closes
       classes 1 to 3 for its last 10 µs and keeps class 0 and the express
       classes open. 10G port 1 queues 90 class 0 frames of 64 bytes, and
       once the first is on the preemptable client, 10G port 0 sends an
       express frame of 64 bytes every 1.3 µs, 80 in all. The wire then
       alternates. A 64-byte frame cannot be cut, so every express frame
       moves ``Pp`` a further ``Nc`` ahead of the wire, and after about 20
       of them more than ``Qg`` class 0 frames are pending. Their limits
       saturate and their starts lie more than a wire time apart, so none
       dominates another and later starts join. A list with a real close
       cannot make a 1G port join. Frames admitted against one close keep
       a single limit, a limit is the earlier of the close and the next
       hold, and a real limit drops every older saturated one. With an
       express class, at most seven real limits are therefore kept, and a
       real limit is never the newest of eight.
     - Every express and preemptable start passes the guard model replayed
       over the starts seen, with the limits and hold of the schedule model.
       The model must join limits and decide express frames while a joined
       entry binds, and the test prints its join count. The wire of port 3
       is never idle for more than ``G`` while a frame that could have
       started has not ended. The start order at the clients as in
       ``preempt_burst``. Wire intervals, no frame lost.
   * - ``guard_hold_resume``
     - 1G port 3 with preemption active, classes 0 to 6 preemptable and 7
       express, a class 0 threshold of 0x7FF, and a static entry that sends
       the destination to port 3 alone. The list opens classes 0 and 7 with
       set-and-hold for 10 µs and class 0 with set-and-release for 30 µs,
       in a 40 µs cycle with ``HOLD_ADVANCE`` 1,200 ns, so hold is low for
       28.8 µs of each cycle. 3 µs before each cycle start 10G port 0 sends
       12 class 7 frames of 64 bytes, which wait for the opening and go in
       the held window. 1 µs after it 10G port 1 tops up the class 0
       backlog with frames of 64 to 263 bytes (one in three) or 700 to 1,518
       bytes until it holds more than the 28.8 µs plus one 1,518-byte frame
       of wire time, so a class 0 frame is paused at every hold rise.
       14 cycles (``+CYCLES``), then the list is stopped and the port drains.
     - After each held window the paused rest and the class 0 backlog go out
       until the last start that passes before the next hold rise. While
       the schedule has hold low and a class 0 frame could start, the wire
       is idle for no more than ``L_max + min(D, Np) + G`` of that frame
       plus the 1 ns by which ``Uh`` may fall short, the longest time by
       which a frame that fails its guard test can precede the hold rise.
       Every frame sent, ``DROP_QUEUE`` and ``DROP_DESC`` zero, every start
       against the guard model replayed over the starts seen, the start
       order at the clients, wire intervals and hold edges. The test prints
       the longest idle time with its bound, the drops and the worst express
       margin to its close.
   * - ``guard_hold_resume_xg``
     - As ``guard_hold_resume`` at 10G port 0, with a held entry of 30 µs in
       a 60 µs cycle and 100 express frames of 64 bytes before each cycle
       start. Express and class 0 frames both come from 10G port 1.
     - As for ``guard_hold_resume``
   * - ``guard_hold_load_xg``
     - 10G port 0 under the list of ``guard_hold_resume_xg``, with the class
       0 queue at its reset threshold. 40 µs before each held window 1G
       ports 2 to 5 each send 25 class 7 frames of 64 bytes. Class 0 frames
       of 700 to 1,518 bytes arrive evenly in time from 10G port 1 and fill
       80% of the 28.8 µs of wire time with hold low in each 60 µs cycle.
       20 cycles (``+CYCLES``).
     - Every frame sent and nothing dropped (``DROP_QUEUE`` 0). The idle
       wire bound, the guard model replay and the start order as in
       ``guard_hold_resume``.
   * - ``guard_express_order``
     - 1G port 3 with preemption active, classes 0 to 6 preemptable and 7
       express, under the set-gates list [0x01, 4,000 ns][0x81, 730 ns]
       [0x01, 3,270 ns] in an 8 µs cycle. Class 7 is open at the opening
       ``O`` for 730 ns, which is ``D + G`` of a 64-byte frame plus 10 ns.
       About 3 µs before ``O`` 10G port 0 sends a 64-byte class 7 frame,
       which waits for the opening. 10G port 1 sends a 120-byte class 0
       frame with its first byte at ``O`` - 740 ns in the first cycle and
       10 ns later in each later cycle, so that its decision sweeps across
       the decision of the express frame. 46 cycles, the last at ``O`` -
       290 ns, then the list is stopped.
     - Every express frame occupies the wire only while class 7 is open
       (within ``G``). At the decision of each opening, an express frame
       that the guard model passes is offered in that cycle. A preemptable
       frame is presented only one port cycle or more after the first beat
       of every express frame whose start was taken in an earlier core
       cycle, with starts from the offer monitor and presentations from the
       clients. Every frame sent. The test prints the worst express margin
       to its close and the least lead of an express first beat over a
       preemptable one.
   * - ``release_step_second``
     - Ports 1 and 3 open class 7 halfway through a 10 µs cycle, the 1G list
       5 ns later so that both frames are decided in one core cycle. The time
       steps by +1 s, +2 s, -1 s and +2 s less 3 µs, from 1 core cycle before
       to 4 cycles after the decision cycle of the Guard bands section. A step
       that lands after the offer, which the offer monitor logs, comes before
       the header reaches the transmit bridge.
     - Each such frame presented within ``L_max`` of its decision cycle, or
       8 Tp and 4 Tc after the strobe if that is later
   * - ``step_at_release``
     - Ports 1 (10G) and 3 (1G) close class 7 for 4 µs and open every class
       for 2 µs. In each cycle a 64-byte class 7 frame is queued in the
       closed entry, and the time steps back by 1,500, 800 or 2,600 ns at
       420 ns before the opening to 40 ns after it, in 20 ns steps, one step
       per cycle (72 cycles). ``+LEAD_FROM``, ``+LEAD_TO`` and
       ``+LEAD_STEP`` (ns) set another sweep.
     - No checker assertion. Each frame presented once, within ``G`` of the
       opening as ``ptp_time`` reaches it again after the step (at most
       3,020 ns ahead), or before the step. Within 6 Tp and 4 Tc of the
       strobe a frame may go by the time before the step.
   * - ``dr19_sleep_queue``
     - 1G port 3 opens class 7 for 15 µs in a 40 µs cycle on an otherwise
       idle switch. A 1,518-byte frame is queued 10 µs into the window. A
       second is queued in the closed entry and the time steps 17 µs forward
       to 12 µs into the next window. A third is queued 2 µs into a later
       window, after a swap was armed there whose base time 10 µs into the
       window closes class 7 for 6 µs.
     - Each frame held for the next opening and presented within ``G`` of
       it, no wire interval across a close
   * - ``dr20_long_window``
     - 1G port 5 opens class 7 for 300 µs in a 320 µs cycle, with 1,518-byte
       express frames offered at line rate for two cycles
     - Frame starts at most ``2 D`` apart through each window, the last frame
       ending at most ``D + G`` before the close and not after it
   * - ``dr22_long_closed``
     - 10G port 0 keeps class 7 closed for 700 µs and opens it for 10 µs, two
       cycles, with a 64-byte express frame waiting for each opening
     - Both openings measured, each within ``G``
   * - ``dr23_all_silent``
     - 1G port 4 runs an all-silent list and 1G port 6 a list silent for 70%
       of a 100 µs cycle, ``WAKE_LEAD`` 5 µs, ``MIN_SLEEP`` 10 µs. The time
       steps by -393 ns and by 2,100 ns, each 35 µs into a silent run of
       port 6, which has an express and a preemptable frame waiting for
       every opening.
     - LPI over 90% of three cycles on port 4 and of each silent run on port
       6, measured in simulation time so that a run cut by a step counts as
       it ran, openings and LPI edges within ``G``
   * - ``dr24_silent_hold``
     - 1G port 7 runs five set-gates entries, the third silent for 5 µs and
       the other four open for preemptable class 0, with a 1,518-byte stream
       of class 0
     - A preemptable frame ends in the 20 µs open stretch after every silent
       entry, hold edges within ``G``
   * - ``idle_express``
     - 64-byte express frames are queued, four each for 10G port 0 and 1G
       port 3, into an idle switch whose class 7 gate is open, at least 6 µs
       apart. The queue fill time is taken from the class 7 queue's
       non-empty flag.
     - Target 40 Tc + 3 Tp from the fill to the first beat at the client
       (85.9 ns at 10G, 90.7 ns at 1G), no tolerance
   * - ``wrap_silent_lpi``
     - 1G port 2 runs a 100 µs cycle whose first (30 µs) and last (40 µs)
       entries are silent, around a 30 µs entry with classes 7 and 0 open,
       ``WAKE_LEAD`` 5 µs, ``MIN_SLEEP`` 10 µs, and an express and a
       preemptable frame waiting for every opening
     - LPI over 90% of each joined 70 µs run, openings and LPI edges within
       ``G``
   * - ``step_back_lpi``
     - Port 5's list of ``mix_random_2``, read with its frames and its step
       from ``dv/tests/gate_cases/step_back_lpi.txt``. A 1,518-byte
       preemptable frame starts whole before an LPI-eligible silent run, and
       a 1,518-byte express frame queued for the opening of class 7 would
       push the rest of it into the run, so the express frame waits for the
       next opening. The time steps back by 393 ns inside the run.
     - Hold and LPI edges after the step within ``G``
   * - ``step_second_silent``
     - 10G port 0 and 1G port 3 run 20 µs open and 100 µs silent, class 1
       preemptable, ``WAKE_LEAD`` 1 µs. The time steps 50 µs into the silent
       run, to 30 µs after a second, so that the run began in the previous
       second. A class 0 and a class 1 frame of 64 bytes follow in entry 0.
     - LPI over 90% of the run after the realignment, STATUS entry 0 and hold
       low after the run, both frames sent in entry 0, edges within ``G``
   * - ``step_second_open``
     - The same list. Three 64-byte class 0 frames wait in the silent run, and
       the time steps to 5 µs after a second, 10 µs into an entry 0 that
       began in the previous second.
     - STATUS entry 0 and hold low after the realignment, the three frames
       sent in the rest of entry 0
   * - ``step_second_swap``
     - The same list, with a swap armed whose base time is 5 µs before a
       second. The time steps to 5 µs after that second, 10 µs into the new
       entry 0, with a class 7 frame waiting for it.
     - Swap at the realignment, STATUS entry 0, the frame sent in new entry 0
   * - ``commit_lead_past``
     - 1G port 4 runs a cycle of 8 µs. Six commits with base times 200 µs and
       37 µs before the commit write, at it, and 2, 3.2 and 6 µs after it
     - Swap at the first cycle start at or after the write plus the 8 µs
       commit lead, within 16 ns
   * - ``hold_entry_first``
     - 1G port 6 is enabled, then commits a first list of a set-and-hold entry
       0 (classes 4 to 7, 4 µs) and a set-and-release entry 1 with a 2 µs
       advance. Two swaps to the same list with 1.5 and 2.5 µs advances follow
       from an open list without hold.
     - Hold rising ``HOLD_ADVANCE`` before every base time, the first list's
       included, within ``G``
   * - ``commit_carried_run``
     - 1G port 5 runs a one-entry silent list, swaps to 4 or 5.5 µs of silence
       and 20 µs of class 7, and 500 ns after that swap commits the silent list
       again with its base time 100 µs ahead, twice
     - ``lpi_req`` falling ``WAKE_LEAD`` before the continued run ends, within
       ``G``
   * - ``step_early_commit``
     - 1G port 3 runs two entries of 20 µs. A list of 8 to 31 entries with its
       base time 300 µs ahead is committed 2 to 4 µs into an entry, and the
       time steps 50 to 140 µs past that base time 3, 8, 42 or 47 core cycles
       after the commit write.
     - Swap at the realignment after the commit, STATUS entry as the model
       says
   * - ``long_cycle_entry``
     - 1G port 2 with ``CYCLE`` 3 s, class 7 open for 20 µs and the rest
       silent. A class 7 frame waits, and the time steps to 5 µs past
       2^31 - 1 ns after the base time.
     - STATUS entry 0 after the realignment, the frame sent in entry 0
   * - ``commit_read_write``
     - Every port runs 1.5 µs of gates 0x33 and 2.5 µs of 0xCC. A one-entry
       silent list is committed on each port from 60 ns to a few ns before
       entry 1 starts, three times. Then the time steps 64 core cycles into a
       24-entry commit of port 7.
     - No list RAM word read and written in one cycle, port 7's commit and
       realignment within their bounds, its swap at its base time, edges within
       ``G``
   * - ``stop_in_realign``
     - 1G ports 6 and 7 run two entries of 10 µs. CTRL bit 0 is cleared while
       they realign after a backward step of 3 or 10 µs, and the list is then
       committed again.
     - No realigning indication with gates open, CTRL 0 after the stop,
       frames and edges within ``G`` after the restart
   * - ``preempt_lpi_run``
     - 1G port 2 runs 15 µs open and 35 µs silent, classes 0 to 3
       preemptable, ``WAKE_LEAD`` 2 µs, ``MIN_SLEEP`` 5 µs. In each of five
       cycles a 720 to 880-byte class 1 frame waits for the opening, and a
       1,200 to 1,400-byte class 6 frame is queued 1.3 µs after it.
     - LPI over 90% of every silent run, edges within ``G``
   * - ``swap_cycle_start``
     - 10G port 0 and 1G port 6 run a one-entry list that keeps class 0
       open. A list whose entry 0 opens class 7 is swapped in 0, 5, 30 and
       150 ns after a cycle start of that list, where no gate opens, with a
       200-byte class 7 frame waiting, and the open list is swapped back in
       inside entry 1 after each round.
     - Every class 7 frame presented within ``G`` of its base time
   * - ``arm_endless_run``
     - 10G port 1 and 1G port 5 run a one-entry silent list, and a list whose
       entry 0 opens classes 0 and 7 is armed 20 µs ahead inside the endless
       run, twice, with old wake leads of 2 and 1.5 µs
     - ``lpi_req`` falling the old list's ``WAKE_LEAD`` before the base time,
       within ``G``
   * - ``far_close``
     - 10G ports 0 and 1 and 1G ports 3 and 5 run a list of 2^31 - 1 ns whose
       set-and-release entry 0 opens classes 7 and 0 for 2^30 ns + 20 µs
       (5.6 µs less at 10G) and whose set-and-hold entry 1 keeps class 0
       open, with a hold advance of 1 µs. Class 7 is express on ports 0 and
       3, and class 0 preemptable with preemption off on ports 1 and 5. All
       frames are 1,518 bytes long. Two frames per port follow the swap. Then
       frames wait in entry 1, and the time steps into the next entry 0 at
       2^24 ns + 3 µs, 2^23 ns + 7 µs, 2^23 ns - 5 µs and 30 µs before the 1G
       close, and last at 2^29 ns + 50 µs. 1G ports 2 and 4 run a one-entry
       list of 2^31 - 1 ns that keeps both classes open, and a frame is sent
       to each after the last step, 12 µs before their cycle ends.
     - Both frames after the swap presented within 31 µs, none in entry 1.
       After each step every waiting frame presented within the port's
       realignment bound, ``L_max`` and 150 ns. Two of three frames sent
       before the close 30 µs away at 1G and all three at 10G, the third
       presented after the last step. The frames of ports 2 and 4 presented
       within 8 µs of the step, not held for the cycle end. ``Uc`` and ``Uh``
       at these distances judged by the gate close checker.
   * - ``far_base``
     - 10G port 0 and 1G port 2 commit a list of 39,997 ns with class 7 open
       for 8 µs, with the base time 22,500,000 cycles (about 900 s) before
       the swap wanted 40 µs after the commit. Ports 4, 6, 1 and 7 commit a
       list that opens class 7 in entry 0, with base times 2^24, 2^31, 2^33
       and 2^40 ns plus 30 µs after the commit write. A 64-byte class 7
       frame waits on every port. The time then steps to 15 to 55 µs before
       each far base time in turn, landing ports 0 and 2 in their closed
       entry. 1G port 5 runs a list with classes 7 and 0 open and swaps at
       the same time as port 2 to a list that keeps them open for 2^23 ns +
       2 µs, with hold rising 1 µs before they close. A 1,518-byte express
       frame and a preemptable one arrive 7.5 µs before that swap.
     - The swap of port 2 within 16 ns of the wanted cycle start, with both
       frames within ``G`` of it. No far swap, bank flip or frame in the 45
       µs after the commits, and the later swaps still armed after every
       step. Each far swap within 16 ns of its base time with its frame
       within ``G``, and the frames of ports 0 and 2 within ``G`` of their
       first opening after each step. Both frames of port 5 presented at
       least 2 µs before the swap.
   * - ``far_lpi_commit``
     - 10G port 0 and 1G ports 3 and 6 run a list of 2^31 - 1 ns with class
       7 open for 20 µs and silent after, and 1G port 4 a one-entry silent
       list, with ``WAKE_LEAD`` 2 µs and ``MIN_SLEEP`` 5 µs. Port 3 commits
       before its silent run with the base time 30 µs into it, port 6 5 µs
       into the run for 35 µs in, port 4 while asleep for 2^24 ns + 50 µs
       ahead, and port 0 before its run for 2^30 ns + 60 µs ahead. Each new
       list opens class 7 in entry 0 for a waiting 64-byte frame. 1G port 7
       runs the silent list too and, 5 µs into the run, commits a list whose
       entry 0 is silent for 2^23 ns + 30 µs before class 7 opens, with its
       base time 20 µs into the run. The time steps to 25 µs before port 7's
       opening and the two far base times.
     - LPI requested at the commit write on port 4 only, and 5 µs into the
       run on ports 6 and 7. ``lpi_req`` rising at the start of the run on
       ports 0 and 3, falling ``WAKE_LEAD`` before each opening of class 7
       within ``G``, and every frame within ``G`` of its opening. Ports 0, 4
       and 7 still asleep 60 µs into the run, ports 0 and 4 still armed.
   * - ``realign_stop_start``
     - Every port runs a list of 64 entries. Class 7 opens in entry 0 only,
       class 0 stays open to the end of entry 62 (10 µs), and entry 63 is
       silent for 24 µs, with ``WAKE_LEAD`` and ``MIN_SLEEP`` of 2 µs. Eight
       64-byte class 7 frames wait for 1G port 7 and ten 400-byte ones for
       10G port 1 when the time steps 3 µs forward into entry 63. CTRL bit 0
       of both ports is cleared 4 core cycles after the strobe and set again
       30 cycles after it. In a second round it is cleared at 450 and set at
       700 cycles on port 7, and at 110 and 170 cycles on port 1. Each write
       is followed by a read of CTRL whose setup phase is the next cycle.
     - CTRL reads 0 in the first cycle after the clear and while cleared,
       and 1 from the first cycle after the set until 900 cycles after the
       strobe. STATUS shows neither hold nor LPI. No class 7 frame before
       the clear, and all of them within their wire time and 2 µs after it.
       ``hold`` and ``lpi_req`` low at both ports from 100 ns after the clear
       to 16 µs after the step. The other ports realigned within their
       bounds. At least one clear finds CTRL bit 3 set.
   * - ``realign_stop_commit``
     - As ``realign_stop_start``, but the set of CTRL bit 0 also commits a
       list of 30 µs (class 0 for 12 µs, classes 7 and 0 for 8 µs, class 0
       for 10 µs) with its base time 130 ns past the commit lead, so that a
       realignment of the port at its bound would take the swap. Between the
       rounds both ports are stopped and the first list is committed again.
     - CTRL bit 3 never set after the clear, bit 1 or 2 set from the first
       cycle after the commit until 900 cycles after the strobe, and the
       operating bank unchanged then. The bank flips within 16 ns of the
       base time, and CTRL then reads 1. Every waiting class 7 frame
       presented between the clear and the base time. ``hold`` and
       ``lpi_req`` as in ``realign_stop_start``.
   * - ``realign_after_commit_0``
     - 10G port 0 runs entries of 20 µs with gates 0xFF and 0x0F. A list of
       20 entries of 600 to 2,600 ns with random gates, its base time 300 µs
       ahead, is committed 2 to 4 µs into an entry, and the time steps 50 µs
       past that base time 2 core cycles after the commit write. A second
       round commits 23 entries and steps 80 µs past 5 cycles after the write.
     - CTRL bit 1 set at the first read after the strobe. CTRL bit 3 clear in
       every read that starts more than 100 cycles after the first read that
       shows bit 1 clear, then CTRL 1, the operating bank flipped and STATUS
       entry as the model says. The gate checker's realignment bound holds.
   * - ``realign_after_commit_1``
     - As ``realign_after_commit_0`` on 10G port 1
     - As ``realign_after_commit_0`` with a bound of 200 cycles

The gate close checker (``dv/checkers/pgt_gate_close_chk.sv``) is bound to
the switch in the top-level bench only. In every core cycle it takes the
schedule model's view of each port at ``ptp_time`` and compares it with what
the gate scheduler gives egress selection:

* an open gate where the model lets the class start, counting an opening
  from ``L_max`` before it and holding one opening at a time. A gate may stay
  open after its close while its ``Uc`` reads 0,
* ``Uc`` and ``Uh`` never above the exact distance, saturated at the largest
  value of their field,
* hold and LPI evaluated two port cycles early.

It also reports the first cycle of every run of cycles in which ``Uc`` or
``Uh`` is more than 1 ns below the exact distance, the floor of the Guard bands
section, and prints the first such value of the simulation at the end. A later opening shown after a nearer one less than
``L_max`` before it is not judged until it passes, and the express start for it
may be ``L_max`` less the gap late.

A value is judged only where the model holds it for 3 ns either way, and a
port is left alone for 16 cycles after a step, a realignment, a commit or an
enable change. A close time of 0 is accepted while the scheduler may force it
(from the fourth idle cycle of the switch and for 10 cycles after a queue
fills again), and ``Uh`` is not judged then. Each property reports the cycle
in which a value first goes wrong, and the checker prints its counts at the
end of the simulation. ``+GATE_DUMP=<port>`` prints that port's lists as the
model holds them and the model's and the client's hold and LPI spans when the
simulation ends.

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

=========================  =================================================================
Test                       Stimulus
=========================  =================================================================
``annotate``               40 entries on all ports: class 7 open over 20 short entries, 12
                           silent entries of 600 ns, a hold advance of 3 µs over 600 ns entries
``silent_hold``            An open and a silent entry without any release entry
``lpi_runs``               Silent runs at, below and above ``WAKE_LEAD + MIN_SLEEP``, one
                           across the cycle wrap, on three wake leads
``swap_future``            All ports swap at one future base time inside an old hold window
``swap_past``              A base time 107 µs in the past moves to the first cycle start
                           at or after the write plus the commit lead
``base_lead``              Base times from 200 µs before the write to 7,990 ns after it,
                           each swapping at the first cycle start at or after the write
                           plus 8,000 ns
``lpi_lead``               A commit 8 µs into a silent run with ``lpi_req`` high and a base
                           time 10 µs ahead, which the wake lead of 3 µs moves a cycle on
``step``                   Steps forward and back across a close, and seven cycles forward
``step_second``            A step to 5,000 ns after a seconds boundary, into a silent run
                           and an open entry that began in the previous second, two ports
                           taking an armed swap at the realignment
``step_in_commit``         A step 100 µs past a new base time 5 cycles after the commit
                           writes, which must swap at the realignment after the commit
``long_cycle``             A ``CYCLE`` of 3 s run as 2^31 - 1 ns, with a step into the
                           second cycle
``time_add``               The time adder alone, carries both ways with and without a
                           borrow or carry across the low 24 bits of the seconds, and
                           2,000 random sums against a reference sum
``random``                 Three rounds of random lists on all ports, one time step
``disable``                Clearing the enable cancels an armed swap and opens all gates
``commit_fetch``           36 commits, one core cycle apart, across the fetch of the next
                           entry, so that the pass writes entry 0 while the entry is read
``disable_realign``        Clearing the enable of port 7 while it realigns after a step
``hold_entry``             A set-and-hold entry 0 with a 2 µs hold advance, at a swap and as
                           the first list of a port
``silent_commit``          A commit 100 µs ahead 500 ns after a swap that continues an
                           endless silent run into a silent entry 0, with a minimum sleep
                           longer than the run
``swap_cut``               Every port swaps 1 to 60 ns after an old entry starts, all eight
                           within 60 ns, with hold up and an opening of new entry 0, twice
``swap_minimum``           Eight ports of 512 ns entries commit back to back with base
                           times at other points of an entry, twice
``wrap_run``               Silent runs across the cycle end of 2,000 and 2,500 ns against
                           LPI thresholds of 2,400 to 2,600 ns
``swap_on_edge``           Base times at the very start of an old entry, where class 7 opens
                           and class 1 stays open across the swap, twice
``arm_endless``            A list that opens a gate armed 10 µs into the endless run of an
                           all-silent list, on a 10G and a 1G port, at two wake leads
``leading_run``            A swap inside an open entry into a list whose leading silent run
                           of four entries (3,036 ns) is below the LPI threshold of 3,500 ns
                           in the first cycle and above it once the 1,000 ns tail wraps in,
                           on a 10G and a 1G port. LPI over the first leading run must
                           match the model within 60 ns.
``swap_held_quiet``        A swap under a hold carried from the old list into an entry 0
                           that closes class 7, where the hold of the last entry wraps into
                           entry 0 ahead of a long silent entry 1, on a 10G and a 1G port
``swap_long``              A swap on port 3 inside an old entry where classes 0 to 3 never
                           close, into a list that keeps them open for 10 ms in entry 0,
                           longer than a close time can count
``step_held_swap``         A 5 µs forward step after a swap that carries a programmed hold
                           into a one-entry list with no release and no silent run, so hold
                           must stay high after the realignment
``enable_before_realign``  Port 7 disabled 4 cycles after a step and enabled 4 cycles later,
                           before its turn to realign. It must keep every gate open and never
                           show a realignment.
``disable_in_fetch``       Port 6 disabled in each of 12 cycles from the first request of a
                           list being armed, and at each of the first 12 granted fetches after
                           a commit over a running list, until it is enabled again and, in a
                           second sweep, for one cycle only. After every disable a list is
                           committed 10 µs ahead and must swap at its base time.
``rearm_before_realign``   Port 7, in LPI on an all-silent list with a wake lead of
                           2^32 - 1 ns, disabled, enabled and committed again after a step
                           with a base time about 2^32 ns ahead. The swap must stay armed.
=========================  =================================================================

In ``swap_cut``, ``swap_minimum`` and ``swap_on_edge`` a gate must also read
open wherever the model has it open for 4 ns either way, so that an opening that
follows a nearer one is not shown late.

Before the realignment dropped the turn of a disabled port,
``enable_before_realign`` and ``rearm_before_realign`` failed. In the first,
port 7 showed a realignment with every gate closed for 13 cycles. In the
second, port 7 swapped at its realignment, about 4.3 s before its base time.
Both now pass, and on the design before the fix the checker's assertion that a
realignment loads only a frozen port stops both.

A disable in the cycle that the reader grants a fetch used to leave the
engine waiting for a set that is discarded. A disable that lasts two cycles or
more clears the wait in its second cycle, so only the one-cycle disables of
``disable_in_fetch`` failed on the design before the fix. After a one-cycle
disable at the first fetch of a list being armed, or at the fetch that takes
the new list's closes into the running entry, port 6 never took the next list,
and the test reported no swap at its base time. The checker asserts that no
set is awaited after a cycle of stop. Before the fix that assertion also fired
for the longer disables, where the wait lasted one cycle without effect.

FRER unit testbench
-------------------

The FRER unit has its own testbench (``dv/tb/frer``), which drives the commit
port, the scan tick and the command port directly and checks every commit
that leaves against the FRER functions of the reference model. Where the
specification leaves an order free (a scan visit or a command against a
commit of the same handle), the testbench keeps every state that a legal
order gives and drops those that disagree with what the unit shows. It checks
that ``frer_busy`` is high whenever a commit or command is in flight, that
no number passes twice on one handle between two resets, and that the
latent pulses match the model. Latent tests are modelled for a period of 0
or 1 tick only, because the specification does not fix which tick carries
the first test. You run it with ``make test-one BENCH=frer``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``pass_through``
     - Non-stream commits with random fields and every bad status on a
       recovered and a talker stream pass untouched. The good twin of a bad
       replica passes.
   * - ``untagged_discard``
     - Tagged and untagged frames on recovering, generating and combined
       configurations
   * - ``generate_numbers``
     - 400 commits on two talker streams under 50% output backpressure
   * - ``generate_wrap``
     - 65,540 generated numbers, across the 16-bit wrap
   * - ``back_to_back``
     - Twins and the sequence 1, 2, 0 in consecutive cycles, a bad replica
       right in front of its twin, two interleaved streams, a tick right
       behind a first pass, and random bursts near the window
   * - ``history_lengths``
     - Both window edges and a random walk for every history length from 1
       to 32
   * - ``seq_wrap``
     - Twins across 0xFFFF to 0, a stream in step at 0xFFFF, resets by
       command and by timeout at the wrap
   * - ``timeout_reset``
     - Expiry after exactly the configured ticks, one expiry per idle
       period, re-arming by a pass, configuration writes keeping the state
   * - ``scan_meets_commit``
     - Ticks placed at random inside commit bursts on streams with a
       timeout of one tick
   * - ``commands_in_traffic``
     - 150 reads, configuration writes and resets during 600 commits
   * - ``latent_errors``
     - Differences above, at and below the threshold, and no test with a
       period of 0
   * - ``window_invariant``
     - 1,500 numbers on four streams over two planes with loss, duplication,
       delay, reordering, bad replicas and ticks
   * - ``reset_clear``
     - Every handle read while the state RAM clears after reset, then a
       reset in mid-traffic with a commit and a command waiting in the first
       cycle after it
   * - ``directed_cases``
     - The FRER directed cases of the model-checking document, each on its
       own handle with the passed numbers and counters of the table

Note that a configuration write that lengthens the history of a live stream
can bring numbers passed before back into the window, so they pass again.
The testbench restarts its check for repeated numbers on such a write.

Transmit bridge testbench
-------------------------

``dv/tb/tx/pgt_tx_bridge_tb.sv`` drives one 1G ``pgt_tx_bridge`` alone, with
the bound FIFO, time follower and transmit bridge checkers. It sends frames on
both paths as the read engine does, one word per core cycle at random within
each path's credits, and both clients take beats with a random ready. The
first two tests run 16 rounds of 8 to 16 frames of 64 to 160 bytes, with new
ready rates (20% to 100%) in every round. Every frame must reach its client
whole, in order on its path and without the error flag. You run it with
``make test-one BENCH=tx``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``record_order``
     - No record is read until every frame of the round has ended, so the
       record FIFO fills and later stamps are dropped. The records then read
       must start with the four oldest first beats, each must follow an older
       one, and path and class must match the frame.
   * - ``frame_count``
     - Every record is read. Each path's count pulses must match its frames,
       and every pulse must arrive while ``tx_pending`` keeps the egress slice
       clocked (within 12 core cycles of ``tx_pending`` high).
   * - ``step_release``
     - One timed frame at a time waits for a release 1,500 ns ahead, and
       ``ptp_time`` steps back by 1,500, 800, 2,600 or 4,000 ns from 420 ns
       before the release to 40 ns after it, in 20 ns steps, on both paths in
       turn (96 frames). A first beat taken before the step can have reached
       the follower must lie within G plus 7 ns of the release by the old
       time. A later one must lie within G plus 7 ns of the release by the new
       time, or follow the step by at most 6 port cycles plus 4 core cycles
       plus 4 port cycles when the release lies beyond 4,096 ns after it.
   * - ``clock_stop``
     - In 16 rounds the port is disabled, ``port_clk_en`` falls and the port
       clock stops for 20 to 220 core cycles. The clock restarts as
       ``port_clk_en`` rises after the enabling write, and 18 port cycles after
       that write one frame is sent on each path. Each egress stamp must lie
       within 7 ns of ``ptp_time`` at the frame's first beat.
   * - ``step_after_post``
     - ``ptp_time`` steps by 1,000 ns forward and back in turn, 0 to 23 core
       cycles after a timer post is accepted, while that post may still be on
       its way to the port side. The port edge that loads the stepped time must
       come within 6 port cycles plus 4 core cycles of the strobe.
   * - ``preempt_order``
     - A preemptable frame started before an express frame held 2,000 ns for
       its release must go first. A preemptable frame started after three held
       express frames must be presented exactly one port cycle after the last
       of them. Then random rounds of starts on both paths with random
       releases and ready levels. No preemptable frame may be presented before
       one port cycle after the first beat of every express frame started
       before it (checked at every frame and by ``a_preempt_behind_express``),
       and at least one must have waited.
   * - ``order_reset``
     - A held express frame and the preemptable frame behind it are cut by a
       transmit reset or a disable, in turn. The preemptable frame must not
       be presented before the cut, and a random round of both paths after it
       must keep the order, so the start counts of the two clock domains
       restart together.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small harnesses in ``dv/formal``. Each
harness drives its unit with free inputs, filtered so that they obey the
unit's handshake rules, and states its properties twice: as immediate
assertions for the proof and as concurrent SVA. The second form runs in
Verilator under random stimulus (``formal_sim``) with the same harnesses and
the same reduced sizes. Every proof is unbounded, by
``abc pdr`` or by k-induction (``smtbmc``), and every harness but the
arbiter's also has a cover run that shows the property is reached. A
k-induction proof adds assertions that tie the harness's model to the unit's
registers, so that the property becomes inductive. They are proved along with
it, and they run as SVA in the simulation too.

The sizes are reduced by rewriting ``pgt_defs.vh`` into
``build/formal/small`` (``FORMAL_SIZES`` in the Makefile): 64 cells in eight
banks of 8, 2 stream handles, 6-bit sequence numbers, a history of up to 8
and a 3-bit reset timeout. The step harness is proved at full size, and its
cover run and its simulation use the reduced sizes. The free walker harness
reads the product ``pgt_defs.vh`` and runs in a second simulation
(``formal_sim_full``), because the walker's ports are 10 bits wide whatever
the cell width, so at 6 bits its queue entries lose their cell count.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Harness
     - Property
     - Size
   * - ``pgt_fifo_formal``
     - Words leave the asynchronous FIFO once each and in order, and never
       more than its depth are inside, with independent write and read clocks.
       With the words in the dual-clock RAM, no row is read while it is
       written, and the X that such a read returns is taken as any value
     - 4 entries of 4 bits, with a flop array, the behavioural dual-clock RAM
       and the 32 x 46 register file model
   * - ``pgt_arbiter_formal``
     - At most one grant, only to a requester and only when enabled, and a
       held request is granted within eight enabled cycles
     - 8 requesters
   * - ``pgt_commit_order_formal``
     - Every commit record leaves the commit arbiter once, in order per
       port, and nothing but the output register holds one
     - 8 ports, full record width
   * - ``pgt_refcount_formal``
     - A frame reaches the free walker exactly two cycles after its last
       reference ends, never earlier and never twice, through the
       read-modify-write pipeline with forwarding
     - 64 cells (``pdr``)
   * - ``pgt_frer_step_formal``
     - From any state word and for every operation, the recovery step never
       passes a number again within its window: once number ``n`` has
       passed, it does not pass until ``recov_seq`` is at least
       ``2^S - H + 1`` past ``n``, where ``S`` is the width of the sequence
       number, counted from the number itself. A reset
       (``take_any`` set) or a change of ``H`` ends the watch.
     - Full size, 16-bit numbers, history 32 (k-induction, depth 4)
   * - ``pgt_frer_pipe_formal``
     - The same rule at the output of the state pipeline
       (``pgt_frer_state``, ``pgt_frer_forward_ram``), for any sequence of
       operations on two streams, once a stream is cleared. Every operation
       also reads the ``recov_seq`` that the specification's algorithm gives
       after the operations before it, which checks the forwarding.
     - 2 streams, 6-bit numbers (k-induction, depth 6)
   * - ``pgt_alloc_formal``
     - The allocator never hands out a cell that a port owns, nor one cell to
       two ports. Cells return only while owned, so a returned cell is
       handed out again at most once before it returns.
     - 64 cells in 8 banks, bank sleep and wake active (k-induction, depth 4)
   * - ``pgt_free_walk_formal``
     - Every cell of a frame released to the free walker returns to the
       allocator exactly once, and no cell returns unless it belongs to a
       released frame that has not yet returned it. While any cell is
       released, one returns at least every third cycle, and none is left
       once the walker is idle.
     - Product cell width, frames of 1 to 4 cells built from cells 0 to 3,
       16-entry queue (k-induction, depth 1)
   * - ``pgt_read_grant_formal``
     - The header and first data word of an express start on port 3, whose
       transmit FIFO has room for two words, are granted within 218 cycles,
       the read grant step of ``L_max``
     - All 16 contexts and 64 queues, 64 cells (k-induction, depth 1)
   * - ``pgt_egress_guard_formal``
     - At the cycle an offer is first made, an express frame's end,
       ``max(t + L_max + min(Rp, Np), Ex)`` with preemption active or
       ``max(t + L_max, Ex, Pp)`` without it, plus ``D + G``, lies at or
       before its close. For a preemptable frame ``f`` whose guarded part is
       unsent, ``Wk + D + Rg(f, t) + G`` also lies at or before ``K(f)``. A
       preemptable frame starts only with hold low, and
       ``max(t + L_max, Ex, Pp)`` plus ``min(D, Np)`` (relaxed rule) or ``D``
       (whole-frame rule) plus ``G`` lies at or before both its close and the
       next hold rise. The harness keeps ``Ex``, ``Pp``, ``K(f)`` and
       ``A(f)`` itself by the specification's rules.
     - One 10G port, classes 0 to 2, lengths 60, 90, 200 and 1,500 bytes,
       11-bit close and hold times, a guard queue of 3 entries (k-induction,
       depth 1)
   * - ``pgt_start_ready_formal``
     - The buffer's read engine takes every start that egress selection
       offers while the port is enabled and not aborting, in the cycle it is
       offered, both in the buffer's registered view of the enable and abort
       and in the selector's. No offer stands for more than one cycle.
     - One selector (port 0) and the read engine with all 16 contexts and
       64 queues, 64 cells (k-induction, depth 3)

The free walker harness builds each frame a cell at a time from cells that
are neither released nor in the frame being built, linking each new cell
behind the last in a table of links, as the receive path does, and releases
the frame to the walker once it holds at least one cell, only while
``buf_room`` is high (the reference-count pipeline may release up to six more
frames after it falls, which the harness does not do). Links of the other
cells are written freely. The walker reads the table with one cycle of
latency, and a read it does not enable returns free data. The harness gives
every released cell the queue slot of its frame and its rank in the chain,
and the induction checks that the chain of each queued frame and of the walk
runs through its own cells by rank, with no two cells of a frame at one rank.
The property is the one the allocator harness assumes of returned cells, so
the two proofs together give exclusive ownership from grant to return. The
proof uses four cells, because with 16 the induction step had not ended
after ten minutes. The simulation runs the same harness with 16 cells and
frames of up to 13. Because the harness adds one cell per cycle and the
walker frees one per cycle, the queue holds only a few frames (at most three
in the simulation), so a full queue and ``buf_room`` falling are not
reached.

The read grant harness watches a start on the express path of port 3 whose
transmit FIFO has room for two words and checks that the header and first
data word are granted within 218 cycles. The other contexts' starts, frame
lengths (60 to 1,083 bytes), credits and the write port's bank picks are
free. The write port may win the watched context's bank in at most 100 of
those cycles, the specification's losses in the 218-cycle window. No port is
aborted, because a port reset that cuts a frame lets its path start again
without reading the frame out, which the derivation leaves out. The proof
counts the grants of the watch by kind. Every cycle is a loss or a grant at
the opening level, a grant below that level needs a loss, and each frame
started on another express path during the watch must take three grants
below the opening level before its path can start again. That bounds the
wait at 196 cycles (100 losses, 14 opening grants left to the other seven
express paths at the start, 2 for each of 7 first ends and 33 later ends,
and the 2 watched grants),
without any reference to the round-robin order.

The guard band harness drives true close and hold times that count down
by one core cycle (25 units of 1/15 ns) and move only once they are
reached. The reported times, in whole nanoseconds, may lie below the true
ones but never above them. The configuration (R-tag rule, path map,
preemption, whole-frame flags) is free but held from reset. The buffer takes
an offer in its cycle or not at all, as the start harness proves.
The opening time and ``ptp_time`` are tied to zero, so every class shown
open early is due. The opening compare can only withhold an offer, so the
guard claims cover the earliest offers the selector can make.

The harness watches one preemptable frame, picked freely when it starts, and
keeps its ``K(f)`` and ``A(f)`` until its guarded part has gone. Because any
frame can be picked, the check of an express start against the watched frame
covers every pending frame. The harness adds a later start to ``A(f)`` in the
cycle in which that start lands in the selector, which no offer sees before,
so its figures match the selector's at every offer. The queue holds 3
entries, so that a fourth start with a rising limit joins the newest entry,
which the cover task reaches. A joined entry keeps a limit below the new
frame's until the new frame has drained, so the watched frame keeps an entry
that binds it, and the argument does not depend on the depth.

The harness also carries the assertions that make the guard inductive, and
they are proved with it. Its projections are tied to the selector's
(``egr_express_left`` and ``egr_preempt_left`` at least the harness's own).
The harness stands ``Pp`` still only while its hold is high, and the
selector's ``Pp`` also stands for some cycles after hold falls, which only
keeps it higher. An express start adds its wire time to a harness ``Pp``
above zero, and ``Nc`` with preemption, up to the ceiling of the selector
(half the projection range). While a start is in flight the selector's projection is taken as it will
stand when the update lands. The guard queue keeps its entries in start order
with at least 1,008 units between the wire times after their guarded parts
and with rising limits, each limit within the report limit of its frame, and
its oldest entry is never more than four cycles of count-down past the point
at which it is dropped, one cycle for every cycle in which no entry may be
dropped and one for the cycle of the drop. While the watched frame's start is in flight,
the new entry will land at or below the harness's limit. After that, some
entry has at most the watched frame's wire time after its guarded part and
at most its limit. Each new offer is checked against the selector's own
projections with the decision margin, an express offer also against the
oldest entry, and every stage of the decision pipeline carries its own claim
(wire time per head, projections sampled at stages 3 and 4, the projected end
at stage 5 and the fit at stage 6), so that each claim follows from the one
before in one cycle. The offered end
is sampled from projections four cycles old, so the harness also keeps the
selector's projections of the last four cycles and ties each to the next by
a count-down, or by none in a cycle the selector recorded as standing still.
Further claims keep the head lengths to the harness's four values, the
configuration registers equal to the configuration, an offer on a head
unchanged since its decision, and the first cycle after reset at the reset
values. With these, k-induction at depth 1 proves every assertion.

Each of fourteen prove tasks checks one group of the assertions in a cycle
after one in which every group held, which over all groups is the same
induction. The stage claims form four groups, one for each class and one for
the rest. Some groups also take others as given in their own cycle, as the
table shows. Each group so taken is proved from the cycle before alone, so
the order has no loop and the induction stays sound. The check of an offer
against the gate times of its cycle, and the guard, then follow from facts of
their own cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Task
     - Groups taken in its own cycle
   * - ``prove_decided`` (offer against the gate times of its cycle),
       ``prove_decided_room`` (report limit and room of the oldest guard entry)
     - Back history, settled pipeline
   * - ``prove_guard``
     - Back history, settled pipeline, both offer checks, ties, guard queue, bounds, one update in
       flight

With bitwuzla on a loaded machine the tasks took 2,752 s in all and the longest
(``prove_guard``) 1,338 s. One earlier split into nine tasks, with no group
taken in its own cycle, did not end the guard and stage tasks within 50
minutes once the offered end was aged. Before the selector was corrected,
k-induction at depth 12 failed on the tie of ``Pp`` where the side add of an
express start without preemption landed on a cycle with hold high.

The start harness joins one selector to the read engine. The heads of the
selector's eight queues arrive freely, and a head changes only while its
queue is empty, at its dequeue, or while the buffer's registered enable is
low, when the buffer may flush it. The port enable is free. The abort is
free, and it is also high in every cycle after one in which the enable was
low, as the transmit bridge's own copy of the enable holds its core side in
reset. Without that link the bounded check finds, at step 10, a flush that
empties the offered queue in the cycle of a decision on a port enabled again
after one cycle. The other ports offer freely. The cover run reaches a
preemptable start that is taken and an offer refused in the first cycle of
an abort.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds one-line faults drawn at
random from the RTL, half of them in control logic. Every row is a deliberate
test bug with the line's old and new text and the one test that must fail
when the fault is in. A fault is applied only to a copy of the tree under
``build/mutants``, never to the RTL. ``make mutants`` runs every row of the
table. A row marked equivalent runs its equivalence proof, and every other
row, a waived one too, runs its test. The run prints each outcome as it comes
and ends with one line that counts the rows as killed, proved equivalent,
waived, survived and listed in the known issues of the README (a line
beginning with ``- Mutant M<nn>``), or failed, and names every row that was
not killed. It fails if any row is counted as failed, which includes a proof
that does not pass or has no config, or if more than two rows are waived. A
build error or a wall-clock time-out is not a kill, and a stop by the
testbench watchdog is.
``dv/mutants/README.rst`` describes the draw, the runner and the proofs.

Most rows share one build of their bench. Each such row has a switched form
in ``dv/mutants/switched.tsv``, which takes the fault only while the plusarg
``+PGT_MUTANT_<id>_ON`` is given, so one build serves every row of a bench.
The catching tests first run with every switch low, as the control, and a
row whose test fails there is not judged. Each row then runs its own test
with its own switch high. M45 writes the bit of another bank, which no
switched line can express without a second driver, so it runs in a build of
its own. Top-level copies are built without coverage, and they run with a
watchdog of 200,000 core cycles.

``gate/swap_long`` and ``top/apb_wake`` were added as catching tests for M37
and M43.

The status column of the table holds these outcomes, each from the last run
of its row (seed 1). Rows that left the table are listed as dropped.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Unit
     - Rows
     - Outcome
   * - ``lib``, ``lookup``
     - M01, M02, M06
     - killed
   * - ``lookup``
     - M03, M05
     - dropped after they were killed, because the free entry search they
       faulted left the design when the stream table was rebuilt around RAM
   * - ``lookup``
     - M04
     - dropped with them, and restored on the load of the command response
       (``command_done_s5``), killed by ``lookup/stream``
   * - ``buffer``
     - M09, M12
     - killed. M07 and M08 are proved equivalent by k-induction on a
       lockstep miter of the read engine, which assumes no queue head longer
       than 1,524 bytes. M10 and M11 are proved equivalent.
   * - ``buffer``
     - M44, M45
     - killed by ``buffer/bank_holdoff`` and ``buffer/bank_fill``. Both rows
       were drawn from the allocator alone, whose bank sleep logic had no
       row, with ``draw.sh -n 2 -s 3`` and a file list of
       ``pgt_buf_alloc.v``.
   * - ``rx``
     - M13, M14, M16
     - killed. M15 is proved equivalent.
   * - ``rx``
     - M48, M49
     - M48 killed by ``top/mixed``. M49 is proved equivalent by eqy on a
       10G and a 1G port side.
   * - ``common``
     - M18
     - proved equivalent by k-induction (below)
   * - ``common``
     - M31
     - killed by ``top/ets_step``, through the snapshot spacing assertion of
       the time follower checker
   * - ``common``
     - M17
     - killed by ``top/mixed``, in which the arbiter grants nothing and no
       frame is forwarded before the watchdog expires.
       The row was drawn on ``pgt_commit_arb.v`` one commit before the first
       table, lost its line to the shared round-robin arbiter and was
       replaced by M31. It now holds its fault on the same job in
       ``pgt_rr_arbiter.v``.
   * - ``egress``
     - M19, M20, M21
     - killed, M20 by ``top/gate_quick``
   * - ``egress``
     - M22
     - killed by ``top/gate_random``, where the egress checker's guard band
       assertion fires on a preemptable projection that lands short
   * - ``egress``
     - M52, M53
     - killed by ``top/gate_quick``
   * - ``tx``
     - M23 to M26
     - killed
   * - ``tx``
     - M50, M51
     - proved equivalent by k-induction on lockstep miters, M51 under the
       assumption that no word of a path arrives between the last word of a
       frame and the next header
   * - ``regs``
     - M28, M29, M30
     - killed
   * - ``regs``
     - M27
     - killed by ``top/cmd_reset``, through the FRER checker's assertions on
       the command handshake. The APB answers match the specification.
   * - ``gate``
     - M34, M35, M37
     - killed, M34 and M37 by ``gate/swap_long``
   * - ``gate``
     - M54, M55
     - killed by ``gate/swap_long`` and ``gate/lpi_runs``
   * - ``gate``
     - M56
     - killed by ``gate/leading_run``, where ``lpi_req`` rises at the
       fourth entry of the first leading run
   * - ``gate``
     - M58
     - waived, the only waived row. It survived ``gate/swap_held_quiet``,
       ``gate/enable_before_realign`` and ``gate/rearm_before_realign`` (a
       separate copy of the gate bench with the plain mutant). Since the
       realignment fix, every realignment load follows a freeze. The reader
       part of the proof in ``eqy/M58.sby`` passes by k-induction at depth 2
       in 48 s. The engine part does not close (see Waived rows in Mutants),
       and the README lists the waiver as a known issue.
   * - ``gate``
     - M57
     - killed by ``top/edge_gate``, which must see the gate scheduler enable
       fall. The comparator is instantiated only at the top level, and with
       the fault its wake output stays high.
   * - ``gate``
     - M32
     - dropped after it was killed, because the serial port scan it faulted
       left ``pgt_gate_sched`` when the gate scheduler was reworked. M56 to
       M58 were drawn in place of M32, M33 and M36.
   * - ``gate``
     - M33
     - dropped with M32, and restored on the reset of the engine's
       ``event_ahead``. Proved equivalent by k-induction on a lockstep miter
       of the scheduler's event path, the wake comparator and power control.
   * - ``gate``
     - M46
     - drawn over a reworked gate scheduler that was reverted, and replaced
       with M47 by M54 and M55. Restored on ``gsc_next_valid``, killed by
       ``gate/silent_hold``.
   * - ``gate``
     - M36, M47
     - restored on the lines that now do the job of their old lines. In
       one shared gate build (2 minutes 9 seconds), M36 survived
       ``gate/annotate`` and M47 ``gate/random``. M36 is proved
       equivalent by eqy. M47 is waived, because its eqy proof fails on
       ``until_close`` since the engine derives the current close from the
       next set's offset, as the README's known issues explain.
   * - ``frer``
     - M38 to M41
     - killed by ``frer/pass_through``
   * - ``power``
     - M42
     - killed by ``top/edge_table``
   * - ``power``
     - M43
     - killed by ``top/ets_late_record``, whose 10 MHz transmit clock
       leaves a waiting record as the only work. It survived
       ``top/apb_wake`` and twelve other top-level tests before.

M18 differs from the product line only when the loaded nanoseconds reach
2^31 after the wrap, which needs a ``ptp_time`` nanoseconds field of about
3.1 × 10^9. ``dv/mutants/eqy/M18.sby`` proves the time follower equivalent to
its mutant by k-induction at depth 4, for the 10G and 1G periods, with both
clocks free, both copies started in reset from any register values and the
field below 10^9. The induction holds the two copies in lockstep and every held
snapshot below 10^9 ns. A cover task shows a snapshot that wraps the second
loaded by step 26. Run it with ``dv/mutants/eqy/prove.sh M18``.

The last run of the rows touched here (M18, M22, M27, M31 and M43 in one
shared top-level build, ``JOBS=2``) took 8 minutes 54 seconds of wall time,
of which the build took about 6 minutes. After the egress fixes were merged,
M20, M22 and M27 were run again in one shared build and all three were killed
in 7 minutes 20 seconds. M56 and M58 were last run in one shared gate build
(``dv/mutants/run.sh --jobs 2 --update M56 M58``), which took 1 minute 36
seconds. M57 and M43 were run in one shared top-level build
(``dv/mutants/run.sh --jobs 2 --update M57 M43``), which took 6 minutes 36
seconds, and both were killed. M22 was drawn again on the
projection update of the egress selection after that update was rewritten,
and ``top/gate_random`` kills it on the shared top-level build (the row's
switch set on that build, ``top/gate_quick`` and ``guard_close`` pass).

Before these rows were settled, ``make mutants`` failed with 7 survivors. With ``JOBS=2`` on a
shared machine (load average about 18), ``make mutants`` over every unit took
54 minutes of wall time. The builds took 13 minutes for the shared top level
and for M16 (about 5 minutes on a lighter load), 12 minutes for the FRER bench
and 4 minutes for the gate bench. A top-level catching test ran for 220 s on
average and at most 543 s under that load (40 to 85 s on a lighter one), and
a ``gate/annotate`` run for about 160 s.

Status
------

The figures below come from one run of the top-level suite on seed 1 on this
design, with ``make test-bench BENCH=top JOBS=3 COVERAGE=``. All 150 tests
passed and none failed. Every figure is taken from what the tests print in
their logs. The unit benches, ``make formal``, ``make coverage`` and ``make
mutants`` were not part of this run, so no unit bench result, line or branch
coverage, cover point count or mutant result is given here.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Test
     - Result
     - Notes
   * - Base tests
     - pass
     - Traffic, order, counters, ``FREE_CELLS`` and ``FREE_DESC`` match the
       model. After a transmit reset the first beat reached the client 64 ns
       after the release (``reset_tx``), and 71 ns at 10G (``reset_xg``).
   * - ``rate``
     - pass
     - 38.710 Mpps forwarded in the measurement window, and all 1,020
       offered frames were forwarded
   * - FRER top-level tests
     - pass
     - Frames and counters match the model
   * - Gate top-level tests
     - pass
     - 75 tests print the edges at the clients. Leaving out the six tests
       named below, the worst opening is 10.1 ns over 53 tests
       (``long_open``), the worst hold edge 5.6 ns (``gate_random``,
       ``long_cycle_lpi`` and ``step_second_swap``) and the worst LPI edge
       13.3 ns (``gate_random`` and ``step_second_swap``), each within its
       port's limit of 2 Tp. No wire interval crossed a closed gate, and the
       gate close checker reported no failure in any of the 150 tests. The
       openings printed by ``gate_random`` (1,461.6 ns), ``mix_random_1``
       (340.3 ns), ``commit_lead_past`` (633.6 ns), ``step_second_silent``
       (1,633.3 ns), ``swap_near_entry_xg`` (28.1 ns) and ``step_in_commit``
       (118.2 ns) are not counted, for the reasons given under Measured
       results in the README.
   * - LPI coverage
     - pass
     - At least 92.9% of each of 5 silent runs in ``lpi_coverage``, 94.3% of
       each of 5 in ``preempt_lpi_run``, 92.3% of each of 3 on port 6 and
       99.9% of three cycles of the all-silent port 4 in ``dr23_all_silent``,
       92.9% of each of 4 joined runs in ``wrap_silent_lpi``, 99.3% of each
       of 2 in ``hold_before_silence``, 95.3% of each of 4 in
       ``guard_silence`` and 95.8% of the simulated run in
       ``long_cycle_lpi``. ``long_open``, which sets no coverage target,
       gives at least 85.3% over 5 runs of its short entries.
   * - ``express_latency_1`` to ``express_latency_4``
     - pass
     - Worst latency 4.9, 4.3, 3.7 and 3.1 ns after the opening, which makes
       4.9 ns over the 1,000 openings, against 40 Tc + 3 Tp (85.9 ns)
   * - ``express_latency_mixed``
     - pass
     - Worst 2.4 ns after the opening over 250 openings
   * - ``idle_express``
     - pass
     - Worst 58.2 ns at 10G and 63.3 ns at 1G after the frame is queued,
       over 4 frames each
   * - ``idle``
     - pass
     - Over 1.2 ms the gate scheduler enable is high in 3.008% of core
       cycles, the register file in 0.054%, FRER in 0.037% and lookup in
       0.017%. Every other slice stays off.
   * - ``idle_phases``
     - pass
     - Over 150 µs the gate scheduler enable is high in 2.824% of core
       cycles, lookup and the register file in 0.012%. Every other slice
       stays off. Other seeds were not part of this run.
   * - ``idle_sweep``
     - pass
     - The gate scheduler enable is high in 3.775% of core cycles with the
       bases 1,253 ns apart and in 4.600% with them 40 ns apart. The
       ``+SWEEP_LONG`` sweep was not part of this run.
   * - ``rx_overflow``
     - pass
     - No frame was truncated at 600 MHz. At 100 MHz each 10G port had all
       12 full frames truncated and all 12 short frames received, and the
       frame after the overflow was received whole.
   * - Other power tests
     - pass
     - With every port disabled, and with every port enabled and idle, the
       buffer enable was high in 18 and the register file in 51 of 180,000
       cycles (``disabled_ports_sleep``)
   * - ``guard_side_hold``, ``guard_accept_idle``
     - pass
     - Where P2 fits (slack 0.07 and 0.67 ns on ports 0 and 2 in
       ``guard_side_hold``, 0.73 and 0.33 ns in ``guard_accept_idle``) every
       start is offered in its decision cycle. On ports 1 and 3, where P2
       fits in no cycle, it is offered only after its window has ended.
   * - ``guard_side_hold_short``
     - pass
     - P1, E2 and P2 are offered in their decision cycles on both ports. P2
       needs 977.53 ns of a 979 ns window at 10G port 0 and 1,295.00 ns of a
       1,296 ns window at 1G port 2, with ``Uc`` 1 ns short.
   * - ``guard_offer_cycle``
     - pass
     - Every start is offered in its decision cycle, with ``t + L_max``
       4.67 to 5.87 ns after the opening
   * - ``guard_fit_margin``
     - pass
     - Every start of both parts is offered in its decision cycle on all
       four ports. The hold rise leaves 1.13 to 1.33 ns to spare on ports 0
       and 2 and 2.93 to 3.33 ns on ports 1 and 3.
   * - ``guard_hold_resume``
     - pass
     - The longest idle wire with hold low while a class 0 frame waits is
       1,208.6 ns against a bound of 1,411.7 ns. All 230 frames are
       delivered with no queue or descriptor drop, and the closest express
       end lies 1,552.2 ns before its close.
   * - ``guard_hold_resume_xg``
     - pass
     - The longest idle wire is 402.8 ns against a bound of 518.1 ns. All
       2,015 frames are delivered with no drop, and the closest express end
       lies 22,956.2 ns before its close.
   * - ``guard_hold_load_xg``
     - pass
     - The longest idle wire is 38.4 ns against a bound of 518.1 ns. All
       2,543 frames are delivered with ``DROP_QUEUE`` and ``DROP_DESC`` at
       0, and the closest express end lies 655.9 ns before its close.
   * - ``guard_express_order``
     - pass
     - The guard model passes the express frame at 27 of the 46 decisions,
       and it is offered at all 27. The closest express end lies 26.3 ns
       before its close, the least lead of an express first beat over a
       preemptable one is 8.0 ns, and all 92 frames are delivered.
   * - ``release_step_second``
     - pass
     - With steps of +1 s, +2 s, -1 s and +2 s less 3 µs from 1 to 4 cycles
       after the offer, the first beat left 49.8 to 73.0 ns after the
       decision cycle in all 32 judged presentations, within 405.9 ns at 10G
       and 410.7 ns at 1G. Steps in or before the offer cycle are not judged.
   * - ``rx_reset_pulse_count``
     - pass
     - A frame cut by a receive reset pulse was counted in TRUNCATED 334 to
       474 ns after the pulse at 10G and 1,566 to 1,766 ns after it at 1G.
       None of the 6 counts waited for the next frame.
   * - Stream table tests
     - pass
     - ``stream_capacity`` refused one key in each of its three groups and
       found all 174 placed keys, ``stream_move_offsets`` sent 242 frames
       around 242 moves, ``stream_move_traffic`` made 233 moves during
       traffic, and the first command after each reset of
       ``stream_reset_cmd`` was done within 73 cycles of the release.
       ``stream_rate`` forwarded 38.710 Mpps with 376 table writes in its
       window.
   * - ``realign_after_commit_0``, ``realign_after_commit_1``
     - pass
     - The realignment was seen 90 and 87 core cycles after the commit ended
       on port 0 (bound 100), and 90 cycles in both rounds on port 1 (bound
       200). STATUS then showed the entry that the model gives in all four
       rounds.
   * - Other schedule and port tests
     - pass
     - In ``step_second_silent`` LPI covers all of the run from the
       realignment to its wake on ports 0 and 3.
