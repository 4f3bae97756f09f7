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
core through a gray-coded asynchronous FIFO of 136-bit entries. The entry is
split over two FIFOs of 68 bits that move in step. A half is offered a push
only when both halves have room and a pop only when both hold a word. Each
frame opens with a header entry that holds the nanoseconds of its
start-of-frame time from the port's time follower. A frame is taken only while
the FIFO has room for its header and a closing entry, and a word is written
only if one slot stays free behind it, so a frame cut by a full FIFO always
ends with an entry marked truncated.

The FIFO only has to ride out a stall of the core side, because the core side
drains it faster than any port fills it. The stalls that the design allows are
a bank wake of up to 255 core cycles, less the part hidden by requesting the
next cell early, and waits for the write port, the commit queue and the
lookups. At 10G, 32 entries leave 31 data entries before a cut, which at one
word per 12.8 ns is about 400 ns, or 230 core cycles. A 1G port delivers a word
every 128 ns, so the same stall needs a tenth of the entries. Three data
entries and the free entry behind them make four, which is also the floor for
the rules above, and four entries ride out about 380 ns. At 1G a cell holds
1 µs of words, so a bank wake is hidden entirely behind the early request.

=========  =======  ========  ============  ============  =============
Port       FIFO     Stage     Write queue   Commit queue  Ride-out
=========  =======  ========  ============  ============  =============
10G (0-1)  32       2         2             4             230 cycles
1G (2-7)   4        1         1             2             230 cycles
=========  =======  ========  ============  ============  =============

A stage or write queue of one entry takes a word every other core cycle, which
is 38 times the word rate of a 1G port. At 10G both keep two entries, so that
the engine takes one entry per cycle there as before. The commit queue holds the frames that have ended but wait for
their lookup response or the commit arbiter. A minimum frame takes 67 ns at
10G and 672 ns at 1G, so two frames cover 800 core cycles of commit wait at 1G.

An asynchronous FIFO of 16 entries or more keeps them in ``pgt_ram_dual_clock``,
which is built from 32 x 46 register files with separate read and write
clocks in ASAP7. These are the receive FIFOs and the transmit word FIFOs of the
10G ports. The read side reads the row of the next head in every cycle that
leaves a word at the head. The output register of the register file then
holds the head word, in the same cycles as a flop array presents it. A row is
read only after the write pointer past it has crossed the two synchronizer
stages, so it was written at least two read cycles earlier, and it is not
written again until it has been popped. The smaller FIFOs keep flop arrays,
each within the 4,096 bits that the synthesis flow accepts outside the RAM
wrappers.

.. list-table:: Register files of the 10G FIFOs
   :header-rows: 1
   :widths: 40 20 20 20

   * - FIFO
     - Entries x bits
     - Register files per FIFO
     - Register files in the switch
   * - Receive, each half
     - 32 x 68
     - 2
     - 8
   * - Transmit words, each path
     - 16 x 133
     - 3
     - 12

The FIFO is reset by the core reset only. During a port reset the port side
takes no frame, but it still writes the one or two entries it had queued for
the FIFO, because their queue is also reset by the core reset alone. A header
queued in the port cycle before the reset therefore still reaches the core. The
core side cuts its frame in progress, then goes on reading the FIFO. It closes
every header it finds there as a truncated frame of no cells and drops the data
entries, so every frame taken before the reset is counted. While the port is
disabled, the core side drops the entries without a count, as the rules for a
disabled port require.

The core side samples the port reset through a two-flop synchronizer, so it
never sees a reset that ends between two core edges. The port side therefore
keeps a copy of its taking flag under the core reset alone. When a reset ends
with that copy set, the port side queues a cut entry behind the frame's last
entry, and the core side closes the frame as truncated at once. A core side
that did see the reset has already closed the frame, and it drops the cut
entry as a data entry outside a frame. If a new frame starts in the first
cycle after the reset, its header takes the place of the cut entry.

The port side follows the client's framing under the core reset alone, and
remembers whether it has seen the start of the frame that is running. A frame
seen at its start, whether it was taken or dropped whole, has its count from
the core side or from its mark, so its tail after a port reset is dropped
without another. Only a frame whose start fell inside the reset is counted for
its tail, by a mark.

In the core, a two-entry stage feeds a frame engine that takes one entry per
cycle. It parses word 0 and issues the destination lookup at once, takes the
R-tag sequence number from word 1, and writes data from word 1 of the first
cell through the write queue. One spare cell, linked to the frame's latest
cell, is held while the port is enabled, so a new cell costs no wait. A
disabled port returns its spare as a commit of one cell with status TRUNCATED
that is flagged so that no counter sees it, and it requests no cell until it is
enabled again. A finished frame waits in the commit queue while the engine
goes on with the next one.
It is committed once its last word has been accepted, its lookup response has
arrived and no cell request still names one of its cells. With the lookup
answered, the commit record leaves about 10 core cycles after the last client
beat. The record and the header word carry only the nanoseconds of the
start-of-frame time, because the egress timestamp record shows no more of it.

The time follower of each port takes a core time snapshot 256 core cycles
after the previous one through a multi-bit handshake, adds a fixed crossing
compensation and advances by the nominal port period in between. A step posts
one extra snapshot at once, and so does the end of a reset of either side. The
timer restarts at every accepted post, so a post that a stopped port clock held
back moves the later ones with it. The handshake carries a step flag beside the
time, set on the first snapshot accepted in or after the cycle of
``ptp_step``. The port side raises ``port_time_step`` in the cycle before it
loads a flagged snapshot, which is the last cycle that shows the old time.

Every snapshot is marked stale while ``port_clk_en`` is low, because the port
clocks may stop at any point of a handshake. The mark resets the follower's
valid flag through a reset synchronizer on the port clock, which takes effect
while that clock is stopped, so stamps read 0. A snapshot that waited through
the stop loads under the reset. Once ``port_clk_en`` is high, the first
acknowledge starts a new post unless one is already due, and the accept of that
post clears the mark. The reset is released two port edges later, which is
before the new snapshot can load.

The follower checker flags two snapshots less than 128 core cycles apart with
no step, reset or low ``port_clk_en`` in the 256 cycles before the second. It
compares the follower's time with ``ptp_time`` at every port edge except
those within 6 port cycles plus 4 core cycles of the core edge that showed a
step, and it checks that the follower holds a time 12 port edges after
``port_clk_en`` rises.

Lookup
------

The lookup unit serves the eight receive bridges through one pipeline that
accepts an operation every cycle. A round-robin arbiter grants one port request
per cycle. A pending address-table command from the register file is issued
ahead of the ports, and an aging visit is issued only in a cycle in which no
port request can be granted. Stage 1 hashes the key {VID, MAC} with an XOR tree
equal to bits [8:0] of the specified CRC. Stage 2 reads the set row (four ways
of 71 bits) from single-port RAM. Stage 3 compares the ways, picks the hit or
the lowest free way and builds the new row of a learn, an aging visit or a
software write. Stage 4 writes the row back and queues the address result of a
lookup until its stream result arrives.

A write-back in stage 4 needs the RAM in the cycle in which a read issued two
cycles later would run, so nothing is issued while a modify is in stage 2. An
operation that reads a set one cycle ahead of its write-back takes the row from
stage 4 instead of the RAM. A frame needs three RAM cycles (lookup, learn read
and learn write) of the fifteen that 38.7 Mpps leaves. After reset the unit
clears the table for 512 cycles with its request ready low.

