==================================
Rockport-TM Verification Plan
==================================

1 Design Under Test
===================

The block is verified at its top level (``rp_tm``) by one SystemVerilog
testbench, ``dv/tb/tb.sv``, and three units (rp_bufmgr, rp_qmgr, rp_csr) by
testbenches of their own. The top testbench drives ``s_enq`` from link-peer
models that honour ``xoff_tx`` after a delay and send PFC frames, drains
``m_deq`` into behavioral MACs that return credits, and compares every grant
and every dequeued cell with the transaction-level model
(``dv/tlm/rp_tm_model_pkg.sv``). Expected values come from the model or from
the Rockport-TM Specification and the Rockport-TM Interface, never from the
RTL. Bound checkers in ``dv/checkers`` hold the concurrent assertions of each
unit and the cover points of this plan. The checker bound to ``rp_fifo``
asserts that every push is taken, in every instance, because the FIFO drops a
push while it is full and its users reserve room ahead.

The testbench also follows every packet from the copy unit's input to its
appends at rp_qmgr. The appends of each packet must name, in ascending port
order, every entry that the model listed for it at its last grant and no
other, and a copy that the model could not decide is settled by the block's
choice there. A copy appended later than the model's estimate takes its real
append cycle. A mismatch fails the test.

Every test is a line of ``dv/tests.txt`` and runs in ``make test``. A test
passes when it prints ``TEST PASSED`` and the simulator reports no error.

A reset can last one cycle (section 4 of the Rockport-TM Interface). A value
sampled in that cycle is from before the reset, so an assertion that compares
a value with its value of the cycle before leaves out the first cycle after a
reset, and one that looks two cycles back leaves out two. The one-cycle reset
test changes ``rst_n`` just after a clock edge, so that ``disable iff`` covers
exactly the edge that samples the reset.

2 Cover Points
==============

2.1 Mechanism
-------------

Each cover point is a labelled ``cover property`` whose label starts with
``cp_``. Most sit in the cover checkers bound to the units
(``dv/checkers/rp_*_cover.sv``) and observe only the unit's ports, which are
the channels of section 6 of the Rockport-TM Interface. The reset and
multicast flush points are bound to ``rp_tm`` and read the top-level ports and
unit ports. The points of section 2.8 name states inside a unit and read its
internal registers. Three points sit in the testbench
(``dv/tb/tb_plan_tests.svh``) and observe decisions through the reference
model, because the counts they name are not visible at any port.

``dv/cover_points.txt`` lists every label once. ``make coverage`` runs the
tests on the ``verilator:`` lines of ``dv/tests.txt`` under Verilator with
coverage and fails when a listed label is missing or has a zero count there,
so those lines name at least one test that hits each point. In the simulator
each hit calls ``rp_cover_pkg::hit``, and every test prints one line
``COVER <label> <hits>`` per point it hit before its verdict. Sequence
operators ``or``, ``within`` and ``[->N]`` are not used, because Verilator
does not check them.

2.2 Corner cases
----------------

The corner cases of the requirements map to the cover points below.

.. table:: Corner-case cover points

   ============================  ===========================================================  ==========================
   Cover point                   Condition                                                    Test
   ============================  ===========================================================  ==========================
   cp_pause_mid_round            A queue paused while it is the last DRR pick of its port     top_apply_paused
                                 and backlogged, then picked again
   cp_flush_shared_copies        First cell on m_deq of a packet one of whose copies the      top_mc_flush_shared
                                 walker has read after a flush
   cp_headroom_exact_jumbo       A 36-cell lossless packet whose admission leaves the         top_pfc_headroom,
                                 headroom exactly full, with no release in flight             top_admit_meet_1
   cp_empty_freelist_meet        No free cell, an admitted decision waiting and a cell free   top_empty_freelist
                                 in one cycle
   cp_quantum_apply_backlogged   ``cfg_apply`` for a port with a backlogged queue             top_apply_paused
   ============================  ===========================================================  ==========================

2.3 Drops and errors
--------------------

Every drop and error kind has a cover point, listed below.

