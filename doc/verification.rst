Verification
============

The block is verified by unit testbenches for the hardest units, one top-level testbench with a transaction-level reference model, bound assertion checkers in every unit, formal proofs at small sizes, a cycle-level model of the update protocol, and planted faults. Every testbench runs in the simulator and in Verilator, which also measures coverage. Expected values come from the reference model or from an independent computation in the testbench, never from the design.

Table builder
-------------

The testbench places rule sets with its own table builder, ``pac_tb_builder_pkg``, which follows the
one-level scheme of "Packet Classification Using GPU and One-Level Entropy-Based Hashing" (IEEE Access
2020, sections II.C to II.E). ``tb_build`` takes one tenant's rules and returns a ``tb_layout`` with the
16 key positions, the index entries, the bucket rows with their slots, the spill rules and the layout
statistics. The top-level testbench writes such layouts into the engine, and ``tb_builder`` checks the
builder on its own. The rule types, the match, the total order and the generators are in
``pac_tb_rule_pkg``, which does not import the RTL package.

Key selection
~~~~~~~~~~~~~

Three methods choose the key bits from ``{src_addr, dst_addr}``. Only the low ``width`` positions form
the index, and the rest are filled with distinct positions so that every select field is defined.

- MSB (``TbMethodMsb``) takes the top bits of the two addresses, interleaved with the destination
  first. The split between destination and source bits is the one that forces the fewest rules into
  the spill, then needs the fewest rows, then is the most even.
- Information gain (``TbMethodGain``) is equation 5 of the reference as published. A rule weighs
  ``2^m``, where ``m`` counts its wildcard bits among all candidate address bits, and adds ``2^(m-1)``
  to the wildcard term of every bit it leaves open. The gain of each bit is computed once over the
  whole set, and the key takes the bits of highest gain, half from each address (sections II.C and
  II.D). The reference considers choosing bits one after another on the partition built so far and
  rejects it (section II.C), so no bit is conditioned on another.
- Replica gain (``TbMethodReplicaGain``) applies the same equation to replica counts and picks bits
  greedily. A rule weighs as many times as it is replicated under the bits already chosen, and the
  gain of a bit is summed over the cells of the partition built so far, weighted by cell size, so a bit
  that repeats an earlier one gains nothing. Rules that pass the replication threshold leave the
  statistics, and a bit is only taken while at most half of the spill entries go to such rules.

The reference leaves ties open. We rank the more significant bit first, as the MSB key would, and the
destination before the source. An odd width gives its extra bit to the address whose next bit ranks
higher. The reference gives no key for Table 1, so ``tb_builder`` checks the gains of the top four
bits of each address against values we worked out from equation 5, and the ten key bits that follow
from them.

Replica gain is kept because the equation 5 weight lets the few widest rules decide every bit. On the
generated sets the source half of the key then replicates every rule with a wildcard source
``2^(width/2)`` times, so far more rules pass a threshold of 16 than the 64 spill entries hold.

The top-level tests choose the method by rule style. ACL-style sets (``builder_acl``, ``insert_rate``)
are placed with equation 5, which fits them at the tests' thresholds of 64 and 32 and gives chains of
up to three rows. Firewall-style sets (``builder_firewall``, ``insert_rate_firewall``) are placed with
replica gain, because equation 5 overflows the chains of the V6 set and would send most of the
firewall-style inserts to the spill.

Placement
~~~~~~~~~

- A rule with wildcards among the index bits is replicated into every sub-table it can match. A rule
  with more replicas than the threshold goes to the spill list instead.
- A sub-table with more than ``4 * Slots`` rules gives rules up to the spill. The rule chosen is the
  one found in the most overflowing sub-tables, then the most replicated.
- Every sub-table is kept in the total order (larger priority first, then lower rule index) and
  becomes a chain of one to four rows. Identical sub-tables share one chain.
- A sub-table that fits in one row may join one of the 16 most recently opened rows, including the
  last row of a longer chain, when the union still fits. The union is kept in the total order. This is
  safe because a rule that is only in sub-table B fixes an index bit to the value that sub-table A does
  not have, so it never matches a key that reaches the row through A.
- Rows are allocated upwards from ``first_row``. The builder keeps ``max(4, row_limit / 32)`` rows free
  for shadow writes (128 rows at 4,096) and fails when a layout reaches into them.
- Index entry ``i`` (index address ``base + i``) is valid with pointer and length for a non-empty
  sub-table and invalid for an empty one.

A build fails when more rules need the spill than ``spill_limit``, when an overflow cannot be
resolved, when the rows do not fit, or when the input has a repeated rule index or a field outside the
rule format. A failure sets ``failed`` and ``failure`` in the layout and raises ``$error``. A caller must
not load a failed layout.

The statistics are printed by ``tb_print_layout_stats`` on two lines.