The stream table holds 128 sets of four ways. Two sets share one word of a
single-port RAM 616 bits wide and 64 words deep, which maps to three 64x256
macros. Set ``s`` is the half ``s[0]`` of word ``s[6:1]``, and way ``w`` is
entry ``w`` of that half. A lookup enters the stream pipeline in the cycle in
which its port request is granted, and its stream result follows exactly six
cycles later:

=====  ==================================================================
Stage  Work
=====  ==================================================================
1      Hash the key into ``SA`` and ``SB`` with two XOR trees, one
       ``pgt_lookup_hash`` for each polynomial
2      Read the word of ``SA``
3      Read the word of ``SB``, register the word of ``SA``
4      Compare the four ways of ``SA``, register the word of ``SB``
5      Compare the four ways of ``SB`` and keep the lowest way of ``SA``,
       else of ``SB``
6      Stream result to the response stage
=====  ==================================================================

The two reads of a search always fall in consecutive cycles, so no write can
come between them, and the search sees both sets as they were at one instant.
A move therefore never hides its key: a search before the write of the new way
finds the old copy, one after the clear of the old way finds the new copy, and
one in between finds either. One word register and four comparators serve both
sets, because each set is compared in its own cycle.

Because a search needs the RAM twice, the pipeline takes an operation at most
every other cycle. Its ready to the address table goes low for one cycle after
each lookup, and the arbiter holds lookups back in that cycle while learns
still pass. A pending software command goes ahead of lookups. It keeps the
ready low until it issues in the next open cycle. A read and a find run
through the same stages as a lookup, the read with a single read of its given
set. The RAM has no write mask, so a write reads the word of its set in stage
2, replaces one entry and writes the word back in stage 4. It closes issue for
two cycles after its own, so the write-back never meets a read. A command is
done one cycle after stage 5, seven cycles after the request when the
pipeline is free and eight when a lookup has just issued. A lookup issued
after the command sees its result, and one issued before has read both sets
by the time of the write. No lookup can start while a command is pending, in
the cycle after a read or find issues, or in the two cycles after a write
issues.

After reset the unit writes zeros to all 64 words in 64 cycles, with its ready
low, and a command waits until the clear has ended. The address table clears
for 512 cycles, so lookups wait for that clear in any case.

The response leaves the unit seven cycles after its request is accepted,
whatever the load. At most three lookups are in flight, and the address result
of each waits two cycles for its stream result. The figures below are from the
lookup testbench at 600 MHz (``make test-one BENCH=lookup TEST=throughput``).

=====================================  ==================
Item                                   Result
=====================================  ==================
Response after acceptance              7 cycles
Lookups with every port requesting     300.0 Mpps
Lookup and learn, every port           200.0 Mpps of frames
Line rate with aging                   40.0 Mpps offered, all served,
                                       longest wait 1 cycle
Line rate with stream writes           40.0 Mpps offered, all served,
                                       longest wait 4 cycles
=====================================  ==================

The receive bridge keeps four lookups in flight, which covers this at the
minimum frame interval of a 10G port.

Buffer manager
--------------

The buffer keeps 1,024 cells of eight words in eight single-port banks. The
write arbiter takes one word per cycle, round robin, from a one-word holding
register per receive bridge. The next bridge is picked one cycle ahead and
kept on offer until its word is written, so the read side sees the offered
bank from flops. A header word from the commit pipeline always
takes the write slot and its bank. Each bank has a turn bit that gives a data
write priority over reads. A data word is written only in its bank's turn, and
the read side leaves that bank alone in that cycle. After a write that denied a
read, the turn passes to the reads. A data word offered without the turn waits
one cycle, whether or not a read takes the bank, and takes the turn back. The
write decision depends on flops only and not on the read grant. The allocator
keeps a free bitmap and one cell found ahead in every bank, and it answers one request
per cycle from the lowest bank that has a cell. The link RAM is kept twice, once
for the read engine and once for the free walker, so both can follow a chain in
every cycle.

A commit first reduces its mask by the ingress port, disabled ports and
aborting ports. As it leaves that step, every queue is checked against its
threshold in parallel. In the next cycle descriptors go to the passing
replicas in port order and their cells are reserved. The header word is then
written and the count set, and from the cycle after the header write the
replicas are queued one per cycle. A commit that reserves takes at least three
cycles from its check to the next one, so the next check sees the reservation
in the queue counts. A queue whose head register is empty is picked round robin
one cycle before its first body entry is read. All updates of a reference count go through one read-modify-write
pipeline that forwards from every stage in flight.

The read engine grants one word per cycle to one of 16 contexts in four levels,
round robin within each. The header and first data word of a new express frame
are granted within 16 grants even when all eight ports start together. A path
holding fewer than its preload (12 words at 10G, 2 at 1G) is served within 31
grants. Other words wait only while their own FIFO holds at least the preload.
A grant needs a credit and loses at most two cycles to its bank. The header of
an uncontested start reaches the transmit bridge four cycles after the start is
accepted, and a commit's first replica reaches its queue head six cycles after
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
pipeline from the head length and R-tag flags. Times are held in units of 1/15
ns, in which a core cycle, a 10G byte, a 1G byte and the scheduler's
nanosecond are all whole numbers, so no stage needs more than one add. The
selector projects the end of the last express frame and the end of the
preemptable frames it has started, as the guard-band rules of the
specification describe. ``L_max`` is 232 core cycles plus 3 port cycles (405.9
ns at 10G, 410.7 ns at 1G). It is selection, up to 2 cycles for the buffer to
take the offer, dequeue, 218 cycles of read grants, RAM read and edit (231
cycles), rounded up, plus the FIFO crossing. The buffer takes every offer in
its own cycle, so the 2 cycles are not used. The egress checker asserts this
in every top-level test, and ``make formal`` proves it (see below).

The decision time ``t`` of the specification is the offer cycle, and every
term of a rule is meant as its value in that cycle. The pipeline samples its
inputs earlier, so each sample is aged to ``t`` as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Sample
     - Age at ``t``
     - Treatment
   * - Close and hold times in the fit
     - 3 cycles
     - Exactly 5 ns longer than at ``t`` while the whole nanoseconds fall by 5 over 3 cycles
   * - ``Ex`` and ``Pp`` in the fit
     - 5 cycles
     - ``L_max`` floor raised by 5 cycles, and the 2 cycles between the two samples taken off the margin
   * - ``Ex`` and ``Pp`` in the offered end
     - 4 cycles
     - One cycle added back when a projection lies above ``L_max`` plus 4 cycles (for an express candidate under preemption, when ``Ex`` lies above that plus ``min(Pp, Np)``), and one for every cycle in which ``Pp`` stood still
   * - Close and hold times in the offer check
     - 0 cycles
     - Compared as the scheduler gives them, plus the 3 cycles that the offered end still carries

