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

Gate scheduler
--------------

The gate scheduler (``pgt_gate_sched``) runs the gate control lists of all
eight ports against ``ptp_time``. It is split into the units below, all in
``rtl/gate``.

==================  ============================================================
Module              Contents
==================  ============================================================
pgt_gate_list       Admin entry RAM, annotated entry RAM and the annotation pass
pgt_gate_reader     Shared round-robin entry reader that turns an annotated
                    entry into the event set of one port
pgt_gate_engine     Event engine of one port, eight instances
pgt_gate_modulo     Shared bit-serial unit for the position in the cycle
pgt_gate_time_add   PTP time plus a signed offset, four stages
pgt_gate_time_diff  Difference of two PTP times in ns, saturating, three stages
pgt_gate_wake       Always-on comparator that raises ``wake``
==================  ============================================================

Lists and annotation
~~~~~~~~~~~~~~~~~~~~

Entries written through ``GATE(p)`` ENTRY and INTERVAL go into a 1R1W RAM of
8 ports by 2 banks by 64 entries, in the bank that is not operating. A commit
takes the list settings and queues the port for the annotation pass, which
serves one port at a time. The pass reads the admin list forward once and
computes each entry's start offset, its effective interval (the last entry
reached runs to the cycle end), the silent run before it and the carried
programmed hold. It then walks back from the last entry reached, twice around
the list, and writes the annotated entry into a second RAM of the same shape.
Every recurrence sits in its own pipeline stage with a one-cycle loop, so the
pass takes one entry per cycle and at most one 32-bit add per stage. A port's
pass takes about three list lengths plus 20 cycles (at most about 215 cycles),
so eight commits at once finish within 2,000 cycles. The entry reader has
priority on the read port and the pass simply skips the cycles it loses.

An annotated entry holds, all times from the entry start and saturating:

===================  ==========================================================
Field                Meaning
===================  ==========================================================
Gates, next gates    Gate states of the entry and of the entry after it
Effective interval   Interval as run, cut at the cycle end
Offset               Start offset in the cycle, for realignment
Silent end           End of the silent run, never for an all-silent list
LPI end              Silent end less the wake lead
Hold rise            Next rise of programmed or silent hold, which may be
                     negative when the rise is a hold advance before the start
Carried hold         The last set-and-hold or set-and-release entry was set
                     and hold
Eligible             The entry lies in a silent run longer than wake lead plus
                     minimum sleep
Close (per class)    Time from the entry end to the class's close, 24 bits
Close flags          Close starts a hold that lasts into an eligible run
===================  ==========================================================

Programmed hold is high from ``HOLD_ADVANCE`` before each set-and-hold entry
until the start of the first set-and-release entry after it, and the hold
intervals of several set-and-hold entries add up. A release entry that falls
between a hold's early rise and its set-and-hold entry therefore does not drop
it.

Entry reader and event sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each engine asks for one entry at a time: the current one after a swap or a
realignment, otherwise the next one. The reader picks a port round robin every
second cycle. It reads the entry and entry 0 of the other bank, and seven
cycles later it hands the engine an event set with the entry start and end
(PTP format) and these offsets from the start: entry length, opening lead
point, hold and LPI view switch, hold rise, LPI end and one close time per
class. With the minimum interval of 512 ns the next set arrives long before
the ``L_max`` lead of the following entry begins, even when all ports step at
once.

While a swap is armed, the reader caps every set with the new list. If the
base time falls inside the entry, the entry ends there and its next gates are
those of the new entry 0. A close, hold rise or silent run end after the base
time is replaced by the base time plus the value of the new entry 0. A silent
run cut or lengthened by the swap is judged again for low-power idle, and so
is a leading silent run in the first cycle after a swap, which has no wrapped
part yet. No modulo is used on the swap path.

Port engine
~~~~~~~~~~~