================  =============================================================================
Field             Meaning
================  =============================================================================
largest_chain     longest chain of a valid index entry, in rows
mean_chain        mean chain length over valid index entries
rows_used         rows written by the layout
fill              used slots divided by ``rows_used * Slots``
rows_left         ``row_limit - rows_used``, the reserve included
replicas          sub-table entries beyond one per placed rule, before sharing
mean_passes       mean over all index entries of the passes a missing key takes (one for an empty entry)
================  =============================================================================

Self-check
~~~~~~~~~~

Every build ends with a check that fails the build on any mismatch. For each index entry it takes the
rules of the chain that the entry's bits allow, drops repeats, and requires them to be in the total
order and to include every unspilled rule those bits allow. Together with the sharing argument above
this covers every key. Keys are then looked up through the layout, as the engine does it (index
address from the key, chain rows in order, first matching slot, merged with the best spill rule), and
compared with a linear search over the whole rule list. The keys are 2,000 random ones, a key inside
every rule, and that key with one index bit flipped. The linear search has its own match code and
runs on a sorted copy whose order is verified first.

Rule sets
~~~~~~~~~

The generators draw from their own splitmix64 stream, so a seed gives the same rule set and keys in
every simulator. Priorities are a shuffle of 0 to 4,095 in which about one rule in ten repeats an
earlier value, and rule indices are a shuffle of the whole index range. One rule in eight carries noise
below its prefix, which a match must ignore.

- ACL-style sets draw destinations from a pool of sites as /32 (45%), /24 to /31 (45%) or /16 to /23
  (10%), and sources as /32 (30%), /24 to /31 (35%), /8 to /23 (23%) or wildcards (12%). Destination
  ports are exact (65%, half of them well-known) or small ranges (20%), and the protocol is a wildcard
  in 5% of the rules.
- Firewall-style sets have wildcard sources in 60% of the rules and short source prefixes in 25%.
  Destinations are /8 to /15 (15%), /16 to /23 (35%), /24 to /31 (25%) or /32 (25%). At most one rule in
  64, and never more than 24, has a destination shorter than /8, because only the spill can hold such
  rules. Destination ports are exact in 75% of the rules and the protocol is a wildcard in 45%.
- V6 sets use the same shapes with prefix lengths scaled by four.

``dv/tests/cases/ten_rules.txt`` holds Table 1 of the reference, one rule per line as index, priority,
source, destination, source ports, destination ports, protocol and action. An address is ``*``, a bit
prefix such as ``0110*`` (placed at the top of the address), a dotted quad or ``0x`` hex value with
``/len``. Ports are ``*``, ``N`` or ``N-M``. The priorities are typed as printed and read with the
engine's order, so the larger number wins.

Testbench
~~~~~~~~~

``tb_builder`` checks the bit image of ``tb_rule_pack`` field by field against the rule format, the
match at prefix and range edges, the rule-file parser, the ten-rule case (all three methods at width
10, with five keys whose results were worked out by hand, and the equation 5 gains and key described
above), refusals of layouts the engine cannot hold, a layout placed at an offset, and an empty set. It
then builds ACL-style and firewall-style sets with each method, and once more with equation 5 with no
replication threshold and an unbounded spill (``gain, lifted`` below) to show the chains its key gives.
It prints the statistics, the chosen positions and a summary table, and ends with
``TEST PASSED tb_builder``. The seed comes from ``+seed=N`` and the replication threshold from
``+threshold=N`` (default 16).

A single tenant cannot hold the largest set in 4,096 rows, because its rules alone fill every slot,
so that set is built against 8,192 rows as a sizing study. These builds must fit:

- ACL-style with replica gain at every size.
- ACL-style with MSB at every size in V4, and at 1K in V6.
- Firewall-style at 1K (MSB and replica gain in V4, replica gain in V6) and at 8K with replica gain in
  V4.

The equation 5 builds are capacity studies at every size. Every other build is reported and may be
refused for capacity, but a self-check error always fails the test. The lifted builds are checked with
500 random keys only, because every key searches the whole spill.

In the tables below, Sub-table is the largest sub-table in rules before overflow goes to the spill,
Largest and Mean are chain lengths in rows, and Left is ``rows_left``.

Results at seed 1 (V4, 8 slots per row, threshold 16):

