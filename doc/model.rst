Potomac-ACL protocol models
===========================

The update protocol is model-checked with two Murphi models, run by Rumur. The first follows the protocol message by message. The second follows the pass pipeline and the update stream cycle by cycle. ``make model`` installs Rumur from the distribution if it is missing, builds and runs both models and deliberately broken variants that must fail, and fails itself on any error, on a run longer than 300 s and on a log without "No error found". It is not part of CI.

Message-level model
-------------------

The message-level model (``model/update_protocol.m``) has one tenant, two keys, three bucket rows, index entries for two epochs and a stream of up to four commands. A key reads the index of the active epoch once and then its chain one row at a time. Software replaces a chain of one or two rows by writing new rows, one ``INDEX_WRITE`` and a ``FENCE``, or fills the inactive epoch and sends ``EPOCH_FLIP``. Each chain carries a stamp, and a key must only read rows with the stamp of its index entry.

It checks that no key in flight reaches a freed row, that no key reads a row of another stamp, that software and the engine agree on the active epoch, and that every fence and flip completes and software always gets back to work. It has no clock, no scheduler and no second tenant. A run explores 629,938 states in about 12 s.

Pass pipeline model
-------------------

The pass pipeline model (``model/pipeline.m``) has two tenants, two keys, three bucket rows (row ids and stamps are scalarsets), chains of one or two rows and an update stream of four commands. Each clock rule is one cycle, and software acts between cycles. We kept the stage order and the distances that decide which slot sees which write, and folded stages that only delay a pass:

.. list-table::
   :header-rows: 1

   * - Model stage
     - Design stages
     - Work in the model
   * - SC
     - SC0
     - One grant per cycle, in-flight counts, fence and flip taken
   * - KS
     - SC1, KS0, KS1
     - First pass samples the active epoch of its tenant
   * - IX
     - IX0
     - First pass reads the index entry, ``INDEX_WRITE`` takes effect
   * - IX1
     - IX1
     - None
   * - BK
     - BK0
     - Pass reads its row, ``ROW_WRITE`` takes effect
   * - RB
     - BK1 to RB0
     - Key done, or appended to its tenant's ready list

The recirculation loop is therefore 6 cycles instead of 13. The model holds these tables:

- Per tenant, the wait list and the ready list in order, the credit and the weight (1 for tenant 0, 2 for tenant 1), and the round robin pointer.
- The update gap, fixed at 2. A pending update slot is granted ahead of any pass as soon as the gap allows.
- Per tenant, the in-flight counts of both fence generations, the generation, the fence and flip pending bits, ``FENCE_DONE`` and ``FLIP_DONE``, the active epoch and the index entry of each epoch.
- The bucket rows with their contents (a stamp) and, for software, their owner.

The only stalls and bypasses are those of the specification. Within a tenant a next pass goes before a new key, a ready list append or an admission is seen in the next cycle, a tenant whose flip is pending gets no first passes, and a second ``FENCE`` for a tenant with one pending waits and holds the stream. ``FENCE`` and ``EPOCH_FLIP`` are taken by the scheduler when they reach the head of the stream, which can be in the cycle the slot of the command ahead of them is granted. A first pass granted in the cycle a fence or flip is taken belongs before it.

Software follows the software contract of the interface specification (section "Software contract"). Tenant 0 starts with a one-row chain and can swap in a chain of one or two rows and fence, fill the inactive epoch and flip, rewrite its one-row chain in place, and send a fence of its own. Tenant 1 starts with no valid index entry and only swaps chains. Rows are released when ``DONE_COUNT`` includes the fence or flip, and the old epoch set is then invalidated.

The model checks:

- Ownership. No key has a released row or a row of another tenant still to read, and no key reads one at BK.
- Data. Every row a key reads carries the stamp of the index entry its first pass read, and no ``ROW_WRITE`` reaches BK while a key whose first pass came before it still has to read that row. A key of a one-row chain has no row left to read after its first pass, so the in-place rewrite of such a row is allowed by the same check. A first pass reads the index of the epoch that is still active.
- Order. Every key is in exactly one list or pipeline stage, in-flight counts equal the keys they stand for, a fence completes only after every earlier first pass of its tenant has finished, and a flip only with no key of its tenant in the pipeline. Commands leave the stream in order.
- Service. A tenant with a pass ready is granted within S + N - 1 + U cycles (N tenants, S the weights of the others, U the update slots in between), as in the interface specification (section "Pass scheduling").
- Deadlock. Every state has a successor that changes it, and from every state the engine can drain to no key, no command and nothing pending.

