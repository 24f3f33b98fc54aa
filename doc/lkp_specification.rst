===================================
Rockport-TM Lookup Specification
===================================

1 Design
========

The lookup block serves the ingress pipeline of the switch with one route
lookup and one ACL lookup per key, at one key per cycle and a fixed latency.
Both searches are algorithmic. Routes sit in a multibit trie of stride 6 per
(VRF, family) pair, and ACL rules sit in buckets of four slots at the leaves of
a decision tree of bit cuts per family. Each trie level and each tree level
has its own single-port RAM, read at most once per lookup in its own stage, so
every RAM serves one lookup per cycle. Software builds the tables and changes
them while lookups run. Its commands travel down the pipeline as bubbles in
order with the lookups, so every lookup sees a whole table, old or new. The
ports, word formats and registers are given in the Rockport-TM Lookup
Interface document, which this document does not repeat.

.. code-block:: text

                       ┌──────────── rp_lkp_trie ─────────────┐
    s_key ──► rp_lkp_head ─► level 0 ─► level 1 ─► ... ─► level 10 ─► result ─┐
              key, roots,                                                  │
              slot arbiter   ┌──────── rp_lkp_acl ─────────┐               ▼
              credits, seq ─► level 0 ─► ... ─► level 7 ─► delay ─► rp_lkp_rule ─► rp_lkp_out ─► m_result
                  ▲                                                slots, compare   join, FIFO
                  │ command queue head                                                 │
    APB ─► rp_lkp_csr ─► rp_lkp_upd ◄──────────── read data, completions ◄─────────────┘

The block has the units below.

.. table:: Units

   ============  ==================================================================
   Unit          Function
   ============  ==================================================================
   rp_lkp        Parameters, unit instances and wiring
   rp_lkp_head   Key register, root table in two banks, head-slot arbiter between
                 keys and command bubbles, result credits, update sequence
   rp_lkp_trie   Route walk: one stage group per trie level with its node RAM,
                 best match carried, then the route result RAM
   rp_lkp_acl    ACL walk: one stage group per tree level with its node RAM, then
                 a delay line so that the bucket meets the route result
   rp_lkp_rule   Four slot RAMs read at one address, parallel compare, priority
                 winner and default action
   rp_lkp_upd    Staging buffer, command queue with data, read capture and
                 completed-command count
   rp_lkp_out    Join of the route and ACL results, result FIFO, m_result, credit
                 return and result events
   rp_lkp_csr    APB4 slave, register map, root table access, counters and error
                 capture
   ============  ==================================================================

The block reuses the project's RAM wrapper (``rp_ram_sp``), which maps arrays
over 4,096 bits to fakeram macros and enables a RAM only on a real access.

2 Pipeline
==========

2.1 Slots
---------

Every cycle the head slot holds one of three things: an accepted key, a
command bubble or nothing. The slot enters the route walk and the ACL walk
together, and both halves reach the join in the same cycle, so the pipeline
never stalls and never reorders. A key accepted in cycle t is in the key
register in cycle t + 1, where it reads its roots from the active bank, and
enters both walks in cycle t + 2.

.. table:: Stage timing of a slot accepted or launched in cycle t

   ==========================  =========================================
   Step                        Cycle
   ==========================  =========================================
   Key register, root read     t + 1
   Trie level k RAM access     t + 2 + 3k
   Route result RAM access     t + 2 + 3 * TRIE_LEVELS
   ACL level k RAM access      t + 2 + 3k
   Slot RAM access             t + TRIE_STAGES - 1
   Join, FIFO write            t + 2 + TRIE_STAGES
   m_result_valid              t + LATENCY
   ==========================  =========================================

Each trie level takes three cycles: the node read, then the bitmap selects and
population counts, then the base adds and the range checks that form the next
address. Each ACL level also takes three: the node read, the cut field select,
and the child add with its range check. The rule compare takes three: the slot
read, the field compares, and the priority select.

2.2 Walk state
--------------

A lookup in the route walk carries its tag, update sequence, walk key, best
match (valid, result address and length), next node address and a flag that
says whether the walk still reads. A lookup in the ACL walk carries its ACL
key, root bank, default action, next node address, the same flag and, once it
reaches a leaf, its bucket. An error clears the walk's read flag and records
its kind, level and address. A slot whose walk has ended passes the remaining
stages without a RAM access.