The engine holds the current set and the next set. Every cycle it computes the
time elapsed since the current entry start from ``ptp_time`` (one stage for
the input register, three for the difference, one for an entry change in
flight) and compares it with the offsets of the set. All outputs are
registered, seven cycles after ``ptp_time``, and every lead below includes
those 12 ns.

====================  ==================  ==================  =================
Lead                  10G ports           1G ports            Applied to
====================  ==================  ==================  =================
Opening               406 ns + 12 ns      411 ns + 12 ns      ``gsc_open``,
                                                              ``gsc_open_early``
Synchronizer          13 ns + 12 ns       16 ns + 12 ns       ``gsc_hold``,
                                                              ``gsc_lpi``
Close and hold times  12 ns               12 ns               ``gsc_until_*``
====================  ==================  ==================  =================

The opening lead is ``L_max`` rounded up to whole ns. The synchronizer lead is
two port cycles. It assumes that the transmit bridge passes hold through a
two-flop synchronizer in the port domain, which takes one to two port cycles,
and low-power idle through the same synchronizer and one more register, which
takes two to three port cycles. Both edges then reach the client within one
port cycle of the schedule.

An opening is shown when the current entry ends within the opening lead and
the next entry has the class open. When the next entry is shorter than the
lead (a last entry cut at the cycle end, or an entry cut by a swap), the
gates of the entry after it open at their own lead point. ``gsc_open_time``
carries the end of the current entry, or of the next entry when only such
later openings are shown. ``gsc_until_close`` is the close time of the
class's window less the time elapsed, and it is 0 for a closed class and for a
port whose queues have been empty in the last 8 cycles. ``gsc_until_hold`` is 0
while hold is high. If the next set has not arrived when the current entry
ends, every gate of the port is closed until it does.

Hold and LPI are taken from the current set, or from the next set once the
view switch point is passed. A hold carried over a swap falls at the new
list's first set-and-release entry or at the end of its first silent run.
While a swap is armed, every close of the port is flagged for the whole-frame
rule, because a hold chain that crosses the base time would need the new
list's silent runs.

Commit, swap and realignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the pass, the modulo unit computes ``1 s mod C`` for the list and, for a
base time that is not in the future, ``(now - B) mod C``. The base time then
moves to ``now + C - position`` (or ``now`` when the position is 0). CTRL bit
1 stays set until the engine holds a set capped by the armed list, which is
some 20 cycles after the pass. A port without a list runs an open pseudo entry
up to the base time, so frames started before the first swap already fit the
new list's closes. At the base time the engine steps into entry 0 of the new
bank, pulses ``gsc_swap_done`` and the bank flips.

A time step freezes every port with an operating list or an armed swap (gates
closed, LPI low, hold kept) and realigns them one after another from port 0.
For each port the modulo unit finds the position from the engine's current
cycle start, or from the armed base time when the step has passed it, in which
case the swap happens at the realignment. The position is found among the
entry offsets by bisection (six reads at most), and the engine restarts from
that entry. The modulo unit runs the nanosecond residue and the seconds in
parallel, one bit per cycle, so a port takes about 75 cycles. Only a seconds
count of more than 30 bits since the cycle start (a step of decades) adds one
cycle per further bit.

Wake comparator
~~~~~~~~~~~~~~~

Each engine reports the nearest event still ahead in its sets. A scan visits
one port every second cycle, adds the offset to the entry start and keeps the
earliest time, which becomes ``gsc_next_event`` 64 ns early. A commit or a
pending pass reports the current time. ``pgt_gate_wake`` adds a lead of 128
ns to ``ptp_time``, compares it with the event in three parts over two stages,
and raises ``wake``. It also raises ``wake`` on ``ptp_step`` and for 15 cycles
after it.

Units not built yet
-------------------

The FRER unit, bank sleep and the slice clock gating are not in this release.
At the top level FRER commands are answered with zeros, every bank stays
awake, every slice clock enable is held high and the gate scheduler's
``wake`` output is not used.
