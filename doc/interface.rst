===========================
Rockport-TM Interface
===========================

1 Overview
==========

Rockport-TM (top module ``rp_tm``) is a shared-buffer traffic manager that
handles cell pointers and packet descriptors. The packet buffer, the MACs and
the ingress pipeline sit outside the block. The ingress writer offers each
packet on ``s_enq`` and writes its payload at the cell pointers granted on
``m_grant``. The egress reader reads payload at the pointers presented on
``m_deq``. Every port is synchronous to ``clk``, and the block has one
synchronous active-low reset, ``rst_n``.

2 Parameters and Builds
=======================

The builds differ only in the top-level parameters below. Build A is the
default.

.. table:: Top-level parameters

   =================  =======  =======  =======  ==============================
   Parameter          Build A  Build B  Formal   Meaning
   =================  =======  =======  =======  ==============================
   NUM_PORTS          18       4        4        Egress and ingress ports
   QUEUES_PER_PORT    8        16       2        Egress queues per port
   CLASS_GROUPS       4        4        1        DRR class groups per port
   NUM_CELLS          16384    16384    32       Buffer cells of 256 bytes
   COPY_ENTRIES       4096     4096     8        Multicast copy entries
   BUILD              0        1        2        Selects reset contents
   =================  =======  =======  =======  ==============================

Derived widths used in the tables below are listed in the next table. They
come from ``rtl/rp_tm_params.vh``.

.. table:: Derived widths

   ========  =====================================  =======  =======  ======
   Name      Definition                             Build A  Build B  Formal
   ========  =====================================  =======  =======  ======
   PORT_W    clog2(NUM_PORTS)                       5        2        2
   DEST_W    2 ** PORT_W                            32       4        4
   QID_W     clog2(QUEUES_PER_PORT)                 3        4        1
   GQ_W      clog2(NUM_PORTS * QUEUES_PER_PORT)     8        6        3
   CELL_W    clog2(NUM_CELLS)                       14       14       5
   COPY_W    clog2(COPY_ENTRIES)                    12       12       3
   ID_W      max(CELL_W, COPY_W)                    14       14       5
   QD_W      ID_W + PORT_W + 19                     38       35       26
   ========  =====================================  =======  =======  ======

Queue q of port p has the global queue index p * QUEUES_PER_PORT + q. Queue q
is in class group q / (QUEUES_PER_PORT / CLASS_GROUPS). The highest-numbered
queue of every port (``NC_QUEUE``) is the network-control queue.

3 Top-Level Ports
=================

3.1 Clock and reset
-------------------

The block has one clock and one reset, listed below.

.. table:: Clock and reset

   ======  =====  ===  =================================================
   Signal  Width  Dir  Description
   ======  =====  ===  =================================================
   clk     1      in   Clock, 384 MHz nominal
   rst_n   1      in   Synchronous reset, active low
   ======  =====  ===  =================================================

3.2 Enqueue request
-------------------

One transfer on ``s_enq`` offers one packet. The request is taken in the cycle
where ``s_enq_valid`` and ``s_enq_ready`` are both high.

.. table:: s_enq

   ================  ======================  ===  =============================================
   Signal            Width                   Dir  Description
   ================  ======================  ===  =============================================
   s_enq_valid       1                       in   Request valid
   s_enq_ready       1                       out  Request accepted when valid is also high
   s_enq_length      14                      in   Packet length in bytes, 1 to 9,216
   s_enq_port        PORT_W                  in   Ingress port
   s_enq_prio        3                       in   Priority, 0 to 7
   s_enq_dest        DEST_W                  in   Destination port bitmap
   s_enq_queue       4                       in   Queue index within every destination port
   ================  ======================  ===  =============================================

Every request is accepted and answered on ``m_grant`` in request order. A
request is malformed when its length is 0 or above 9,216, its port is
``NUM_PORTS`` or above, its queue index is ``QUEUES_PER_PORT`` or above, or its
bitmap is empty after the bits at and above ``NUM_PORTS`` are removed. A
malformed request gets one drop beat and increments the malformed-drop counter.
Bits of ``s_enq_dest`` at and above ``NUM_PORTS`` are ignored in a request that
is otherwise well formed.

3.3 Cell grants
---------------

``m_grant`` answers each request in order. An admitted packet of L bytes gets
ceil(L / 256) beats, one per cell, each carrying the pointer at which the
ingress writer stores that cell. A dropped packet gets exactly one beat with
``m_grant_drop``, ``m_grant_first`` and ``m_grant_last`` high; its pointer field
is meaningless. The grant signals are listed below.

.. table:: m_grant

   ================  ======  ===  ===================================================
   Signal            Width   Dir  Description
   ================  ======  ===  ===================================================
   m_grant_valid     1       out  Beat valid
   m_grant_ready     1       in   Beat taken when valid is also high
   m_grant_cell      CELL_W  out  Cell pointer
   m_grant_first     1       out  First beat of the packet
   m_grant_last      1       out  Last beat of the packet
   m_grant_drop      1       out  The packet was dropped (single beat)
   ================  ======  ===  ===================================================