A bubble carries its operation, RAM number, address and data. Its data rides
in the walk state fields, which a bubble does not use. The route walk carries
the 222 low bits of the data, and the ACL walk all 438. At the stage that owns
its RAM, a WRITE writes the word and a READ reads it and reports the word to
rp_lkp_upd one cycle after the RAM access.

2.3 Rate and latency
--------------------

With no command waiting, a key can be accepted every cycle. Commands take the
head slots that keys leave free, and a command that has let 15 keys pass in a
row takes the next slot by force, so keys keep at least 15 of every 16 slots.
Results reach the result FIFO in key order after a fixed TRIE_STAGES + 2 cycles
from acceptance, whatever the family and the depth of either walk. The FIFO
holds FIFO_DEPTH results, one for each credit, so it never overflows, and a
credit comes back two cycles after its result leaves. With ``m_result_ready``
held high a credit is out for LATENCY + 2 cycles, below FIFO_DEPTH, so keys are
never held back by credits.

3 Units
=======

3.1 Head
--------

The head holds the key register, the root table and the arbiter. The key
register takes an accepted key, or the bubble of the command at the head of
the queue when no key is accepted. For an IPv4 key it clears bits 127:32 of
both addresses. The arbiter counts the keys that took the slot while a command
waited. At FORCE_WAIT - 1 it drives ``s_key_ready`` low for one cycle and the
command launches. ``s_key_ready`` is formed from that count and the credit
count only, never from ``s_key_valid``.

The update sequence counts launches. A key is stamped with its value in the
cycle it is accepted. The root table has two banks of flops and an active-bank
bit. A key in the key register reads its route root (index ``family * VRFS +
vrf``) and its family's ACL root from the active bank. A COMMIT in the key
register flips the active bank and copies the new active bank into the standby
bank at the same clock edge. Root writes from the register block go to the
standby bank. The head drives ``root_ready`` from a flop, low from the cycle
after a COMMIT enters the queue until the cycle after its flip, so no root
access meets the copy.

3.2 Route walk
--------------

Level k holds one RAM of TRIE_DEPTHS[k] words. In its first cycle a lookup
that still reads and whose address is in range reads the node. In the second,
the six key bits select the internal bitmap indexes and the child bit, and
the masked population counts are formed. In the third, the counts are added to
the bases, the best match is replaced where the node matched, and the child
address is checked against the next level's size. A child found at the
family's last level, or at level TRIE_LEVELS - 1, ends the walk with error
kind 1. After the last level the best match, if any, is checked against
RESULT_DEPTH and read from the result RAM, and the route result is formed.

3.3 ACL walk
------------

Level k holds one RAM of ACL_DEPTHS[k] words, read by a lookup whose walk
still reads. The cut field is selected from the ACL key by OFFSET and WIDTH,
and the child address is ADDR plus the field, checked against the next level's
size. A leaf ends the walk with its bucket or with none. After the last level
a delay line of ``TRIE_STAGES - ACL_STAGES - 3`` stages (8 by default) brings
the slot to the rule compare in step with the route walk.

3.4 Rule compare
----------------

The four slot RAMs are read at the bucket address, checked against BUCKETS, in
one cycle. Every slot is compared with the key in parallel, and a slot counts
only if it is live in the lookup's bank. The winner is the lowest priority
value, then the lowest rule ID, found by a two-level compare tree. A miss
takes the default action that the lookup carried from its root.

3.5 Command path
----------------

rp_lkp_upd keeps the staging buffer and a queue of QUEUE_DEPTH commands, each
with its operation, RAM, address and a copy of the staging buffer. The queue
head is offered to the arbiter, and an entry frees when its bubble launches.
Read data from the three walk units is captured into RDATA, and completed
commands are counted from the join's report. The register block checks a
command's RAM and address against the build before it queues it.

The queue's ``push_ready`` and ``cmd_valid`` come from flops. A CMD write that
finds the queue full is therefore performed in the cycle after the launch that
frees an entry, and completes one cycle later. A command pushed at the end of
cycle p can launch from cycle p + 1.

3.6 Join
--------

rp_lkp_out joins the two halves of a slot. A lookup with an error on either
side is given misses and the default action (interface section 5.3). The
result goes into a FIFO of FIFO_DEPTH entries in flops, whose output drives
``m_result``. A bubble at the join is reported as completed and does not enter
the FIFO. Every pop is returned to the head as a credit through a flop.

