Phosgenite-TSN interface specification
======================================

Phosgenite-TSN (``pgt_switch``) is an eight-port store-and-forward switch core
for time-sensitive Ethernet. Ports 0 and 1 run at 10 Gb/s with 64-bit MAC
clients, and ports 2 to 7 run at 1 Gb/s with 8-bit MAC clients. Frames are
stored in a shared buffer of 1 Mbit, forwarded by a hashed address table or by
a stream table, and sent on an express or a preemptable transmit client under
per-port gate schedules. Talker streams get IEEE 802.1CB sequence numbers and
are split over both backbone planes, and received streams pass through vector
sequence recovery. The core runs from one 600 MHz clock, and every port has its
own receive and transmit clocks.

This document describes everything you can observe at the ports and the
registers. It is written so that you can build a transaction-level reference
model of the block from it without reading the RTL. Times are in nanoseconds on
the PTP timescale unless a unit is given. ``Tc`` is the core clock period
(5/3 ns), and ``Tp`` is the period of a port clock (6.4 ns at 10G, 8 ns at 1G).

Top-level ports
---------------

Per-port buses are flat vectors. The 10G signal ``xg_*[i]`` belongs to port
``i`` and the 1G signal ``ge_*[j]`` to port ``j + 2``. A bus of width ``W`` per
port carries index ``i`` at bits ``[i*W +: W]``.

===================================  =====  ==========  =======  ===========================================
Port                                 Dir    Width       Clock    Function
===================================  =====  ==========  =======  ===========================================
``clk``                              in     1           core     Core and APB clock, 600 MHz
``rst_n``                            in     1           core     Core reset, active low
``test_en``                          in     1           static   Scan mode, forces every clock gate open.
                                                                 Tie to 0 in functional use.
``strap``                            in     2           static   Instance strap
``psel`` ... ``pprot``               in     APB4        core     APB4 slave inputs, 16-bit byte address,
                                                                 32-bit data. ``pprot`` is ignored.
``prdata``, ``pready``, ``pslverr``  out    APB4        core     APB4 slave outputs
``irq``                              out    1           core     Interrupt, active high level
``ptp_time``                         in     80          core     Time from the time-sync unit
``ptp_step``                         in     1           core     Strobe on a discontinuity of ``ptp_time``
``xg_rx_clk``, ``xg_rx_rst_n``       in     2           rx       Receive clock and reset, ports 0 and 1
``xg_rx_valid``, ``_data``,          in     2, 128,     rx       64-bit receive clients
``_keep``, ``_last``, ``_error``            16, 2, 2
``xg_tx_clk``, ``xg_tx_rst_n``       in     2           tx       Transmit clock and reset, ports 0 and 1
``xg_tx_e_valid``, ``_data``,        out    2, 128,     tx       64-bit express transmit clients
``_keep``, ``_last``, ``_error``            16, 2, 2
``xg_tx_e_ready``                    in     2           tx       Express client ready
``xg_tx_p_*``                        out    as above    tx       64-bit preemptable transmit clients
                                     in                          (``xg_tx_p_ready`` is an input)
``xg_tx_hold``, ``xg_tx_lpi_req``    out    2           tx       Hold and low-power-idle requests
``xg_tx_preempt_active``             in     2           tx       Preemption is active on the link
``ge_rx_clk``, ``ge_rx_rst_n``       in     6           rx       Receive clock and reset, ports 2 to 7
``ge_rx_valid``, ``_data``,          in     6, 48,      rx       8-bit receive clients
``_last``, ``_error``                       6, 6
``ge_tx_clk``, ``ge_tx_rst_n``       in     6           tx       Transmit clock and reset, ports 2 to 7
``ge_tx_e_*``, ``ge_tx_p_*``         out    6, 48,      tx       8-bit express and preemptable transmit
                                     in     6, 6, 6              clients (valid, data, last, error out,
                                                                 ready in)
``ge_tx_hold``, ``ge_tx_lpi_req``    out    6           tx       As for the 10G ports
``ge_tx_preempt_active``             in     6           tx       As for the 10G ports
``port_clk_en``                      out    8           core     Port ``p`` may have its clocks running
``bank_sleep``                       out    8           core     Buffer bank ``b`` is in light sleep
``slice_clk_en``                     out    21          core     Slice clock enables, for observation
===================================  =====  ==========  =======  ===========================================

Clocks
------

All clocks are asynchronous to each other. The block makes no assumption about
their phase, and every crossing goes through a synchronizer or a gray-coded
FIFO inside it.

================================  ===========  ====================================
Clock                             Frequency    Use
================================  ===========  ====================================
``clk``                           600 MHz      Core logic, APB, time input
``xg_rx_clk``, ``xg_tx_clk``      156.25 MHz   One 8-byte beat per cycle, 10 Gb/s
``ge_rx_clk``, ``ge_tx_clk``      125 MHz      One byte per cycle, 1 Gb/s
================================  ===========  ====================================

The time-accuracy figures below hold for port clocks within ±500 ppm of their
nominal frequency. A port whose ``port_clk_en`` bit is low may have its receive
and transmit clocks stopped. When the bit rises, both clocks must run for 16
port cycles before the port can receive a frame.

Port timing
~~~~~~~~~~~

Every port is timed against the clock of its row in the port table, and the
static ports (``test_en``, ``strap``) against ``clk``. Times are in
picoseconds from the rising edge of that clock at the block's boundary. An
input must be stable from the time in the "Input settles" column until the
next edge, and must not change for the "Input holds" time after an edge. An
output is stable from the "Output settles" time until the next edge, and keeps
its previous value for the "Output holds" time after an edge. The release of
each reset follows the input figures of its own clock. The figures hold with every input but the
clocks and resets driven by a ``BUFx2_ASAP7_75t_R`` cell, and every output
loaded with 3.9 fF.

=================================  ======  =======  ======  =======  ======
Clock                              Period  Input    Input   Output   Output
                                           settles  holds   settles  holds
=================================  ======  =======  ======  =======  ======
``clk``                            1667    500      50      1167     50
``xg_rx_clk``, ``xg_tx_clk``       6400    1920     50      4480     50
``ge_rx_clk``, ``ge_tx_clk``       8000    2400     50      5600     50
=================================  ======  =======  ======  =======  ======

Resets
------

Each clock domain has its own active-low reset. A reset may be asserted at
any moment. Its release follows the input figures of its own clock. The core
reset covers the core and the APB slave. Each port has a receive reset and a
transmit reset that cover that port's client logic in that domain. A reset of
one domain is carried to the other side of each bridge as a level, so the two
sides of a crossing never disagree. The general rule is that no port accepts a
transfer while the logic behind it is in reset. A receive client has no
backpressure, so there "accepts" means that a frame is kept. A frame whose
first beat arrives while its receive side, the core or the port's enable is
down is dropped whole.

Core reset
~~~~~~~~~~

A core reset clears the buffer, the queues, both tables, the FRER state and
counters, and every register to its reset value. After it, all ports are
disabled (``PORT_ENABLE`` = 0), no gate list is operating, and every 802.1CB
stream is in TakeAny with sequence number 0 to generate. The list RAM of the
gate scheduler is not cleared, so you must write every entry of a list before
you commit it.

While the core is in reset, the receive side of every port drops incoming
frames, and none is counted. The transmit side of every port sees an abort
level. A frame in progress on a transmit client ends at once with the error
flag (see `Frames cut short`_), ``hold`` and ``lpi_req`` go low, and nothing is
presented until the core is out of reset.

In the first core cycle after ``rst_n`` rises, the APB slave samples the strap
and holds ``pready`` low. An access whose access phase falls in that cycle
therefore completes one cycle later, with the same result it would have had
without the wait. The address table, the stream table and the FRER state RAM are
cleared in the background after reset, in at most 600 core cycles. A command issued during the
clear stays busy until the clear has ended. Everything else can be used at once.

Port receive reset
~~~~~~~~~~~~~~~~~~

A port receive reset is seen by the core side of that port as a level. The
frame in progress on the core side ends with status TRUNCATED, which returns
its cells and counts it in TRUNCATED. Lookup responses to requests issued
before the reset are discarded. Beats received while the reset is asserted are
ignored.

Frames that the port side took, whole or in part, before the reset and that are
still in the receive FIFO, or still on their way into it, are not lost. The
core side keeps reading the FIFO during the reset, discards each such frame and
counts it once in TRUNCATED. If the reset ends before the FIFO is empty, the
frames left in it are handled normally. A whole frame is received, and a
partial one is cut and counted in TRUNCATED when the next frame starts.

A frame whose first beat arrives in the first port cycle after the reset ends,
or later, is received normally. If ``valid`` is high in that first cycle and was
also high in the last cycle of the reset, the beat belongs to a frame that is
still running. Its tail is discarded up to its last beat.

A frame that a receive reset cuts is counted once in TRUNCATED, however short
the reset, with the one exception given last. A frame whose first beat arrived
before the reset is counted for the part taken before the reset, and its tail
after the reset is not counted again. This holds whether the core side had
started the frame or found only its first entries in the FIFO, and also for a
frame dropped whole at its first beat for lack of room. A frame whose first beat
arrived while the reset was asserted and which is still running when the reset
ends is counted once for its tail. A frame that starts and ends within the reset
is not counted. Marks of frames dropped whole that still wait for a free entry
when the reset starts are lost, so those frames are not counted.

Port transmit reset
~~~~~~~~~~~~~~~~~~~

While a port transmit reset is asserted, that port drives ``valid``, ``hold``
and ``lpi_req`` low on both clients. A frame cut this way ends without a last
beat, and the MAC, which shares the reset, discards it. The core side aborts
the frames in progress on both paths of the port and completes their buffer
accounting, so no cell is lost. Those frames are not sent again and are not
counted. Frames still queued for the port stay queued, and no new replica is
queued for it while the reset lasts (the commit treats the port as disabled).

From the first port cycle after the reset ends, the clients transfer normally.
The next queued frame appears once it has been read and preloaded, within
``L_max`` of the reset ending.

Port enable
~~~~~~~~~~~

``PORT_ENABLE[p]`` = 0 holds both bridges of port ``p`` in reset, lowers
``port_clk_en[p]``, removes the port from every commit mask, and flushes its
queues (frames removed and their references released, not counted). A frame in
progress on a transmit client ends with the error flag, as at a core reset,
before ``port_clk_en[p]`` falls. ``port_clk_en[p]`` stays high until that
error beat has transferred, however long the MAC holds ``ready`` low. A frame
in progress on the receive side ends as TRUNCATED. A disabled port holds no buffer cell. Its receive bridge returns
the cell it keeps in reserve for its next frame within 512 core cycles of the
write that disables the port, without a count, and takes a new one only when
the port is enabled again.

