Known issues
============

Each entry has one line and its reason. Failing tests are also listed in ``dv/tests/known_failing.txt``, so that ``make test`` reports them without failing.

Failing tests
-------------

No test of the engine is known to fail. Four tests of the connection tracker fail, ``ct_first_full_rate_v4_s156``, ``ct_first_full_rate_v6_s157``, ``ct_isolation_v4_s129`` and ``ct_isolation_v6_s130``, as listed under `Connection tracker`_.

Missed targets and limits
-------------------------

- Timing of the key buffer: full-size V4 synthesis (``make synth``) meets 450 MHz by its layout estimate with 17.1 ps to spare on the worst path, from the completion register of the bucket match (``complete_data_rb0``) into the key budget's conversion order (``convert_q``), and the next three paths (+18.0 to +22.9 ps) end there too. These four are the worst register paths of the engine. Before this report was moved to the estimate, the same logic was reported at -248 ps before repair. The path crosses from the bucket match into the key buffer, so no unit layout times it whole, and ``pac_top`` has not been laid out whole, so the margin at the top level is unproven.
- Hold at BC meets with only 6.5 ps to spare in the V6 spill table, 9.3 ps in the full-size reorder buffer, 13.8 ps in the V4 spill table and 13.9 ps in the V4 reorder buffer (``make pnr``), where repair aims at 20 ps, because hold repaired on estimated wires loses margin once the routed wires are extracted.
- The layout check requires that the final timing read the extracted wires, but it does not count drivers left without them; in a small unit those were unloaded adder outputs.
- The layout check reads the router's own DRC count at the end of the route. OpenROAD's own checker, run once over an earlier routed layout of the full-size reorder buffer, marked about 600 places (mostly end-of-line rules on M2 to M6, about 15 at register-file pin corners) that the router does not count; they were not followed up, and that checker was not run on the present layouts.
- ``make pnr`` given a shorter ``PNR_BLOCKS``, ``PNR_UNITS``, ``CT_PNR_UNITS`` or ``PNR_FULL_BLOCKS`` checks only the blocks named and can pass without the others, a gate-level result is not redone for a test or seed given on the command line, and a block's synthesis is not redone when only ``PNR_PARAMETERS`` or the synthesis options change, so ``build/pnr`` has to be removed after such a change.
- The synthesis report gives only the worst four paths of each kind (register or port to register or port), so a unit that none of them reaches has no figure of its own, only the bound that its paths have more slack than the fourth of their kind.
- Capacity: one tenant of 32K V4 rules (16K V6) cannot be placed in 4,096 bucket rows, because replicas, part-filled rows and the free-row reserve also take slots. About 22K to 24K ACL-style V4 rules fit at index width 14, and firewall-style sets of 32K overflow the 64 spill entries. The bucket memory holds 32,768 rule slots (16,384 in V6) as specified.
- Update slots come at most once every 7 cycles whatever ``UPDATE_GAP`` says, because the update engine holds a command until its slot has passed the bucket stage.
- A reset that asserts within the capture window of the edge that brings a write to its RAM stage can leave that stage's select bit (``ks_update_select_ix0`` or ``ix_update_select_bk0``) metastable, since its input falls with the reset. If it resolves later than the macros' setup allows, a bucket row can be written by some of its macros and not by others. Any asynchronous reset assertion has such a window at some register. ``make formal`` checks the pins on settled values within one cycle, so glitches of the synthesized enable and address logic are not covered.
- Of the insert-rate tests only ``top_insert_rate_v6_s90`` places its base set with chains longer than one row (up to three rows, 1.18 on average), so in V4 inserts into longer chains are measured only by their cost per change in ``top_hitless_saturated_v4_s83``, not by a rate.
- The register block refuses a reserve sum above 116, but the raise margin already keeps raised reserves at or below 112, so only the unit testbench can reach that rule alone.
- Both admission flags of the key buffer are low in the first cycle after reset, so in that cycle a tenant below its reserve cannot be admitted. The budget checker allows for that cycle.
- At the proof size, where a reserve may be 0, keys admitted under reserve 0 in the three cycles before admission sees a raise stay counted as shared after their release, so ``shared_free`` stays lower than it should. This errs on the safe side, and the proof checks the count only against a lower bound. At full size every reserve is at least 4, so the at most three keys of that window are always within it and the count stays exact.
- The formal proofs of the key-buffer lists are bounded to 5 cycles, because k-induction did not close within the time-out. Within 5 cycles no freed key-buffer entry is reused.
- The admission rules of the key buffer are proved only at the proof size, and there the counts they rest on and the shared pool only to 5 cycles from reset, because their k-induction did not close in 11 and 8 minutes. Beyond that the rules are checked in simulation only.
- Verilator's line coverage counts procedural code and the arms of ``?:`` only, so logic written as plain continuous assignments is not measured by ``make coverage``. The cover points inside the engine are built only for coverage, so the simulator never evaluates them.

Connection tracker
------------------

The tracker's failing tests are listed in ``dv/tests/known_failing.txt`` with the engine's.

