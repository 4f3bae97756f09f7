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

A start for a gate that is open only by the early evaluation is timed. Its
context keeps the release time from egress selection, and the read engine puts
it on the transmit bus beside the frame's header word (``txw_timed`` and
``txw_release``). Because it rides with the header, it can never be taken by
the frame before or after it on the same path. The engine also reports which
busy contexts hold a timed frame (``ctx_timed``), which the transmit bridge
needs for low-power idle.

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

An express candidate is tested from ``max(t + L_max, Ex)`` plus the part of the
preemptable projection that cannot be preempted (at most ``Np``), or from the
later of that and ``Pp`` when preemption is not active. A preemptable
candidate is tested from the later of ``t + L_max``, ``Ex`` and ``Pp`` against
the earlier of its close and the next hold rise. It needs only its first
``min(D, Np)`` to fit when preemption is active and ``gsc_close_lpi`` is low
for its class, and the whole frame otherwise. ``Pp`` stops counting down
while hold is high, so a paused frame keeps its unsent remainder, and while an
express frame is projected with preemption active.

An offer is held until the buffer takes it, except in two cases. It is
withdrawn in the cycle its gate closes, and a preemptable offer is withdrawn in
the cycle hold rises. The valid is masked at once and the offer is cleared in
the next cycle, so no preemptable start is ever taken while ``gsc_hold`` is
high. When the offered class is open only early (``gsc_open_early``), the offer
carries ``gsc_open_time`` as its release time.

The abort level of the transmit bridge comes from the reset synchronizer of its
core side, whose net resets every core-side flop of the bridge. The selector
samples it in a flop of its own before any start logic uses it, so that net
ends at one data pin per port. An offer can therefore still be made in the
first cycle of an abort, and the buffer, which refuses starts on its own
registered copy, never takes it.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Signal
     - Width
     - Meaning
   * - ``start_timed``
     - 1
     - The offered class is open only early, and the frame is held for its
       opening
   * - ``start_release``
     - 31
     - Release time of a timed start, bit 0 of the PTP seconds above 30 bits of
       nanoseconds (``PGT_RELEASE_WIDTH``)
   * - ``ctx_timed``
     - 16
     - Per context, a busy context holds a timed frame
   * - ``txw_timed``, ``txw_release``
     - 1, 31
     - Release of the frame whose header word is on the transmit bus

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

A frame is counted in TX_EXPRESS or TX_PREEMPT when its last beat transfers
without the error flag. The port side counts these per path and carries each
one to the core through a pulse synchronizer, as it does for underruns. A frame
that has been read whole but is cut while it waits in the FIFO, for its
release or behind a stalled client, is therefore not counted.

The release time of a timed frame travels in the frame's descriptor. The port
side compares it with the port's time follower in three registered steps: the
nanosecond difference, a correction of one second when bit 0 of the seconds
differs, and the decision. The result is three port cycles old, and the beat
is sampled at the end of the cycle in which it is shown, so the frame is
presented once the gap is at most 3.5 port cycles (22 ns at 10G, 28 ns at
1G). Its first beat then falls on the port edge nearest the opening. The
decision is used only after the descriptor has been at the head for three
cycles. A frame is presented at once when its release has passed, when the
follower has not loaded its first snapshot, or when the release lies more than
4,096 ns ahead. A legal release is at most ``L_max`` ahead, so a larger gap
can only come from a time step, and the path must not wait for it. A frame
without a release time is presented as soon as its preload is in.

``tx_hold`` is ``gsc_hold`` through a two-flop synchronizer. ``tx_lpi_req``
follows ``gsc_lpi`` through the same synchronizer, but it rises only while no
frame of the port is in flight, and it falls in the cycle a frame appears. A
frame is in flight from its start in the core until its last beat has been
taken. The core side raises a sending level while a read context of the port
holds a frame that is not timed, and keeps it for 15 core cycles after the
last read, so that it overlaps the descriptor's arrival at the port side. A
timed frame waiting for its release does not count, because the schedule ends
low-power idle ``WAKE_LEAD`` ahead of the opening it waits for. A paused
preemptable frame counts, because its beat is still presented.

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

Units not built yet
-------------------

The FRER unit, the gate scheduler, bank sleep and the slice clock gating are
not in this release. At the top level the gate outputs are tied open, FRER
commands are answered with zeros, every bank stays awake and every slice
clock enable is held high. With the gates tied open no start is timed, so the
release path and the hold and low-power levels are built but not exercised
by the top-level tests.