When ``PORT_ENABLE[p]`` is set, ``port_clk_en[p]`` rises in the next core cycle.
A frame whose first beat arrives 16 port cycles or more after the enabling
write is received. A frame that starts earlier is either received whole or
dropped whole without a count.

Strap
-----

The two-bit ``strap`` input tells an instance which place it takes in the
redundant backbone. It is sampled in the first core cycle after core reset,
is readable in ``ID[1:0]``, and selects the reset values of ``PORT_ROLE`` and
``NONSTREAM_MASK``. Changes of the strap after that have no effect.

=====  =========  =============  ============================================
Value  Instance   ``PORT_ROLE``  ``NONSTREAM_MASK(p)``
=====  =========  =============  ============================================
0      plane A    0xFF           0xFF for every port
1      plane B    0xFF           0xFF for every port
2      zone       0x03           0xFC for port 1, 0xFD for every other port
3      reserved   0x03           as for the zone strap
=====  =========  =============  ============================================

At the zone instance, port 0 faces plane A and port 1 faces plane B. The
reset masks confine non-stream traffic to plane A, so a flooded frame cannot
circle through both planes and the zone instances at either end.

MAC client interfaces
---------------------

Each port has one receive client and two transmit clients, express and
preemptable, all in the port's own clock domains. A client frame contains the
bytes from the destination address to the end of the payload. The MAC strips
the preamble and FCS on receive and adds them on transmit. Byte ``k`` of a
64-bit beat sits at ``data[8k+7:8k]``, so the first byte of a frame on the wire
is in bits ``[7:0]`` of its first beat.

Receive clients
~~~~~~~~~~~~~~~

==============  ========================================================================
Signal          Meaning
==============  ========================================================================
``rx_valid``    A beat is present. There is no ready, so every beat with ``valid``
                high is taken.
``rx_data``     Eight bytes (10G) or one byte (1G)
``rx_keep``     10G only. Bytes present in the beat, contiguous from bit 0. All ones
                on every beat except the last, and at least bit 0 on the last.
``rx_last``     Last beat of the frame
``rx_error``    Sampled with ``rx_last`` only. High marks the frame as received with
                an error (bad FCS, PHY error).
==============  ========================================================================

A frame starts with the first beat that has ``valid`` high after a last beat,
after a reset, or after the port was enabled (a frame already running when a
receive reset ends is treated under `Port receive reset`_). The beats of one frame must come
in consecutive cycles, and ``valid`` must be low for at least one cycle between
frames. The receive side stamps the frame with the port time of its first beat.

Receive FIFO
~~~~~~~~~~~~

Each port crosses its frames into the core through a FIFO of entries. A frame
takes one header entry (its start time) and one entry for every 16 bytes of
the frame, the last one partly filled.

=========  =======  ===================  ==========================================
Port       Entries  Data entries before  Core stall that fills it at line rate
                    a cut
=========  =======  ===================  ==========================================
10G (0-1)  32       31 (496 bytes)       about 400 ns (230 core cycles at 600 MHz)
1G (2-7)   4        3 (48 bytes)         about 380 ns (230 core cycles at 600 MHz)
=========  =======  ===================  ==========================================

The port side counts the entries still waiting for the core, including the
ones it has not yet written, and applies these rules:

* A frame is taken only if its first beat finds at least two free entries
  and no frame dropped earlier is still waiting for its mark. Otherwise it is
  dropped whole, and a mark (a header entry flagged truncated) is written for
  it as soon as one entry is free.
* A full word that does not end the frame is written only if one entry stays
  free behind it. Otherwise the frame is cut, the rest of its beats are
  ignored, and a closing entry flagged truncated is written in the free entry.
* The last word of a taken frame always finds an entry.

Every frame that is cut or dropped this way is discarded, returns its cells,
is counted once in TRUNCATED at its ingress port, and sets ``IRQ_STATUS[12]``.
It is not counted in RX_FRAMES or RX_OCTETS. Up to 255 frames dropped whole
can wait for their marks. A frame whose first beat arrives while the port is
disabled is dropped without a count, as stated under `Port enable`_.

Because the port side sees the core's reads a few port cycles late, a test
cannot predict which frame is cut. It can check that every frame sent during
an overflow is either received or counted once in TRUNCATED, and that the
next frame after the FIFO has emptied is received whole.

The core side takes one entry per core cycle and writes at most one word of each
port every three core cycles. At 600 MHz it empties the FIFO faster than any
port fills it, so the FIFO fills only while the core side stalls for the time
given in the table. The core side of a port stalls when four (10G) or two (1G)
of its frames wait for commit, when four of its lookups are unanswered, when its
next cell waits for a bank wake, or while the buffer write port is busy. The
design is sized so that none of these lasts that long at 600 MHz. The longest is
a bank wake of up to 255 cycles (``BANK_TIMING[7:0]``), and the port requests
its next cell when it takes the current one, which hides about 55 cycles of it
at 10G and all of it at 1G.

The FIFO does fill when the core clock runs below three times the rate at
which a port delivers words. A 10G port that receives long frames back to back delivers a
word every 12.8 ns, so any core clock below 234 MHz fills its FIFO. At
100 MHz, for example, a 10G port that receives 1,518-byte frames with one idle
cycle between them has its first frame cut after about 60 words. A 1G port
fills its FIFO only below about 23 MHz. Note that the other timing figures of
this specification hold only at 600 MHz.

Transmit clients
~~~~~~~~~~~~~~~~

The express client (``tx_e_*``) and the preemptable client (``tx_p_*``) have the
same signals. A beat transfers when ``valid`` and ``ready`` are both high. Once
``valid`` is high, it stays high and the payload stays unchanged until the beat
transfers. Within a frame, ``valid`` is high in every cycle from the first beat
to the last, so the MAC never sees a gap. ``keep`` (10G) follows the receive
rules. ``error`` is high only on a last beat and tells the MAC to end the frame
with a bad FCS.

=============================  ====  ========================================================
Signal                         Dir   Meaning
=============================  ====  ========================================================
``tx_e_valid`` ... ``_error``  out   Express frame beats
``tx_e_ready``                 in    The MAC merge sublayer takes the express beat
``tx_p_valid`` ... ``_error``  out   Preemptable frame beats
``tx_p_ready``                 in    The MAC merge sublayer takes the preemptable beat. It
                                     stays low while a preemptable frame is paused.
``tx_hold``                    out   Level. While high, the MAC merge sublayer must not start
                                     or resume a preemptable frame, and it preempts one in
                                     progress at the next point IEEE 802.3br allows.
``tx_lpi_req``                 out   Level. While high, the MAC asks the PHY for low-power
                                     idle. It rises only when both clients are idle.
``tx_preempt_active``          in    Level. Preemption has been verified and is active on
                                     the link. It is synchronized into the core and used by
                                     the guard band.
=============================  ====  ========================================================

Both clients of a port can have a frame in progress at once. The MAC merge
sublayer decides the order on the wire. When preemption is not active, it sends
whole frames and gives an express frame the wire at the next frame boundary.

Frame start and the transmit FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each transmit client has its own FIFO of 16-byte words and its own FIFO of
frame descriptors, sized for the port's rate:

=========  ==========  ===========  ===========
Port       Words       Descriptors  Preload P
=========  ==========  ===========  ===========
10G (0-1)  16          8            12
1G (2-7)   4           4            2
=========  ==========  ===========  ===========

The core reads a word for a client only while that client's FIFO has room for
it, so a FIFO never overflows. A frame is presented on its client only after
its first ``P`` data words have reached the port side, or the whole frame if it
is shorter. This preload covers the worst read wait in the core, so a started
frame never runs dry. A frame started for a gate opening is in addition held
until the opening (see `Gate scheduler`_). A preemptable frame is held until
every express frame of its port whose start was taken before its own has
presented its first beat, and is presented one port cycle later at the
earliest (see `Guard bands`_). The opening is compared with the
port's follower in full, seconds included, so a time step of any size, a
multiple of two seconds among them, lets a held frame go at once when its
opening has passed or lies more than 4,096 ns ahead.

Should the FIFO of a frame in progress run dry anyway, the port presents a beat
with ``last`` and ``error`` high in place of the missing one, counts
TX_UNDERRUN, and discards the rest of that frame when it arrives.

Frames cut short
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cause
     - What the transmit client shows
   * - Core reset, port disabled
     - The beat already presented, if any, transfers as usual. The next beat
       has ``last`` and ``error`` high, with data and ``keep`` of no meaning
       (``keep`` is not zero). After it, ``valid`` stays low until the core is
       out of reset and the port enabled.
   * - FIFO underrun
     - A beat with ``last`` and ``error`` high in place of the missing one.
       Counted in TX_UNDERRUN.
   * - Port transmit reset
     - ``valid`` falls at once, with no last beat. The MAC is in the same
       reset.

Frames cut short are not counted in TX_EXPRESS or TX_PREEMPT, which count only
frames whose last beat transferred without the error flag. Such a frame is
counted exactly once, also when a port transmit reset or a disable of the port
follows its last beat at once. A core reset clears the counters, and a count
still on its way when it starts is lost with them.

Time
----

The time-sync unit supplies ``ptp_time`` in the core clock domain. Bits
``[79:32]`` hold seconds and bits ``[31:0]`` nanoseconds, from 0 to 999,999,999.
The value advances with real time every core cycle. When it jumps (a step
forward or backward, or any change other than normal advance), ``ptp_step`` is
high for one core cycle, in the cycle in which the new value first appears. The
block uses the time for ingress and egress stamps and for the gate schedules.

Port time followers
~~~~~~~~~~~~~~~~~~~

Each port domain keeps its own copy of the time. The core sends a snapshot of
``ptp_time`` to every follower through a handshake 256 core cycles after the
previous one, at once after ``ptp_step``, and once after a reset of either side
of the follower. When ``port_clk_en`` of the port rises, the first snapshot
taken after the rise is sent as soon as the handshake is free. The core sends no
other, so two snapshots less than 128 core cycles apart always have a step, a
reset or a low ``port_clk_en`` in the 256 core cycles before the second. The
follower loads the snapshot plus a fixed compensation for the crossing, and then
adds the nominal port period every port cycle (6.4 ns at 10G, carrying the
fraction internally, and 8 ns at 1G).