- ``ct_isolation_v4_s129`` and ``ct_isolation_v6_s130`` fail: beside a tenant creating past its limit and stash cap, the other tenants, creating at about 0.17 keys per cycle in all, get ``FULL`` from a table load of 0.826 (V4, 15 results) and 0.844 (V6, 3 results), where the specification's target allows none below 0.95. The stash is drained only by cuckoo moves within the maintenance share, so when several of a tenant's creates meet two full rows faster than the walks place its two charged stash entries, its next such create gets ``FULL``. The first design of the cuckoo engine (one walk at a time, a round robin per walk) met the first such ``FULL`` at 0.738 and 0.690. This is the second (a walk per stash entry, a round robin per move, walks that ended at ``MAX_WALK`` put last), and the miss is listed with its figure. With ``MAINT_GAP`` 2 the same V4 run met none.
- Capacity target missed: random creates offered every cycle meet the first ``FULL`` at a load of 0.606 (V4) and 0.692 (V6), where the specification's target is 0.95, so ``ct_first_full_rate_v4_s156`` and ``ct_first_full_rate_v6_s157`` fail. The stash is drained only by cuckoo moves within the maintenance share, so creates that meet two full rows arrive faster than the walks place them, and a tenant's third such create gets ``FULL`` while the table still has room. Offered one at a time, each after the previous result and once the stash is empty, the same creates meet it at 0.968 (V4) and 0.966 (V6) in ``ct_first_full_*``.
- The tracker has no formal proof and no coverage measurement yet. Its bound checkers run in every simulation.
- Full-size synthesis of the tracker (``make synth``) meets 450 MHz by the layout estimate with 11 ps to spare on its worst path, in the track unit (210,779 cells). ``make pnr`` lays the tracker out unit by unit at 1024 rows per way, so the table at its full size (112 macros in V4) and the whole tracker are not laid out, and a path between two units is timed only in its two halves against the port budget.
- ``pac_ram_sp`` selects the bank's output with a one-entry index when a bank is one macro deep (the V4 default size), which the elaboration check warns about as a read past the end (SV-276). The select only ever loads 0.
- The write queues of the table hold 16 whole rows per way in flops, most of the table's registers (16,768 flop bits in V4 and 41,344 in V6).
- A key taken before ``ENABLE`` falls can still create a connection, and the ``HASH_KEY`` rule reads the tenant counts one cycle old, so software must wait for the results of every key it sent before it writes a secret key, as the specification states.

Tracker testbench limits
~~~~~~~~~~~~~~~~~~~~~~~~

- The reference model accepts ``FULL`` for a create whenever both of its rows could be full of connections that hash to them, which is almost always true above about 70% load, so ``FULL`` is bounded only by the capacity and isolation tests that count it.
- The top-level testbench cannot check that a ``NEW`` had room, the exact stash occupancy under moves, or the order of the events within one scan. The track unit testbench (``ct_track_*``) checks those against its own serial model of rows and stash.
- The testbench keeps running after a bound checker's error, so a run in which unknown values stay in the pipeline prints an error every cycle until the runner's time-out, which is no pass.
- ``ct_victim_slots_v4_s176`` checks the victim-slot sequence of the design notes at the ``MOVE`` port inside the block, not against the reference model, which holds no placement.

Not built yet
-------------

Every feature of the specification is built. The layout (``make pnr``) covers every unit of the engine and of the tracker in V4 and V6 but neither top whole, and of the units with a size parameter only the engine's reorder buffer is laid out at full size as well.

Testbench limits
----------------

- In Verilator a failing run stops at its first error, so later checks of that run do not execute.
- The scoreboard raises an error on every mismatch, so ``top_scoreboard_catches_mixture_v4_s86`` repeats the version check itself to show that a mixed result is caught.
- ``builder_v4_s1`` and ``builder_v6_s2`` require the builder's equation 5 key to fit only on Table 1, because on every generated set its source half replicates the wildcard-source rules past the threshold into far more than the 64 spill entries. Those builds, and the same key with the limits lifted, are printed as capacity studies.
- ``top_builder_acl_*`` place their rules with the equation 5 key, which fits 400 ACL-style rules and gives chains of up to two rows (V4) and three rows (V6) for the engine to walk.
- ``top_builder_firewall_*`` place their rules with the replica-weighted key, because the equation 5 key overflows the four-row chains of the V6 firewall-style set with its 32 spill entries.
- ``top_insert_rate_*`` place their ACL-style base set with the equation 5 key, and ``top_insert_rate_firewall_*`` uses the replica-weighted key, because with the equation 5 key 38 of its 64 inserts would go to the spill and the rate would mostly measure spill writes.
- ``top_wildcard_replicated_*``, ``top_hitless_saturated_*`` and the other tests that lay rules out at fixed MSB positions do not use the builder's key selection.
- ``top_fairness_headroom_four_sources_*`` see only the ports, so they show that the flooder's budget ran out but not how many headroom keys it held at the peaks. The cap of three headroom keys per tenant is checked by the key-buffer unit tests, the bound checkers and the budget proof.
