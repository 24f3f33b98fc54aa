===============================
Rockport-TM Lookup Interface
===============================

1 Overview
==========

The lookup block (top module ``rp_lkp``) takes one key of packet header fields
per cycle on ``s_key`` and returns one result per key on ``m_result``: the
longest-prefix-match route for the destination address in the key's VRF and
family, and the highest-priority ACL rule that matches the key. Tables are
multibit tries and ACL decision trees in single-port RAMs, built by software
and written through the APB4 port while lookups run. Every port is synchronous
to ``clk``, and the block has one synchronous active-low reset, ``rst_n``. The
block shares no port with ``rp_tm``.

2 Parameters and Builds
=======================

The builds differ only in the top-level parameters below. The default build
is the one that is synthesized and laid out.

.. table:: Top-level parameters

   ============  ==========  ========================================================
   Parameter     Default     Meaning
   ============  ==========  ========================================================
   VRFS          16          VRFs, so 2 * VRFS route roots
   TRIE_LEVELS   11          Trie levels, 1 to 11
   TRIE_DEPTHS   section 6   Words of each trie level RAM, 32 bits a level, level 0 lowest
   RESULT_DEPTH  28672       Words of the route result RAM
   ACL_LEVELS    8           ACL tree levels, 1 to 8
   ACL_DEPTHS    section 6   Words of each ACL level RAM, 32 bits a level, level 0 lowest
   BUCKETS       1024        Words of each of the four slot RAMs
   QUEUE_DEPTH   4           Entries of the command queue
   FORCE_WAIT    16          Slots a command can wait before it takes one by force
   ============  ==========  ========================================================

The values below follow from the parameters.

.. table:: Derived values

   ===========  ============================================  =======
   Name         Definition                                    Default
   ===========  ============================================  =======
   TRIE_STAGES  3 * TRIE_LEVELS + 2                           35
   ACL_STAGES   3 * ACL_LEVELS                                24
   LATENCY      TRIE_STAGES + 3                               38
   FIFO_DEPTH   LATENCY + 4                                   42
   V4_LAST      min(5, TRIE_LEVELS - 1)                       5
   V6_LAST      TRIE_LEVELS - 1                               10
   ===========  ============================================  =======

A build must have ACL_STAGES + 3 <= TRIE_STAGES.

3 Top-Level Ports
=================

3.1 Clock and reset
-------------------

.. table:: Clock and reset

   ======  =====  ===  ========================================
   Port    Width  Dir  Meaning
   ======  =====  ===  ========================================
   clk     1      in   Clock, 384 MHz
   rst_n   1      in   Synchronous reset, active low
   ======  =====  ===  ========================================

3.2 Keys
--------

A key is accepted when ``s_key_valid`` and ``s_key_ready`` are both high.

.. table:: s_key

   ==============  =====  ===  ==========================================================
   Port            Width  Dir  Meaning
   ==============  =====  ===  ==========================================================
   s_key_valid     1      in   Key present
   s_key_ready     1      out  Key taken in this cycle if valid
   s_key_tag       16     in   Returned unchanged on m_result
   s_key_family    1      in   0 for IPv4, 1 for IPv6
   s_key_vrf       4      in   VRF, below VRFS
   s_key_src       128    in   Source address, an IPv4 address in bits 31:0
   s_key_dst       128    in   Destination address, an IPv4 address in bits 31:0
   s_key_proto     8      in   IP protocol
   s_key_sport     16     in   L4 source port
   s_key_dport     16     in   L4 destination port
   s_key_l4_valid  1      in   The L4 ports are present
   s_key_dscp      6      in   DSCP
   s_key_flags     8      in   TCP flags
   s_key_port      5      in   Ingress port
   ==============  =====  ===  ==========================================================

For an IPv4 key the block takes bits 127:32 of both addresses as zero,
whatever is driven on them. A VRF at or above VRFS selects the route root of
VRF ``s_key_vrf mod VRFS``.

3.3 Results
-----------