.. table:: Drop and error cover points

   ============================  ===========================================================  ==========================
   Cover point                   Condition                                                    Test
   ============================  ===========================================================  ==========================
   cp_drop_malformed             ``evt_malformed``                                            top_malformed
   cp_drop_egress_threshold      Admitted decision that leaves out a requested destination    top_mc_single_threshold
                                 whose queue is not in drop mode
   cp_drop_lossless              ``evt_lossless_drop``                                        top_admit_meet_1
   cp_drop_copy_pool             ``evt_copy_drop``                                            top_mc_copy_lossy
   cp_drop_flush                 Detached list of two or more entries                         top_pfc_flush_1
   cp_drop_dropmode_append       Append accepted for a queue in drop mode                     top_storm_in_grant
   cp_drop_dropmode_arrival      ``evt_q_drop`` of a queue in drop mode                       top_pfc_flush_1
   cp_credit_overflow            ``evt_credit_overflow``                                      top_credit_overflow
   cp_pslverr_read               Read completed with PSLVERR                                  top_smoke
   cp_pslverr_write_read_only    Write to ID, SIZES, SHARED_USED or FREE_CELLS completed      top_smoke
                                 with PSLVERR
   cp_pslverr_write_unmapped     Other write completed with PSLVERR                           top_registers
   cp_pslverr_setup_in_reset     Access whose setup phase fell in reset, completed with       top_registers
                                 PSLVERR
   ============================  ===========================================================  ==========================

2.4 Resets
----------

The block has one reset. Its cover points below name the traffic that the
reset cuts, seen in the cycle before ``rst_n`` falls, and the accesses in the
first cycle after it rises. They take no ``disable iff``.

.. table:: Reset cover points

   ============================  ===========================================================  ==========================
   Cover point                   Condition                                                    Test
   ============================  ===========================================================  ==========================
   cp_reset_in_grant             Between the grant beats of one packet                        top_reset_each
   cp_reset_in_dequeue           ``m_deq_valid`` high                                         top_reset_each
   cp_reset_in_apb               APB access open                                              top_reset_each
   cp_reset_in_dropmode          A queue in drop mode                                         top_pfc_reset_flush
   cp_reset_in_multicast         A multicast packet waiting at the copy unit                  top_reset_classes
   cp_reset_in_walk              Walker release or walker copy read in the last 8 cycles      top_reset_classes
   cp_reset_under_drops          Drop event in the last 8 cycles                              top_counter_drops
   cp_reset_under_xoff           Any ``xoff_tx`` bit high                                     top_reset_classes
   cp_reset_request_first_cycle  Request accepted in the first cycle after reset              top_reset_each
   cp_reset_apb_first_cycle      APB setup phase in the first cycle after reset               top_reset_each
   ============================  ===========================================================  ==========================

2.5 Meeting rules and admission hazards
---------------------------------------

The meeting rules of section 5 of the Rockport-TM Interface and the admission
release timing of section 4.3 of the Rockport-TM Specification map to the
points below. A request accepted in cycle t sees a release that arrives in
cycle t + 1, so the points name the release channels one and two cycles after
a request of the same ingress group.

.. table:: Meeting cover points

   ============================  ===========================================================  ==========================
   Cover point                   Condition                                                    Test
   ============================  ===========================================================  ==========================
   cp_release_d_next_cycle       ``ird`` of the group one cycle after its request             top_admit_meet_1
   cp_release_w_next_cycle       ``irw`` of the group one cycle after its request             top_admit_meet_1
   cp_release_in_commit          Either release of the group two cycles after its request     top_admit_meet_1
   cp_two_releases_one_group     ``ird`` and ``irw`` of one group in one cycle                top_admit_meet_1
   cp_release_behind_charge      ``ird`` of the group charged in the cycle before, while the   top_admit_release_behind
                                 commit stage takes a request of another group
   cp_two_releases_meet_request  Both releases of one group one or two cycles after its       top_admit_meet_1
                                 request
   cp_min_crossing               Admitted packet that crosses its group minimum, decided      top_min_crossing
                                 with no release in flight
   cp_append_pick_same_queue     Append and pick of one queue in one cycle                    top_calendar_rewrite
   cp_freed_granted_next         Cell freed on the cell-free channel granted in the next      top_empty_freelist
                                 cycle
   cp_counter_read_meets_event   Access cycle of a Q_DROPS read with a drop of that queue     top_counter_saturation
   cp_counter_clear_meets_event  Access cycle of a Q_DROPS clear with a drop of that queue    top_counter_saturation
   cp_counter_saturated          Counter read returns 0xFFFFFFFF                              top_counter_saturation
   cp_drops_several_queues       ``evt_q_drop`` on two or more queues in one cycle            top_mc_single_threshold
   cp_mc_single_by_threshold     Multicast request admitted to one destination, the others    top_mc_single_threshold
                                 refused by egress thresholds
   ============================  ===========================================================  ==========================

