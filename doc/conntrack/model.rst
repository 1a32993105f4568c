Connection tracker pipeline model
=================================

The op pipeline of the tracker is model-checked with one Murphi model (``model/conntrack_pipeline.m``), run by Rumur. It follows the ops cycle by cycle from issue to commit, with the two ways and their write queues, the stash flops, the tenant count, the cuckoo walk and the scanner, and compares every op with a serial copy of the table. ``make model`` builds and runs it in four sizes and six deliberately broken variants beside the engine's models. It is not part of CI.

The model
---------

Each clock rule is one cycle, and it issues at most one op. The stages that only carry an op are folded, so that the model has four stages after the one that issues and reads:

.. list-table::
   :header-rows: 1

   * - Model stage
     - Design stages
     - Work in the model
   * - CR0
     - CS0, CR0
     - Issue with the aging epochs of the cycle, bank read in each way, write queue compare (newest queued image of the row), commit snoop
   * - CR1
     - CR1, CR2, CM0
     - Commit snoop
   * - CT0
     - CT0
     - Commit snoop, stash and count read from the flops with the commit of the cycle merged in
   * - CT1
     - CT1
     - Outcome of the op at CC0 taken directly (row images, stash write, count change), then the decision
   * - CC0
     - CC0
     - Row writes pushed into the write queues, stash entry and count written, all at the end of the cycle

Folding CS0 into CR0 moves every op by the same cycle. In the design CR1, CR2 and CM0 do nothing but take the commit snoop, because the queued image is carried from CR0, so an op sees the same thing in any of them. We keep one of them so that a queued write can still drain between an op's bank read and its merge. An op therefore commits 4 cycles after issue instead of 7, and ops d cycles apart in the model are this far apart in the design:

.. list-table::
   :header-rows: 1

   * - Model distance
     - Design distance
     - Where the younger op sees the older commit
   * - 1
     - 1
     - CT1, from the op at CC0
   * - 2
     - 2
     - CT0 snoop and stash merge
   * - 3
     - 3 to 5
     - Snoop in CR1 to CM0
   * - 4
     - 6
     - Snoop at CR0
   * - 5 or more
     - 7 or more
     - Write queue compare at CR0, or the bank

A way has one bank per row, so with one row per way every op reads the bank of every queued write and a queue drains only in a cycle that issues nothing. The scheduler issues only when each queue has room for one row write of every op in flight and of the new one. The queue is one entry deeper than the ops the scheduler may have in flight, which is the smallest depth at which ops issue back to back, and it fills when that many row writes commit without a free cycle.

The model holds:

- The banks of both ways, the write queues as lists of whole row images, the stash entries and the tenant count.
- Ops in flight with their row images, stash view, count view, aging epochs from the issue cycle and, after CT1, their outcome and writes.
- A per-key aging epoch. Every entry stores the epoch of its key at its create, and an entry is dead for an op when that differs from the epoch the op took at issue. A connection expires in a rule of its own, between cycles.
- The cuckoo walk (idle, ready with stash entry and key, or one ``MOVE`` in flight) and the scan pointer.
- The serial reference table with its own stash and count.

Ops are key ops with the create bit clear or set, mailbox ``DELETE``, ``MOVE`` and ``SCAN``. A hit advances the connection's state by one up to the last state, so two hits in a row give a different state than one, and a hit at the last state writes nothing. The decision of every op kind is one procedure, which the pipeline runs at CT1 on its forwarded view and the reference runs at CC0 on the serial table with the op's issue epochs. Commits are in issue order, so this is the table updated at issue in issue order.

A walk starts from what the stash flops hold. Its first victim way and the victim slot of every ``MOVE`` are left free, which covers the engine's rotation, and later moves of a walk alternate the way. A ``SCAN`` with pointer p reads row p mod ``ROWS`` of both ways and stash entry p mod ``STASH``, and a pass is as many scans as the larger of the two.