Runs
----

The pipeline model runs in three settings. The two-key run checks everything. The three-key run checks safety only, because the drain property would add more than two minutes. The third run puts the first pass of the fence cycle after the fence, to test whether the same-cycle rule is needed. Times are from two runs on 8 cores shared with other jobs and do not include the 15 s or so it takes to compile each verifier. A full ``make model`` took 5 to 7 minutes.

.. list-table::
   :header-rows: 1

   * - Run
     - Setting
     - Outcome
     - States
     - Time
   * - ``protocol``
     - as written
     - no error
     - 629,938
     - 11 to 12 s
   * - ``pipeline``
     - as written
     - no error
     - 1,194,208
     - 61 to 82 s
   * - ``pipeline_three_keys``
     - ``KEYS`` 3, drain not checked
     - no error
     - 3,125,216
     - 59 to 105 s
   * - ``pipeline_pass_after_fence``
     - ``PASS_AFTER_FENCE``
     - no error
     - 1,143,236
     - 71 to 74 s
   * - ``protocol_poll_pending``
     - ``POLL_PENDING``
     - counterexample, as required
     - 85
     - 0 s
   * - ``pipeline_fence_early``
     - ``FENCE_EARLY``
     - counterexample, as required
     - 4,234
     - 0 s
   * - ``pipeline_count_lag``
     - ``COUNT_LAG``
     - counterexample, as required
     - under 200
     - 0 s
   * - ``pipeline_inplace_chained``
     - ``INPLACE_CHAINED``
     - counterexample, as required
     - 275,861
     - 11 s
   * - ``pipeline_poll_pending``
     - ``POLL_PENDING``
     - counterexample, as required
     - 44
     - 0 s

The broken variants run on one thread, which keeps their counterexamples short and makes the same property fail on every run.

What the pipeline model leaves out
----------------------------------

We cut the model to run in minutes. It leaves out:

- The spill table. It is written and sampled only at IX, so a key cannot see it at two points in slot order, and its write slot behaves like an in-place ``ROW_WRITE`` for the scheduler. With the spill the state space grew about four times.
- ``SLOT_WRITE``, which the model treats as a ``ROW_WRITE``, and ``SPILL_WRITE``.
- Key selection, several index entries per tenant and epoch, chains shared by several entries, and rows shared by sub-tables.
- Results and their values, the ``DISABLED`` and ``ERROR`` outcomes, the chain bounds check, the reorder buffers and the result port. A key is done at RB.
- Admission, budgets and ``key_xoff``. Keys arrive one per cycle whenever one is idle.
- Command checks and dropped commands, register writes other than the epoch set invalidation after a flip, and reset.
- Chains of three or four rows, more than three rows, weights other than 1 and 2, and gaps other than 2.
- Flips of tenant 1, and a second flip while one is pending (contract software cannot send one, because the inactive set cannot be written while a flip is pending).
- In-place rewrites and fences of their own from tenant 1, and those from tenant 0 while commands are still queued.
- The 16-bit width of the done counts. Software and engine counts move back to zero whenever nothing is outstanding.

With two keys the bound for tenant 0 is never reached, because tenant 1 needs two keys ready in a row for it. The three-key run reaches it for both tenants.

Findings and decisions
----------------------