2.6 Review cases
----------------

Each case of sections 1 to 3 of the Rockport-TM Design Review has the cover
point below where a port or channel condition can name it. Second review case
5 has none, because a deficit is not visible at any port. Later change cases
4 and 5 concern the counter drain, which is internal to rp_csr, so their
points name a clear or read of a counter that has a drop in the 16 cycles
before, when its pending count is most likely still waiting. Later change
cases 10, 11, 13 and 16 to 19 have no point of their own, and the
Rockport-TM Design Review names the tests and checkers that reach them.

.. table:: Review cover points

   ============  ==============================  ==========================================================  ==========================
   Case          Cover point                     Condition                                                   Test
   ============  ==============================  ==========================================================  ==========================
   Finding 1     cp_inflight_keeps_pointer       The last DRR pick of a port is in flight while a rival      top_random_1
                                                 is eligible, and the next DRR pick is the same queue
   Finding 2     cp_pick_same_queue_4            One queue picked in cycles t and t + 4                      top_full_rate
   Finding 3     cp_append_to_inflight           Append to a queue in flight                                 top_empty_freelist
   Finding 4     cp_tail_link_multicell          Tail link write into the last cell of a multi-cell packet   top_empty_freelist
   Finding 5     cp_link_write_read_bank         Tail link write and link read on one bank in one cycle      top_random_1
   Finding 6     cp_min_crossing                 See section 2.5                                             top_min_crossing
   Finding 7     cp_decrement_same_packet        Count decrements of one packet in consecutive cycles        top_mc_flush_shared
   Finding 8     cp_storm_after_service          Storm of a queue whose pause began within 16 cycles of      top_wd_phase
                                                 a pick
   Finding 9     cp_copy_xoff_only               ``xoff_tx`` high while the model holds the group's XOFF     top_mc_copy_lossless
                                                 low and its copy XOFF high
   Finding 10    cp_copy_burst                   Descriptor write with an append, then two more appends      top_mc_copy_lossy
   Finding 11    cp_quantum_apply_none_eligible  ``cfg_apply`` for a port whose backlogged queues are all    top_apply_paused
                                                 paused, in flight or in drop mode
   Finding 12    cp_flush_waits_inflight         A flush-pending queue in flight                             top_pfc_storm_1
   Finding 12    cp_restore                      ``evt_q_restore``                                           top_pfc_flush_1
   Finding 12    cp_pause_single_cycle           A lossless pause one cycle long                             top_pfc_wd_rules
   Second 1      cp_link_read_refused            Link read refused                                           top_random_1
   Second 2      cp_short_pause_resume           Queue paused in mid-turn for under 256 cycles, then picked  top_pfc_wd_rules
   Second 3      cp_nc_full_pool                 Network-control decision admitted with the pool full        top_nc_full_pool
   Second 4      cp_min_change_held              Minimum rewritten while SHARED_USED is not 0                top_min_change
   Later 1       cp_pick_one_context             Pick of a port with one free context                        top_empty_freelist
   Later 2       cp_calendar_adjacent_picks      Port with adjacent slots picked in cycles t and t + 4       top_calendar_adjacent
   Later 3       cp_pause_after_step             Queue eligible in cycle t - 2 and paused in cycle t         top_pfc_wd_rules
   Later 3       cp_dropmode_after_step          Queue eligible in cycle t - 2 and in drop mode in cycle t   top_pfc_wd_rules
   Later 4       cp_counter_clear_pending        Q_DROPS clear of a queue with a recent drop                 top_counter_saturation
   Later 5       cp_counter_read_pending         Q_DROPS read of a queue with a recent drop                  top_counter_saturation
   Later 6       cp_drops_two_events             ``evt_q_drop`` and ``evt_q_flush_drop`` of one queue in     top_pfc_flush_1
                                                 one cycle
   Later 7       cp_idle_after_deep_use          Every cell free for 64 cycles after 64 or more were in use  top_empty_freelist
   Later 8       cp_descriptor_meets_decrement   Descriptor write and count decrement in one cycle           top_mc_flush_shared
   Later 9       cp_calendar_load_backlogged     ``cfg_cal_load`` while every port is backlogged             top_calendar_rewrite
   Later 12      cp_copy_read_refused            Copy read refused                                           top_mc_copy_rate
   Later 12      cp_link_read_refused            See second review case 1                                    top_random_1
   Later 14      cp_release_in_commit            See section 2.5                                             top_admit_meet_1
   Later 15      cp_release_d_next_cycle         See section 2.5                                             top_admit_meet_1
   ============  ==============================  ==========================================================  ==========================