=======  =====  ============  ======  ========  =========  =======  ====  ======  ====  =======  ===============
Set      Width  Method        Spill   Replicas  Sub-table  Largest  Mean  Rows    Fill  Left     Result
=======  =====  ============  ======  ========  =========  =======  ====  ======  ====  =======  ===============
ACL 1K   10     MSB           0       0         28         4        2.38  157     0.82  3,939    fits
ACL 1K   10     gain          --      --        --         --       --    --      --    --       108 to spill
ACL 1K   10     replica       2       395       8          1        1.00  167     0.99  3,929    fits
ACL 1K   10     gain, lifted  0       3,348     20         3        1.16  375     0.94  3,721    fits
FW 1K    10     MSB           28      125       39         4        1.89  139     0.93  3,957    fits
FW 1K    10     gain          --      --        --         --       --    --      --    --       647 to spill
FW 1K    10     replica       16      1,493     17         3        1.10  285     0.94  3,811    fits
FW 1K    10     gain, lifted  149     15,459    82         4        3.00  883     0.86  3,213    fits
ACL 8K   12     MSB           0       2,937     25         4        1.26  1,464   0.91  2,632    fits
ACL 8K   12     gain          --      --        --         --       --    --      --    --       979 to spill
ACL 8K   12     replica       0       2,209     16         2        1.02  1,350   0.95  2,746    fits
ACL 8K   12     gain, lifted  21      60,354    39         4        2.52  8,430   0.85  -4,334   too many rows
FW 8K    12     MSB           --      --        --         --       --    --      --    --       overflow
FW 8K    12     gain          --      --        --         --       --    --      --    --       4,877 to spill
FW 8K    12     replica       52      7,421     44         4        1.37  2,069   0.90  2,027    fits
FW 8K    12     gain, lifted  3,140   109,534   196        4        3.90  8,503   0.91  -4,407   too many rows
ACL 32K  14     MSB           0       11,943    29         4        1.28  5,880   0.91  2,312    fits
ACL 32K  14     gain          --      --        --         --       --    --      --    --       3,981 to spill
ACL 32K  14     replica       0       9,239     19         3        1.03  5,445   0.96  2,747    fits
ACL 32K  14     gain, lifted  931     387,350   65         4        3.73  49,895  0.86  -41,703  too many rows
FW 32K   14     MSB           --      --        --         --       --    --      --    --       1,265 to spill
FW 32K   14     gain          --      --        --         --       --    --      --    --       19,702 to spill
FW 32K   14     replica       --      --        --         --       --    --      --    --       760 to spill
FW 32K   14     gain, lifted  16,140  452,396   322        4        3.99  34,472  0.91  -26,280  too many rows
=======  =====  ============  ======  ========  =========  =======  ====  ======  ====  =======  ===============

Results at seed 2 (V6, 4 slots per row, threshold 16):

=======  =====  ============  =====  ========  =========  =======  ====  ======  ====  =======  ==============
Set      Width  Method        Spill  Replicas  Sub-table  Largest  Mean  Rows    Fill  Left     Result
=======  =====  ============  =====  ========  =========  =======  ====  ======  ====  =======  ==============
ACL 1K   11     MSB           0      903       15         4        1.43  466     0.93  3,630    fits
ACL 1K   11     gain          --     --        --         --       --    --      --    --       129 to spill
ACL 1K   11     replica       0      657       6          2        1.01  355     1.00  3,741    fits
ACL 1K   11     gain, lifted  4      3,875     20         4        1.39  775     0.92  3,321    fits
FW 1K    11     MSB           --     --        --         --       --    --      --    --       overflow
FW 1K    11     gain          --     --        --         --       --    --      --    --       633 to spill
FW 1K    11     replica       31     1,553     13         4        1.46  639     0.92  3,457    fits
FW 1K    11     gain, lifted  295    10,493    61         4        3.66  1,083   0.91  3,013    fits
ACL 8K   13     MSB           8      6,706     19         4        1.56  3,834   0.91  262      fits
ACL 8K   13     gain          --     --        --         --       --    --      --    --       966 to spill
ACL 8K   13     replica       7      2,662     10         3        1.04  2,631   0.98  1,465    fits
ACL 8K   13     gain, lifted  104    54,306    28         4        2.32  11,832  0.88  -7,736   too many rows
FW 8K    13     MSB           --     --        --         --       --    --      --    --       overflow
FW 8K    13     gain          --     --        --         --       --    --      --    --       4,939 to spill
FW 8K    13     replica       64     6,092     30         4        1.79  3,845   0.87  251      fits
FW 8K    13     gain, lifted  3,524  89,155    122        4        3.84  9,744   0.90  -5,648   too many rows
ACL 16K  14     MSB           35     29,190    24         4        1.53  10,400  0.92  -2,208   too many rows
ACL 16K  14     gain          --     --        --         --       --    --      --    --       1,981 to spill
ACL 16K  14     replica       25     5,301     11         3        1.05  5,281   0.98  2,911    fits
ACL 16K  14     gain, lifted  678    165,481   42         4        3.10  30,550  0.88  -22,358  too many rows
FW 16K   14     MSB           --     --        --         --       --    --      --    --       overflow
FW 16K   14     gain          --     --        --         --       --    --      --    --       9,936 to spill
FW 16K   14     replica       --     --        --         --       --    --      --    --       overflow
FW 16K   14     gain, lifted  8,317  205,549   226        4        3.83  19,705  0.90  -11,513  too many rows
=======  =====  ============  =====  ========  =========  =======  ====  ======  ====  =======  ==============