The ingress writer writes a cell's payload in the cycle its grant handshake
completes. A granted pointer appears on ``m_deq`` only in a later cycle. A
packet joins its queues only after its last grant. The block can grant one cell
per cycle.

3.4 Cell dequeue
----------------

``m_deq`` presents one cell per transfer. The egress reader reads the cell's
payload in the cycle the handshake completes, and from the next cycle the block
may grant that pointer again. The dequeue signals are listed below.

.. table:: m_deq

   ================  ======  ===  =========================================================
   Signal            Width   Dir  Description
   ================  ======  ===  =========================================================
   m_deq_valid       1       out  Cell valid
   m_deq_ready       1       in   Cell taken when valid is also high
   m_deq_cell        CELL_W  out  Cell pointer
   m_deq_port        PORT_W  out  Egress port
   m_deq_queue       QID_W   out  Queue index within the egress port
   m_deq_first       1       out  First cell of the packet
   m_deq_last        1       out  Last cell of the packet
   m_deq_bytes       9       out  Valid bytes in the cell, 1 to 256
   m_deq_mark        1       out  ECN congestion mark, valid on the first cell
   ================  ======  ===  =========================================================

Cells of one packet leave in order, and the cells of two packets of one port
never interleave. Cells of different ports interleave freely. Every cell of a
packet except the last carries 256 bytes. A port sends a cell only when it holds
a credit, and every cell takes one credit.

3.5 Credits and flow control
----------------------------

Credits, pause and XOFF are carried by the level and pulse signals below.

.. table:: Credits, pause and XOFF

   ===============  ===================  ===  ================================================
   Signal           Width                Dir  Description
   ===============  ===================  ===  ================================================
   credit_return    NUM_PORTS            in   Pulse: the MAC of port p returns one cell credit
   pause_rx         NUM_PORTS * 8        in   Level: port p has received pause on priority i
   xoff_tx          NUM_PORTS * 8        out  Level: the MAC of port p must send pause on i
   stat_sched_eval  1                    out  The scheduler evaluates a port this cycle
   ===============  ===================  ===  ================================================

Bit p * 8 + i of ``pause_rx`` and ``xoff_tx`` belongs to port p and priority
i. Each port starts with ``CREDITS_PER_PORT`` credits (16), the depth of the
MAC's cell FIFO. A cell takes its credit in the cycle in which it is chosen
for ``m_deq``, at least one cycle before its transfer. A credit returned in
cycle t can carry a cell presented on ``m_deq`` from cycle t + 3. A credit
pulse is discarded, and sets the port's sticky credit-overflow flag, only when
the port held 16 credits at the start of the pulse's cycle, even if a cell
takes a credit in that cycle. A MAC honours
``xoff_tx`` by stopping its link peer. The block stops a queue whose
``pause_rx`` bit is high, unless the queue is in drop mode. ``stat_sched_eval``
is high in every cycle in which the scheduler's first stage evaluates a port.
It exists for the low-power measurements.

3.6 Register bus
----------------

The register port is an APB4 slave on ``clk`` and ``rst_n``, with the signals
below. The register map is in section 8.

.. table:: s_apb

   ===============  =====  ===  ==========================================
   Signal           Width  Dir  Description
   ===============  =====  ===  ==========================================
   s_apb_psel       1      in   Select
   s_apb_penable    1      in   Access phase
   s_apb_pwrite     1      in   Write
   s_apb_paddr      16     in   Byte address, bits [1:0] ignored
   s_apb_pwdata     32     in   Write data
   s_apb_pstrb      4      in   Write byte strobes
   s_apb_pprot      3      in   Protection type
   s_apb_prdata     32     out  Read data
   s_apb_pready     1      out  Transfer done
   s_apb_pslverr    1      out  Transfer error
   ===============  =====  ===  ==========================================

4 Handshakes and Reset
======================

On every valid/ready port a source holds its payload stable and keeps valid
high until the transfer completes. Ready may depend on valid in the same cycle,
and valid never depends on ready.

While ``rst_n`` is low, ``s_enq_ready``, ``m_grant_valid``, ``m_deq_valid``,
every bit of ``xoff_tx``, ``stat_sched_eval`` and ``s_apb_pready`` are low, and
no port accepts a transfer. ``rst_n`` low for a single cycle is a full reset.
A reset in mid-traffic discards every packet in the
block, every pointer granted or queued, all accounting and every counter, and
returns every register to its reset value. The ingress writer, the egress reader
and the MACs must drop their own state with it. In the first cycle after
``rst_n`` rises the block can accept a request on ``s_enq`` and an APB access,
and the free list hands out pointers that were never used before.

5 Meeting Rules
===============

The outcome of two events that meet on one resource in the same or adjacent
cycles is fixed by the rules below.

