Phosgenite-TSN microarchitecture
================================

The switch is store and forward. Every frame is written into the shared buffer
in full before it is committed, and it is read out to its egress ports from
there. All switching runs in the 600 MHz core domain, and each port reaches
the core only through its receive and transmit bridges. Shared widths, the
header word, the commit record and the register map are localparams in
``rtl/include``. RAMs, clock gates and synchronizers are instantiated only
through the wrappers in ``rtl/lib``, and every wrapper has a behavioural model
and a bound checker in ``dv/checkers``.

A frame takes this path:

#. The receive bridge packs client beats into 128-bit words, stamps the start
   of frame and crosses the words into the core through a gray-coded FIFO.
#. The core side parses the tags, sends a destination lookup, takes cells from
   the allocator and writes the words from word 1 of the first cell.
#. After its last word is written, the bridge issues a commit record, and the
   commit arbiter passes commits one at a time to the buffer manager.
#. The buffer manager writes the header word, sets the reference count and
   links one descriptor per replica into its port-class queue.
#. Egress selection starts the head frame of the highest eligible class on a
   free path, and the read engine moves its words to the transmit bridge.
#. The transmit bridge edits the R-tag, crosses the words to the port domain
   and presents them on the express or the preemptable client.

Receive bridge
--------------

The port side packs the MAC client into 128-bit words and sends them to the
core through a gray-coded asynchronous FIFO of 136-bit entries, 32 deep at 10G
and 16 deep at 1G. Each frame opens with a header entry that holds its
start-of-frame time from the port's time follower. A frame is taken only while
the FIFO has room for its header and a closing entry, and a word is written
only if one slot stays free behind it, so a frame cut by a full FIFO always
ends with an entry marked truncated. The depth lets the core side stall for
about 230 core cycles at 10G before a frame is cut.

In the core, a two-entry stage feeds a frame engine that takes one entry per
cycle. It parses word 0 and issues the destination lookup at once, takes the
R-tag sequence number from word 1, and writes data from word 1 of the first
cell through a two-entry write queue. One spare cell, linked to the frame's
latest cell, is always held, so a new cell costs no wait. A finished frame
waits in a four-entry commit queue while the engine goes on with the next one.
It is committed once its last word has been accepted, its lookup response has
arrived and no cell request still names one of its cells. With the lookup
answered, the commit record leaves about 10 core cycles after the last client
beat.

The time follower of each port takes a core time snapshot every 256 core
cycles through a multi-bit handshake, adds a fixed crossing compensation and
advances by the nominal port period in between.

Lookup
------

The lookup unit serves the eight receive bridges through one pipeline that
accepts an operation every cycle. A round-robin arbiter grants one port request
per cycle. A pending address-table command from the register file is issued
ahead of the ports, and an aging visit is issued only in a cycle in which no
port requests. Stage 1 hashes the key {VID, MAC} with an XOR tree equal to bits
[8:0] of the specified CRC. Stage 2 reads the set row (four ways of 71 bits)
from single-port RAM. Stage 3 compares the ways, picks the hit or the lowest
free way and builds the new row of a learn, an aging visit or a software write.
Stage 4 writes the row back and registers the response, which leaves five
cycles after the request was accepted, in request order.

The stream table is held in flops and is matched beside stages 1 to 3: every
entry is compared, then the lowest match in each group of sixteen is found,
then the lowest group. A write-back in stage 4 needs the RAM in the cycle in
which a read issued two cycles later would run, so nothing is issued while a
modify is in stage 2. An operation that reads a set one cycle ahead of its
write-back takes the row from stage 4 instead of the RAM. A frame needs three
RAM cycles (lookup, learn read and learn write) of the fifteen that 38.7 Mpps
leaves. After reset the unit clears the table for 512 cycles with its request
ready low.

Buffer manager
--------------