Replica gain gives shorter chains than MSB on every set, and fewer rows from 8K rules up, because the
generated prefixes cluster in sites whose top bits MSB cannot split. An ACL-style V4 set of about 23K
rules fits one tenant in 4,096 rows at width 14. Firewall-style sets replicate far more, so at 32K (V4)
and 16K (V6) no layout exists with four-row chains and 64 spill entries.

The equation 5 key is refused on every generated set. With the limits lifted it still spreads the
rules unevenly, with sub-tables of up to 322 rules against the 32 slots of a four-row chain (V4
firewall 32K) and 2.5 to 9 times the rows of replica gain from 8K rules up. Only on the 1K sets do its
layouts fit the rows.

The whole test takes 40 to 95 s per variant in the simulator and in Verilator, not counting the
Verilator build.


Isolation tests
---------------

The top-level tests of ``dv/tb/tb_tests_isolation.svh`` check the transit headroom and the reorder
capacity against `Admission` and `Residence and reorder slots` of the interface specification. Their
key senders honour xoff with the stated stop window of one cycle, and a port monitor fails any key that
an honouring sender starts against ``key_xoff``. Each fairness test runs 100,000 cycles at equal
weights, requires every tenant other than the flooder to reach 95% of its pass share from the ``PASS``
counters, and prints the peak reorder occupancy per source (keys taken minus results delivered), which
it checks against the specification's bound P plus the four keys of the slice and output stage.

- ``top_fairness_flood_shared_v4_s63``: the four-pass flooder shares source 0 with three tenants.
- ``top_fairness_all_one_source_v4_s101``: all 16 tenants on source 0, the flooder at ``LIMIT`` 28.
- ``top_fairness_flood_two_sources_v4_s102`` (and ``_v6_s108``), ``top_fairness_flood_four_sources_v4_s103``:
  the flooder sends on two and on four sources beside neighbours on each, at ``LIMIT`` 28, with an
  ``XOFF_LEVEL`` of 3 and 9 that covers the keys in transit on all but one of its sources. The peak of
  every source is checked against P, and a P that reaches ``ROB_SLOTS`` fails the test.
- ``top_fairness_headroom_four_sources_v4_s191`` (and ``_v6_s192``): the worst case of P. The flooder
  sends on all four sources at ``LIMIT`` 28 and ``XOFF_LEVEL`` 9, so the keys still in transit when its
  budget runs out take its three headroom keys, and the other 15 tenants hold keys at equal weights.
  They keep ``LIMIT`` = ``RESERVE`` = 5 and never need headroom. The test fails if any source holds a
  head key back with a reorder slot free, if a peak passes P, or if the flooder's ``key_xoff`` was high
  in less than a tenth of the window.
- ``top_fairness_limit_cut_v4_s104`` and ``top_fairness_reserve_raise_v4_s105``: the flooder's limit is
  cut from 24 to 4, and a reserve raised from 4 to 16, in mid-flood.
- ``top_minimum_tenant_served_v4_s107`` (and ``_v6_s109``): a tenant at ``LIMIT`` and ``RESERVE`` 4 is
  served while the other tenants keep the shared pool empty, and its source never stalls.
- ``top_weight_one_flooder_v4_s106``: a flooder of weight 1 among tenants of weight 8 on one source. The
  figures are printed and the results checked, but the share is not a target.

The unit tests ``key_buffer_headroom_*`` drive the ingress and key buffer with a model of the admission
rules that predicts headroom use, conversion, xoff and the three-cycle delay of budget cuts. One
phase holds headroom keys of three tenants on a shared pool of six entries and cuts the reserve of an
idle tenant, so that several conversions compete for the freed entries in one cycle. The unit
testbench completes passes in order at the pipeline's latency, as the key buffer requires.
``top_reserve_raise_headroom_v4_s137`` (and ``_v6_s138``) holds headroom keys on three sources and
writes reserve raises inside and outside the rule of the specification, including one that only the
count of held headroom keys refuses. The holders' headroom keys are bounded from the port counts.
The runners on the fourth source honour xoff, and the test checks that none of them ever has more
keys taken and not answered than its ``LIMIT``. Their ``LIMIT`` equals their ``RESERVE``, so a runner
takes its first headroom key only with ``LIMIT`` ordinary keys held, and the check shows that the
runners hold none. The port counts also include keys in the slice and results not yet sent, and
reach 10 for a runner at ``LIMIT`` 8, so the runners keep ``LIMIT`` and ``RESERVE`` at 12 with an
``XOFF_LEVEL`` of 7, where xoff rises at five keys held as it does at the defaults.
``result_rob_deep_*`` run the reorder buffer at 2,048 slots with wrap-around, full sources and all
four sources at once.

Formal proofs
-------------

