==============================
Rockport-TM Specification
==============================

1 Design
========

Rockport-TM is a 210 Gb/s shared-buffer traffic manager for a campus
aggregation switch. It manages cell pointers and packet descriptors and never
touches payload. The packet buffer holds 16,384 cells of 256 bytes (4 MiB), and
the block owns their pointers. Build A serves 18 ports with 8 egress queues
each (144 queues), and build B serves 4 uplink ports with 16 queues each.
Packets are admitted against shared-buffer thresholds, linked into per-queue
lists, scheduled by three-level hierarchical deficit round robin (HDRR) and
handed to the egress reader one cell at a time. Two priorities per port are
lossless under priority flow control (PFC), guarded by a pause-storm watchdog.
Multicast packets are stored once and referenced by one copy entry per
destination.

The block runs on one clock (``clk``, 384 MHz) with one synchronous
active-low reset (``rst_n``). It sustains one cell enqueued and one cell
dequeued per cycle. With 64-byte frames at full load, build A carries
312.5 Mpps, which leaves 19% headroom at 384 MHz. The ports are given in the
Rockport-TM Interface document, which also fixes the channels between the
units.

The units are listed in the table below.

.. table:: Units

   ==========  ==================================================================
   Unit        Function
   ==========  ==================================================================
   rp_tm       Top level: build parameters, unit instances and wiring
   rp_admit    Request checks, buffer accounting, drop and ECN-mark decisions,
               XOFF levels
   rp_bufmgr   Grant sequencer, free list, link RAM, descriptor RAM with
               reference counts, release walker
   rp_mcast    Copy pool and copy RAMs, one copy per cycle, unicast pass-through
   rp_qmgr     Per-queue linked lists with head, next, tail and counts
   rp_deq      Per-port packet contexts, cell walk, egress credits, m_deq
   rp_sched    Port calendar, class-group DRR, queue DRR, strict priority
   rp_pfcwd    Pause-storm watchdog scan, drop mode and restore
   rp_csr      APB4 registers, shadowed quanta, event counters
   ==========  ==================================================================

2 Builds
========

Both builds come from one source and differ only in top-level parameters. A
third parameter set exists for formal proofs. The port speeds below set the
reset calendar and the line rates that the tests measure.

.. table:: Builds

   ==============  =================================  ==============  ==========
   Item            Build A                            Build B         Formal
   ==============  =================================  ==============  ==========
   Ports           18 (16 at 10 GbE, 2 at 25 GbE)     4 at 50 GbE     4
   Queues/port     8                                  16              2
   Class groups    4 of 2 queues                      4 of 4 queues   1 of 2
   Cells           16,384                             16,384          32
   Copy entries    4,096                              4,096           8
   Priority map    queue q has priority q             q / 2           4 * q
   ==============  =================================  ==============  ==========

The highest-numbered queue of every port is its network-control queue.

3 Identifiers
=============

A cell pointer has ``CELL_W`` bits (14 in builds A and B). A packet is named by
its first cell, its packet ID. A queue entry is a unicast packet, named by its
packet ID, or a multicast copy, named by its copy index, and a copy flag tells
them apart. A queue descriptor (QD) holds the entry ID, the copy flag, the
packet length, the ingress port, the priority group and the entry's own ECN
mark (38 bits in build A).

Each queue's list is threaded through the RAMs. For a unicast entry the
successor QD sits in the link word of the packet's last cell, and for a copy
entry in the copy link RAM. Link words of other cells hold the next cell
pointer. No unit follows the successor of a queue's tail, because the queue's
packet count decides where a list ends.

4 Enqueue
=========

4.1 Requests
------------

rp_admit takes one request per cycle. A malformed request (section 3.2 of the
interface) is accepted and answered with one drop beat. A well-formed request
of L bytes needs n = ceil(L / 256) cells, at most 36. Ingress priority p uses
priority group p of its ingress port.

4.2 Ingress accounting
----------------------

Every ingress group (port, priority) selects one of four profiles. A profile
holds a minimum reservation, a headroom limit, an XOFF level and an XON level,
all in cells. Each group keeps three counts: cells in its minimum reservation
(``min_used``), cells in the shared pool (``shared_used``) and cells in its
headroom (``hdrm_used``). The block keeps ``shared_total``, the sum of every
group's ``shared_used``. The SHARED_USED register shows ``shared_total`` with
the shared cells released in the previous cycle not yet taken off. A priority
is lossless when its bit is set in the lossless mask (priorities 3 and 4 at
reset).