The margin added to every frame is therefore the edge tolerance of two port
cycles less 2 core cycles. With the floor, the fit is the rule at ``t`` while
``Pp`` counts down, and it overstates the room by a cycle for every cycle in
which ``Pp`` stood still. The check in the offer cycle is the rule at ``t`` in
every case. An offer that fails it lapses, so every start keeps the guard-band
rules with the gate times of its own cycle even when the nanoseconds step
unevenly or ``Pp`` stood still. One term is not aged in either place. The tail
``min(Rp, Np)`` that an express candidate under preemption adds to the floor
comes from the sampled ``Pp``, so while ``Pp`` counts down through its last
``Np`` the candidate is tested from up to 5 cycles (fit) or 4 cycles (offer)
later than the rule gives, which can only hold it back. The room of an express
candidate under the limits of the pending preemptable frames (see below) is
checked in both places. The fit takes it from a sample 3 cycles old. The offer
cycle takes the room registered in the cycle before and adds 2 cycles, because
the limits have fallen by one cycle since and the projection they are measured
against has not grown, so that check is safe and at most one cycle early. The
highest passing class on a free path is offered, express first, and no new
offer is made for eight cycles after a start.

A class that is open only early (``gsc_open_early``) waits for its opening
``O`` in the selector. The scheduler shows an opening one or two cycles before
``ptp_time`` reaches ``O - L_max``, because its own pipeline lead is longer
than the latency of its view of time. The selector subtracts ``ptp_time`` from
``gsc_open_time`` and compares the difference with ``L_max`` rounded up to
whole nanoseconds (406 ns at 10G, 411 ns at 1G) in the next stage. A class
becomes eligible two cycles after the first cycle at or past ``O - L_max``, so
its offer comes three cycles after it, as the specification gives. A change of
``gsc_open_time`` restarts the compare.

A close time of 0 stops every start of its class. A saturated close or hold
time is scaled like any other, so it bounds a frame by its value rather than
letting every frame pass. The projections are kept two bits wider than the
wider of a scaled close time and a wire time. ``Ex`` and the ``Pp`` of a
preemptable start pass the largest close time by at most one frame, its tail
and ``L_max``. With preemption active, the express starts that follow can
take ``Pp`` up to about one more close time ahead of ``Ex``, which the second
bit covers. ``Pp`` grows further only when no preemptable frame is pending,
because no limit then holds the express frames back. Every express start adds
``Nc`` more than the time it takes on the wire, so a long run of express
frames over the unguarded rest of a preemptable frame raises ``Pp`` by about
``Nc`` per frame. Neither an express start nor the fall of hold therefore adds
anything to a ``Pp`` in the upper half of its range (2^29 units, 35.8 ms), so
that the projection cannot wrap. This is the one place where ``Pp`` can lie
below the value of the specification. It takes more than 35 ms of projected
preemptable time, and any ``Rp`` that large already fails every test in which
it appears, because it exceeds the largest close time. A close time that
the scheduler forces to 0 while an offer stands makes that offer lapse,
because of the check in the offer cycle.

With preemption active, an express candidate is tested from the later of ``Ex``
and ``t + L_max + min(Rp, Np)``, where ``min(Rp, Np)`` is the part of the
preemptable projection that cannot be preempted. It waits for that part from
its own arrival at the MAC, so a frame that follows another express frame
directly waits for nothing more. Without preemption it is tested from the later
of ``t + L_max``, ``Ex`` and ``Pp``. A preemptable candidate is tested from the
later of ``t + L_max``, ``Ex`` and ``Pp`` against the earlier of its close and
the next hold rise. It needs only its first ``min(D, Np)`` to fit when
preemption is active and ``gsc_close_lpi`` is low for its class, and the whole
frame otherwise. ``Pp`` stops counting down while hold is high, so a paused
frame keeps its unsent remainder. The scheduler changes ``gsc_hold`` up to 16
ns (10G) or 19 ns (1G) ahead of the schedule, to cover the synchronizer to the
client, where a paused frame is paused and resumes. The selector therefore
takes hold as raised at the client only once ``gsc_until_hold`` has also
reached 0, which is the schedule's rise within the 1 ns by which ``Uh`` may
fall short, or once ``gsc_hold`` has been high for 9 (10G) or 11 (1G) cycles,
the scheduler's lead. Standing from the early rise would freeze ``Rp`` 15 ns
(10G) or 18 ns (1G) too large, and after the fall ``Pp = Ex + Rp`` would keep
that excess. The count of cycles is needed because ``gsc_until_hold`` can lag
the schedule across an entry change (by 8 ns at a swap near an entry edge). A
time to the rise beyond the lead, as into a silent run, does not forecast this
rise, so ``Pp`` stands from the early rise there. Once raised, hold stays raised while ``gsc_hold`` is high, and ``Pp``
keeps standing still for 10 (10G) or 12 (1G) cycles after ``gsc_hold`` falls,
which can leave it up to a cycle above the value of the specification. While
hold is low at the client, an express start adds its wire time
to a ``Pp`` that lies in the future, and with preemption active also ``Nc``
(288 units at 10G, 2,880 at 1G). While it is high, an express start leaves
``Pp`` as it is.

The stand of ``Pp`` ends in the first cycle after hold has fallen at the
client in which no start is in the update pipeline. In that cycle a nonzero
``Pp`` takes the express projection ahead of it (``Pp = Ex + Rp``). Waiting for
the starts in flight puts every express frame started before the fall into
``Ex`` first, and it keeps ``Pp`` standing for up to 4 cycles longer than the
specification, which only holds starts back. No offer is made from the cycle
before hold falls at the client to the cycle in which the stand ends, because
the pipeline still holds values from before the add, and an add resets the
count of cycles before the next decision as a start does. An express start
taken just before the fall, while hold is still high, therefore lands in
``Ex`` before the add, as the specification gives.

A start changes the projections three cycles after it is taken, at the end of
the update pipeline. The pipeline forms the new projection from values of the
offer cycle. For ``Ex`` and for the ``Pp`` of a preemptable start, that is the
wire-free time of the start plus its wire time. The first stage holds the two
sides of an express wire-free time under preemption, ``max(L_max, Ex)`` and
``L_max + min(Rp, Np)``, and the second takes the later. For the side add of an
express start, it is ``Pp`` plus the wire time and ``Nc``, which the pipeline
carries in a term of its own. The pipeline then takes off the count-down of the
four cycles from the start to the cycle after the landing. ``Ex`` counts down
in all four. ``Pp`` counts down only in those in which it did not stand still,
as recorded in the same history that ages the offered end. The new value
replaces the projection rather than being added to it. A start from no
projection therefore lands at the value that the rule gives. Note that every
projection counts down by a core cycle of 5/3 ns rather than by the whole
nanoseconds by which ``ptp_time`` moves, so it can lie a fraction of a
nanosecond to either side of the PTP time of the specification, and a
stand-still of ``Pp`` ends on a cycle boundary.

Every preemptable start carries the earlier of its close and hold times of
the offer cycle and its guarded part (``min(D, Np)`` or ``D``) through the
update pipeline. When it lands, the guard queue (``pgt_egress_guard``) takes
an entry for the frame. The entry's limit is ``K(f) - t`` plus ``A(f)``. It
falls by a core cycle in every cycle and rises by the wire time of every
later preemptable start, so the limit less ``Rp`` is the room ``K(f) - Rg(f,
t)`` that the specification's last test leaves an express frame. The entry
also keeps the point at which its guarded part ends in a running sum of
preemptable wire time. The frame is pending while that sum less ``Rp`` lies
below this point, and the oldest entry is dropped in the first cycle in which
it does not. The time that an express start adds to ``Pp`` raises ``Rp`` but
not the sum, so it lowers the room of every pending frame and delays its
drain, as the specification gives.