.. table:: Events on one resource

   =====================================================  =================================================================
   Events                                                 Outcome
   =====================================================  =================================================================
   Append and pick on one queue in one cycle              The pick takes the head present before the append. An append to
                                                          an empty queue is visible to a pick from the next cycle.
   Append to a queue whose only entry is being picked     The appended entry becomes the head. It is picked after the
                                                          picked entry, in s_enq order.
   Release and grant of one pointer in one cycle          A pointer freed by an m_deq handshake in cycle t can be granted
                                                          from cycle t + 1, never in cycle t.
   Enqueue and release with an empty free list            Grants wait. The released pointer is granted from the next cycle.
   APB read and hardware increment of one counter         The read returns the count before that cycle's increment. The
                                                          increment is counted and seen by the next read.
   APB clearing write and increment of one counter        The counter reads 0 after the write, and the increment of that
                                                          cycle is lost. An increment in the next cycle is counted.
   Counter drain and increment of one per-queue counter   Both are applied. The drain moves the pending count into the
                                                          counter RAM, and the new increment stays pending.
   Counter drain and APB read or clear of one counter     A read returns the same total as without the drain. A clear
                                                          cancels the drain of that counter.
   APB write of a quantum and a round boundary            The shadow value is copied at the first boundary after the apply
                                                          bit is set. A write after the apply bit is set may or may not be
                                                          in that copy, so software writes every quantum before applying.
   Two releases to one ingress group in one cycle         Both are applied.
   Charge and ingress release of one group in adjacent    Both are applied. The later update works on the counts that the
   cycles                                                 earlier one wrote.
   Pick of a queue and the watchdog visit of that queue   A pick in the cycle of the visit or in the next cycle drops the
                                                          start stamp, and that visit takes no stamp and declares no storm.
   =====================================================  =================================================================

6 Internal Channels
===================

The units exchange the channels below. Each has at most one transfer per cycle.
A valid/ready channel follows the rules of section 4. A valid-only channel has
no ready, and its sink takes every transfer. A read channel returns its data
exactly the stated number of cycles after the request handshake, in request
order, with a response valid pulse.

6.1 Enqueue path
----------------

The channels that carry a packet from admission to its queues are listed below.

.. table:: Enqueue path channels

   ===================  ==================  ============  ==============================================================
   Channel              From, to            Kind          Signals
   ===================  ==================  ============  ==============================================================
   Decision             admit, bufmgr       valid/ready   dec_drop, dec_ncells[5:0], dec_len[13:0], dec_port, dec_pg[2:0],
                                                          dec_dest[NUM_PORTS], dec_mark[NUM_PORTS], dec_queue[QID_W]
   Completed packet     bufmgr, mcast       valid/ready   pkt_id[CELL_W], pkt_last[CELL_W], pkt_len, pkt_port, pkt_pg,
                                                          pkt_dest[NUM_PORTS], pkt_mark[NUM_PORTS], pkt_queue[QID_W]
   Append               mcast, qmgr         valid/ready   app_queue[GQ_W], app_qd[QD_W], app_tail[ID_W]
   Descriptor write     mcast, bufmgr       valid/ready   dsc_id[CELL_W], dsc_count[PORT_W+1], dsc_len, dsc_port, dsc_pg
   Tail link write      qmgr, bufmgr        valid/ready   ltw_cell[CELL_W], ltw_qd[QD_W]
   Copy link write      qmgr, mcast         valid/ready   ctw_copy[COPY_W], ctw_qd[QD_W]
   ===================  ==================  ============  ==============================================================

A decision with ``dec_drop`` high becomes one drop beat on ``m_grant`` and
goes no further. ``dec_dest`` is the admitted subset of the destinations, and
``dec_mark`` the subset to be marked. ``pkt_id`` is the first cell and
``pkt_last`` the last cell of the packet. ``app_tail`` is the last cell of a
unicast entry or the copy index of a copy entry, and becomes the queue's tail
link address. A tail link write stores the QD of a newly appended entry into
the link word of the previous tail's last cell, or into the copy link word of
a copy tail. rp_mcast holds ``ctw_ready`` high. A descriptor write comes with
the first copy of a multicast packet, and rp_bufmgr holds ``dsc_ready`` high
because it keeps a buffer entry free for it.

6.2 Dequeue path
----------------

The channels from the scheduler's pick to the cell walk and its RAM reads are
listed below.

.. table:: Dequeue path channels

   ===================  ==================  ============  ==============================================================
   Channel              From, to            Kind          Signals
   ===================  ==================  ============  ==============================================================
   Pick                 sched, qmgr, pfcwd  valid-only    pick_queue[GQ_W]
   Packet start         qmgr, deq           valid-only    ps_queue[GQ_W], ps_qd[QD_W], ps_need_succ
   Head advance         deq, qmgr           valid-only    ha_queue[GQ_W], ha_qd[QD_W]
   Link prefetch        qmgr, bufmgr        read, 2       lpf_cell[CELL_W]; response lpf_rsp_data[QD_W]
   Copy prefetch        qmgr, mcast         read, 2       cpf_copy[COPY_W]; response cpf_rsp_qd[QD_W]
   Link read            deq, bufmgr         read, 2       lrd_cell[CELL_W]; response lrd_rsp_data[QD_W]
   Copy read            deq, mcast          read, 2       crd_copy[COPY_W]; response crd_rsp_id[CELL_W], crd_rsp_qd[QD_W]
   Cell free            deq, bufmgr         valid-only    cfree_cell[CELL_W]
   Copy free            deq, mcast          valid-only    cpfree_copy[COPY_W]
   Count decrement      deq, bufmgr         valid/ready   rdec_id[CELL_W]
   ===================  ==================  ============  ==============================================================

