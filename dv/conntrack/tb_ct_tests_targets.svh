// IDLE LATENCY
task automatic test_latency();
  ct_conn_t c;
  longint worst;
  int tags[$];
  start();
  for (int i = 0; i < 200; i++) begin
    ct_key_t k;
    if (i % 4 == 0) c = random_conn(random_below(16), random_below(3) ? 6 : 17);
    k = guided_key(c);
    tags.push_back(send(k));
    drain(1000);
    repeat (10 + random_below(20)) @(posedge clk);
  end
  worst = 0;
  foreach (tags[i]) begin
    longint latency;
    latency = u_board.seen_rv[tags[i]] - u_board.seen_hs[tags[i]];
    if (latency > worst) worst = latency;
  end
  figure("idle_latency_max_cycles", worst);
  ct_check(worst <= 20, $sformatf("idle latency up to %0d cycles, the specification's limit is 20", worst));
endtask

// ONE FLOW AT FULL RATE
task automatic test_one_flow();
  ct_conn_t c;
  int first;
  int last;
  int keys;
  real rate;
  keys = 4000;
  start();
  c = random_conn(5, 6);
  void'(send(conn_key(c, 0, FlagSyn, 1'b1)));
  void'(send(conn_key(c, 1, FlagSyn | FlagAck, 1'b0)));
  void'(send(conn_key(c, 0, FlagAck, 1'b0)));
  drain();
  u_keys.hold = 1'b1;
  first = next_tag;
  for (int i = 0; i < keys; i++) last = send(conn_key(c, random_below(2), FlagAck, 1'b0));
  u_keys.hold = 1'b0;
  drain();
  rate = real'(keys) / real'(u_board.seen_hs[last] - u_board.seen_hs[first] + 1);
  figure("one_flow_keys_per_cycle", rate);
  ct_check(rate >= 0.90, $sformatf("one flow at %0.3f keys per cycle, the specification's target is 0.90", rate));
endtask

// LOADED TABLE
// The table 85% full, keys offered every cycle: 5% open new connections, 5% reset old ones, the rest are
// packets of established connections in both directions. Closed connections age out in a tick.
task automatic test_loaded_traffic();
  ct_conn_t live[$];
  int target;
  longint start_cycle;
  longint start_results;
  longint full_before;
  real rate;
  real load;
  target = (u_board.model.capacity * 85) / 100;
  start(1'b0, 16);
  reg_write(RegTimeout + 4 * StClose, 1);

  // fill
  while (u_board.model.total_entries() + u_keys.waiting() / 3 < target) begin
    ct_conn_t c;
    c = random_conn(random_below(16), 6);
    void'(send(conn_key(c, 0, FlagSyn, 1'b1)));
    void'(send(conn_key(c, 1, FlagSyn | FlagAck, 1'b0)));
    void'(send(conn_key(c, 0, FlagAck, 1'b0)));
    live.push_back(c);
    while (u_keys.waiting() > 64) @(posedge clk);
  end
  drain();
  for (int i = live.size() - 1; i >= 0; i--) if (model_state(live[i]) != StEstablished) live.delete(i);
  load = real'(u_board.model.total_entries()) / real'(u_board.model.capacity);
  figure("loaded_fill_load", load);
  full_before = 0;
  for (int t = 0; t < TenantCount; t++) full_before += u_board.model.status_count[StatusFull][t];

  // 100,000 cycles with keys always waiting
  start_cycle = cycle;
  start_results = u_board.results;
  fork
    begin
      while (cycle - start_cycle < 100000) begin
        int pick;
        int what;
        what = random_below(100);
        pick = random_below(live.size());
        if (what < 5) begin
          ct_conn_t c;
          c = random_conn(random_below(16), 6);
          void'(send(conn_key(c, 0, FlagSyn, 1'b1)));
          live.push_back(c);
        end else if (what < 10 && live.size() > 0) begin
          void'(send(conn_key(live[pick], random_below(2), FlagRst, 1'b0)));
          live.delete(pick);
        end else if (live.size() > 0) begin
          void'(send(conn_key(live[pick], random_below(2), FlagAck, 1'b0)));
        end
        while (u_keys.waiting() > 32) @(posedge clk);
      end
    end
  join
  rate = real'(u_board.results - start_results) / real'(cycle - start_cycle);
  drain();
  load = real'(u_board.model.total_entries()) / real'(u_board.model.capacity);
  figure("loaded_keys_per_cycle", rate);
  figure("loaded_end_load", load);
  begin
    longint fulls;
    fulls = 0;
    for (int t = 0; t < TenantCount; t++) fulls += u_board.model.status_count[StatusFull][t];
    figure("loaded_full_results", fulls - full_before);
  end
  ct_check(rate >= 0.70, $sformatf("%0.3f keys per cycle with the table 85%% full, the specification's target is 0.70",
                                  rate));
