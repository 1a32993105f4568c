Connection tracker design
=========================

The tracker is one in-order pipeline that issues at most one operation (op) per cycle and never stalls after issue. Keys, mailbox commands, cuckoo moves and scans are all ops. Every op reads one row in each of the two ways and the stash, decides in one stage, and commits its writes in one later stage. Everything an op needs at its end (a result-queue entry, write-queue room, event staging room) is reserved when it issues.

::

  key --> ingress (canonical key, two Toeplitz hashes) --+
  mailbox (regs) --> ingress ----------------------------+--> sched (CS0) <-- cuckoo (MOVE), aging (SCAN)
                                                                |
        table: two ways x 4 banks, write queues, forwarding <---+  CR0 CR1 CR2 CM0
                                                                |
        track + stash: match, expiry, TCP, limits, decision     |  CT0 CT1
                                                                |
        commit: row writes, stash, counts, result, events       v  CC0
                 |             |               |
              result        events (aging)   mailbox reply (regs), move outcome (cuckoo)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Stages
     - Work
   * - ``pac_ct_ingress``
     - CI0 to CI3
     - Key port slice, canonical key and direction, TCP class, both hashes, key op queue; mailbox commands share the hash pipeline
   * - ``pac_ct_hash``
     - 2 cycles
     - One Toeplitz hash of a canonical key under a secret key
   * - ``pac_ct_sched``
     - CS0
     - Picks one op per cycle, keeps the maintenance share, reserves result, write-queue and event room, stamps tick and epochs
   * - ``pac_ct_table``
     - CR0 to CM0
     - Eight bank RAMs, the clear, the read pipeline, two write queues and the forwarding of row images
   * - ``pac_ct_stash``
     - CT0
     - The 32 stash entries, their search and the charge counts
   * - ``pac_ct_track``
     - CT0 to CC0
     - Match, expiry, TCP state, tenant counts and limits, the decision of every op kind, result queue and commit
   * - ``pac_ct_cuckoo``
     - 
     - Walks that move stash entries into the table
   * - ``pac_ct_aging``
     - 
     - Tick, scanner, flush epochs, event staging, event queue and port
   * - ``pac_ct_regs``
     - 
     - AXI4-Lite registers, write rules, mailbox and counters

Stage timing
------------

An op chosen at CS0 in cycle t0 is in the scheduler's output register in t1 (CR0), reaches the track unit in t5 (CT0), decides in t6 (CT1) and commits in t7 (CC0). ``IssueToCommit`` (7) and ``TableDepth`` (4) in ``pac_ct_pkg`` hold these distances, and every unit keeps them exactly.

- ``sched_table_op_*_cr0`` is registered in the scheduler. The scheduler fills the op's ``tick`` and ``epochs`` from ``aging_sched_tick`` and ``aging_sched_epochs`` of t0. A ``FLUSH`` issued in t0 pulses ``sched_aging_flush_valid_cs0`` in t0, and the epoch toggles for ops issued from t0 + 1.
- The table reads the op's bank in each way in t1 and compares the way's write queue with the op's row in the same cycle. The newest queued image of the row is carried with the op. In every cycle from t1 to t4 the row images on ``track_table_write_cc0`` replace the op's image of the same row, after the queued one. ``table_track_*_ct0`` is registered and valid in t5.
- In t5 the track unit applies the commit of that cycle to the op's images in the same way. In t6 it takes the outcome of the op one cycle ahead, then at CC0, directly: its row images, stash write, count and charge changes. Its outputs to every other unit are registered and valid in t7.
- The table pushes ``track_table_write_cc0`` into its write queue at the end of t7. A row write drains into its bank, oldest first, in a cycle in which the op at CR0 does not read that bank.
- The stash writes ``track_stash_write_cc0`` at the end of t7. The op at CT0 in t7 sees the stash flops merged with that write.
- Results enter the result queue at the end of t7, so ``result_tvalid`` rises in t8 at the earliest.
- ``table_sched_queue_used``, ``track_sched_result_used`` and ``aging_sched_staging_free`` are registered occupancies. The scheduler counts every op it issued that has not yet reached them, so that no queue overflows.

Op fields by source
-------------------

.. list-table::
   :header-rows: 1

   * - Source
     - Kind
     - Fields
   * - Ingress, key
     - ``OpKey``
     - ``ckey``, ``from_hi``, ``tcp_class`` (``ClassNone`` for other protocols), ``create``, ``tag``, ``row[0]``, ``row[1]``
   * - Ingress, mailbox
     - ``OpLookup``, ``OpInsert``, ``OpDelete``, ``OpFlush``
     - ``ckey``, ``from_hi``, ``insert_state``, ``row[0]``, ``row[1]``
   * - Cuckoo engine
     - ``OpMove``
     - ``ckey`` of the stash connection E it hashed, its rows, ``stash_index``, ``victim_way``, ``victim_slot``
   * - Aging
     - ``OpScan``
     - ``row[0]`` = ``row[1]`` = r, ``stash_index`` = r mod 32