2.7 Other channel cases
-----------------------

The remaining points of ``dv/cover_points.txt`` name the channel cases below.

.. table:: Other cover points

   ============================  ===========================================================  ==========================
   Cover point                   Condition                                                    Test
   ============================  ===========================================================  ==========================
   cp_mark                       ECN mark                                                     top_mc_random_2
   cp_overflow_meets_clear       CREDIT_OVERFLOW clear in the cycle of an overflow            top_credit_overflow
   cp_storm                      Storm declared                                               top_pfc_storm_1
   cp_pause_ignored_dropmode     Pause received for a queue in drop mode                      top_mc_flush_shared
   cp_pick_after_unpause         Lossless queue picked within 4 cycles of its pause ending    top_pfc_wd_rules
   cp_stall_watchdog_off         Paused, backlogged lossless queue with WD_CTRL at 0          top_pfc_wd_rules
   cp_quantum_apply_idle         ``cfg_apply`` for a port with no backlog                     top_quantum_rewrite
   cp_calendar_load_backlogged   ``cfg_cal_load`` while every port is backlogged              top_calendar_rewrite
   cp_calendar_load_claims       ``cfg_cal_load`` while a port holds a claim                  top_calendar_claims_load
   cp_nc_preempt                 Network-control pick while a DRR queue of its port is        top_nc_preempt
                                 backlogged
   cp_flush_copy_head            Flush of a list headed by a copy                             top_mc_flush_shared
   cp_copy_read_meets_walker     Copy read and walker copy read waiting together              top_flush_copies_busy
   cp_copy_read_refused          Copy read refused                                            top_mc_copy_rate
   cp_copy_link_same_bank        Copy prefetch and copy read on one copy-link bank            top_mc_copy_rate
   cp_two_copies_released        Two copies returned in one cycle                             top_flush_copies_busy
   ============================  ===========================================================  ==========================

2.8 Internal cases
------------------

The cases below lie inside a unit and were first reached by the tests named.
The unit tests reach them in phases of their own, which also check the
counts, lists and references of the unit as in every other phase.

.. table:: Internal cover points

   ============================  ===========================================================  ==========================
   Cover point                   Condition                                                    Test
   ============================  ===========================================================  ==========================
   cp_counter_drain_forward      Counter drain whose base comes from the write of a drain     unit_csr_small
                                 of its own queue two cycles before
   cp_counter_drain_saturated    Counter drain whose base and pending count pass 0xFFFFFFFF   unit_csr_small
   cp_prefetch_meets_tail_write  Tail link write of a cell whose successor prefetch was       unit_qmgr_small_1
                                 taken in that cycle or the one before
   cp_descriptor_buffer_full     New descriptor write while decrements, buffered or in        unit_bufmgr_desc_a
                                 flight, hold 5 of the 7 entries, the most that their
                                 admission rule allows, and no entry holds a descriptor
   cp_pick_in_visit_write        Pick of a queue in the write cycle of a watchdog visit       top_wd_visit_pick
                                 that read it as watched
   cp_pkt_fifo_full              Completed-packet FIFO of rp_bufmgr_grant holding all 4       unit_bufmgr_small_1
                                 entries
   cp_dead_fifo_full             Dead-packet FIFO of rp_bufmgr_desc holding all 4 entries     unit_bufmgr_desc_small
   ============================  ===========================================================  ==========================

The counter drain forwards from its write stage only for a drain of the same
queue in consecutive cycles, which the drain head never makes, because it
always moves past the queue it has just drained. Those two branches are
excluded in ``dv/coverage_exclusions.txt``. With more than one segment of 16
queues the head also needs at least three cycles to come back, so the
forward from the wrote stage is reached only by a counter of 16 queues or
fewer (``unit_csr_small``).

3 Tests of the Plan
===================

The tests below were added for the gaps and hazards of this plan. Their
expected values come from the model or from the documents named.