A pick in cycle t reaches rp_qmgr and rp_pfcwd in cycle t. rp_qmgr pops the
head in that cycle and presents the packet start in cycle t + 1. The scheduler
only picks a queue whose head is valid, and only for a port with a free packet
context in rp_deq. A pick in cycle t comes from the evaluation of its port in
cycle t - 2, and a port is evaluated at most once in any 4 cycles, so two picks
of one port are at least 4 cycles apart.

``ps_need_succ`` is high when the queue still holds entries after the pop and
its next QD was not known at the pop. rp_deq then delivers the successor QD by
a head advance, read from the link word of the packet's last cell (unicast) or
from the copy link RAM (copy). With ``ps_need_succ`` low rp_deq sends no head
advance.

A queue whose only entry waits on a stalled tail link write shows
``q_head_valid`` low until the write is accepted, so the entry is never picked
while its predecessor's link word is still unwritten. An append in the cycle
that picks the queue's only entry makes the appended entry the head directly
and writes no link word. A prefetch counts only once its read is accepted. If
the head is popped while its read still waits, ``ps_need_succ`` is high and the
late response is discarded, so a prefetch may read the link word of a cell
already freed. ``q_inflight`` is also high while the successor comes from the
queue's own prefetch.

Link and copy prefetches are presented from a request register of rp_qmgr. A
prefetch that the arbiter picks from the queue state is presented in the cycle
after the pick (section 5.1 of the Rockport-TM Specification).

A read channel's response comes exactly two cycles after the request handshake.
A read returns the last value written by any write whose handshake completed in
an earlier cycle. A cell is freed in the same cycle as, or after, the granted
link read of that cell, never before. rp_deq sends a cell on ``m_deq`` only
after the link read that the cell needs has been granted.

For a copy entry rp_deq first reads the copy, which gives the packet ID and
the successor QD. It sends no cell free for the copy's cells. In the cycle
after the handshake of the copy's last cell it sends the copy free, and it
then sends the count decrement for the packet.

6.3 Releases, flush and status
------------------------------

The release, flush and status channels are listed below.

.. table:: Release, flush and status channels

   ===================  ==================  ============  ==============================================================
   Channel              From, to            Kind          Signals
   ===================  ==================  ============  ==============================================================
   Ingress release D    deq, admit          valid-only    ird_port, ird_pg[2:0], ird_cells[5:0]
   Ingress release W    bufmgr, admit       valid-only    irw_port, irw_pg[2:0], irw_cells[5:0]
   Egress release P     qmgr, admit         valid-only    erp_queue[GQ_W], erp_cells[5:0]
   Egress release F     qmgr, admit         valid-only    erf_queue[GQ_W], erf_cells[CNT_W]
   Copy release         mcast, admit        count         cprel_count[1:0]
   Detached list        qmgr, bufmgr        valid/ready   det_qd[QD_W], det_count[CNT_W]
   Walker copy read     bufmgr, mcast       read, 2       wcr_copy[COPY_W]; response wcr_rsp_id[CELL_W], wcr_rsp_qd[QD_W]
   Walker copy free     bufmgr, mcast       valid-only    wcfree_copy[COPY_W]
   Queue status         qmgr, sched         level         q_head_valid, q_nonempty, q_inflight, q_head_len
   Flush status         qmgr, pfcwd         level         q_flush_pending
   Port status          deq, sched          level         port_ctx_one, port_ctx_two, port_credit
   Pause status         pfcwd, sched        level         q_paused, q_dropmode
   XOFF levels          admit, top          level         xoff_level[NUM_PORTS * 8]
   XOFF mask            pfcwd, top          level         xoff_block[NUM_PORTS * 8]
   Drop mode            pfcwd, qmgr, admit  level         q_dropmode
   Pool status          admit, csr          level         stat_shared_used[CNT_W]
   Buffer status        bufmgr, csr         level         stat_free_cells[CNT_W]
   ===================  ==================  ============  ==============================================================

A flush gives one detached list and one egress release for the whole list,
in the cycle after the list is detached. From the cycle after that,
``evt_q_flush_drop`` pulses once for every detached entry, one pulse per cycle.
An append released as a drop pulses in the cycle after its handshake and puts
the flush pulses back by one cycle. No list is detached before the cycle of
the last pulse of the previous one. A detached list with a count of 0 is
accepted and ignored. The release walker frees a copy entry on the walker copy
free channel only after its walker copy read has answered. ``cprel_count`` is
the number of copies returned on the copy free and walker copy free channels in
the previous cycle, 0 to 2. A count decrement for a packet must come at least one
cycle after the handshake of that packet's descriptor write.

