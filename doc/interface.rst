Potomac-ACL interface specification
===================================

Potomac-ACL classifies 5-tuple keys against the rule sets of 16 isolated tenants. Keys enter on four AXI4-Stream sources, wait in a shared 128-entry key buffer, and make one or more passes through a single in-order pipeline that reads one index entry and one bucket row per pass. The first matching rule by priority wins, and one 64-bit result per key leaves on the result port in per-source order. Rules are written over a 256-bit AXI4-Stream update port while lookups continue, and control, status and counters sit behind AXI4-Lite.

This document states what is seen at the ports and registers. The pipeline and the units behind it are described in the design description (doc/design.rst). Two variants are built from one source:

.. list-table::
   :header-rows: 1

   * - Item
     - V4
     - V6
   * - Address width
     - 32
     - 128
   * - Rule width
     - 192
     - 384
   * - Rules per bucket row (slots)
     - 8
     - 4
   * - Rule index width
     - 15
     - 14
   * - Selectable address bits
     - 64
     - 256
   * - Key ``tdata`` width
     - 128
     - 320
   * - Rule slots in the bucket memory at full size
     - 32,768
     - 16,384

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``BUCKET_ROWS``
     - 4096
     - Rows in each of the 8 bucket banks (a multiple of 256, at most 4096)
   * - ``INDEX_DEPTH``
     - 65536
     - Index entries (a power of two, at least 1024, at most 65536)
   * - ``ROB_SLOTS``
     - 2048
     - Reorder slots per source (a power of two, at least 128, at most 2048)

The reduced layout build uses 512 rows and 8192 index entries. A smaller ``ROB_SLOTS`` keeps every rule of this document except the residence budget of `Residence and reorder slots`_.

Ports
-----

Every port is synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``key_tvalid``, ``key_tready``
     - in, out
     - 4, 4
     - One AXI4-Stream handshake per key source
   * - ``key_tdata``
     - in
     - 4 x 128 (V6 4 x 320)
     - Key of each source, packed as in `Keys`_
   * - ``key_xoff``
     - out
     - 16
     - Per-tenant flow-off advice to the key senders
   * - ``result_tvalid``, ``result_tready``
     - out, in
     - 1, 1
     - Result stream handshake
   * - ``result_tdata``
     - out
     - 64
     - Result, packed as in `Results`_
   * - ``update_tvalid``, ``update_tready``
     - in, out
     - 1, 1
     - Update command stream handshake
   * - ``update_tdata``
     - in
     - 256
     - Command beat
   * - ``update_tlast``
     - in
     - 1
     - Last beat of a command
   * - ``update_tuser``
     - in
     - 1
     - First beat of a command
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit byte address, 32-bit data
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while an enabled error status bit is set

Reset
-----