4 Internal Channels
===================

The units exchange the channels below. Every channel drives its signals from
flops of the sending unit, with these exceptions: the command handshake, in
which the launch is formed in the cycle of the head slot, and the register
read paths (``root_rdata``, ``stage_word``, ``read_word``) and the ACL node and
slot read data, which are selected from flops or RAM outputs in the cycle they
are used and end in a flop of the receiving unit.

.. table:: Internal channels

   ====================  ===============  ===============  ===========================================
   Channel               From             To               Contents
   ====================  ===============  ===============  ===========================================
   cmd                   rp_lkp_upd       rp_lkp_head      Queue head command and data, with launch
                                                           back in the same cycle
   commit_queued         rp_lkp_upd       head, csr        A COMMIT is in the queue
   trie slot             rp_lkp_head      rp_lkp_trie      Lookup (tag, seq, family, destination,
                                                           route root) or bubble
   acl slot              rp_lkp_head      rp_lkp_acl       Lookup (ACL key, bank, ACL root, default
                                                           action) or bubble
   bucket                rp_lkp_acl       rp_lkp_rule      Lookup with bucket or none, error, or bubble
   route                 rp_lkp_trie      rp_lkp_out       Route result, tag, seq, error, or bubble
   acl                   rp_lkp_rule      rp_lkp_out       ACL result with the default action,
                                                           error, or bubble
   read data             trie, acl, rule  rp_lkp_upd       Word of a READ, one cycle after its access
   credit_return         rp_lkp_out       rp_lkp_head      One result left on m_result
   cmd_done              rp_lkp_out       rp_lkp_upd       One bubble left the pipeline
   stage and push        rp_lkp_csr       rp_lkp_upd       Staging writes, command push with ready
   root access           rp_lkp_csr       rp_lkp_head      Standby bank read and write, root_ready
   events                head, out        rp_lkp_csr       Lookup, command, commit, result, route miss,
                                                           ACL hit, error with its capture fields
   status                head, upd        rp_lkp_csr       Active bank, update sequence, queue count,
                                                           completed count
   ====================  ===============  ===============  ===========================================

The signal names and widths of each channel are those of the wires in
``rtl/rp_lkp.v``. An error info field is ``{kind[1:0], level[3:0],
address[15:0]}``.

On the trie slot and the ACL slot, valid is high for a key or a bubble and
cmd is high for a bubble only. A slot field that the slot does not use has no
defined value. The head's lookup, command and commit events are high in the
key register cycle of the slot. The route miss, ACL hit and error events are
qualifiers of ``evt_result``: they are high only in a cycle with ``evt_result``
high, and the register block counts them only then. A counter takes an event at the edge
that ends the event's cycle, so a key accepted in cycle t is included in a
LOOKUPS read performed from cycle t + 2.

The register block performs an APB access in its first access cycle that does
not wait. It drives the staging write, the command push and the root write
from flops in the next cycle, and keeps the accessed word address until the
next setup phase, so ``reg_index`` and ``root_sel`` name the accessed register
in both cycles. Counter clears and the ERR_INFO clear take effect at the edge
that ends the access cycle. The root register number on ``root_sel`` is
``(offset - 0x100) / 4``, mapped as below. Other numbers name no entry, read 0
and write nothing.

.. table:: Root register numbers

   =======================  ==============  ====================
   root_sel                 Register        Entry
   =======================  ==============  ====================
   0 to 2 * VRFS - 1        RT_NODE[r]      r = root_sel
   32 to 32 + 2 * VRFS - 1  RT_DEF[r]       r = root_sel - 32
   64, 65                   ACL_NODE[f]     f = root_sel - 64
   66, 67                   ACL_DEF[f]      f = root_sel - 66
   =======================  ==============  ====================

The head drives ``root_ready`` low in every cycle that follows a cycle with
``commit_queued`` high. A COMMIT launched in cycle t flips the banks at the
edge that ends cycle t + 1, and ``root_ready`` is high again from cycle t + 2
unless another COMMIT is queued. STATUS bit 1 reads ``commit_queued`` or not
``root_ready``, so a STATUS read that finds it low also finds the new active
bank in bit 0.

5 Table Updates
===============

5.1 Route changes
-----------------