The pass scheduler, the reorder buffer, the key-buffer lists and the admission budget of the key
buffer are proved with SymbiYosys on Yosys
and its SystemVerilog front end. Each unit has a harness in ``formal/`` that drives it from free
inputs, limits those inputs to what the neighbouring units do (a scheduler that grants only from a
nonempty list, a pipeline that completes only keys in flight, requests held until they are taken),
and compares the unit with a shadow model of its own. The front end takes immediate assertions only,
so the harness states each property as one. The same properties run as concurrent assertions in the
unit's bound checker in every simulation.

The proofs run at the proof size of the package (``PAC_SMALL``). Tenants and sources keep their full
counts of 16 and 4. The key buffer has 16 entries and 2 headroom entries per source, which leaves 8
for reserves and the shared pool, and a tenant resets to a reserve of 0 because 16 reserves of 4 do
not fit. Each source has 4 reorder slots, held in flops.

``make formal`` runs every task and fails on a failed, undecided or timed-out task, and on a task
that left no status. Each task has a time-out of 15 minutes, counted from the moment it is queued,
and ``FORMAL_JOBS`` (the number of
cores, at most 4) bounds the processes of the whole run. The summary, one line per task, goes to
``build/formal/summary.txt``.

Unbounded proofs use k-induction, with invariants that tie the state of the design to the shadow
model. Where one task would be too slow, a task proves the invariants and later tasks of the unit
assume them. Every task runs under the same input rules, and ``make formal`` fails if any of them
fails, so an assumed invariant always has its own proof in the same run.

Sums over tenants are hard for the solver when one term changes, so the scheduler harness builds
them as trees. The step task proves that each node follows its two children from one cycle to the
next and never holds more credit than weight. The bound task assumes these step lemmas and the
invariants of the lemma task. The weights are free inputs from 1 to 255, held while the bound is
judged, so one run covers every weight setting.

The reorder-buffer harness numbers the results of each source in allocation order. The control task
proves the pointers, ready bits, slot counts, full flags, read stage, output stage, queue and
arbiter pointer as functions of these numbers. The order task follows one result, chosen by two
free inputs that hold its source and number for the whole run, and proves that its slot, the read
and output registers of the slots and the queue hold its value until it leaves as the oldest result
of its source. Because the choice is free, this covers every result. The progress task assumes the
control invariants and proves the service bound with k = 6.

The budget harness drives the budget unit of the key buffer alone. Pushes come only as the kind
that the admission flags of the cycle allow, one a cycle, and a release takes only a key that is
held, with the tenant, source and kind it was admitted with. The ``BUFFER`` fields are a register of
the harness, written under the rules of the register block: field ranges, a reserve sum of at most
8, no reserve change while the tenant holds a key, the raise rule with its margin of four, and
commits at least four cycles apart, as the write handshake allows. The harness keeps shadow counts
of the ordinary and headroom keys of every tenant and source, and the settings of the last three
cycles.

The budget proof is split in four tasks so that each stays small. The counts task checks that the
unit's counts, flags, copies of the settings and room tables follow the shadow, assuming the source
sums and the admission rules for past cycles only. The sums task proves the headroom sums of each
source, and the admission task the limit and conversion rules, each for the current cycle from the
counts. The pool task assumes all of these and checks the shared pool and the reserve budget. No
task assumes a property of the current cycle that is proved from it.

The induction of the counts task was still open after 11 minutes at k = 1, and that of the pool task
after 8 minutes at k = 4, so both run as bounded checks of 5 cycles. Five cycles from reset cannot
fill the shared pool, so the pool and reserve rules are proved only for the first keys. The
unbounded results of the sums and admission tasks rest on the counts invariants and hold only as far
as they do.

=============  ===========================================================  ======================  =======
Unit           Property                                                     Result                  Time
=============  ===========================================================  ======================  =======
Scheduler      grant rules, update slot spacing, fence and flip counts      unbounded, k = 2        37 s
Scheduler      credit, weight and pointer invariants                        unbounded, k = 2        41 s
Scheduler      step lemmas of the credit and weight sums                    unbounded, k = 1        110 s
Scheduler      service bound S + 15 + U, weights 1 to 255                   unbounded, k = 1        100 s
Scheduler      covers: refill, flip, fence, gap, window with update slot    reached within 10       79 s
Reorder buf.   pointers, ready bits, counts, exact full flag, read and      unbounded, k = 2        88 s
               release order, stage and queue contents, stall rules
Reorder buf.   each result leaves with its filled value, oldest of its      unbounded, k = 2        62 s
               source first, none lost or duplicated
Reorder buf.   oldest ready result leaves within Sources + 3 cycles         unbounded, k = 6        76 s
Reorder buf.   covers: all slots taken, slot reused, stage full, wait,      reached within 14       84 s
               watched result leaving after its slot wrapped
Key buffer     free entry allocated, oldest entry popped, exact flags,      bounded, 5 cycles       72 s
               free count and empty flags against the shadow
Key buffer     covers: free list, refill pop, recirculate and pop           reached within 12       66 s
Key budget     counts, flags, settings copies and room tables against the    bounded, 5 cycles       50 s
               shadow counts
