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
                                                       (RB0 .. RB3, ROB_SLOTS per source)

   update --> pac_update_engine --> update slots in the pipeline
   AXI4-Lite --> pac_regs (configuration, status, irq), pac_counters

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
   * - ``pac_key_buffer``, ``pac_key_budget``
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
     - RB0, RF, RB1 to RB3
     - ``ROB_SLOTS`` reorder slots per source, round robin to the result port
   * - ``pac_update_engine``
     - 
     - Command staging and checks, update slot requests, fence and flip requests
   * - ``pac_regs``
     - 
     - AXI4-Lite registers, epoch set checks, error status and interrupt
   * - ``pac_counters``
     - 
     - Per-tenant 48-bit event counters and their read shadow

Common pieces are ``pac_skid_buffer``, ``pac_rr_arbiter``, the RAM wrappers ``pac_ram_sp`` and ``pac_ram_1r1w`` and ``pac_reset_sync``. The RAM wrappers place ASAP7 fakeram and fakeregfile macros for arrays above 4,096 bits and flops below. ``pac_ram_1r1w`` tiles fakeregfile macros in width, and in depth with a registered row select that adds a cycle of read latency. In every mapping its read data holds until the next read replaces it. Assertions sit in bound checker modules in ``rtl/checkers``, one per unit.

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
     - Result registered per source, entry freed or returned to the ready list
   * - h+15
     - RF
     - Reorder slot write, ready bit set
   * - h+16
     - RB1
     - Head pick, slot RAM read issued
   * - h+17
     - RB2
     - Slot RAM read
   * - h+18
     - RB3
     - Row select registered, result valid

The recirculation loop from one grant of a chained key to the next is 13 cycles, so one tenant alone needs about 13 keys in flight to fill the pipeline, which its default limit of 24 allows.

Key buffer
----------

``pac_key_buffer`` holds the key and context RAMs, the free list and a wait list and a ready list per tenant. The admission budget sits in ``pac_key_budget``, which it instantiates, so ``pac_key_buffer`` stays the layout unit. The budget unit counts the ordinary keys of each tenant, the headroom keys of each tenant and source and the shared entries in use, decides the conversions, and registers the admission flags, ``key_xoff``, the empty flags, ``shared_free`` and the number of held headroom keys for the register block. The admission flags are one per tenant for an ordinary key, one per source for a free headroom entry and one per tenant for room under the tenant's cap of three headroom keys, and the ingress admits a headroom key only where the last two agree. We cap the headroom keys of a tenant rather than count them against its ``LIMIT``, because the cap compares a count taken from registers with a constant, away from the budget sums whose paths set the timing of the unit, and a tenant on one source, which can hold at most three anyway, sees no change.

The release of an entry must reach ``key_xoff`` and the admission flags in the same cycle, so the release path is the longest in the unit. We keep the per-entry read out of it:

- Whether a key came in as a headroom key is stored per entry, read when its pass leaves at SC1, and carried on a delay line to the completion. The pipeline from KS0 to RB0 never stalls, so the bit arrives with its own pass after ``Ks0ToIx0 + Ix0ToBk0 + Bk0ToRb0`` (10) cycles. The key-buffer checker asserts that every completion comes exactly that long after its pass at KS0 and names the same entry, so a change of the latency fails the tests. A unit testbench must therefore complete passes in order at that latency.
- Every budget comparison is made on sums of registers and settings alone, once for each small offset that the events of a cycle (conversion, release, shared give, push) can add, and the events only select. The limit and reserve room of each tenant is registered as such a table, built one cycle ahead from the settings that admission sees next.
- The register block passes its reserve sum, so a ``BUFFER`` write reaches ``key_xoff`` without an adder tree over the 16 reserves.

A raise of ``RESERVE`` is checked in the register block against ``shared_free`` and the held headroom keys, both registered by the key buffer in the cycle before the check. The budget checker asserts that the shared entries in use never exceed the pool of either the admission settings or the current settings, so a raised reserve that is not backed fails the test.

Result reorder buffer
---------------------

Each source owns ``ROB_SLOTS`` reorder slots, 2,048 by default. A key takes the tail slot of its source at admission and carries the slot number through the pipeline. The slot fields keep the package width, and a smaller ``ROB_SLOTS`` uses their low bits. The proof build has four slots per source, held in flops.