The top level drives ``xoff_tx`` with ``xoff_level`` less the bits set in
``xoff_block``, with no register between, so a storm holds the XOFF of its
port and priority low from the cycle in which drop mode is set.

The per-queue status vectors are ``NUM_QUEUES`` bits wide, indexed by global
queue, and ``q_head_len`` is ``NUM_QUEUES * 14`` bits. The per-port vectors are
``NUM_PORTS`` bits wide. Every queue, port and pause status vector is a
register output. ``xoff_level`` and ``xoff_block`` are formed from registers
by logic alone.

.. table:: Status meanings

   ===============  ==============================================================================
   Signal           High when
   ===============  ==============================================================================
   q_head_valid     The queue's head QD is valid and the queue is not flush-pending
   q_nonempty       The queue holds an entry, or is in flight
   q_inflight       The head was popped and its successor is awaited
   q_head_len       Length in bytes of the head packet (meaningful with q_head_valid)
   q_flush_pending  The queue is in drop mode and its list has not yet been detached
   port_ctx_one     rp_deq has at least one free packet context for the port
   port_ctx_two     rp_deq has both packet contexts of the port free
   port_credit      The port holds at least one credit
   q_paused         pause_rx of the queue's port and priority was high in the previous cycle, and
                    the queue is not in drop mode
   q_dropmode       The queue is in drop mode
   ===============  ==============================================================================

Queue status reflects every pick and append accepted up to the previous cycle.
Port status reflects every packet start accepted up to the previous cycle, so a
pick in cycle t is seen in port status from cycle t + 2. The scheduler accounts
for its own picks in flight. It reads status at the points of its pipeline
given in the next table, for a pick in cycle t.

.. table:: Scheduler status reads

   =========  ===========  ==================================================================
   Cycle      Stage        Status read
   =========  ===========  ==================================================================
   t - 3      Summary      All queue, port and pause status, into the per-port eligibility
                           summary and the calendar's slot candidates. A port picked in cycle
                           t - 4 counts as ready only with ``port_ctx_two``, since port status
                           does not show that pick yet.
   t - 2      Calendar     The summary, for the calendar, and queue and pause status of every
                           port, for the DRR step. ``stat_sched_eval`` is high in this cycle.
   t - 1      Operands     ``q_head_len`` of the chosen queue
   t          Pick         Queue and pause status of the picked queue, ``port_ctx_one`` and
                           ``port_credit`` of its port
   =========  ===========  ==================================================================

Status is therefore met by picks as follows. A queue whose ``q_paused``,
``q_dropmode`` or ``q_inflight`` is high in cycle t, or whose ``q_head_valid``
is low, is not picked in cycle t. A port without a free context or a credit in
cycle t takes no pick in cycle t. A port that becomes eligible in cycle t can
be evaluated from cycle t + 1, and ``stat_sched_eval`` is low in every cycle
that follows a cycle in which no port was eligible.

6.4 Configuration and events
----------------------------

rp_csr drives the configuration of every unit as flat register outputs and
counts the event pulses below. Every event vector is one bit per queue or port
and every bit is one count.

.. table:: Event pulses

   ====================  ==================  ========================================
   Event                 Source              Counted as
   ====================  ==================  ========================================
   evt_q_drop            admit               Admission drop per queue
   evt_q_flush_drop      qmgr                Drop-mode append or flushed entry per
                                             queue
   evt_q_mark            admit               ECN mark per queue
   evt_malformed         admit               Malformed drop
   evt_lossless_drop     admit               Lossless drop
   evt_copy_drop         admit               Copy-pool drop
   evt_q_storm           pfcwd               Storm per queue
   evt_q_restore         pfcwd               Restore per queue
   evt_credit_overflow   deq                 Sticky credit overflow per port
   ====================  ==================  ========================================

Two configuration strobes tell the scheduler when to take new values. They
are listed in the next table.

.. table:: Configuration strobes

   ====================  ==================  ==============================================================
   Strobe                From, to            High for one cycle
   ====================  ==================  ==============================================================
   cfg_cal_load          csr, sched          In the first cycle in which ``cfg_cal_port`` or ``cfg_cal_len``
                                             shows a written value, and in the first cycle after reset
   cfg_apply             csr, sched          After an APPLY write, with the written bits (section 8.2)
   ====================  ==================  ==============================================================

The scheduler loads its calendar copy on ``cfg_cal_load`` alone.

7 Observation for Tests
=======================

The simulation models of the RAM macros count every cycle in which a macro's
chip enable is high, in the SystemVerilog package ``rp_sim_stats``
(``ram_enables``, a 64-bit count). The register-file models count each read
and each write enable separately. The testbench reads this count and
``stat_sched_eval`` for the low-power measurements.