.. table:: m_result

   ===================  =====  ===  =====================================================
   Port                 Width  Dir  Meaning
   ===================  =====  ===  =====================================================
   m_result_valid       1      out  Result present
   m_result_ready       1      in   Result taken in this cycle if valid
   m_result_tag         16     out  Tag of the key
   m_result_route_hit   1      out  A route matched
   m_result_route_len   8      out  Length of the matched prefix, 0 on a miss
   m_result_route_data  16     out  Route data of the matched prefix, 0 on a miss
   m_result_acl_hit     1      out  An ACL rule matched
   m_result_acl_rule    12     out  Rule ID of the winning rule, 0 on a miss
   m_result_acl_action  16     out  Action of the winning rule, or the default action
   m_result_error       1      out  A walk of this lookup met a structure error
   m_result_seq         8      out  Update sequence of the lookup (section 5.4)
   ===================  =====  ===  =====================================================

3.4 Register bus
----------------

.. table:: s_apb

   ===============  =====  ===  ==========================================
   Port             Width  Dir  Meaning
   ===============  =====  ===  ==========================================
   s_apb_psel       1      in   Select
   s_apb_penable    1      in   Access phase
   s_apb_pwrite     1      in   Write
   s_apb_paddr      12     in   Byte address
   s_apb_pwdata     32     in   Write data
   s_apb_pstrb      4      in   Write byte strobes
   s_apb_pprot      3      in   Protection type, ignored
   s_apb_prdata     32     out  Read data
   s_apb_pready     1      out  Access complete
   s_apb_pslverr    1      out  Transfer error
   ===============  =====  ===  ==========================================

4 Handshakes, Latency and Reset
===============================

On ``s_key`` and ``m_result`` a source holds its payload stable and keeps
valid high until the transfer completes. ``s_key_ready`` never depends on
``s_key_valid``, and ``m_result_valid`` never depends on ``m_result_ready``.

Results leave in key order, one for each accepted key. A key accepted in cycle
t gives ``m_result_valid`` in cycle t + LATENCY (38 in the default build) when
no earlier result is waiting in the result FIFO. ``m_result_ready`` may be held
low for any time. ``s_key_ready`` is low only in these cycles:

- while ``rst_n`` is low,
- when every one of the FIFO_DEPTH result credits is taken,
- when a table command takes the head slot by force (section 7.3).

A credit is taken when a key is accepted and returned two cycles after its
result leaves on ``m_result``. With ``m_result_ready`` held high the credits
never run out, so ``s_key_ready`` is low only in forced command slots.

While ``rst_n`` is low, ``s_key_ready``, ``m_result_valid`` and
``s_apb_pready`` are low and no port accepts a transfer. ``rst_n`` low for a
single cycle is a full reset. A reset empties the
pipeline, the result FIFO and the command queue, returns every credit, clears
the counters, the error capture and the update sequence, and clears both root
banks, so every root is invalid. The staging buffer, the read data and the
table RAMs keep their contents. A lookup whose roots are invalid reads no RAM,
so no RAM is read before software has written it. In the first cycle after
``rst_n`` rises the block accepts a key on ``s_key`` and an APB access.

A reset is meant to be asserted with no register access in progress. An
access whose access phase meets the first cycle of a reset, and a command
whose bubble is at its RAM in that cycle, may or may not take effect, so after
such a reset software rewrites the staging buffer and treats every word that a
command not yet counted by CMD_DONE would have written as unknown.

5 Lookup Semantics
==================

5.1 Route
---------

Each (VRF, family) pair has a route root, with index ``family * VRFS + vrf``.
The route result is the longest prefix of the root's table that matches the
destination address. IPv4 prefixes are /0 to /32, and IPv6 prefixes /0 to /64.
The /0 prefix is held in the root entry (section 6.6). Every other prefix sits
in the trie.

On a hit the result carries ``route_hit`` 1, the prefix length and its 16-bit
route data. On a miss it carries ``route_hit`` 0, length 0 and data 0.

5.2 ACL
-------

Each family has one ACL root. The ACL walk finds a bucket of up to four rule
slots (section 6.4). A slot takes part only if its live bit for the lookup's
root bank is set. A slot matches the key when every condition below holds.

.. table:: Slot match conditions

   ================  ==================================================================
   Field             Condition
   ================  ==================================================================
   Family            Equal to the key's family
   Source prefix     The top SLEN bits of the key's source address equal those of
                     the slot (bits 31:0 for IPv4, 127:0 for IPv6; a length above
                     32 or 128 acts as 32 or 128)
   Destination       The same rule with DLEN
   Protocol          (key & PMASK) == (PROTO & PMASK)
   Source port       SPLO <= key sport <= SPHI
   Destination port  DPLO <= key dport <= DPHI
   L4 required       If L4REQ is 1, the key's L4 valid is 1
   DSCP              (key & DMASK) == (DSCP & DMASK)
   TCP flags         (key & FMASK) == (FLAGS & FMASK)
   Ingress port      (key & PTMASK) == (PORT & PTMASK)
   ================  ==================================================================