endtask

// LOAD AT THE FIRST FULL
// Creates of random connections over the 16 tenants, one at a time: each waits for the previous result and
// for STASH_USED to read 0, or for 1,000 cycles after the previous create while it does not. A create with
// fewer than four other connections of its way-0 or way-1 row cannot have gone to the stash, so STASH_USED is
// read only after a create that could have, while it was last seen above 0, and every 1,024th create, when
// it must read 0. The specification measures its capacity target at full rate, so this paced run is a
// measurement beside it, held to the same 0.95.
task automatic test_first_full();
  logic [31:0] data;
  longint handshake;
  real load;
  int pushed;
  int polls;
  int waits;
  bit stash_clean;
  start();
  stash_clean = 1'b1;
  pushed = 0;
  polls = 0;
  waits = 0;
  while (u_board.first_full_entries < 0 && pushed < u_board.model.capacity + 1000) begin
    ct_conn_t c;
    canon_t k;
    bit could_stash;
    int tag;
    c = random_conn(random_below(16), random_below(4) ? 6 : 17);
    k = conn_canon(c);
    could_stash = u_board.model.rows_could_be_full(k, conn_row(c, 0), conn_row(c, 1), k, 1'b0);
    tag = send(conn_key(c, 0, FlagSyn, 1'b1));
    pushed++;
    while (u_keys.waiting() != 0 || u_board.outstanding() != 0) @(posedge clk);
    handshake = u_board.seen_hs[tag];
    if (could_stash) stash_clean = 1'b0;
    if (!stash_clean || pushed % 1024 == 0) begin
      bit clean_before;
      clean_before = stash_clean;
      do begin
        reg_value(RegStashUsed, data);
        polls++;
        if (clean_before)
          ct_check(data == 0, $sformatf("STASH_USED %0d at cycle %0d, no create since it read 0 could have gone there",
                                        data, cycle));
      end while (data != 0 && cycle - handshake < 1000);
      stash_clean = data == 0;
      if (data != 0) waits++;
    end
  end
  drain();
  ct_check(u_board.first_full_entries >= 0, $sformatf("no FULL after %0d creates", pushed));
  load = real'(u_board.first_full_entries) / real'(u_board.model.capacity);
  figure("first_full_load", load);
  figure("first_full_connections", u_board.first_full_entries);
  figure("first_full_cycle", u_board.first_full_cycle);
  figure("first_full_stash_polls", polls);
  figure("first_full_stash_waits", waits);
  reg_value(RegMoves, data);
  figure("first_full_moves", data);
  reg_value(RegWalkLimits, data);
  figure("first_full_walk_limits", data);
  ct_check(load >= 0.95, $sformatf("load %0.4f at the first FULL with paced creates, below 0.95", load));
endtask

// FIRST FULL AT FULL RATE
// The same creates offered every cycle, as the specification's capacity target is measured. Every FULL is also
// checked against the placement rule by the model.
task automatic test_first_full_rate();
  real load;
  int pushed;
  int gap;
  longint fulls;
  start();
  // a slower offered rate, for diagnosis only
  if ($value$plusargs("gap_percent=%d", gap)) u_keys.gap_percent = gap;
  pushed = 0;
  while (u_board.first_full_entries < 0 && pushed < u_board.model.capacity + 1000) begin
    void'(send(conn_key(random_conn(random_below(16), random_below(4) ? 6 : 17), 0, FlagSyn, 1'b1)));
    pushed++;
    while (u_keys.waiting() > 48) @(posedge clk);
  end
  drain();
  ct_check(u_board.first_full_entries >= 0, $sformatf("no FULL after %0d creates", pushed));
  fulls = 0;
  for (int t = 0; t < TenantCount; t++) fulls += u_board.model.status_count[StatusFull][t];
  ct_check(u_board.model.mismatches == 0, $sformatf("%0d results the model does not allow",
                                                    u_board.model.mismatches));
  load = real'(u_board.first_full_entries) / real'(u_board.model.capacity);
  figure("first_full_rate_load", load);
  figure("first_full_rate_connections", u_board.first_full_entries);
  figure("first_full_rate_cycle", u_board.first_full_cycle);
  figure("first_full_rate_full_results", fulls);
  begin
    logic [31:0] data;
    reg_value(RegStashUsed, data);
    figure("first_full_rate_stash_used_after", data);
    reg_value(RegMoves, data);
    figure("first_full_rate_moves", data);
    reg_value(RegWalkLimits, data);
    figure("first_full_rate_walk_limits", data);
  end
  ct_check(load >= 0.95, $sformatf("load %0.4f at the first FULL, the specification's target is 0.95", load));