8 Registers
===========

The registers are 32 bits wide and sit on the APB4 port at the byte offsets
below. ``s_apb_paddr[1:0]`` and ``s_apb_pprot`` are ignored, and
``s_apb_pstrb`` is used by writes only. Every access takes exactly one wait
state. The register is read or written in the first cycle of the access phase
(the cycle of the access), and ``s_apb_pready`` is high in the second.
``s_apb_pslverr`` is high, with ``s_apb_pready``, for an access to an
unmapped offset and for a write to a read-only register. Such an access
changes nothing, and a read of an unmapped offset returns 0. An entry of an
array at or past the build's count is unmapped. A field narrower than 32 bits
sits at bit 0, the bits above it read as 0 and writes to them are discarded.
An access phase whose setup phase fell while ``rst_n`` was low also completes
with ``s_apb_pslverr`` and has no effect.

8.1 Access types
----------------

The access types used in the map are listed below.

.. table:: Access types

   ====  =====  =========================================================
   Type  Read   Write
   ====  =====  =========================================================
   RO    Value  Error, no effect
   RW    Value  Each byte with its s_apb_pstrb bit set is written
   WO    0      Each strobed bit written as 1 acts once
   CNT   Count  Any write clears the count, whatever its data and strobes
   W1C   Flags  Each strobed bit written as 1 clears its flag
   ====  =====  =========================================================

Three field widths depend on the build and are used in the tables that follow.

.. table:: Build-dependent field widths

   ========  ==============================  =======  =======  ======
   Width     Definition                      Build A  Build B  Formal
   ========  ==============================  =======  =======  ======
   CNT_W     clog2(NUM_CELLS) + 1            15       15       6
   COPY_W1   clog2(COPY_ENTRIES) + 1         13       13       4
   PORT_W    clog2(NUM_PORTS)                5        2        2
   ========  ==============================  =======  =======  ======

8.2 Block registers
-------------------

The block registers are listed below with their reset values per build.

.. table:: Block registers

   ======  ===============  ====  =============  ==========  ==========  ==========  ===========================================
   Offset  Name             Type  Bits           Build A     Build B     Formal      Content
   ======  ===============  ====  =============  ==========  ==========  ==========  ===========================================
   0x0000  ID               RO    31:0           0x52505400  0x52505401  0x52505402  0x52505400 plus BUILD
   0x0004  SIZES            RO    23:0           0x040812    0x041004    0x010204    NUM_PORTS [7:0], QUEUES_PER_PORT [15:8],
                                                                                     CLASS_GROUPS [23:16]
   0x0010  LOSSLESS         RW    7:0            0x18        0x18        0x18        Bit i set makes priority i lossless
   0x0014  SHARED_SIZE      RW    CNT_W-1:0      12352       15488       16          Shared pool size in cells
   0x0018  WD_CTRL          RW    0              1           1           1           Watchdog enable
   0x001C  WD_DETECT        RW    15:0           100         100         4           Detection time in ticks
   0x0020  WD_RESTORE       RW    15:0           200         200         8           Restore time in ticks
   0x0024  WD_TIMEBASE      RW    15:0           384         384         1           Cycles per tick
   0x0028  COPY_RESERVE     RW    COPY_W1-1:0    64          64          1           Copy entries kept for lossless arrivals
   0x002C  COPY_XOFF        RW    COPY_W1-1:0    256         256         2           Free copies below which XOFF is asserted
   0x0030  COPY_XON         RW    COPY_W1-1:0    512         512         4           Free copies above which XOFF is released
   0x0034  CAL_LEN          RW    6:0            42          4           4           Calendar length, 1 to 64
   0x0038  APPLY            WO    NUM_PORTS-1:0  0           0           0           Bit p applies the shadow quanta of port p
   0x0040  MALFORMED_DROPS  CNT   31:0           0           0           0           Malformed requests
   0x0044  LOSSLESS_DROPS   CNT   31:0           0           0           0           Lossless drops
   0x0048  COPY_DROPS       CNT   31:0           0           0           0           Copy-pool drops
   0x004C  CREDIT_OVERFLOW  W1C   NUM_PORTS-1:0  0           0           0           Bit p is set by a credit overflow on port p
   0x0050  SHARED_USED      RO    CNT_W-1:0      live        live        live        Shared pool cells in use
   0x0054  FREE_CELLS       RO    CNT_W-1:0      live        live        live        Cells on the free list
   ======  ===============  ====  =============  ==========  ==========  ==========  ===========================================

A write to APPLY raises ``cfg_apply`` for one cycle with the written bits,
and the scheduler copies each named port's shadow quanta at its next round
boundary. A calendar length outside 1 to 64 is not supported. SHARED_USED and
FREE_CELLS are sampled in the cycle of the access. SHARED_USED still includes
the shared cells released in the previous cycle.

