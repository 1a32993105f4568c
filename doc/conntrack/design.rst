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

The bound checker keeps a shadow queue per way and a model of every row's last committed image. It checks queue order, occupancy, no push into a full queue, no read and write of one bank in one cycle, the drain rule, the queue pick against the newest shadow entry, each op leaving unchanged exactly ``TableDepth`` cycles after it entered with the rows as every commit up to the cycle before left them, and the clear bound.
