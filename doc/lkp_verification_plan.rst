=========================================
Rockport-TM Lookup Verification Plan
=========================================

1 Design Under Test
===================

The lookup block is verified at its top level (``rp_lkp``) by one
SystemVerilog testbench, ``dv/lkp/tb/tb_lkp.sv``, and two units (the trie
level decode of rp_lkp_trie and the slot compare of rp_lkp_rule) by
testbenches of their own. The top testbench drives ``s_key`` with keys biased
to hit the loaded prefixes and rules, drains ``m_result`` with or without
backpressure, and plays table changes through APB as a software agent would.
Every result is compared with the transaction-level model at the result's
update sequence, and with a second reference that walks the table image the
agent has written, by the word formats of the Rockport-TM Lookup Interface.
Expected values come from the model, from that walk or from the Rockport-TM
Lookup Interface and Specification, never from the RTL.

The model (``dv/lkp/tlm``) holds the route list and the rule list with the
update sequence from which each entry is seen, and answers a key at any
sequence. Its table managers build the tries and decision trees from the
interface's formats, make every route change by copy-on-write with one
switching write and every ACL change by staged slots and a commit, and reuse
freed words. Each manager has a self-check of its own that walks the RAM
images it wrote and compares them with the model, with no RTL.

Every test is a line of ``dv/lkp/tests.txt``. A test passes when it prints
``TEST PASSED`` and the simulator reports no error. Tests on ``verilator:``
lines also run under Verilator with coverage in ``make coverage``.

2 Checkers
==========

Bound checkers in ``dv/lkp/checkers`` hold the concurrent assertions below.
They run in every test of the testbench that binds them.

.. table:: Bound checkers

   =================  ================================================================
   Checker            Assertions
   =================  ================================================================
   rp_lkp_chk         s_key and m_result payload stable and valid held until the
                      handshake, APB4 protocol, no transfer in reset, s_key_ready low
                      only for a credit, a forced slot or reset, results in key order,
                      fixed latency
   rp_lkp_head_chk    Credits within 0 to FIFO_DEPTH, forced slot after 15 keys, one
                      launch per cycle, update sequence counts launches
   rp_lkp_upd_chk     Queue count within 0 to QUEUE_DEPTH, commands in write order,
                      commit flag equal to the queue contents
   rp_lkp_trie_chk    At most one access per trie RAM per cycle, no read and write in
                      one cycle, no enable for an empty slot, fixed stage delay
   rp_lkp_acl_chk     The same for the ACL level RAMs
   rp_lkp_rule_chk    The same for the slot RAMs
   rp_lkp_out_chk     FIFO never past FIFO_DEPTH, both halves of a slot together,
                      results in order, credit return, completion and result event
                      one cycle after their pop, bubble or join
   =================  ================================================================

A value sampled in a reset cycle is from before the reset, and a reset can
last one cycle (section 4 of the Rockport-TM Lookup Interface). The
assertions that compare a value with one of the cycle before therefore leave
out the first cycle after a reset.

3 Cover Points
==============

Each cover point is a labelled ``cover property`` in ``rp_lkp_chk`` whose label
starts with ``cp_``, counted beside it by an always block so that the
simulator and Verilator print the same ``COVER`` lines. ``dv/lkp/cover_points.txt``
lists every label, and ``make coverage`` fails when a listed label is missing
or has a zero count in the Verilator runs.

.. table:: Cover points

   ===========================  ========================================================
   Label                        Case
   ===========================  ========================================================
   cp_forced_bubble             A command takes the head slot by force with a key offered
   cp_credits_out               s_key_ready low because every result credit is out
   cp_queue_full                A CMD write waits on a full command queue
   cp_commit_fifo_full          A COMMIT launches while the result FIFO is full
   cp_switch_between_levels     A trie write lands between the reads of two levels of
                                one lookup
   cp_slot_one_bank             A rule slot written live in one bank only
   cp_priority_tie_bucket       A slot written beside a live slot of equal priority
   cp_priority_tie_result       A result won by a rule that ties on priority
   cp_error_trie_level_range    Route node address past its trie level RAM
   cp_error_result_range        Route result address past the result RAM
   cp_error_trie_last_level     Route child at the family's last level
   cp_error_acl_level_range     ACL node address past its level RAM
   cp_error_bucket_range        Bucket address past the slot RAMs
   cp_error_acl_node            ACL cut at the last level, node kind 3 or bad width
   cp_reset_key_first           Key taken in the first cycle after reset
   cp_reset_apb_first           APB setup phase in the first cycle after reset
   cp_reset_in_flight           Reset with keys in the pipeline or the FIFO
   cp_reset_commands_pending    Reset with commands in the queue
   ===========================  ========================================================

4 Tests
=======

The top-level tests are listed below with what each checks beyond the
comparison of every result with the model.