Fields an op kind does not use are 0. Rows are ``h mod ROWS_PER_WAY``, zero-extended to ``RowFieldWidth``.

Commit outputs
--------------

- ``track_aging_event_valid_cc0`` and ``track_aging_events_cc0`` carry up to nine events of one op, in order of index. A scan uses index 0 to 3 for the way-0 slots, 4 to 7 for way 1 and 8 for its stash entry.
- The scheduler reserves event staging room at issue: nine entries for a ``SCAN``, one for a key with ``create`` set, an ``INSERT`` or a ``MOVE``, none for other ops.
- ``track_aging_scan_done_cc0`` pulses with the row of every committed ``SCAN``, ``track_cuckoo_move_valid_cc0`` with the outcome of every ``MOVE``, ``track_regs_mailbox_done_cc0`` with the reply of every mailbox op, and ``track_regs_result_valid_cc0`` with the tenant and status of every key.

Decisions by op kind
--------------------

The view of an op is its two row images and the stash after forwarding. A match is a valid entry with the op's canonical key, and the view never holds two. Keys and mailbox commands decide as the specification states. The other decisions are internal:

- ``MOVE`` (stash entry j, key E, E's rows, victim way and slot): when entry j is empty or holds another key the move is stale and commits nothing. A dead E is removed with its event and its charge released. Otherwise E goes to the lowest free slot of its way-0 row, then of its way-1 row, and entry j and its charge are freed. With both rows full, the victim V at the op's victim way and slot is taken: a dead V is removed with its event and E takes its slot, and a live V swaps with E, so that V sits in entry j under E's charge.
- ``SCAN`` (row r, stash entry r mod 32): every dead entry of the two rows and of the stash entry is removed with its event, and only rows that lost an entry are written.
- ``DELETE`` removes a match, live or dead, without an event. ``FLUSH`` commits nothing, since its epoch toggles at issue.
- Every removal lowers its tenant's count, and a removal from the stash releases the charge of the entry's charge tenant.

Row table
---------

``pac_ct_table`` holds the two ways, each as four ``pac_ram_sp`` banks of ``ROWS_PER_WAY / 4`` rows (the bank is the low two row bits), and one write queue of 16 whole rows per way. Every legal size maps to macros: 1024 to 4096 rows per way use ``fakeram7_256x256``, 8192 and more use ``fakeram7_2048x39``. The queues are flops, since each op compares all 32 entries in one cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - CR0
     - Reads the op's bank in each way, compares the way's queue with the op's row and picks the newest match, drains each queue head into a bank the op does not read
   * - CR1
     - Registers the bank read data, muxes the picked queue entry, takes the commit of this cycle if it writes the op's row
   * - CR2
     - Merges the commit of this cycle, the carried image and the RAM data, in that order
   * - CM0
     - Takes the commit of this cycle, then registers the op and both rows for CT0

Notes:

- Queue entries stay in their place from push to drain, so CR0 registers a one-hot pick and CR1 reads the entry by it. An entry that drains at the end of CR0 or CR1 is still read, which is what keeps a write that drains between an op's bank read and its merge from being lost.
- The commit in the CR0 cycle is not compared on its own. It is pushed at the tail at the end of that cycle, so CR0 picks the tail when it writes the op's row, and CR1 reads it from the queue like any other entry.
- The newest match is the highest matching entry below the tail, or the highest match at all when none lies below it (the queue has wrapped). This needs no rotate by the head pointer.
- The bank read data is registered in CR1 and not later. A drain into the same bank in CR1 overwrites the macro's output register, which the macro model shows as X.
- A queue head waits only while ops keep reading its bank. When the scheduler holds issue for queue room, the head drains in the next cycle.
- The clear writes empty rows into all eight banks at one address per cycle and ends ``ROWS_PER_WAY / 4`` cycles after reset, 16 cycles inside the specification's bound. Nothing drains while it runs.
- The queues hold 2 x 16 x ``RowWidth`` bits (16,768 in V4, 41,344 in V6), the largest flop array in the tracker.
- Synthesis of the unit alone at the slow corner estimates 89,337 cells (22,227 registers) for V4 at 1024 rows per way, with 288 ps of slack at 450 MHz, and 230,425 cells (53,789 registers) for V6 at 4096 rows, with 174 ps. The latest paths run from the commit write into the queue entries and the CM0 merge.

The bound checker keeps a shadow queue per way and a model of every row's last committed image. It checks queue order, occupancy, no push into a full queue, no read and write of one bank in one cycle, the drain rule, the queue pick against the newest shadow entry, each op leaving unchanged exactly ``TableDepth`` cycles after it entered with the rows as every commit up to the cycle before left them, and the clear bound.

Op scheduler
------------

``pac_ct_sched`` is one cycle of logic and the CR0 register. Each source asks to issue when its op is valid, the clear is done and the op fits the room left at commit. A key issues unless a maintenance op takes the slot. The three maintenance sources (mailbox, ``MOVE``, ``SCAN``) share one ``pac_rr_arbiter``, and the winner issues when at least ``MAINT_GAP`` cycles have passed since the last maintenance issue or when no key could issue. Every maintenance issue restarts that count, also one in a slot no key wanted, so keys never see two maintenance ops closer than ``MAINT_GAP`` while they wait.

.. list-table::
   :header-rows: 1

   * - Room
     - Count
     - An op needs
   * - Result queue
     - ``track_sched_result_used``
     - One entry for a key
   * - Write queue of each way
     - ``table_sched_queue_used[w]``
     - One row for every op
   * - Event staging
     - ``aging_sched_staging_free``
     - Nine for a ``SCAN``, one for a key with ``create``, an ``INSERT`` or a ``MOVE``

Notes:

- An op issued in t0 commits in t7, and the counts hold its commit from t8. We register the three counts once more, so that their adders stay out of the issue path, and our copies hold the commit from t9. Every issued op sits in a shift register of nine stages with registered sums of ops, keys and reserved events, so it stays reserved through t9. That is one cycle longer than the copies need, so a count that lags by a further register still never overflows. It costs little rate, since nine ops in flight leave seven entries of each 16-entry queue.
- The staging spare (free entries less the reserved events) can be negative for a cycle or two, because each op stays reserved after its events land. Ops that reserve no event still issue then.
- A ``SCAN`` that has waited eight cycles holds every other op that reserves events until it issues. Ops that reserve no event are not held. Without the hold, a stream of creates that each replace a dead connection takes every staging entry as it drains and the scan never fits.
- The hold waits eight cycles because the scans' own reservations can fill the staging. At ``SCAN_GAP`` 1 and ``MAINT_GAP`` 2 three scans in flight reserve 27 of the 32 entries, and an earlier rule that held creates for as long as any scan was valid kept every create out (ct_fast_scan_v4_s155 took 11 keys, then none in 200,000 cycles). With the delayed hold the same test takes all its 12,000 keys, and the longest wait of a scan in it was 6 cycles.
- The scan bound holds as follows. Let the scan become valid in cycle v. From v + 8 no other op reserves events. The ops issued before then leave the in-flight sums by v + 17 and put their events into the staging by the end of v + 14, and the staging drains one entry per cycle from then on, so our copy of the free count shows at least nine from v + 25 and the scan fits. The round robin lets at most two other maintenance ops ahead of it, and maintenance slots come at most ``MAINT_GAP`` cycles apart, so it issues by v + 24 + 3 * ``MAINT_GAP``. That is within the specification's ``4 * MAINT_GAP + 32`` cycles with ``MAINT_GAP + 8`` cycles to spare. The bound assumes that the event staging drains one entry per cycle and that a write queue drains when nothing issues.
- Keys lose slots only to maintenance within the share, to a missing room, and to the hold, which lasts at most from v + 8 until the scan issues, once per scan.
- ``sched_aging_flush_valid_cs0`` is combinational in the issue cycle. The ``FLUSH`` op itself carries the old epochs.
- Synthesized alone at the slow corner with the unit constraints, the scheduler is 1,077 cells (292 registers) in V4 and meets 450 MHz with 62 ps to spare by the synthesis estimate. Its longest path runs from ``table_clear_busy`` through the requests to ``sched_ingress_key_ready``.
- The ready outputs depend on the valids of all four sources, so no source may make its valid depend on its ready.

The checker counts the ops in flight from the CR0 register over exactly ``IssueToCommit`` cycles and checks every issue against the rooms the counts need. It checks one op per cycle, that every source holds its valid and op until ready, the CR0 op with the tick and epochs of its issue cycle, the flush pulse, the maintenance share, that maintenance takes an open slot ahead of a key, that no slot is left idle when a source could issue, the round robin (a maintenance source that could issue throughout is passed over at most twice), that no op reserving events issues while a scan has waited eight cycles, and the scan bound of ``4 * MAINT_GAP + 32`` cycles, against the largest ``MAINT_GAP`` seen while the scan waits.

Cuckoo engine
-------------

``pac_ct_cuckoo`` keeps one walk per stash entry, each with at most one ``MOVE`` between its pick and its outcome, and picks move by move. A pick takes a tenant round robin (``pac_rr_arbiter`` over the tenants charged with an entry that may be picked), then one of that tenant's entries by a second ``pac_rr_arbiter`` over the 32 entries. The entry's key is read from the stash flops in the pick cycle into a queue of two prepared ``MOVE`` ops. Both ways of the key are hashed by two ``pac_ct_hash`` instances from the next cycle, and the ``MOVE`` is offered in the cycle its rows come out, three cycles after the pick, then held from the queue until the scheduler takes it. No pick is made while two ``MOVE`` ops are prepared. An entry can be picked again in the cycle after its outcome, when the stash flops already hold the victim of a swap, so one walk makes a move in at least 11 cycles and the walks of different entries overlap.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Next
   * - ``MoveStale``
     - The walk ends. The entry can be picked for a new walk of what it now holds
   * - ``MovePlaced``
     - ``cuckoo_regs_move_done``, the walk ends
   * - ``MoveSwapped``
     - ``cuckoo_regs_move_done``. Below ``MAX_WALK`` swaps, the entry's next ``MOVE`` takes the victim toward the way it did not leave. At ``MAX_WALK``, ``cuckoo_regs_walk_limit``, the walk ends and the entry is marked

Notes:

- The pick works from registered copies of the occupancy and the charges, so its logic starts at flops. An entry that emptied since is caught by the live occupancy in the pick cycle and is not picked. An entry seen empty loses its walk and its mark.
- A marked entry is picked only while no unmarked entry is occupied and no ``MOVE`` is prepared. A tenant whose stash entries cannot be placed (its own connections fill both rows) then takes no move from the others and delays a new walk by one ``MOVE`` at most. While nothing else waits, its walks go on, so a walk that a later change in the table lets succeed is still found. The mark is cleared by a placement of the entry.
- A new walk evicts from way 0 first. Creates fill way 0 first, so the victim goes on to its way-1 row, which is the emptier one. Repeated walks of marked entries start on alternate ways. In ct_isolation_v4_s129 this brought the moves per placement from 4.0 to 3.2, against walks that started on alternate ways.
- The engine reads the stash flops a few cycles before its ``MOVE`` issues, and ops in flight can change the entry after that. This is safe because the ``MOVE`` carries the key it hashed and commits nothing when the entry no longer holds it. Walks of different entries meet in the same rows only through the pipeline, where every ``MOVE`` sees the commits of the ops ahead of it.
- The victim slot is a counter that advances with every issued ``MOVE``, across walks.
- The secret keys can be written only while every ``COUNT`` is 0, so they are stable while the stash holds a connection. A ``MOVE`` hashed under an old secret can still be waiting after its entry was deleted, and it commits as stale.
- Moves need no tick or epochs of their own. The scheduler fills them at issue like any other op.
- Synthesized alone in the same way, the engine with its two hashes is 11,832 cells (1,093 registers) in V4 at 8,192 rows per way and 23,270 cells (1,745 registers) in V6 at 4,096. Both meet 450 MHz by the synthesis estimate, with 0 ps and 3 ps to spare after area recovery. The latest path runs from the entry index of the outcome port through the select of that entry's walk limit to ``cuckoo_regs_walk_limit``, port to port, so each entry compares its own swap count with ``MAX_WALK`` ahead of the select.
- Creates offered every cycle, as the specification's capacity target is measured, meet the first ``FULL`` at load 0.606 in ct_first_full_rate_v4_s156 and 0.692 in ct_first_full_rate_v6_s157, short of the 0.95 target, since the stash drains only within the maintenance share. Offered one at a time with the stash empty before each, the first ``FULL`` came at load 0.968 in ct_first_full_v4_s127 (8,192 rows per way, 108,043 moves, 1,753 walks ended at ``MAX_WALK``) and 0.966 in ct_first_full_v6_s128.
- In the isolation tests the tenants below their limits meet their first ``FULL`` at load 0.826 (ct_isolation_v4_s129, 15 such results) and 0.844 (ct_isolation_v6_s130, 3). The same tests with one walk at a time and a round robin per walk gave 0.738 (128) and 0.690 (143). The aggressor's marked entries took 3,837 of the 4,889 moves of the V4 run, all while no other entry was occupied. The rest comes from the other tenants' own creates, 0.16 per cycle, which from about load 0.8 need more moves than the maintenance share gives at ``MAINT_GAP`` 4 (3 in 16 cycles beside the scans), so the stash backs up to 10 to 18 entries before such a ``FULL``. With ``MAINT_GAP`` forced to 2 the same V4 run met none.

The checker computes both rows of every offered ``MOVE`` with a bit-serial Toeplitz hash of the specification, wherever the secret has not changed since that ``MOVE``'s hash was launched. It also checks the handshake, that an entry is picked only with no ``MOVE`` of its own prepared or in flight, that every outcome comes exactly ``IssueToCommit`` cycles after its ``MOVE`` issued and names its entry, that after a swap below ``MAX_WALK`` the entry's next ``MOVE`` takes the victim toward the way it did not leave unless the entry has held something else since, that the walk limit pulses exactly at the ``MAX_WALK``-th swap of the entry's walk, that a marked entry is picked only while no unmarked entry is occupied and no ``MOVE`` is prepared, that every pick goes to the tenant charged with the picked entry and passes over a tenant with an entry to walk no more than 15 times, and that no ``MOVE`` is offered more than three cycles after the stash last held an entry.

Track and stash
---------------

``pac_ct_stash`` holds the 32 stash entries in flops with their charge counts and searches them for the op at CT0. ``pac_ct_track`` does the rest of the op's work in three stages: it precomputes every term at CT0, decides at CT1 from its view (the two row images and the stash after the commit of the op one ahead), and registers the commit at CC0. The decision is split over ``pac_ct_track_view`` (the view), ``pac_ct_track_decide`` (outcome, images, counts and events) and ``pac_ct_track_tcp`` (next state of every present state in both directions). ``pac_ct_age`` gives the expiry and flush state of one entry and is used 9 times in the track and 33 times in the stash. Results wait in ``pac_ct_result_queue``, 16 entries of flops.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - CT0
     - Apply the commit of this cycle (the op two ahead) to the row images. Compare the op's key with the 8 slots, the 32 stash entries, the key of the op at CT1 and the victim of a ``MOVE`` at CT1. Expiry and flush state of every slot, stash entry and that victim, and of a fresh entry of the op at CT1 in each state. Next-state table and the tenant's limit
   * - CT1
     - Select the view from the commit of the op at CC0 and the CT0 terms. Decide, reserve the count, the stash entry and its charge
   * - CC0
     - Registered row images, stash write, counts, result, reply, move outcome, events and scan done

Of the state that ops change, the op at CT1 reads only the CC0 registers of the op one ahead, the counts and the stash flops. Every commit carries a source for each entry it writes (``pac_ct_source_e``): kept as read, fresh (the op's own key, stamp and epoch), moved (a ``MOVE`` placing its stash entry in a slot, or its victim in the stash) or empty. The op one behind uses the source to pick a precomputed term for each entry, so no key is compared and no stamp is subtracted in the loop. A kept slot of a rewritten row needs no new term, because the op one behind read the same row image at CT0.

Notes:

- At CT1 the stash flops already hold what the op searched at CT0 (the stash writes the commit of the op two ahead at the end of CT0). The track therefore reads the flops at CT1 instead of a registered copy, and only the write of the op at CC0 is applied in the view.
- The stash compares the write being committed beside its 32 stored entries, and each entry then takes the write's result where it is written. The search does not wait for the merge.
- Counts are registered at the end of CT1, one cycle before the commit they belong to, so ``track_regs_count`` leads the table by one cycle. The stash charges follow the stash writes one op later, and the decision adds the charge change of the op at CC0.
- Events sit at the index of the place they came from for every op kind. A create or move makes at most one event, at a slot index 0 to 7 or at 8 for the stash.
- A create that reuses a dead stash entry keeps the entry's charge, because the cap applies only to new stash entries.
- A key or ``INSERT`` that changes neither state nor stamp writes nothing.
- A ``DELETE`` that removes a live connection replies with its last state and direction. A ``MOVE`` that finds its connection dead removes it and reports ``MovePlaced``.
- The loop at CT1 runs from the CC0 registers through the view select, the free-slot and free-stash priority, the decision and the image select back to the CC0 registers, with the count compare and update beside it. The stash search fans the CT0 key out to 33 comparators of 300 bits in V6, beside 10 in the track, driven by the table's CT0 register. Synthesized alone in V6 at the slow corner, with the port budgets of ``syn/pac_unit.sdc``, the track (59,500 cells) and the stash (59,600 cells) meet 2222 ps by the synthesis estimate, and the latest path of each runs from the CT0 op to an expiry term, not through the loop. Neither unit has been placed and routed.

The track checker recomputes the view at CT1 from the rows, the stash flops and the commit of the op ahead with whole-key compares and direct aging, and checks the precomputed match, expiry and flush terms against it. It also checks at most one entry per key in the view, that kept slots of a rewritten row equal what the op read, that each tenant's count changes by exactly the entries of that tenant the commit adds and removes, with no wrap, that a count rises only below the limit, that no tenant passes two charged stash entries with the change of the op ahead included, that a ``MOVE`` writes only its own key into the rows it carries, the result port handshake and that the result queue never overflows. The stash checker checks each charge against the entries charged to the tenant, the use against the occupied entries, at most one entry per key, and that the registered match equals a compare with the flops at CT1.

Registers and counters
----------------------

``pac_ct_regs`` is the AXI4-Lite slave. It takes one write and one read at a time, and a write's address and data are held until both have arrived. Every address is decoded into a register name and an index when it is taken, so the later stages never look at the address bits again.

.. list-table::
   :header-rows: 1

   * - Stage
     - Write
     - Read
   * - Handshake
     - Decode the address, hold address, data and strobe
     - Decode the address
   * - 1
     - Strobe, access and field rules. The scan rule sum ``SCAN_GAP + 4 * MAINT_GAP + 32`` with the written value in place
     - Register mux, or the counter select in ``pac_ct_counters``
   * - 2
     - Scan rule compare and the rules on live state (``CLEAR_BUSY``, ``PENDING``, ``ENABLE``, ``FLUSH_PENDING``, counts). Commit and ``bvalid`` rise at the same edge
     - Response register

A write response therefore comes three cycles after the later of the address and data handshakes, and the new value is in its register from the first cycle of the response. A read response comes three cycles after its address handshake, for registers and counters alike.

Notes:

- The scan rule is compared as ``sum << log2(ROWS_PER_WAY)`` against ``TICK_CYCLES << 14``, 39 bits wide. ``ROWS_PER_WAY`` must be a power of two, which the checker asserts at elaboration.
- The mailbox request is driven straight from the key and command registers. A write to any of them is refused while ``PENDING`` is 1, so the request cannot change before ingress takes it. ``PENDING`` rises with the accepted ``MBOX_COMMAND`` write and falls on ``track_regs_mailbox_done_cc0``, which also loads ``STATUS``, ``REPLY`` and ``STATE``.
- The ``HASH_KEY`` rule reads the OR of the 16 counts one cycle old, to keep a 272-input OR off the commit path. Counts lead the mailbox reply by one cycle, so an ``INSERT`` is always seen. A key still in flight after ``ENABLE`` falls can raise a count after the check, and software must let the pipeline drain before it writes a secret key.
- ``pac_ct_counters`` registers its input pulses and then counts, so a counter moves two cycles after its pulse. It holds 96 result counters and 5 global ones, each 32 bits with its own incrementer.
- Synthesized alone at the slow corner with the unit constraints, ``pac_ct_regs`` with its counters is 16,209 cells (4,374 registers) in V4 and 18,377 cells (4,950 registers) in V6. By the synthesis estimate it meets 450 MHz with 420 ps to spare in V4 and 354 ps in V6, the longest paths being the counter increments.

The register checker follows the bus on its own: it keeps shadows of ``CTRL``, ``TICK_CYCLES``, ``SCAN_GAP``, ``MAINT_GAP``, ``MAX_WALK``, every ``TIMEOUT``, ``LIMIT`` and secret key word, updated only by writes answered OKAY, and compares the outputs with them. It asserts the value rules and the scan rule as invariants, that no write with a partial strobe or to a read-only or unused address is answered OKAY, that every read of an unused address is refused with 0, that ``PENDING`` rises only with an accepted command and falls only with a reply, the request handshake, the ``INSERT`` state and ``FLUSH`` rules, and the AXI4-Lite rules (one write and one read outstanding, valid held until ready, responses stable). The counter checker checks that every counter moves by exactly its pulses and that the read port returns the selected counter.

Ingress and hashes
------------------

``pac_ct_ingress`` takes keys through a ``pac_skid_buffer`` and turns every key and mailbox command into an op in four stages. Both share the canonical-key logic and the two ``pac_ct_hash`` instances, one per way. Keys leave through a key op queue of 8 entries, mailbox ops through a one-entry register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - CI0
     - Slice head, canonical key and ``from_hi``, TCP class. A mailbox op, built at its handshake, goes ahead of the key
   * - CI1
     - Op register, hash input. AND terms and one XOR tree per group of 16 key bits
   * - CI2
     - Group sums registered in the hash, XOR of the groups
   * - CI3
     - Hashes registered, rows are the low ``log2(ROWS_PER_WAY)`` bits. A key goes to the scheduler through the queue, a mailbox op into its register

A key taken on the port in cycle t is in the slice in t + 1 and at the scheduler's input in t + 4 when the ingress is empty, because the queue falls through when it holds nothing.

Notes:

- ``key_tready`` is the slice's registered ready ANDed with ``ENABLE`` and the inverse of ``CLEAR_BUSY``, both of them register outputs. A key is therefore refused in the very cycle ``ENABLE`` falls. Keys already in the slice or past it still issue.
- A key leaves the slice only when the queue has room for it and for every op in CI1 to CI3. One counter holds that sum, so the admission is a compare of a register and the slice's pop has the whole cycle for its fan-out to 650 flops in V6. Mailbox ops are counted too, although they never enter the queue, so the rule needs no op kind and costs at most one cycle per command. With 8 entries a key enters every cycle while the scheduler takes one per cycle, and the queue rides out a few maintenance slots before the slice fills.
- A mailbox command is canonicalized by its own comparator at its handshake and enters CI1 in the next cycle, ahead of the slice head. A steady key stream would otherwise hold it off for as long as it lasts, and with one shared comparator the select would sit in front of it. Only one command is ever pending, so the op register is always free when it reaches CI3.
- The secret keys are read at CI1 straight from the register block. They change only while the tracker is disabled and holds no connection.
- Both valids to the scheduler and the valid of each hash are ANDed with the synchronized reset, as the slice's ready is. They are then low from the first clock edge in reset even where a simulation starts the registers at random values, before the first reset edge has cleared them. The aging unit gates ``event_tvalid`` and its scan request the same way.
- In the hash, 16 key bits per group gives 7 groups in V4 and 19 in V6, which leaves the two XOR trees of V6 near equal depth. The last 21 bits of each secret key are never read. Each instance holds ``32 * CkeyWidth`` AND terms and the same number of XOR inputs (3,456 in V4, 9,600 in V6). The cuckoo engine has two more instances.
- Synthesized alone at the slow corner with the unit constraints, ``pac_ct_ingress`` with its two hashes is 12,878 cells (2,416 registers) in V4 at 8192 rows per way and 30,745 cells (5,550 registers) in V6 at 4096. One ``pac_ct_hash`` is 6,288 cells in V4 and 17,135 in V6. By the synthesis estimate all of them meet 450 MHz, and the V6 ingress also meets a period of 1900 ps. Its longest path runs from the slice head through the endpoint compare and the lo and hi select into CI1.

The ingress checker rebuilds every key's op from ``key_tdata`` at its handshake with its own canonical-key and class code and keeps it in a shadow queue. Each op must reach CI3 and the scheduler in that order and with those fields, and its rows must equal a bit-serial Toeplitz hash of its key under the secret of its CI1 cycle. It also checks ``key_tready`` low in reset, no key taken while disabled or clearing, the hold rule on all four handshakes, the queue against overflow and underflow, the admission room, one op entering CI1 per cycle, the four-cycle idle latency, and every mailbox op against its command. The hash checker compares every output with the bit-serial hash of the input two cycles before.

Aging and events
----------------

``pac_ct_aging`` holds the tick, the scanner, the flush epochs and the event path. The tick and the scanner are small counters. The event path is a staging queue of 32 events, which takes all events of one commit in a cycle, and an event queue of 16 in front of the port.

Notes:

- The register block pulses ``regs_tick_restart`` in the first cycle of a new ``TICK_CYCLES``, also for a write of the value already held. The prescaler restarts at 0 in that cycle, and the tick does not step in it.
- A ``SCAN`` is requested in every cycle in which the tracker is enabled, the clear is done and at least ``SCAN_GAP`` cycles have passed since the last ``SCAN`` issued. The request is withdrawn if ``ENABLE`` falls or ``SCAN_GAP`` is raised while it waits, so no ``SCAN`` ever issues closer than the gap in force. The row advances only when a ``SCAN`` issues, so a pass resumes where it stopped.
- ``aging_regs_pass_done``, ``aging_regs_event_sent`` and ``aging_regs_event_dropped`` are registered, one cycle after the commit or port transfer they count.
- Synthesized alone in the same way, ``pac_ct_aging`` is 28,308 cells (5,674 registers) in V4 and 76,835 cells (14,889 registers) in V6, nearly all of it the 48 event entries and their selects. It meets 450 MHz by the synthesis estimate, and 1900 ps in V6. Its longest path runs from the event valid mask through the lane select into the staging entries.

A flush is done when a pass that began after it has committed its last row. Scans commit seven cycles after issue, so with a short ``SCAN_GAP`` the last row of one pass can still be in flight when row 0 of the next issues. A flag marks that last row from its issue to its commit, and each tenant's flush goes through these states:

.. list-table::
   :header-rows: 1

   * - State
     - ``FLUSH_PENDING``
     - Leaves
   * - Idle
     - 0
     - To Wait on a ``FLUSH`` of the tenant
   * - Wait
     - 1
     - When row 0 issues, to Behind if the last row of the old pass is still in flight, otherwise to Armed
   * - Behind
     - 1
     - To Armed at the commit of the last row
   * - Armed
     - 1
     - To Idle at the commit of the last row

The staging queue is 16 lanes of two entries. Event j of a commit goes to position ``write + j`` and position p lives in lane ``p mod 16``, so each lane takes at most one event per cycle and chooses it with one 9-way select from a 4-bit add and compare. The staging moves its oldest event into the event queue in every cycle in which it holds one. The event is dropped when the queue holds 16 events and none leaves on the port in that cycle. ``aging_sched_staging_free`` is registered and counts the commit of a cycle from the next cycle. ``event_tdata`` is driven from the queue entries through a 16-way read select, not straight from a flop.

The aging checker counts the enabled cycles between ticks and requires each tick exactly ``TICK_CYCLES`` of them after the last tick or restart. It checks the scan spacing and that a ``SCAN`` is requested as soon as the gap allows, each ``SCAN`` op against its expected row, the pass pulse, the epochs, and ``FLUSH_PENDING`` against a model that numbers passes as they begin and clears a flush at the end of the first pass numbered after it. Shadow copies of the staging and event queues check that no commit overflows the staging, that events leave the staging and the port in commit and index order, that an event is dropped only at 16 waiting with none leaving, and that every staged event is either sent, dropped or still held.

Layout
------

``make pnr`` lays the tracker out unit by unit, its eight units in V4 and V6, from the same ``syn/config.mk``, unit constraints and checks as the engine (the engine's design notes, section Layout). The tracker synthesizes to 210,779 cells at full size in V4, far past what one layout run takes comfortably. The units with a ``ROWS_PER_WAY`` parameter (ingress, table, cuckoo engine, aging and register block) are laid out at 1024 rows per way, the smallest size the specification allows, at which the top-level tests run; the scheduler, stash and track unit have no size parameter and are laid out at full size. At 1024 rows per way the table's banks are 256 rows deep, so V4 has 24 and V6 48 ``fakeram7_256x256`` macros.

The stash, track and cuckoo units take whole stash entries and rows on their ports, 4,300 to 21,300 port bits, so in V6 their dies are sized by the pins (pins on M4 to M7 at every track). The table captures rows from its ports into the write queues and the other units capture whole entries, and with hold repair aimed 20 ps above zero they ended between -1.7 and +4.9 ps at BC (``make pnr`` with that aim), so the table, stash, track and cuckoo units aim 60 ps above zero. Hold buffers are then most of the table: 108,349 of its 212,877 cells in V4 and 259,623 of 515,690 in V6.

=====================  =======  =========  ========  =======  ========  =======  ========  ===  ===========
Unit                   Cells    Area um2   WC setup  WC hold  BC setup  BC hold  Unrouted  DRC  Equivalence
=====================  =======  =========  ========  =======  ========  =======  ========  ===  ===========
V4 pac_ct_ingress      17,565      2,139     255.7     55.9     748.8     18.3         0    0  proved
V4 pac_ct_sched         2,958        320     361.9     39.1     610.0     19.4         0    0  proved
V4 pac_ct_table       212,877     89,881     440.6     67.2     981.1     38.8         0    0  proved
V4 pac_ct_stash        53,383      5,613     122.0    139.3     833.4     56.6         0    0  proved
V4 pac_ct_track        62,994      6,910      31.7    146.1     688.4     39.7         0    0  proved
V4 pac_ct_cuckoo       20,239      2,188      88.3    131.2     473.7     58.3         0    0  proved
V4 pac_ct_aging        43,014      5,357     322.7     57.9     582.2     19.7         0    0  proved
V4 pac_ct_regs         25,007      3,707     532.7     54.6     704.2     16.7         0    0  proved
V6 pac_ct_ingress      43,420      5,272     365.0     71.5     648.3     16.8         0    0  proved
V6 pac_ct_sched         5,297        561     412.7     49.8     636.5     19.5         0    0  proved
V6 pac_ct_table       515,690    189,343     263.9     73.1     851.9     33.0         0    0  proved
V6 pac_ct_stash       123,431     12,811     134.1    109.8     833.1     38.0         0    0  proved
V6 pac_ct_track       131,844     14,308      49.8    128.4     514.3     54.4         0    0  proved
V6 pac_ct_cuckoo       43,382      4,553      81.5    129.8     466.9     56.1         0    0  proved
V6 pac_ct_aging       114,679     14,160     202.2     54.5     581.5     18.6         0    0  proved
V6 pac_ct_regs         28,491      4,174     496.3     73.1     665.2     16.8         0    0  proved
=====================  =======  =========  ========  =======  ========  =======  ========  ===  ===========

Slacks are in picoseconds after extraction of the routed wires, all from ``make pnr``; cells and area count the port, clock and hold buffers, and the area includes the table's macros.

The reduced V4 ``pac_ct_top`` netlist from synthesis (``ROWS_PER_WAY`` 1024) runs the top-level test ``smoke`` (seed 107) with the platform's cell models, every register starting unknown, and its scoreboard and reference model check every result. A bound checker requires every handshake output to be known on every cycle after reset release. The test passed, with 817 checks over 131 results, and 1,200 cycles after reset were checked (``make pnr``). A test that watches signals inside the block (``victim_slots``) fails at once in that build.

Not run: the table at full size (8192 rows per way in V4, 112 macros, 4096 in V6) and ``pac_ct_top`` whole were not laid out; the routed netlists were proved equal to the RTL but not simulated; the gate-level test ran on the V4 synthesis netlist only.