The buffer keeps 1,024 cells of eight words in eight single-port banks. The
write arbiter takes one word per cycle, round robin, from a one-word holding
register per receive bridge. A header word from the commit pipeline always
takes the write slot and its bank. When a data write and a read meet in one
bank, the side that lost the previous contest there wins. The allocator keeps a
free bitmap and one cell found ahead in every bank, and it answers one request
per cycle from the lowest bank that has a cell. The link RAM is kept twice, once
for the read engine and once for the free walker, so both can follow a chain in
every cycle.

A commit first reduces its mask by the ingress port, disabled ports and
aborting ports. As it leaves that step, every queue is checked against its
threshold in parallel, descriptors go to the passing replicas in port order,
and their cells are reserved. The header word is then written and the count
set, and from the cycle after the header write the replicas are queued one per
cycle. All updates of a reference count go through one read-modify-write
pipeline that forwards from every stage in flight.

The read engine grants one word per cycle to one of 16 contexts in four levels,
round robin within each. The header and first data word of a new express frame
are granted within 16 grants even when all eight ports start together. A path
holding fewer than its preload (12 words at 10G, 2 at 1G) is served within 31
grants. Other words wait only while their own FIFO holds at least the preload.
A grant needs a credit and loses at most two cycles to its bank. The header of
an uncontested start reaches the transmit bridge four cycles after the start is
accepted, and a commit's first replica reaches its queue head five cycles after
the commit.

Egress selection
----------------

Each port has one selector (``pgt_egress_select``) that serves both of its
paths. It recomputes the wire time of every head frame in a four-stage
pipeline from the head length and R-tag flags. Times are held in units of
1/15 ns, in which a core cycle, a 10G byte, a 1G byte and the scheduler's
nanosecond are all whole numbers, so no stage needs more than one add. The
selector projects the end of the last express frame and the end of the
preemptable frames it has started, as the guard-band rules of the
specification describe. ``L_max`` is 232 core cycles plus 3 port cycles
(405.9 ns at 10G, 410.7 ns at 1G). It is selection, dequeue, 218 cycles of
read grants, RAM read and edit (229 cycles), rounded up, plus the FIFO
crossing. Gate times reach the comparators five cycles late, so 5 core cycles
are added to the edge tolerance of two port cycles. The highest passing class
on a free path is offered, express first, and no new offer is made for eight
cycles after a start.

Transmit bridge
---------------

The core side of ``pgt_tx_bridge`` takes the header word of each frame and
applies the R-tag edit of the port role. It shifts the data words by six
bytes around byte 12, or byte 16 behind a VLAN tag. Each path has its own
edit stage, a 16-word FIFO and a small descriptor FIFO, because the words of
the two paths arrive interleaved. A word that is not written returns its
credit at once. A slot freed on the port side returns one through a Gray
count. An insert that adds a word keeps the header's credit for it, so the
buffer never holds more than 16 credits.

The port side presents a frame once 12 words (10G) or 2 words (1G) of it are
in the FIFO, or the whole frame if it is shorter. This preload covers the
longest read wait of 132 ns. Beats leave the FIFO head without an output
register, so the first beat appears 3 core cycles plus 2 to 3 port cycles
after the last preload word is read. If the FIFO runs dry, or the core is
reset or the port disabled in mid-frame, the next beat carries ``last`` and
``error``, and the rest of that frame is discarded.

Register file
-------------

The APB slave registers its read data and error response in the setup phase,
so every access completes in its first access cycle without wait states. The
strap is captured in the first core cycle after reset, and ``pready`` stays low
in that cycle so that no access can see the port-role and non-stream-mask
values before they are loaded. Table and FRER commands run as one-cycle
requests to their units, with a busy bit that software polls. The per-port
event counters are flops that take one pulse per event and wrap at 2^32.
Egress timestamp records are taken one at a time from each transmit bridge
into a holding register, which reading DATA3 frees.

Power control
-------------