Properties
----------

- At most one entry per key. Over every row as its last commit left it (the newest queued image, else the bank) and the stash, no key has two entries, live or dead.
- No lost connection. Every key the reference holds anywhere is in its own row of one way or in the stash of the committed table.
- No lost or reordered state update. At CC0 every op's status, state, number of removals and swap victim equal what the reference decides for it.
- The tenant count equals the entries of the committed table.
- A dead entry is removed within one scan pass. An entry that is dead for the first scan of a pass, and still there after it, is gone when the last scan of the pass commits.
- The pipeline, the write queues and the walk drain. From every state, a state with no op in flight, both queues empty and no walk is reachable. Rumur also checks that every state has a successor.

Sizes and what the model leaves out
-----------------------------------

A run with everything at its smallest size did not finish in five minutes, so each run takes one part. Every run has two ways, one tenant and a walk of at most ``MAX_WALK`` moves.

.. list-table::
   :header-rows: 1

   * - Run
     - Rows per way, slots, stash, keys
     - Other limits
   * - ``conntrack``
     - 1, 1, 1, 2
     - Limit 1, 3 states, queue of 5, 4 ops in flight, drain checked
   * - ``conntrack_shared_row``
     - 1, 2, 1, 2
     - Limit 2, 3 states, queue of 4, 3 ops in flight
   * - ``conntrack_stash``
     - 1, 1, 1, 3
     - Limit 3, 1 state, no key ops with the create bit clear, walks of 1 move, queue of 3, 2 ops in flight
   * - ``conntrack_two_rows``
     - 2, 1, 1, 3
     - Limit 3, 1 state, no key ops with the create bit clear, no ``DELETE``, walks of 2 moves, queue of 3, 2 ops in flight, starts with one key in the stash and its walk ready

In ``conntrack_two_rows`` every key has row 0 of way 0 and row 1 of way 1, so that a connection can move between a scanned and an unscanned row. The ``MOVE`` key check needs a fourth key and keys with different rows, which is the size ``ct_stashed_walk`` in ``model/model.mk`` (its first key has row 0 of way 1). Only the broken variant runs at that size, because the correct pipeline there had not finished after 10 million states in five minutes.

The model leaves out:

- All ops in flight at once, except in ``conntrack``. The other runs stop issue at 2 or 3 ops in flight, which keeps every pair of ops at every distance but not every longer chain of forwarding.
- More than one tenant, the stash charges and the charge cap. With one tenant every stash entry is charged to it, and the cap is the stash.
- The TCP table, directions, stamps and ticks. The state is a counter and expiry an event.
- ``FLUSH``. An expiry ages one key only.
- A connection expiring while its last expiry is still unresolved. A key expires only while its entry is committed and live, no dead entry of it is left and every op that took the earlier epoch has committed. This stands for the rule that a pass ends well before a stamp can wrap, and for timeouts much longer than the pipeline.
- A hit refreshing an entry's stamp. A dead entry stays dead until it is removed or reused.
- Results, the event port and queue, the result queue and the event staging room, which are compared only as counts.
- Mailbox ``INSERT``, ``LOOKUP`` and ``FLUSH``, the clear after reset, reset and register writes.
- The maintenance share, ``SCAN_GAP`` and ``MAINT_GAP``. Any op can issue in any cycle.
- The hashes (fixed row maps), four banks per way and more than two rows.
- The drain check in every run but ``conntrack``.

Runs
----

``make model`` runs the tracker's model after the engine's. A run that passes must end with "No error found", and each broken variant must fail with its named property. The broken variants run on one thread, so the search is breadth first and the counterexample is the shortest. The figures below are from runs limited to two cores, on a machine shared with other jobs, and the times do not include the 20 s or so it takes to build each verifier. The two larger runs have less than two minutes to spare under the 300 s limit, so a slower machine may need them cut further.