.. table:: Plan tests

   =========================  =====  ===========================================================================
   Test                       Build  Checks
   =========================  =====  ===========================================================================
   top_mc_single_threshold    A, B   A multicast request whose other destinations fail alpha 1/16 is admitted
                                     to one destination, appended once without a copy entry or descriptor,
                                     released from ``m_deq``, counted as one Q_DROPS on each refused queue, and
                                     taken as unicast by the model
   top_counter_saturation     A      A Q_DROPS word loaded 16 below 0xFFFFFFFF through the register-file model
                                     saturates and holds. Reads and clears under one drop per cycle return
                                     exactly the counts of section 8.4 of the interface, both in the cycle of a
                                     drop and away from it
   top_admit_meet_1, _2       A      A lossless group with a minimum of 8, XOFF at 20 and 36 cells of headroom,
                                     beside a lossy group that fills a shared pool of 32, sends unicast and
                                     multicast, so both release channels meet its requests. Every decision is
                                     compared with the model. In each round the minimum, its crossing, the XOFF
                                     level, an exactly full headroom and one cell over are probed with nothing
                                     in flight, and SHARED_USED must equal the model's exact count
   top_wd_phase               A, B   A backlogged lossless queue is paused, its pause lifted for 16 cycles at
                                     an offset stepped by 3 cycles over one scan period (48 trials in build A,
                                     22 in build B), then paused until it storms. Picked in the gap, the storm
                                     comes from its last pick within the window of section 8.6 of the
                                     interface. Not picked, for want of credits, the stamp survives and the
                                     storm comes within the window counted from the backlog
   top_calendar_rewrite       A      Every port backlogged behind stalled MACs, then released. The reset
                                     calendar is measured, the calendar and its length are rewritten to 24
                                     slots, and each port's share of packet starts must match each calendar
                                     within 0.01 with no port empty or stopped
   top_reset_classes          A      Resets with multicast copies in creation, the walker busy and XOFF
                                     asserted, each followed by a request and an APB read in the first cycle
   top_apply_paused           A      Shadow quanta applied while both backlogged queues of a class group are
                                     paused. After the pause the queues share bytes as the new quanta say
                                     (3 to 1, within 10%)
   top_storm_in_grant         A      Jumbo frames keep the grant sequencer busy for a paused lossless queue
                                     until it storms, so appends meet drop mode. Q_DROPS rises by the model's
                                     count of admission drops and flushed entries
   top_flush_copies_busy      A      200 single-cell multicast packets wait on three ports. One port storms
                                     and the other two MACs start at the storm, so walker and rp_deq copy
                                     reads and frees meet. The stormed queue counts one drop per flushed copy
   top_credit_overflow        A, B   One extra credit on a full port sets only its CREDIT_OVERFLOW bit, and
                                     clearing writes swept across the last of a train of overflows leave the
                                     flag set exactly when an overflow came in or after the access cycle
   top_apb_decode_1, _2       A, B   4,000 random transfers, back to back or after 1 to 5 idle cycles in which
                                     PADDR, PWRITE, PWDATA, PSTRB and PPROT change every cycle, mostly to
                                     mapped addresses. Every read and PSLVERR matches the register map and its
                                     writes, and a quiet read of the whole map follows
   top_credit_meet            A, B   One extra credit pulse placed 12 cycles before to 3 cycles after the
                                     access cycle of a read, of a clearing write and of a write that clears
                                     every other flag. At each offset the write must keep the flag exactly
                                     when the read did not see it, a pulse at or after the access cycle must
                                     survive, and W1C byte strobes clear only their own flags
   top_storm_small            A, B   Storms at detection times of 1 to 30 ticks and tick lengths of 1 to 4
                                     cycles, where two scan periods are long against the detection time, each
                                     within the window of section 8.6 of the interface and within the bounds
                                     that its visit rules give: the stamp at a visit in the first scan
                                     period of the pause, the storm whole scan periods later and two cycles
                                     after its visit
   top_admit_release_behind   A      Pairs of 64-byte unicast packets from two ingress groups, with a random
                                     gap of 0 to 3 cycles after each pair, so that a release of the group
                                     charged in the cycle before meets a commit of the other group. Every
                                     admitted packet leaves, the buffer drains, the group counts are checked
                                     by rp_admit_grp_chk, and cp_release_behind_charge must be hit
   top_wd_visit_pick          A      As top_wd_phase, with the gap opened 1 to 16 cycles before the watched
                                     queue's visit, so that a pick lands in the write cycle of a visit that
                                     read the queue as watched. Each storm comes within the window counted
                                     from the last pick, and cp_pick_in_visit_write must be hit
   top_calendar_slotless      A, B   Both build A slots of port 3 (the one slot in build B) are rewritten to
                                     name port 4 (port 0), under single-cell traffic at 1/20 of line rate to
                                     queue 0 of every port. Port 3 must send no cell in 20,000 cycles and its
                                     packets must wait, then the calendar is restored and every packet leaves
                                     as the model says
   top_small_quanta_wait      A, B   Queue 0 of port 0 and its group get quanta of 256 bytes, then a
                                     4,096-byte packet and a 64-byte packet go to that queue alone. Both
                                     leave in order, and the wait of the single cell is printed
   top_reset_one_cycle        A, B   Eight resets of exactly one cycle at random moments, 500 to 2,500
                                     cycles apart, under random unicast traffic on every port, then 60
                                     packets a port after the last. Every packet admitted after a reset
                                     leaves as the model says, and the buffer drains
   unit_csr_small             Unit   Every counter of one queue counts in every cycle with no other queue
                                     pending, then the same after its words are loaded 40 below 0xFFFFFFFF.
                                     Each read matches the testbench's saturating counts
   unit_qmgr_*                Unit   Single-cell appends and picks with prefetches taken 10% of the time,
                                     and the cells of a picked head that still has a prefetch held are used
                                     again at once. A prefetch must meet a tail link write of its word
   unit_bufmgr_desc_a         Unit   Decrements only of packets in one descriptor bank, each to a packet
                                     other than the last five, while new multicast packets write
                                     descriptors. Every count, release and cell is checked, and
                                     cp_descriptor_buffer_full must be hit
   top_nc_strict              A, B   From the first cycle the network-control queue and DRR queue 0 of port 0
                                     each hold five or more waiting 2,048-byte unicast packets from ingress
                                     priorities 0 to 2, and the MAC drains at line rate. Over 60,000 cycles
                                     no network-control packet may start behind more than two DRR starts
                                     counted from its last grant (section 3.1), and the port must stay within
                                     0.5% of line rate
   top_calendar_adjacent5     A, B   Build A: CAL_LEN 24 with port 0 in slots 0 to 4, ports 1 to 15 once and
                                     ports 16 and 17 twice, spread. Every calendar port holds 400 or more
                                     waiting single-cell packets, in proportion to its slots, and each MAC
                                     returns a credit in the cycle after its cell. Over 4,000 cycles port 0
                                     must take 5/24 = 0.2083 of the packet starts and every other port k/24,
                                     each within 0.01. Build B uses the calendar of section 3.2
   top_full_rate_jumbo        A, B   9,216-byte unicast requests on every port in every cycle in which the
                                     source has room, each to its own port, and each MAC returns a credit in
                                     the cycle after its cell. Once the cells held grow by at most 10 in
                                     1,000 cycles, which must happen within 60,000 cycles, cells granted and
                                     cells dequeued per cycle over 20,000 cycles must each be at least 0.99
   =========================  =====  ===========================================================================

