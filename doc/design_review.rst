==========================
Rockport-TM Design Review
==========================

1 Findings
==========

The architecture was reviewed before design work by working concrete cases
through it. The findings below are those that held for the plan, with the fix
taken and the test or run that covers each. Test names are those of
``dv/tests.txt``, and a run is named by its make target. A checker name
(``rp_*_chk`` in ``dv/checkers``) stands for its concurrent assertions, which
run in every test of the testbench it is bound into. Where a test meets a case
only in part, a note in section 4 says what is not reached.

.. table:: Review findings

   ===  ==================================================================  ========  ====================================================  ==============================
   No.  Failing case                                                        Severity  Fix                                                   Covered by
   ===  ==================================================================  ========  ====================================================  ==============================
   1    Two queues at quanta 1:3, the one in flight is skipped and gets     High      A queue in flight with a positive deficit keeps the   top_fairness, top_random_1
        its quantum again, so picks alternate 1:1 and deficits grow until             pointer, and its port takes no DRR pick until the
        they wrap                                                                     head advance. Same at group level.
   2    Pick, pop, link read and head advance make a 6 to 7 cycle loop per  High      Per-queue next QD, prefetched for single-cell and     top_single_queue,
        queue, below the 5.16 cycles a 50 GbE port needs                              copy heads, so the pop installs the successor         top_b_single_queue
   3    A prefetch returns an old word after an append behind a lone head,  High      An append to a queue whose tail is its head loads     top_append_pick_race (note 1)
        and the stale successor loses the appended packet                             the next QD and overrides reads in flight
   4    An append behind a multi-cell tail overwrites the first cell's      High      The last cell pointer travels with the packet and     top_multicell_b2b
        link word and cuts the tail's chain                                           becomes the tail link address
   5    A link write has no slot when it meets a same-bank read, capping    High      Write buffer in front of the banks. Reads go first,   unit_bufmgr_a_1,
        grants or dequeues at 7/8 of a cell per cycle                                 and writes drain into free banks                      top_full_rate, top_random_1
   6    The shared pool leaks at a minimum crossing (min 16, used 12, a     High      Only the part above the minimum is charged to the     top_min_crossing
        6-cell packet charges 6 and releases 2)                                       pool. Per-group stored counts (second review 4).
   7    Two read-then-write decrements of one reference count both write    High      One read-modify-write pipeline with forwarding        unit_bufmgr_desc_a,
        the same value, and the packet is never freed                                                                                       top_mc_release_burst
   8    A storm is declared up to one scan period late when service stops   High      Stamp at the first visit that finds the queue         top_wd_phase, top_b_wd_phase,
        just after a visit                                                            paused, cleared by a pick or an unpaused visit        top_pfc_storm_1
   9    Lossless multicast exhausts the copy pool with no XOFF and is       High      Copy reserve and copy XOFF and XON levels that        top_mc_copy_lossless
        dropped                                                                       assert XOFF for the sending group
   10   Multicast tops out at 2/3 of a copy per cycle                       Medium    Descriptor written with the first copy, two copy RAM  top_mc_copy_rate
                                                                                      banks, copy link RAM behind a write buffer
   11   Shadow quanta applied mid-round because paused and in-flight        Medium    Applied at once only when the port has no backlogged  top_apply_paused,
        queues look idle                                                              queue, otherwise at the group wrap                    top_quantum_rewrite
   12   A stormed queue is picked while its flush waits, a restore          Medium    Flush-pending queues take no picks and no appends,    top_pfc_storm_1,
        precedes the flush, and short pauses are missed                               restore follows the detach, sticky pause bits         top_cov_restore_hold,
                                                                                                                                            top_pfc_wd_rules
   ===  ==================================================================  ========  ====================================================  ==============================

2 Second Review
===============

A second reading of the plan and the requirements gave the cases below. Each
held for the plan as written.

.. table:: Second review cases

   ===  ==================================================================  ========  ====================================================  ==============================
   No.  Failing case                                                        Severity  Fix                                                   Covered by
   ===  ==================================================================  ========  ====================================================  ==============================
   1    A link read loses its bank to a full write buffer, the fixed        High      Link reads are granted by a handshake and answered    unit_bufmgr_a_1, top_random_1
        latency returns a wrong successor and the queue's list is lost                two cycles later. A cell is sent and freed only
                                                                                      after its granted read.
   2    Turns cut short by pause carry a deficit that grows by a quantum    High      A quantum is added only to a zero or negative         top_short_pauses,
        per turn, then the queue starves its peers for 0.58 ms                        deficit, so an interrupted turn resumes               top_pfc_wd_rules
   3    A full shared pool drops a one-cell network-control packet whose    High      A packet that fits in its group's unused minimum      top_nc_full_pool
        group has its minimum unused, because alpha x 0 admits nothing                skips the egress threshold
   4    A minimum changed under traffic leaves the shared pool charged or   High      Each group stores its shared-cell count, and a        top_min_change
        releases cells never charged                                                  release returns cells from the stored counts
   5    Clearing a negative deficit when a queue empties lets an            Medium    Only a positive deficit is cleared when a queue or    top_neg_deficit
        intermittent queue send twice its share                                       group becomes empty
   ===  ==================================================================  ========  ====================================================  ==============================