An arrival of n cells is placed as follows, where m is the part that fits in the
unused minimum, m = min(n, max(0, MIN - min_used)), and s = n - m.

1. With s = 0 the packet is placed in the minimum reservation.
2. Otherwise, if shared_total + s is at most the shared pool size, and the group
   is lossy or its XOFF (section 4.5) is low, m cells go to the minimum and s to
   the shared pool.
3. Otherwise, if the group is lossless and hdrm_used + s is at most the
   headroom limit, m cells go to the minimum and s to the headroom. Headroom
   that fills exactly on a packet's last cell is admitted.
4. Otherwise the packet is dropped. For a lossless group this is a lossless
   drop.

A release of n cells takes them from ``hdrm_used`` first, then from
``shared_used``, then from ``min_used``. Because the release works on the
stored counts, a profile change under traffic never corrupts the pool.

4.3 Egress thresholds and marking
---------------------------------

Each egress queue counts its cells (``qused``). A queue is lossless when its
priority is lossless. A packet with s > 0 is admitted to a lossy destination
queue only if qused + n <= alpha x (shared size - shared_total), where
alpha = 2^k and k runs from -4 to 3 per queue. A packet with s = 0 fits in its
group's unused minimum and skips the egress threshold, so a full shared pool
never drops traffic that a reservation covers. Lossless queues have no egress
threshold. A destination whose queue is in drop mode is dropped.

Every destination is checked in parallel. The packet is admitted to the subset
that passes, the ingress side is charged once, and each admitted queue is
charged n cells. A packet with no passing destination is dropped. A destination
is marked when qused + n exceeds the queue's mark level. A queue's cells are
released when its entry leaves the queue, at the pick or in a flush.

Decisions are pipelined at one request per cycle, and a decision in flight is
visible to the next request, so the result equals processing in request order.
The stages of a request accepted on s_enq in cycle t are listed below.

.. table:: Admission pipeline

   =========  ==============================================================
   Cycle      Stage
   =========  ==============================================================
   t + 1      Profile index of the ingress group and the queue select
   t + 2      Request checks, profile limits and egress limits, each less
              the packet
   t + 3      Decision on the stored counts and the charges of the request
              in the commit stage
   t + 4      Copy pool check and counter updates (commit stage)
   t + 5      Decision offered on m_dec, event pulses to rp_csr
   =========  ==============================================================

A stall on m_dec holds every stage, and a stall on m_grant holds m_dec. The
packet on m_grant and the two decisions behind it (on m_dec and in the commit
stage) keep the counts they were decided on, though the commit stage still
checks the copy pool in each cycle. The request in the decision stage is
decided again in each stalled cycle. Configuration registers are sampled as a
request passes, so a request in flight while a register is written can see the
old value or the new one.

Egress and copy releases are registered as they arrive and applied in the
next cycle. An ingress release takes one cycle more. It is registered in the
cycle r of its arrival, its group's counts are read in cycle r + 1, and the
new counts are written at the end of cycle r + 2. The decision of a request
accepted in cycle t therefore sees in the group counts every ingress release
that arrived in cycle t or earlier, and every egress release that arrived in
cycle t + 1 or earlier. The shared total that it compares with is the value
of SHARED_USED, which takes an ingress release off one cycle after the group
counts (from cycle r + 4), so the total reflects the ingress releases that
arrived in cycle t - 1 or earlier. During a stall the decision also sees the
releases of the stalled cycles.

The charge of a request is written to its group in the commit stage. When an
ingress release is written to the same group in the same cycle, the release is
taken from the stored counts first and the charge is placed after it. A charge
or release that follows a write to its group in the next cycle takes the
written counts, so updates that meet on one group in adjacent cycles are all
kept.

4.4 Drop and mark counting
--------------------------

A packet dropped whole (on ingress, by the copy pool, or because no destination
passed) counts one drop on every requested destination queue. A partly
admitted packet counts a drop only on the destinations that failed. A
malformed request counts only as a malformed drop. A lossless drop is a drop of
a lossless group's packet on ingress or by the copy pool. A packet of a
lossless group that fails on ingress is a lossless drop whatever its egress
checks, and one that passes on ingress but has every destination fail its
egress check is not a lossless drop. A copy-pool drop of a lossless packet
counts as a lossless drop and not as a copy-pool drop. Marks count once per
marked destination that is admitted, so a packet dropped whole, by the copy
pool included, counts no mark.

4.5 XOFF
--------