The error of a follower has four parts. The handshake is sampled by the port
clock, so its latency varies by one port cycle, and the compensation is set to
the middle of that range (±Tp/2). The reference time itself changes only at
core edges (Tc). Between snapshots the follower drifts by at most 500 ppm of
about 450 ns (0.3 ns), which the table rounds up to 0.9 ns. At 10G the nanosecond field is truncated (1 ns). The bound
is therefore:

====  ========  =========  ==================  =====
Port  Crossing  Reference  Drift and rounding  Bound
====  ========  =========  ==================  =====
10G   3.2 ns    1.7 ns     1.9 ns              7 ns
1G    4.0 ns    1.7 ns     0.9 ns              7 ns
====  ========  =========  ==================  =====

At every port clock edge at which the follower holds a time, that time differs
from ``ptp_time`` at that instant by no more than 7 ns. After a time step, the
follower meets the bound again within 6 port cycles plus 4 core cycles of the
strobe. Stamps taken in a domain whose follower holds no time read 0.

The follower holds no time after a reset of either side until a new snapshot
has loaded, and none while ``port_clk_en`` of the port is low, because the
port clocks may then be stopped and the follower does not advance without
them. After the rise of ``port_clk_en`` it holds no time until the first
snapshot taken after the rise has loaded, so a snapshot that waited through a
stop is never used. The new snapshot loads within 37 core cycles plus 4 port
cycles of the later release of the core reset and the port's reset of that
domain, and within 12 port cycles of the rise of ``port_clk_en``, whichever
ends later. With the clocks running from the rise, that is before the port can
receive a frame.

Timestamps
~~~~~~~~~~

The ingress stamp of a frame is the receive follower's time at the frame's
first beat. The egress stamp is the transmit follower's time at the transfer of
the frame's first beat on its client. Both are reported in the egress timestamp
records (see `Egress timestamp records`_).

Frame formats
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Rule
   * - Length
     - Client bytes, FCS excluded. 60 to 1,524 bytes on receive (1,518
       bytes plus an R-tag).
   * - Runt
     - A received frame shorter than 60 bytes. Discarded, counted in RUNT.
   * - Oversize
     - A received frame longer than 1,524 bytes. Discarded, counted in
       OVERSIZE.
   * - VLAN tag
     - TPID 0x8100 in bytes 12 and 13, then the TCI (PCP in bits 15:13,
       DEI in bit 12, VID in bits 11:0). No other TPID is recognized.
   * - R-tag
     - EtherType 0xF1C1, 16 reserved bits, then the 16-bit sequence number,
       all in network byte order. Recognized only right after the VLAN tag
       (bytes 16 to 21) or, in an untagged frame, right after the source
       address (bytes 12 to 17).
   * - VID
     - From the VLAN tag. An untagged frame, or one with VID 0, takes the
       port's PVID (``PORT_CFG(p)[11:0]``).
   * - Traffic class
     - The PCP of the VLAN tag, or the port's default PCP for an untagged
       frame. Class 7 has the highest priority.

The block never adds, removes or changes a VLAN tag. The only edit it makes to
a frame is the insertion or removal of an R-tag at a transmit port, described
under `Frame replication and elimination`_. The transmitted frame can thus be 6
bytes longer or shorter than the received one. An insertion can make it up to
1,530 bytes long, and a removal can make it shorter than 60 bytes, in which
case the MAC pads it.

When a received frame has more than one fault, it is counted once, in the
first of these that applies: TRUNCATED, NO_CELL, RX_ERROR, OVERSIZE, RUNT.

Header word
~~~~~~~~~~~

The buffer keeps one 128-bit header word with every stored frame, in front of
its data. It is not visible at any port, but the transmit side reads it before
the frame's first data word, and that extra read is part of the latency
derivation below. The fields are listed so that a model of the read traffic can
count it.

=======  ==========================================================================
Bits     Field
=======  ==========================================================================
79:0     Ingress stamp
90:80    Received length in bytes
106:91   Sequence number: the generated one, or else the one of the frame's R-tag
107      A sequence number was generated for the frame
108      The frame data holds an R-tag
109      The frame data holds a VLAN tag
110      Stream table hit
118:111  Stream handle
121:119  Ingress port
124:122  Traffic class
127:125  Zero
=======  ==========================================================================

Forwarding
----------

Every received frame, whatever its length, is looked up at header time to
find its destination ports. A good frame is also used at its end to learn its source address. Both
use a four-way set-associative address table of 512 sets (2,048 entries) and,
for the destination, a stream table of 512 ways in 128 sets of four, which
hold any 256 keys placed by the rule below.

Address table entries
~~~~~~~~~~~~~~~~~~~~~

=========  ====  ======================================================================
Field      Bits  Meaning
=========  ====  ======================================================================
MAC        48    Address. Bit 47 is the first bit of the first byte on the wire, and
                 bit 40 is the group (I/G) bit.
VID        12    VLAN of the entry
Port mask  8     Destination ports
Valid      1     Entry in use
Static     1     Written by software. Never learned over, moved or aged.
Age        1     Set by learning, cleared by the aging scan
=========  ====  ======================================================================

Set index
~~~~~~~~~