A route change is made by copy-on-write. Software writes the new words into
free words that no lookup can reach: a new result array for a node whose
prefixes change, new child arrays and nodes below it, bottom up. It then makes
them reachable with one switching write, an in-place WRITE of the lowest node
whose word changes, or a COMMIT for a new level 0 node or a changed /0 prefix
of a root. Adding or removing one prefix changes one node's bitmap and one of
its bases, so every route change needs exactly one switching write. The words
that the switch left unreachable are free again for any later command.

5.2 ACL changes
---------------

An ACL change is staged and made visible by a COMMIT. A new or changed rule is
written into each of its slots with only the standby bank's live bit set, a
deleted rule keeps only the active bank's bit, and new tree nodes hang from the
standby ACL root. The COMMIT makes the whole change visible at once. Software
then rewrites the touched slots with both live bits, or clears them, before it
stages the next change. A rule copied into many buckets takes one staging load
and one CMD write per bucket.

5.3 Limits
----------

IPv6 prefixes longer than /64 are host entries of an exact-match table outside
this block, and software refuses them. An IPv4 prefix ends by level 5 and an
IPv6 prefix by level 10. A bucket holds four rules, so the tree builder must
cut until no leaf needs more.

6 Capacity Study
================

The default RAM sizes come from building the default tables with the table
manager of the testbench from the generators below. The manager places every
prefix and rule, allocates words per RAM and reports the words used.

6.1 Generators
--------------

The route generator gives every VRF the same campus plan. IPv4 prefixes sit
under four /16 blocks drawn from 10.0.0.0/8, and IPv6 prefixes under one /32
site prefix drawn from 2001::/16 with four /40 building prefixes. Subnets come
in runs of consecutive prefixes, as addresses are handed out building by
building. Every prefix carries random route data. The default tables are drawn
with seed 1, and the random changes of section 6.2 add spare routes of the same
plan, drawn with another seed.

The IPv4 prefixes of the default tables are listed below.

.. table:: IPv4 prefixes

   ============  =======  =====  ====================================================
   Length        Per VRF  Total  Placement
   ============  =======  =====  ====================================================
   /0            1        16     Root entry
   /16           4        64     Campus blocks
   /20 to /23    41       656    Building summaries inside the blocks
   /24           608      9728   Access subnets in runs of 4 to 32 inside the blocks
   /25 to /29    24       384    Access subnets split further
   /30           24       384    Point-to-point links in two infrastructure /24s
   /31           48       768    Point-to-point links in the same /24s
   /32           274      4384   110 loopbacks in runs of 8 to 24 in one /24, and
                                 164 host routes, 1 to 6 in each of some access subnets
   All           1024     16384
   ============  =======  =====  ====================================================

The IPv6 prefixes of the default tables are listed below. No prefix is longer
than /64.

.. table:: IPv6 prefixes

   ===============  =======  =====  ================================================
   Length           Per VRF  Total  Placement
   ===============  =======  =====  ================================================
   /0               1        16     Root entry
   /32              1        16     Site prefix
   /40              4        64     Building prefixes inside the site
   /48              96       1536   Networks in runs of 4 to 16 under the buildings
   /52, /56, /60    23       368    Aggregates inside the networks
   /64              131      2096   VLAN subnets in runs of 1 to 16 in the networks
   All              256      4096
   ===============  =======  =====  ================================================

The ACL generator draws 1,024 rules, a quarter of them IPv6, for a campus of
16 buildings with 64 VLANs each (user subnets of /24 or /64), with server and
management subnets in aggregates of their own. No two rules match the same set
of keys. The first four rules each block one port towards the user aggregate
(10.16.0.0/12). The other rules are drawn by kind with the shares below.

.. table:: ACL rule kinds

   ========  =====  ===========================================================
   Kind      Share  Match
   ========  =====  ===========================================================
   Service   40%    VLAN to a server host or subnet, one TCP or UDP port
   Protect   13%    Any source to one service of a server host
   Host      8%     Host pair, any protocol
   Range     9%     VLAN to a server subnet on a port range
   Building  6%     Building to building, any protocol
   ICMP      7%     Echo from a VLAN to a server subnet
   Voice     6%     Voice VLAN to the call servers, UDP port range and DSCP
   SYN       4%     TCP connection opens from a building to a server subnet
   Port      7%     Management access by ingress port or group of ports
   ========  =====  ===========================================================

6.2 Results
-----------