Key budget     headroom keys of each source within its headroom entries,    unbounded, k = 1        33 s
               headroom keys of each tenant within three over all sources,
               source counts and headroom flags
Key budget     ordinary keys rise only within the limit of three cycles     unbounded, k = 1        34 s
               ago, no ordinary admission while a headroom key is held
Key budget     shared entries within the pool for the reserves seen and     bounded, 5 cycles       50 s
               written, reserve always has budget, every key in an entry
Key budget     covers: conversion, headroom key on each source, reserve     reached within 8        29 s
               raise, limit cut while keys are held
=============  ===========================================================  ======================  =======

Every task runs on the yices solver through yosys-smtbmc. The times are wall-clock times of one
``make formal`` run with 4 jobs on a shared 8-core machine under heavy load, and the whole run took
113 s. The key-budget times are from one run of that unit's five tasks side by side
on the same machine (51 s in all), not from a whole ``make formal`` run.

The scheduler bound is proved for every weight from 1 to 255. Fences and flips are held off in the
bound tasks. Eligibility already comes from free inputs, so a pending flip only removes
first passes that the inputs can remove anyway.

The key-buffer lists are proved to a bound only. The harness carries the invariants for
k-induction (the ranks, next pointers, heads, second entries and tails of the lists), but the
induction did not close within the time-out at 16 entries or at 8. The bounded run leaves these
invariants out. Within 5 cycles the key buffer hands out no entry from the free list, because
entries are first taken in order after reset, so the reuse of freed entries is covered only in
simulation.

The admission rules of the key buffer are proved at the proof size only, partly to a bound as given
above. At the full size the checker of the budget unit carries the same rules into every simulation.
The list harness still takes the admission flags of the key buffer as given.

The proof size changes one detail of the shared count. A tenant resets to a reserve of 0 there, and
a raise to 4 leaves the keys that the tenant admits before admission sees the raise, three at most,
counted as shared, and their release under the new reserve does not give the entries back. The harness therefore checks that the unit's shared count is never below the keys beyond
the reserves, rather than equal to them. At the full size every reserve is at least 4 and a tenant
holds at most three keys while a reserve change reaches admission, so the count stays exact.

RAM pins under reset
~~~~~~~~~~~~~~~~~~~~

Zero-delay simulation cannot show a reset that lands just before a clock edge, so the pin rules of the
index RAM and the bucket banks (design description, section Reset and the memories) are checked over
the netlist by a SAT check of Yosys (``formal/pac_ram_reset.tcl``), run by ``make formal`` in V4 and
V6. It reads the flattened ``pac_top`` at the layout's reduced sizes with the macros as black boxes,
keeps the logic that feeds the enable, write, address and write data pins of every macro of the index
stage and the bucket match, and leaves every register output free, reachable or not. The registers
with an asynchronous reset and their reset values are taken from the netlist, and each of their bits
gets a force input of its own, because the reset reaches each flop at its own time. For each macro,
comparing the pins with no bit forced against the pins with any set of bits forced, it proves that

- with every such bit forced, a macro whose enable was high has enable and write low or keeps its
  write pin, address and write data,
- a reset never raises the write pin,
- a reset never raises the enable while the write pin is high,
- a reset never changes the address or write data of a write,
- a reset never changes the write pin, so no write is dropped and no row is split between its macros.

Each property also checks that its premise can occur, and the check fails on a property that is not
proved, on a vacuous one, on a latch or memory in front of the pins, on ``rst_n`` reaching a pin
through logic alone, and on a report that lacks a row for any macro and property. A write pin decoded
from the slot kind fails the last property on every macro. The 20 macros of each variant give 100
properties, all proved, in 17 to 48 s (V4) and 21 to 64 s (V6) of ``make formal``, by the load of
the machine. The check looks at settled values within one cycle, so glitches of the synthesized enable
and address logic are not covered (see the known issues).

Coverage
--------

The simulator counts no line or branch coverage, so we measure it in Verilator. ``make coverage``
builds every testbench of its test set with ``--coverage-line --coverage-user``, runs the tests, merges
the data of each variant with ``verilator_coverage`` and reports each unit and the total. It fails when
line or branch coverage of either variant is below 90%, when a cover point of the plan below is not
hit in either variant, when a build or run fails and when a run leaves no coverage data. The report,
the merged data and sources annotated with their counts are written to ``build/coverage``.

What is counted
~~~~~~~~~~~~~~~

Verilator 5.052 writes two kinds of code points under ``--coverage-line``, and we count each kind on
its own.

- Line points: one for each straight run of statements in a procedural block, one for each case item
  (the default included) and one for each arm of an ``if`` that has an ``else``.
- Branch points: two for each ``if`` without an ``else`` (taken and not taken) and two for each ``?:``,
  one per arm, in procedural code and in continuous assignments alike.