``rst_n`` asserts asynchronously. Its release is synchronized, and the block leaves reset on the second rising edge of ``clk`` after ``rst_n`` goes high. While the block is in reset every ``tready`` and ``tvalid`` output is low, ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` are low, and ``key_xoff`` and ``irq`` are low. In the first cycle after reset ends every port can accept a transfer.

A reset discards all work in progress: keys in the key buffer and the pipeline, results not yet sent, a partly received update command, and pending fences and flips. Every register returns to its reset value, so every tenant is disabled. The bucket and index memories keep their contents, but no key reads them before software has written them and enabled a tenant. An update slot in the pipeline when the reset asserts writes its entry or row whole or not at all, and a reset writes nothing else. The spill table is emptied. After reset the update port discards beats until one arrives with ``update_tuser`` high, so the tail of a command cut by the reset is never taken as a command.

The block has a single clock domain, so a reset always resets the whole block.

Keys
----

A key carries the tenant, the 5-tuple and a 16-bit tag that is returned in the result. Bits above the key are ignored.

.. list-table::
   :header-rows: 1

   * - Field
     - V4 bits
     - V6 bits
   * - ``tag``
     - 15:0
     - 15:0
   * - ``proto``
     - 23:16
     - 23:16
   * - ``dst_port``
     - 39:24
     - 39:24
   * - ``src_port``
     - 55:40
     - 55:40
   * - ``dst_addr``
     - 87:56
     - 183:56
   * - ``src_addr``
     - 119:88
     - 311:184
   * - ``tenant``
     - 123:120
     - 315:312

Admission
~~~~~~~~~

Each source has a two-entry register slice, so ``key_tready`` depends only on the slice. The key at the head of a slice is admissible when its source has a free reorder slot and the rules below let it become an ordinary key or a headroom key. At most one key is admitted per cycle, chosen by round robin among the sources whose head is admissible. Order between sources is free.

Of the 128 key buffer entries, 12 are headroom entries, three per source. The other 116 are divided into the tenants' reserves and a shared pool. Each tenant t has three settings in its ``BUFFER`` register: ``LIMIT`` (4 to 28, default 24), ``RESERVE`` (4 to ``LIMIT``, default 4) and ``XOFF_LEVEL`` (below both, default 3). The reserves sum to at most 116.

A key held by t is either an ordinary key or a headroom key. With ``occ[t]`` the ordinary keys and ``head[t]`` the headroom keys of t:

- ``shared_used`` is the sum over all tenants of ``max(0, occ[t] - RESERVE[t])``.
- ``shared_free = 116 - sum(RESERVE) - shared_used``.
- ``budget[t] = max(0, min(LIMIT[t] - occ[t], max(0, RESERVE[t] - occ[t]) + shared_free))``.

A tenant below its reserve always has budget. The head key of source s and tenant t is admitted as follows:

- When ``head[t] = 0`` and ``budget[t] > 0``, it becomes an ordinary key.
- Otherwise, when t held fewer than three headroom keys over all sources at the start of the cycle and fewer than three headroom keys of any tenant came in on source s, it becomes a headroom key of t and of s.
- Otherwise it waits. Each cycle in which some source's head key of t waits counts in t's ``BACKPRESSURE`` counter.

A headroom key converts to an ordinary key in the first cycle in which its tenant has budget, one key per tenant per cycle, and this frees the headroom entry of its source. When a tenant holds headroom keys of several sources, which of them converts first is free. Conversions are decided before the admission of the same cycle, so a key admitted as ordinary sees the budget left after them. Conversions of tenants at or above their reserve share the free shared entries in tenant order, lowest tenant first, so several of them convert in one cycle only while ``shared_free`` covers them all and ``shared_free`` never falls below 0. While a tenant holds a headroom key, no new key of it becomes ordinary, so conversion always comes before new admission. An entry is held from admission until the key's last pass, not until its result leaves.

Flow-off and the stop window
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``key_xoff[t]`` is a register. It is high in cycle n + 1 when ``budget[t] - head[t] <= XOFF_LEVEL[t]`` after the admissions, conversions and releases of cycle n, counted with the current ``LIMIT`` and ``RESERVE``. A tenant with no entries therefore never sits in xoff, because ``LIMIT`` and ``RESERVE`` are both above its level.

A sender honours xoff when it starts no key of t in a cycle that follows a cycle in which ``key_xoff[t]`` was high. A key already presented stays on the port until it is taken, as AXI4-Stream requires. This stop window W of one cycle means that after ``key_xoff[t]`` rises each source can still hold T = W + 2 = 3 keys of t (one on the port and two in the slice). The default ``XOFF_LEVEL`` of 3 covers these keys on one source, and the headroom keys take those of a tenant whose budget was taken by other tenants in the meantime. A tenant holds at most three headroom keys over all sources, because its headroom keys count in the residence bound below. A tenant that sends on n sources can have 3n keys in transit, so it needs an ``XOFF_LEVEL`` of at least 3(n - 1), and therefore a ``RESERVE`` of at least 3n - 2, for its three headroom keys to take the rest. A sender that honours xoff at such a level never stalls its source on a key without budget as long as headroom is free. A sender that ignores xoff, or sends on more sources than its level covers, can stall its own sources, and no isolation is promised for it.

Budget cuts
^^^^^^^^^^^

A ``BUFFER`` write that lowers ``LIMIT`` or raises ``RESERVE`` cuts budgets. ``key_xoff`` follows the new values from the cycle after the write takes effect, and admission follows them three cycles (T) later, so that keys already on their way when xoff rose still find room. ``budget`` and ``shared_free`` for admissions and conversions are computed with ``LIMIT`` and ``RESERVE`` as they were three cycles earlier. A raised reserve is backed, because a raise is refused unless ``shared_free`` at the write, less the headroom keys held then, exceeds the raise by four (see `Tenant registers`_).

Residence and reorder slots
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Results of one source leave in admission order, so every result of a source waits for the oldest key of that source. A key of tenant t is done within

``R(t) = (LIMIT[t] + 3) x C x S / WEIGHT[t]``

granted passes after its admission, where 3 is the most headroom keys a tenant can hold, C is the longest chain of t (at most 4) and S the sum of the weights of the tenants that hold keys. During that time the other tenants complete at most ``R(t) x (S - WEIGHT[t]) / S`` keys, and at most 128 more keys of the source are in the key buffer, so a source's reorder buffer holds at most

``P(t) = R(t) x (S - WEIGHT[t]) / S + 128``

results. The bound does not depend on the number of sources a tenant sends on, because its headroom keys are capped over all sources. At equal weights the worst case is a limit of 28 and chains of four rows with all 16 tenants holding keys, where P = 31 x 4 x 15 + 128 = 1,988, within the 2,048 slots of a source. Each source then keeps admitting keys while its oldest key waits, and a flooding tenant takes no share from its neighbours, for every legal ``BUFFER`` setting, whatever the assignment of tenants to sources.

With unequal weights P grows with ``S / WEIGHT[t]``. A tenant of weight 1 among tenants of weight 8 that sends four-row chains can fill its source's reorder buffer, and that source then admits no key, of any tenant, until the oldest key is done. Software that needs isolation on a shared source keeps weights equal or gives slow tenants sources of their own.

Results
-------

One result leaves per cycle at most. Results of one source leave in the order their keys were admitted, and results of different sources are interleaved by round robin over sources whose oldest result is ready. Each source owns ``ROB_SLOTS`` reorder slots (2,048 by default), taken at admission and released when the result moves into the two-entry output stage of the result port. A source whose slots are all taken admits no key until one is released, so with the port stalled a source can hold up to ``ROB_SLOTS`` + 2 keys without a result, and 2 more in its register slice.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 15:0
     - Tag of the key
   * - ``action``
     - 23:16
     - Action of the winning rule
   * - ``rule_index``
     - 38:24
     - Index of the winning rule (V6 uses bits 37:24, bit 38 is 0)
   * - ``rule_priority``
     - 50:39
     - Priority of the winning rule
   * - ``tenant``
     - 54:51
     - Tenant of the key
   * - ``source``
     - 56:55
     - Source the key arrived on
   * - ``status``
     - 58:57
     - 0 MISS, 1 HIT, 2 DISABLED, 3 ERROR
   * - reserved
     - 63:59
     - 0

For MISS, DISABLED and ERROR the fields ``action``, ``rule_index`` and ``rule_priority`` are 0. While ``result_tvalid`` is high and ``result_tready`` low the result holds still.

Lookup
------

Rules
~~~~~

A rule matches a key when it is valid, its tenant equals the key's tenant, both address prefixes match, both ports lie in their ranges and the protocol matches. A prefix of length L matches when the top L bits of the address equal those of the rule value. Length 0 matches every address, and a length of the address width or more compares every bit. A port matches when ``low <= port <= high``. The protocol matches when ``proto_any`` is set or ``proto`` equals the key's protocol.

Rules are ordered by a total order that is used everywhere: the larger ``rule_priority`` comes first, and among equal priorities the lower ``rule_index`` comes first. The result of a key of an enabled tenant is HIT with the first rule in this order among the tenant's rules that match the key, or MISS when none matches. The tenant's rules are those that software placed in the bucket rows and spill entries reachable by the key, and with a correct layout this equals a linear search over the tenant's whole rule list.

.. list-table:: Rule format
   :header-rows: 1

   * - Field
     - V4 bits
     - V6 bits
   * - ``action``
     - 7:0
     - 7:0
   * - ``rule_index``
     - 22:8
     - 21:8
   * - ``rule_priority``
     - 34:23
     - 33:22
   * - ``tenant``
     - 38:35
     - 37:34
   * - ``valid``
     - 39
     - 38
   * - ``proto_any``
     - 40
     - 39
   * - ``proto``
     - 48:41
     - 47:40
   * - ``dst_port_hi``
     - 64:49
     - 63:48
   * - ``dst_port_lo``
     - 80:65
     - 79:64
   * - ``src_port_hi``
     - 96:81
     - 95:80
   * - ``src_port_lo``
     - 112:97
     - 111:96
   * - ``dst_len``
     - 118:113
     - 119:112
   * - ``dst_addr``
     - 150:119
     - 247:120
   * - ``src_len``
     - 156:151
     - 255:248
   * - ``src_addr``
     - 188:157
     - 383:256
   * - reserved
     - 191:189
     - none

Key selection and index
~~~~~~~~~~~~~~~~~~~~~~~

Each tenant has two epoch sets, and one of them is active. A set holds 16 bit positions, an index region base and a width between 10 and 16. The positions address the vector ``{src_addr, dst_addr}``, so position p below the address width picks ``dst_addr[p]`` and a larger p picks ``src_addr[p - width of address]``. Selected bit i is the bit at position i. The index address is ``base | (selected & ((1 << width) - 1))``, so only positions 0 to width - 1 take part. The base is a multiple of ``1 << width``.

An index entry is 16 bits:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``pointer``
     - 11:0
     - First bucket row of the chain
   * - ``length``
     - 14:12
     - Rows in the chain, 1 to 4
   * - ``valid``
     - 15
     - Entry in use

Bucket rows
~~~~~~~~~~~

The bucket memory has 8 banks of ``BUCKET_ROWS`` rows by 192 bits, all read at the same row. In V4 slot s of a row is bank s. In V6 slot s is banks 2s (rule bits 191:0) and 2s + 1 (rule bits 383:192). Within a row the first matching slot in slot order is taken, so software writes each row in the total order.

Outcome of a key
~~~~~~~~~~~~~~~~

The key's tenant configuration is sampled once, when its first pass reaches key selection. That pass also samples the spill table and reads the index entry.

.. list-table::
   :header-rows: 1

   * - Condition at the first pass
     - Result
   * - Tenant not enabled
     - DISABLED, with no memory read
   * - Active epoch set not valid
     - ERROR
   * - Index entry valid with length 0, length above 4 or ``pointer + length > BUCKET_ROWS``
     - ERROR
   * - Index entry not valid
     - Best spill hit as HIT, or MISS
   * - Index entry valid
     - The chain is searched

A chain is read one row per pass, starting at ``pointer``. A row with a matching slot ends the key with HIT, carrying the better of that slot's rule and the best spill hit by the total order. A row without a match ends the key if it is the last of the chain, with the best spill hit or MISS, and otherwise the key passes again for the next row. Every ERROR result sets ``ERR_STATUS.LOOKUP`` and counts in ``LOOKUP_ERROR_COUNT``.

Spill table
~~~~~~~~~~~

The spill table has 64 entries, each holding one rule and owned by one tenant. A first pass compares the key with every entry in parallel, ignores entries owned by other tenants and invalid entries, and keeps the best match by the total order. Bucket slots and spill entries of another tenant never match, so no result names another tenant's rule even with a corrupt index.

Update port
-----------

A command is one to seven 256-bit beats. The first beat has ``update_tuser`` high and the last has ``update_tlast`` high, and a one-beat command has both. Beat k carries command bits ``[k*256 +: 256]``. Bits 63:0 of the command are the header, and the payload starts at bit 64.

.. list-table:: Header
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - Opcode
   * - 7:4
     - Tenant
   * - 15:8
     - Reserved, ignored
   * - 63:16
     - Opcode fields, below

.. list-table:: Commands
   :header-rows: 1

   * - Opcode
     - Command
     - Header fields
     - Payload
     - Beats V4, V6
   * - 1
     - ``ROW_WRITE``
     - row 31:16
     - 1,536-bit row, bank b at payload bits ``[b*192 +: 192]``
     - 7, 7
   * - 2
     - ``SLOT_WRITE``
     - row 31:16, slot 34:32
     - one rule
     - 1, 2
   * - 3
     - ``INDEX_WRITE``
     - address 31:16, pointer 47:32, length 50:48, valid 51
     - none
     - 1, 1
   * - 4
     - ``SPILL_WRITE``
     - entry 23:16
     - one rule
     - 1, 2
   * - 5
     - ``EPOCH_FLIP``
     - none
     - none
     - 1, 1
   * - 6
     - ``FENCE``
     - none
     - none
     - 1, 1

In a row payload V4 slot s is at payload bits ``[s*192 +: 192]`` and V6 slot s at ``[s*384 +: 384]``. A ``SPILL_WRITE`` makes the header tenant the entry's owner, and the rule's ``valid`` bit makes the entry valid or frees it. Unused payload bits of the last beat are ignored.

Checks and errors
~~~~~~~~~~~~~~~~~

The engine receives a whole command before it checks and executes it, so a bad command writes nothing. A dropped command sets the error status bits of every fault found in it and adds one to ``UPDATE_ERROR_COUNT``, and so does a run of stray beats.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Cause
   * - 0
     - ``OPCODE``
     - Opcode other than 1 to 6
   * - 1
     - ``LENGTH``
     - ``update_tlast`` before the command's last beat, no ``update_tlast`` on it, or ``update_tuser`` on a beat inside a command
   * - 2
     - ``TENANT``
     - A rule in a ``ROW_WRITE``, ``SLOT_WRITE`` or ``SPILL_WRITE`` whose tenant field differs from the header tenant, valid or not
   * - 3
     - ``REGION``
     - ``INDEX_WRITE`` address outside both valid epoch regions of the header tenant, or at or above ``INDEX_DEPTH``
   * - 4
     - ``RANGE``
     - Row at or above ``BUCKET_ROWS``, slot at or above the slot count, spill entry above 63, or a valid ``INDEX_WRITE`` with length 0, length above 4 or ``pointer + length > BUCKET_ROWS``
   * - 5
     - ``FRAMING``
     - A beat without ``update_tuser`` outside a command, which is discarded
   * - 6
     - ``LOOKUP``
     - A key returned ERROR

The stream resynchronizes as follows:

- A beat with ``update_tuser`` high always starts a command. If a command was in progress it is dropped with ``LENGTH``.
- A command whose last beat lacks ``update_tlast`` is dropped with ``LENGTH``, and the beats after it are discarded up to and including the next beat with ``update_tlast``, unless a beat with ``update_tuser`` starts a command first.
- A command with an unknown opcode is taken as one beat long. If that beat lacks ``update_tlast``, ``LENGTH`` is set as well and the beats up to ``update_tlast`` are discarded.
- Outside a command, beats without ``update_tuser`` are discarded. A run of such beats sets ``FRAMING`` once. A run ends at a beat with ``update_tlast`` or ``update_tuser``, and idle cycles do not end it. After reset the engine is outside a command.
- A command dropped for its length or opcode gets no further checks.

Update slots and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~

``ROW_WRITE``, ``SLOT_WRITE``, ``INDEX_WRITE`` and ``SPILL_WRITE`` each take one pipeline slot, granted at most once per ``UPDATE_GAP`` cycles (register, 2 to 64, default 8). A pending slot is granted within ``UPDATE_GAP`` cycles. The engine holds a command until its slot has passed the bucket stage, so slots come at most once every 7 cycles whatever ``UPDATE_GAP`` says. One-beat slot commands sent back to back therefore get one slot every 7 cycles, or every ``UPDATE_GAP`` cycles where that is larger, whether lookups are idle or saturate the pipeline. Index and spill writes take effect where first passes read the index and sample the spill table, and bucket writes where passes read the bucket banks. Slots move through the pipeline in order, so a key sees the index and spill entries as written by every update slot granted before its first pass and by none granted after. A pass reads a bucket row as written by every update slot granted before that pass. Commands are executed in stream order.

A key samples the spill table once, with its first pass, and its later passes carry that result, so a ``SPILL_WRITE`` granted between two passes of a chained key is not seen by that key.

``FENCE`` and ``EPOCH_FLIP`` take no slot and do not hold the stream. They are taken in stream order once every earlier command has been granted its slot. A fence can therefore complete before the ``INDEX_WRITE`` ahead of it has reached the index, which is safe because every first pass granted after the fence reaches the index after that write.

- ``FENCE`` for tenant T sets ``FENCE_PENDING[T]``. It clears once every key of T whose first pass was granted before the fence was taken has finished its last pass, and ``FENCE_DONE`` of T then increments.
- ``EPOCH_FLIP`` for T sets ``FLIP_PENDING[T]`` and stops new first passes of T, while passes of T's keys already in the pipeline go on. Once T has no key in the pipeline, T's active epoch toggles, the pending bit clears and ``FLIP_DONE`` of T increments. Keys of T admitted meanwhile wait in the key buffer and use the new epoch.
- A second ``FENCE`` for a tenant whose fence is still pending waits, and so does the stream behind it. How many beats the port takes before ``update_tready`` falls is free, and no command behind the waiting one executes before it. The same holds for ``EPOCH_FLIP``. A fence never waits for a flip or for another tenant.

A pending bit reads 0 both before the engine has taken the command and after it completed, so software must compare the ``DONE_COUNT`` fields with the number of fences and flips it sent rather than poll the pending bit.

Software contract
~~~~~~~~~~~~~~~~~

The testbench's loader follows these rules, and any driver must too.

- Before a tenant is enabled, its active epoch set is written and valid, every entry of its index region is written, and every row its entries point at is written.
- A chain is changed by writing a new chain into free rows and then rewriting the index entry with one ``INDEX_WRITE``. Rows that a key can still reach are never rewritten, with one exception: a row reached only by chains of length 1 can be rewritten with ``ROW_WRITE`` or ``SLOT_WRITE``, because a key reads it once in one pass.
- Rows unlinked by an ``INDEX_WRITE`` are reused only after a ``FENCE`` for that tenant, sent after the ``INDEX_WRITE``, has completed. Rows hold rules of one tenant only.
- A key-mask change writes the inactive epoch set over AXI4-Lite, fills its index region and rows, sends ``EPOCH_FLIP``, and reuses the old region and rows only after the flip has completed. This needs a free index region of the new width.
- Several index entries can point at one chain, and small sub-tables of one tenant can share rows kept in the total order.
- A spill entry is changed in place with one ``SPILL_WRITE``. Every key sees either the old or the new entry.

Pass scheduling
---------------

The pipeline takes one slot per cycle: a tenant pass, an update slot or nothing. Tenants are served by interleaved weighted deficit round robin. Each tenant has a credit, and the scheduler grants one pass per tenant per turn among the tenants that have a pass ready and credit left. When no such tenant has credit, every tenant's credit is set to its ``WEIGHT`` (1 to 255) in the same cycle, with no lost slot. Every pass, first or next, costs one credit, so a tenant with long chains pays from its own share. Within a tenant a pass of a key already in the pipeline goes before a new key. A tenant whose flip is pending gets no first passes. The scheduler never leaves a slot empty while some tenant has a pass ready, so a tenant gets passes beyond its weight when the others have none ready.

Service bound: a tenant that has a pass ready in every cycle of a window is granted within ``S + 15 + U`` cycles, where S is the sum of the other tenants' weights and U the number of update slots granted in the window. The bound holds when no ``WEIGHT`` was written since the last refill before the window, because credit loaded from an older, larger weight lasts until the next refill.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Only full-word writes are accepted. Reserved bits are ignored on write and read as 0. The block takes one write and one read at a time, and the write address and data may arrive in either order. A write with ``wstrb`` other than 0xF, a write to a read-only register, a write that breaks a rule below, and any access to an unused or unaligned address get SLVERR. A refused write changes nothing, and a refused read returns 0. A read and a write taken in the same cycle are done in either order.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x0104AC1D (V4), 0x0106AC1D (V6)
     - 15:0 0xAC1D, 23:16 variant (4 or 6), 31:24 version 1
   * - 0x004
     - ``UPDATE_GAP``
     - RW
     - 8
     - 6:0 cycles between update slots, 2 to 64
   * - 0x008
     - ``ERR_STATUS``
     - RW1C
     - 0
     - 6:0 sticky error bits as in `Checks and errors`_
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 6:0 enables of the error bits
   * - 0x010
     - ``UPDATE_ERROR_COUNT``
     - RO
     - 0
     - Dropped commands and runs of stray beats, saturating at 0xFFFFFFFF
   * - 0x014
     - ``LOOKUP_ERROR_COUNT``
     - RO
     - 0
     - ERROR results, saturating
   * - 0x018
     - ``FENCE_PENDING``
     - RO
     - 0
     - 15:0 one bit per tenant
   * - 0x01C
     - ``FLIP_PENDING``
     - RO
     - 0
     - 15:0 one bit per tenant
   * - 0x020
     - ``ACTIVE_EPOCH``
     - RO
     - 0
     - 15:0 active epoch per tenant
   * - 0x024
     - ``XOFF``
     - RO
     - 0
     - 15:0 current ``key_xoff``
   * - 0x028
     - ``BUCKET_ROWS``
     - RO
     - parameter
     - Rows per bank
   * - 0x02C
     - ``INDEX_DEPTH``
     - RO
     - parameter
     - Index entries

A write of ``UPDATE_GAP`` outside 2 to 64 is refused with SLVERR.

``irq`` is high, one cycle after the cause, while ``ERR_STATUS & IRQ_ENABLE`` is nonzero. Writing 1 to an ``ERR_STATUS`` bit clears it. An error raised in the same cycle as the clearing write stays set.

Tenant registers
~~~~~~~~~~~~~~~~

Tenant T has a block at 0x100 + 0x40 x T.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CONFIG``
     - RW
     - 0x00000100
     - 0 ``ENABLE``, 15:8 ``WEIGHT``
   * - 0x04
     - ``BUFFER``
     - RW
     - 0x00030418
     - 7:0 ``LIMIT``, 15:8 ``RESERVE``, 23:16 ``XOFF_LEVEL``
   * - 0x08
     - ``STATUS``
     - RO
     - 0
     - 0 fence pending, 1 flip pending, 2 active epoch
   * - 0x0C
     - ``DONE_COUNT``
     - RO
     - 0
     - 15:0 ``FENCE_DONE``, 31:16 ``FLIP_DONE``, both wrapping
   * - 0x10
     - ``EPOCH0_REGION``
     - RW
     - 0
     - 15:0 ``BASE``, 20:16 ``WIDTH``, 31 ``VALID``
   * - 0x14 to 0x20
     - ``EPOCH0_SELECT0`` to ``EPOCH0_SELECT3``
     - RW
     - 0
     - Position p in word p / 4, bits ``[(p % 4) * 8 +: 8]``
   * - 0x24
     - ``EPOCH1_REGION``
     - RW
     - 0
     - As ``EPOCH0_REGION``
   * - 0x28 to 0x34
     - ``EPOCH1_SELECT0`` to ``EPOCH1_SELECT3``
     - RW
     - 0
     - As ``EPOCH0_SELECT``

Write rules, each refused with SLVERR:

- ``CONFIG``: ``WEIGHT`` of 0, or a write with ``ENABLE`` 1 while the active epoch set is not valid, also one that keeps the tenant enabled, such as a weight change.
- ``BUFFER``: ``LIMIT`` outside 4 to 28, ``RESERVE`` below 4 or above ``LIMIT``, ``XOFF_LEVEL`` not below both ``LIMIT`` and ``RESERVE``, a sum of all reserves above 116, a change of ``RESERVE`` while the tenant holds key buffer entries, or a raise of ``RESERVE`` larger than ``shared_free - H - 4`` in the cycle of the write, where H is the number of headroom keys held by all tenants. Until admission sees the larger reserve, shared entries can be taken by conversions of the H headroom keys and by at most one admission per cycle. The 4 covers the admissions of the three cycles before admission sees the larger reserve and one more for the cycle the counts take to reach the register block. A headroom key admitted in that time is one of these admissions. Other fields of ``BUFFER`` may change while the tenant holds entries.
- Epoch set registers (``REGION`` and ``SELECT`` of one epoch): a write to the active set while the tenant is enabled or holds key buffer entries, or a write to the inactive set while a flip is pending.
- ``REGION`` with ``VALID`` set: ``WIDTH`` outside 10 to 16, ``BASE`` not a multiple of ``1 << WIDTH``, a region reaching past ``INDEX_DEPTH``, or a region that overlaps any other valid set of any tenant, enabled or not, including the tenant's other set.
- ``SELECT`` in V4: a position byte above 63.

A ``REGION`` write with ``VALID`` clear invalidates the set. A disabled tenant that holds no entries can therefore rewrite either set, which is how a tenant at width 16, whose region is the whole index, changes its mask.

Counters
~~~~~~~~

Tenant T has five 48-bit counters at 0x800 + 0x40 x T + 8 x c, with the low 32 bits at offset 0 and bits 47:32 at offset 4. Reading a low word captures the high word of the same counter into one shadow register shared by all counters, and a read of any high word returns the shadow, so a low-then-high read of one counter never tears. Counters and ``ERR_STATUS`` see an event two cycles after it happens. Counters wrap at 2^48 and are read-only.

.. list-table::
   :header-rows: 1

   * - c
     - Counter
     - Counts
   * - 0
     - ``PASS``
     - Passes granted to T, first and next
   * - 1
     - ``HIT``
     - HIT results of T
   * - 2
     - ``MISS``
     - MISS results of T
   * - 3
     - ``BACKPRESSURE``
     - Cycles in which a head key of T waits for admission, as defined in `Admission`_
   * - 4
     - ``UPDATE_SLOT``
     - Update slots granted to commands of T

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Keys at the heads of several sources in one cycle
     - One is admitted by round robin. Order between sources is free.
   * - A key admitted to a tenant's wait list in the cycle its head is granted
     - The granted key is the older one. A key admitted to an empty list is granted at the earliest in the next cycle.
   * - A pass returning to a tenant's ready list in the cycle the list is granted
     - The returning pass is granted at the earliest in the next cycle.
   * - An update slot and a lookup on one index entry, spill entry or bucket row
     - Never in one cycle. The slot order decides, as in `Update slots and ordering`_.
   * - An update slot and pending passes
     - The update slot goes first once ``UPDATE_GAP`` has passed since the previous one.
   * - An epoch set write and a pending flip of the same tenant
     - The write to the inactive set is refused with SLVERR.
   * - An epoch set write and an ``EPOCH_FLIP`` taken in the same cycle
     - The write is checked against the state before the flip.
   * - A ``FENCE`` or ``EPOCH_FLIP`` taken in the cycle a first pass of the same tenant is granted
     - The pass belongs before the fence or flip.
   * - Result port stalled
     - Results wait in the reorder buffers. A source whose ``ROB_SLOTS`` slots are taken stops admitting keys. The pipeline never stalls.
   * - A headroom key of a tenant and a new key of the same tenant, with budget for one
     - The headroom key converts. The new key takes a headroom entry of its source if one is free and the tenant held fewer than three headroom keys at the start of the cycle, and otherwise waits.
   * - A budget cut and keys in transit
     - xoff follows the cut in the next cycle, admission three cycles later.
   * - ``ERR_STATUS`` clear and a new error in one cycle
     - The bit stays set.
   * - AXI4-Lite read and write in one cycle
     - Either order.