Bank sleep is decided in the allocator. It keeps a free count per bank and a
count of the free cells in awake banks, which changes by one cell per grant or
return and by 128 when a bank wakes or sleeps, so no adder tree over the banks
is needed. A bank is woken in the cycle the awake count is below the low mark,
and it is counted as awake from that cycle on. A request that finds no usable
bank with a free cell waits while any awake bank still has one or a bank is
being woken. Each bank counts the cycles for which it has been entirely free
with the high mark met without it. When that count reaches the hold-off, the
highest such bank goes to sleep, one per cycle. A grant from the bank resets the
count. ``bank_sleep[b]`` drives the sleep input of the bank's RAM wrapper, whose
simulation model refuses and reports any access while it is high.

Note that every receive bridge holds a spare cell, even while its port is
disabled, and the bank that holds it cannot sleep. After reset these cells are
all in bank 0, which the reset marks keep awake anyway. After heavy traffic
they can sit in any bank and keep it awake.

Every unit in the core runs on one of the 21 slice clocks. ``pgt_power_ctrl``
holds the enables, one ``pgt_clock_gate`` per slice, the FRER scan tick and the
aging interval counter. An enable is a flop that is set by the work signals of
its slice and stays set for a short hold time after them, to cover pipeline
stages that the work signals do not show. Every enable is high out of reset,
so the table clear and the strap capture run, and ``test_en`` holds them all
high.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Slice
     - Work signals
     - Hold (cycles)
   * - Ingress ``p``
     - Receive FIFO not empty, lookup request or response outstanding, cell
       request, buffer write, commit, change of the port reset level
     - 16
   * - Egress ``p``
     - Queue of the port not empty, read context busy, offer or projected
       frame in the selector, words in the transmit FIFOs, change of
       ``txb_abort``
     - 12
   * - Lookup
     - Pipeline or table clear busy, port request, table command outstanding,
       aging visit due, APB access
     - 4
   * - FRER
     - Commit at the arbiter or FRER, ``frer_busy``, command outstanding, scan
       tick due, APB access
     - 4
   * - Buffer
     - Any valid between the buffer's own stages, cell request, write,
       commit, start, read context busy, flush of a disabled port, bank
       hold-off or wake lead running, APB access, and any egress slice
       enabled (it returns read credits)
     - 16
   * - Gate scheduler
     - ``gsc_wake``, time step, queue not empty, commit or realignment
       pending, APB access
     - 16
   * - Register file
     - APB access, timestamp record waiting, underrun event, command
       outstanding, and any other slice enabled
     - 4

The register file is the one exception to the registered enable. Its gate also
opens while ``psel`` is high, because the APB slave registers the read data in
the setup phase, which is the cycle the enable could first react to. This
relies on ``psel`` coming from a flop in the APB master, so that it is stable
while ``clk`` is low.

Every transfer between two slices is masked with the enables of both sides,
so a handshake completes only at an edge that clocks both. A pulse from a
slice is masked with that slice's enable and is therefore seen exactly once.
The consumer of a pulse is clocked because it either waits for it (a lookup
response, a cell answer) or has the producer's work in its own (the register
file for events, the egress slice for read words). Strobes from always-on
logic (aging tick, scan tick, time step, underrun events) are held until their
slice is clocked. The receive FIFO read side, the transmit FIFO write side, the
reset synchronizers and the time followers stay on the free-running clock, and
a FIFO takes a pop or a push only in a cycle whose slice enable is high.

In simulation the gated clock is ``clk`` ANDed with a latched enable. Verilator
evaluates this clock in the same step as ``clk``, so a flop on a gated clock
samples the value from before the edge, like every other flop. The lib test
``pgt_clock_gate_tb`` checks this in both directions.

``port_clk_en[p]`` rises in the cycle after ``PORT_ENABLE[p]`` is set. After
the bit is cleared it stays high until the transmit side reports its abort and
40 more core cycles have passed, so the port clocks run long enough to end a
frame on the client with the error flag.

Units not built yet
-------------------

The FRER unit and the gate scheduler are not in this release. At the top level
the gate outputs are tied open and FRER commands are answered with zeros.