Together they count every arm of every decision. A continuous assignment without ``?:`` carries no
point, so ``pac_top`` does not appear. A point counts once for each source location, whichever
testbench and whichever parameter set reached it, and it is covered when any run of the variant
reaches it. Verilator 5.052 gives the functions of ``pac_pkg`` no points.

The testbench, the bound checkers and the memory macro models are left out. Their files are turned
off at build time, and every exclusion is listed with its reason in ``dv/coverage/exclusions.txt``.
There are no exclusions inside the RTL.

Test set
~~~~~~~~

The coverage set is ``dv/coverage/tests.txt``. It holds every test of the top-level testbench in the
test list that is not a known failure (84 runs with the unit tests below), and the tests of the unit
testbenches of the register block, the key buffer and the reorder buffer, which reach error paths and
random start states directly. The other unit testbenches are left out to save their builds. Before the
rework of the key buffer, ingress, reorder buffer and register block, the top-level tests alone reached
every point of the units those testbenches cover (``make coverage`` with ``COV_TESTS`` listing the
top-level tests).

The builds take most of the time. A coverage build of ``tb_top`` takes about 15 minutes of processor
time, while a test runs in 2 to 40 s. From scratch, with 6 jobs on the 8-core machine shared with
other jobs, the target took 811 s and 3,532 s of processor time, which puts it at about 8 to 10
minutes on an idle machine. Verilator skips the build of a testbench whose sources have not changed,
so a second run takes little more than the tests.

Results
~~~~~~~

The figures below are from ``make coverage`` on the current design, in counts of points covered out
of points present. Line coverage is 99.5% in both variants, and branch coverage is 99.8% in V4 and
99.6% in V6.

=====================  =======  =========  =======  =========
Unit                   V4 line  V4 branch  V6 line  V6 branch
=====================  =======  =========  =======  =========
``pac_bucket_match``   30/30    48/48      30/30    48/48
``pac_counters``       9/9      14/14      9/9      14/14
``pac_index_stage``    7/7      12/12      7/7      12/12
``pac_ingress``        4/4      0/0        4/4      0/0
``pac_key_budget``     74/76    43/44      74/76    43/44
``pac_key_buffer``     25/25    54/54      25/25    54/54
``pac_key_select``     10/10    12/12      10/10    12/12
``pac_pass_sched``     25/25    34/34      25/25    34/34
``pac_ram_1r1w``       4/4      2/2        4/4      2/2
``pac_ram_sp``         4/4      2/2        4/4      2/2
``pac_regs``           93/93    72/72      93/93    71/72
``pac_reset_sync``     1/1      2/2        1/1      2/2
``pac_result_rob``     41/41    54/54      41/41    54/54
``pac_rr_arbiter``     2/2      4/4        2/2      4/4
``pac_rule_match``     5/5      2/2        5/5      2/2
``pac_skid_buffer``    7/7      10/10      7/7      10/10
``pac_spill_table``    38/38    38/38      38/38    38/38
``pac_update_engine``  36/36    48/48      36/36    48/48
Total                  415/417  451/452    415/417  450/452
=====================  =======  =========  =======  =========

The points missed cannot be reached:

- The clamp of the free shared count in ``pac_key_budget`` saturates at 63, but with every
  ``RESERVE`` at least 4 the shared pool never holds more than 52 entries (one line and one branch in
  each variant).
- The shift of the limit copies in ``pac_key_budget`` from one stage to the next, a loop with no
  iteration at the package's budget delay, where the copy is one stage long (one line in each
  variant).
- The branch of the ``SELECT`` write check in ``pac_regs`` that refuses a position with spare bits
  set, in V6, whose positions have no spare bits.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties. Those seen at the ports of ``pac_top`` are in
``tb_coverage``, bound into the top-level testbench. Those that need signals inside the engine are in
``dv/coverage/pac_cover_points.sv``, bound to the units from outside and built only for coverage. The
list the target checks, with the plan item of each point, is ``dv/coverage/cover_points.txt``. A point
must be hit in both variants.

======================================================  ======  =====================  ===================================================================
Plan item                                               Points  Names                  Tests that hit them (seeds V4, V6)
======================================================  ======  =====================  ===================================================================
Chains of one to four rows for each tenant              64      ``chain_*``            ``top_throughput_backlogged`` (61, 70)
Spill and bucket hits of equal priority, either winner  2       ``tie_*_wins``         ``top_spill_tie`` (7, 22)
Two spill hits of equal priority                        1       ``tie_spill_entries``  ``top_slot_load_spill_ties`` (121, 122)
Every result status (HIT, MISS, DISABLED, ERROR)        4       ``status_*``           ``top_lookup_error`` (13, 28)
Every update command                                    6       ``command_*``          ``top_mask_change`` (41, 42) and ``top_slot_load_spill_ties``
Every error status bit                                  7       ``error_*``            ``top_update_malformed`` (9, 24) and ``top_lookup_error``
Flow-off raised, and a key taken in flow-off            2       ``xoff_*``             ``top_chain_last_slot`` (5, 20)
Headroom key admitted, headroom of a source used up     2       ``headroom_*``         ``top_chain_last_slot`` (5, 20)
Every reorder slot of a source taken, each source       4       ``rob_full_*``         ``top_mixed_chains_order`` (68, 71)
Fence and flip while the tenant has keys in the buffer  2       ``*_in_traffic``       ``top_register_errors`` (10, 25) and ``top_reset_traffic`` (11, 26)
Reset during a transfer on each port                    5       ``reset_*``            ``top_reset_each_port`` (88, 92)
======================================================  ======  =====================  ===================================================================