The XOFF of a lossless group is asserted when its ``shared_used`` is at or
above its XOFF level or any headroom is in use. It is deasserted when
``shared_used`` is at or below its XON level and the headroom is empty. Both
conditions are taken in every cycle from the current counts, levels, profile
selection and lossless mask, so a rewritten level or mask takes effect without
a change of the counts. The XOFF level must be above the XON level. Where both
conditions hold, XOFF is asserted. Lossy groups never assert XOFF, and a group
whose priority leaves the lossless mask deasserts it at once.

The placement of section 4.2 applies this rule to the counts that the decision
sees, with the charges in flight, so a decision never acts on an XOFF that lags
its own counts. ``xoff_tx`` changes one cycle after the stored counts that set
or clear it, and carries the OR of the group's XOFF and its copy XOFF
(section 8.4).

A group whose port and priority has a queue in drop mode has both XOFFs held
low on ``xoff_tx``. Inside rp_admit the group's XOFF keeps following its counts
and still governs placement, and ``xoff_tx`` shows it again when the queue
leaves drop mode.

4.6 Grants and appends
----------------------

rp_bufmgr takes admitted packets in order and grants one cell pointer per cycle
from the free list. As each non-first cell is granted, the previous cell's link
word is written with the new pointer. After the last grant the packet goes to
rp_mcast, which passes a unicast packet straight through as one append. rp_qmgr
appends one entry per cycle. Appending to an empty queue loads its head QD.
Appending to a non-empty queue writes the new QD into the link word of the tail
entry's last cell. Appending to a queue whose tail is its head also loads the
head's next QD, and that value overrides any read of the same word still in
flight.

The free list holds pointers in two LIFO RAM banks of pointer pairs, with a
small cache in flops. After reset a counter hands out never-used pointers in
order before any RAM pointer, so no RAM is initialised. A pointer freed in cycle
t can be granted from cycle t + 1.

5 Dequeue
=========

5.1 Picks and heads
-------------------

rp_sched names one queue per cycle at most. rp_qmgr pops the head and passes it
to rp_deq. If the queue's next QD is valid it becomes the head at once.
Otherwise the queue is in flight until its successor arrives. A new head that
is a single-cell packet or a copy, in a queue with two or more entries, has its
successor prefetched by one read, so a backlogged queue of single-cell packets
is picked at least once every 5 cycles. For a multi-cell head, rp_deq reads the
successor from the last cell's link word during its walk.

Each prefetch is presented to the link or copy link RAM from a request
register. When a new head arrives with its QD known in that cycle (a popped
next QD, a prefetch response or a head advance), no other queue waits for a
read and the register is empty or its read is taken in that cycle, the new
head's read is loaded into the register in that cycle and presented in the
next. Otherwise the prefetch arbiter loads it from the cycle after the head
arrives, and a read refused by the RAM stays in the register until it is
taken.

5.2 Cell walk
-------------

rp_deq holds two packet contexts per port, one in progress and one waiting.
Each cycle it sends one cell from a context that has its cell pointer and whose
port holds a credit. Cells of one port's packet leave in order and never
interleave with another packet of that port. Each port starts with 16 credits,
one per cell of its MAC's FIFO. A cell is sent only after the link read it
needs has been granted by the link RAM, and is freed at its m_deq handshake.
When a packet's last cell is freed, its ingress accounting is released.

5.3 Link RAM access
-------------------

The link RAM has 8 banks interleaved on the cell pointer's low bits, with a
write buffer of four entries in front. Reads take their bank first, and a
buffered write drains into a bank that has no read. The buffer counts as full
with three entries, because the grant sequencer and a tail link write can each
add one in a cycle. A full write buffer drains the entry in its lowest
occupied slot into that entry's bank, and the read it displaces is not granted
in that cycle. A walker read that has waited seven cycles goes ahead of both.
A read returns the newest value written in an earlier cycle. Every read is
granted by a handshake and answered exactly two cycles later, so a displaced
read is never mistaken for an answered one.

6 Scheduler
===========

6.1 Port level
--------------

The port level is a calendar of 64 slots, each naming a port, with a
programmable length. A port is eligible when it has a free packet context, at
least one credit and at least one eligible queue that section 6.3 lets it
pick. From the current slot the scheduler takes the next slot whose port is
eligible, so ports with nothing eligible are skipped and never evaluated. When
no port is eligible, the scheduler evaluates nothing and ``stat_sched_eval``
stays low. The search reads a per-port eligibility summary registered from the
status of the previous cycle.