Among the live matching slots the one with the lowest priority value wins, and
equal priorities go to the lower rule ID. The result then carries
``acl_hit`` 1, the rule ID and the rule's action. With no matching slot, or a
walk that ends at an empty leaf, or an invalid ACL root, the result carries
``acl_hit`` 0, rule ID 0 and the default action of the family's ACL root
entry in the lookup's bank.

5.3 Errors in a result
----------------------

A lookup whose route or ACL walk meets a structure error (section 8) has
``m_result_error`` 1, ``route_hit`` 0, length 0, data 0, ``acl_hit`` 0, rule
ID 0 and the default action. Its latency is unchanged.

5.4 Update sequence
-------------------

The update sequence of a lookup is the number of table commands launched
before the lookup took its head slot, modulo 256. Both walks of a lookup use
the root bank that was active in its head slot, and see every RAM word as it
was after exactly those commands. Root writes through APB go to the standby
bank, which no lookup reads, so they are not counted.

6 Table Word Formats
====================

Bit 0 of each word below is bit 0 of staging word 0 (section 7.2). Bits above
a word's width are ignored by a write and read as 0.

6.1 Trie walk
-------------

The walk key W is 66 bits. For IPv4 it is ``{dst[31:0], 34'b0}``, and for
IPv6 it is ``dst[127:62]``. Trie level k takes the six bits
``c = W[65-6k:60-6k]`` and holds the prefixes of lengths 6k+1 to 6k+6. A
prefix of length 6k+l (l from 1 to 6) ends in level k at bitmap index
``2^l - 2 + (c >> (6 - l))``, where c here is taken from the prefix's own
bits.

A walk starts at the level 0 node named by the route root. At each level k it
reads the node at its address and then:

1. finds the largest l from 1 to 6 for which the internal bitmap bit at
   ``i = 2^l - 2 + (c >> (6 - l))`` is set. If there is one, the best match so
   far becomes result address ``RBASE + popcount(IBM[i-1:0])`` with length
   6k + l, replacing any match from an earlier level.
2. tests child bitmap bit ``EBM[c]``. If it is clear the walk ends. If it is
   set, the next node is at address ``CBASE + popcount(EBM[c-1:0])`` of level
   k + 1.

An IPv4 walk ends by level V4_LAST and an IPv6 walk by level V6_LAST. After the
walk, a best match reads its route data from the route result RAM. With no
match in the trie, a valid default from the root gives length 0 and the
default's data. Levels that a walk does not reach, and the result RAM of a walk
with no match in the trie, are not read.

6.2 Trie node
-------------

A trie node word is 222 bits.

.. table:: Trie node word

   ======  =======  ========================================================
   Field   Bits     Meaning
   ======  =======  ========================================================
   RBASE   15:0     Route result RAM address of the node's first prefix
   CBASE   31:16    Next level's address of the node's first child
   IBM     157:32   Internal bitmap, bit i at word bit 32 + i
   EBM     221:158  Child bitmap, bit c at word bit 158 + c
   ======  =======  ========================================================

Prefixes of one node occupy consecutive result words in bitmap index order,
and children of one node occupy consecutive words of the next level in child
index order.

6.3 Route result
----------------

A route result word is 16 bits of route data.

6.4 ACL node and bucket
-----------------------

An ACL node word is 30 bits. The ACL key is the 317-bit concatenation below,
with bit 0 lowest.

.. table:: ACL key

   ============  =======
   Field         Bits
   ============  =======
   Ingress port  4:0
   TCP flags     12:5
   DSCP          18:13
   L4 valid      19
   L4 dst port   35:20
   L4 src port   51:36
   Protocol      59:52
   Dst address   187:60
   Src address   315:188
   Family        316
   ============  =======

.. table:: ACL node word

   ======  =======  ============================================================
   Field   Bits     Meaning
   ======  =======  ============================================================
   KIND    1:0      0 empty leaf, 1 bucket leaf, 2 cut node, 3 not used
   ADDR    17:2     Bucket address of a leaf, child base of a cut node
   OFFSET  26:18    Lowest ACL key bit of the cut
   WIDTH   29:27    Bits in the cut, 1 to 6
   ======  =======  ============================================================

A walk starts at the level 0 node named by the family's ACL root. A cut node
at level k leads to address ``ADDR + ((key >> OFFSET) mod 2^WIDTH)`` of level
k + 1, where ACL key bits above 316 read as 0. A bucket leaf names the bucket
at ADDR of the slot RAMs, and an empty leaf ends the walk with no bucket.

6.5 Rule slot
-------------

A bucket is the word at one address of each of the four slot RAMs. A rule slot
word is 438 bits.

.. table:: Rule slot word

   ======  =======  ======================================================
   Field   Bits     Meaning
   ======  =======  ======================================================
   LIVE    1:0      Live bit of root bank 0 (bit 0) and bank 1 (bit 1)
   FAMILY  2        Family of the rule
   L4REQ   3        The key must have L4 valid
   SLEN    11:4     Source prefix length
   DLEN    19:12    Destination prefix length
   SRC     147:20   Source prefix value
   DST     275:148  Destination prefix value
   PROTO   283:276  Protocol value
   PMASK   291:284  Protocol mask
   SPLO    307:292  Lowest source port
   SPHI    323:308  Highest source port
   DPLO    339:324  Lowest destination port
   DPHI    355:340  Highest destination port
   DSCP    361:356  DSCP value
   DMASK   367:362  DSCP mask
   FLAGS   375:368  TCP flags value
   FMASK   383:376  TCP flags mask
   PORT    388:384  Ingress port value
   PTMASK  393:389  Ingress port mask
   PRIO    409:394  Priority, lower wins
   RULE    421:410  Rule ID
   ACTION  437:422  Action
   ======  =======  ======================================================

An empty slot has both live bits 0.

6.6 Root entries
----------------

The root table has two banks of 2 * VRFS route roots and two ACL roots, in
flops. Lookups read the active bank. APB reads and writes the standby bank.
Each entry is two registers (section 9).

.. table:: Root entry fields

   ===========  ========  =====  ====================================================
   Entry        Register  Bits   Meaning
   ===========  ========  =====  ====================================================
   Route root   RT_NODE   15:0   Address of the level 0 node
   Route root   RT_NODE   16     Level 0 node valid
   Route root   RT_DEF    15:0   Route data of the /0 prefix
   Route root   RT_DEF    16     /0 prefix valid
   ACL root     ACL_NODE  15:0   Address of the level 0 ACL node
   ACL root     ACL_NODE  16     Level 0 ACL node valid
   ACL root     ACL_DEF   15:0   Default action
   ===========  ========  =====  ====================================================

A route root with its node invalid reads no RAM, and gives its /0 prefix or a
miss. An ACL root with its node invalid reads no RAM and gives an ACL miss with
its default action.

6.7 RAM sizes
-------------

The default RAM sizes below come from the capacity study of the
specification (section 6).

.. table:: Default RAM sizes

   =================  =====  ==============================================
   RAM                Width  Words
   =================  =====  ==============================================
   Trie level 0..10   222    64, 128, 256, 768, 2560, 7168, 256, 512,
                             1280, 1024, 1280
   Route result       16     28672
   ACL level 0..7     30     64, 256, 512, 1024, 1024, 1024, 1024, 2560
   Slot RAM 0..3      438    1024 each
   =================  =====  ==============================================

7 Table Commands
================

7.1 RAMs
--------

Every table RAM has a 5-bit RAM number.

.. table:: RAM numbers

   =============  ==========================  =======================
   RAM number     RAM                         Read by a lookup in
   =============  ==========================  =======================
   0 to 10        Trie level k = number       route walk, level k
   16             Route result                route walk, last stage
   20 to 23       Slot RAM number - 20        rule compare
   24 to 31       ACL level k = number - 24   ACL walk, level k
   =============  ==========================  =======================

A number is out of range if it is not in the table, or names a trie level at
or above TRIE_LEVELS or an ACL level at or above ACL_LEVELS.

7.2 Staging buffer and commands
-------------------------------

The staging buffer is 14 registers (STAGE0 to STAGE13, 448 bits), with bit 0
of STAGE0 as bit 0 of a RAM word. It keeps its contents until software writes
it, so one rule written into several buckets takes one staging load and one
command per bucket. A write of the CMD register queues a command with a copy
of the staging buffer.

.. table:: Command operations

   ==  ======  ======================================================================
   Op  Name    Action when the command's bubble reaches the RAM's stage
   ==  ======  ======================================================================
   0   WRITE   The RAM word at ADDR is written whole with the low bits of the copy
   1   READ    The RAM word at ADDR is read into RDATA0 to RDATA13, zero-extended
   2   COMMIT  In its head slot, the active bank flips and the new active bank is
               copied into the standby bank. RAM and ADDR are ignored.
   ==  ======  ======================================================================

A CMD write with op 3, or a WRITE or READ with an out-of-range RAM number or an
address at or above the RAM's word count, ends with PSLVERR and queues nothing.

7.3 Launch and order
--------------------

Commands launch in the order they were written. Each launch takes one head
slot as a bubble, which carries no key and travels down the pipeline with the
lookups. The command at the head of the queue launches in the first cycle in
which no key is accepted. While keys are accepted every cycle, a command that
has let FORCE_WAIT - 1 keys (15) take the head slot in a row takes the next
slot by force, with ``s_key_ready`` low in that cycle. Lookups therefore keep
at least 15 of every 16 slots while commands wait.

A bubble launched in cycle t reaches trie level k in cycle t + 2 + 3k, the
route result RAM in cycle t + 3 * TRIE_LEVELS + 2, ACL level k in cycle
t + 2 + 3k and the slot RAMs in cycle t + TRIE_STAGES - 1. A lookup ahead of
the bubble has read every RAM before the bubble's access, and a lookup behind
it reads every RAM after it. A switching write (one in-place node write, or a
commit) therefore moves a lookup from the old table to the new one, never to a
mix. A word that a switching write left unreachable can be rewritten by any
later command.

CMD_DONE counts commands whose bubble has left the pipeline, in launch order.
A command launched in cycle t is counted from cycle t + LATENCY + 1. RDATA holds the word of the
most recent READ to reach its RAM. It is valid once CMD_DONE has counted that
READ and until the next READ reaches its RAM, so software keeps one READ in
flight at a time. Two READs that reach their RAMs in one cycle leave RDATA
undefined.

7.4 Waits
---------

A CMD write waits with ``s_apb_pready`` low while the queue is full. It is
performed in the cycle after the launch that frees an entry, and completes one
cycle later. The wait is bounded, because the
head command launches within FORCE_WAIT slots. An access to a root register
(RT_NODE, RT_DEF, ACL_NODE, ACL_DEF), read or write, waits while a COMMIT is in
the queue or in its head slot, and so is ordered after the commit's copy.
Neither wait is an error.

8 Structure Errors
==================

A walk that would read a RAM at an address at or above its word count, a route
walk that finds a child at its family's last level, and an ACL walk that finds
a cut node at level ACL_LEVELS - 1, a node of kind 3 or a cut of width 0 or 7
stop without that read. Addresses are computed without overflow (a base plus
an index can exceed 16 bits), and an error reports the low 16 bits of such an
address. The lookup's result is flagged (section 5.3), the
ERRORS counter counts it, and the first error is captured in ERR_INFO and
ERR_TAG.

.. table:: Error kinds

   ====  =====  ======================================  ==================================
   Kind  Side   Case                                    LEVEL and ADDRESS
   ====  =====  ======================================  ==================================
   0     route  Node or result address past its RAM     Trie level of the RAM, or 15 for
                                                        the result RAM, and the address
   0     ACL    Node or bucket address past its RAM     ACL level of the RAM, or 15 for
                                                        the slot RAMs, and the address
   1     route  Child at the family's last level        Level and address of the node
   2     ACL    Cut at the last level, kind 3, or a     Level and address of the node
                cut width of 0 or 7
   ====  =====  ======================================  ==================================

If both walks of one lookup meet an error, the route side's is captured. A
result address is checked only for the best match that would be read.

9 Registers
===========

The registers are 32 bits wide and sit on the APB4 port at the byte offsets
below. ``s_apb_paddr[1:0]`` and ``s_apb_pprot`` are ignored. An access takes
exactly one wait state, except for the waits of section 7.4: the register is
read or written in the first cycle of the access phase in which it is not
waiting, and ``s_apb_pready`` is high in the next. ``s_apb_pslverr`` is high,
with ``s_apb_pready``, for an access to an unmapped offset, a write to a
read-only register and a command refused in section 7.2. Such an access
changes nothing, and a read of an unmapped offset returns 0. An entry of an
array at or past the build's count is unmapped. A field narrower than 32 bits
sits at its stated bits, the other bits read as 0 and writes to them are
discarded. An access phase whose setup phase fell while ``rst_n`` was low also
completes with ``s_apb_pslverr`` and has no effect.

9.1 Access types
----------------

.. table:: Access types

   ====  =====  =========================================================
   Type  Read   Write
   ====  =====  =========================================================
   RO    Value  Error, no effect
   RW    Value  Each byte with its s_apb_pstrb bit set is written
   CMD   0      Queues a command from the whole word, whatever the strobes
   CNT   Count  Any write clears the count, whatever its data and strobes
   CLR   Value  Any write clears the capture, whatever its data and strobes
   ====  =====  =========================================================

9.2 Register map
----------------

The registers of the block are listed below.

.. table:: Registers

   ======  ==============  ====  ===================================================
   Offset  Name            Type  Fields
   ======  ==============  ====  ===================================================
   0x000   ID              RO    0x4C4B0100
   0x004   BUILD           RO    TRIE_LEVELS (3:0), ACL_LEVELS (7:4), LATENCY
                                 (15:8), FIFO_DEPTH (23:16), QUEUE_DEPTH (27:24)
   0x008   STATUS          RO    Active bank (0), COMMIT queued or in its head
                                 slot (1), queue entries in use (7:4), update
                                 sequence (15:8)
   0x00C   CMD             CMD   ADDR (15:0), RAM (20:16), OP (25:24)
   0x010   CMD_DONE        RO    Completed commands, wrapping at 2^32
   0x040   STAGE0..13      RW    Staging buffer, STAGEi at 0x040 + 4i
   0x080   RDATA0..13      RO    Read data, RDATAi at 0x080 + 4i
   0x100   RT_NODE[r]      RW    Route root r, at 0x100 + 4r (section 6.6)
   0x180   RT_DEF[r]       RW    Route root r, at 0x180 + 4r (section 6.6)
   0x200   ACL_NODE[f]     RW    ACL root of family f, at 0x200 + 4f
   0x208   ACL_DEF[f]      RW    ACL root of family f, at 0x208 + 4f
   0x300   LOOKUPS         CNT   Keys accepted
   0x304   ROUTE_MISSES    CNT   Results with route_hit 0, errors included
   0x308   ACL_HITS        CNT   Results with acl_hit 1
   0x30C   ERRORS          CNT   Results with the error flag
   0x310   COMMANDS        CNT   Commands launched
   0x314   COMMITS         CNT   COMMIT commands launched
   0x320   ERR_INFO        CLR   Valid (0), side (1, 1 for ACL), kind (3:2), level
                                 (7:4), address (31:16)
   0x324   ERR_TAG         RO    Tag of the captured error (15:0)
   ======  ==============  ====  ===================================================

Route root r is ``family * VRFS + vrf``, so RT_NODE and RT_DEF have 2 * VRFS
entries each. The counters are 32 bits and hold at 0xFFFFFFFF. ERR_INFO
captures the first flagged result while its valid bit is 0, and holds it until
a write clears it.

10 Meeting Rules
================

The outcome of two events that meet on one resource in one cycle is fixed by
the rules below.

.. table:: Events on one resource

   ==================================================  ==============================================================
   Events                                              Outcome
   ==================================================  ==============================================================
   APB read and increment of one counter               The read returns the count before that cycle's increment.
   APB clearing write and increment of one counter     The counter reads 0 after the write, and the increment of that
                                                       cycle is lost.
   ERR_INFO clearing write and a flagged result        The capture is cleared, and the flagged result is captured.
   CMD write that fills the last entry and a launch    Both happen. The queue never holds more than QUEUE_DEPTH.
   Key and command offered for one head slot           The key takes it, unless the command takes it by force.
   Commit and a lookup in adjacent head slots          The lookup ahead uses the old bank, the lookup behind the new.
   Bubble and lookup at one RAM                        Never in one cycle, because each occupies its own slot.
   ==================================================  ==============================================================

A lookup accepted in cycle t is counted by the result counters (ROUTE_MISSES,
ACL_HITS and ERRORS), and its error is captured, in cycle t + LATENCY, whether
or not its result then waits in the result FIFO.