Every point was hit in both variants in the run above. ``SLOT_WRITE`` and a tie between two spill
entries in V6 were hit by no test of the list, so ``top_slot_load_spill_ties`` was added. It writes
its rows by ``SLOT_WRITE`` alone and places two spill copies of every other bucket rule with the rule's
priority, one index below it and one above. The points count these events:

- A chain point is a first pass that leaves the index stage with a valid, well-formed entry of the
  given length.
- A command point is an update slot that retires with the command (``EPOCH_FLIP`` and ``FENCE`` when
  the scheduler takes them).
- An error point is a pulse of the error bit from the update engine, and ``LOOKUP`` is an ERROR result
  leaving the pipeline.
- A reset point is a reset asserted while its port has a transfer under way. A register access is
  under way from its first handshake or offer until its response is taken, and an update command
  from its first beat to its last.

Planted faults
--------------

The planted faults, their table and the rules of ``make mutants`` are given in
``dv/mutants/README.rst``. Rows M38 and M40 name the front and match unit tests. We also ran them
against top-level tests, with the row's test changed in a copy of the table, and these tests kill
them in both variants:

- ``top_chain_last_row_v4_s171`` and ``_v6_s172`` kill M38, and so does
  ``top_reduced_chain_last_row_v4_s175`` at 512 rows. Every index entry of the tenant points
  at a chain of one to four rows that ends on row ``BUCKET_ROWS - 1``, so every ``INDEX_WRITE`` has
  ``pointer + length = BUCKET_ROWS``. Each probe key walks its whole chain and is decided by the last
  row and the spill, and the ``PASS`` counter must equal the passes of the walks. Under M38 every key
  of the tenant returned ERROR.
- ``top_spill_last_four_v4_s173`` and ``_v6_s174`` kill M40. Four spill rules of one tenant, in two
  pairs of equal priority, sit in entries 60 to 63, then there in reverse order, then in entries 12,
  29, 46 and 63. Keys match every subset of them beside bucket rules above, between and below their
  priorities, and the other entries hold rules of another tenant or rules that never match. Under
  M40 the spill hits of those entries were lost, and the spill table's bound checker failed as well.

Connection tracker
------------------

The tracker has its own top-level testbench in ``dv/conntrack/`` and one unit testbench, for the track and stash units, in ``dv/conntrack/unit/track/``. Both were written from the tracker's specification and the units' ports, and neither reads an RTL body.

- The reference model (``pac_ct_tb_pkg``) is a map from canonical key to connection (tenant, 5-tuple, originator, state, stamp and flush epoch) with the TCP table, the create and limit rules, aging, flush and the mailbox, and no hashing for lookups. It mirrors the tick from the register writes and checks the mirror against ``TICK``. Where an outcome depends on timing the specification leaves open (a tick that advances while a key is in flight, a register change or a ``FLUSH`` among keys in flight), it accepts either outcome and learns from the result. It learns removals from the event port, or from ``EVENTS_DROPPED`` where events were dropped.
- ``FULL`` depends on placement, so the model computes both rows of a create with the Toeplitz hash of the secret keys the test wrote and accepts ``FULL`` only where both rows could be full of connections that hash to them. The same hash lets tests build collisions.
- ``tb_ct_model_selftest`` checks the model alone: the hash against a second formulation and published test values, the TCP table cell by cell, the port words and the register rules.
- ``tb_ct_top`` runs at 1,024 rows per way, and ``tb_ct_top_full`` at the full size for the capacity tests. Every test prints its measured figures as ``FIGURE`` lines, and the targets are checked against the specification's figures.
- The unit testbench drives the track and stash units with the rows of a small table it keeps itself, one op per cycle on colliding rows, and compares every result, reply, move outcome, event, row write, stash write, count and charge with its own serial model of rows and stash, which does hold the placement.
- ``ct_model_queue_at_merge_v4_s210`` to ``ct_model_create_beside_dead_v4_s215`` are the cases of the pipeline model's broken variants (doc/conntrack/model.rst), one directed test each. ``ct_model_v4_s101`` and ``_v6_s102`` run the model self-test.
- The tracker's planted faults are in ``dv/mutants/ct_mutants.tsv`` (see ``dv/mutants/README.rst``). All 30 are killed by their named tests.