A port that is evaluated in cycle t cannot be evaluated again before cycle
t + 4, because its step and pick are still in the pipeline. A slot of that port
which the calendar passes in this window is not lost. The port keeps it as a
claim and is evaluated ahead of the calendar in the first cycle after the
window in which it is eligible. An evaluation on a claim leaves the calendar
position where it is. A port holds at most 16 claims, one for each slot that a
port within the limit of one evaluation every 4 cycles can own. Its claims
lapse when it is found not eligible after its window and when a calendar is
loaded. Where several ports hold claims, the lowest port number goes first.

Each slot therefore gives its port one evaluation per calendar round, whether
the slots of a port are adjacent or spread, and the calendar needs no spacing
rule. With every port eligible, a port with k of the L slots gets k / L of the
evaluations, up to one evaluation every 4 cycles. For example, a calendar of
length 8 that holds port 0 in slots 0 and 1 and ports 1 to 6 in slots 2 to 7
gives port 0 two of every 8 evaluations and each other port one. Evaluations
that a port at this limit cannot use go to the other ports.

The reset calendar of build A gives each 10 GbE port 2 slots and each 25 GbE
port 5 slots, 42 in all, spread over the calendar. This gives every port about
23% more decisions than its 64-byte line rate needs, and credits then pace each
port to its MAC. Build B gives each port one slot.

Software changes the calendar through the CAL_SLOT and CAL_LEN registers. A
write is used by the search from the second cycle after the register block's
load strobe, and the search position is kept. Every claim lapses at the load,
because a claim stands for a slot of the old calendar. A claim held at the
strobe can still be taken in the cycle of the strobe and in the next cycle,
while the search still reads the old calendar. Slots passed in those two
cycles give no claim, and no port holds a claim in the second and third cycles
after the strobe.

6.2 Queue eligibility
---------------------

A queue is eligible when it is backlogged, not in flight, not flush-pending,
not paused and not in drop mode. A queue is paused when ``pause_rx`` of its
port and priority is asserted and it is not in drop mode.

6.3 Deficit round robin
-----------------------

Within a port the network-control queue has strict priority. It is outside the
DRR and is charged to no deficit. While it is in flight and neither paused nor
in drop mode, its port takes no DRR pick and is not eligible, so network-control
packets leave back to back. The other queues are served by DRR among the
class groups, then by DRR among the queues of the chosen group, with byte
deficits and programmable quanta at both levels. The rules below hold at both
levels.

1. A queue or group may be chosen while its deficit is positive. The packet
   length is then subtracted, and the deficit may go negative by less than one
   frame.
2. When the pointer moves to a queue or group, its quantum is added only if its
   deficit is zero or negative. A positive deficit left by an interrupted turn
   resumes that turn without a new quantum, so repeated short pauses never
   build up credit.
3. A paused queue is skipped and keeps its deficit.
4. A queue in flight with a positive deficit keeps the pointer, and its port
   takes no DRR pick until the head advance, so in-flight time never turns DRR
   into packet round robin.
5. When a queue or group becomes empty, a positive deficit is cleared. A
   negative deficit is kept until later quanta repay it, so an intermittently
   backlogged queue cannot take more than its share.

With these rules a backlogged group's bytes stay within its group quantum plus
9,216 bytes of its weighted share of the port's DRR service, and a backlogged
queue's bytes within its queue quantum plus 9,216 bytes of its weighted share
of its group's. Quanta of 9,216 bytes or more
let every replenishment permit a pick. Smaller quanta are legal and can cost
scheduler cycles.

6.4 Shadow quanta
-----------------

Software writes quanta into shadow registers and then sets the port's apply
bit. The shadow values of that port are copied into the active set at the
port's next round boundary, when its group pointer wraps, or at once if the port
has no backlogged queue. A queue that is paused or in flight counts as
backlogged.

7 Flow Control and Watchdog
===========================

7.1 Pause
---------

``pause_rx`` stops every queue of the port whose priority it names, unless the
queue is in drop mode. The MACs own the 802.1Qbb framing and the pause timers.
``xoff_tx`` carries the XOFF of each lossless group (section 4.5).

7.2 Storm detection
-------------------

The watchdog scans the queues with one pointer and keeps no per-queue
free-running counter. It visits one queue per cycle while any lossless queue is
paused and one queue per 16 cycles otherwise. The time base is one global tick
counter. For each lossless queue the watchdog stores a start stamp at the first
visit that finds the queue backlogged and paused. The stamp is cleared at once
when the queue is picked, and at a visit that finds the queue empty or
unpaused. A storm is declared at the first visit where the stamp is at least
the detection time old. For a backlogged, unpicked queue paused from cycle t
the storm event therefore comes no later than the detection time plus two
fast scan periods after t, and section 8.6 of the Rockport-TM Interface gives
the exact window. Pause is sampled into a sticky bit per port and priority
between visits, so a pause shorter than the scan gap still counts.