Pending frames drain in start order, so the least room over them is a
sliding-window minimum. The queue holds its entries oldest first with rising
limits. A new entry is placed behind the entries whose limits are lower, and
the others are dropped, because they drain before the new frame and cannot
bind while it is pending. The oldest entry then has the lowest limit, and the
room of an express candidate is its limit less ``Rp``. Without preemption the
room is measured from ``max(t + L_max, Ex)`` instead. It is then the limit
less the earlier of ``Rp`` and ``max(L_max, Ex - t)``, taken one cycle late,
which leaves it no larger. The projected end of an express frame counts from
the later of the two, so comparing that end with this room is the rule. A
limit stops at zero. That is exact, because the room of a pending frame never
grows (a later start adds at least its own wire time to ``Rp``), so a limit at
zero keeps the room at zero until its frame drains. An empty queue gives an
unlimited room.

No entry is dropped while a preemptable start or the side add of an express
start is in flight, because ``Pp`` rises only when the start lands. The queue
holds 16 entries at 10G and 8 at 1G. A frame is pending only while ``Pp`` says
its guarded part is unsent. A path starts a frame only when its context is
free, which leaves at most the frames of its descriptor FIFO (6 at 10G and 3
at 1G) and the one on the wire unsent. ``Pp`` runs ahead of the wire by at
most ``L_max - L_min`` (355 ns at 10G, 373 ns at 1G), which with the shortest
wire time (67.2 ns at 10G, 672 ns at 1G) covers at most 6 more frames at 10G
and 1 at 1G. With the new frame, 14 and 6 can then be pending. ``Pp`` runs
further ahead in two cases: by the express frames that the fall of hold puts
ahead of a paused rest, and by ``Nc`` for each express frame that goes
between two preemptable frames instead of cutting one while the preemptable
path stays busy. Short preemptable frames, which cannot be cut, make the second case
common. The queue can then fill.

A preemptable start never waits for room in the queue. A push that finds
every entry kept and the queue full joins the new frame to the newest entry.
That entry keeps its own limit, which is the lower one, and takes the end of
the new frame, so it binds until the new frame's guarded part has drained.
This is the joined test of the specification. It can hold an express frame
back for longer than the two limits would apart, by at most the time until
the new frame's guarded part drains, but it never lets one through earlier.
The egress checker keeps the limits and joins of the rule in a list of its
own and asserts, in every cycle from the third after a start has landed and
from the sixth after hold has fallen at the client, that the room the selector
registers is no larger than the rule's.

An offer stands for one core cycle. Its valid is masked in that cycle if its
gate has closed, or hold has risen over a preemptable offer, since the
decision, so no preemptable start is ever taken while ``gsc_hold`` is high. It
is also masked if the frame no longer fits the close or hold time of that
cycle. A masked offer lapses, and the class is decided again.

The gate times enter the offer cycle late (500 ps input and output delays
leave 667 ps to ``start_valid``), so that check is kept shallow. The close
time of the offered class is picked by the one-hot class select of the offer
register, not by the class index. A gate time ``u`` passes when ``15 u + a -
late`` is not negative, where ``a`` is the 3 cycles of age (75 units) and
``late`` the offered end with its lag. The selector forms it as ``16 u + ~u +
~end + base``, where ``end`` is the offered end and ``base`` is ``a + 2`` less
the lag, both from registers. Two carry-save steps take the four terms, the
terms from registers in the first, and one carry chain gives the sign. This is
the same test as ``late <= 15 u + a``, with no adder between a gate time and
the carry chain.

When the offered class is
open only early (``gsc_open_early``), the offer carries ``gsc_open_time`` as
its release time, placed in whole seconds. The scheduler gives only bit 0 of
the opening's seconds. An opening lies within a second of the core time at the
offer, so a bit 0 that differs from the core time's means the next second when
the nanoseconds are smaller, and the previous one otherwise. The offer register
keeps the low 24 bits of the seconds with a carry or borrow into the high 24,
which are finished on the way to the buffer. The seconds are fixed before the
start is taken, so a time step while the frame is read cannot move its
release.

The buffer takes an offer when the port is enabled both in the offer cycle and
in its registered view, the port is not aborting in that view, the offered
path's context is free and the head of the offered queue is valid. The selector decides only on a free context and a
valid head, the context is made busy only by a start of this selector, and a
head is lost only to a dequeue by this selector or to a flush while the
buffer sees the port disabled. A disabled cycle raises the transmit bridge's
abort in the next cycle, so the buffer refuses a start made over a flush on
its abort as well. ``pgt_start_ready.sby`` proves this by k-induction for one
selector and the read engine, with queue heads that change only in those
ways, and covers the refused offer in the first cycle of an abort. The enable
of the offer cycle is applied around the read engine in ``pgt_buffer`` and can
only refuse an offer, so it lies outside the proof. It is needed because the
selector does not mask an offer with the enable in the cycle the enable
falls, and the registered view is still high then.

The abort level of the transmit bridge comes from the reset synchronizer of its
core side, whose net resets every core-side flop of the bridge. The selector
samples it in a flop of its own before any start logic uses it, so that net
ends at one data pin per port. An offer can therefore still be made in the
first cycle of an abort, and the buffer, which refuses starts on its own
registered copy, never takes it. The offer lapses and its frame stays queued.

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
     - 78
     - Release time of a timed start, the 48-bit PTP seconds above 30 bits of
       nanoseconds (``PGT_RELEASE_FULL_WIDTH``)
   * - ``ctx_timed``
     - 16
     - Per context, a busy context holds a timed frame
   * - ``txw_timed``, ``txw_release``
     - 1, 78
     - Release of the frame whose header word is on the transmit bus

Transmit bridge
---------------

The core side of ``pgt_tx_bridge`` takes the header word of each frame and
applies the R-tag edit of the port role. It shifts the data words by six
bytes around byte 12, or byte 16 behind a VLAN tag. Each path has its own
edit stage, word FIFO and descriptor FIFO, because the words of the two paths
arrive interleaved. The edit stage writes both FIFOs straight from its input
register. A word that is not written returns its credit at once. A slot freed
on the port side returns one through a Gray count. An insert that adds a word
keeps the header's credit for it, so the buffer never holds more credits than
the FIFO has words.

The word FIFO of a path holds the path's credit loop at the port's rate. A
credit leaves the read engine with a word and comes back when the port side
pops that word. Around the loop are the longest read wait of 132 ns, about 9
core cycles of read pipeline, crossing and credit return (15 ns), and about 4
port cycles of synchronizer and Gray count (26 ns at 10G, 32 ns at 1G). While
the loop runs, the client goes on taking the words already there, so the FIFO
needs the loop time in words plus the word that is being sent. The Gray-coded
FIFO takes a power of two.

=========  ==========  ==============  ===============  ===========
Port       Word time   Credit loop     Words needed     Word FIFO
=========  ==========  ==============  ===============  ===========
10G (0-1)  12.8 ns     about 173 ns    13.5 + 1         16
1G (2-7)   128 ns      about 179 ns    1.4 + 1          4
=========  ==========  ==============  ===============  ===========

