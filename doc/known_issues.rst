Known issues
============

Each entry has one line and its reason. Failing tests are also listed in ``dv/tests/known_failing.txt``, so that ``make test`` reports them without failing.

Failing tests
-------------

- ``top_fairness_flood_shared_v4_s63``: a four-pass flooder that shares source 0 with three tenants leaves them 0.442 of their pass share, against a target of 0.95. Results of one source leave in order, so the tenants of a source are coupled. The second review's case on this coupling is open.

Missed targets and limits
-------------------------

- Timing before layout repair: full-size V4 synthesis (``make synth``) meets 450 MHz by its layout estimate with 108 ps to spare, but three paths miss with ideal wires and no repair: the index RAM address from the update command (-195 ps), the 48-bit counter increment in the register block (-44 ps) and the scheduler loop into the key buffer's list counts (-40 ps).
- Capacity: one tenant of 32K V4 rules (16K V6) cannot be placed in 4,096 bucket rows, because replicas, part-filled rows and the free-row reserve also take slots. About 22K to 24K ACL-style V4 rules fit at index width 14, and firewall-style sets of 32K overflow the 64 spill entries. The bucket memory holds 32,768 rule slots (16,384 in V6) as specified.
- Update slots come at most once every 7 cycles whatever ``UPDATE_GAP`` says, because the update engine holds a command until its slot has passed the bucket stage.
- The insert-rate tests place every rule set in one-row chains, so inserts into longer chains are measured only by their cost per change in ``top_hitless_saturated_v4_s83``, not by a rate.
- The information-gain key selection of the testbench's table builder weighs a rule by its replica count rather than by two to the power of its wildcard bits as the reference does, because the reference's weight lets the few widest rules decide every bit.
- The full-size V6 spill table synthesizes to about 139,000 cells, so a layout of V6 will have to be done unit by unit.

Not built yet
-------------

- ``make pnr`` (layout of the reduced sizes, equivalence of the routed netlist, gate-level test from unknown state) is not built.
- The ``coverage`` target (line and branch coverage with Verilator and the test plan's cover points) is not built.
- The ``formal`` target (SymbiYosys proofs of the reorder buffer, the key-buffer guarantees and the scheduler bound) is not built. The same properties run as concurrent assertions in the bound checkers in every simulation.

Testbench limits
----------------

- In Verilator a failing run stops at its first error, so later checks of that run do not execute.
- The scoreboard raises an error on every mismatch, so ``top_scoreboard_catches_mixture_v4_s86`` repeats the version check itself to show that a mixed result is caught.