3.1 Network-Control Bound
-------------------------

A network-control packet becomes visible to the scheduler a few cycles after
its last grant. A DRR packet picked before then can still start after that
grant, but from its pick to its last cell it holds one of the two packet
contexts of its port (section 5.2 of the Rockport-TM Specification). While
the network-control queue holds a packet, in flight or not, the port must take
no new DRR pick. At most two DRR packets can therefore start between the last
grant of a network-control packet and its own start, and top_nc_strict allows
exactly two. With the network-control queue kept backlogged, its packets then
leave back to back.

The reference model checks the same rule at every DRR packet start of every
test. Such a packet was picked no earlier than the last cell of the port's
packet two back, less the model's pick slack of 16 cycles. The start is
reported when, from 16 cycles before that point, the network-control queue of
its port held an unstarted packet that was not paused, not in drop mode and
not a copy that admission may have left out.

3.2 Calendar of Build B
-----------------------

A port with k of the L slots gets k / L of the evaluations only up to one
evaluation in 4 cycles. The four shares of build B add up to 1, so every port
within that limit has exactly 1/4 and all four ports are in the calendar. With
five adjacent slots for port 0, the shortest such calendar has 20 slots, five
for each port. top_b_calendar_adjacent5 places port 0 in slots 0 to 4 and
ports 1, 2 and 3 in turn in slots 5 to 19, fills 1,200 single-cell packets per
port and measures 3,000 cycles. Every port is then at the limit, and the
window after each evaluation spaces a port's evaluations 4 cycles apart
whatever happens to its claims, so a lost claim changes no share there. The
test checks that each port takes 0.25 of the packet starts within 0.01 and
that no port runs empty. The claims of five adjacent slots are checked in build
A only.