A visit reads the queue's state in one cycle, and the decision and the write
of the stamp and drop mode follow in the next. A pick in either cycle still
clears the stamp. The fast scan starts in the first cycle of a pause rather
than a cycle later from the sticky bit, so the pipeline keeps the storm
inside that window.

7.3 Drop mode and restore
-------------------------

A stormed queue goes to drop mode. It is marked flush-pending and is no longer
picked. rp_qmgr flushes it once its in-flight packet has finished. New arrivals
are dropped, received pause is ignored, and the XOFF of its port and priority
is held low. The queue is restored when pause has been absent for the restore
time and its flush has detached the list, never before. Storms and restores
are counted per queue.

A flush detaches the queue's whole list at once, leaving the queue empty, and
releases its entries in the background. The egress accounting of the whole
list is released with the detach. The release walker frees a unicast entry's
cells and its ingress accounting, reading each successor QD from a last cell.
Its link reads yield to those of rp_deq but are granted at least once in every
8 cycles. A copy entry has its reference count decremented and its copy
returned, so cells that other ports still reference stay until their last copy
leaves. The walk stops after the detached packet count.

Appends to a flush-pending or drop-mode queue are released the same way, as a
list of one entry. The exception is an append whose tail link write was
already waiting when the storm came. It completes into the list, and the
flush waits for it. Every flushed entry and every released append counts as
one drop of its queue in Q_DROPS. Neither counts as a lossless drop.

8 Multicast
===========

8.1 Copies
----------

rp_mcast takes completed packets from rp_bufmgr in order. A packet admitted to
exactly one destination is passed on as one unicast append. A packet admitted
to k destinations, k of two or more, gets k copy entries, one per cycle, in
ascending port order, and each copy is appended to the packet's queue index on
its port with that port's own ECN mark. The packet's descriptor (reference
count k, length, ingress port and priority group) is written in the cycle of
the first copy, so k copies take exactly k cycles. The next packet waits until
the last copy has been made. The append stage is a register slice with a
registered ready, so one entry per cycle reaches rp_qmgr while it takes them.

A copy QD holds the copy flag, the copy index as its entry ID, and the
packet's length, ingress port and priority group. The copy index also becomes
the queue's tail link address, so the next append to that queue writes its QD
into the copy link RAM.

8.2 Copy pool and RAMs
----------------------

The pool holds ``COPY_ENTRIES`` copies (4,096) in two banks, selected by bit 0
of the copy index, and each bank keeps its own free list. After reset a
counter hands out the never-used indices of a bank in order. Released indices
go to a cache of eight entries in flops, which spills a pair to the bank's
stack RAM when it holds six and refills a pair when it holds two or fewer, so
allocation and release at equal rates rarely touch the stack RAM and an idle
list never does. The RAMs of the unit are listed below.

.. table:: Copy RAMs (build A)

   ============  =================  ============  ==============================
   RAM           Banks              Per bank      Contents
   ============  =================  ============  ==============================
   Copy          2, index bit 0     2,048 x 14    Packet ID of each copy
   Copy link     4, index [1:0]     1,024 x 38    Successor QD of each copy
   Free stack    2, index bit 0     1,024 x 22    Free indices of the bank, in
                                                  pairs
   ============  =================  ============  ==============================

In each cycle the copy RAM serves one entry read, either a copy read from
rp_deq or a walker copy read from the release walker, and these two take turns
when both wait. An entry read also reads the copy link RAM at the same index.
A new copy takes its index from the bank that the entry read does not use,
and its packet ID is written into the copy RAM in that cycle. When only the
bank of the waiting read has free copies, the read and the new copy take turns
for it.

The copy link RAM has four banks and a write buffer of four entries in front. A
copy link write to an index already in the buffer replaces that entry. A copy
prefetch from rp_qmgr can read in the same cycle as an entry read when the two
fall in different banks, and they take turns for one bank. Buffered writes
drain into banks that have no read in that cycle. A full buffer drains its
first entry, refusing a read of that entry's bank in that cycle, and a new
write takes that entry, so a copy link write never waits. A read whose index is
in the buffer returns the buffered QD. Every read is answered two cycles after
its handshake with the value of the last write accepted in an earlier cycle.

8.3 Release
-----------