The reset values fit the buffer. Every priority group of every port has a
minimum of 8 cells and every lossless group a headroom of 80, so
SHARED_SIZE is NUM_CELLS - NUM_PORTS * 8 * 8 - NUM_PORTS * 2 * 80. The formal
build has 32 cells, so its minimum is 0, its headroom 2 and its shared pool 16.

8.3 Arrays
----------

The arrays below hold one 32-bit register per entry, at the base offset plus
4 times the entry index. Profile i field f sits at 0x0080 + 16 * i + 4 * f.

.. table:: Register arrays

   ======  ==========  ===============  ====  ==========  =======================  ============================================================
   Base    Name        Entries          Type  Bits        Reset                    Content
   ======  ==========  ===============  ====  ==========  =======================  ============================================================
   0x0080  PROFILE     16 (4 x 4)       RW    CNT_W-1:0   See below                MIN, HDRM, XOFF and XON of profiles 0 to 3
   0x0100  PRIO_MAP    QUEUES_PER_PORT  RW    2:0         q * 8 / QUEUES_PER_PORT  Priority of queue index q
   0x0200  CAL_SLOT    64               RW    PORT_W-1:0  See section 8.5          Port of calendar slot s
   0x0400  PG_PROFILE  NUM_PORTS        RW    15:0        0x0140                   Profile of ingress group (p, i) in bits [2i+1:2i]
   0x0800  G_QUANTUM   NUM_GROUPS       RW    16:0        9216                     Shadow quantum of group g in bytes
   0x1000  Q_QUANTUM   NUM_QUEUES       RW    16:0        9216                     Shadow quantum of queue q in bytes
   0x1400  Q_ALPHA     NUM_QUEUES       RW    2:0         5                        Alpha is 2 ** (value - 4)
   0x1800  Q_MARK      NUM_QUEUES       RW    CNT_W-1:0   NUM_CELLS                Mark level in cells
   0x2000  Q_DROPS     NUM_QUEUES       CNT   31:0        0                        Admission drops, drop-mode append drops and flushed entries
   0x2400  Q_MARKS     NUM_QUEUES       CNT   31:0        0                        ECN marks
   0x2800  Q_STORMS    NUM_QUEUES       CNT   31:0        0                        Storms declared
   0x2C00  Q_RESTORES  NUM_QUEUES       CNT   31:0        0                        Restores
   ======  ==========  ===============  ====  ==========  =======================  ============================================================

Groups and queues are indexed globally (port * CLASS_GROUPS + group and port *
QUEUES_PER_PORT + queue). The reset PG_PROFILE value selects profile 1 for the
lossless priorities 3 and 4 and profile 0 for the others. The reset PRIO_MAP
is the identity in build A and q / 2 in build B. The reset Q_MARK never marks.

The profile reset values are given in the next table. Profile 0 is lossy,
profile 1 lossless, and profiles 2 and 3 reset to 0.

.. table:: Profile reset values

   =======  =====  ======  ===========  ===========  ======
   Profile  Field  Offset  Build A      Build B      Formal
   =======  =====  ======  ===========  ===========  ======
   0        MIN    0x0080  8            8            0
   0        HDRM   0x0084  0            0            0
   0        XOFF   0x0088  0            0            0
   0        XON    0x008C  0            0            0
   1        MIN    0x0090  8            8            0
   1        HDRM   0x0094  80           80           2
   1        XOFF   0x0098  256          256          4
   1        XON    0x009C  192          192          2
   =======  =====  ======  ===========  ===========  ======

8.4 Counters and flags
----------------------

Every counter is 32 bits wide, reads 0 after reset and saturates at
0xFFFFFFFF. A read returns every increment made before the cycle of the
access and none made in it. A write clears the counter in the cycle of the
access, whatever its data and strobes. An increment in that cycle is lost, and
increments from the next cycle on are counted. Increments of different
counters in one cycle are all counted, so a multicast drop that names several
queues adds one to each of their Q_DROPS. Q_DROPS adds 2 in a cycle in which
both ``evt_q_drop`` and ``evt_q_flush_drop`` are high for its queue. A
CREDIT_OVERFLOW flag that is set by an overflow in the cycle of its clearing
write stays set.

The block counters are flops. The per-queue counters are kept in two
register files with one read and one write port and one 64-bit word per
queue. One holds Q_DROPS and Q_MARKS and the other Q_STORMS and Q_RESTORES,
so the second is almost never enabled, and a read of one pair never delays the
drain of the other. Every per-queue counter also has a narrow pending count in
flops, which takes every increment at full rate.

Each register file has a drain head that moves in queue order, wrapping
round, to the next queue with a nonzero pending count. The queues are searched
in segments of 16, and in each cycle the head either drains one queue or, when
its segment has nothing more pending, moves on to the next segment. A drain
takes the pending counts of the queue at the head, adds them to its word
through a read-modify-write pipeline of three stages and writes the word. The
pipeline forwards a word still in flight to a later read of the same queue.
The register file is enabled only for a queue with a nonzero pending count, and
the word is read only if the counter was written since reset or its last
clear. A counter read takes the read port in its setup phase and adds the
word, any drain in flight for that counter and the pending count, saturating
the sum. The drain waits for that cycle only if it needs the read port too. In
simulation each register file read and each write adds one to
``ram_enables`` (section 7).