- Storage. Each source has a 1R1W RAM of ``ROB_SLOTS`` words, 16 fakeregfile macros deep at full size. A word is the result without its source and reserved bits (57 bits), which the port fills in again. The read address comes straight from the head register. RAM contents are never reset.
- Fill. A completion at RB0 is registered once per source, with its slot number and a write enable, and at RF that register writes the slot word and sets the slot's ready bit. At full size one copy of the result would drive the write pins of all 64 register files. A pass that goes round again writes nothing.
- Ready bits. The 4 x ``ROB_SLOTS`` ready bits are flops with reset. Each source keeps a registered copy of the bit at its head, computed a cycle ahead from the bit of the slot after the head. The wide select is therefore off the pick path.
- Head pick. At RB1 a round robin picks among the sources whose head is ready and issues the read of that slot. The ready bit is cleared and the head moves on.
- Read credit. A read is issued only while fewer than three results are read and not sent, counting the two-entry output stage, the RAM output register and the read under way in the RAM. ``result_tready`` never reaches the pick, and a streaming port still gets one result per cycle.
- Release. A result keeps its slot until it leaves the RAM output register at RB3, to the port or into the output stage. With the port stalled a source holds at most its ``ROB_SLOTS`` slots plus two results in the output stage.
- Full. A count of taken slots per source drives the registered full flag that admission reads.

An idle result reaches the port four cycles after its completion. With ``result_tready`` high, the oldest result of a source leaves within 7 cycles of being ready, because at most three results wait ahead of it behind the slots and each of the other three sources is read at most once before it.

Throughput budget
-----------------

- 200 Gb/s of 64-byte frames is 297.6 Mpps, or 0.661 keys per cycle at 450 MHz.
- With all tenants backlogged the scheduler grants a slot every cycle. At the 0.97 passes-per-cycle target line rate holds up to 1.467 passes per key on average, and update slots come out of the same budget.
- An insert into a sub-table of L rows costs L ``ROW_WRITE`` commands and one ``INDEX_WRITE``, so L + 1 slots and 7L + 1 beats. A four-row chain is 5 slots and 29 beats, which fits in 64 cycles at ``UPDATE_GAP`` 8.
- The update engine holds a command from its slot's grant at SC0 until the slot reaches BK0, six cycles later, and loads the next command in that cycle, because the row write lands on the edge that ends it. The next slot is requested one cycle later, so back-to-back slot commands get a slot every 7 cycles while ``UPDATE_GAP`` is 7 or less.

Timing hazards
--------------

- The scheduler loop: grant, list pop and next eligibility in one cycle. The key buffer keeps registered nonempty flags computed from next-state counts.
- The spill select over 64 entries is a pipelined compare tree over priority and rule index, fed by a registered copy of the key.
- The bank output muxes where a bank is several macros deep.
- The reorder buffer's 2,048-way ready select per head, which feeds only the registered head ready bit, and the slot decode at RF, which sets one of 8,192 ready bits.
- The 16-way row select of each reorder RAM, which is registered.

Reset and the memories
----------------------

The index RAM and the bucket banks keep their contents through a reset, and ``rst_n`` asserts asynchronously, so a reset register can change at any point of a cycle, also just before a clock edge inside the setup and hold window of the macros. No pin that a write uses is therefore driven from a reset register, and a write at its RAM stage when a reset asserts lands whole on the edge that ends that cycle.

- The write pin of each RAM is a select bit without reset (``ks_update_select_ix0`` from the key select for the index RAM, ``ix_update_select_bk0`` from the index stage for the banks) ANDed with the issued command's opcode and, for a bank, its bit of the bank mask. The select bit is loaded every cycle with the kind of the slot entering the stage, so it reads 0 from the first edge in reset on.
- The same select bit chooses between the command's address and the pass's address. The write address and data come from the issued command and its row data, which the update engine holds in registers without reset.
- The enable is the read OR the write. A reset can lower the read, which only moves or drops a read, and leaves a write's enable high.
- Slots before their RAM stage when the reset asserts are lost with the rest of the pipeline, because the kind registers that load the select bits are reset.
- The select bits and the issued command are unknown at power-up until the first edge, so the first edge of a power-up reset may write an unknown word. The memories hold no defined contents then. Every other reader of the command qualifies it with the slot kind of its stage, and the scheduler gets the command's tenant from a copy that is reset.

``make formal`` checks these rules over the netlist (see the verification notes, section Formal proofs).

Layout
------