endtask

// TENANT ISOLATION
// Tenant 0 creates at full rate past its limit and its stash cap. It first fills both rows of one row pair
// with its own connections, and a quarter of its later creates aim at that pair, so they reach the stash and
// then FULL, while the rest are random and reach LIMIT. Tenants 1 to 15 create random connections, 20% of the
// keys, and stay below their limits. Below 0.95 load none of them may get FULL or LIMIT.
task automatic test_isolation();
  int victim_bad;
  int victim_creates;
  int aggressor_limit;
  int victim_limit;
  int row0;
  int row1;
  int first_victim_tag;
  int last_victim_tag;
  int charge_max;
  real load;
  real max_load;
  real victim_first_bad;  // load when a victim first met FULL or LIMIT
  longint victim_first_bad_cycle;
  bit lookups_only;
  logic [31:0] data;
  aggressor_limit = u_board.model.capacity / 4;
  victim_limit = (u_board.model.capacity * 6 / 10) / 15;
  start();
  reg_write(RegLimit, aggressor_limit);
  for (int t = 1; t < TenantCount; t++) reg_write(RegLimit + 4 * t, victim_limit + 10);

  // the aggressor's full row pair
  row0 = random_below(ROWS_PER_WAY);
  row1 = random_below(ROWS_PER_WAY);
  for (int i = 0; i < 2 * SlotsPerRow; i++)
    void'(send_expect(conn_key(conn_with_rows(0, 17, row0, row1), 0, 0, 1'b1), StatusNew, StUnreplied));
  drain();

  victim_creates = 0;
  first_victim_tag = -1;
  last_victim_tag = -1;
  max_load = 0.0;
  victim_first_bad = -1.0;
  victim_first_bad_cycle = -1;
  charge_max = 0;
  // the aggressor's keys can be made lookups of absent connections, for diagnosis only
  lookups_only = $test$plusargs("aggressor_lookups");
  while (victim_creates < 15 * victim_limit) begin
    if (random_below(5) != 0) begin
      ct_conn_t c;
      if (random_below(4) == 0) c = conn_with_rows(0, 6, row0, row1);
      else c = random_conn(0, 6);
      void'(send(conn_key(c, 0, FlagSyn, !lookups_only)));
    end else begin
      int t;
      t = 1 + victim_creates % 15;
      last_victim_tag = send(conn_key(random_conn(t, random_below(2) ? 6 : 17), 0, FlagSyn, 1'b1));
      if (first_victim_tag < 0) first_victim_tag = last_victim_tag;
      victim_creates++;
    end
    while (u_keys.waiting() > 48) @(posedge clk);
    load = real'(u_board.model.total_entries()) / real'(u_board.model.capacity);
    if (load > max_load) max_load = load;
    if (victim_first_bad < 0.0) begin
      int bad;
      bad = 0;
      for (int t = 1; t < TenantCount; t++)
        bad += u_board.model.status_count[StatusFull][t] + u_board.model.status_count[StatusLimit][t];
      if (bad != 0) begin
        victim_first_bad = load;
        victim_first_bad_cycle = cycle;
      end
    end
    if (victim_creates % 1000 == 500) begin
      reg_value(RegStashCharge, data);
      if (int'(data) > charge_max) charge_max = int'(data);
    end
  end
  drain();
  reg_value(RegStashCharge, data);
  if (int'(data) > charge_max) charge_max = int'(data);

  victim_bad = 0;
  for (int t = 1; t < TenantCount; t++)
    victim_bad += u_board.model.status_count[StatusFull][t] + u_board.model.status_count[StatusLimit][t];
  begin
    longint victim_full;
    victim_full = 0;
    for (int t = 1; t < TenantCount; t++) victim_full += u_board.model.status_count[StatusFull][t];
    figure("isolation_victim_full", victim_full);
    figure("isolation_victim_first_full_or_limit_load", victim_first_bad);
    figure("isolation_victim_first_full_or_limit_cycle", victim_first_bad_cycle);
  end
  figure("isolation_victim_keys_per_cycle", real'(victim_creates) / real'(u_board.seen_hs[last_victim_tag] -
                                                                           u_board.seen_hs[first_victim_tag] + 1));
  figure("isolation_max_load", max_load);
  figure("isolation_victim_full_or_limit", victim_bad);
  figure("isolation_aggressor_limit", u_board.model.status_count[StatusLimit][0]);
  figure("isolation_aggressor_full", u_board.model.status_count[StatusFull][0]);
  figure("isolation_aggressor_stash_charge_max", charge_max);
  ct_check(max_load < 0.95, $sformatf("the test reached load %0.3f, its own bound is 0.95", max_load));
  ct_check(u_board.model.status_count[StatusLimit][0] > 0, "the aggressor never reached its limit");
  ct_check(u_board.model.status_count[StatusFull][0] > 0, "the aggressor never met FULL past its stash cap");
  ct_check(charge_max == StashCap, $sformatf("STASH_CHARGE[0] up to %0d, the aggressor should hold its cap of %0d",
                                             charge_max, StashCap));
  ct_check(victim_bad == 0, $sformatf("%0d FULL or LIMIT results for tenants below their limits at load under 0.95",
                                      victim_bad));
endtask

// AGING
// One tick every 4 cycles with short timeouts. Idle connections are probed around their expiry; every
// removal is checked against the timeout and the one-pass bound.
task automatic test_aging();
  ct_conn_t conns[$];
  longint pass_bound;
  logic [31:0] passes_before;
  longint pass_start;
  int tick_cycles;
  tick_cycles = (ROWS_PER_WAY * 64 + 16383) / 16384;
  if (tick_cycles < 4) tick_cycles = 4;
  pass_bound = longint'(ROWS_PER_WAY) * (16 + 4 * 4 + 32);
  start(1'b0, tick_cycles);
  for (int s = 0; s < StateCount; s++) reg_write(RegTimeout + 4 * s, 20 + random_below(40));
  reg_write(RegTimeout + 4 * StClose, 0);

  // connections in every state, created over time
  for (int round = 0; round < 12; round++) begin
    for (int i = 0; i < 30; i++) begin
      ct_conn_t c;
      c = random_conn(random_below(16), random_below(3) ? 6 : 17);
      conns.push_back(c);
      void'(send(conn_key(c, 0, FlagSyn, 1'b1)));
      repeat (random_below(5)) void'(send(guided_key(c)));
    end
    drain();
    // refresh some and probe others, across their expiry
    repeat (40) begin
      repeat (random_below(4 * tick_cycles)) @(posedge clk);
      for (int j = 0; j < 8; j++) begin
        ct_conn_t c;
        ct_key_t k;
        c = conns[random_below(conns.size())];
        k = guided_key(c);
        if (random_below(2)) k.create = 1'b0;
        void'(send(k));
      end
    end
    drain();
  end

  // everything idles out within one pass after its timeout; two whole passes are timed meanwhile
  begin
    longint change_edge[3];
    logic [31:0] passes;
    int changes;
    reg_value(RegScanPasses, passes_before);
    pass_start = cycle;
    changes = 0;
    while (changes < 3 && cycle - pass_start < 4 * pass_bound) begin
      reg_value(RegScanPasses, passes);
      if (passes != passes_before) begin
        change_edge[changes] = cycle;
        changes++;
        passes_before = passes;
      end
    end
    ct_check(changes == 3, $sformatf("only %0d scan passes ended in %0d cycles", changes, cycle - pass_start));
    if (changes == 3) begin
      real per_pass;
      per_pass = real'(change_edge[2] - change_edge[0]) / 2.0;
      figure("aging_cycles_per_pass", per_pass);
      ct_check(per_pass >= real'(ROWS_PER_WAY * 16) - 16 && per_pass <= real'(pass_bound) + 16, $sformatf(
               "a scan pass took %0.1f cycles, the scanner's bounds give %0d to %0d", per_pass, ROWS_PER_WAY * 16,
               pass_bound));
    end
  end
  settle_events();
  figure("aging_removal_latency_max", u_board.model.removal_latency_max);
  figure("aging_removals", u_board.model.removals_seen);
  ct_check(u_board.model.removal_latency_count > 0, "no removal latency was measured");
  ct_check(u_board.model.removal_latency_max <= pass_bound + 64, $sformatf(
           "a dead connection waited %0d cycles for its removal, one pass is at most %0d",
           u_board.model.removal_latency_max, pass_bound));
  ct_check(u_board.model.total_entries() == 0, $sformatf("%0d expired connections were never removed",
                                                         u_board.model.total_entries()));
endtask

task automatic run_target_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "latency": begin
      watchdog(200000);
      test_latency();
    end
    "one_flow": begin
      watchdog(100000);
      test_one_flow();
    end
    "loaded_traffic": begin
      watchdog(400000);
      test_loaded_traffic();
    end
    "first_full": begin
      watchdog(4000000);
      test_first_full();
    end
    "first_full_rate": begin
      watchdog(2000000);
      test_first_full_rate();
    end
    "isolation": begin
      watchdog(600000);
      test_isolation();
    end
    "aging": begin
      watchdog(1500000);
      test_aging();
    end
    default: found = 1'b0;
  endcase
endtask
