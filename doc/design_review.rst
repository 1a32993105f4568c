Design review
=============

The plan was reviewed before design work by reviewers who took no part in it and had only the requirements and the plan. Each row is a failing case they could show, with the fix now in the specification and the test or run that covers it. A second reading of the plan later added the cases in the second table.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A tenant flooding four-pass keys shares source 0 with three others. It sits at its limit, its head key stalls the source, and the others on that source get 25 to 30 percent of their pass share.
     - high
     - Per-tenant ``key_xoff`` lets senders hold an over-budget tenant's keys. The specification states that per-source order couples the tenants of one source. The fairness target is measured with the flooder alone on its source, and the shared-source case is measured and reported.
     - ``top_fairness_flood_alone_v4_s62``, ``top_fairness_flood_shared_v4_s63`` (misses, listed), ``top_xoff_honoured_v4_s65``
   * - Plain deficit round robin with weights of 255 lets a tenant holding 68 entries take 255 grants in a row while tenants with 4 entries run dry and lose their turn.
     - high
     - Interleaved rounds with one grant per tenant per turn, credit kept while a tenant's keys are in the pipeline, refill in the same cycle, default limit 24.
     - ``tb_pass_sched`` (shares with unequal load), ``top_interleaved_rounds_v4_s64``
   * - 32K rules fill every slot, and one sub-table per row cannot hold realistic layouts (16K sub-tables of about 2 rules need 14K rows of the 4,096).
     - high
     - The builder packs small sub-tables of a tenant into shared rows, keeps a free-row reserve and prints rows used, fill and rows left. Capacity is stated in rule slots.
     - ``builder_v4_s1``, ``builder_v6_s2`` (32K sets do not fit in 4,096 rows, listed)
   * - A global ``FENCE`` or an ``EPOCH_FLIP`` holds the update stream while a slow tenant drains, blocking every tenant's updates for thousands of cycles.
     - medium
     - ``FENCE`` names a tenant and uses per-tenant generation counts. Neither command holds the stream, and only a second pending command of the same kind for the same tenant waits.
     - ``tb_pass_sched`` (fence and flip checks), ``top_fence_flip_rules_v4_s84``
   * - The insert budget covered only one-row sub-tables. A four-row insert is 53 beats on a 128-bit port.
     - medium
     - 256-bit update port (a row is 7 beats with its header), ``UPDATE_GAP`` default 8, heavily replicated rules to the spill table, insert target measured on builder-placed inserts. Priority select within a row was rejected because a chained key could see a rule set that never existed.
     - ``top_insert_rate_v4_s81``, ``top_insert_rate_firewall_v4_s82``, ``top_hitless_saturated_v4_s83``
   * - Index regions may overlap, and a tenant at width 16 has no room for a second epoch.
     - high
     - Epoch sets carry a valid bit, and a valid region that overlaps any other valid set gets SLVERR. A hitless mask change needs a free region, and a disabled tenant may rewrite either set.
     - ``tb_regs``, ``top_register_errors_v4_s10``
   * - A 64-slot reorder buffer per source caps one-source throughput with chained keys at 0.967 to 0.970 passes per cycle.
     - medium
     - 128 reorder slots per source, since grown to 2,048 by the reorder-capacity change.
     - ``top_single_source_chains_v4_s67``
   * - 297.6 Mpps at 1.5 passes per key needs 0.992 passes per cycle, above the 0.97 target.
     - low
     - None to the targets. The specification states that at 0.97 line rate holds up to 1.467 passes per key and that update slots come from the same budget.
     - ``top_throughput_backlogged_v4_s61`` measures the passes per cycle

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Software reads a pending bit of 0 for a ``FENCE`` still queued behind an ``INDEX_WRITE`` and reuses a row that a chained key still reaches.
     - high
     - Per-tenant ``FENCE_DONE`` and ``FLIP_DONE`` counts in ``DONE_COUNT``. Software waits for the count to include its command.
     - ``tb_regs``, ``tb_pass_sched``, ``top_fence_flip_rules_v4_s84``, ``top_fence_after_gap_pass_v4_s85``, and the protocol models
   * - A four-pass flooder holding 24 entries shares a source with three single-pass tenants, and per-source order limits them to about 69 percent of their share.
     - high
     - Reorder buffers of 2,048 slots per source and transit headroom, from the review of the reorder-capacity change below.
     - ``top_fairness_flood_shared_v4_s63``
   * - Four weight-1 tenants with four-pass keys take all 64 shared entries before a weight-12 tenant starts, capping it near 31 percent of passes.
     - high
     - Per-tenant ``RESERVE`` register (at least 4, sum at most 128). Only the unreserved entries are shared.
     - ``tb_key_buffer`` (reserve raises while the pool is in use), ``tb_regs``
   * - Two disabled tenants get the same region because the overlap check covered only enabled tenants, and width 16 cannot be configured at all.
     - high
     - Overlap is checked against every valid set, enabled or not, and a disabled tenant holding no entries may invalidate and rewrite either set.
     - ``tb_regs``, ``top_register_errors_v4_s10``
   * - A reset in the middle of a ``ROW_WRITE`` leaves the sender holding the last beat, which the engine then decodes as a one-beat command.
     - high
     - ``update_tuser`` marks the first beat, and after reset the engine discards beats until one carries it.
     - ``tb_update_engine``, ``top_reset_each_port_v4_s88``

Review of the reorder-capacity change
-------------------------------------