3 Review of Later Changes
=========================

The changes below altered the architecture after the first landing. They
pipelined the scheduler, the admission counters, the watchdog visit and the
register decode for the clock, moved the per-queue counters into register
files, and built the copy unit and its pool. Later changes held network
control through the walk of its head, widened the calendar claims, shortened
the counter drain and timed the reset input. Each was worked through with the
cases below before it was taken. Rows 24 to 26 are cases of failing runs
instead: they made claims lapse at a calendar load, gave the service bound a
term for claims, and shortened the queue manager's prefetch round robin.

.. table:: Later change cases

   ===  ==================================================================  ========  ====================================================  ==============================
   No.  Failing case                                                        Severity  Fix                                                   Covered by
   ===  ==================================================================  ========  ====================================================  ==============================
   1    The eligibility summary is a cycle old and port status shows a      High      A port picked in the previous cycle counts as ready   top_line_rate,
        pick's context two cycles late, so a port with one free context               only with both contexts free, and a port waits 3      top_empty_freelist,
        picked in cycle t still looks ready at t + 2                                  cycles after every evaluation                         rp_sched_chk
   2    A calendar with two adjacent slots of one port gives that port 1    Medium    A slot passed while its port waits out its window is  top_calendar_adjacent
        of 7 evaluations instead of 2 of 8                                            kept as a claim and served before the calendar
   3    The DRR step reads status two cycles before its pick, so a queue    High      The pick is checked against its own cycle's status,   top_pause_mid_round,
        can be paused, put in drop mode or flushed in between                         and a refused pick commits nothing                    top_pfc_wd_rules, rp_sched_chk
   4    A counter clear meets a drain of the same queue in flight, and the  High      The drain is cancelled at every stage and the         unit_csr_a,
        drain writes the old sum back after the clear                                 counter's written flag is cleared                     top_counter_saturation
   5    A counter read meets a drain write of the same word                 Medium    The read adds the RAM word, the drain in flight and   unit_csr_a,
                                                                                      the pending count                                     top_counter_saturation,
                                                                                                                                            rp_csr_count_chk
   6    An event on every queue every cycle overflows a narrow pending      High      Pending widths cover the worst drain interval (231    unit_csr_a, rp_csr_count_chk
        count before the drain comes around                                           cycles in build A), asserted in the checker
   7    An idle free list with a non-empty stack moves one pointer pair     Medium    The cache spills at six pointers and refills at two,  top_pwr_idle
        between cache and RAM every cycle and never stops enabling the RAM            so an idle list leaves its RAM alone
   8    A descriptor write waits behind a full descriptor write buffer      Medium    One buffer entry is kept for descriptor writes, so a  top_mc_release_burst,
        while the first copy of its packet is already appended                        descriptor write is never refused                     top_mc_copy_rate,
                                                                                                                                            rp_bufmgr_chk (note 2)
   9    The calendar's slot candidates are registered a cycle before the    High      The candidate stage leaves out the ports still in     top_calendar_adjacent,
        search, so they miss the port evaluated in that cycle and a                   their window in the next cycle. The slots of the      top_calendar_rewrite,
        calendar load, and a port is found again inside its window or on a            port just evaluated are removed by a mask registered  top_line_rate,
        slot it no longer owns                                                        with its evaluation, and the search reads a calendar  rp_sched_cal_chk
                                                                                      copy loaded one cycle after the candidates' copy
   10   Stage 2 selects the granted step from the registered steps of       High      The grant register and the steps load together on     top_fairness,
        every port, and a grant left from an earlier evaluation selects a             every evaluation, and stage 3 takes stage 2 only in   top_quantum_rewrite,
        stale step                                                                    the cycle after one                                   rp_sched_chk
   11   Back-to-back register accesses, where a setup phase follows the     Medium    The flags are decoded from the setup-phase address    unit_csr_a, top_registers,
        access before it, act on decode flags of the previous address                 and load with ``addr_reg`` under the same enable      top_apb_decode_1,
                                                                                                                                            rp_csr_chk
   12   A link or copy read is refused after the arbiter has chosen the     High      The read request passes a two-entry register slice    top_mc_copy_rate,
        next read, and the refused read changes on the channel or a                   that keeps order, and a context loads no second read  top_mc_random_1, rp_deq_chk
        response reaches the wrong context                                            before its first is granted                           (note 3)
   13   A charge or release reads its group in cycle c while another slot   High      Each update slot takes the counts written to its      top_random_2,
        writes that group at the end of c, and its own write in c + 1                 group in the previous cycle instead of the read       top_admit_meet_1,
        undoes that update                                                            ones, and a stalled charge keeps the counts it wrote  top_admit_meet_2,
                                                                                                                                            top_admit_release_behind,
                                                                                                                                            rp_admit_grp_chk
   14   A release in the update stage and the charge of the commit stage    High      The read stage compares the release's group with the  top_admit_meet_1,
        hit one group, and both write it                                              group the commit stage holds in the next cycle (the   top_admit_meet_2,
                                                                                      decision's when the pipeline moves, its own when it   rp_admit_grp_chk
                                                                                      stalls). A matching release is merged into the
                                                                                      charge.
   15   Decisions no longer see an ingress release that arrived in the      Medium    Rule in the specification (section 4.3): the group    top_admit_meet_1,
        cycle after the request, because the update stage writes a cycle              counts show ingress releases up to cycle t and the    top_min_crossing,
        later                                                                         shared total up to cycle t - 1                        top_pfc_headroom (note 4)
   16   The precompute stage indexes alpha, mark level and drop mode of     Medium    Each destination port has its own registered one-hot  make synth-units, top_random_1
        144 queues with a computed queue number, too slow for one cycle               queue select, decoded in the profile stage
   17   The watchdog writes a visit one cycle after reading it, so a pick   High      The write compares the pick with the registered       top_wd_phase, top_b_wd_phase,
        in the write cycle is lost under a kept stamp, and the storm comes            visit queue and drops the stamp. The live pause       rp_pfcwd_chk (note 5)
        one cycle past the window of a pause from cycle t                             starts the fast scan in the first cycle of a pause.
   18   In the full build the live pause reaches every sticky bit through   High      Each sticky bit is set by its own pause and cleared   make synth, top_pfc_storm_1,
        the fast-scan decision, the visit and one shared enable of fanout             by its own consume. The consume mask is decoded from  top_pwr_scan, rp_pfcwd_chk
        144, about 24 cells from a late input                                         registers and meets the visit in one AND, and the
                                                                                      queue pause flops have their own enables
   19   In build B the prefetch fire strobe, which follows the link port's  High      A tag stage loads only behind a valid tag, so the     make synth,
        bank check, enables every response tag stage, the hold payload and            strobe enables the first tag stage and the request    top_b_single_queue,
        the safe flag of all 64 queues, and the round-robin mask takes a              register alone. It is ANDed in after the pick's       unit_qmgr_small_1
        second prefix over the pick                                                   reduction, and the mask reuses the prefix that found
                                                                                      the first request
   20   A network-control queue in flight leaves its port eligible through  High      While the network-control queue is in flight and      top_nc_strict,
        its DRR queues, so 8-cell control and DRR packets alternate                   neither paused nor in drop mode, its port's DRR       top_b_nc_strict, rp_sched_chk
                                                                                      queues do not make the port eligible and its step
                                                                                      takes no DRR pick
   21   Five adjacent calendar slots of one port give it 4 of every 23      Medium    The claim count holds 16, a quarter of the 64 slots,  top_calendar_adjacent5
        evaluations, because a two-bit claim count keeps only three claims            and a flop of its own tells the search that a port
                                                                                      holds a claim
   22   In the full builds an APB clear reaches the enables of the counter  Medium    The wrote stage loads on every write, because its     make synth, unit_csr_a,
        drain's wrote stage, and the drain head's segment compare fans out            forward flags already leave out a cleared write, and  top_counter_saturation
        to the muxes of every queue, both near zero slack                             the head is a one-hot register per queue
   23   The reset input is a false path in synthesis, so a release that     Medium    The reset input is timed with the data inputs'        make synth, make pnr
        reaches some flops a cycle late would let a port accept a transfer            budget in synthesis, and in layout from global
        while the logic behind it is still in reset                                   placement on
   24   Claims held at a calendar load go ahead of the new calendar,        Medium    Every claim lapses at a load (specification section   top_calendar_claims_load,
        whose bound counts only its own slots: ports 0, 9 and 13 carry                6.1), so a wait that starts with the new calendar     top_calendar_claims_rewrite,
        13 to 14 claims each into a 50-slot calendar and a queue of the               keeps the bound without claims                        rp_sched_cal_chk
        one-slot port 1 waits 79 cycles against 78
   25   Under one calendar too, claims held when a wait starts go ahead     Medium    The bound takes a term of 16 claims for each of at    top_calendar_claims_static,
        of the slot: ports 0, 1 and 2 with runs of adjacent slots take                most four ports that can hold claims (specification   top_b_calendar_claims_static
        three of every four evaluations and a one-slot port waits 80                  section 12.5)
        cycles against 68
   26   The queue manager's prefetch round robin is too deep for 2.6 ns     Medium    A two-or-more flag per queue, one prefix over the     make synth
        once the reset is timed: build B at -174.4 ps from a packet                   doubled request vector, and the fire strobe and the
        count through the request prefix of 64 queues                                 pick selecting last
   ===  ==================================================================  ========  ====================================================  ==============================