The read engine starts each path with as many credits as its FIFO has words
(``PGT_TXF_CREDITS_XG`` and ``PGT_TXF_CREDITS_GE``). The descriptor FIFO holds
one entry per frame that is not yet presented. A frame takes at least four
words after any R-tag edit, and a header needs a credit to be read, so a path
has at most one frame per four words of its FIFO that waits whole, plus one
whose header has arrived before its words. One more entry covers the slot that
the write side still sees as used while the pop crosses. That makes 6 at 10G
and 3 at 1G, rounded up to 8 and 4.

The port side presents a frame once 12 words (10G) or 2 words (1G) of it are
in the FIFO, or the whole frame if it is shorter. This preload covers the
longest read wait of 132 ns. Beats leave the FIFO head with no register of
their own (at 10G the head is the register file output), so the first beat
appears 2 core cycles plus 2 to 3 port cycles after the last preload word is
read. If the FIFO runs dry, or the core is
reset or the port disabled in mid-frame, the next beat carries ``last`` and
``error``, and the rest of that frame is discarded.

A preemptable frame is presented only after every express frame of the port
whose start was taken before its own has presented its first beat, so that a
preemptable frame admitted behind an express frame that waits for its opening
cannot reach the wire first. The read engine fetches the two paths
independently, so a header can reach the bridge before the header of an
earlier start of the other path. The order is therefore taken from the starts
themselves (``egr_start_taken`` and ``egr_start_path``, the selector's accept).
The core side counts the preemptable starts, and the express starts since the
last preemptable start. An express start takes the first count, a preemptable
start the second, and each count waits in a register of its path until the
frame's header writes its descriptor, which carries it across with the other
fields. The read engine holds one frame per path, so the header always comes
before the next start of its path, and the bridge checker asserts it.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Register
     - Domain
     - Meaning
   * - ``txb_preempt_starts``
     - Core
     - Preemptable starts taken
   * - ``txb_express_since``
     - Core
     - Express starts taken since the last preemptable start
   * - ``txb_start_order``
     - Core
     - Per path, the count of the last start, until its descriptor is written
   * - ``txb_preempt_index``
     - Port
     - Preemptable frames presented
   * - ``txb_express_order``, ``txb_express_seen``
     - Port
     - Preemptable count of the last express frame presented, valid while it
       is at or above the preemptable frame at the head
   * - ``txb_express_run``
     - Port
     - Express frames presented with that count

Express frames are presented in start order, so when the preemptable frame
with index ``h`` is at the head, every express frame that counted fewer than
``h`` preemptable starts has been presented, because the frame before it
waited for them. The head waits only for the express frames that counted
exactly ``h``, and its descriptor holds how many were started. It may go once
an express frame with a higher count has been presented, or once the run of
express frames with count ``h`` has reached its own number. A frame that waits
blocks its start in ``pgt_tx_port`` like a release. The counts are
``TXD_DEPTH_LOG2 + 1`` bits wide (4 at 10G, 3 at 1G) and wrap. At most a
descriptor FIFO of frames and one more in the core are started and not yet
presented on each path, so the distances compared stay below the wrap.
Because the last express count is dropped when the head moves past it, the
compare never reaches back to an old count, however long a preemptable frame
waits behind a paused one. The port side updates its counts at the edge that
takes the express frame's first beat, so the preemptable frame follows one
port cycle later at the earliest. A disable, a port transmit reset or a core
reset clears the counts on both sides together with the FIFOs, and the core
side leaves reset last, so no start is counted before the port side is ready.
The frames cut by the reset are lost with their counts. The bridge checker
asserts the order at every first beat of a preemptable frame against its own
count of the starts.

A frame is counted in TX_EXPRESS or TX_PREEMPT when its last beat transfers
without the error flag. The port side counts these per path and carries each
one to the core through a pulse synchronizer, as it does for underruns. The
counts and their synchronizers are reset by the core reset alone, so a count
on its way survives a port transmit reset or a disable that follows the last
beat at once. A frame that has been read whole but is cut while it waits in
the FIFO, for its release or behind a stalled client, is not counted.

Each path holds one egress timestamp record in the port domain until the
record FIFO takes it. A flag notes which of the two held records is older, and
the older one is written first, so records cross in the order of their first
beats. Records of both paths loaded in the same cycle go express first. A
record offered to a full FIFO stays offered until it is taken, as the FIFO
handshake requires.

The release time of a timed frame arrives in whole seconds beside the header
and travels in the frame's descriptor. The port side compares the release with
the port's time follower in three registered steps. The first forms the
nanosecond difference and the seconds difference in two halves. The second
tells from these whether the release lies in the same, the next or the previous
second of the follower and corrects the gap by one second, or marks it far. The
third decides. A far release has passed or lies more than a second ahead after
a time step, so it is due at once. The result is three port cycles old, and
the beat is sampled at the end of the cycle in which it is shown, so the frame is
presented once the gap is at most 3.5 port cycles (22 ns at 10G, 28 ns at
1G). Its first beat then falls on the port edge nearest the opening. The
decision is used only after the descriptor has been at the head for three
cycles and the follower has shown a continuous time for as long. The age count
restarts while the follower holds no time and in the cycle of
``port_time_step``, so a decision taken on the time before a step is dropped
and taken again on the new time three cycles later. A frame is presented at
once when its release has passed, when the follower holds no time, or when the
release lies more than 4,096 ns ahead. A legal release is at most ``L_max``
ahead, so a larger gap can only come from a time step, and the path must not
wait for it. Because the decision is three cycles old, such a frame can start
when its release lies up to three port cycles less than 4,096 ns ahead. A
frame without a release time is presented as soon as its preload is in.

Note that egress selection places the seconds with the core time of the offer
cycle. An offer made after ``ptp_step`` but before the scheduler has closed the
gates for realignment can carry an opening of the old time, and a step of a
second or more then places that release in the wrong second.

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

FRER unit
---------

The FRER unit (``pgt_frer``) sits between the commit arbiter and the buffer
manager. Every commit record passes through one seven-stage pipeline that
accepts an operation per cycle, so a stream of commits is never slowed. The
same pipeline carries software commands, the timeout scan and the clear after
reset, one operation per cycle in this priority: clear, commit, command, scan
visit. Commits with a bad status or without a stream hit take a slot but read
and write nothing.

The state of each handle is one 104-bit word in a 1R1W RAM: next generated
number, recovery number, 32-bit history, remaining ticks, TakeAny and the
configuration. Its nine counters and a latent balance are one 320-bit row in
a second 1R1W RAM. The balance counts passes less discards since the last
latent test of the handle. It equals the specified difference of
``PASSED - DISCARDED`` and its base modulo 2^32, so the test needs a single
magnitude compare and no subtraction.

.. list-table:: FRER pipeline
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Admission and state RAM read
   * - 2
     - State word taken from stage 4, stage 5 or the RAM, newest first
   * - 3
     - Recovery step on the word, with the stage 4 word forwarded; number or
       discard status written into the record
   * - 4
     - State write; record into the output queue; counter RAM read; empty
       history positions that leave the window are marked
   * - 5
     - Counter row taken from stage 7, stage 8 or the RAM; marked positions
       counted for LOST
   * - 6
     - Counter adds and latent test, with the stage 7 row forwarded; counter
       selected for a read
   * - 7
     - Counter write, command answer and latent pulse

Each RAM has the read-modify-write shape of the pipeline model in the model
checking document, and both are built from one module, ``pgt_frer_forward_ram``,
which holds the RAM and its forwarding. An operation takes the word of the operation one ahead
directly at its compute stage, and the words of the operations two and three
ahead at its data stage. A read of the word being written in the same cycle is
not issued, and the word comes from the copy kept for one cycle after the
write. Scans, commands and the clear forward exactly as commits do. The
recovery step needs one 16-bit subtraction. Its window tests and shifts use
only the low five bits of the distance, once the high bits are known to be all
zeros or all ones.

A commit record leaves on ``out_valid`` four cycles after it was accepted,
through an eight-entry queue. ``in_ready`` stays high while the records in
stages 2 to 4 and those in the queue leave room for one more, so a buffer that
takes a record every cycle sees one every cycle. A command enters the cycle
after ``frer_cmd_valid`` and ``frer_cmd_done`` follows six cycles later. A
command waits only for the scans of earlier ticks to pass its handle, so it
always sees the visits of every tick that arrived before it. While it enters,
``in_ready`` is low for that one cycle.

.. list-table:: FRER storage
   :header-rows: 1
   :widths: 30 20 50

   * - Array
     - Size
     - Implementation
   * - Stream state
     - 256 x 104
     - ``pgt_ram_1r1w``, four 128 x 64 register files in ASAP7
   * - Counters and balance
     - 256 x 320
     - ``pgt_ram_1r1w``, ten 128 x 64 register files in ASAP7
   * - Output queue
     - 8 x 114
     - Flops

The scan takes every tick into a counter of up to 15 waiting ticks and visits
the 256 handles in order in cycles that no commit or command uses. Every
``FRER_LATENT[15:0]``-th scan also runs the latent test. After core reset the
unit writes the initial word and a zero row to every handle in 256 cycles.
During that clear ``in_ready`` is low and a command waits, so the first
commit after reset can be held for up to 256 cycles. ``frer_busy`` is high from
the cycle in which a commit, a tick or a command arrives until no operation,
waiting tick or queued record is left. Note that ``in_ready``
and ``out_valid`` are gated by ``rst_n`` directly, because the flops behind
them are not yet defined before the first clock edge in reset.

Register file
-------------

The APB slave registers its read data and error response in the setup phase,
so every access completes in its first access cycle without wait states. A
counter read starts its RAM read in the setup phase instead, and its data
reaches ``prdata`` from the counter unit in the access phase. The
strap is captured in the first core cycle after reset, and ``pready`` stays low
in that cycle so that no access can see the port-role and non-stream-mask
values before they are loaded. An access phase that waits in that cycle
samples its read data, error response and counter read again, because its
setup phase may have fallen in the last cycle of reset. Table and FRER commands run as one-cycle
requests to their units, with a busy bit that software polls. 
Each per-port event counter keeps its low bits in flops (16 bits for
RX_OCTETS, 10 for the others) and its high bits in a counter RAM, which holds
the pair {high + 1, high} for every counter. An event adds to the low part in
its own cycle, and a carry out of it sets a flag. A sweep visits one counter in
every cycle in which software does not read, and for a flagged counter it reads
the pair, writes {high + 2, high + 1} two cycles later and clears the flag. A
sweep takes at most 240 cycles, and a low part carries at most once in 1,024
cycles, so no carry is lost. A read takes the RAM in the setup phase together
with the counter's low part and flag, and the access phase returns the low
part beside high or high + 1, with no add. A read of the word that the sweep
writes in that cycle takes the word before the write, which matches the flag
sampled with it. A pair that was never written reads as high 0, so the RAM
needs no clear after reset.
Egress timestamp records are taken one at a time from each transmit bridge
into a holding register, which reading DATA3 frees. DATA3 reads 0 while the
register is empty.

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

Note that the receive bridge of every enabled port holds a spare cell, and the
bank that holds it cannot sleep. A disabled port returns its spare, so only
ports in use keep banks awake. When several ports are disabled together, the
spares come back through the commit path one at a time, and a bank that
empties earlier starts its hold-off earlier and sleeps first, whatever its
number. After the ports are enabled these cells are in
bank 0, which the reset marks keep awake anyway. After heavy traffic they can
sit in any bank and keep it awake.

Every unit in the core runs on one of the 21 slice clocks. ``pgt_power_ctrl``
holds the enables, one ``pgt_clock_gate`` per slice, the FRER scan tick and the
aging interval counter. An enable is a flop that is set by the work signals of
its slice and stays set for a short hold time after them, to cover pipeline
stages that the work signals do not show. Every enable is high out of reset,
so the table clear and the strap capture run, and ``test_en`` holds them all
high.

The hold times of the gate scheduler and the register file are derived from
their pipelines. The ingress, egress, lookup, FRER and buffer holds are not
derived, and only the bound power checker tests them.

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
       frame in the selector, words in the transmit FIFOs, frame count in
       the crossing, change of ``txb_abort``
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
     - ``gsc_wake``, an entry fetch in flight, and for 13 cycles after them
       a time step, a queue not empty, a commit or realignment pending and
       an APB access
     - 0
   * - Register file
     - APB access, timestamp record waiting, underrun event, command issued
       or outstanding, any ingress, egress, lookup, FRER or buffer slice
       enabled, and the gate scheduler enabled while a swap is pending or
       armed
     - 2

The gate scheduler has no hold after ``gsc_wake``, because an engine whose view
or next set is not in place, or that has a fetch in flight, reports an event
due now, which keeps ``gsc_wake`` high until the fetch is done and the next
event has been posted. An engine with a fetch in flight also keeps the slice
clocked directly (``gsc_fetching``), because a fetch made ahead of an entry end
can start after the last event that the wake compare has seen. Every other
work term can change the events of a port, so the slice runs for 13 cycles
after it. That covers the engine's view (5 cycles), the event reduction (3),
the reduction over the ports (2), the posting stage (1) and the wake compare
(2), and also the 8 idle cycles after which the scheduler clears its close
times.
The register file hold covers the counter sweep, which writes a word two stages
after it reads it.
The bound power checker asserts that no posted gate event comes due while the
gate scheduler sleeps, and that every running port holds its next set when the
gate enable falls. It also asserts that the gate scheduler stays clocked for 11 cycles
after the last queue empties, so that the scheduler can clear its close times.

The gate scheduler sends the register file one event, the swap pulse
(``gsc_swap_done``), and it comes only from a port whose swap is pending or
armed in the cycle before. The register file therefore follows the gate
scheduler enable only in that state. A gate event alone does not clock the
register file.

The register file is the one exception to the registered enable. Its gate also
opens while ``psel`` is high, because the APB slave starts counter reads and
registers the read data at the edge that ends the setup phase, and an access
phase never waits. The gate latch passes ``psel`` only while ``clk`` is low,
when the gated clock is low anyway, so a glitch on ``psel`` cannot make a clock
pulse. ``psel`` therefore needs only the enable setup time of the clock gate,
like any other APB input, and the synthesis constraints time it with the same
input delay. It does not have to come from a flop in the APB master. Note that
a hold violation at this gate would shorten a clock pulse rather than corrupt
one bit, so the hold check of ``psel`` against the gate (minimum input delay 0)
must be met after place and route, which has not been run.

Every transfer between two slices is masked with the enables of both sides,
so a handshake completes only at an edge that clocks both. A pulse from a
slice is masked with that slice's enable and is therefore seen exactly once.
The consumer of a pulse is clocked because it either waits for it (a lookup
response, a cell answer) or has the producer's work in its own (the register
file for events, the egress slice for read words). Strobes from always-on
logic (aging tick, scan tick, time step, underrun events) are held until their
slice is clocked. A transmitted frame is counted at its client, and the MAC can
hold its last beat long after the last word has left the transmit FIFO, so the
transmit bridge raises a level from the edge that takes that beat until the
pulse synchronizer has delivered the count. The level reaches the core a port
cycle ahead of the count, and it keeps the egress slice, and with it the
register file, clocked. The receive FIFO read side, the transmit FIFO write side, the
reset synchronizers and the time followers stay on the free-running clock, and
a FIFO takes a pop or a push only in a cycle whose slice enable is high.