The study loads the default tables through the table managers of the testbench,
then makes 40,000 random route changes and, after every tenth, one random ACL
change. One route change in ten rewrites the data of a loaded prefix. The
others remove a random loaded prefix or add a spare one, so the table stays at
its loaded size. An ACL change removes one rule and adds a spare rule with a
new rule ID, whose match set no live rule has. One spare rule in four also gets
a random priority. Every change is made as the block needs it, by copy-on-write
with one switching write for a route and by staged slots and a commit for an
ACL rule, so the peak includes the words that both copies hold during a change.

The route manager allocates the words of a RAM from free runs, which merge as
they are freed, and takes new words above the used region only when no free run
fits. Its words used are the highest allocated address plus one, which is the
least size that holds the tables. The ACL manager takes the first free run that
fits and counts the peak of words in use. The study runs once on a build with
every RAM at 65,536 words to find the peaks, then repeats the same changes on
the default build, which must take them with no allocation failure and no
refused change. The trie and result sizes are the peak words used plus at least
a quarter, rounded up to a multiple of 256 words (64 or 128 for the smallest
levels). The ACL level sizes are at least twice their peaks, because the shape
of a decision tree depends more on the rule set than that of a trie on the
prefixes. The slot RAMs keep the 1,024 buckets of the architecture.

The words used with seed 1 and the default sizes are listed below. Seeds 2 and
3 give trie, result and bucket peaks within 5% of these, and ACL level peaks
within 15%.

.. table:: Words used per RAM, seed 1

   ================  =====  ======  ======  ======  =========
   RAM               Width  Load    Peak    Size    Bits
   ================  =====  ======  ======  ======  =========
   Trie level 0      222    32      32      64      14208
   Trie level 1      222    32      32      128     28416
   Trie level 2      222    71      71      256     56832
   Trie level 3      222    301     301     768     170496
   Trie level 4      222    1179    1921    2560    568320
   Trie level 5      222    3856    5184    7168    1591296
   Trie level 6      222    68      68      256     56832
   Trie level 7      222    126     232     512     113664
   Trie level 8      222    538     897     1280    284160
   Trie level 9      222    492     783     1024    227328
   Trie level 10     222    374     682     1280    284160
   Route result      16     20459   23631   28672   458752
   Slot RAM 0..3     438    356     734     1024    1794048
   ACL level 0       30     2       4       64      1920
   ACL level 1       30     12      24      256     7680
   ACL level 2       30     54      86      512     15360
   ACL level 3       30     364     454     1024    30720
   ACL level 4       30     122     400     1024    30720
   ACL level 5       30     26      342     1024    30720
   ACL level 6       30     32      228     1024    30720
   ACL level 7       30     44      200     2560    76800
   All                                              5873152
   ================  =====  ======  ======  ======  =========

The default build holds 5,873,152 bits (5.60 Mbit) of table RAM, within the
budget of 6 Mbit (6,291,456 bits). The study is run by ``make lkp-capacity``,
which prints this table and fails if a peak exceeds its RAM, the default build
fails a change or the total exceeds the budget. It takes under 20 seconds in
the simulator.

Note that the decision tree does not return to its loaded size under changes.
The live buckets rose from 356 at load to 729 after the 4,000 ACL changes,
which the 1,024 buckets of the default build still hold.

The tree also depends on how the rules arrive. Loaded in 32 changes of 32 rules
each (``+RULE_CHUNK=32``), the same rule set leaves 1,136 to 1,564 words in ACL
level 7 after the load, and with the same changes level 7 peaks at up to 2,046
words and the buckets at up to 952 (seeds 1 to 3). ACL level 7 is given 2,560
words so that the default build holds that too (``lkp_capacity_chunks``).

7 Reset and Power
=================

Reset is synchronous and reaches every control flop of the pipeline, the
arbiter, the credit count, the command queue, the FIFO pointers, the counters,
the error capture, the update sequence and both root banks. The walk state of
an empty slot, the staging buffer and RAM contents are not reset. Every root is
invalid after reset, and a lookup with an invalid root reads no RAM.

The reset release is timed like a data input, with a maximum input delay of
500 ps and a minimum of 50 ps, so every flop and the ready outputs leave reset
in the same cycle.

Every register holds unless enabled. A RAM is enabled only for a lookup that
reads it or a bubble that accesses it. A slot with nothing in it enables
nothing, so within LATENCY cycles of the last key or command no RAM is enabled.