When a copy's last cell leaves on ``m_deq``, rp_deq returns the copy index on
the copy free channel and asks rp_bufmgr to decrement the packet's reference
count. The cells of a copy are not freed as they leave, and its ingress
accounting is not released there. The copy that brings the count to zero
hands the packet to the release walker, which frees its cells and releases its
ingress accounting. A flushed copy, or a copy appended to a queue in drop mode,
is read by the walker, which decrements the count and returns the copy in the
same way, so cells that other ports still reference stay until their last
copy leaves.

Decrements from rp_deq and from the walker go through one read-modify-write
pipeline on the descriptor RAM. It compares each index with the decrements in
flight and with its write buffer of seven entries and forwards the newest
value, so it takes one decrement per cycle even when consecutive decrements
name one packet. A decrement enters the pipeline only while the buffer keeps a
free entry for a descriptor write, so a descriptor write is never refused.
Every released copy is reported to rp_admit on ``cprel_count`` one cycle after
its copy free.

8.4 Copy pool accounting
------------------------

The copy pool is accounted at admission. The free count F is ``COPY_ENTRIES``
less the copies charged to admitted packets and not yet returned on
``cprel_count``. A packet that passes its ingress and egress checks on k
destinations, k of two or more, is checked against F in the commit stage. If
it passes, its k copies are charged at once, so the next request sees them.

A lossy packet passes while F - k is above the copy reserve. A lossless packet
passes while k is at most F, so lossless arrivals may use the reserve. A packet
that fails is dropped whole and counts as a lossless drop if it is lossless and
as a copy-pool drop otherwise (section 4.4).

A lossless arrival of k copies that leaves F - k below the copy XOFF level sets
the copy XOFF of its ingress group, whether it passes or not. Every copy XOFF
clears when F is above the copy XON level. Copy XOFF drives ``xoff_tx`` with
the group's XOFF (section 4.5) and does not change where cells are placed.

9 Low Power
===========

Every register holds unless its enable is asserted, and a RAM chip enable is
asserted only on a real read or write. No clock-gating cell is instantiated.
The free-list cache lets allocation and release at equal rates bypass the
free-list RAMs. The scheduler evaluates nothing when no port is eligible, and
the watchdog scan slows to one queue per 16 cycles while no lossless queue is
paused. Within 64 cycles of the last cell leaving, the block asserts no RAM
enable and makes no scheduler evaluation. At 25% uniform load a cell costs at
most 5 SRAM accesses.

The per-queue drop, mark, storm and restore counts are held in two register
files of one word per queue, behind narrow pending counts in flops. A register
file is enabled only to drain a queue that has pending counts, or for an APB
read of a counter (section 8.4 of the Rockport-TM Interface).

10 Reset
========

``rst_n`` resets every control register and every count. RAM contents are
never relied on before they are written. While ``rst_n`` is low the handshake
outputs are held idle (section 4 of the interface). A reset in mid-traffic
discards every packet and all accounting. In the first cycle after reset the
block accepts a request and an APB access.

11 Timing
=========

The clock period is 2.6 ns. At the slow ASAP7 corner a 32-bit add takes
1.1 ns, so a stage holds one add and a compare, or one wide mux and small logic.
RAM read data is registered before any long path. There is no loop that
searches a RAM, no divide on signals and no one-at-a-time state machine on a
throughput path.

Every input, ``rst_n`` included, is timed with a maximum delay of 500 ps and a
minimum of 50 ps from the clock edge, and every output with the same figures.
The reset release is therefore a timed path into every flop and into the
ready outputs, so every flop leaves reset in the same cycle. Its fan-out is
buffered by synthesis and again by the layout's repair after placement.

12 Formal Verification
======================

12.1 Harness
------------

The proofs run on the formal build (4 ports, 2 queues per port, 1 class
group, 32 cells, 8 copy entries), in which the RAM wrapper maps every array to
flops. The harness ``rp_tm_formal`` in ``dv/formal`` instantiates ``rp_tm``
with those parameters and drives every input from the solver, within the
assumptions of section 12.2. It reads two internal signals of ``rp_tm``,
``q_dropmode`` and ``cfg_prio_map``. The cell property is stated by a checker
bound into ``rp_bufmgr_freelist`` that reads only the ports of that unit.

Packets are followed by two trackers. The solver picks one queue (``watch_port``
and ``watch_queue``) in the reset cycle, and a tracker takes a well-formed
unicast request to that queue when the solver raises ``track_first`` or
``track_second`` at its handshake. A tracker matches the request to its grant
beats by counting requests and first beats, since ``m_grant`` answers in
request order, and then knows the packet by its first cell. A packet whose
queue is in drop mode at any time between its request and its first cell on
``m_deq`` may be flushed, so the loss and order checks leave it out.

