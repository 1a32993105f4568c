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

Two methods choose the key bits from ``{src_addr, dst_addr}``. Only the low ``width`` positions form
the index, and the rest are filled with distinct positions so that every select field is defined.

- MSB takes the top bits of the two addresses, interleaved with the destination first. The split
  between destination and source bits is the one that forces the fewest rules into the spill, then
  needs the fewest rows, then is the most even.
- Information gain picks bits greedily by equation 5 of the reference. A wildcard bit counts on both
  sides and twice in the total, as in the paper. The gain of a bit is summed over the cells of the
  partition built so far, weighted by cell size, so a bit that repeats an earlier one gains nothing.

We depart from the paper in one point. The paper weighs a rule by two to the power of its wildcard
bits, which over 64 (V6 256) address bits lets the few widest rules decide every bit. We weigh a rule
by its replica count under the bits already chosen. Rules that pass the replication threshold leave
the statistics, and a bit is only taken while at most half of the spill entries go to such rules.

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
match at prefix and range edges, the rule-file parser, the ten-rule case (both methods at width 10,
with five keys whose results were worked out by hand), refusals of layouts the engine cannot hold, a
layout placed at an offset, and an empty set. It then builds ACL-style and firewall-style sets with
both methods, prints the statistics and the chosen positions, and ends with ``TEST PASSED tb_builder``.
The seed comes from ``+seed=N`` and the replication threshold from ``+threshold=N`` (default 16).

A single tenant cannot hold the largest set in 4,096 rows, because its rules alone fill every slot,
so that set is built against 8,192 rows as a sizing study. These builds must fit:

- ACL-style with information gain at every size.
- ACL-style with MSB at every size in V4, and at 1K in V6.
- Firewall-style at 1K (both methods in V4, information gain in V6) and at 8K with information gain in
  V4.

The other builds are reported and may be refused for capacity, but a self-check error always fails the
test.

Results at seed 1 (V4, 8 slots per row, threshold 16):

============  =====  ======  =====  ========  =======  ====  =====  ====  ==========
Set           Width  Method  Spill  Replicas  Largest  Mean  Rows   Fill  Result
============  =====  ======  =====  ========  =======  ====  =====  ====  ==========
ACL 1K        10     MSB     0      0         4        2.38  157    0.82  fits
ACL 1K        10     gain    2      395       1        1.00  167    0.99  fits
FW 1K         10     MSB     28     125       4        1.89  139    0.93  fits
FW 1K         10     gain    16     1,493     3        1.10  285    0.94  fits
ACL 8K        12     MSB     0      2,937     4        1.26  1,464  0.91  fits
ACL 8K        12     gain    0      2,209     2        1.02  1,350  0.95  fits
FW 8K         12     MSB     --     --        --       --    --     --    overflow
FW 8K         12     gain    52     7,421     4        1.37  2,069  0.90  fits
ACL 32K       14     MSB     0      11,943    4        1.28  5,880  0.92  8,192 rows
ACL 32K       14     gain    0      9,239     3        1.03  5,445  0.96  8,192 rows
FW 32K        14     MSB     --     --        --       --    --     --    1,265 to spill
FW 32K        14     gain    --     --        --       --    --     --    760 to spill
============  =====  ======  =====  ========  =======  ====  =====  ====  ==========

Results at seed 1 (V6, 4 slots per row, threshold 16):

============  =====  ======  =====  ========  =======  ====  =====  ====  ==========
Set           Width  Method  Spill  Replicas  Largest  Mean  Rows   Fill  Result
============  =====  ======  =====  ========  =======  ====  =====  ====  ==========
ACL 1K        11     MSB     0      294       4        1.64  366    0.89  fits
ACL 1K        11     gain    8      203       2        1.00  281    1.00  fits
FW 1K         11     MSB     --     --        --       --    --     --    overflow
FW 1K         11     gain    25     1,260     3        1.38  556    0.92  fits
ACL 8K        13     MSB     12     14,190    4        1.49  5,099  0.92  too many rows
ACL 8K        13     gain    10     2,432     3        1.04  2,601  0.98  fits
FW 8K         13     MSB     --     --        --       --    --     --    overflow
FW 8K         13     gain    39     6,225     4        1.95  4,051  0.86  too many rows
ACL 16K       14     MSB     37     13,055    4        1.56  7,528  0.92  8,192 rows
ACL 16K       14     gain    17     5,293     4        1.05  5,328  0.98  8,192 rows
FW 16K        14     MSB     --     --        --       --    --     --    overflow
FW 16K        14     gain    --     --        --       --    --     --    overflow
============  =====  ======  =====  ========  =======  ====  =====  ====  ==========

Information gain gives shorter chains and fewer rows than MSB on every set, because the generated
prefixes cluster in sites whose top bits MSB cannot split. An ACL-style V4 set of about 23K rules fits
one tenant in 4,096 rows at width 14. Firewall-style sets replicate far more, so at 32K (V4) and 16K
(V6) no layout exists with four-row chains and 64 spill entries.

The whole test takes about 15 s (V4) and 7 s (V6) in the simulator and about 24 s and 44 s in
Verilator, not counting the build.