In simulation the gated clock is ``clk`` ANDed with a latched enable. Verilator
evaluates this clock in the same step as ``clk``, so a flop on a gated clock
samples the value from before the edge, like every other flop. The lib test
``pgt_clock_gate_tb`` checks this in both directions.

``port_clk_en[p]`` rises in the cycle after ``PORT_ENABLE[p]`` is set. After
the bit is cleared it stays high until the transmit side reports its abort, 40
more core cycles have passed and both transmit clients are idle. A frame cut by
the disable stays open at its client until the MAC takes the error beat, which
a MAC merge sublayer that holds ``tx_p_ready`` low can delay for any time. The
transmit bridge registers the idle level of its clients (``clients_idle``) in
the port clock domain and passes it to the core through a two-stage
synchronizer. The 40 cycles outlast that crossing (at most 8 core cycles at
1G), so an idle level from before the abort is never used. The power checker
asserts that ``port_clk_en[p]`` falls only while the synchronized level shows
both clients idle.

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

The annotated RAM is built from slices of one macro column (64 bits of the
word), and each slice registers its read and write access, so the request
logic ends at a register and not at the macro pins. Synthesis merges the
copies of the six slices of equal width into one, whose registers then drive
48 macros. A read returns its word two cycles after the request, and
the reader, the realignment and the pass are built around that latency.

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
Unheld flags         Close flags and hold rise flag of a leading entry when no
                     hold is carried into it
