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
group's ``shared_used``. A priority is lossless when its bit is set in the
lossless mask (priorities 3 and 4 at reset).

An arrival of n cells is placed as follows, where m is the part that fits in the
unused minimum, m = min(n, max(0, MIN - min_used)), and s = n - m.

1. With s = 0 the packet is placed in the minimum reservation.
2. Otherwise, if shared_total + s is at most the shared pool size, and the group
   is lossy or its XOFF is low, m cells go to the minimum and s to the shared
   pool.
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

Decisions are pipelined, and a decision in flight is visible to the next
request, so the result equals processing in request order. A release is
registered as it arrives and applied in the next cycle, and a decision sees
every release that arrived before the cycle in which the decision is made. When a release and a charge meet on one
group in one cycle, the release is taken from the stored counts first and the
charge is placed after it.

4.4 Drop and mark counting
--------------------------

A packet dropped whole (on ingress, by the copy pool, or because no destination
passed) counts one drop on every requested destination queue. A partly
admitted packet counts a drop only on the destinations that failed. A
malformed request counts only as a malformed drop. A lossless drop is a drop of
a lossless group's packet on ingress or by the copy pool, and a packet whose
every destination failed its egress check is not a lossless drop. A copy-pool
drop of a lossless packet counts as a lossless drop and not as a copy-pool
drop. Marks count once per marked destination.

4.5 XOFF
--------

The XOFF of a lossless group is asserted when its ``shared_used`` reaches its
XOFF level or any headroom is in use. It is deasserted when ``shared_used``
falls to its XON level and the headroom is empty. Lossy groups never assert
XOFF. A group whose port and priority has a queue in drop mode has its XOFF
held low at the port.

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
write buffer of about four entries in front. Reads take their bank first, and a
buffered write drains into a bank that has no read. A full write buffer takes
its bank, and the read it displaces is not granted in that cycle. A read
returns the newest value written in an earlier cycle. Every read is granted by
a handshake and answered exactly two cycles later, so a displaced read is never
mistaken for an answered one.

6 Scheduler
===========

6.1 Port level
--------------

The port level is a calendar of 64 slots, each naming a port, with a
programmable length. A port is eligible when it has a free packet context, at
least one credit and at least one eligible queue. From the current slot the
scheduler takes the next slot whose port is eligible, so ports with nothing
eligible are skipped and never evaluated. When no port is eligible, the
scheduler evaluates nothing and ``stat_sched_eval`` stays low.

The reset calendar of build A gives each 10 GbE port 2 slots and each 25 GbE
port 5 slots, 42 in all, spread over the calendar. This gives every port about
23% more decisions than its 64-byte line rate needs, and credits then pace each
port to its MAC. Build B gives each port one slot.

6.2 Queue eligibility
---------------------

A queue is eligible when it is backlogged, not in flight, not flush-pending,
not paused and not in drop mode. A queue is paused when ``pause_rx`` of its
port and priority is asserted and it is not in drop mode.

6.3 Deficit round robin
-----------------------

Within a port the network-control queue has strict priority. It is outside the
DRR and is charged to no deficit. The other queues are served by DRR among the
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

With these rules every backlogged DRR queue's bytes stay within one quantum
plus one 9,216-byte frame of its weighted share. Quanta of 9,216 bytes or more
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
the detection time old, so the worst case is the detection time plus two fast
scan periods less one cycle. Pause is sampled into a sticky bit per port and
priority between visits, so a pause shorter than the scan gap still counts.

7.3 Drop mode and restore
-------------------------

A stormed queue goes to drop mode. It is marked flush-pending and is no longer
picked. rp_qmgr flushes it once its in-flight packet has finished. New arrivals
are dropped, received pause is ignored, and the XOFF of its port and priority
is held low. The queue is restored when pause has been absent for the restore
time and its flush has detached the list, never before. Storms and restores
are counted per queue.

A flush detaches the queue's whole list at once, leaving the queue empty, and
releases its entries in the background. The release walker frees a unicast
entry's cells, reading each successor QD from a last cell. A copy entry has its
reference count decremented and its copy returned, so cells that other ports
still reference stay until their last copy leaves. The walk stops after the
detached packet count. Appends to a flush-pending or drop-mode queue are
released the same way as drops.

8 Multicast
===========

A multicast packet admitted to k destinations, k of two or more, gets k copy
entries, one per cycle, each appended to its queue. The packet's descriptor
(reference count k, length, ingress port and priority group) is written in the
cycle of the first copy. A packet admitted to exactly one destination is
enqueued as unicast. When a copy's last cell leaves, the packet's reference
count is decremented and the copy returns to the pool. The copy that brings the
count to zero hands the packet to the release walker, which frees its cells and
releases its ingress accounting. Decrements go through one read-modify-write
pipeline with forwarding, so consecutive decrements of one packet are exact.

The copy pool of 4,096 entries is accounted at admission. A lossy multicast
packet is admitted only while the free copies after its own stay above the copy
reserve. A lossless multicast arrival that brings the free copies below the
copy XOFF level asserts XOFF for its ingress port and priority until the free
copies rise above the copy XON level, and lossless arrivals after that may use
the reserve. Only a lossless packet that finds the reserve used up is dropped,
as a lossless drop. In numbers, with k admitted destinations and F free copies,
a lossy packet passes while F - k is above the reserve, and a lossless packet
passes while k is at most F. The copy XOFF of a group is set by any lossless
multicast arrival of that group that leaves fewer free copies than the copy
XOFF level, admitted or not, and every copy XOFF clears when the free copies
exceed the copy XON level. Copy XOFF drives ``xoff_tx`` and does not change
where cells are placed.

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