.. list-table::
   :header-rows: 1

   * - Run
     - Setting
     - Outcome
     - States
     - Time
   * - ``conntrack``
     - as above
     - no error
     - 1,311,388
     - 94 to 108 s
   * - ``conntrack_shared_row``
     - as above
     - no error
     - 6,016,848
     - 139 to 152 s
   * - ``conntrack_stash``
     - as above
     - no error
     - 5,758,510
     - 133 to 186 s
   * - ``conntrack_two_rows``
     - as above
     - no error
     - 6,839,864
     - 177 to 193 s
   * - ``conntrack_queue_at_merge``
     - ``conntrack``, ``QUEUE_AT_MERGE``
     - no lost or reordered state update
     - 95,512
     - 4 to 5 s
   * - ``conntrack_decide_unforwarded``
     - ``conntrack``, ``DECIDE_UNFORWARDED``
     - no lost or reordered state update
     - 7,765
     - 0 to 1 s
   * - ``conntrack_stash_unforwarded``
     - ``conntrack_stash``, ``STASH_UNFORWARDED``
     - no lost or reordered state update
     - 6,504
     - 0 to 1 s
   * - ``conntrack_move_unchecked``
     - ``ct_stashed_walk``, ``MOVE_UNCHECKED``
     - no lost connection
     - 191,197
     - 6 to 8 s
   * - ``conntrack_move_carries_dead``
     - ``conntrack_two_rows``, ``MOVE_CARRIES_DEAD``
     - a dead entry is removed within one scan pass
     - 973,962 to 1,357,500
     - 21 to 30 s
   * - ``conntrack_create_beside_dead``
     - two keys, one slot, limit 2, ``CREATE_BESIDE_DEAD``
     - at most one entry per key
     - 422,877
     - 16 to 18 s

The pipeline as designed passed every run, and we found no counterexample in it.

Broken variants
---------------

Each switch removes one rule of the design. The cases below are given in design cycles, with the op issued first at CS0 in cycle t, so that each becomes a top-level test of the rule.

.. list-table::
   :header-rows: 1
   :widths: 18 34 24 24

   * - Switch
     - Case
     - Expected
     - Seen in the variant
   * - ``QUEUE_AT_MERGE``: the queue is compared at the merge, not at the read
     - A create of connection A at t. A key of A that changes its state issues at t + 7, when the create commits, and reads its banks at t + 8. Nothing issues at t + 8, so the create's row write drains at the end of t + 9.
     - HIT with the next state
     - The key merged with the bank data of t + 8, found no queued write and returned MISS
   * - ``DECIDE_UNFORWARDED``: CT1 does not take the outcome of the op at CC0
     - A create of A at t and a key of A at t + 1
     - HIT with the next state
     - MISS, because the second key decided on images from before the create
   * - ``STASH_UNFORWARDED``: the stash and count views come from the flops only
     - Both rows of A full. Creates of A at t and t + 1. The first goes to stash entry 0.
     - NEW, then HIT
     - NEW twice. With a second free stash entry A would have two entries. With the limit at 1, creates of A and B one cycle apart both return NEW.
   * - ``MOVE_UNCHECKED``: a ``MOVE`` takes whatever its stash entry holds
     - K waits in stash entry 0, and its walk has hashed it (row 0 of each way). X has row 0 of way 0 and row 1 of way 1, both full. A ``DELETE`` of K, a create of X, which takes stash entry 0, and then the ``MOVE`` of K.
     - The ``MOVE`` is stale and X stays in the stash
     - X was written into row 0 of way 1, where its keys never look
   * - ``MOVE_CARRIES_DEAD``: a ``MOVE`` carries dead entries like live ones
     - Two rows per way. E in stash entry 0, W in way 0 row 0 and V in way 1 row 1, all with row 0 of way 0 and row 1 of way 1. V expires. The ``MOVE`` of E swaps with W, a ``SCAN`` of row 0 commits, the ``MOVE`` of W swaps with V, a new walk swaps V into way 0 row 0, and a ``SCAN`` of row 1 commits.
     - The ``MOVE`` of W removes V with its event and W takes V's slot
     - V was carried from row 1 into row 0 behind the scan and survived the pass
   * - ``CREATE_BESIDE_DEAD``: a create places its key beside its dead entry
     - A create of A, A expires, a create of A
     - NEW, reusing A's dead entry in place with a REPLACED event
     - A second entry of A in the free slot of way 1