Carry kept           No entry from entry 0 up to this one holds, releases or
                     ends a silent run
Carry kept always    No entry of the list, with the wrap from the last entry
                     reached to entry 0, holds, releases or ends a silent run
===================  ==========================================================

Programmed hold is high from ``HOLD_ADVANCE`` before each set-and-hold entry
until the start of the first set-and-release entry after it, and the hold
intervals of several set-and-hold entries add up. A release entry that falls
between a hold's early rise and its set-and-hold entry therefore does not drop
it.

The leading entries of a list (those before its first set-and-hold or
set-and-release entry) carry the hold of the previous cycle. In the first cycle
after a swap that hold is usually absent, so the pass also stores their close
flags as they are without it. Every other entry stores the same flags twice.

Entry reader and event sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each engine asks for one entry at a time: the current one after a swap or a
realignment, otherwise the next one. The reader picks a port round robin every
second cycle. It reads the entry and, when the request carries a swap, entry 0
of the other bank in the next cycle. Without a swap that bank may be under a
commit pass, which can write the same word in that cycle. Seven cycles later
it hands the engine an event set with the entry start and end (PTP format) and
these offsets from the start: entry length, LPI view switch, hold rise and one
close time per class. The engine derives the opening lead point, the view
switch and the hold view switch from the length and the hold rise with the
leads of its port. The reader takes the entry from the list without a register
of its own, so the read latency of the slices adds no cycle to a set. With the minimum interval of 512 ns the next set arrives long before
the ``L_max`` lead of the following entry begins, even when all ports step at
once.

While a swap is armed, the reader caps every set with the new list. If the base
time falls inside the entry, the entry ends there and its next gates are those
of the new entry 0. A close at or after the base time, and a hold rise or
silent run end after it, is replaced by the base time plus the value of the new
entry 0. A window that ends at the base time and one of new entry 0 are then one
window, so no gate closes because of the swap itself. The hold rise of a
set-and-hold entry 0 is negative, so hold rises its advance before the base
time. The advance of a later set-and-hold entry is cut at the base time. A
silent run cut or lengthened by the swap is judged again for low-power idle,
and so is a leading silent run in the first cycle after a swap, which has no
wrapped part yet. Such a run is judged with the part of the old list's silent
run that ends at the base time, which the reader keeps per port from the entry
that the swap cuts. An entry of that first cycle that a later commit reads
again is judged the same way, with the threshold of its own list. The entry
that the swap cuts is also marked when the old list has raised its hold before
the base time, so that the engine carries that hold into the new list. The
close flags of the new entry 0 are taken with and without a carried hold
together, because the reader does not know which applies. No modulo is used on
the swap path.

Port engine
~~~~~~~~~~~

The engine holds the current set and the next set. Every cycle it computes the
time elapsed since the current entry start from ``ptp_time`` (one stage for
the input register, three for the difference, one for an entry change in
flight) and compares it with the offsets of the set. All outputs are
registered, six cycles (10 ns) after ``ptp_time``. The opening and
synchronizer leads below round those 10 ns up to 12 ns.

The next set keeps its event times only as offsets from the current entry
start, which the engine needs for its comparisons anyway, together with one
flag per time that marks it as never. At the entry change the engine takes
them back by subtracting the current entry length.

The close and hold times (``gsc_until_*``) are not given a fixed lead. The
scheduler measures how far ``ptp_time`` has moved since the sample the engines
use, from the ``ptp_time`` of two cycles before the outputs are shown, and
adds 4 ns for those two cycles, the most that ``ptp_time`` advances in them at
600 MHz. Each engine subtracts this lead from its close and hold offsets in
the output stage. A close or hold time is then exact or 1 ns short, as the
Guard bands section of the specification allows, however the whole
nanoseconds step. The lead keeps that bound for a core clock from 500 to 667
MHz. For four cycles from a step of ``ptp_time`` the lead
cannot be measured and takes its largest value (255 ns), so the close and hold
times can only be short until the realignment forces them to 0.

====================  ==================  ==================  =================
Lead                  10G ports           1G ports            Applied to
====================  ==================  ==================  =================
Opening               406 ns + 12 ns      411 ns + 12 ns      ``gsc_open``,
                                                              ``gsc_open_early``
Synchronizer          13 ns + 12 ns       16 ns + 12 ns       ``gsc_hold``,
                                                              ``gsc_lpi``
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
gates of the entry after it open at their own lead point, but only while no
opening of the next entry is shown. ``gsc_open_time`` carries the end of the
current entry, or of the next entry when only later openings are shown. A
port has one opening time, so a later opening shown together with a nearer
one would be released at the wrong time. It is shown once the nearer one has
passed, with less lead. The nearer one counts as passed once the entry end,
less the 12 ns of the pipeline, is reached, because the entry change itself
comes that much later. If the next set has not arrived when the current entry
ends, every gate of the port is closed until it does. The entry that a swap cuts
is the exception, because it already carries the gates and closes of the new
entry 0, which then stay in force.