12.2 Environment
----------------

Every proof makes the assumptions below.

1. ``rst_n`` is low in the first cycle and high afterwards.
2. The APB port is quiet (``s_apb_psel`` and ``s_apb_penable`` low), so every
   register keeps its reset value for the formal build (section 8.2 of the
   Rockport-TM Interface).
3. A request on ``s_enq`` that is not accepted is offered again in the next
   cycle with the same fields.
4. A request is at most 256 bytes, one cell. Its other fields are free, so
   malformed and multicast requests occur. A longer packet needs a deeper
   proof than the run time allows (section 12.4).
5. ``credit_return`` of a port is high only while the MAC owes the port a
   credit, that is, while more cells have left on ``m_deq`` for it than
   credits have come back.
6. ``m_grant_ready``, ``m_deq_ready`` and ``pause_rx`` are free in every
   cycle.

The service proof adds the assumptions below.

1. ``m_deq_ready`` is always high, and ``credit_return`` of a port is high in
   every cycle in which a credit is owed.
2. The ``pause_rx`` bit of the watched queue's port and priority is low.
3. If the watched queue is a DRR queue, no request names the network-control
   queue of its port, because strict priority could hold the queue back for as
   long as control packets arrive.

The trip proof of section 12.4 adds other assumptions to the first list. The
tracked request is the only request, ``m_grant_ready`` and ``m_deq_ready``
are always high, and ``pause_rx`` is low.

12.3 Properties
---------------

The properties are stated in the harness as immediate assertions. The
``safety`` task of ``dv/formal/rp_tm.sby`` checks the first three together,
and the other tasks one each.

.. table:: Formal properties

   ========  ==================================================================
   Property  Assertions
   ========  ==================================================================
   cells     A cell is taken only from a non-empty free list and only while
             not held, and released only while held. The two release ports
             never release one cell in one cycle. The free count plus the
             held cells equals 32. A cell is held from its grant by the free
             list to its release, so the held cells are those linked or in
             flight.
   packet    The tracked packet leaves on ``m_deq`` only after its last grant,
             on its own port and queue, and only once. Its cell is not granted
             again before it leaves, unless it may have been flushed.
   order     The second tracked packet of the watched queue does not leave
             while the first is held and neither may have been flushed.
   service   The watched queue sends a first cell on ``m_deq`` within 18
             cycles of the tracked packet's last grant, and within 18 cycles of
             each of its later first cells while the tracked packet waits
             (section 12.5).
   dropmode  For every queue in drop mode, ``xoff_tx`` of its port and
             priority is low.
   trip      The tracked packet, alone in the block, has left on ``m_deq``
             within 22 cycles of its request (section 12.4).
   ========  ==================================================================

Every property except the trip is also written as a concurrent assertion,
which the simulator runs in every top-level test. The cell forms are in
``dv/checkers/rp_freelist_prop_chk.sv``, the packet, order and service forms
in ``dv/checkers/rp_tm_prop_chk.sv``, and the drop-mode form is
``a_dropmode_no_xoff`` in ``dv/checkers/rp_tm_chk.sv``. In simulation the
packet and order checks cover every packet, multicast copies included, and the
loss check covers every unicast packet. The service check counts the wait of a
queue only in cycles that meet the service assumptions (section 12.5).

12.4 Depth
----------

A bounded proof checks every trace up to its depth, so the depth must hold a
packet's whole trip, from its request to its last cell on ``m_deq``. The trip
task proves that a packet alone in the block has left within 22 cycles of its
request. The bound was found from the trip task's counterexample with packets
of up to two cells and a limit of 24. There the first grant came 7 cycles
after the request, the first cell left 22 cycles after it and the second cell
4 cycles later. A request can be taken in the first cycle after reset, so a
trip ends by cycle 23. The safety proof therefore runs to depth 24 and the
trip proof to depth 25. A two-cell limit would need depth 28, which the run
time of the safety proof does not allow (section 12.6).

12.5 Service bound
------------------

The service bound B is the sum of four terms, taken from the formal build.

1. The path from the last grant of a packet to its first cell on ``m_deq``
   in an otherwise idle port, 9 cycles. It covers the append, the
   eligibility summary, the calendar, the pick, the head pop, the packet
   context, the link read and the output register.
2. A multicast copy at the head of the queue needs a copy RAM read before its
   context is loaded. The read answers 2 cycles after its handshake and may
   wait 1 cycle for its turn with a walker read or a new copy, 3 cycles.