The top-level testbench covers each case with a directed test:

- ``QUEUE_AT_MERGE`` is covered by ``ct_model_queue_at_merge``, which sweeps the idle cycles between the create and the second key of A from 0 to 12.
- ``DECIDE_UNFORWARDED`` is covered by ``ct_model_decide_unforwarded``, with the two keys of A taken in consecutive cycles.
- ``STASH_UNFORWARDED`` is covered by ``ct_model_stash_unforwarded``, which also sends creates of A and B one cycle apart with ``LIMIT`` at the count plus one.
- ``MOVE_UNCHECKED`` is covered by ``ct_model_move_unchecked``, in which X is created a few cycles after the mailbox ``DELETE`` of the walking K.
- ``MOVE_CARRIES_DEAD`` is covered by ``ct_model_move_carries_dead``, in which two connections expire in the full rows of a walking stash connection with a short ``SCAN_GAP``.
- ``CREATE_BESIDE_DEAD`` is covered by ``ct_model_create_beside_dead``, which checks the ``REPLACED`` event and then a single entry through two mailbox ``DELETE`` commands.

Decisions for the specification
-------------------------------

The architecture leaves these open. The model takes them as follows, and the specification should state them:

- Forwarding order for rows: the bank data, then the newest queued image of the row at the read, then the commit snooped in the read cycle (it is pushed after the queue compare), then each later snoop in cycle order. At CT1 the row images written by the op at CC0 replace all of them. Row images are replaced whole.
- Forwarding order for the stash and the count: the flops at CT0 with the commit of that cycle, then at CT1 the stash write and count change of the op at CC0.
- A queue head drains at the end of a cycle in which the op at CR0 does not read its bank, and the commit of a cycle is pushed after that cycle's drain. A commit never drains in its own cycle.
- Write queue room is counted per way, one entry for every op in flight from issue through its CC0 cycle, with no credit for a drain in the same cycle. A queue must be one entry deeper than the ops in flight for ops to issue back to back.
- A ``MOVE`` whose stash entry is empty or holds another key commits nothing, and the walk restarts from what the entry then holds.
- A ``MOVE`` whose stash entry is dead removes it with one event and does nothing else.
- A ``MOVE`` takes the lowest free slot of the way-0 row, then of the way-1 row. With both rows full it takes its victim: a dead victim is removed with one event and its slot takes the entry, and a live victim swaps with it. Dead entries in other slots of the two rows are left to the scanner, so a ``MOVE`` never removes more than one entry, even when both its rows have a dead slot.
- A move changes neither the state nor the aging of the entries it moves.
- A create that finds its key's dead entry reuses it in place: NEW, a fresh entry, one REPLACED event, no change of the count. A create never takes another key's dead slot.
- ``DELETE`` removes the key's entry, live or dead, without an event. It reports a hit only for a live entry.
- A lookup that hits and changes nothing writes nothing.
- An op's view of aging is that of its issue cycle. An entry that expires while older ops are in flight is live for them, and whatever they write of it keeps its stored epoch.
- A connection must not expire a second time while its dead entry is still in the table or an op that took the earlier epoch is in flight. The scan pass bound is what guarantees this, and the model assumes it.
- ``SCAN`` p covers row p mod ``ROWS_PER_WAY`` of both ways and stash entry p mod 32, judges each entry by its own issue epochs, and writes only rows that lost an entry.