.. table:: Top-level tests

   =====================  ===============================================================
   Test                   Checks
   =====================  ===============================================================
   lkp_smoke              A few routes and rules, lookups of both families
   lkp_full_rate          One key per cycle, latency of every result measured
   lkp_cmd_pending        Keys every cycle with commands pending every cycle, share of
                          slots taken by keys measured
   lkp_commit_traffic     Route and ACL commits under traffic, results split exactly at
                          the commit's head slot
   lkp_backpressure       Random and long m_result holds, a full FIFO, a commit with
                          the FIFO full
   lkp_errors             Every structure error kind at every RAM kind, ERR_INFO and
                          ERR_TAG capture, both walks failing, capture held until cleared
   lkp_pslverr            Every PSLVERR case, a CMD written to a full queue, an access
                          set up in reset
   lkp_registers          Read-back of ID, BUILD, STATUS, staging, roots, RDATA of READs
                          at every RAM kind, counters
   lkp_reset_alone        Reset with the block idle, key and APB access in the first
                          cycle after it
   lkp_reset_traffic      Reset with keys in flight and results waiting
   lkp_reset_command      Reset with commands queued and in flight
   lkp_reset_one_cycle    Six resets of exactly one cycle with keys offered every cycle
                          and lookups in the pipeline, tables loaded and committed
                          before each
   lkp_random_init        Random start state of rp_lkp, then reset and traffic
   lkp_idle               Zero RAM enables within 16 cycles of draining, after keys and
                          after a command
   lkp_capacity           Default capacity loaded through APB, every prefix and rule
                          region looked up
   lkp_update_rate        Route and ACL changes at the target rates together with keys
                          every cycle
   lkp_random_1, _2, _3   Random routes, rules, changes, commits and backpressure
   lkp_l1_many_buckets    Review finding L1
   lkp_l2_queue_overlap   Review finding L2
   lkp_l3_default         Review finding L3
   lkp_l4_idle_drain      Review finding L4
   lkp_l5_priority_ties   Review finding L5
   =====================  ===============================================================

The unit and table-manager tests are these: ``unit_trie_level`` (level decode
against a reference of the interface formulas), ``unit_trie_walk`` (whole
walks, bubbles and read capture), ``unit_rule_compare`` (slot compare against
a reference of the match table), ``tables_route_*`` and ``tables_acl_*``
(table manager self-checks) and ``lkp_capacity_study`` (the capacity study of
the specification).

5 Results
=========

The results below were measured by the named tests in the simulator, and by
``make lkp-coverage`` under Verilator.

.. table:: Plan results

   ============================  ==========================================================  ===========================
   Item                          Result                                                      Measured by
   ============================  ==========================================================  ===========================
   Lookup rate                   5,000 keys in 5,000 cycles, latency 38 for every result     lkp_full_rate
   Rate with commands pending    0.9375 keys per cycle, 15.00 of 16 slots                    lkp_cmd_pending
   Capacity                      16,384 IPv4 and 4,096 IPv6 prefixes and 1,024 rules         lkp_capacity
                                 loaded through APB, 21,504 lookups equal to the model
   Update rates                  100,000 route and 10,000 ACL changes a second together      lkp_update_rate
                                 with keys every cycle, 0.998 lookups per cycle, every
                                 result equal to the model
   Idle                          Last RAM enable 3 cycles before draining after keys, at     lkp_idle
                                 least 6 before after a READ
   Errors                        15 structure-error cases, each flagged, counted and         lkp_errors
                                 captured, the route side captured when both walks fail
   Register errors               100 PSLVERR cases, a full-queue wait of 14 cycles with      lkp_pslverr
                                 no error
   Resets of one cycle           6 resets, each with keys in flight and a key taken in the   lkp_reset_one_cycle,
                                 first cycle after it, 1,082 results (1,147 under            vl_lkp_reset_one_cycle
                                 Verilator) equal to the model
   Line and branch coverage      100% of lines and branches of ``rtl/rp_lkp*``               make lkp-coverage
   Cover points                  18 of 18 hit                                                make lkp-coverage
   ============================  ==========================================================  ===========================

6 Limits
========

The port checker derives the cycles in which a forced slot may hold
``s_key_ready`` low from the CMD writes it sees, with three cycles of slack,
and brackets the credit return between one and three cycles. The exact
latency is checked only when the result FIFO is empty. Four cover points
(``cp_commit_fifo_full``, ``cp_switch_between_levels`` and the two priority
ties) are inferred from the ports rather than from internal timing.

No test checks a counter at 0xFFFFFFFF through the top level, or the
same-cycle rules of section 10 of the interface (a clearing write with an
increment, an ERR_INFO clear with a flagged result, a read with an
increment). The capacity test loads its tables with no keys flowing, and the
update-rate test changes a smaller table. The random start state test has no
Verilator form.