3.3 Calendar Claims and the Service Bound
-----------------------------------------

Every claim lapses when a calendar is loaded, and the slots that the old
search passes in the cycle of the strobe and in the next cycle give no claim
(section 6.1 of the Rockport-TM Specification). rp_sched_cal_chk asserts that
no port holds a claim in the second and third cycles after each
``cfg_cal_load`` strobe, so every later claim comes from the new calendar.
Section 12.5 of the specification bounds a wait by
12 + (G - 1) + C + (N - 1), where C covers the claims of other ports, and a
wait that starts with a new calendar by the same sum without C. The tests
below check both forms with their own wait counts, beside the concurrent form
in rp_tm_prop_chk.

.. table:: Calendar claim tests

   ===============================  =====  =================================================================
   Test                             Build  Checks
   ===============================  =====  =================================================================
   top_calendar_claims_load         A      Long runs of adjacent slots give ports 0, 9 and 13 many claims
                                           while a queue of port 1, which that calendar leaves without a
                                           slot, is backlogged. Then a 50-slot calendar that gives port 1
                                           one slot is loaded, several times in turn. The wait of that
                                           queue from each load must stay within 78 cycles, the bound
                                           without C
   top_calendar_claims_rewrite, _2  A      Calendars built from runs of 1 to 6 adjacent slots of one port
                                           are loaded every 20 to 400 cycles under single-cell unicast
                                           traffic on every port, with short pauses of single priorities
                                           and MACs that hold back credits for a while. Every wait must
                                           stay within the bound of the calendar in force, without C for
                                           a wait from a load
   top_b_calendar_claims_rewrite    B      As top_calendar_claims_rewrite, with the four ports of build B
   top_calendar_claims_static       A      Calendars with runs of up to 17 adjacent slots of two to four
                                           ports, each held for about 24 rounds, with one-slot ports
                                           watched. Bursts to the watched queues start their waits at many
                                           calendar positions, while pauses and credit stalls of the
                                           claim-holding ports change their claims between rounds. Every
                                           wait must stay within the bound with C
   top_b_calendar_claims_static     B      As top_calendar_claims_static, with the four ports of build B
   ===============================  =====  =================================================================

4 Results
=========

The results below were measured in the simulator by the named tests of
``make test``, and under Verilator with the build options of the test
runner (``vl_`` runs).