The worst drain interval, from one drain of a queue to the next while the
queue has increments, is ``ceil(3 * (NUM_QUEUES + S) / 2) + 1`` cycles, where
S is ``ceil(NUM_QUEUES / 16)``, the number of segments. The head needs at most
one step per queue and one per segment to come back to a queue, and APB
accesses cost it at most one cycle of every three. Each pending count is wide
enough for the increments of that interval at the full rate (2 per cycle for
Q_DROPS, 1 for the others), so no increment is lost even with an increment on
every queue in every cycle. The widths are listed below.

.. table:: Pending count widths

   =====================  ==========  ==========  ==========
   Item                   Build A     Build B     Formal
   =====================  ==========  ==========  ==========
   Segments               9           4           1
   Worst drain interval   231 cycles  103 cycles  15 cycles
   Q_DROPS pending        9 bits      8 bits      5 bits
   Other pending counts   8 bits      7 bits      4 bits
   =====================  ==========  ==========  ==========

8.5 Reset calendar
------------------

Build B and the formal build reset to 4 slots, slot s naming port s. Build A
resets to 42 slots. Each 10 GbE port (0 to 15) has 2 slots, about 21 slots
apart, and each 25 GbE port (16 and 17) has 5 slots, 8 or 9 slots apart.
Slots from CAL_LEN to 63 reset to port 0. The build A slots are listed below.

.. table:: Build A reset calendar

   =========  ============================
   Slots      Ports
   =========  ============================
   0 to 6     0, 1, 2, 3, 16, 4, 5
   7 to 13    6, 17, 7, 8, 9, 16, 10
   14 to 20   11, 12, 17, 13, 14, 15, 16
   21 to 27   0, 1, 2, 3, 17, 4, 5
   28 to 34   6, 16, 7, 8, 9, 17, 10
   35 to 41   11, 12, 16, 13, 14, 15, 17
   =========  ============================

8.6 Watchdog
------------

The watchdog visits the queues in global order with one scan pointer. It
visits one queue per cycle while the ``pause_rx`` bit or the sticky pause bit
of any lossless priority is set, and one queue per 16 cycles otherwise. Time
is counted in ticks of WD_TIMEBASE cycles (a value of 0 or 1 gives one tick
per cycle). In the rules below, T is the tick length in cycles and P is
NUM_QUEUES.

The sticky pause bit of a port and lossless priority is set in every cycle
in which its ``pause_rx`` bit is high. The visit of the port's first queue
arms the bits that are set at that moment. The visit of the port's last queue
clears the armed bits that no pause has set again since the first visit. A
visit counts a queue as paused when its sticky bit is set or its ``pause_rx``
bit is high in the cycle of the visit, so a pause of a single cycle is seen by
every queue of its port and priority at its next visit.
``q_paused`` of a queue is high in the cycle after its ``pause_rx`` bit is
high, unless the queue is in drop mode in that cycle. The sticky bits serve
the scan only, so a queue can be picked again as soon as its pause ends.

A visit in cycle v reads the queue's ``q_nonempty``, ``q_flush_pending``,
drop mode, stamp and pause in cycle v. Its outcome is written at the end of
cycle v + 1 with the time of cycle v + 1, so a storm or restore decided at
that visit shows on ``q_dropmode`` and its event in cycle v + 2. A pick that
meets the visit follows section 5, and WD_CTRL at 0 in cycle v + 1 also
leaves the queue without a stamp.

A queue is watched while it is lossless, backlogged (``q_nonempty``) and
paused. The first visit that finds it so takes a start stamp. A pick of the
queue, or a visit that finds it empty, unpaused or not lossless, drops the
stamp. A storm is declared at a visit that finds the stamp at least WD_DETECT
ticks old. For a queue that stays backlogged and unpicked under a continuous
pause from cycle t, the storm event comes in a cycle from
t + (WD_DETECT - 1) * T + 1 to t + WD_DETECT * T + 2 * P.

A storm sets ``q_dropmode`` and pulses ``evt_q_storm`` in the same cycle. From
that cycle ``xoff_block`` is high for the queue's port and priority and
``q_paused`` is low. The queue is restored at a visit where its pause has been
absent for at least WD_RESTORE ticks, counted from the first visit that found
it absent, and ``q_flush_pending`` is low. This is never earlier than the
second visit after the storm, and a flush that outlasts the restore time
delays the restore only to the first visit after the detach. The restore clears ``q_dropmode`` and pulses
``evt_q_restore`` in the same cycle.

While WD_CTRL is 0 no storm is declared and no start stamp is kept. Queues
already in drop mode are still restored. WD_DETECT and WD_RESTORE must not exceed
32,767 ticks, because stamps are compared modulo 2 ** 16.