The change grows the reorder buffers to 2,048 slots per source and makes xoff cover keys in transit, so that a four-pass flooder sharing a source takes no share from its neighbours. One reviewer read it before the RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With an xoff level of 4 and a limit of 4, an empty tenant's budget equals its level, so xoff never falls and a sender that honours it never sends. If xoff counted only limit room, an empty shared pool would leave the flooder's keys at the source head.
     - high
     - xoff follows the obtainable budget. ``LIMIT`` and ``RESERVE`` must stay above ``XOFF_LEVEL``, otherwise the write gets SLVERR.
     - ``top_minimum_tenant_served_v4_s107``, ``top_register_errors_v4_s10``, ``tb_regs``, ``key_buffer_headroom_v4_s11``
   * - 2,048 slots cover limits only up to about 30, while the limit register allowed 68. At limit 68 with all tenants on one source a source needs about 4,200 slots, and the neighbours fall to about 93 percent.
     - medium-high
     - ``LIMIT`` is capped at 28, and the residence bound is recounted with buffered keys and the drain, giving a peak of 1,988 results per source.
     - ``top_fairness_all_one_source_v4_s101``, ``top_register_errors_v4_s10``
   * - A limit lowered or a reserve raised in mid-traffic strands the keys already in transit at a source head for hundreds of cycles.
     - medium
     - A budget cut reaches xoff at once and admission three cycles later.
     - ``top_fairness_limit_cut_v4_s104``, ``top_fairness_reserve_raise_v4_s105``, ``key_buffer_headroom_v4_s11``
   * - The xoff vector is shared by the four sources, so a tenant sending on several sources has up to three keys in transit on each of them.
     - medium
     - Three headroom entries per source take keys that arrive without budget, and convert to ordinary entries as soon as their tenant has budget again, before any new key of that tenant.
     - ``top_fairness_flood_two_sources_v4_s102``, ``top_fairness_flood_four_sources_v4_s103``, ``key_buffer_headroom_v4_s11``
   * - The residence bound was stated in cycles and left out buffered keys and the drain.
     - low
     - The bound is stated in granted passes, and the slot budget recounted.
     - The fairness tests above print the peak reorder occupancy per source and check it against the bound.

Connection tracker
------------------

The plan of the connection tracker was read by one reviewer who took no part in it, before any of its RTL was written. The fixes are in the tracker's specification (doc/conntrack/interface.rst) and design notes (doc/conntrack/design.rst).

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A FIN and the peer's next packet one cycle apart: the second op merges its row before the first has decided, starts from ``ESTABLISHED``, and its whole-row write erases the first one's change. Merging the first op's provisional image instead lets its limit check cancel a create the second op already saw. Spacing ops of one row caps one flow near 0.33 keys per cycle.
     - high
     - One decision stage (CT1) takes the outcome of the op one cycle ahead directly. Match, expiry, the next state for every present state and the free-slot choices are computed before it.
     - ``ct_back_to_back_*``, ``ct_tcp_table_*``, ``ct_one_flow_*`` (0.90 keys per cycle), ``ct_model_decide_unforwarded_v4_s211``, ``ct_track_*``, ``make model``
   * - Two creates of one tenant with full rows, one cycle apart, both take stash entry 5, so one connection is lost and the count leaks, and both pass the charge cap and the limit. A move sends its victim to the stash, and the victim's next packet one cycle later finds it nowhere.
     - high
     - Stash entries, charges and tenant counts are part of the forwarded view and are reserved at CT1.
     - ``ct_track_*`` (creates one cycle apart, victim's packet after a swap), ``ct_model_stash_unforwarded_v4_s212``, ``ct_full_stash_*``, ``ct_move_traffic_*``, ``ct_full_rows_*``, the track and stash checkers (counts and charges equal to the entries they count), ``make model``
   * - A queued row write that drains between an op's bank read and its merge is seen by neither forwarding source, so an ACK one cycle after a SYN-ACK returns a stale state and overwrites ``SYN_RECV``.
     - high
     - The write queue is compared in the cycle the bank is read, and its newest image of the row is carried with the op.
     - ``ct_gap_sweep_*`` (gaps of 1 to 12 cycles with traffic on the same bank), ``ct_model_queue_at_merge_v4_s210``, the table checker, ``make model``
   * - A victim put into stash entry j is removed by a scan or a ``DELETE``, a create of another key takes entry j, and the next ``MOVE`` writes that key into the victim's row, where it can never be found.
     - high
     - A ``MOVE`` carries the key it hashed and commits nothing if the entry no longer holds it.
     - ``ct_walk_delete_*``, ``ct_model_move_unchecked_v4_s213``, ``ct_track_*`` (stale moves), the cuckoo checker (a move's rows are its key's rows), ``make model``
   * - During a flush a walk moves a connection of the flushed tenant from an unscanned row into a scanned one, where it survives the flush, and an expired connection can escape pass after pass until its stamp wraps.
     - high
     - A flush epoch in every entry makes a flush act at once wherever the entry is. Moves never carry a dead entry and remove it instead, and the scanner removes dead entries, which stay in place, within one pass.
     - ``ct_flush_traffic_*``, ``ct_aging_*``, ``ct_walk_aging_*``, ``ct_model_move_carries_dead_v4_s214``, ``make model``
   * - A create places an expired connection's key elsewhere, and a later timeout raise revives the old entry, so the key has two live entries.
     - medium
     - A create reuses its key's dead entry in place, with a ``REPLACED`` event, so a key never has more than one entry.
     - ``ct_replace_expired_*``, ``ct_model_create_beside_dead_v4_s215``, ``ct_track_*``, ``make model``