3. The calendar holds 4 slots, one for each port, so a port that becomes
   eligible just after its own slot waits for at most 3 other evaluations.
   Every quantum is 9,216 bytes, which covers any frame, and the watched
   queue is the only DRR queue of its group, so a replenishment never costs a
   pick.
4. The ``m_deq`` round robin over 4 ports lets each other port send one cell
   first, 3 cycles.

B is therefore 9 + 3 + 3 + 3 = 18 cycles. The packets that wait in the port's
two contexts are single cells, and a context frees within the round robin of
the last term, so the bound has no separate term for them. The first term is
the wait that the service task shows when its bound is lowered to 8. A first
derivation without the second term gave 15 cycles, and the proof then found a
wait of 16 cycles behind a multicast copy. The earliest last grant comes 8
cycles after reset and the wait counts from the cycle after it, so the service
proof runs to depth 30, where a wait of up to 20 cycles is visible.

In general B is 12 + (G - 1) + C + (N - 1), where G is the largest distance
between two slots of one port, over the ports that hold a slot, C the claims
that other ports can hold (section 6.1) and N the number of ports. From the
search position the port's next slot is at most G slots away, and every slot
in between gives at most one evaluation, when the search stops there or later
as a claim. The claims already held when the wait starts come on top. The
search moves only in a cycle in which no port with a claim is eligible and out
of its window, and a port that is not eligible after its window loses its
claims, so only the ports of the last four evaluations before the search last
moved can hold claims. C is therefore 16 times the smaller of 4 and N - 1,
which is 64 for build A and 48 for build B. The reset calendars give 113 cycles
for build A (G = 21) and 66 for build B.

Every claim lapses at a calendar load, so a wait that starts with a new
calendar has no claim ahead of it. A queue whose conditions below hold in
every cycle from the one after the load strobe until its packet starts is
served within 12 + (G - 1) + (N - 1) cycles, counted from the first cycle in
which the new calendar is in force. For the 50-slot calendar of build A in
which one port holds one slot, that is 78 cycles.

The bound does not apply to a DRR queue whose port has a queue or group
quantum below 9,216 bytes, since one pick can then wait for several
replenishments (section 6.3). Nor does it apply to a port that no slot names,
which is never evaluated (section 6.1).

The concurrent form takes G from the calendar in force. It reads CAL_SLOT and
CAL_LEN at each ``cfg_cal_load`` strobe, and counts no wait in the cycle of
the strobe and the two cycles after it, because the search takes up the new
calendar in that time, and holds a wait that starts with the new calendar to
the bound without C until the wait ends. It counts a queue's wait only while
the queue is unpaused, its port holds a slot and a credit, ``m_deq_ready`` is
high, the block holds no multicast or multi-cell packet and, for a DRR queue,
no other queue of its port has a packet waiting. A DRR queue is also left out
from an APPLY of its port whose shadow values hold a queue or group quantum
below 9,216 bytes until the next reset, since the new quanta come into force
at a round boundary that the ports do not show. A multicast or multi-cell
packet that is flushed, or a copy that admission leaves out, never leaves on
``m_deq``, so after one the concurrent form stops counting until the next
reset.

12.6 Results
------------

The results of ``make formal`` are listed below. The safety proof runs on
smtbmc with Bitwuzla, the service and trip proofs on btormc, and the
induction on smtbmc with Yices. Each time is the run time of its task in one
run of ``make formal`` with eight jobs on an eight-core machine, where every
task has a core of its own.

.. table:: Formal results

   ========  ======================  ====================  ========  ========
   Property  Method                  Depth                 Time      Result
   ========  ======================  ====================  ========  ========
   cells     Bounded, safety task    24                    446 s     Pass
   packet    Bounded, safety task    24                    446 s     Pass
   order     Bounded, safety task    24                    446 s     Pass
   service   Bounded                 30                    82 s      Pass
   dropmode  k-induction             Closes at 4 steps     15 s      Pass
   trip      Bounded                 25                    41 s      Pass
   ========  ======================  ====================  ========  ========

With two jobs the safety proof takes one job and the other proofs the
other, so ``make formal JOBS=2`` takes about as long as the safety proof. In
one run with btormc, on a shared machine, the safety proof reached only depth
22 in 30 minutes, so it runs on smtbmc.

Induction was tried only on the drop-mode property, where ``xoff_tx`` is
masked by the drop-mode status in the same cycle. The other properties rest
on the contents of the free-list, link and queue RAMs, and they are proved to
the stated depth only.