The key is ``K = {VID[11:0], MAC[47:0]}``, 60 bits with the VID in ``K[59:48]``.
The set index is bits ``[8:0]`` of a CRC-32 register after the 60 key bits are
shifted in, MSB first (bit 59 down to bit 0). The register starts at
0xFFFFFFFF, uses polynomial 0x04C11DB7, and has neither reflection nor final
XOR. One step for key bit ``k`` is::

    fb  = crc[31] ^ k
    crc = {crc[30:0], 1'b0} ^ (fb ? 32'h04C11DB7 : 32'h0)

For example, VID 1 and MAC 00:11:22:33:44:55 give ``K`` = 0x001_001122334455.
The register ends at 0xAAF936F0, so the entry lives in set 240 (0x0F0).

Destination lookup
~~~~~~~~~~~~~~~~~~

The destination address (DA) and the frame's VID are looked up in both tables
at once.

#. Stream table. A valid entry with equal DA and VID in either candidate set
   of the key hits (see `Stream table`_). On a hit, the destination mask is
   that entry's egress mask, and the frame belongs to the entry's stream
   handle. The non-stream mask does not apply.
#. Address table, when no stream entry matched. A valid way whose key equals
   ``{VID, DA}`` gives its port mask. If none does, whether the DA is unicast,
   broadcast or multicast, the frame is flooded with the mask 0xFF.
#. A unicast hit whose port mask is exactly the ingress port is filtered. The
   mask becomes 0, and FILTERED is counted at the ingress port.
#. The mask of every non-stream frame is ANDed with
   ``NONSTREAM_MASK(ingress)``. A flood is counted in FLOODED at the ingress
   port.

The lookup does not remove the ingress port or disabled ports from the mask.
That happens at the commit. FLOODED and FILTERED count lookups, so a frame that
is discarded later (bad status, FRER, no port left) is still counted. Filtered
frames are also counted in DROP_NO_PORT at their commit.

Learning
~~~~~~~~

A frame learns when its receive status is good, ``CTRL[0]`` and the ingress
port's ``PORT_CFG(p)[24]`` are set, and its source address (SA) is not a group
address. Frames that FRER discards later, or that find no queue, still learn.
The learn reads the set of ``{VID, SA}`` and writes it back in one atomic step:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Set contents
     - Action
   * - Key in a static way
     - Nothing
   * - Key in a non-static way
     - That way gets port mask ``1 << p`` and age 1. This is a refresh when
       the mask already was ``1 << p``, and a station move otherwise.
   * - Key absent, a way invalid
     - The lowest-numbered invalid way gets the key, mask ``1 << p``, valid 1,
       static 0, age 1
   * - Key absent, all ways valid
     - Nothing written. LEARN_FAIL is incremented and ``IRQ_STATUS[8]`` set.

Hardware never writes one key into two ways of a set.

Aging
~~~~~

While ``CTRL[1]`` is set and ``AGE_PERIOD`` is not zero, the aging scan visits
one set every ``AGE_PERIOD`` core cycles, in the order 0 to 511 and then again
from 0. A visit clears the age bit of every valid non-static way that has it
set, and invalidates every valid non-static way whose age bit was already
clear. A non-static entry that is not refreshed therefore disappears between
one and two full scans (512 to 1,024 periods) after its last learn. Visits have
the lowest priority and can be late behind lookups and learns, but none is lost.

Stream table
~~~~~~~~~~~~

A stream entry holds a valid bit, a DA, a VID, an 8-bit egress mask and an
8-bit stream handle. Several entries may share a handle, and the handle selects
the FRER state of the frame. A stream entry's egress mask is how a talker
stream is sent to both backbone ports.

Each key
``K = {VID[11:0], DA[47:0]}`` has two candidate sets, ``SA(K)`` and ``SB(K)``,
and an entry is found only in one of them. Both are bits ``[6:0]`` of a CRC-32
register after the 60 key bits are shifted in as for the address table (see
`Set index`_), starting at 0xFFFFFFFF with no reflection or final XOR:

======  ==========  ========================================
Set     Polynomial  Example, VID 1 and DA 00:11:22:33:44:55
======  ==========  ========================================
SA      0x04C11DB7  register 0xAAF936F0, set 112 (0x70)
SB      0x1EDC6F41  register 0xB9502E8B, set 11 (0x0B)
======  ==========  ========================================

The two sets of a key may be equal. A lookup reads set ``SA`` and then set
``SB`` in consecutive core cycles, with no table write between the two reads,
and compares all eight ways. When several valid ways hold the key, the lowest
way of ``SA`` wins, then the lowest way of ``SB``.

Software places every entry. It writes a key into a free way of either
candidate set, and when both are full it makes room by moving another entry to
that entry's other candidate set (bucketed cuckoo placement). A set of keys can
be placed exactly when, for every ``k`` from 1 to 128, no ``k`` sets are the
only candidates of more than ``4k`` keys. Any 256 keys fit unless they break
that rule. To move an entry, write it to its new location first and then clear
the old way. A lookup started at any time during a move then finds the key,
and the two copies must carry the same data while both exist.

Table access from software
~~~~~~~~~~~~~~~~~~~~~~~~~~

Software reaches the address table through ``ATBL_CMD`` and ``ATBL_DATA0..2``
and the stream table through ``STBL_CMD`` and ``STBL_DATA0..2`` (field layout
under `Register map`_). A command starts when ``*_CMD`` is written with a
nonzero operation. ``*_CMD[31]`` reads 1 until it completes. Writing a command
register while its command is busy completes with PSLVERR and has no effect,
and writes to its data registers in that time are ignored.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Operation
     - Effect
   * - Read (1)
     - The entry at the given set and way is loaded into the data registers.
       ``*_CMD[30]`` then reads 0.
   * - Write (2)
     - The data registers are written to the given set and way. Software
       must compute the set itself. In the address table it must not write a
       key that is present in another way of the same set, and in the stream
       table it must write a key only to one of its candidate sets.
       ``*_CMD[30]`` keeps its value.
   * - Find (3)
     - The set is computed from the MAC and VID in the first two data
       registers. On a hit, ``*_CMD[30]`` reads 1, the set and way fields
       give the way found, and the data registers hold the entry. On a miss,
       bit 30 reads 0, the way field reads 0 and the data registers read 0.
       The set field then gives the key's set in the address table and
       ``SA`` in the stream table. A stream table find also loads
       ``STBL_FIND`` with both candidate sets and their invalid ways, on a
       hit or a miss, so that software can place the key without reading
       the sets.

Each command is one atomic operation on one set or entry, ordered with the
hardware operations by the order in which they enter the lookup pipeline.
Between an APB command and a lookup, learn or aging visit of the same set the
order is free, and each sees the other's result entirely or not at all. A
stream table write takes effect for lookups that start after the write
completes. A lookup in flight sees the old or the new entry, never a mix, and
it sees both of its candidate sets as they were at one instant. A stream table
find reads both sets in the same way.

Buffer and drops
----------------

The buffer holds 8,192 words of 128 bits (1 Mbit) in eight banks. It is
allocated in cells of 128 bytes, 1,024 cells in all, and a stored frame takes
``ceil((length + 16) / 128)`` cells, at most 13. A frame is queued once per
destination port, as a replica. Replicas share the stored frame and take one of
2,048 descriptors each, which a replica returns to ``FREE_DESC`` when its frame
is started or flushed. The receive bridge of every enabled port keeps one free
cell in reserve for its next frame, and a disabled port keeps none (see
`Port enable`_). ``FREE_CELLS`` therefore reads 1,024 less the number of enabled
ports when the switch is idle, 1,016 with all ports enabled. Each port has eight
queues, one per traffic class (queue ``q = port * 8 + class``). Frames leave a
queue in the order they were committed to it. Frames from one ingress port to
one queue keep their arrival order. Frames of different ingress ports are
committed in the order of their last beats when those beats are at least 60
core cycles (100 ns) apart and no cell request of either frame waits for a
waking bank (see `Buffer bank sleep`_). Closer than that, their order is free.

Commit
~~~~~~

When a frame has been fully received and stored, it is committed. Commits from
the eight ports pass one at a time, in round-robin order, through FRER and then
into the buffer. For a good frame that FRER passes, the commit does this:

#. The destination mask is reduced: ``mask = lookup mask & ~(1 << ingress) &
   PORT_ENABLE``, less every port whose transmit side is in reset.
#. For each port left in the mask, in port order 0 to 7, the replica for queue
   ``(port, class)`` is dropped if the queue's cells plus the frame's cells
   exceed ``QUEUE_THRESHOLD(q)`` (counted in DROP_QUEUE at that egress port),
   where a frame counts in its queue's cells from its commit until its last
   word has been read for transmission, so a frame in progress still counts,
   or if no descriptor is left for it (counted in DROP_DESC at that egress
   port). Either drop sets ``IRQ_STATUS[11]``.
#. The remaining replicas are queued. One replica dropped has no effect on the
   other replicas of the same frame.
#. If no replica is queued, the frame's cells are freed. When the reduced mask
   was already empty, DROP_NO_PORT is counted at the ingress port.

A frame with a bad status (receive error, runt, oversize, truncated, no cell)
or discarded by FRER is freed without being queued. The cells of every stored
frame are returned to the free pool when its last replica has been sent,
aborted or flushed.

Drop rules
~~~~~~~~~~

=======================================  ===================================  ===================
Case                                     Action                               Counted in
=======================================  ===================================  ===================
Error flag on the last beat              Frame discarded                      RX_ERROR, ingress
Shorter than 60 bytes                    Frame discarded                      RUNT, ingress
Longer than 1,524 bytes                  Frame discarded                      OVERSIZE, ingress
Receive FIFO full, receive reset         Rest of frame dropped, frame         TRUNCATED, ingress
                                         discarded
No free cell for the next 128 bytes      Rest of frame dropped, cells         NO_CELL, ingress
                                         returned
Queue over threshold                     That replica dropped                 DROP_QUEUE, egress
No descriptor left                       That replica dropped                 DROP_DESC, egress
No port left in the mask                 Frame freed                          DROP_NO_PORT,
                                                                              ingress
Recovery discard, rogue or untagged      Frame freed                          FRER counters
Frame wholly inside a receive reset, or  Frame dropped                        Nowhere
received while the port is disabled
Transmit FIFO underrun                   Frame ended with the error flag      TX_UNDERRUN, egress
=======================================  ===================================  ===================

Each of RX_ERROR, RUNT, OVERSIZE, TRUNCATED and NO_CELL also sets
``IRQ_STATUS[12]``. RX_FRAMES and RX_OCTETS count every frame that was received
with a good status, including those that are later discarded or find no queue.

Frame replication and elimination
---------------------------------

The FRER unit sits on the commit path and works per stream handle. It has a
configuration (``FRER_CFG``), a generation sequence number, a recovery state
and nine counters per handle. Commits with a bad status bypass it entirely. They
take no sequence number, do not touch the recovery state, and are not counted
in any FRER counter. A good frame that did not hit the stream table also
passes through untouched.

For a good frame with handle ``h`` and configuration ``cfg = FRER_CFG(h)``:

#. If ``cfg.generate`` is set and the frame carries no R-tag, it takes the
   number ``gen[h]``, and ``gen[h]`` advances by one modulo 65,536. Recovery
   is not applied to it.
#. Otherwise, if ``cfg.recover`` is set, the frame goes through recovery. A
   frame with an R-tag is counted in TAGGED and judged by the algorithm below.
   A frame without one is counted in UNTAGGED and discarded.
#. Otherwise the frame passes unchanged.

A generated number is taken before the buffer decides on the replicas, so it is
used even if every replica is dropped later.

R-tag edits by port role
~~~~~~~~~~~~~~~~~~~~~~~~

The R-tag is edited by the transmit side of each egress port according to
``PORT_ROLE``. Both replicas of a talker frame sent to the two backbone ports
therefore carry the same number.

==========================  ==================================  ======================
Frame as stored             Backbone port (role 1)              Edge port (role 0)
==========================  ==================================  ======================
Carries an R-tag            Kept unchanged                      Removed
No R-tag, number generated  R-tag inserted with that number     Sent without R-tag
No R-tag, no number         Unchanged                           Unchanged
==========================  ==================================  ======================

An inserted R-tag goes right after the VLAN tag, or right after the source
address in an untagged frame, with the reserved field 0.

Vector recovery
~~~~~~~~~~~~~~~

Recovery follows the VectorRecoveryAlgorithm of IEEE 802.1CB-2017, clause
7.4.3.4, over a 16-bit sequence space. The history length is ``H =
FRER_CFG[12:8] + 1`` (1 to 32). The state of a handle is ``take_any``,
``recov_seq`` (16 bits), ``history`` (``H`` bits, bit ``k`` for number
``recov_seq - k``) and ``remaining`` (ticks). After core reset every handle has
``take_any`` = 1, ``recov_seq`` = 0xFFFF, ``history`` = 0 and ``remaining`` = 0.
For a frame with R-tag number ``seq``::

    TAGGED += 1
    d = (seq - recov_seq) mod 65536
    if d >= 32768: d = d - 65536
    if take_any:
        take_any = 0; recov_seq = seq; history = 1
        remaining = cfg.timeout; PASSED += 1; pass
    elif d >= H or d <= -H:
        ROGUE += 1; discard
    elif d <= 0:
        if history[-d] == 1:
            DISCARDED += 1; discard
        else:
            history[-d] = 1; OUT_OF_ORDER += 1
            remaining = cfg.timeout; PASSED += 1; pass
    else:
        if d != 1: OUT_OF_ORDER += 1
        LOST += number of zeros in history[H-1 : H-d]
        history = ((history << d) | 1) & ((1 << H) - 1)
        recov_seq = seq
        remaining = cfg.timeout; PASSED += 1; pass

The first frame in TakeAny therefore passes whatever its number and counts in
PASSED alone. Every tagged frame counts in exactly one of PASSED, DISCARDED and
ROGUE, so TAGGED equals their sum modulo 2^32. Only a pass changes the state.
Note that a rogue frame does not re-arm the timer and does not move the
window. Once ``H - 1`` consecutive numbers are lost on both planes, every later
frame is rogue until the reset timeout expires.

Between two resets, once number ``n`` has been passed, no frame numbered ``n``
passes again until ``recov_seq`` has advanced at least ``2^16 - H + 1`` numbers
past ``n``.

LOST counts empty history positions, not numbers known to be missing. The
history starts empty after a reset, so the positions behind the first passed
frame count as lost when they leave the window, even if those numbers were
passed before the reset. This adds up to ``H - 1`` to LOST per reset.

Recovery reset and timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~

A tick is ``FRER_TICK`` core cycles (600,000, or 1 ms, after reset). After a
write to ``FRER_TICK``, the next tick comes at most the new number of core
cycles later. ``FRER_TICK`` is never below 512 unless it is 0, which stops
the ticks. A write of 1 to 511 stores 512 and reads back as 512, because a
shorter tick could come before the scan of the previous one has ended. On
every tick a background scan visits all 256 handles. For a
handle with ``cfg.recover`` set, ``take_any`` = 0 and ``cfg.timeout`` not zero,
it decrements ``remaining``, and when ``remaining`` reaches 0 it performs a
recovery reset::

    take_any = 1; recov_seq = 0xFFFF; history = 0; RESETS += 1

A stream with timeout ``T`` ticks is therefore reset between ``T - 1`` and
``T`` ticks after the last frame it passed. A stream in TakeAny is not counted
down, so an idle stream is reset once and not again. A timeout of 0 disables
the reset. Software can force a reset with ``FRER_CMD`` operation 3, which also
counts in RESETS. A configuration write that keeps ``H`` leaves the state as
it is. One that changes ``H`` resets recovery as above (``take_any``,
``recov_seq`` and ``history``) without counting in RESETS, because a longer
window would otherwise take back numbers that have already left the old one.

``take_any`` is a stored bit. A model must not derive it from ``recov_seq``,
because 0xFFFF is also a valid number of a stream in step. The 16-bit wrap
needs no special handling at a reset. The first frame after the reset starts
the new window, and numbers up to ``H - 1`` behind it pass even if they were
passed before the reset.

Recovery configuration limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For recovery to deliver each number once and in its true order, you must
configure every recovered stream within these limits, where ``T`` is its reset
timeout and ``t`` the tick period:

* ``(T - 1) * t`` must be longer than the largest difference in delay between
  the two planes. Otherwise a replica can arrive after the timeout reset that
  followed the pass of its twin, and it passes a second time. A reset by
  command can always cause this.
* The talker must send fewer than 32,767 numbers in ``T * t``. Verdicts follow
  the true order only while every replica arrives within that many numbers of
  ``recov_seq``. Beyond it the distance aliases, and a new number can pass out
  of order into the history position of an old one.
* ``H`` must be at least 2. With ``H`` = 1 every new number after the first
  pass is rogue.

A timeout of 0 falls outside the second limit. After ``H - 1`` consecutive
losses such a stream stays rogue until software resets it.

Latent error detection
~~~~~~~~~~~~~~~~~~~~~~

Every ``FRER_LATENT[15:0]`` ticks (0 disables it), the scan tests every handle
with ``cfg.recover`` set. With two planes, a healthy stream discards about as
many frames as it passes::

    diff = (PASSED - DISCARDED) - base      (32-bit, taken as signed)
    if abs(diff) > FRER_LATENT[31:16]:
        LATENT += 1; IRQ_STATUS[9] = 1
    base = PASSED - DISCARDED

``base`` is 0 after core reset and is kept per handle.

FRER counters
~~~~~~~~~~~~~

The counters are 32 bits wide, wrap, and are cleared only by core reset. They
are read through ``FRER_CMD`` with operation 1 and the counter select in bits
19:16.

======  ============  =========================================================
Select  Name          Counts
======  ============  =========================================================
0       PASSED        Frames passed by recovery
1       DISCARDED     Duplicates discarded
2       OUT_OF_ORDER  Passes behind ``recov_seq`` or more than one number ahead
3       ROGUE         Frames outside the window, discarded
4       LOST          Empty history positions pushed out of the window
5       TAGGED        Frames that reached recovery with an R-tag
6       UNTAGGED      Frames that reached recovery without an R-tag, discarded
7       RESETS        Recovery resets, by timeout or by command
8       LATENT        Latent errors detected
======  ============  =========================================================

A select from 9 to 15 reads 0.

FRER ordering
~~~~~~~~~~~~~

Commits are handled in the order they leave the commit arbiter, and each one
sees the state left by the one before, even for back-to-back commits of one
stream. The two replicas of a frame arriving on both planes are therefore
judged in commit order. When their last beats arrive within 100 ns of each
other, that order is free, and a model must accept either replica as the one
that passes. A software command on a handle is likewise atomic, in a free
order against commits.

The timeout scan shares the state with the commits, and the two are applied
one at a time in the order in which they reach FRER. A commit has priority, so
a scan visit waits for a core cycle with no commit. A commit that comes first
re-arms the timer, and the visit counts down from the new value. A commit that
comes after a visit that reset its stream finds TakeAny and passes. The cycle
of a visit within its tick is not specified, so for a frame that arrives as
its stream times out, a model must accept both outcomes.

Recovery decides before the buffer checks the queues, and its state is not
rolled back when the buffer drops the frame. If the replica that passes is
then dropped at a full queue, its twin is discarded as a duplicate and the
number is lost at that port. When no replica of the passed frame fits, the
number is lost at every port.

Egress selection
----------------

Each port maps every traffic class to its express or its preemptable path
(``PORT_CFG(p)[23:16]``, bit ``c`` set for preemptable). Each path sends one
frame at a time. When a path is free, the selector starts the highest class on
that path whose gate is open, whose queue is not empty and whose head frame
passes the guard band. A class that fails the guard band blocks nothing below
it. The started frame is read out of the buffer, and the path stays busy until
its last word has been read.

Start latency
~~~~~~~~~~~~~

The start latency of a frame is the time from the core cycle in which it becomes
eligible to the cycle in which its first beat is presented on its client. Its
parts are:

=======================================================  ===========  ===========
Step                                                     Shortest     Longest
=======================================================  ===========  ===========
Selection                                                3 Tc         3 Tc
Wait for the buffer to take the start                    0 Tc         2 Tc
Dequeue                                                  2 Tc         2 Tc
Read grants of the header word and ``P`` data words      (1 + P) Tc   218 Tc
RAM read                                                 3 Tc         3 Tc
Edit and FIFO write                                      2 Tc         2 Tc
FIFO crossing to the client                              2 Tp         3 Tp
=======================================================  ===========  ===========

The buffer's read port grants one word per core cycle, in this order of
priority:

#. the header word and first data word of a newly started express frame,
#. words for paths with a frame in progress whose transmit FIFO is below its
   low mark of ``P`` words, including the rest of a start's preload,
#. other express words,
#. all other words, in round-robin order.

A read loses its cycle only when the write port writes the same bank in that
cycle and wins. The longest grant time comes from all eight ports starting an
express frame at one gate edge while every port also drains a frame on its
other path. In a window of ``N`` cycles the read port must then grant 16 first
reads (header and first data word of eight starts), 28 further preload words
(11 per 10G start, 1 per 1G start), and the words of the draining paths at
line rate (at most 0.339 per cycle for two 10G and six 1G ports). It loses at
most one cycle per data write at line rate (again 0.339 per cycle), 8 cycles to
words already queued in the receive bridges, and 18 cycles to header writes
(six per 10G port and one per 1G port in the window). ``N`` must satisfy
``N >= 44 + 0.339 N + 0.339 N + 26``, so ``N`` = 218.

The preload ``P`` is chosen from the worst wait of a single word at priority
2. Ahead of it are 16 first reads and one word of each of 15 other paths. With
the same kinds of loss (12 header writes in the shorter window), that wait is
at most 79 cycles (132 ns). A 10G client uses 10.3 words and a 1G client 1.1
words in that time, so ``P`` = 12 at 10G and 2 at 1G cover it.

====  ============================  ============================
Port  ``L_min``                     ``L_max``
====  ============================  ============================
10G   23 Tc + 2 Tp = 51.1 ns        232 Tc + 3 Tp = 405.9 ns
1G    13 Tc + 2 Tp = 37.7 ns        232 Tc + 3 Tp = 410.7 ns
====  ============================  ============================

The buffer takes each start in the core cycle in which the selector offers it,
so no offer waits and none is withdrawn. The 2 Tc of the longest column are an
allowance that ``L_max`` keeps. An offer made while the port is disabled or
its transmit side is in reset is not taken, and its frame stays queued.
``L_max`` rounds the sum of the longest column (230 Tc) up to 232 Tc. A frame shorter than ``P`` data words is presented as
soon as it is complete, so its shortest latency is correspondingly less. The
scheduler evaluates gate openings ``L_max`` early, and the guard band assumes
``L_max``.

Guard bands
~~~~~~~~~~~

All times in this section are on the PTP timescale as seen by the core at the
decision time ``t``, the core cycle in which the selector offers the start.
Because ``L_max`` includes the wait for the buffer to take the offer, the rules
below hold for a start taken up to 2 Tc after ``t``. For a frame ``f`` at a
port with byte time ``bt`` (0.8 ns at 10G, 8 ns at 1G), the egress length
``Le`` is the received length plus 6 if an R-tag is inserted, or minus 6 if
one is removed. Its wire time, which includes preamble, FCS and the minimum
inter-frame gap, is::

    D(f) = (max(Le, 60) + 24) * bt

IEEE 802.3br lets a preemptable frame be cut only where the fragment sent
so far and the rest are both at least 64 bytes long, each with its CRC or
mCRC. When preemption is active, a preemptable frame on the wire can therefore
hold back an express frame by at most 123 bytes of wire time,
``Np = 123 * bt``. The edge tolerance is ``G = 2
Tp``. The scheduler gives, per class ``c``, the time ``Uc`` until its gate
closes and the time ``Uh`` until hold next rises (see `Gate scheduler`_), in
whole nanoseconds that saturate at the largest value of their field. The
selector takes a saturated value, an unlimited one included, as that many
nanoseconds. The largest value must exceed ``L_max + D + G`` for the longest
frame at 1G (12,858.7 ns), so that a frame held back by a saturated value still
passes in time to start as soon as the wire is free. The selector keeps two
projections per port:

* ``Ex``, the projected end of the last express frame started.
* ``Pp``, the projected end of the preemptable frames started.
  ``Rp(t) = max(Pp - t, 0)`` is the preemptable wire time still unsent.
  While hold is low, an express start adds its wire time to a ``Pp`` that
  lies in the future, because the MAC may send the express frame first. When
  preemption is active it also adds ``Nc = 24 * bt``, the mCRC, inter-frame
  gap and fragment preamble by which a cut lengthens the preemptable frame it
  cuts. While hold is high, ``Rp`` stands still (``Pp`` moves with ``t``),
  because a paused frame keeps its unsent rest, and an express start leaves
  ``Pp`` as it is, because the rest waits for the fall of hold in any case.
  When hold falls with ``Rp > 0``, the rest resumes only after the express
  frames started before the fall, so ``Pp`` becomes ``Ex + Rp`` where ``Ex``
  lies in the future.
* For each preemptable frame ``f`` it starts, the limit ``K(f) = t + min(Uc,
  Uh)`` that ``f`` was admitted against, and its guarded wire time ``g(f)``:
  ``min(D, Np)`` under the relaxed rule and ``D`` under the whole-frame rule
  (both rules are given below). The guarded part of ``f`` is the first
  ``g(f)`` of its wire time. ``A(f)`` is the wire time of ``f`` after its
  guarded part plus the wire time of the preemptable frames started after
  ``f``, and ``Rg(f, t) = max(Rp(t) - A(f), 0)`` is the preemptable wire time
  still unsent up to the end of the guarded part of ``f``. The frame is
  pending from its start until ``Rg(f, t)`` first reaches zero, and a later
  rise of ``Rp`` does not make it pending again. The time that an express
  start or the fall of hold adds to ``Pp`` is not part of any ``A(f)``.

An express frame of class ``c`` passes when::

    Wx = max(t + L_max + min(Rp(t), Np), Ex)   if preemption is active
    Wx = max(t + L_max, Ex, Pp)                 otherwise
    Wk = Wx                                     if preemption is active
    Wk = max(t + L_max, Ex)                     otherwise
    Wx + D + G <= t + Uc
    Wk + D + Rg(f, t) + G <= K(f)               for every pending frame f

It then sets ``Ex = Wx + D``. With preemption, an express frame that reaches
the MAC while the express frame before it is still on the wire follows it
directly, and one that reaches it later waits at most ``min(Rp(t), Np)`` for a
preemptable fragment, so a burst does not add ``Np`` for every frame. The MAC
may send an express frame ahead of the guarded part of a preemptable frame: by
preempting it when preemption is active, and ahead of a preemptable frame that
has not begun when it is not. The last test keeps that from pushing the guarded
part past the close or hold it was admitted against. A limit binds only while
the guarded part of its own frame is unsent, so an express frame that fails
only this test waits at most until the guarded parts of the preemptable frames
started before it have drained. Under the whole-frame rule the guarded part is
the whole frame, so no fragment is paused past a close flagged for that rule,
and none stays paused through the silent run that follows it.

A pending frame ``f`` needs no test of its own while a later pending frame
``f'`` has ``K(f') + A(f') <= K(f) + A(f)``, because ``f`` drains first and
until then the test of ``f'`` is the stricter one. The selector keeps the
limits of the other pending frames, at most ``Qg`` of them (16 at 10G, 8 at
1G). A preemptable start that would leave ``Qg + 1`` limits to keep does not
wait for room. Its frame ``n`` joins the newest kept frame ``m`` instead, and
from then on the two are tested as one::

    Wk + D + Rp(t) - A(m) + G <= K(m)

until the guarded part of ``n`` has drained (``Rp(t) <= A(n)``). A later start
can join the pair in the same way. The joined test is never weaker than the
two it replaces, because ``K(m) + A(m) < K(n) + A(n)`` and ``A(m) >= A(n)``.
It can keep an express frame back for longer than the tests above, by at most
the time until the guarded part of ``n`` drains.

For a frame that waits for an opening, ``t`` is fixed as follows. A gate that
opens at ``O`` counts as open for selection from the first core cycle in which
``ptp_time`` is at or after ``O - L_max``, with ``L_max`` rounded up to whole
nanoseconds (406 ns at 10G, 411 ns at 1G). A frame already at the head of its
queue is offered three core cycles later, after the selection step of the
start latency, and that cycle is its ``t``. Because ``ptp_time`` advances in
whole nanoseconds, ``t + L_max`` then lies between ``O + 4`` ns and ``O + 8``
ns. ``Uc`` and ``Uh`` may fall short of the exact time to the close or the
hold by up to 1 ns, because they are whole nanoseconds taken from the
scheduler's own evaluation. With no other frame projected on the wire, an
express frame therefore passes when its class stays open until
``O + D + G + 9`` ns or later, and never when it closes before
``O + D + G + 4`` ns.

A preemptable frame of class ``c`` can pass only while hold is low. It uses
the relaxed rule when preemption is active and the scheduler does not flag the
class's next close for the whole-frame rule, and the whole-frame rule
otherwise::

    Wp   = max(t + L_max, Ex, Pp)
    relaxed:     Wp + min(D, Np) + G <= t + min(Uc, Uh)
    whole frame: Wp + D + G          <= t + min(Uc, Uh)

It then sets ``Pp = Wp + D``. A preemptable frame is presented on its client
only after every express frame of its port whose start was taken before its
own has been presented, so a preemptable frame admitted behind an express
frame that waits for its opening (``Wp = Ex``) also waits at the client, and
cannot reach the wire first and push that express frame past its close.
Counting a preemptable candidate from ``Pp``
rather than from the unsent part of the frame on the wire is conservative,
because a short preemptable frame released just before it can still be ahead
of it at the MAC. The scheduler flags a close for
the whole-frame rule when it starts a silent run that is long enough for
low-power idle, or when the next hold is not released before such a run, so
that no paused fragment can keep a port awake.

A model checks these invariants at the clients, each within ``G``:

* An express frame occupies the wire (from its preamble to the end of its
  inter-frame gap) only while its class gate is open.
* A preemptable frame is presented on its client only while its class gate is
  open and hold is low. Its guarded part (its first ``min(D, Np)`` of wire
  time under the relaxed rule, the whole frame under the whole-frame rule)
  ends before its class closes and before hold rises, counting the wire time
  of every express frame sent ahead of the end of that part.
* A paused preemptable fragment resumes only after hold falls. This may be in
  another class's window, which is normal preemption.

Gate scheduler
--------------

Each port can run a gate control list of up to 64 entries against
``ptp_time``. While a port's scheduler is disabled (``GATE(p)`` CTRL bit 0 = 0),
or enabled with no list swapped in or armed, all its gates are open, ``Uc`` and
``Uh`` are unlimited, and ``hold`` and ``lpi_req`` stay low. An armed first list
already applies its closes and hold rises after the base time, as for any swap
(see `Commit and swap`_), so ``hold`` rises ``HOLD_ADVANCE`` before the base time
of a first list whose entry 0 is a set-and-hold entry.

List format and schedule
~~~~~~~~~~~~~~~~~~~~~~~~

An entry holds eight gate states (bit ``c`` = 1 opens class ``c``), an
operation and an interval of 32 bits in nanoseconds. The operations are set
gates (0), set and hold (1), and set and release (2). A list runs with a base
time ``B`` (80-bit PTP format), a cycle time ``C``, ``n`` entries, a hold
advance and a wake lead, all in nanoseconds. The cycle time must be less than
2^31 ns (about 2.147 s). The commit takes a larger ``CYCLE`` value as
2^31 - 1 ns, and the register still reads back the value written. Cycles start
at ``B + m * C``.
Entry ``k`` starts at the cycle start plus the sum of the intervals before it,
if that offset is less than ``C``. Entries that would start at or after ``C``
are skipped, and the last entry reached lasts until the cycle ends. Every
interval must be at least 512 ns, so that the shared entry fetch keeps ahead of
the ``L_max`` lead. The scheduler's behaviour with a shorter interval is not
defined.

The schedule defines these outputs for a model:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Definition
   * - Gate of class ``c``
     - Open while the entry in force has bit ``c`` set
   * - Silent run
     - A maximal run of consecutive entries with all gates closed, across
       cycle boundaries if the list wraps. When every entry reached is
       silent, the list is one silent run that never ends.
   * - Programmed hold
     - Rises ``HOLD_ADVANCE`` before the start of every set-and-hold entry,
       falls at the start of the next set-and-release entry
   * - Silent hold
     - High from the start to the end of every silent run
   * - ``hold``
     - Programmed hold OR silent hold
   * - ``lpi_req``
     - For every silent run longer than ``WAKE_LEAD + MIN_SLEEP``, from the
       run's start (once both clients are idle) until ``WAKE_LEAD`` before
       the run ends

Because silent hold is kept apart from programmed hold, a list without any
set-and-release entry still releases hold when a silent run ends. Low-power
idle never delays a scheduled frame, because the request falls ``WAKE_LEAD``
before the next open entry. ``WAKE_LEAD`` must cover the PHY's wake time.
``HOLD_ADVANCE`` should cover ``Np`` plus the edge tolerance, so that a
preemptable frame is paused before the express window opens.

Edges at the clients
~~~~~~~~~~~~~~~~~~~~

Openings are evaluated ``L_max`` early in the core. A frame started for an
opening is preloaded and then presented, so that its first beat is first
sampled with ``valid`` high at the port clock edge nearest to the opening time
by the port's follower. Its first beat therefore falls within ``G = 2 Tp`` of
the opening. A frame started under a gate that is already open is presented
once its preload is in. Hold and LPI edges are evaluated early by their own
synchronizer latency and reach the client within ``G`` of the schedule. Closes
are enforced by the guard band.

A port shows one opening at a time. When a swap or the end of a cycle cuts an
entry so that two openings of a port lie less than ``L_max`` apart, the later
opening is evaluated only after the nearer one has passed, so a frame for it
can start up to ``L_max`` less that gap after its opening.

A frame that waits for its opening does not keep ``lpi_req`` low. Every other
frame of the port keeps ``lpi_req`` low from the core cycle in which it is
started until its last beat has transferred, so ``lpi_req`` rises later than
the schedule when such a frame is still in flight at the start of a silent
run.

Commit and swap
~~~~~~~~~~~~~~~

Software writes the admin list of a port with ``GATE(p)`` INDEX, ENTRY and
INTERVAL. The list length, base time, cycle, hold advance and wake lead are
taken from their registers, and ``MIN_SLEEP`` from its register, at the commit.
Writing CTRL bit 1 commits the admin list:

#. CTRL bit 1 reads 1 while the scheduler annotates the list. It stores with
   each entry the time to the end of its silent
   run, to the next hold rise and, per class, to the next close, so that
   nothing has to look ahead at run time. Sums saturate, so a run or a hold
   distance that ends 2^32 ns or more after its entry starts reads as never.
   CTRL bit 1 falls within 4,000 core cycles (6.7 µs) of the commit write, even
   when all eight ports commit at once while every port runs entries of the
   minimum interval.
#. The commit lead ``Lc`` is 8,000 ns. When the port's ``lpi_req`` is high at
   the commit write, the operating list's ``WAKE_LEAD`` is added to it. With
   ``tw`` the PTP time of the commit write, a base time earlier than
   ``tw + Lc`` is treated as past. It is moved forward by whole cycles to the
   first cycle start at or after ``tw + Lc``. A base time at or after
   ``tw + Lc`` is kept.
#. CTRL bit 2 (swap armed) reads 1 until the swap. At the base time, entry 0
   of the new list starts and the operating bank flips (``GATE(p)`` STATUS
   bit 8). No gate closes because of the swap itself. ``IRQ_STATUS[10]`` is
   set.

While a swap is armed, every close, hold rise, silent run length and wake after
the base time is taken from the new list, starting from entry 0 at the base
time. A frame started before the swap therefore fits the new list's closes, and
the new list's first close or silent run is respected across the swap. A hold
raised by the old list falls at the new list's first set-and-release entry or
silent-run end. A silent run of the old list that continues across the base time
into a silent entry 0 of the new list has its wake after the base time, so its
wake lead and its LPI threshold (wake lead plus ``MIN_SLEEP``) are the new
list's. A silent run that ends at the base time keeps the old list's values.

A silent run that has already started when the swap is armed is judged again
on its new length. If new entry 0 opens a gate, the run ends at the base time.
Otherwise it continues by the silent run of new entry 0. A run so shortened
that it is no longer longer than ``WAKE_LEAD + MIN_SLEEP`` drops ``lpi_req`` at
once, and a longer one drops it ``WAKE_LEAD`` before the base time. When new
entry 0 is a set-and-hold entry, ``hold`` rises ``HOLD_ADVANCE`` before the
base time, or when the swap is armed if that is later, even while the old
list's entry, or the open state before a first list, is still in force.

After the swap, the admin bank holds the previous operating
list, so you must write every entry again before the next commit. While CTRL
bit 1 or bit 2 reads 1, a write to INTERVAL stores nothing in the list, and a
further commit is ignored. Clearing CTRL bit 0 stops the list and cancels an armed
swap or a realignment. All gates open and CTRL bit 3 reads 0 from the same core
cycle.

Time steps
~~~~~~~~~~

After ``ptp_step`` every port with an operating list is realigned. Its position
in the cycle, ``(now - B) mod C``, is recomputed by one shared serial unit, one
port after another from port 0. While a port is realigning (CTRL bit 3 reads
1), all its gates are closed and its ``lpi_req`` is low, ``hold`` keeps its
value, and frames already started finish. Port ``p`` completes its realignment
within ``100 * (p + 1)`` core cycles of the strobe or, for a port whose commit
was running at the strobe, of the end of the commit. Without a commit all ports
are therefore realigned within 1.33 µs, whatever the list length. Then gates, hold and LPI take the
values the schedule has at the new time.

Edges that a step jumps over are not replayed, and edges that time passes
again after a backward step happen again. A frame already held for an opening
is presented when the port's follower reaches the opening time, or at once if
that time has passed or lies more than 4,096 ns ahead. A held frame goes by
the time that its follower shows, also in the cycles around a step. It is
judged on the time before the step until the follower loads the stepped time,
and on the new time from then on. A frame that is due at once by the new time
is presented within 4 port cycles of that load. The guard band is checked only
for frames started after realignment ends.

An armed swap is checked again after a step, with ``tw`` replaced by the PTP
time just after the step and ``Lc`` as at the commit (including the wake lead
when ``lpi_req`` is high at the step). If its base time is earlier than that
time plus ``Lc``, whether it has passed or not, the swap happens at the
realignment, and the position in the new list is ``(now - B) mod C``, taken as
a residue from 0 to ``C - 1``. Otherwise the swap stays armed for its base
time. A swap therefore never waits for a time that a backward step has moved
away, and never starts late. A step during a commit is applied after the
commit, and the port is then realigned like the others, with the same check
of its base time.

Power
-----

Buffer bank sleep
~~~~~~~~~~~~~~~~~

Each of the eight buffer banks (128 cells each) has a light-sleep output,
``bank_sleep[b]``. A bank is usable once it is awake and its wake lead
(``BANK_TIMING[7:0]`` core cycles) has passed. ``BANK_STATUS`` shows both. At
core reset all banks are awake and usable.

* Allocation takes a cell from the lowest-numbered usable bank that has one.
* When the free cells in awake banks fall below the low mark
  (``BANK_MARKS[10:0]``), the lowest-numbered sleeping bank is woken. Its
  cells count as awake at once, so one bank is woken at a time.
* A cell request waits, rather than failing, while a waking bank will have
  free cells. It fails (NO_CELL) only when no usable or waking bank has one.
* An awake bank whose 128 cells are all free goes to sleep when the free cells
  in awake banks would still be at or above the high mark
  (``BANK_MARKS[26:16]``) without it, and that has held for the hold-off
  (``BANK_TIMING[23:16]`` core cycles). Of several such banks, the
  highest-numbered sleeps first. An allocation from the bank restarts its
  hold-off.
* A bank that holds an allocated cell never sleeps. The cell that a receive
  bridge keeps in reserve counts, but a disabled port keeps none, so a bank
  is never kept awake for a port that is not in use.

The high mark must be at least the low mark. With the reset marks (64 and 192),
an idle buffer keeps two banks awake, and each further bank that holds a
reserve cell. After reset these are banks 0 and 1.
After traffic they are the banks that emptied last, because an emptied bank
sleeps as soon as the marks allow.

Disabling ports returns their reserve cells one at a time, in an order that is
not specified, within the bound of `Port enable`_. Which banks stay awake once
every cell is free therefore depends on that order, and only their number is
defined. They are among the banks awake before the write, and there are
``ceil(high / 128)`` of them (two at the reset marks), and each further bank
that holds a reserve cell, or every bank that was awake if fewer were.

Slice clock enables
~~~~~~~~~~~~~~~~~~~

The core is divided into slices, each on a gated clock. ``slice_clk_en`` shows
the enables. An enable rises one cycle before its slice has work (a word, a
request, a due event, a scan tick, an APB access) and falls when the work is
done.

=====  ==============================================
Bits   Slice
=====  ==============================================
7:0    Ingress slice of port ``p`` (bit ``p``)
15:8   Egress slice of port ``p`` (bit ``8 + p``)
16     Lookup
17     FRER
18     Buffer
19     Gate scheduler
20     Register file
=====  ==============================================

The always-on logic is limited to the enable logic, the synchronizers, the time
snapshot sender and one comparator that holds the earliest next gate event of
all ports, less a fixed lead, and wakes the scheduler slice. ``test_en`` forces
every enable high.

Egress timestamp records
------------------------

When the first beat of a frame transfers on either transmit client of port
``p``, a record is queued for that port. It holds the egress stamp (80 bits),
the nanoseconds field of the ingress stamp, the class and the path. Each port
holds up to 7 records (four in the crossing, one per path waiting for it, and
one in the register file), six when every record comes from one path. A record that finds them full is dropped, and the
older records are kept. Bit 0 of ``ETS(p)`` STATUS, and ``IRQ_STATUS[p]``, are high
while a record is waiting. DATA0 to DATA3 show the oldest
record, and reading DATA3 removes it. Reading DATA3 with no record waiting
returns 0 and removes nothing. A push and a pop in the same cycle both take
effect. Records are queued in the order of their first beats, and when the
first beats of both paths transfer in the same port cycle the express record
comes first. A disable or a transmit reset of the port clears the records that
have not reached the register file.

Register map
------------

The registers sit on an APB4 slave with a 16-bit byte address and 32-bit
data. Every register is 32 bits wide and word aligned. Reserved bits read 0 and
ignore writes. Reset values apply at core reset. An access completes with
PSLVERR and has no effect when its address is not word aligned or not in the
map, when it is a write with ``pstrb`` other than 0xF, or when it writes a
command register whose command is busy. A read that fails returns 0. A write to
a read-only register is ignored without an error. ``pready`` is high in every
access phase except in the first core cycle after reset.

Global registers
~~~~~~~~~~~~~~~~

======  ================  ======  ============  =========================================
Offset  Register          Access  Reset         Fields
======  ================  ======  ============  =========================================
0x000   ID                RO      0x5047_01xx   [31:16] 0x5047, [15:8] version 0x01,
                                                [1:0] strap as sampled
0x004   CTRL              RW      0x0000_0003   [0] learning enable, [1] aging enable
0x008   PORT_ENABLE       RW      0x0000_0000   [7:0] port enable
0x00C   PORT_ROLE         RW      strap         [7:0] 1 = backbone port, 0 = edge port
0x010   IRQ_STATUS        RO/W1C  0x0000_0000   [7:0] timestamp records waiting at port
                                                ``p`` (RO), [8] learn fail, [9] latent
                                                error, [10] list swapped, [11] frame
                                                dropped in the buffer, [12] receive
                                                frame error ([12:8] write 1 to clear)
0x014   IRQ_ENABLE        RW      0x0000_0000   [12:0] enables for IRQ_STATUS
0x018   AGE_PERIOD        RW      0x0001_0000   [23:0] core cycles between set visits,
                                                0 stops the scan
0x01C   LEARN_FAIL        RO      0x0000_0000   [31:0] learns dropped for a full set
0x020   BANK_MARKS        RW      0x00C0_0040   [10:0] low mark, [26:16] high mark
                                                (free cells in awake banks)
0x024   BANK_TIMING       RW      0x0040_0010   [7:0] wake lead, [23:16] sleep hold-off
                                                (core cycles)
0x028   BANK_STATUS       RO      0x0000_FF00   [7:0] ``bank_sleep``, [15:8] bank usable
0x02C   FRER_TICK         RW      0x0009_27C0   [23:0] core cycles per tick, 0 or
                                                at least 512
0x030   FRER_LATENT       RW      0x0010_03E8   [15:0] test period in ticks,
                                                [31:16] difference threshold
0x034   FREE_CELLS        RO      0x0000_0400   [10:0] free cells, not counting
                                                the cells the receive bridges
                                                hold in reserve
0x038   FREE_DESC         RO      0x0000_0800   [11:0] free descriptors
0x03C   MIN_SLEEP         RW      0x0000_2710   [23:0] minimum LPI sleep in ns
======  ================  ======  ============  =========================================

``IRQ_STATUS[11]`` is set by DROP_QUEUE, DROP_DESC and DROP_NO_PORT. A write of
1 to a sticky bit in the cycle in which its event recurs leaves it set. ``irq``
is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

Port and queue registers
~~~~~~~~~~~~~~~~~~~~~~~~

================  ====================  ======  ============  ==============================
Offset            Register              Access  Reset         Fields
================  ====================  ======  ============  ==============================
0x040 + 4p        PORT_CFG(p)           RW      0x0100_0001   [11:0] PVID, [14:12] default
                                                              PCP, [23:16] class path map
                                                              (bit ``c`` = 1: preemptable),
                                                              [24] learning enable
0x060 + 4p        NONSTREAM_MASK(p)     RW      strap         [7:0] egress ports allowed for
                                                              non-stream frames received on
                                                              port ``p``
0x100 + 4q        QUEUE_THRESHOLD(q)    RW      0x0000_0100   [10:0] cell limit of queue
                                                              ``q = port * 8 + class``
================  ====================  ======  ============  ==============================

Table and FRER access
~~~~~~~~~~~~~~~~~~~~~

======  ==========  ======  =====  ==================================================
Offset  Register    Access  Reset  Fields
======  ==========  ======  =====  ==================================================
0x200   ATBL_CMD    RW      0      Write: [8:0] set, [17:16] way, [25:24] operation
                                   (1 read, 2 write, 3 find). Read: [31] busy, [30]
                                   hit, [25:24] last operation, [17:16] and [8:0]
                                   way and set of the result
0x204   ATBL_DATA0  RW      0      [31:0] MAC[31:0]
0x208   ATBL_DATA1  RW      0      [15:0] MAC[47:32], [27:16] VID
0x20C   ATBL_DATA2  RW      0      [7:0] port mask, [8] valid, [9] static, [10] age
0x220   STBL_CMD    RW      0      Write: [6:0] set, [17:16] way, [25:24] operation
                                   (1 read, 2 write, 3 find). Read: [31] busy, [30]
                                   hit, [25:24] last operation, [17:16] and [6:0]
                                   way and set of the result
0x224   STBL_DATA0  RW      0      [31:0] MAC[31:0]
0x228   STBL_DATA1  RW      0      [15:0] MAC[47:32], [27:16] VID, [31] valid
0x22C   STBL_DATA2  RW      0      [7:0] egress mask, [15:8] stream handle
0x230   STBL_FIND   RO      0      Loaded by a find: [6:0] SA, [11:8] invalid ways
                                   of SA, [22:16] SB, [27:24] invalid ways of SB
0x240   FRER_CMD    RW      0      [7:0] stream handle, [19:16] counter select,
                                   [25:24] operation (1 read, 2 write configuration,
                                   3 reset recovery), [31] busy (read)
0x244   FRER_CFG    RW      0      [0] sequence generation, [1] recovery, [12:8]
                                   history length minus 1, [31:16] reset timeout
                                   in ticks
0x248   FRER_STATE  RO      0      [15:0] next generated number, [31:16] recovery
                                   number
0x24C   FRER_COUNT  RO      0      Counter chosen by the counter select
======  ==========  ======  =====  ==================================================

A FRER read (operation 1) loads FRER_CFG, FRER_STATE and FRER_COUNT with the
handle's values at the moment the command runs. A write (operation 2) stores
FRER_CFG as the handle's configuration. A command with operation 0 does nothing.

Egress timestamp registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The block of port ``p`` starts at ``0x800 + 0x20 * p``. Offsets 0x14 to 0x1C of
each block are not mapped.

======  ======  ======  ===========================================================
Offset  Name    Access  Fields
======  ======  ======  ===========================================================
+0x00   STATUS  RO      [0] a record is waiting
+0x04   DATA0   RO      [31:0] egress nanoseconds
+0x08   DATA1   RO      [31:0] egress seconds [31:0]
+0x0C   DATA2   RO      [15:0] egress seconds [47:32], [18:16] class, [19] path
                        (1 = preemptable)
+0x10   DATA3   RO      [31:0] ingress nanoseconds. Reading it removes the record.
======  ======  ======  ===========================================================

Gate registers
~~~~~~~~~~~~~~

The block of port ``p`` starts at ``0xC00 + 0x40 * p`` and resets to 0. Offsets
0x30 to 0x3C of each block are not mapped. ENTRY and INTERVAL read back the
values last written, and the list itself cannot be read.

======  =============  ======  ======================================================
Offset  Name           Access  Fields
======  =============  ======  ======================================================
+0x00   CTRL           RW      [0] enable, [1] commit (write 1, reads 1 while
                               pending), [2] swap armed (RO), [3] realigning (RO)
+0x04   BASE_NS        RW      [31:0] base time, nanoseconds
+0x08   BASE_SEC_LO    RW      [31:0] base time, seconds [31:0]
+0x0C   BASE_SEC_HI    RW      [15:0] base time, seconds [47:32]
+0x10   CYCLE          RW      [31:0] cycle time in ns, used as at most
                               2^31 - 1
+0x14   LENGTH         RW      [6:0] number of entries, 1 to 64
+0x18   HOLD_ADVANCE   RW      [31:0] hold advance in ns
+0x1C   WAKE_LEAD      RW      [31:0] LPI wake lead in ns
+0x20   INDEX          RW      [5:0] admin entry written next
+0x24   ENTRY          RW      [7:0] gate states, [9:8] operation (0 set, 1 set and
                               hold, 2 set and release)
+0x28   INTERVAL       RW      [31:0] interval in ns. A write stores ENTRY and
                               INTERVAL into admin entry INDEX, and INDEX then
                               advances by one, wrapping from 63 to 0.
+0x2C   STATUS         RO      [5:0] current entry, [8] operating bank, [9] LPI
                               requested, [10] hold
======  =============  ======  ======================================================

Port counters
~~~~~~~~~~~~~

Counter ``k`` of port ``p`` is at ``0x1000 + 0x40 * p + 4 * k`` for ``k`` from 0
to 14. Offset 0x3C of each block is not mapped. Every counter is 32 bits, wraps,
and is cleared only by core reset. A read in the cycle of an increment returns
the value before or after it, and no increment is lost.

==  ============  ====================================================================
k   Name          Counts
==  ============  ====================================================================
0   RX_FRAMES     Frames received with a good status
1   RX_OCTETS     Client bytes of those frames
2   RX_ERROR      Frames with the error flag on their last beat
3   RUNT          Frames shorter than 60 bytes
4   OVERSIZE      Frames longer than 1,524 bytes
5   TRUNCATED     Frames cut by a full receive FIFO or a receive reset, and tails
6   NO_CELL       Frames cut for lack of a free cell
7   TX_EXPRESS    Frames sent on the express client without the error flag
8   TX_PREEMPT    Frames sent on the preemptable client without the error flag
9   DROP_QUEUE    Replicas for this port dropped at the queue threshold
10  DROP_DESC     Replicas for this port dropped for lack of a descriptor
11  TX_UNDERRUN   Frames ended by a transmit FIFO underrun
12  FLOODED       Destination lookups of this ingress port that flooded
13  FILTERED      Destination lookups of this ingress port that were filtered
14  DROP_NO_PORT  Good frames of this ingress port left with no destination
==  ============  ====================================================================

Where requests meet
-------------------

This table gives the outcome wherever two requests can meet on one address or
resource. Where it says the order is free, a model must accept either order.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - APB table command and a lookup, learn or aging visit on one set
     - Each is atomic. The order is free.
   * - Two learns of one set
     - Atomic, in commit order. The second sees the first, so a key that two
       ports learn at once ends in one way with the later port's mask.
   * - Aging visit and learn of one entry
     - Atomic, order free. A refresh before the visit leaves the entry valid
       with age 0. A visit that invalidates it first makes the learn insert
       it again.
   * - Stream table write and a lookup
     - The lookup sees the old or the new entry whole, and both of its sets
       as at one instant
   * - Stream table move (write the new way, then clear the old) and a
       lookup of the moved key
     - The lookup hits, whenever it starts
   * - Two commits of one stream
     - Handled in commit order, the second seeing the state the first left
       (see `FRER ordering`_)
   * - Commit and timeout scan on one handle
     - Applied one at a time in the order in which they reach FRER, with the
       commit first in a cycle that has both (see `FRER ordering`_)
   * - APB FRER command and a commit on one handle
     - Atomic, order free
   * - Enqueue and dequeue on one queue in one cycle
     - Both take effect and the counts combine. A frame queued to an empty
       queue becomes visible at the head in the next cycle.
   * - Several releases of one stored frame in successive cycles
     - Every release is counted, and the cells are freed once, after the last
   * - Two cell requests in one cycle
     - Each gets a different cell, in a free order
   * - Port disable or transmit reset and a commit for that port
     - The commit sees the port as enabled or disabled. A replica queued just
       before the disable is flushed.
   * - One replica dropped at a full queue while its twin is queued
     - The twin is sent. The generated number was taken once, so the
       receiving recovery passes the twin and counts nothing lost. The next
       latent error test of that stream sees one pass without a discard.
   * - A 16-bit sequence wrap during a recovery reset
     - The first frame after the reset is passed by TakeAny, whatever its
       number, and starts the new window. The wrap needs no special handling
       (see `Recovery reset and timeout`_).
   * - A frame arriving for a port just entering low-power idle
     - It is queued as usual. Its gate is closed during the silent run, so it
       is not started and does not wake the PHY. It is sent at the first
       opening of its class, which comes at least ``WAKE_LEAD`` after
       ``lpi_req`` falls.
   * - A list swap while frames are in flight
     - Frames already started finish. They were admitted against the new
       list's closes, so none crosses them. Queued frames are judged against
       the new list from the swap on.
   * - A PTP step across a gate edge
     - The port closes its gates while it realigns, then takes the state of
       the new time. The skipped edge is not replayed.
   * - A second commit of a gate list while one is pending or armed
     - Ignored
   * - ``IRQ_STATUS`` write of 1 and a new event on that bit
     - The bit stays set
   * - Timestamp record pushed while DATA3 is read
     - Both take effect
   * - Counter read and increment in one cycle
     - The read returns either value. No increment is lost.

Performance
-----------

The tests measure these figures. Each is a requirement of the block.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Requirement
   * - Lookup rate
     - 38.7 Mpps, the load of minimum-size frames at line rate on all eight
       ports, one frame every 15 core cycles, with a learn per frame and aging
       running. No frame is lost to lookup.
   * - Express latency
     - On a 10G port saturated with preemptable 1,518-byte frames, an express
       frame at the head of its queue when its gate opens reaches the express
       client within 40 Tc + 3 Tp (85.9 ns) of the opening.
   * - Gate edges
     - Every opening edge, hold edge and LPI edge at the clients falls within
       two port cycles of the model's schedule. No express frame crosses a
       closed gate.
   * - Low-power idle
     - On a schedule that leaves a 1G port silent for 70% of its cycle,
       ``lpi_req`` covers at least 90% of every silent run longer than
       ``WAKE_LEAD + MIN_SLEEP``, and never delays a scheduled frame.
   * - Idle clock enables
     - With all ports enabled and idle, gate lists running on every port with
       intervals of 10 µs or more, reset values in the other registers and no
       APB traffic, each ``slice_clk_en`` bit is high in fewer than 5% of core
       cycles.
