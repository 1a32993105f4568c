Potomac-ACL design description
==============================

The engine is one in-order pipeline that takes one slot per cycle and never stalls. A slot is the first pass of a new key, the next pass of a chained key, an update slot or a bubble. Space is reserved before a key enters: it holds a key buffer entry and a reorder slot from admission, so every pass either completes into its reorder slot or returns to its own entry. Backpressure exists only at the ports.

The lookup follows the one-level scheme of "Packet Classification Using GPU and One-Level Entropy-Based Hashing" (IEEE Access, 2020), sections II.C to II.E. Software selects 16 bits of the source and destination addresses per tenant. The low bits of that selection index one table whose entry points at a chain of one to four bucket rows, kept in descending priority order, and the first match wins. Rules that would be copied into too many sub-tables are placed in a 64-entry spill table that every key searches alongside its chain.

Block diagram
-------------

::

   key x4 --> pac_ingress --> pac_key_buffer --> pac_pass_sched --> pac_key_select --> pac_index_stage
              (IG0, IG1)     (128 entries,      (SC0, WDRR,        (KS0, KS1)        (IX0, IX1)
                              tenant lists)      update share)                            |
                                   ^                                 pac_spill_table <----+ (IX0 .. RS0)
                                   |                                        |             v
                                   +---- next pass ---- pac_bucket_match <--+---- (BK0 .. RS0, 8 banks,
                                                              |                    3 compare stages)
                                                              v
                                                       pac_result_rob --> result
                                                       (RB0 .. RB2, 128 slots per source)

   update --> pac_update_engine --> update slots in the pipeline
   AXI4-Lite --> pac_regs (configuration, status, counters, irq)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Stages
     - Work
   * - ``pac_ingress``
     - IG0, IG1
     - Register slice per source, admission check, round robin over admissible heads
   * - ``pac_key_buffer``
     - IG1, SC1, RB0
     - Key and context RAMs, free list, per-tenant wait and ready lists, budget and xoff
   * - ``pac_pass_sched``
     - SC0
     - Interleaved weighted deficit round robin, update share, in-flight counts, fence generations, flip drain
   * - ``pac_key_select``
     - KS0, KS1
     - Active epoch set of the tenant, 16-bit selection, index address
   * - ``pac_index_stage``
     - IX0, IX1
     - Index RAM read or write, chain bounds check
   * - ``pac_spill_table``
     - IX0 to RS0
     - 64 entries compared in parallel, pipelined select by the total order
   * - ``pac_bucket_match``, ``pac_rule_match``
     - BK0 to RS0
     - 8 bank RAMs, comparators, first match in slot order, spill merge, done or next pass
   * - ``pac_result_rob``
     - RB0 to RB2
     - 128 reorder slots per source, round robin to the result port
   * - ``pac_update_engine``
     - 
     - Command staging and checks, update slot requests, fence and flip requests
   * - ``pac_regs``
     - 
     - AXI4-Lite registers, epoch set checks, counters, error status and interrupt

Common pieces are ``pac_skid_buffer``, ``pac_rr_arbiter``, the RAM wrappers ``pac_ram_sp`` and ``pac_ram_1r1w`` and ``pac_reset_sync``. The RAM wrappers place ASAP7 fakeram and fakeregfile macros for arrays above 4,096 bits and flops below. Assertions sit in bound checker modules in ``rtl/checkers``, one per unit.

Pipeline
--------

With the key handshake in cycle h, an idle engine moves a single-pass key as follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - h
     - IG0
     - Key taken into the source's register slice
   * - h+1
     - IG1
     - Admission, key RAM write, reorder slot, wait-list append
   * - h+2
     - SC0
     - Grant, list pop
   * - h+3
     - SC1
     - Key and context RAM read
   * - h+4, h+5
     - KS0, KS1
     - Tenant configuration, bit selection, index address
   * - h+6, h+7
     - IX0, IX1
     - Index read, spill sample, bounds check
   * - h+8, h+9
     - BK0, BK1
     - Bucket bank read
   * - h+10 to h+12
     - CM0 to CM2
     - Compare and first-match select
   * - h+13
     - RS0
     - Spill merge, done or next pass
   * - h+14
     - RB0
     - Reorder slot write, entry freed or returned to the ready list
   * - h+15, h+16
     - RB1, RB2
     - Head select, result valid

The recirculation loop from one grant of a chained key to the next is 13 cycles, so one tenant alone needs about 13 keys in flight to fill the pipeline, which its default limit of 24 allows.

Throughput budget
-----------------

- 200 Gb/s of 64-byte frames is 297.6 Mpps, or 0.661 keys per cycle at 450 MHz.
- With all tenants backlogged the scheduler grants a slot every cycle. At the 0.97 passes-per-cycle target line rate holds up to 1.467 passes per key on average, and update slots come out of the same budget.
- An insert into a sub-table of L rows costs L ``ROW_WRITE`` commands and one ``INDEX_WRITE``, so L + 1 slots and 7L + 1 beats. A four-row chain is 5 slots and 29 beats, which fits in 64 cycles at ``UPDATE_GAP`` 8.

Timing hazards
--------------

- The scheduler loop: grant, list pop and next eligibility in one cycle. The key buffer keeps registered nonempty flags computed from next-state counts.
- The spill select over 64 entries is a pipelined compare tree over priority and rule index, fed by a registered copy of the key.
- The bank output muxes where a bank is several macros deep.