We lay out the block on ASAP7 unit by unit with ``make pnr``, at reduced sizes (``BUCKET_ROWS`` 512, ``INDEX_DEPTH`` 8192, ``ROB_SLOTS`` 128). At these sizes the whole V4 ``pac_top`` synthesizes to about 170,000 cells, far more than one layout run takes comfortably, and the spill table alone is 72,000 cells in V4 and 143,000 in V6. The reorder buffer is laid out at full size as well. The tracker's units go through the same flow; their layouts are described in the tracker's design notes.

Each unit is synthesized on its own at the slow corner, then placed and routed by OpenROAD-flow-scripts from ``syn/config.mk`` and timed at the WC and BC corners at 450 MHz. The fakeram macros of the index stage and bucket match and the register files of the reduced reorder buffer keep a 2 um halo. The key buffer places its register files among some 20,000 cells, and with a 2 um halo the router could not clear the narrow channels left at their pin edges, so its halo is 6 um, as is that of the full-size reorder buffer.

Pins go on M4 and M6 at the left and right edges of a unit and on M5 and M7 at the top and bottom, one on every track. Where a unit has more port bits than the edge of a die sized by its cells can hold, the die is sized by the pins instead, with a quarter of the places to spare (``syn/pnr/floorplan.tcl``). Of the engine's units the key select and the V6 update engine are sized that way. With pins on M4 and M5 alone at every second track, the V6 tracker units of 11,000 to 21,300 port bits got dies of 350 to 670 um a side, the track unit's at 2 % utilization, and the V6 track unit missed setup by 925 ps, about 1 ns of the path being buffered wire from a pin to its cells (``make pnr`` with those pin settings).

Unit ports have maximum delays of 30 % of the period and minimum delays of 25 ps, on inputs and outputs alike (``syn/pac_unit.sdc``). The delays count from the clock at a register of the unit, because the other end of each port is a register of another unit on the same clock tree. The two minimum delays split the 50 ps hold uncertainty between the driving and the receiving unit, and together they must not exceed it. A driving unit has to deliver its outputs no earlier than 50 - 25 = 25 ps after the clock, which is exactly the arrival a receiving unit assumes at its inputs, so the two halves compose and every hand-off between registers of two units is checked for hold against the whole uncertainty. A path that crosses units is therefore timed in two halves, each within its budget, and as a whole only in the synthesis of ``pac_top``.

A unit passes when every net is routed, the router reports no DRC violation at the end of the route, no setup or hold slack is negative at either corner and no failing path is listed, the final timing read the extracted wires with the slow libraries at WC and the fast ones at BC, the constraint check finds no unclocked register, untimed endpoint, loop or port without a delay, every port has separate minimum and maximum delays equal to the budget, the clock has its period, uncertainty and propagated latency, there is no timing exception, and the routed netlist is proved equal to the RTL (``syn/pnr/check_reports.py``). Results older than the layout they describe count as not run or stale. Hold repair aims 20 ps above zero, because hold repaired on estimated wires loses margin once the routed wires are extracted. The index stage and the bucket match aim 60 ps above zero, because their update command runs from the ports straight to the data pins of several macros, and those paths lost up to 37 ps.

=====================  =======  =========  ========  =======  ========  =======  ========  ===  ===========
Unit                   Cells    Area um2   WC setup  WC hold  BC setup  BC hold  Unrouted  DRC  Equivalence
=====================  =======  =========  ========  =======  ========  =======  ========  ===  ===========
V4 pac_pass_sched       4,027        512     101.2     62.9     482.7     17.6         0    0  proved
V4 pac_key_select       9,856      1,045     639.1     66.0   1,087.3     18.2         0    0  proved
V4 pac_index_stage      5,611     14,095     833.2     62.6   1,162.3     23.8         0    0  proved
V4 pac_spill_table    111,416     13,858     854.7     65.4   1,183.4     13.8         0    0  proved
V4 pac_bucket_match    37,637     48,584     610.5     79.0     747.9     32.9         0    0  proved
V4 pac_update_engine   20,497      2,474     688.7     75.6     765.4     18.4         0    0  proved
V4 pac_key_buffer      27,828      4,676      80.0     50.5     802.4     15.1         0    0  proved
V4 pac_ingress          8,142        961     179.1     58.9     523.3     18.9         0    0  proved
V4 pac_result_rob       7,130      2,059     737.9     51.2   1,133.3     13.9         0    0  proved
V4 pac_regs            34,026      4,450     390.3     64.6     640.0     18.1         0    0  proved
V4 pac_counters        20,804      3,294     248.2     81.1     547.9     17.8         0    0  proved
V6 pac_pass_sched       4,042        514     125.9     69.4     491.6     18.4         0    0  proved
V6 pac_key_select      16,409      1,785     587.6     70.2   1,051.5     19.0         0    0  proved
V6 pac_index_stage     10,364     14,554     899.2    127.7   1,192.7     40.9         0    0  proved
V6 pac_spill_table    219,903     26,740     801.3     19.9   1,150.3      6.5         0    0  proved
V6 pac_bucket_match    36,408     48,486     498.7     75.6     733.0     45.8         0    0  proved
V6 pac_update_engine   20,408      2,455     716.0     53.5     778.5     18.1         0    0  proved
V6 pac_key_buffer      29,182      5,611      67.8     69.7     808.3     17.4         0    0  proved
V6 pac_ingress         18,974      2,224     201.2     59.3     522.2     19.0         0    0  proved
V6 pac_result_rob       7,155      2,060     730.6     53.0   1,125.3     15.4         0    0  proved
V6 pac_regs            40,375      5,364     525.8     61.0     683.3     17.4         0    0  proved
V6 pac_counters        20,699      3,282     289.9     65.0     563.9     17.8         0    0  proved
=====================  =======  =========  ========  =======  ========  =======  ========  ===  ===========