4 Coverage Notes
================

The notes below give the parts of a case that its tests do not reach.

.. table:: Coverage notes

   ====  ================  ==========================================================================
   Note  Case              Not reached
   ====  ================  ==========================================================================
   1     Finding 3         top_append_pick_race appends to a queue in the cycle of its pick
                           (``cp_append_pick_same_queue``), but no cover point confirms a prefetch
                           in flight while the tail link write of the same word is made. The rp_qmgr
                           unit testbench counts such races and counted none in its four tests.
   2     Later change 8    rp_bufmgr_chk asserts that the descriptor write buffer always keeps a free
                           entry, but no cover point confirms a descriptor write while decrements hold
                           every other entry.
   3     Later change 12   Link and copy reads are refused (``cp_link_read_refused``,
                           ``cp_copy_read_refused``), but no test holds a link read refused for more
                           than two cycles while the read slice holds the next read.
   4     Later change 15   Releases arrive in the cycle after a request of their group
                           (``cp_release_d_next_cycle``), but the tests compare such decisions with
                           the reference model's bounds, so the rule is not checked cycle by cycle.
   5     Later change 17   top_wd_phase sweeps picks across the visit of the watched queue and
                           rp_pfcwd_chk asserts the outcome of every visit, but no cover point
                           confirms a pick in the write cycle of a visit.
   ====  ================  ==========================================================================

