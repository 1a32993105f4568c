Known issues
============

Each entry has one line and its reason. Failing tests are also listed in ``dv/tests/known_failing.txt``, so that ``make test`` reports them without failing.

Failing tests
-------------

No test is known to fail.

Missed targets and limits
-------------------------

- Timing of the key buffer: full-size V4 synthesis (``make synth``) meets 450 MHz by its layout estimate, but with only 0.7 ps to spare on the worst path, from the conversion order (``convert_shared_q``) to ``key_xoff``, and the next three paths (+16.1 to +17.0 ps) run from the completion into the ordinary admission flags. All four worst register paths of the design are in the key buffer. Before this report was moved to the estimate, the same logic was reported at -248 ps before repair. The key buffer has no size parameter, and its own layout at full size meets the clock at both corners, worst setup +170 ps at WC in V6 (``make pnr``), but ``pac_top`` has not been laid out whole, so the margin at the top level is unproven.
- Layout of the full-size reorder buffer (``make pnr``, block ``v4/pac_result_rob_full``): after two attempts the 64 register files do not route. Their pins all sit on one edge, and the router leaves M4 spacing violations in front of them. The better attempt, with a 6 um halo, ended detailed routing with 3,697 violations and unrouted nets, the fewest during routing being 1,366, so the block has no sign-off timing and no equivalence result. Setup after global routing met WC with 386 ps to spare.
- The synthesis report gives only the worst four paths of each kind (register or port to register or port), so a unit that none of them reaches has no figure of its own, only the bound that its paths have more slack than the fourth of their kind.
- Capacity: one tenant of 32K V4 rules (16K V6) cannot be placed in 4,096 bucket rows, because replicas, part-filled rows and the free-row reserve also take slots. About 22K to 24K ACL-style V4 rules fit at index width 14, and firewall-style sets of 32K overflow the 64 spill entries. The bucket memory holds 32,768 rule slots (16,384 in V6) as specified.
- Update slots come at most once every 7 cycles whatever ``UPDATE_GAP`` says, because the update engine holds a command until its slot has passed the bucket stage.
- Of the insert-rate tests only ``top_insert_rate_v6_s90`` places its base set with chains longer than one row (up to three rows, 1.18 on average), so in V4 inserts into longer chains are measured only by their cost per change in ``top_hitless_saturated_v4_s83``, not by a rate.
- The register block refuses a reserve sum above 116, but the raise margin already keeps raised reserves at or below 112, so only the unit testbench can reach that rule alone.
- Both admission flags of the key buffer are low in the first cycle after reset, so in that cycle a tenant below its reserve cannot be admitted. The budget checker allows for that cycle.
- At the proof size, where a reserve may be 0, keys admitted under reserve 0 in the three cycles before admission sees a raise stay counted as shared after their release, so ``shared_free`` stays lower than it should. This errs on the safe side, and the proof checks the count only against a lower bound. At full size every reserve is at least 4, so the at most three keys of that window are always within it and the count stays exact.
- The formal proofs of the key-buffer lists are bounded to 5 cycles, because k-induction did not close within the time-out. Within 5 cycles no freed key-buffer entry is reused.
- The admission rules of the key buffer are proved only at the proof size, and there the counts they rest on and the shared pool only to 5 cycles from reset, because their k-induction did not close in 11 and 8 minutes. Beyond that the rules are checked in simulation only.
- Verilator's line coverage counts procedural code and the arms of ``?:`` only, so logic written as plain continuous assignments is not measured by ``make coverage``. The cover points inside the engine are built only for coverage, so the simulator never evaluates them.

Not built yet
-------------

Every feature of the specification is built. The layout (``make pnr``) covers every unit in V4 and V6 but not ``pac_top`` whole, and the units with a size parameter only at the reduced sizes, because the full-size reorder buffer does not route yet.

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