Slacks are in picoseconds after extraction of the routed wires, all from ``make pnr``. Cells and area count the port, clock and hold buffers of the layout, and the area includes the macros of the index stage, bucket match, key buffer and reorder buffer. Most of the growth over synthesis is hold buffers, and port buffers in the key select. The clock uncertainty of 50 ps also applies to hold, and the spill table alone takes 34,627 (V4) and 63,377 (V6) hold buffers. With an input minimum delay of 25 ps, a register loaded straight from a port needs about 45 ps of delay after the port at BC, so such registers take hold buffers too. The ingress, which captures whole keys from its ports, takes 3,217 (V4) and 7,639 (V6), more than the stock limit of repair allows, so every repair has the highest limit it accepts, 100 % of the instances.

The register files have 24 nm M4 pins on one edge, 24 nm in front of their own 96 nm M4 power rails, and the macro placer puts them at any nanometre. Where an M5 track crossed a pin near its outer end, the router grew the via landing into the rails and left shorts and spacing faults in front of that register file, some 300 in each of the reduced reorder buffer and key buffer, and thousands in the full-size reorder buffer. In these three blocks ``syn/pnr/macro_pin_tracks.tcl`` therefore moves each register file after placement by at most half a track, so that its pins lie midway between two M5 tracks and on an M4 track, and blocks the M5 track just inside the pin edge over the macro. The pins are closer to the rails than the 72 nm that M4 asks beside wide metal, so while the router iterates it marks every wire on such a pin, about 4,000 markers in the full-size reorder buffer and 400 in the reduced one (in the logs of ``make pnr``). It does not keep these markers, and both routes end with no violation in its final count, which is what the layout check reads.

The reduced V4 ``pac_top`` netlist from synthesis runs the top-level test ``single_tenant`` (seed 35) with the platform's cell models, every register starting unknown. A bound checker requires each handshake output, ``key_xoff`` and ``irq`` to be known on every cycle after reset release. The test passed, and 8,920 cycles were checked (``make pnr``).

The full-size reorder buffer is block ``v4/pac_result_rob_full`` of ``make pnr``, with 2,048 slots per source in 64 register files. It reads no field of its ports that depends on the variant, so V4 stands for both. Its core is about 80,900 um2 at 30 % utilization, because the register files need channels between them for their pins. It routes with no violation and is proved equal to its RTL: 63,121 cells and 26,308 um2 in all, setup +422.9 ps at WC and +964.3 ps at BC, hold +26.0 ps at WC and +9.3 ps at BC.

What was not run:

- The units without a size parameter (pass scheduler, key select, spill table, key buffer, ingress and counters) and the reorder buffer were laid out at full size; the index stage, bucket match, update engine and register block only at the reduced sizes, and ``pac_top`` was not laid out whole.
- The routed netlists were proved equal to the RTL but not simulated, and the gate-level test ran on the V4 synthesis netlist only.
- The layouts were checked by the router's own DRC. No separate DRC or LVS deck was run on the GDS. OpenROAD's own checker, run once over an earlier routed layout of the full-size reorder buffer (with pins on M4 and M5 only), marked about 600 places, mostly end-of-line rules on M2 to M6 across the die and about 15 at register-file pin corners; this was not followed up, nor run on the present layouts.