5 Lookup Block
==============

The plan of the lookup block was reviewed before design work in the same way.
The findings below are those that held for the plan, with the fix taken and
the test that covers each. Test names are those of ``dv/lkp/tests.txt``.

.. table:: Lookup review findings

   ===  ==================================================================  ========  ====================================================  ==============================
   No.  Failing case                                                        Severity  Fix                                                   Covered by
   ===  ==================================================================  ========  ====================================================  ==============================
   L1   A rule copied into some 300 buckets is changed by in-place writes   High      Each slot has a live bit per root bank. New and       lkp_l1_many_buckets,
        over thousands of cycles, so lookups in between see the new rule              changed slots are written live in the standby bank    lkp_commit_traffic
        for some destinations and the old one for others                              only, a commit makes the change visible at once, and
                                                                                      follow-up writes set or clear the other bit
   L2   One command at a time, with APB staging and a forced slot per       High      A command queue of four entries with their data, a    lkp_l2_queue_overlap,
        command, takes about 3,000 cycles for a route change and 37,500               staging buffer that keeps its contents, and one slot  lkp_update_rate
        for a wide rule, which misses the update rates                                RAM per bucket slot
   L3   A default action held in a register outside the root banks          Medium    The default action is part of each family's ACL root  lkp_l3_default
        changes before the commit, so lookups in between see a default                entry in both banks and changes with the commit
        that neither policy has
   L4   A key's last RAM reads (bucket and route result) come up to 35      Low       Idle is counted from the pipeline draining            lkp_l4_idle_drain, lkp_idle
        cycles after the key, past "16 cycles after the last lookup"
   L5   Priority ties broken by slot position make a result depend on       Low       Ties go to the lower rule ID, in the block and the    lkp_l5_priority_ties,
        where software placed the rules                                               model                                                 unit_rule_compare
   ===  ==================================================================  ========  ====================================================  ==============================

The RTL was then read against the documents by working the cases of the
plan through it cycle by cycle, and the tests found one fault of their own.
The cases below held for the RTL and were fixed.

.. table:: Lookup RTL cases

   ===  ==================================================================  ========  ====================================================  ==============================
   No.  Failing case                                                        Severity  Fix                                                   Covered by
   ===  ==================================================================  ========  ====================================================  ==============================
   L6   A READ of a trie level and a READ of an ACL level launched in       Low       The trie reports a READ word in the cycle after its   unit_trie_walk,
        adjacent slots reach rp_lkp_upd in one cycle, because the trie                RAM access, like the other walks                      rp_lkp_trie_chk
        word passed an extra flop, and RDATA keeps the older READ
   L7   m_result_valid stays high in the first cycle of a reset while       Medium    m_result_valid is gated with rst_n                    lkp_reset_traffic,
        results wait in the FIFO                                                                                                            lkp_reset_command
   L8   An APB write performed in the last cycle before a reset still       Low       A write cut by a reset before PREADY writes nothing   lkp_reset_command (a CMD
        lands in the staging buffer after the reset begins                                                                                  write cut by the reset)
   ===  ==================================================================  ========  ====================================================  ==============================