- Software must compare ``DONE_COUNT`` with the fences and flips it sent. A pending bit reads 0 while the command is still in the stream, and both models fail when software polls it.
- A ``FENCE`` must not be taken while a command ahead of it in the stream waits for its slot. Taking it in the very cycle that slot is granted is safe, and the model does so.
- With fences taken in stream order, a first pass granted in the cycle a fence is taken is safe on either side of the fence (``pipeline_pass_after_fence``). We keep it before the fence, as the specification says, because the grant then never depends on the fence being taken.
- A fence or flip must count a first pass as in flight from the cycle it is granted. Counters that are updated a cycle after the grant must therefore also look at the previous cycle's first pass, and a command taken in the cycle of a first pass of its tenant must not complete in that cycle.
- ``DONE_COUNT`` can include a fence before its ``INDEX_WRITE`` has reached the index, because both can complete in the cycle the slot is granted. Rows can still be reused at once, because every later pass and slot follows that ``INDEX_WRITE`` through the pipeline.
- A key samples its epoch at KS, two stages before it reads the index. This is safe only because a flip waits for keys counted from their grant.
- Next passes of a tenant continue while its flip is pending, and the flip waits for them. Stopping them too would deadlock.
- The in-place rewrite is safe only for rows that no chain of two or more rows reaches. A chained key can otherwise read one row before the rewrite and the next after it.
- A second ``FENCE`` that waits for a pending one holds the stream of every tenant, but only until the keys of its tenant drain, and no deadlock was found.
- The spill table must be read in a single cycle at IX0 for a first pass, and later stages must use the copy that travels with the key.

Counterexamples and directed tests
----------------------------------

Each counterexample comes from a variant that breaks one rule, so the directed test checks that the design keeps that rule. All use ``UPDATE_GAP`` 2 and a tenant with a one-row chain at row A.

.. list-table::
   :header-rows: 1
   :widths: 14 30 24 20 12

   * - Variant
     - Stimulus
     - Expected
     - Seen in the variant
     - Test
   * - ``FENCE_EARLY``
     - Send ``ROW_WRITE`` B, ``INDEX_WRITE`` to B and ``FENCE`` back to back, and admit a key of the tenant so that its first pass is granted in the gap cycle between the two slots.
     - The key reads row A. ``FENCE_PENDING`` is set no earlier than the ``INDEX_WRITE`` slot, and ``FENCE_DONE`` increments only after the key is done.
     - The fence was taken and completed in the ``ROW_WRITE`` cycle, and row A was released while the key still had to read it.
     - ``top_fence_after_gap_pass_v4_s85``
   * - ``COUNT_LAG``
     - As for ``FENCE_EARLY``. The fence is taken in the cycle the ``INDEX_WRITE`` slot is granted, one cycle after the key's first pass.
     - As for ``FENCE_EARLY``.
     - The fence completed in the cycle it was taken, before the key's first pass was counted.
     - ``top_fence_after_gap_pass_v4_s85``
   * - ``INPLACE_CHAINED``
     - Swap in a two-row chain B, C and fence. Admit a key whose first pass reads the new entry and misses in B, and rewrite C while the key is between its passes.
     - Software never does this. The scoreboard flags the key when the rewrite moves a rule between B and C, because the result then matches neither rule set.
     - The ``ROW_WRITE`` of C reached BK before the key's second pass.
     - ``top_scoreboard_catches_mixture_v4_s86``
   * - ``POLL_PENDING`` (pipeline)
     - Send ``ROW_WRITE`` B, ``ROW_WRITE`` C, ``INDEX_WRITE`` to B, C in the inactive epoch and ``EPOCH_FLIP``, and read ``STATUS`` and ``DONE_COUNT`` at once.
     - ``FLIP_PENDING`` reads 0 and ``FLIP_DONE`` is unchanged until the flip has completed.
     - Software took the pending bit of 0 as done and released row A with the flip still in the stream.
     - ``tb_regs``, ``tb_pass_sched``, ``top_fence_flip_rules_v4_s84``
   * - ``POLL_PENDING`` (message level)
     - With a key in flight on row A, send ``ROW_WRITE`` B, ``INDEX_WRITE`` to B and ``FENCE``, and read ``STATUS`` and ``DONE_COUNT`` at once.
     - ``FENCE_PENDING`` reads 0 and ``FENCE_DONE`` is unchanged until the key is done.
     - Software released row A before the fence was taken, and the key reached it.
     - ``tb_regs``, ``tb_pass_sched``, ``top_fence_flip_rules_v4_s84``