The engine also holds a third set, the one after the next set. Once
``ptp_time`` is within 16 ns of the current entry end, the engine fetches it.
After a stop of the slice clock this is the first clocked cycle, so the fetch
runs while the elapsed time catches up, and at the entry change the third set
moves into the next set without a fetch. If the fetch lands in the cycle of the
entry change, it goes straight into the next set. The third set keeps no start,
because it starts where the next set ends. The engine compares only the
low 16 bits of the end and of ``ptp_time``, because a set fetched too early
only waits. While a swap is armed the engine makes this fetch at the entry
change instead, because the set could end at the base time.

A swap can cut an entry a nanosecond after it starts, far less than a fetch
takes. So once the cut entry is the next set, the engine fetches entry 0 of the
new list into the third set at once. Two entry changes can then lie
within the three cycles of the difference, so the elapsed time subtracts the
lengths of every entry stepped over in that span.

``gsc_until_close`` is the close time of the class's window less the time
elapsed. It is 0 for a closed class, while the port realigns, and while the
scheduler's close times may be stale:

* from the ninth cycle in a row in which every queue of the switch is empty,
  so that the values frozen while the slice clock is stopped are 0, and
* for 8 cycles after a queue becomes non-empty when every queue had been
  empty for 8 cycles or more, because the slice clock may have stopped and
  the elapsed-time pipeline must refill.

While any queue holds frames, the value is never forced to 0. It falls as time
passes, and it can drop when a swap is armed or the port realigns. The values
are cleared at the same idle count that starts the refill, because the output
register shows in the first busy cycle what was taken in the last idle one. A
clear after fewer idle cycles would show 0 for a cycle when a queue fills after
a short gap. This relies on the power control keeping the scheduler slice
clocked for at least 11 cycles after ``q_port_busy`` falls.

``gsc_until_hold`` is the time to the next hold rise, less the measured lead,
and 0 in a silent entry or while a hold is carried. It is taken from the same
set as ``gsc_hold``. When a set-and-release entry comes next, hold falls at the
view switch point, ahead of the entry change, and from there the value counts
to the rise that the next set carries. Taken from the current set, it would
read 0 with hold low until the change lands.

A class that the next entry closes can reopen at that entry's end within the
opening lead, for example when a swap cuts the next entry short. The class is
then shown open across the entry change, and from the end of the current entry
its value counts to the close of the reopened window, which the next set
carries, instead of showing 0 until the change lands. The engine switches once
the elapsed time reaches the entry end less 10 ns, the age of the time sample
behind a registered output. It does not use the 12 ns lead of openings,
because a value that rose before the entry end would exceed the time to the
close of the window in force.

Hold and LPI are taken from the current set, or from the next set once the
view switch point is passed. A hold carried over a swap falls at the new
list's first set-and-release entry or at the end of its first silent run. This
also applies to a hold that the old list raised within its advance of the
base time for a set-and-hold entry that the swap cuts off. The close flags
come from the unheld copy while no hold is carried.
While a swap is armed, every close of the port is flagged for the whole-frame
rule, because a hold chain that crosses the base time would need the new
list's silent runs.

The engine also records whether a hold was carried into the list at its swap,
and the start of the list's first cycle. A realignment within the same list
restarts the carried hold when it is still high at the new time. In the first
cycle after the swap that is the case when the loaded entry's carry kept flag
is set, and in a later cycle when its carry kept always flag is set. A
backward step into the first cycle therefore raises a carried hold again
before the entry that ended it, as the schedule does.

Commit, swap and realignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the commit write a second time adder forms the earliest base time ``E``,
the write time plus the commit lead of 8,000 ns, with the operating list's
wake lead added when the port's ``gsc_lpi`` is high. The commit takes a
``CYCLE`` with bit 31 set as 2^31 - 1 ns. After the pass, the modulo unit
computes ``1 s mod C`` for the list and, for a base time before ``E``,
``(E - B) mod C``. The base time then moves to ``E + C - position`` (or ``E``
when the position is 0). CTRL bit 1 stays set until the engine holds a set capped by the armed list, which is
some 20 cycles after the pass. A port without a list runs an open pseudo entry
up to the base time, so frames started before the first swap already fit the
new list's closes and hold rises ahead of a set-and-hold entry 0. At the base
time the engine steps into entry 0 of the new
bank, pulses ``gsc_swap_done`` and the bank flips.

A time step freezes every port with an operating list, an armed swap or a
pending commit (gates closed, LPI low, hold kept) and realigns them one after
another from port 0. A port whose commit is still pending is passed over until
CTRL bit 1 falls, and the ports after it go ahead. For each port a time
difference unit gives the gap from the time just after the step to the armed
base time. When that gap is less than the commit lead (with the wake lead added
when ``gsc_lpi`` was high at the step), the swap happens at the realignment and
the modulo unit finds the position from the armed base time. Otherwise it finds
the position from the engine's current cycle start. The position is found
among the entry offsets by bisection (seven reads at most, four cycles each),
and the engine
restarts from that entry. The modulo unit runs the nanosecond residue and the
seconds in parallel, one bit per cycle, so a port takes about 84 cycles. Only a seconds
count of more than 30 bits since the cycle start (a step of decades) adds one
cycle per further bit.

Wake comparator
~~~~~~~~~~~~~~~

Each engine reports the time from its sample of ``now`` to the nearest event
still ahead: an entry end, a hold rise, an LPI end, an early opening window
that opens a gate, and the view switch when hold or LPI differ across it.
Every engine takes its sample in the same cycle, so the times compare directly.
A reduction in two steps of three finds the nearest, and one stage adds it to
the sample of ``now``, which is delayed with the engines. An event in a
later second than the sample is posted at the last nanosecond of that second,
which costs one early wake a second and needs no carry into the seconds. The
result is ``gsc_next_event``, 10 cycles after the sample. A commit or a pending
pass reports the current time. ``pgt_gate_wake`` adds a lead of 12 ns to
``ptp_time``, compares it with the event in three parts over two stages, and
raises ``wake``. The lead covers the comparator and the registered enable, 6
cycles of at most 2 ns, so the slice is clocked in the cycle in which
``ptp_time`` reaches the event. It also raises ``wake`` on ``ptp_step`` and for
15 cycles after it.

A new event takes two cycles to pass the compare, and in those cycles ``wake``
still follows the event before it. The scheduler therefore toggles
``gsc_far_toggle`` with each event that it posts at least 48 ns past its
sample, and ``pgt_gate_wake`` ignores its compare in the two cycles after a
toggle. The sample is at most 11 cycles old, so such an event lies more than
24 ns ahead and its own compare stays low in them. The slice enable then falls
in the cycle after the post. In the first 9 cycles after the slice clock
restarts (``gate_woken`` from power control) or after a time step, the
pipeline still carries older samples, so no post toggles.

An entry edge of a list with no hold or LPI change keeps the slice clocked for
about 16 cycles: 1 or 2 before the edge, about 8 for the fetch of the set after
the next one, which starts in the first clocked cycle and overlaps the 5 cycles
of the view, and 6 to post the next event. An early window that opens a gate
costs about 13 cycles, because it needs no fetch.

Edges of different ports share a wake when they lie within about 20 ns of each
other. A later edge that is less than 48 ns past the sample gets no
toggle, so the enable falls two cycles after the post, and the slice is clocked
again as that edge comes due. With the ports' edges about 40 ns apart, the
slice therefore sleeps only a few cycles between them, and a wake costs about as
many cycles as the spacing.
