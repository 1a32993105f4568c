# Potomac-ACL

Potomac-ACL is a 16-tenant 5-tuple ACL classification engine for a 200 Gb/s multi-tenant edge-firewall chip. Each key makes one or more passes through a single in-order pipeline, one hash-partitioned bucket pass per cycle at a 450 MHz target on ASAP7. The first match by priority wins, results leave in per-source order, and rules are updated without stopping lookups. The V4 and V6 variants are built from one source.

This is release 1.0 of the engine. Every feature below is built and tested, every unit is laid out, and no data corruption or hang is known. The targets it misses are listed in `doc/known_issues.rst`. Beside it, the repository holds the first companion block, the connection tracker described under [Connection tracker](#connection-tracker), which is built and tested but not yet laid out.

```
 key x4 --> ingress --> key buffer (128 entries, per-tenant lists) --> pass scheduler (WDRR, update share)
               |                ^                                              |
               |                | next pass                                    v
               |          bucket match (8 banks, 3 compare stages) <-- index stage <-- key select
               |                |        ^                                    |
               |                |        +-------- spill table (64) <---------+
               v                v
          reorder buffers (2,048 slots per source) --> result

 update --> update engine --> update slots in the pipeline
 AXI4-Lite --> registers, counters, interrupt
```

## Features

- Four AXI4-Stream key sources, a shared 128-entry key buffer with per-tenant reserve, limit and xoff, three headroom entries per source for keys still in transit when xoff rises, and one key admitted per cycle.
- Interleaved weighted deficit round robin over the 16 tenants, charged per bucket pass, with a bounded share of update slots.
- Per-tenant key selection of 16 address bits in two epochs, a 64K-entry index partitioned by aligned regions, chains of one to four 8-slot buckets (4 slots in V6), and a 64-entry spill table merged by priority.
- Per-source reorder buffers of 2,048 slots (parameter `ROB_SLOTS`) in register-file macros, so chained keys still leave in arrival order and a flooding tenant takes no pass share from the tenants on its source.
- Update commands over a 256-bit AXI4-Stream port: row, slot, index and spill writes, per-tenant fences and epoch flips, with every command checked before it writes anything.
- AXI4-Lite registers with per-tenant 48-bit pass, hit, miss, backpressure and update-slot counters, and a C header in `sw/pac_regs.h`.

The interface is specified in `doc/interface.rst` and the design in `doc/design.rst`. `doc/verification.rst` describes the testbenches, `doc/model.rst` the protocol models, `doc/design_review.rst` the review of the plan, and `doc/known_issues.rst` lists what does not work yet.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Engine RTL, file lists `pac_v4.f` and `pac_v6.f`, macro simulation models, bound checkers, lint waivers, and the tracker's RTL, file lists and checkers in `rtl/conntrack/` |
| `dv/` | Unit testbenches, the top-level testbenches (the tracker's in `dv/conntrack/`), test lists and cases, planted faults, the coverage set and cover points |
| `formal/` | Proof harnesses and the `formal` target |
| `model/` | Protocol models of the engine and the tracker's pipeline model |
| `syn/` | Timing constraints, layout configuration and the layout report check |
| `sw/` | Register headers |
| `tools/` | Commands and versions of the simulator, synthesis and the other tools, see `tools/README.rst` |

## Running

`make lint test elab` is the test command. `.ci/run` installs what it needs and runs `make lint elab formal mutants test coverage`:

- `formal` runs SymbiYosys at the proof size (`formal/`). It proves the scheduler's service bound for every weight, the reorder buffer's order and progress, and the key budget's headroom sums and admission order by k-induction, and the key-buffer lists and the budget's counts and shared pool to a depth of 5 cycles. A SAT check over the reduced `pac_top` shows that a reset never changes a write pin of the index or bucket RAMs nor a write's address or data, so it can neither start, drop nor split a write.
- `mutants` applies the planted faults of `dv/mutants/mutants.tsv` (engine) and `dv/mutants/ct_mutants.tsv` (tracker), which are deliberate test bugs, to copies of the RTL and runs the test named for each.
- `coverage` measures line and branch coverage of the engine's RTL in Verilator and checks the cover points of the test plan. The tracker has no coverage measurement and no formal proof yet.

`make synth` (full-size synthesis at the slow corner, the engine and then the tracker; it fails unless both meet the clock), `make pnr` and `make model` (protocol models, and the tracker's pipeline model) run outside CI. Both blocks are far past 40,000 cells, so `make pnr` lays them out unit by unit, from one `syn/config.mk` and one SDC: the engine's eleven units and the tracker's eight, each in V4 and V6, at reduced sizes (512 bucket rows, 8K index entries and 128 reorder slots per source in the engine, 1024 rows per way in the tracker; units without a size parameter at full size), and the engine's reorder buffer also at full size in V4. It proves each routed netlist equal to its RTL, runs the synthesized reduced V4 `pac_top` and `pac_ct_top` each through one top-level test from unknown register values, and fails if any of these misses.

## Measured results

Every figure below was measured by the target named beside it on the current source. The test names are those of `dv/tests/tests.txt`.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Idle single-pass latency, key handshake to result valid | at most 20 cycles | 18 cycles (V4 and V6) | `make test`, `top_latency_v4_s4`, `_v6_s19` |
| Bucket passes per cycle, 16 tenants backlogged with one- to four-row chains | at least 0.97 | 0.9970 (V4 and V6) | `make test`, `top_throughput_backlogged_v4_s61`, `_v6_s70` |
| Lowest pass share of another tenant, four-pass flooder alone on its source, 100,000 cycles | at least 0.95 | 1.000 | `make test`, `top_fairness_flood_alone_v4_s62` |
| The same with the flooder sharing its source with three tenants | at least 0.95 | 1.000 | `make test`, `top_fairness_flood_shared_v4_s63` |
| The same with all 16 tenants on one source, flooder at limit 28 | at least 0.95 | 1.000, peak 1,601 results waiting on the source | `make test`, `top_fairness_all_one_source_v4_s101` |
| The same with the flooder at limit 28 sending on two and on four sources | at least 0.95, peak results waiting on a source within the bound P of 1,988 | 1.000 and 1.000, peaks 447 and 366 | `make test`, `top_fairness_flood_two_sources_v4_s102`, `top_fairness_flood_four_sources_v4_s103` |
| The same with the flooder at limit 28 on all four sources taking its headroom keys, the worst case of P | at least 0.95, peaks within P of 1,988, no head key held back with a reorder slot free | 1.000, peaks 478 (V4) and 488 (V6), none held back | `make test`, `top_fairness_headroom_four_sources_v4_s191`, `_v6_s192` |
| The same with the flooder's limit cut, and a reserve raised, in mid-flood | at least 0.95 | 1.002 and 1.000 | `make test`, `top_fairness_limit_cut_v4_s104`, `top_fairness_reserve_raise_v4_s105` |
| Cycles per rule insert under saturated traffic, builder-placed ACL rules | at most 64 | 18.2 (V4), 22.0 (V6) | `make test`, `top_insert_rate_v4_s81`, `_v6_s90` |
| The same for firewall-style rules | at most 64 | 29.6 | `make test`, `top_insert_rate_firewall_v4_s82` |
| Update slot spacing, back-to-back one-beat commands at `UPDATE_GAP` 2, 7 and 13, lookups idle and saturated | one slot every 7 cycles, or every `UPDATE_GAP` where larger | 7.00, 7.00 and 13.00 cycles (V4 and V6) | `make test`, `top_update_slot_spacing_v4_s216`, `_v6_s217` |
| Passes per cycle, all tenants on one source, one key in six with four passes | at least 0.97 | 0.9960 | `make test`, `top_single_source_chains_v4_s67` |
| Line and branch coverage of the RTL | at least 90% each | 99.5% and 99.8% (V4), 99.5% and 99.6% (V6), every point missed unreachable | `make coverage` |
| Full-size V4 synthesis at the slow corner, 450 MHz, slack by synthesis's layout estimate after its own sizing and buffering | no negative slack | 204,901 cells, met, worst path +17.1 ps (the bucket match's completion register to the key budget's conversion order) | `make synth` |
| Layout at reduced sizes, WC and BC corners, 450 MHz, unit port minimum delays that compose (25 ps in, 25 ps out) | routed, no DRC, no negative slack, equal to RTL | met by all 22 unit layouts (11 units, V4 and V6), worst setup +67.8 ps (V6 key buffer at WC), worst hold +6.5 ps (V6 spill table at BC) | `make pnr` |
| Layout of the full-size reorder buffer (2,048 slots per source, 64 register files), WC and BC corners, 450 MHz | routed, no DRC, no negative slack, equal to RTL | met, setup +422.9 ps (WC), hold +9.3 ps (BC), 0 DRC, proved equal | `make pnr`, block `v4/pac_result_rob_full` |
| Synthesized reduced V4 netlist from unknown register values | passes one top-level test, every control output known after reset | `single_tenant` passes, 8,920 cycles checked | `make pnr` |

The unit figures of the layout are in `doc/design.rst`, and the open items in `doc/known_issues.rst`.

## Connection tracker

The connection tracker (`pac_ct_top`) is the first companion block of the engine and is usable alone. It keeps one entry per connection of the 16 tenants in a table of two Toeplitz-hashed ways of four-slot rows and a 32-entry stash, tracks TCP state in both directions, ages connections out with a background scanner, and moves stash entries into the table with hardware cuckoo walks. Every key, mailbox command, move and scan is an op in one in-order pipeline that issues one op per cycle at 450 MHz and never stalls after issue. The V4 and V6 variants are built from one source (`rtl/conntrack/pac_ct_v4.f`, `pac_ct_v6.f`), and `ROWS_PER_WAY` is a top-level parameter.

```
 key --> ingress (canonical key, two keyed hashes) --+
 mailbox (AXI4-Lite) --> ingress --------------------+--> op scheduler <-- cuckoo engine (MOVE), aging (SCAN)
                                                           |
             table: 2 ways x 4 banks, write queues, forwarding of row images
                                                           |
             track + stash: match, expiry, TCP state, limits, one-stage decision
                                                           |
             commit --> result (key order)   events (removed connections)   mailbox status
```

- One AXI4-Stream key port taking one key per cycle, results in key order with status `HIT`, `NEW`, `MISS`, `INVALID`, `FULL` or `LIMIT`, direction and state.
- 65,568 connections in V4 and 32,800 in V6 at the default sizes, placed in way 0, way 1 or the stash, with a per-tenant stash charge cap of two and cuckoo walks of up to `MAX_WALK` moves.
- The TCP state table of both directions without sequence checks, and two states for other protocols.
- Aging by a 16-bit tick with a timeout per state, a scanner that removes every dead connection within one pass, per-tenant flush epochs, and an event port with a 16-event queue whose drops are counted.
- Per-tenant connection limits and counts, a mailbox for `LOOKUP`, `INSERT`, `DELETE` and `FLUSH`, and per-tenant result counters. The register header is `sw/pac_ct_regs.h`.

The interface is specified in `doc/conntrack/interface.rst` and the design in `doc/conntrack/design.rst`, with its pipeline model in `doc/conntrack/model.rst`. `make lint`, `make test`, `make elab` and `make mutants` cover both blocks in both variants. The tracker's planted faults are in `dv/mutants/ct_mutants.tsv`.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Idle latency, key handshake to result valid | at most 20 cycles | 13 cycles (V4 and V6) | `make test`, `ct_latency_v4_s121`, `_v6_s122` |
| Keys per cycle, one TCP flow offered every cycle | at least 0.90 | 0.9385 (V4 and V6) | `make test`, `ct_one_flow_v4_s123`, `_v6_s124` |
| Keys per cycle, table 85% full, 5% creating, both directions, default scan pace, 100,000 cycles | at least 0.70 | 0.857 (V4), 0.845 (V6) | `make test`, `ct_loaded_traffic_v4_s125`, `_v6_s126` |
| Load at the first `FULL`, random creates offered every cycle, full size | at least 0.95 | missed: 0.606 (V4), 0.692 (V6) | `make test`, `ct_first_full_rate_v4_s156`, `_v6_s157` |
| The same with each create offered after the previous result and once the stash is empty (no target) | | 0.968 (V4), 0.966 (V6) | `make test`, `ct_first_full_v4_s127`, `_v6_s128` |
| `FULL` or `LIMIT` for tenants below their limits beside a tenant creating past its limit and stash cap, table under 0.95 load | none | missed: the first such `FULL` at load 0.826 (V4, 15 results) and 0.844 (V6, 3 results) | `make test`, `ct_isolation_v4_s129`, `_v6_s130` |
| Aging: no `HIT` past the timeout plus one tick, no removal within the timeout, every expired connection removed within one scan pass | as stated | met, longest wait for removal 16,325 cycles against a pass of 16,384 | `make test`, `ct_aging_v4_s131`, `_v6_s132` |
| Planted faults, deliberate test bugs | every one killed or waived | 30 of 30 killed | `make mutants` |
| Full-size V4 synthesis at the slow corner, 450 MHz, slack by synthesis's layout estimate | no negative slack | 210,779 cells with 112 RAM macros, met with 11 ps to spare, worst path in the track unit (the op ahead to the victim's expiry term) | `make synth` |
| Layout of the eight units, the five with `ROWS_PER_WAY` at 1024 rows per way and the other three at full size, V4 and V6, WC and BC corners, 450 MHz | routed, no DRC, no negative slack, equal to RTL | met by all 16 unit layouts, worst setup +31.7 ps (V4 track unit at WC), worst hold +16.7 ps (V4 register block at BC) | `make pnr` |
| Synthesized reduced V4 tracker netlist from unknown register values | passes one top-level test, every control output known after reset | `smoke` passes, 1,200 cycles checked | `make pnr` |

The unit figures of the tracker's layout are in `doc/conntrack/design.rst` (section Layout).