.. table:: Plan results

   =============================  ==========================================================  ===============================
   Item                           Result                                                      Measured by
   =============================  ==========================================================  ===============================
   Cover points                   89 of 89 hit, each by at least one test on a                ``make coverage``
                                  ``verilator:`` line
   FIFO cover points              cp_pkt_fifo_full hit 10 and 1 times, cp_dead_fifo_full      vl_unit_bufmgr_small_1,
                                  33 times, with Verilator coverage                           vl_unit_bufmgr_desc_small
   Counter saturation             Q_DROPS loaded at 0xFFFFFFF0 reads 0xFFFFFFFF after 60      top_counter_saturation
                                  drops and holds. 207 reads and 3 clears met a drop in
                                  their access cycle, every read exact
   Single destination by          20 of 20 packets appended once as unicast, no copy entry,   top_mc_single_threshold,
   thresholds                     20 drops on each refused queue (builds A and B)             top_b_mc_single_threshold
   Storm window around visits     48 trials (A) and 22 (B), no storm early or late            top_wd_phase, top_b_wd_phase
   Calendar rewrite               Every port within 0.0004 of its share before and after,     top_calendar_rewrite
                                  none empty
   Admission meetings             Seed 2: both release channels met on the group in 18        top_admit_meet_2
                                  cycles, and cp_two_releases_meet_request was hit 19 times.
                                  4,936 of 7,116 decisions lay between the model's bounds
   Plan tests under Verilator     13 of 13 plan test lines pass                               ``vl_`` runs of plan tests
   Register decode under noise    4,000 transfers per run, about 1,500 back to back and       top_apb_decode_1, _2,
                                  2,500 after changed addresses, 0 mismatches, then 1,205     top_b_apb_decode
                                  (A) and 583 (B) registers exact on a quiet pass
   Credit overflow meets          At every offset from 12 cycles before to 3 after the        top_credit_meet,
                                  access cycle, the clearing write kept the flag exactly      top_b_credit_meet,
                                  when the read missed it (pulses from one cycle before the   top_b_credit_overflow
                                  access on). Build B train sweep as in build A
   Storms at small settings       15 storms per build, each inside the interface window and   top_storm_small,
                                  the scan-visit bounds, one exactly at the lower bound       top_b_storm_small
   Picks in a visit write         16 trials, no storm early or late, 3 picks in the write     top_wd_visit_pick,
                                  cycle of a watched visit in each simulator                  vl_top_wd_visit_pick
   Internal unit cases            cp_counter_drain_forward 658 and                            vl_unit_csr_small,
                                  cp_counter_drain_saturated 170 hits, 11 prefetches met      vl_unit_qmgr_small_1,
                                  by a tail link write of their word, 13 descriptor writes    vl_unit_bufmgr_desc_a
                                  with decrements holding 5 entries
   Port without a slot            Port 3 sent no cell in 20,000 cycles while 38 (A) and 193   top_calendar_slotless,
                                  (B) of its packets waited, every packet left after the      top_b_calendar_slotless
                                  restore, and the longest counted service wait was 9 cycles
   Small quanta behind a long     The single cell left 85 (A) and 63 (B) cycles after the     top_small_quanta_wait,
   packet                         4,096-byte packet, in order and with no assertion firing    top_b_small_quanta_wait
   Resets of one cycle            8 resets a run, 2,155 (A) and 1,563 (B) packets admitted,   top_reset_one_cycle,
                                  every one checked by the model, buffer empty after the      top_b_reset_one_cycle
                                  drain
   New tests under Verilator      The lines of the coverage leg pass: 8 resets a run with     vl_top_reset_one_cycle,
                                  2,290 (A) and 1,164 (B) packets admitted, port 3 held 38    vl_top_b_reset_one_cycle,
                                  packets while slotless (A), and the single cell left 63     vl_top_calendar_slotless,
                                  cycles after the long packet (B)                            vl_top_b_small_quanta_wait
   Appends against the model      37,315 packets, every one appended as the model listed it   The multicast tests, and
                                                                                              top_mc_random on seeds 3 to 8
                                                                                              and 4 to 6 (build B)
   Strict priority of network     Build A: 95 network-control and 1 DRR start in 60,000       top_nc_strict,
   control                        cycles, at 0.9992 of line rate, none behind the bound of    top_b_nc_strict
                                  2. Build B: 472 and 1. The model's check of the rule
                                  passes in every test
   Five adjacent calendar slots   Build A: port 0 took 0.2082 of 4,000 starts against         top_calendar_adjacent5,
                                  0.2083, the others within 0.01 of 1/24 and 2/24. Build B:   top_b_calendar_adjacent5
                                  every port 0.2500, also under Verilator
   Jumbo frames at full rate      Build A: 0.9989 cells granted and 0.9989 dequeued per       top_full_rate_jumbo,
                                  cycle, 101 cells held from 6,000 cycles on. Build B: the    top_b_full_rate_jumbo
                                  cells held still grew by 46 in 1,000 cycles at 60,000
                                  cycles, then 0.9940 granted and 0.9468 dequeued per
                                  cycle, the same under Verilator. Build B fails (known
                                  issue)
   =============================  ==========================================================  ===============================

5 Limits
========

The admission hazard tests compare decisions under traffic with the model's
bounds, which leave a decision open while a release of its group may be in
flight (8 cycles of slack). Under the meeting traffic most decisions lie
between the bounds, and LOSSLESS_DROPS is only checked to lie between them.
Decisions at the boundaries are exact only in the probes with nothing in
flight. The cycle-exact rule of section 4.3 of the specification (a release
arriving in cycle t + 1 is seen, one arriving later is not) is covered but
not checked cycle by cycle.

The counter saturation test needs the register-file path of build A, so it
has no build B line. It loads the counter word through the register-file
model and loads the same value into the counter checker's own counts, so the
checker's read check stays on.
