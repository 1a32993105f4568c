  // ISOLATION TESTS
  string isolation_test_names[$] = '{
      "fairness_all_one_source",
      "fairness_flood_two_sources",
      "fairness_flood_four_sources",
      "fairness_headroom_four_sources",
      "fairness_limit_cut",
      "fairness_reserve_raise",
      "weight_one_flooder",
      "minimum_tenant_served"
  };

  localparam int FloodWindow = 100000;
  localparam int FloodWarmup = 3000;
  localparam int FloodBacklog = 48;
  localparam int NeighbourBacklog = 16;
  localparam int RampCycles = 500;  // a tenant that starts sending is measured from this many cycles on

  longint part_passes[2][TenantCount];
  longint part_cycles[2];

  // FLOOD PLAN
  // Every tenant is loaded with the mixed layout and kept backlogged with single-pass keys on the
  // sources of its mask. The flooder sends four-pass keys. Every sender honours key_xoff within the
  // stop window.
  task automatic flood_plan(int flooder, int weight[TenantCount], int mask[TenantCount]);
    traffic_reset_state();
    load_all_mixed(weight);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      traffic_backlog[t] = NeighbourBacklog;
      traffic_mix[t] = '{1, 0, 0, 0};
      traffic_source_mask[t] = mask[t];
    end
    if (flooder >= 0) begin
      traffic_mix[flooder] = '{0, 0, 0, 1};
      traffic_backlog[flooder] = FloodBacklog;
    end
    set_sources(1'b1, 0);
  endtask

  // PASS WINDOWS
  task automatic part_begin();
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) traffic_starved[t] = 0;
    traffic_measuring = 1'b1;
    snapshot_passes(1'b0);
  endtask

  task automatic part_end(int part, string name);
    snapshot_passes(1'b1);
    traffic_measuring = 1'b0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) part_passes[part][t] = window_passes(t);
    part_cycles[part] = longint'(window_cycles());
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++)
    check(traffic_starved[t] == 0, $sformatf(
          "%s: tenant %0d had no key waiting in %0d cycles of part %0d, so it was not backlogged", name, t,
          traffic_starved[t], part));
  endtask

  // The share of a tenant is the window's passes of the included tenants, split by weight. Every
  // included tenant other than the flooder must reach FairShareTarget of it when enforce is set.
  function automatic real judge_shares(string name, int flooder, bit included[TenantCount],
                                       longint passes[TenantCount], longint cycles, bit enforce);
    longint total;
    int weight_sum;
    int count;
    real worst;
    int worst_tenant;
    total = 0;
    weight_sum = 0;
    count = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      if (!included[t]) continue;
      total += passes[t];
      weight_sum += traffic_weight[t];
      count++;
    end
    $display("%s: %0d cycles, %0d passes of %0d included tenants (%0.4f per cycle)", name, cycles, total, count,
             real'(total) / real'(cycles));
    worst = 10.0;
    worst_tenant = -1;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      real share;
      real ratio;
      if (!included[t]) begin
        $display("%s: tenant %2d passes %0d, not included", name, t, passes[t]);
        continue;
      end
      share = real'(total) * real'(traffic_weight[t]) / real'(weight_sum);
      ratio = real'(passes[t]) / share;
      $display("%s: tenant %2d source mask %b WEIGHT %0d passes %0d, %0.3f of its share of %0.1f%s", name, t,
               4'(traffic_source_mask[t]), traffic_weight[t], passes[t], ratio, share,
               t == flooder ? " (flooder, four passes per key)" : "");
      if (t == flooder) continue;
      if (ratio < worst) begin
        worst = ratio;
        worst_tenant = t;
      end
      if (enforce)
        check(ratio >= FairShareTarget, $sformatf("%s: tenant %0d got %0d passes, %0.3f of its share of %0.1f, target %0.2f",
                                                  name, t, passes[t], ratio, share, FairShareTarget));
    end
    $display("%s: lowest share of a tenant other than the flooder is %0.3f (tenant %0d)%s", name, worst,
             worst_tenant, enforce ? $sformatf(", target %0.2f", FairShareTarget) : ", measured only");
    return worst;
  endfunction

  task automatic flood_finish(string name);
    stop_feeding();
    drain(600000);
    report_stalls(name);
    check_occupancy(name);
    check(sender_errors == 0, $sformatf("%s: %0d keys started against key_xoff", name, sender_errors));
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) check_counters(t, 1'b0);
  endtask

  // One window of FloodWindow cycles over every tenant, judged at equal weights.
  task automatic flood_run(string name, int flooder);
    bit included[TenantCount];
    foreach (included[t]) included[t] = 1'b1;
    start_feeding();
    repeat (FloodWarmup) @(posedge clk);
    part_begin();
    repeat (FloodWindow) @(posedge clk);
    part_end(0, name);
    void'(judge_shares(name, flooder, included, part_passes[0], part_cycles[0], 1'b1));
    flood_finish(name);
  endtask

  // ALL SIXTEEN TENANTS ON SOURCE 0, FLOODER AT LIMIT 28
  task automatic test_fairness_all_one_source();
    int weight[TenantCount];
    int mask[TenantCount];
    watchdog(1500000);
    foreach (weight[t]) weight[t] = 1;
    foreach (mask[t]) mask[t] = 1;
    flood_plan(0, weight, mask);
    set_buffer(0, LimitMax, DefaultReserve, DefaultXoffLevel);
    flood_run("fairness_all_one_source", 0);
  endtask

  // FLOODER ON SEVERAL SOURCES, LIMIT 28
  // Tenant t > 0 sends on source t % 4, so the flooder has neighbours on every source it uses. Its
  // XOFF_LEVEL covers the keys in transit on all but one of its sources, and the reorder peaks are
  // judged against P.
  task automatic test_fairness_flood_sources(int sources);
    int weight[TenantCount];
    int mask[TenantCount];
    string name;
    watchdog(1500000);
    name = sources == 2 ? "fairness_flood_two_sources" : "fairness_flood_four_sources";
    foreach (weight[t]) weight[t] = 1;
    foreach (mask[t]) mask[t] = 1 << (t % SourceCount);
    mask[0] = (1 << sources) - 1;
    flood_plan(0, weight, mask);
    set_buffer(0, LimitMax, TransitKeys * (sources - 1) + 1, TransitKeys * (sources - 1));
    occupancy_strict = 1'b1;
    flood_run(name, 0);
  endtask

  longint flooder_xoff_cycles = 0;

  always @(posedge clk) if (traffic_measuring && key_xoff[0]) flooder_xoff_cycles++;

  // WORST CASE OF THE RESIDENCE BOUND
  // The flooder sends four-pass keys on all four sources at LIMIT 28 with XOFF_LEVEL 9, so when its
  // budget runs out the keys still in transit fill its three headroom keys. Tenants 1 to 15 keep
  // LIMIT = RESERVE = 5 on one source each and never need headroom, and the 31 shared entries cover
  // the flooder's limit, so every head key finds budget or headroom and no source may hold one back.
  // All 16 tenants hold keys at equal weights, which gives P its largest value.
  task automatic test_fairness_headroom_four_sources();
    int weight[TenantCount];
    int mask[TenantCount];
    string name;
    watchdog(1500000);
    name = "fairness_headroom_four_sources";
    foreach (weight[t]) weight[t] = 1;
    foreach (mask[t]) mask[t] = 1 << (t % SourceCount);
    mask[0] = (1 << SourceCount) - 1;
    flood_plan(0, weight, mask);
    set_buffer(0, LimitMax, 3 * TransitKeys + 1, 3 * TransitKeys);
    /*verilator unroll_disable*/
    for (int t = 1; t < TenantCount; t++) set_buffer(t, 5, 5, DefaultXoffLevel);
    foreach (stall_guard[s]) stall_guard[s] = 1'b1;
    occupancy_strict = 1'b1;
    flooder_xoff_cycles = 0;
    flood_run(name, 0);
    $display("%s: the flooder had key_xoff high in %0d cycles of the window", name, flooder_xoff_cycles);
    check(flooder_xoff_cycles >= longint'(FloodWindow) / 10, $sformatf(
          "%s: the flooder had key_xoff high in only %0d cycles, so its budget did not run out", name,
          flooder_xoff_cycles));
    check(stall_errors == 0, $sformatf("%s: a source held a head key back %0d times", name, stall_errors));
  endtask

  // FLOODER LIMIT CUT FROM 24 TO 4 IN MID-FLOOD
  // The flooder shares source 0 with tenants 1 to 3. The window is judged whole and from the cut on.
  task automatic test_fairness_limit_cut();
    int weight[TenantCount];
    int mask[TenantCount];
    bit included[TenantCount];
    logic [31:0] data;
    string name;
    watchdog(1500000);
    name = "fairness_limit_cut";
    foreach (weight[t]) weight[t] = 1;
    foreach (mask[t]) mask[t] = 1 << (t / 4);
    foreach (included[t]) included[t] = 1'b1;
    flood_plan(0, weight, mask);
    set_buffer(0, 24, DefaultReserve, DefaultXoffLevel);
    start_feeding();
    repeat (FloodWarmup) @(posedge clk);
    part_begin();
    repeat (FloodWindow / 2) @(posedge clk);

    // the cut, then the second half measured from the first counter read after it
    set_buffer(0, LimitMin, DefaultReserve, DefaultXoffLevel);
    reg_read(tenant_register(0, TenantBuffer), data);
    check(data === buffer_value(LimitMin, DefaultReserve, DefaultXoffLevel), $sformatf(
          "%s: BUFFER of the flooder reads 0x%08h after the cut", name, data));
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) part_passes[1][t] = 0;
    begin
      longint whole_start[TenantCount];
      longint whole_start_cycle[TenantCount];
      whole_start = window_start;
      whole_start_cycle = window_start_cycle;
      snapshot_passes(1'b0);
      repeat (FloodWindow / 2) @(posedge clk);
      part_end(1, name);
      /*verilator unroll_disable*/
      for (int t = 0; t < TenantCount; t++) part_passes[0][t] = window_end[t] - whole_start[t];
      part_cycles[0] = 0;
      /*verilator unroll_disable*/
      for (int t = 0; t < TenantCount; t++) part_cycles[0] += window_end_cycle[t] - whole_start_cycle[t];
      part_cycles[0] /= longint'(TenantCount);
    end
    void'(judge_shares({name, " (whole window)"}, 0, included, part_passes[0], part_cycles[0], 1'b1));
    void'(judge_shares({name, " (after the cut)"}, 0, included, part_passes[1], part_cycles[1], 1'b1));
    flood_finish(name);
  endtask

  // RESERVE RAISED IN MID-FLOOD
  // Tenants 1 to 14 keep their budget in their reserves (LIMIT = RESERVE = 6), so only the flooder
  // (LIMIT 12, RESERVE 4) takes shared entries, at most 8 of the 24. Tenant 15 is idle for the first
  // half. Its RESERVE is then raised from 4 to 16, which the 16 or more free shared entries allow with
  // the margin of 4, and it starts sending. Afterwards the flooder and tenant 15 contend for 12.
  task automatic test_fairness_reserve_raise();
    int weight[TenantCount];
    int mask[TenantCount];
    bit included[TenantCount];
    string name;
    watchdog(1500000);
    name = "fairness_reserve_raise";
    foreach (weight[t]) weight[t] = 1;
    foreach (mask[t]) mask[t] = 1 << (t / 4);
    flood_plan(0, weight, mask);
    set_buffer(0, 12, DefaultReserve, DefaultXoffLevel);
    /*verilator unroll_disable*/
    for (int t = 1; t < TenantCount - 1; t++) set_buffer(t, 6, 6, DefaultXoffLevel);
    traffic_paused[15] = 1'b1;
    start_feeding();
    repeat (FloodWarmup) @(posedge clk);
    part_begin();
    repeat (FloodWindow / 2) @(posedge clk);
    part_end(0, name);
    foreach (included[t]) included[t] = t != 15;
    void'(judge_shares({name, " (tenant 15 idle)"}, 0, included, part_passes[0], part_cycles[0], 1'b1));

    // the raise, then tenant 15 joins
    set_buffer(15, 24, 16, DefaultXoffLevel);
    reg_expect(tenant_register(15, TenantBuffer), buffer_value(24, 16, DefaultXoffLevel), '1,
               $sformatf("%s: BUFFER of tenant 15 after the raise", name));
    traffic_paused[15] = 1'b0;
    repeat (RampCycles) @(posedge clk);
    part_begin();
    repeat (FloodWindow / 2) @(posedge clk);
    part_end(1, name);
    foreach (included[t]) included[t] = 1'b1;
    void'(judge_shares({name, " (after the raise)"}, 0, included, part_passes[1], part_cycles[1], 1'b1));
    flood_finish(name);
  endtask

  // WEIGHT-1 FLOODER AMONG WEIGHT-8 TENANTS, MEASURED
  // Residence and reorder slots expects this flooder to be able to fill the reorder slots of source 0,
  // which it shares with tenants 1 to 3. Shares are printed and not judged. Results, counters and the
  // reorder slot count are checked.
  task automatic test_weight_one_flooder();
    int weight[TenantCount];
    int mask[TenantCount];
    bit included[TenantCount];
    real worst;
    string name;
    watchdog(1500000);
    name = "weight_one_flooder";
    foreach (weight[t]) weight[t] = 8;
    weight[0] = 1;
    foreach (mask[t]) mask[t] = 1 << (t / 4);
    foreach (included[t]) included[t] = 1'b1;
    flood_plan(0, weight, mask);
    start_feeding();
    repeat (FloodWarmup) @(posedge clk);
    part_begin();
    repeat (FloodWindow) @(posedge clk);
    part_end(0, name);
    worst = judge_shares(name, 0, included, part_passes[0], part_cycles[0], 1'b0);
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) begin
      real sum;
      int count;
      sum = 0.0;
      count = 0;
      /*verilator unroll_disable*/
      for (int t = 1; t < TenantCount; t++) begin
        if (!traffic_source_mask[t][s]) continue;
        sum += real'(part_passes[0][t]);
        count++;
      end
      $display("%s: source %0d neighbours of weight 8 got %0.1f passes each on average", name, s, sum / real'(count));
    end
    $display("%s: source 0 %s its %0d reorder slots (peak %0d keys without a result)", name,
             source_outstanding_max[0] >= longint'(RobSlots) ? "filled" : "did not fill", RobSlots, source_outstanding_max[0]);
    flood_finish(name);
  endtask

  // TENANTS AT THE LOWEST LIMIT AND RESERVE WITH THE SHARED POOL DRAINED
  // Tenants 0 to 11 flood four-pass keys at LIMIT 28 on sources 0 to 2 and hold the shared pool.
  // Tenants 13, 14 and 15 sit at LIMIT 4, RESERVE 4 and XOFF_LEVEL 3, where the budget is the reserve
  // less the keys held, so key_xoff is high exactly while such a tenant holds a key. Tenant 14 is alone
  // on source 3, tenant 15 shares source 0 with four flooders and tenant 13 sends on sources 0 to 2.
  // Tenant 12 is enabled and idle. A single-source tenant at these settings meets budget with every
  // key it sends, so neither tenant 14 nor tenant 15 may count BACKPRESSURE, and source 3, where only
  // tenant 14 sends, may never hold a head key back.
  task automatic test_minimum_tenant_served();
    int weight[TenantCount];
    int mask[TenantCount];
    int others_weight;
    int latency_bound;
    longint value;
    longint pool_cycles;
    string name;
    watchdog(1500000);
    name = "minimum_tenant_served";
    foreach (weight[t]) weight[t] = 1;
    foreach (mask[t]) mask[t] = 1 << (t % 3);
    mask[12] = 0;
    mask[13] = 7;
    mask[14] = 8;
    mask[15] = 1;
    flood_plan(-1, weight, mask);
    /*verilator unroll_disable*/
    for (int t = 0; t < 12; t++) begin
      set_buffer(t, LimitMax, DefaultReserve, DefaultXoffLevel);
      traffic_mix[t] = '{0, 0, 0, 1};
      traffic_backlog[t] = FloodBacklog;
    end
    /*verilator unroll_disable*/
    for (int t = 13; t < TenantCount; t++) set_buffer(t, LimitMin, ReserveMin, ReserveMin - 1);
    traffic_backlog[12] = 0;
    model_release_lag[14] = 16;
    stall_guard[3] = 1'b1;
    check_idle_xoff("before traffic");

    guard_taken.delete();
    guard_latency_max = 0;
    guard_watch = 1'b1;
    pool_cycles = 0;
    model_start();
    start_feeding();
    // cycles in which every flooder has key_xoff high
    repeat (40000) begin
      @(posedge clk);
      if (&key_xoff[11:0]) pool_cycles++;
    end
    stop_feeding();
    drain(600000);
    repeat (ModelLag + 8) @(posedge clk);
    model_on = 1'b0;
    guard_watch = 1'b0;
    stall_guard[3] = 1'b0;
    check_idle_xoff("after traffic");

    /*verilator unroll_disable*/
    for (int t = 12; t < TenantCount; t++)
    $display("%s: tenant %0d results %0d, key_xoff judged low %0d and high %0d cycles, held at least %0d", name, t,
             tenant_results(t), xoff_low_checks[t], xoff_high_checks[t], occupancy_lo_max[t]);
    $display("%s: every flooder had key_xoff high in %0d of 40000 cycles", name, pool_cycles);
    report_stalls(name);
    check(pool_cycles >= 4000, $sformatf("%s: the flooders were all in xoff in only %0d cycles, so the pool was not drained",
                                         name, pool_cycles));
    check(sender_errors == 0, $sformatf("%s: %0d keys started against key_xoff", name, sender_errors));
    check(stall_errors == 0, $sformatf("%s: source 3 held a head key back %0d times", name, stall_errors));
    check(xoff_errors == 0, $sformatf("%s: %0d key_xoff disagreements with the budget rule", name, xoff_errors));
    check(occupancy_errors == 0, $sformatf("%s: %0d buffer occupancy errors", name, occupancy_errors));
    check(xoff_high_checks[14] >= 100, $sformatf("%s: key_xoff of tenant 14 judged high in only %0d cycles", name,
                                                 xoff_high_checks[14]));
    check(xoff_low_checks[12] >= 1000 && xoff_high_checks[12] == 0, $sformatf(
          "%s: idle tenant 12 judged low in %0d and high in %0d cycles", name, xoff_low_checks[12],
          xoff_high_checks[12]));
    /*verilator unroll_disable*/
    for (int t = 13; t < TenantCount; t++)
    check(tenant_results(t) >= 100, $sformatf("%s: only %0d results of tenant %0d", name, tenant_results(t), t));

    // BACKPRESSURE of the single-source tenants
    /*verilator unroll_disable*/
    for (int t = 14; t < TenantCount; t++) begin
      read_counter(t, CounterBackpressure, value);
      $display("%s: tenant %0d BACKPRESSURE %0d", name, t, value);
      check(value == 0, $sformatf("%s: tenant %0d met budget with every key, yet BACKPRESSURE is %0d", name, t, value));
    end
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      read_counter(t, CounterBackpressure, value);
      check(value >= backpressure_lo[t] && value <= backpressure_hi[t], $sformatf(
            "%s: tenant %0d BACKPRESSURE %0d outside the model bounds %0d to %0d", name, t, value, backpressure_lo[t],
            backpressure_hi[t]));
    end

    // Tenant 14 holds at most its RESERVE, so each key waits for at most that many grants.
    others_weight = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) if (t != 14) others_weight += weight[t];
    latency_bound = IdleLatencyTarget + SourceCount + ReserveMin * (others_weight + 15);
    $display("%s: tenant 14 worst latency %0d cycles, bound %0d", name, guard_latency_max, latency_bound);
    check(guard_latency_max <= longint'(latency_bound), $sformatf(
          "%s: tenant 14 waited %0d cycles for a result, bound %0d", name, guard_latency_max, latency_bound));
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) check_counters(t, 1'b0);
  endtask

  // TEST PROCESSES
  initial begin
    wait (started);
    if (test_name == "fairness_all_one_source") begin
      test_fairness_all_one_source();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fairness_flood_two_sources") begin
      test_fairness_flood_sources(2);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fairness_flood_four_sources") begin
      test_fairness_flood_sources(4);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fairness_headroom_four_sources") begin
      test_fairness_headroom_four_sources();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fairness_limit_cut") begin
      test_fairness_limit_cut();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fairness_reserve_raise") begin
      test_fairness_reserve_raise();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "weight_one_flooder") begin
      test_weight_one_flooder();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "minimum_tenant_served") begin
      test_minimum_tenant_served();
      finish_test();
    end
  end
