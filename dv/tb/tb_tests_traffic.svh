  // TRAFFIC AND FAIRNESS TESTS
  string traffic_test_names[$] = '{
      "throughput_backlogged",
      "fairness_flood_alone",
      "fairness_flood_shared",
      "interleaved_rounds",
      "xoff_honoured",
      "xoff_ignored",
      "single_source_chains",
      "mixed_chains_order",
      "counters"
  };

  // TARGETS
  localparam real PassesPerCycleTarget = 0.97;
  localparam real FairShareTarget = 0.95;
  localparam int IdleLatencyTarget = 20;
  localparam int RecirculationCycles = 13;  // grant of a chained key to its next grant
  localparam int StallSpan = SourceCount + 1;  // cycles from an admissible head to key_tready high
  localparam longint RobSlotCount = longint'(RobSlots);
  localparam longint PortStages = longint'(SliceDepth) + longint'(OutputStageDepth);  // beside the slots

  // MIXED-CHAIN LAYOUT
  // Index entry e points at a chain of 1 + e % 4 rows. The chains share four rows: three rows of filler
  // rules that no generated key matches (protocol 200), then one row of live rules with wildcard
  // addresses. Every chain ends in the live row, so each key takes exactly as many passes as its
  // entry's chain has rows, hit or miss, and the layout is exact for every key the generator makes.
  localparam int MixedWidth = 10;
  localparam int MixedRows = 4;
  localparam int MixedRowStride = 8;
  localparam int FillerProtocol = 200;
  localparam int SpillPortLow = 7000;
  localparam int SpillPortHigh = 7100;
  localparam int MissPortLow = 20000;

  tb_layout traffic_layout[TenantCount];
  tb_rule_t traffic_rules [TenantCount][$];
  tb_rule_t traffic_live  [TenantCount][$];
  int       traffic_weight[TenantCount] = '{default: DefaultWeight};
  int       traffic_limit_max[TenantCount] = '{default: DefaultLimit};  // largest LIMIT since the plan was cleared

  function automatic tb_rule_t wildcard_rule(int priority_value, int index, int action);
    tb_rule_t r;
    r = empty_rule();
    r.src_port_hi = 65535;
    r.dst_port_hi = 65535;
    r.rule_priority = priority_value;
    r.rule_index = index;
    r.action = action;
    return r;
  endfunction

  function automatic tb_layout mixed_layout(int tenant, bit with_spill);
    tb_layout layout;
    tb_rule_t filler[$];
    tb_rule_t rules[$];
    tb_rule_t live[$];
    int first_row;
    int first_index;
    first_row = tenant * MixedRowStride;
    first_index = tenant * 200;

    // fillers, in descending priority across the three rows
    /*verilator unroll_disable*/
    for (int k = 0; k < (MixedRows - 1) * SlotsPerRow; k++) begin
      tb_rule_t r;
      r = wildcard_rule(4000 - k, first_index + k, random_below(256));
      r.proto = FillerProtocol;
      filler.push_back(r);
      rules.push_back(r);
    end

    // live row, repeated priorities so that the index decides some ties
    /*verilator unroll_disable*/
    for (int k = 0; k < SlotsPerRow; k++) begin
      tb_rule_t r;
      r = wildcard_rule(100 * random_below(16), first_index + 100 + k, random_below(256));
      r.dst_port_lo = 1000 * k + random_below(200);
      r.dst_port_hi = r.dst_port_lo + 1500;
      r.proto_any = (k % 2 == 1);
      r.proto = r.proto_any ? 0 : 6;
      live.push_back(r);
      rules.push_back(r);
    end
    tb_sort_rules(live);

    layout = new();
    layout.width = MixedWidth;
    layout.base = tenant * (1 << MixedWidth);
    msb_positions(MixedWidth, layout.position);
    /*verilator unroll_disable*/
    for (int row = 0; row < MixedRows; row++) begin
      layout.row_number.push_back(first_row + row);
      /*verilator unroll_disable*/
      for (int s = 0; s < SlotsPerRow; s++) begin
        layout.row_slot.push_back(row < MixedRows - 1 ? filler[row*SlotsPerRow+s] : live[s]);
        layout.row_slot_valid.push_back(1'b1);
      end
    end
    /*verilator unroll_disable*/
    for (int entry = 0; entry < (1 << MixedWidth); entry++) begin
      int length;
      length = 1 + entry % MixedRows;
      layout.index_pointer.push_back(first_row + MixedRows - length);
      layout.index_length.push_back(length);
      layout.index_valid.push_back(1'b1);
    end

    // one spill rule above every live rule
    if (with_spill) begin
      tb_rule_t r;
      r = wildcard_rule(3000, first_index + 150, random_below(256));
      r.dst_port_lo = SpillPortLow;
      r.dst_port_hi = SpillPortHigh;
      r.proto = 17;
      layout.spill.push_back(r);
      rules.push_back(r);
    end
    layout.largest_chain = MixedRows;
    layout.rows_used = MixedRows;
    layout.mean_chain = 2.5;
    traffic_rules[tenant] = rules;
    traffic_live[tenant] = live;
    return layout;
  endfunction

  task automatic load_mixed(int tenant, int weight, bit with_spill = 1'b1);
    traffic_weight[tenant] = weight;
    traffic_layout[tenant] = mixed_layout(tenant, with_spill);
    load_tenant(tenant, traffic_layout[tenant], traffic_rules[tenant], 1'b1, weight);
  endtask

  // Passes a key takes through a layout, found by walking the chain as the engine does.
  function automatic int layout_passes(tb_layout layout, tb_key_t key);
    int entry;
    entry = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < layout.width; i++) if (tb_key_select_bit(key, layout.position[i])) entry |= 1 << i;
    if (!layout.index_valid[entry]) return 1;
    /*verilator unroll_disable*/
    for (int k = 0; k < layout.index_length[entry]; k++) begin
      int slot_base;
      slot_base = -1;
      foreach (layout.row_number[r]) if (layout.row_number[r] == layout.index_pointer[entry] + k) slot_base = r * SlotsPerRow;
      if (slot_base < 0) return -1;
      /*verilator unroll_disable*/
      for (int s = 0; s < SlotsPerRow; s++)
      if (layout.row_slot_valid[slot_base+s] && tb_rule_matches(layout.row_slot[slot_base+s], key)) return k + 1;
    end
    return layout.index_length[entry];
  endfunction

  // TRAFFIC PLAN
  int     traffic_mix          [TenantCount][4];  // relative weight of keys taking 1 to 4 passes
  int     traffic_source_mask  [TenantCount];
  int     traffic_backlog      [TenantCount];  // keys kept waiting upstream
  int     traffic_cap          [TenantCount];  // keys sent and not yet answered, 0 for no cap
  bit     traffic_paused       [TenantCount];
  longint traffic_pushed       [TenantCount];
  longint traffic_starved      [TenantCount];  // measured cycles with no key waiting upstream
  int     traffic_hit_percent = 60;
  int     traffic_spill_percent = 10;
  bit     traffic_feeding = 1'b0;
  int     traffic_generation = 0;  // a feeder stops once a newer one starts
  bit     traffic_measuring = 1'b0;

  function automatic void clear_plan();
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      traffic_mix[t] = '{1, 1, 1, 1};
      traffic_source_mask[t] = 15;
      traffic_backlog[t] = 0;
      traffic_cap[t] = 0;
      traffic_paused[t] = 1'b0;
      traffic_starved[t] = 0;
    end
  endfunction

  function automatic longint tenant_results(int tenant);
    longint total;
    total = 0;
    /*verilator unroll_disable*/
    for (int s = 0; s < 4; s++) total += u_scoreboard.status_count[tenant][s];
    return total;
  endfunction

  function automatic tb_key_t mixed_key(int tenant, int passes);
    tb_key_t key;
    int roll;
    int entry;
    key = tb_lib::random_key(int'(next_random()));
    entry = MixedRows * random_below((1 << MixedWidth) / MixedRows) + passes - 1;
    key.dst_addr[AddressBits-MixedWidth+:MixedWidth] = MixedWidth'(entry);
    key.proto = random_below(2) != 0 ? 6 : 17;
    key.dst_port = MissPortLow + random_below(65536 - MissPortLow);
    roll = random_below(100);
    if (traffic_live[tenant].size() != 0 && roll < traffic_hit_percent) begin
      tb_rule_t r;
      r = traffic_live[tenant][random_below(traffic_live[tenant].size())];
      key.dst_port = r.dst_port_lo + random_below(r.dst_port_hi - r.dst_port_lo + 1);
      if (!r.proto_any) key.proto = r.proto;
    end else if (roll < traffic_hit_percent + traffic_spill_percent) begin
      key.dst_port = SpillPortLow + random_below(SpillPortHigh - SpillPortLow + 1);
      key.proto = 17;
    end
    return key;
  endfunction

  function automatic void traffic_push(int tenant);
    int total;
    int roll;
    int passes;
    int sources[$];
    total = 0;
    /*verilator unroll_disable*/
    for (int p = 0; p < 4; p++) total += traffic_mix[tenant][p];
    roll = random_below(total);
    passes = 1;
    /*verilator unroll_disable*/
    for (int p = 0; p < 4; p++) begin
      if (roll < traffic_mix[tenant][p]) begin
        passes = p + 1;
        break;
      end
      roll -= traffic_mix[tenant][p];
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) if (traffic_source_mask[tenant][s]) sources.push_back(s);
    push_key(tenant, mixed_key(tenant, passes), sources[random_below(sources.size())]);
    traffic_pushed[tenant]++;
  endfunction

  // Keeps every planned tenant's upstream queue topped up until traffic_feeding drops.
  task automatic traffic_feed(int generation);
    while (traffic_feeding && generation == traffic_generation) begin
      /*verilator unroll_disable*/
      for (int t = 0; t < TenantCount; t++) begin
        if (traffic_paused[t]) continue;
        if (traffic_backlog[t] > 0)
          while (traffic_pushed[t] - u_scoreboard.accepted[t] < longint'(traffic_backlog[t])) traffic_push(t);
        if (traffic_cap[t] > 0) while (traffic_pushed[t] - tenant_results(t) < longint'(traffic_cap[t])) traffic_push(t);
      end
      @(posedge clk);
    end
  endtask

  task automatic start_feeding();
    traffic_feeding = 1'b1;
    traffic_generation++;
    fork
      traffic_feed(traffic_generation);
    join_none
  endtask

  task automatic stop_feeding();
    traffic_feeding = 1'b0;
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (traffic_measuring) begin
      /*verilator unroll_disable*/
      for (int t = 0; t < TenantCount; t++)
      if (traffic_backlog[t] > 0 && !traffic_paused[t] && traffic_pushed[t] == u_scoreboard.accepted[t])
        traffic_starved[t]++;
    end
  end

  // PORT TALLIES
  longint source_taken[SourceCount];
  longint source_answered[SourceCount];
  longint source_outstanding_max[SourceCount];
  longint last_result_cycle = 0;
  int     last_result_tenant = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      /*verilator unroll_disable*/
      for (int s = 0; s < SourceCount; s++) if (key_tvalid[s] && key_tready[s]) source_taken[s]++;
      if (result_tvalid && result_tready) begin
        tb_result_t result;
        result = result_unpack(result_tdata);
        source_answered[result.source]++;
        last_result_cycle = cycle;
        last_result_tenant = result.tenant;
      end
      /*verilator unroll_disable*/
      for (int s = 0; s < SourceCount; s++)
      if (source_taken[s] - source_answered[s] > source_outstanding_max[s])
        source_outstanding_max[s] = source_taken[s] - source_answered[s];
    end
  end

  // SENDER CONFORMANCE
  // An honouring sender starts no key of a tenant stop_window cycles after that tenant's key_xoff bit
  // was high. A start is a key shown in a cycle where the port was not holding one from the cycle before.
  logic [TenantCount-1:0] xoff_past[8];
  bit   [SourceCount-1:0] port_holding = '0;
  bit   [SourceCount-1:0] honoured_before = '0;  // the mode is judged only when it held on both edges
  longint                 sender_starts[SourceCount];
  longint                 sender_errors = 0;

  function automatic bit source_honours(int source, output int window);
    case (source)
      0: begin window = u_source0.stop_window; return u_source0.honour_xoff; end
      1: begin window = u_source1.stop_window; return u_source1.honour_xoff; end
      2: begin window = u_source2.stop_window; return u_source2.honour_xoff; end
      default: begin window = u_source3.stop_window; return u_source3.honour_xoff; end
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n || u_scoreboard.in_reset) begin
      port_holding = '0;
      honoured_before = '0;
      foreach (xoff_past[w]) xoff_past[w] = '0;
    end else begin
      /*verilator unroll_disable*/
      for (int s = 0; s < SourceCount; s++) begin
        int window;
        bit honours;
        honours = source_honours(s, window);
        if (key_tvalid[s] && !port_holding[s]) begin
          tb_port_key_t item;
          item = key_unpack(key_tdata[s]);
          sender_starts[s]++;
          if (honours && honoured_before[s] && window >= 1 && window <= 8 && xoff_past[window-1][item.tenant]) begin
            if (sender_errors < 10)
              fail($sformatf("source %0d started a key of tenant %0d %0d cycles after its key_xoff bit was high",
                             s, item.tenant, window));
            sender_errors++;
          end
        end
        port_holding[s] = key_tvalid[s] && !key_tready[s];
        honoured_before[s] = honours;
      end
      /*verilator unroll_disable*/
      for (int w = 7; w > 0; w--) xoff_past[w] = xoff_past[w-1];
      xoff_past[0] = key_xoff;
    end
  end

  // SOURCE STALLS
  // key_tready low through StallSpan + 2 cycles with a reorder slot certainly free shows a head key that
  // waited (see HEAD KEYS WAITING below). Where a test's setup leaves every head key budget or headroom,
  // it sets stall_guard and such a wait fails.
  int     stall_run    [SourceCount];
  int     stall_longest[SourceCount];
  longint stall_cycles [SourceCount];  // cycles in which the head certainly waited
  int     stall_tenant [SourceCount];  // tenant of the older key in the slice during the longest run
  bit     stall_guard  [SourceCount];
  longint stall_errors = 0;
  int     slice_older  [SourceCount];  // tenant of the older of the last two keys taken
  int     slice_newer  [SourceCount];

  function automatic void clear_stalls();
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) begin
      stall_run[s] = 0;
      stall_longest[s] = 0;
      stall_cycles[s] = 0;
      stall_tenant[s] = -1;
      stall_guard[s] = 1'b0;
    end
    stall_errors = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || u_scoreboard.in_reset) begin
      foreach (stall_run[s]) stall_run[s] = 0;
    end else begin
      /*verilator unroll_disable*/
      for (int s = 0; s < SourceCount; s++) begin
        if (key_tvalid[s] && key_tready[s]) begin
          tb_port_key_t item;
          item = key_unpack(key_tdata[s]);
          slice_older[s] = slice_newer[s];
          slice_newer[s] = item.tenant;
        end
        if (!key_tready[s] && source_taken[s] - source_answered[s] < RobSlotCount - 4) stall_run[s]++;
        else stall_run[s] = 0;
        if (stall_run[s] > StallSpan + 1) stall_cycles[s]++;
        if (stall_run[s] > stall_longest[s]) begin
          stall_longest[s] = stall_run[s];
          stall_tenant[s]  = slice_older[s];
        end
        if (stall_guard[s] && stall_run[s] == StallSpan + 2) begin
          if (stall_errors < 10)
            fail($sformatf("source %0d: head key of tenant %0d waited with a reorder slot free, so an honoured key found neither budget nor headroom",
                           s, slice_older[s]));
          stall_errors++;
        end
      end
    end
  end

  function automatic void report_stalls(string name);
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++)
    $display("%s: source %0d longest run of key_tready low with reorder slots free %0d cycles (head tenant %0d), %0d cycles of certain head waits, %0d keys started",
             name, s, stall_longest[s], stall_tenant[s], stall_cycles[s], sender_starts[s]);
  endfunction

  // REORDER OCCUPANCY
  // P(t) of the residence budget: a key of t is done within (LIMIT + head) x C x S / WEIGHT granted
  // passes, the other tenants complete at most that times (S - WEIGHT) / S keys meanwhile, and up to
  // BufferEntries more keys of the source can wait in the key buffer. head is the most headroom keys a
  // tenant can hold over all its sources, S counts every tenant with traffic, and C is the longest chain
  // of the layout. At the ports a source can also hold keys in its slice and results in the output stage.
  // A test that sets occupancy_strict fails where P reaches the slot count.
  function automatic bit has_traffic(int tenant);
    return traffic_source_mask[tenant] != 0 && (traffic_backlog[tenant] > 0 || traffic_cap[tenant] > 0);
  endfunction

  function automatic int traffic_weight_sum();
    int weight_sum;
    weight_sum = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) if (has_traffic(t)) weight_sum += traffic_weight[t];
    return weight_sum;
  endfunction

  bit occupancy_strict = 1'b0;

  function automatic int headroom_most(int tenant);
    int by_source;
    by_source = HeadroomPerSource * $countones(4'(traffic_source_mask[tenant]));
    return by_source < HeadroomPerTenant ? by_source : HeadroomPerTenant;
  endfunction

  function automatic real reorder_bound(int tenant, int weight_sum);
    int head;
    real residence;
    head = headroom_most(tenant);
    residence = real'((traffic_limit_max[tenant] + head) * traffic_layout[tenant].largest_chain) * real'(weight_sum) /
        real'(traffic_weight[tenant]);
    return residence * real'(weight_sum - traffic_weight[tenant]) / real'(weight_sum) + real'(BufferEntries);
  endfunction

  task automatic check_occupancy(string name);
    bit  active[TenantCount];
    real tenant_bound[TenantCount];
    int  weight_sum;

    // Bound of each tenant
    weight_sum = traffic_weight_sum();
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      active[t] = has_traffic(t);
      tenant_bound[t] = active[t] ? reorder_bound(t, weight_sum) : 0.0;
    end

    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) begin
      real bound;
      int  bound_tenant;
      longint ports_bound;
      bound = 0.0;
      bound_tenant = -1;
      /*verilator unroll_disable*/
      for (int t = 0; t < TenantCount; t++) begin
        if (active[t] && traffic_source_mask[t][s] && tenant_bound[t] > bound) begin
          bound = tenant_bound[t];
          bound_tenant = t;
        end
      end
      if (bound_tenant < 0) continue;
      ports_bound = longint'($floor(bound)) + PortStages;
      $display("%s: source %0d peak reorder occupancy %0d keys (taken less answered), P %0.1f from tenant %0d (LIMIT %0d, %0d headroom, chain %0d, WEIGHT %0d), %0d at the ports",
               name, s, source_outstanding_max[s], bound, bound_tenant, traffic_limit_max[bound_tenant],
               headroom_most(bound_tenant),
               traffic_layout[bound_tenant].largest_chain, traffic_weight[bound_tenant], ports_bound);
      if (bound >= real'(RobSlots)) begin
        $display("%s: source %0d: P exceeds the %0d reorder slots, so the bound is the slot count", name, s, RobSlots);
        check(!occupancy_strict, $sformatf("%s: source %0d: P of %0.1f is not within the %0d reorder slots", name, s,
                                           bound, RobSlots));
        ports_bound = RobSlotCount + PortStages;
      end
      check(source_outstanding_max[s] <= ports_bound, $sformatf(
            "%s: source %0d held %0d keys without a result, more than its bound of %0d", name, s,
            source_outstanding_max[s], ports_bound));
    end
  endtask

  // EXPECTED COUNTS
  // Passes, HIT and MISS of every key taken, from the tenant's layout and the reference model.
  bit     expect_counting = 1'b0;
  bit     expect_enabled[TenantCount];
  longint expect_passes [TenantCount];
  longint expect_hits   [TenantCount];
  longint expect_misses [TenantCount];
  longint chained_taken = 0;
  longint passes_bad = 0;

  always @(posedge clk) begin
    if (expect_counting && rst_n) begin
      /*verilator unroll_disable*/
      for (int s = 0; s < SourceCount; s++) begin
        if (key_tvalid[s] && key_tready[s]) begin
          tb_port_key_t item;
          tb_expect_t reference;
          int passes;
          item = key_unpack(key_tdata[s]);
          passes = expect_enabled[item.tenant] ? layout_passes(traffic_layout[item.tenant], item.key) : 1;
          if (passes < 1) passes_bad++;
          if (passes > 1) chained_taken++;
          expect_passes[item.tenant] += longint'(passes);
          reference = reference_lookup(u_scoreboard.current_version(item.tenant), item.key);
          if (reference.status == StatusHit) expect_hits[item.tenant]++;
          if (reference.status == StatusMiss) expect_misses[item.tenant]++;
        end
      end
    end
  end

  // BUFFER MODEL
  // The budget rule is evaluated on bounds of the keys each tenant holds, ordinary and headroom alike,
  // taken from the ports. The upper bound counts every key taken and not answered. The lower bound
  // counts keys certainly admitted (all but the last two taken on each source, which may still sit in
  // its slice) and not yet released. A key is certainly not released while its result is more than
  // release_lag cycles away, which holds only for a tenant alone on its source with chains of one
  // length, because its keys then finish in order, and only with the result port always ready. Other
  // tenants assume a release at any time after the recirculation loop. key_xoff is judged only where
  // every budget the bounds allow agrees.
  //
  // With K the keys a tenant holds, budget - head equals min(LIMIT - K, RESERVE - K + F), clamped below
  // at -head, where F is the ordinary pool less the shared entries of the other tenants. key_xoff
  // therefore depends on K alone, and the usual budget of K keys can be compared with XOFF_LEVEL. The
  // others' shared entries count ordinary keys only, so the upper budget bound discounts their
  // possible headroom keys. F never falls below 0, as a tenant without entries is never in xoff.
  localparam int ModelRing = 256;
  localparam int ModelLag = 80;
  localparam int ModelSlack = 4;
  localparam int ModelFirstStep = 2 * RecirculationCycles;

  int     model_limit      [TenantCount];
  int     model_reserve    [TenantCount];
  int     model_level      [TenantCount];
  int     model_release_lag[TenantCount];
  int     model_head_max   [TenantCount];  // headroom keys a tenant can hold over the sources it uses
  bit     model_on = 1'b0;
  int     model_step = 0;

  longint model_taken [TenantCount];
  longint model_done  [TenantCount];
  int     model_recent[SourceCount][2];  // tenants of the last two keys taken, index 1 newest

  longint                 ring_taken    [ModelRing][TenantCount];
  longint                 ring_admitted [ModelRing][TenantCount];
  longint                 ring_done     [ModelRing][TenantCount];
  bit                     ring_in_slice [ModelRing][TenantCount];
  int                     ring_pair     [ModelRing][SourceCount];  // tenant of both last two keys, or -1
  logic [TenantCount-1:0] ring_xoff     [ModelRing];
  logic [SourceCount-1:0] ring_tready   [ModelRing];
  logic [SourceCount-1:0] ring_rob_free [ModelRing];  // a reorder slot certainly free
  int                     ring_budget_lo[ModelRing][TenantCount];
  int                     ring_budget_hi[ModelRing][TenantCount];

  longint xoff_low_checks [TenantCount];
  longint xoff_high_checks[TenantCount];
  longint xoff_errors = 0;
  longint occupancy_errors = 0;
  longint backpressure_lo [TenantCount];
  longint backpressure_hi [TenantCount];
  int     occupancy_lo_max[TenantCount];

  function automatic void model_defaults();
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      model_limit[t] = DefaultLimit;
      model_reserve[t] = DefaultReserve;
      model_level[t] = DefaultXoffLevel;
      model_release_lag[t] = 0;
      model_head_max[t] = HeadroomEntries;
      traffic_limit_max[t] = DefaultLimit;
    end
  endfunction

  task automatic set_buffer(int tenant, int limit, int reserve, int level);
    reg_write(tenant_register(tenant, TenantBuffer), buffer_value(limit, reserve, level));
    if (limit > traffic_limit_max[tenant]) traffic_limit_max[tenant] = limit;
    model_limit[tenant] = limit;
    model_reserve[tenant] = reserve;
    model_level[tenant] = level;
  endtask

  // Budgets of tenants holding the given keys. For an upper bound the other tenants' shared entries
  // leave out as many of their keys as can be headroom keys.
  function automatic void model_budgets(input int held[TenantCount], output int budget[TenantCount],
                                        input bit upper = 1'b0);
    int reserve_sum;
    int shared[TenantCount];
    int shared_used;
    reserve_sum = 0;
    shared_used = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      int ordinary;
      ordinary = upper ? held[t] - model_head_max[t] : held[t];
      reserve_sum += model_reserve[t];
      shared[t] = ordinary > model_reserve[t] ? ordinary - model_reserve[t] : 0;
      shared_used += shared[t];
    end
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      int own;
      int pool;
      int pooled;
      own  = model_limit[t] - held[t];
      pool = OrdinaryEntries - reserve_sum - (shared_used - shared[t]);
      if (pool < 0) pool = 0;
      pooled = model_reserve[t] - held[t] + pool;
      budget[t] = own < pooled ? own : pooled;
      if (budget[t] < 0) budget[t] = 0;
    end
  endfunction

  // cycle that the model is judging now
  function automatic longint model_cycle();
    return cycle - longint'(ModelLag);
  endfunction

  function automatic void model_evaluate(int step);
    int here;
    int occupancy_hi[TenantCount];
    int occupancy_lo[TenantCount];
    int budget_lo[TenantCount];
    int budget_hi[TenantCount];
    int total_lo;
    int shared_lo;
    int reserve_sum;
    here = step % ModelRing;
    total_lo = 0;
    shared_lo = 0;
    reserve_sum = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      longint released;
      longint held;
      occupancy_hi[t] = int'(ring_taken[here][t] - ring_done[here][t]);
      if (model_release_lag[t] > 0) released = ring_done[(step+model_release_lag[t])%ModelRing][t];
      else released = ring_taken[(step-RecirculationCycles)%ModelRing][t];
      held = ring_admitted[here][t] - released;
      occupancy_lo[t] = held > 0 ? int'(held) : 0;
      if (occupancy_lo[t] > occupancy_lo_max[t]) occupancy_lo_max[t] = occupancy_lo[t];
      total_lo += occupancy_lo[t];
      reserve_sum += model_reserve[t];
      if (occupancy_lo[t] > model_reserve[t]) shared_lo += occupancy_lo[t] - model_reserve[t];
      if (occupancy_lo[t] > model_limit[t] + model_head_max[t] && occupancy_errors < 10)
        fail($sformatf(
             "buffer model: tenant %0d holds at least %0d entries near cycle %0d, LIMIT is %0d with %0d headroom keys",
             t, occupancy_lo[t], model_cycle(), model_limit[t], model_head_max[t]));
      if (occupancy_lo[t] > model_limit[t] + model_head_max[t]) occupancy_errors++;
    end
    if ((total_lo > BufferEntries || shared_lo > OrdinaryEntries - reserve_sum + HeadroomEntries) &&
        occupancy_errors < 10)
      fail($sformatf("buffer model: at least %0d entries held (%0d beyond the reserves) near cycle %0d", total_lo,
                     shared_lo, model_cycle()));
    if (total_lo > BufferEntries || shared_lo > OrdinaryEntries - reserve_sum + HeadroomEntries) occupancy_errors++;

    model_budgets(occupancy_hi, budget_lo);
    model_budgets(occupancy_lo, budget_hi, 1'b1);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      ring_budget_lo[here][t] = budget_lo[t];
      ring_budget_hi[here][t] = budget_hi[t];
    end
    if (step < ModelFirstStep + ModelSlack) return;

    // key_xoff follows the budget a cycle late
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      int lowest;
      int highest;
      bit xoff;
      lowest  = budget_lo[t];
      highest = budget_hi[t];
      /*verilator unroll_disable*/
      for (int back = 1; back <= ModelSlack; back++) begin
        int k;
        k = (step - back) % ModelRing;
        if (ring_budget_lo[k][t] < lowest) lowest = ring_budget_lo[k][t];
        if (ring_budget_hi[k][t] > highest) highest = ring_budget_hi[k][t];
      end
      xoff = ring_xoff[here][t];
      if (lowest > model_level[t]) begin
        xoff_low_checks[t]++;
        if (xoff) begin
          if (xoff_errors < 10)
            fail($sformatf(
                 "key_xoff[%0d] high near cycle %0d with a budget of at least %0d and XOFF_LEVEL %0d",
                 t,
                 model_cycle(),
                 lowest,
                 model_level[t]
                 ));
          xoff_errors++;
        end
      end else if (highest <= model_level[t]) begin
        xoff_high_checks[t]++;
        if (!xoff) begin
          if (xoff_errors < 10)
            fail($sformatf(
                 "key_xoff[%0d] low near cycle %0d with a budget of at most %0d and XOFF_LEVEL %0d",
                 t,
                 model_cycle(),
                 highest,
                 model_level[t]
                 ));
          xoff_errors++;
        end
      end
    end

    // HEAD KEYS WAITING
    // A head key that can be admitted stays admissible until it is, because only its own source takes
    // that source's headroom and reorder slots, and round robin admits it within SourceCount cycles.
    // key_tready low from one cycle before to StallSpan cycles after a cycle with a free reorder slot
    // therefore shows a head that waited in it. Such a head lacks budget or has a tenant holding a
    // headroom key, so the upper bound counts every cycle with a key of the tenant in a slice.
    begin
      int middle;
      middle = step - StallSpan - 1;
      /*verilator unroll_disable*/
      for (int t = 0; t < TenantCount; t++) begin
        int highest;
        bit stalled_head;
        highest = 0;
        /*verilator unroll_disable*/
        for (int k = middle - ModelSlack / 2; k <= middle + ModelSlack / 2; k++)
        if (ring_budget_hi[k%ModelRing][t] > highest) highest = ring_budget_hi[k%ModelRing][t];
        stalled_head = 1'b0;
        /*verilator unroll_disable*/
        for (int s = 0; s < SourceCount; s++) begin
          bit low_throughout;
          low_throughout = 1'b1;
          /*verilator unroll_disable*/
          for (int k = middle - 1; k <= middle + StallSpan; k++) if (ring_tready[k%ModelRing][s]) low_throughout = 1'b0;
          if (ring_pair[middle%ModelRing][s] == t && ring_rob_free[middle%ModelRing][s] && low_throughout)
            stalled_head = 1'b1;
        end
        if (ring_in_slice[middle%ModelRing][t]) backpressure_hi[t]++;
        if (stalled_head && highest == 0) backpressure_lo[t]++;
      end
    end
  endfunction

  function automatic void model_sample();
    int here;
    here = model_step % ModelRing;
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) begin
      if (key_tvalid[s] && key_tready[s]) begin
        tb_port_key_t item;
        item = key_unpack(key_tdata[s]);
        model_taken[item.tenant]++;
        model_recent[s][0] = model_recent[s][1];
        model_recent[s][1] = item.tenant;
      end
    end
    if (result_tvalid && result_tready) begin
      tb_result_t result;
      result = result_unpack(result_tdata);
      model_done[result.tenant]++;
    end
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      int recent;
      recent = 0;
      /*verilator unroll_disable*/
      for (int s = 0; s < SourceCount; s++) recent += int'(model_recent[s][0] == t) + int'(model_recent[s][1] == t);
      ring_taken[here][t] = model_taken[t];
      ring_admitted[here][t] = model_taken[t] - longint'(recent);
      ring_done[here][t] = model_done[t];
      ring_in_slice[here][t] = recent != 0;
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++)
    ring_pair[here][s] = (model_recent[s][0] == model_recent[s][1]) ? model_recent[s][1] : -1;
    ring_xoff[here] = key_xoff;
    ring_tready[here] = key_tready;
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) ring_rob_free[here][s] = source_taken[s] - source_answered[s] < RobSlotCount - 4;
    if (model_step >= ModelLag + ModelFirstStep) model_evaluate(model_step - ModelLag);
    model_step++;
  endfunction

  function automatic void model_start();
    model_step = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      model_taken[t] = u_scoreboard.accepted[t];
      model_done[t] = tenant_results(t);
      xoff_low_checks[t] = 0;
      xoff_high_checks[t] = 0;
      backpressure_lo[t] = 0;
      backpressure_hi[t] = 0;
      occupancy_lo_max[t] = 0;
      model_head_max[t] = headroom_most(t);
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) model_recent[s] = '{-1, -1};
    model_on = 1'b1;
  endfunction

  always @(posedge clk) if (model_on && rst_n) model_sample();

  // Budget of a tenant in an empty buffer.
  function automatic int idle_budget(int tenant);
    int occupancy[TenantCount];
    int budget[TenantCount];
    foreach (occupancy[t]) occupancy[t] = 0;
    model_budgets(occupancy, budget);
    return budget[tenant];
  endfunction

  // With the buffer empty every budget is exact, so key_xoff and the XOFF register are checked bit for bit.
  task automatic check_idle_xoff(string when);
    logic [TenantCount-1:0] expected;
    logic [31:0] data;
    repeat (4) @(posedge clk);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) expected[t] = idle_budget(t) <= model_level[t];
    check(key_xoff === expected, $sformatf("%s: key_xoff %04h with an empty buffer, %04h expected", when, key_xoff,
                                           expected));
    reg_read(RegXoff, data);
    check(data[15:0] === expected, $sformatf("%s: XOFF register %04h, %04h expected", when, data[15:0], expected));
  endtask

  // PASS COUNTER WINDOWS
  longint window_start      [TenantCount];
  longint window_end        [TenantCount];
  longint window_start_cycle[TenantCount];
  longint window_end_cycle  [TenantCount];

  // Each counter is read at the same offset in both snapshots, so every tenant's window has the same length.
  task automatic snapshot_passes(bit at_end);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      longint value;
      longint at;
      at = cycle;
      read_counter(t, CounterPass, value);
      if (at_end) begin
        window_end[t] = value;
        window_end_cycle[t] = at;
      end else begin
        window_start[t] = value;
        window_start_cycle[t] = at;
      end
    end
  endtask

  function automatic longint window_passes(int tenant);
    return window_end[tenant] - window_start[tenant];
  endfunction

  function automatic real window_cycles();
    longint span;
    span = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) span += window_end_cycle[t] - window_start_cycle[t];
    return real'(span) / real'(TenantCount);
  endfunction

  // The counters are read a few cycles apart, so the passes counted are divided by the span from the
  // first read to the last, which can only understate the rate.
  function automatic real window_rate();
    return real'(window_union_passes()) / real'(window_union_cycles());
  endfunction

  function automatic void print_rate(string name, string what);
    $display("%s: %0.4f passes per cycle (%0d passes from the first read to the last, %0d cycles; %0.4f over the mean window of %0.1f cycles), %s",
             name, window_rate(), window_union_passes(), window_union_cycles(),
             real'(window_union_passes()) / window_cycles(), window_cycles(), what);
  endfunction

  // Every tenant's window lies within this span, so the passes in all of them cannot exceed it.
  function automatic longint window_union_cycles();
    longint first;
    longint last;
    first = window_start_cycle[0];
    last  = window_end_cycle[0];
    /*verilator unroll_disable*/
    for (int t = 1; t < TenantCount; t++) begin
      if (window_start_cycle[t] < first) first = window_start_cycle[t];
      if (window_end_cycle[t] > last) last = window_end_cycle[t];
    end
    return last - first;
  endfunction

  function automatic longint window_union_passes();
    longint passes;
    passes = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) passes += window_passes(t);
    return passes;
  endfunction

  // Measures the PASS counters over a window with every backlogged tenant kept busy.
  task automatic measure_window(int warmup, int length);
    repeat (warmup) @(posedge clk);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) traffic_starved[t] = 0;
    traffic_measuring = 1'b1;
    snapshot_passes(1'b0);
    repeat (length) @(posedge clk);
    snapshot_passes(1'b1);
    traffic_measuring = 1'b0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++)
    check(traffic_starved[t] == 0, $sformatf(
          "tenant %0d had no key waiting in %0d cycles of the window, so it was not backlogged",
          t,
          traffic_starved[t]
          ));
  endtask

  task automatic traffic_reset_state();
    clear_plan();
    model_defaults();
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      traffic_pushed[t] = u_scoreboard.accepted[t];
      expect_enabled[t] = 1'b0;
      expect_passes[t] = 0;
      expect_hits[t] = 0;
      expect_misses[t] = 0;
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) source_outstanding_max[s] = 0;
    clear_stalls();
  endtask

  task automatic load_all_mixed(int weight[TenantCount]);
    reg_write(RegUpdateGap, 2);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      load_mixed(t, weight[t]);
      expect_enabled[t] = 1'b1;
    end
  endtask

  // THROUGHPUT, ALL TENANTS BACKLOGGED
  task automatic test_throughput_backlogged();
    int weight[TenantCount];
    real rate;
    watchdog(600000);
    traffic_reset_state();
    foreach (weight[t]) weight[t] = 1 + t % 4;
    load_all_mixed(weight);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) traffic_backlog[t] = 12;
    start_feeding();
    measure_window(3000, 40000);
    stop_feeding();
    drain(400000);
    rate = window_rate();
    print_rate("throughput_backlogged", "16 tenants, chains of 1 to 4 rows");
    check(rate >= PassesPerCycleTarget, $sformatf("throughput_backlogged: %0.4f passes per cycle, target %0.2f", rate,
                                                  PassesPerCycleTarget));
    check(window_union_passes() <= window_union_cycles(), $sformatf(
          "throughput_backlogged: %0d passes counted within %0d cycles, more than one slot per cycle",
          window_union_passes(),
          window_union_cycles()
          ));
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) check_counters(t, 1'b0);
  endtask

  // FAIRNESS WITH A FLOODING TENANT
  // The share of a tenant is the passes granted in the window to all tenants with keys waiting
  // throughout it (all 16 here), divided by their number, since the weights are equal. Every tenant
  // other than the flooder must receive at least 95% of it. Every sender honours key_xoff within the
  // stop window, and the peak reorder occupancy of each source is held to its residence bound.
  task automatic test_fairness_flood(bit shared);
    int weight[TenantCount];
    int flooder;
    longint total;
    real share;
    real worst;
    int worst_tenant;
    string name;
    watchdog(1500000);
    name = shared ? "fairness_flood_shared" : "fairness_flood_alone";
    traffic_reset_state();
    foreach (weight[t]) weight[t] = 1;
    load_all_mixed(weight);
    flooder = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      traffic_backlog[t] = 16;
      traffic_mix[t] = '{1, 0, 0, 0};
      if (shared) traffic_source_mask[t] = 1 << (t / 4);
      else traffic_source_mask[t] = (t == 0) ? 1 : 1 << (1 + (t - 1) / 5);
    end
    traffic_mix[flooder] = '{0, 0, 0, 1};
    traffic_backlog[flooder] = 48;
    set_sources(1'b1, 0);
    start_feeding();
    measure_window(3000, 100000);
    stop_feeding();
    drain(600000);
    report_stalls(name);
    check_occupancy(name);
    check(sender_errors == 0, $sformatf("%s: %0d keys started against key_xoff", name, sender_errors));

    total = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) total += window_passes(t);
    share = real'(total) / real'(TenantCount);
    worst = 10.0;
    worst_tenant = -1;
    $display("%s: %0.1f cycles, %0d passes (%0.4f per cycle), share %0.1f passes per tenant", name, window_cycles(),
             total, real'(total) / window_cycles(), share);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      real ratio;
      ratio = real'(window_passes(t)) / share;
      $display("%s: tenant %2d source mask %b passes %0d, %0.3f of its share%s", name, t, 4'(traffic_source_mask[t]),
               window_passes(t), ratio, t == flooder ? " (flooder, four passes per key)" : "");
      if (t != flooder && ratio < worst) begin
        worst = ratio;
        worst_tenant = t;
      end
    end
    $display("%s: lowest share of a tenant other than the flooder is %0.3f (tenant %0d), target %0.2f", name, worst,
             worst_tenant, FairShareTarget);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++)
    if (t != flooder)
      check(real'(window_passes(t)) >= FairShareTarget * share, $sformatf(
            "%s: tenant %0d got %0d passes, %0.3f of its share of %0.1f, target %0.2f",
            name,
            t,
            window_passes(t),
            real'(window_passes(t)) / share,
            share,
            FairShareTarget
            ));
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) check_counters(t, 1'b0);
  endtask

  // INTERLEAVED ROUNDS
  // Every weight is 255. Tenant 0 may hold LimitMax entries and floods four-pass keys. The others
  // hold 4 entries each. A small tenant's fair share is the equal share of all passes, or what 4 entries
  // can carry (one pass per entry per recirculation loop) if that is less.
  task automatic test_interleaved_rounds();
    int weight[TenantCount];
    longint total;
    real share;
    real carried;
    real fair;
    real worst;
    int worst_tenant;
    watchdog(1000000);
    traffic_reset_state();
    foreach (weight[t]) weight[t] = 255;
    set_buffer(0, LimitMax, 4, DefaultXoffLevel);
    /*verilator unroll_disable*/
    for (int t = 1; t < TenantCount; t++) set_buffer(t, 4, 4, DefaultXoffLevel);
    load_all_mixed(weight);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      traffic_backlog[t] = 8;
      traffic_source_mask[t] = (t == 0) ? 1 : 1 << (1 + (t - 1) / 5);
    end
    traffic_mix[0] = '{0, 0, 0, 1};
    traffic_backlog[0] = 80;
    model_release_lag[0] = 64;
    model_start();
    start_feeding();
    measure_window(4000, 30000);
    stop_feeding();
    drain(600000);
    repeat (ModelLag + 8) @(posedge clk);
    model_on = 1'b0;

    total = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) total += window_passes(t);
    share = real'(total) / real'(TenantCount);
    carried = 4.0 * window_cycles() / real'(RecirculationCycles);
    fair = share < carried ? share : carried;
    worst = 10.0;
    worst_tenant = -1;
    $display("interleaved_rounds: %0.1f cycles, %0d passes, equal share %0.1f, 4 entries carry %0.1f", window_cycles(),
             total, share, carried);
    $display("interleaved_rounds: tenant 0 held at least %0d entries, passes %0d (%0.3f of the equal share)",
             occupancy_lo_max[0], window_passes(0), real'(window_passes(0)) / share);
    /*verilator unroll_disable*/
    for (int t = 1; t < TenantCount; t++) begin
      real ratio;
      ratio = real'(window_passes(t)) / fair;
      if (ratio < worst) begin
        worst = ratio;
        worst_tenant = t;
      end
      check(real'(window_passes(t)) >= FairShareTarget * fair, $sformatf(
            "interleaved_rounds: tenant %0d got %0d passes, %0.3f of its fair share %0.1f", t, window_passes(t), ratio,
            fair));
    end
    $display("interleaved_rounds: lowest small-tenant share %0.3f of fair (tenant %0d), target %0.2f", worst,
             worst_tenant, FairShareTarget);
    check(occupancy_lo_max[0] >= LimitMax - 8, $sformatf(
          "interleaved_rounds: tenant 0 held at most %0d entries by the lower bound, so the case was not reached",
          occupancy_lo_max[0]));
    check(xoff_errors == 0 && occupancy_errors == 0, "interleaved_rounds: buffer model disagreed");
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) check_counters(t, 1'b0);
  endtask

  // KEY_XOFF AND THE BUDGET RULE
  // Tenant 0 floods four-pass keys alone on source 0, tenant 1 floods single-pass keys alone on
  // source 1, tenants 2 and 3 share source 2 with mixed chains, and tenant 4 keeps at most its
  // RESERVE of keys outstanding alone on source 3. Tenant 5 is enabled and idle at the highest
  // XOFF_LEVEL its RESERVE allows, so its key_xoff bit must stay low while the others drain the shared
  // pool, and tenants 6 and 7 check the level at an empty buffer.
  longint guard_taken[$];
  longint guard_latency_max = 0;
  bit     guard_watch = 1'b0;

  always @(posedge clk) begin
    if (guard_watch && rst_n) begin
      if (key_tvalid[3] && key_tready[3]) guard_taken.push_back(cycle);
      if (result_tvalid && result_tready && result_unpack(result_tdata).source == 3 && guard_taken.size() != 0) begin
        longint latency;
        latency = cycle - guard_taken.pop_front();
        if (latency > guard_latency_max) guard_latency_max = latency;
      end
    end
  end

  task automatic test_xoff(bit honour);
    int weight[TenantCount];
    int guard;
    int others_weight;
    int guard_bound;
    longint low_checks;
    longint high_checks;
    string name;
    watchdog(1500000);
    name  = honour ? "xoff_honoured" : "xoff_ignored";
    guard = 4;
    traffic_reset_state();
    reg_write(RegUpdateGap, 2);
    weight = '{1, 4, 8, 8, 8, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
    set_buffer(0, LimitMax, 4, 3);
    set_buffer(1, LimitMax, 6, 3);
    set_buffer(3, 12, 5, 4);
    set_buffer(guard, 16, 8, 2);
    set_buffer(5, 24, 20, 19);
    set_buffer(6, 8, 4, 3);
    set_buffer(7, 10, 4, 0);
    /*verilator unroll_disable*/
    for (int t = 0; t < 6; t++) begin
      load_mixed(t, weight[t]);
      expect_enabled[t] = 1'b1;
    end
    check_idle_xoff("after configuration");

    traffic_source_mask[0] = 1;
    traffic_mix[0] = '{0, 0, 0, 1};
    traffic_backlog[0] = 64;
    traffic_source_mask[1] = 2;
    traffic_mix[1] = '{1, 0, 0, 0};
    traffic_backlog[1] = 48;
    traffic_source_mask[2] = 4;
    traffic_backlog[2] = 32;
    traffic_source_mask[3] = 4;
    traffic_backlog[3] = 16;
    traffic_source_mask[guard] = 8;
    traffic_mix[guard] = '{1, 0, 0, 0};
    traffic_cap[guard] = model_reserve[guard];
    model_release_lag[0] = 64;
    model_release_lag[1] = 16;
    model_release_lag[guard] = 16;
    set_sources(honour, 0);
    u_source3.honour_xoff = 1'b1;

    guard_taken.delete();
    guard_latency_max = 0;
    guard_watch = 1'b1;
    model_start();
    start_feeding();
    /*verilator unroll_disable*/
    for (int phase = 0; phase < 6; phase++) begin
      traffic_paused[0] = (phase == 1 || phase == 5);
      traffic_paused[1] = (phase == 3 || phase == 5);
      traffic_paused[2] = (phase == 3);
      repeat (4000) @(posedge clk);
    end
    stop_feeding();
    drain(600000);
    repeat (ModelLag + 8) @(posedge clk);
    model_on = 1'b0;
    guard_watch = 1'b0;
    check_idle_xoff("after traffic");

    // a level at the RESERVE is refused, and the highest legal level leaves an idle tenant out of xoff
    reg_write(tenant_register(7, TenantBuffer), buffer_value(10, 4, 4), RespSlverr);
    reg_expect(tenant_register(7, TenantBuffer), buffer_value(10, 4, 0), 32'hFF_FFFF,
               "BUFFER of tenant 7 after a refused XOFF_LEVEL");
    set_buffer(7, 10, 9, 8);
    check_idle_xoff("after tenant 7 was set to RESERVE 9 and XOFF_LEVEL 8");

    // model agreement
    low_checks  = 0;
    high_checks = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      low_checks += xoff_low_checks[t];
      high_checks += xoff_high_checks[t];
    end
    $display("%s: key_xoff judged low in %0d and high in %0d tenant-cycles, %0d disagreements", name, low_checks,
             high_checks, xoff_errors);
    /*verilator unroll_disable*/
    for (int t = 0; t < 8; t++)
    $display("%s: tenant %0d LIMIT %0d RESERVE %0d XOFF_LEVEL %0d: judged low %0d, high %0d, held at least %0d", name,
             t, model_limit[t], model_reserve[t], model_level[t], xoff_low_checks[t], xoff_high_checks[t],
             occupancy_lo_max[t]);
    check(low_checks >= 1000 && high_checks >= 1000, $sformatf(
          "%s: the buffer model could judge key_xoff in only %0d low and %0d high tenant-cycles", name, low_checks,
          high_checks));
    check(xoff_low_checks[5] >= 1000 && xoff_high_checks[5] == 0, $sformatf(
          "%s: idle tenant 5 was judged low in %0d and high in %0d cycles", name, xoff_low_checks[5],
          xoff_high_checks[5]));
    check(xoff_errors == 0, $sformatf("%s: %0d key_xoff disagreements with the budget rule", name, xoff_errors));
    check(occupancy_errors == 0, $sformatf("%s: %0d buffer occupancy errors", name, occupancy_errors));

    // BACKPRESSURE against the bounds of the model
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      longint value;
      read_counter(t, CounterBackpressure, value);
      if (t < 8)
        $display("%s: tenant %0d BACKPRESSURE %0d, model bounds %0d to %0d", name, t, value, backpressure_lo[t],
                 backpressure_hi[t]);
      check(value >= backpressure_lo[t] && value <= backpressure_hi[t], $sformatf(
            "%s: tenant %0d BACKPRESSURE %0d outside the model bounds %0d to %0d",
            name,
            t,
            value,
            backpressure_lo[t],
            backpressure_hi[t]
            ));
      if (t == guard)
        check(value == 0, $sformatf(
              "%s: tenant %0d never held more than its RESERVE, yet BACKPRESSURE is %0d", name, t, value));
    end
    if (!honour)
      check(backpressure_lo[0] > 1000, $sformatf(
            "%s: tenant 0 certainly stalled its source in only %0d cycles", name, backpressure_lo[0]));

    // reserved entries are admitted at once, so the guard waits only for its turns
    others_weight = 0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) if (t != guard) others_weight += weight[t];
    guard_bound = IdleLatencyTarget + SourceCount + model_reserve[guard] * (others_weight + 15);
    $display("%s: tenant %0d worst latency %0d cycles, bound %0d", name, guard, guard_latency_max, guard_bound);
    check(guard_latency_max <= longint'(guard_bound), $sformatf(
          "%s: tenant %0d within its RESERVE waited %0d cycles for a result, bound %0d",
          name,
          guard,
          guard_latency_max,
          guard_bound
          ));
    check(tenant_results(guard) > 100, $sformatf("%s: only %0d results of tenant %0d", name, tenant_results(guard),
                                                  guard));
    /*verilator unroll_disable*/
    for (int t = 0; t < 6; t++) check_counters(t, 1'b0);
  endtask

  // ONE SOURCE, ONE KEY IN SIX TAKING FOUR PASSES
  task automatic test_single_source_chains();
    int weight[TenantCount];
    real rate;
    watchdog(600000);
    traffic_reset_state();
    foreach (weight[t]) weight[t] = 1;
    load_all_mixed(weight);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      traffic_backlog[t] = 8;
      traffic_source_mask[t] = 1;
      traffic_mix[t] = '{5, 0, 0, 1};
    end
    start_feeding();
    measure_window(3000, 30000);
    stop_feeding();
    drain(400000);
    rate = window_rate();
    print_rate("single_source_chains", "all tenants on source 0, one key in six taking four passes");
    check(rate >= PassesPerCycleTarget, $sformatf("single_source_chains: %0.4f passes per cycle, target %0.2f", rate,
                                                  PassesPerCycleTarget));
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) check_counters(t, 1'b0);
  endtask

  // CHAINS AND SINGLE-PASS KEYS ON ONE SOURCE
  task automatic test_mixed_chains_order();
    int tenants;
    watchdog(1500000);
    traffic_reset_state();
    tenants = 8;
    reg_write(RegUpdateGap, 2);
    /*verilator unroll_disable*/
    for (int t = 0; t < tenants; t++) begin
      load_mixed(t, 1 + t % 3);
      expect_enabled[t] = 1'b1;
      traffic_backlog[t] = 6;
      if (t % 2 == 0) traffic_mix[t] = '{3, 1, 1, 2};
      else traffic_mix[t] = '{1, 0, 0, 1};
    end
    expect_counting = 1'b1;
    set_sources(1'b1, 10);
    u_sink.ready_percent = 60;
    start_feeding();
    repeat (8000) @(posedge clk);

    // results stopped until every source has used its reorder slots, mostly with single-pass keys to
    // keep the fill short
    stop_feeding();
    set_sources(1'b1, 0);
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) source_outstanding_max[s] = 0;
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) begin
      /*verilator unroll_disable*/
      for (int k = 0; k < RobSlots + OutputStageDepth + SliceDepth + 8; k++) begin
        int t;
        t = (s + SourceCount * random_below(2)) % tenants;
        push_key(t, mixed_key(t, k % 8 == 0 ? 1 + random_below(4) : 1), s);
        traffic_pushed[t]++;
      end
    end
    u_sink.stall = 1'b1;
    begin
      longint start;
      int settled;
      start   = cycle;
      settled = 0;
      while (settled < 200 && cycle - start < 8 * RobSlots * SourceCount) begin
        bit full;
        full = 1'b1;
        /*verilator unroll_disable*/
        for (int s = 0; s < SourceCount; s++) if (key_tready[s] || source_taken[s] - source_answered[s] < RobSlotCount) full = 1'b0;
        settled = full ? settled + 1 : 0;
        @(posedge clk);
      end
      $display("mixed_chains_order: reorder slots of every source taken after %0d cycles", cycle - start);
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < SourceCount; s++) begin
      $display("mixed_chains_order: source %0d held up to %0d keys without a result while the port was stopped, %0d at the end with key_tready %b",
               s, source_outstanding_max[s], source_taken[s] - source_answered[s], key_tready[s]);
      check(source_outstanding_max[s] >= RobSlotCount &&
            source_outstanding_max[s] <= RobSlotCount + PortStages,
            $sformatf(
            "mixed_chains_order: source %0d had %0d keys without a result, %0d reorder slots, %0d in the output stage and %0d in the slice expected",
            s,
            source_outstanding_max[s],
            RobSlots,
            OutputStageDepth,
            SliceDepth
            ));
    end
    u_sink.stall = 1'b0;
    u_sink.ready_percent = 30;
    start_feeding();
    repeat (6000) @(posedge clk);
    stop_feeding();
    drain(600000);
    expect_counting = 1'b0;
    $display("mixed_chains_order: %0d of the keys took more than one pass", chained_taken);
    check(chained_taken > 1000, $sformatf("mixed_chains_order: only %0d chained keys", chained_taken));
    check(passes_bad == 0, "mixed_chains_order: a key reached a row outside its layout");
    /*verilator unroll_disable*/
    for (int t = 0; t < tenants; t++) begin
      longint value;
      read_counter(t, CounterPass, value);
      check(value == expect_passes[t], $sformatf("mixed_chains_order: tenant %0d PASS counter %0d, %0d passes expected",
                                                 t, value, expect_passes[t]));
      check_counters(t, 1'b0);
    end
  endtask

  // COUNTERS AGAINST THE REFERENCE MODEL
  // Tenant 3 has weight 1 against 255 for the others, holds 4 entries and sits alone on source 3,
  // whose sender ignores key_xoff, so its head key waits for budget for long stretches. Tenant 6 is
  // disabled and its keys take one pass each.
  task automatic test_counters();
    int weight[TenantCount];
    int order[$];
    longint value;
    longint read_at;
    watchdog(1500000);
    traffic_reset_state();
    reg_write(RegUpdateGap, 2);
    foreach (weight[t]) weight[t] = 255;
    weight[3] = 1;
    set_buffer(3, 4, 4, DefaultXoffLevel);
    /*verilator unroll_disable*/
    for (int t = 0; t < 8; t++) begin
      if (t == 6) continue;
      load_mixed(t, weight[t], t != 7);
      expect_enabled[t] = 1'b1;
    end

    // At weight 1 the disabled tenant would get only the slots the others leave.
    reg_write(tenant_register(6, TenantConfig), config_value(1'b0, weight[6]));
    /*verilator unroll_disable*/
    for (int t = 0; t < 8; t++) begin
      traffic_backlog[t] = 8;
      traffic_source_mask[t] = 7;
    end
    traffic_source_mask[3] = 8;
    traffic_mix[3] = '{1, 0, 0, 0};
    traffic_mix[7] = '{1, 0, 0, 0};
    model_release_lag[3] = IdleLatencyTarget;  // results of source 3 also wait for the result port
    set_sources(1'b1, 0);
    u_source3.honour_xoff = 1'b0;
    expect_counting = 1'b1;
    model_start();
    start_feeding();
    repeat (20000) @(posedge clk);
    stop_feeding();

    // the counters are read from two cycles after the last result
    while (keys_waiting() != 0 || u_scoreboard.outstanding() != 0) @(posedge clk);
    while (cycle < last_result_cycle + 2) @(posedge clk);
    read_at = cycle - last_result_cycle;
    order.push_back(last_result_tenant);
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) if (t != last_result_tenant) order.push_back(t);
    foreach (order[i]) begin
      int t;
      t = order[i];
      read_counter(t, CounterHit, value);
      check(value == expect_hits[t], $sformatf("tenant %0d HIT counter %0d, reference model %0d", t, value,
                                               expect_hits[t]));
      read_counter(t, CounterMiss, value);
      check(value == expect_misses[t], $sformatf("tenant %0d MISS counter %0d, reference model %0d", t, value,
                                                 expect_misses[t]));
      read_counter(t, CounterPass, value);
      check(value == expect_passes[t], $sformatf("tenant %0d PASS counter %0d, %0d passes expected", t, value,
                                                 expect_passes[t]));
      read_counter(t, CounterUpdateSlot, value);
      check(value == slot_commands[t], $sformatf("tenant %0d UPDATE_SLOT counter %0d, %0d slot commands sent", t,
                                                 value, slot_commands[t]));
      if (t < 8)
        $display("counters: tenant %0d PASS %0d HIT %0d MISS %0d DISABLED %0d", t, expect_passes[t], expect_hits[t],
                 expect_misses[t], u_scoreboard.status_count[t][StatusDisabled]);
    end
    $display("counters: first read issued %0d cycles after the last result", read_at);
    check(passes_bad == 0, "counters: a key reached a row outside its layout");
    check(chained_taken > 500, $sformatf("counters: only %0d chained keys", chained_taken));
    check(u_scoreboard.status_count[6][StatusDisabled] > 100, "counters: too few keys of the disabled tenant");

    repeat (ModelLag + 8) @(posedge clk);
    model_on = 1'b0;
    expect_counting = 1'b0;
    /*verilator unroll_disable*/
    for (int t = 0; t < TenantCount; t++) begin
      read_counter(t, CounterBackpressure, value);
      if (t < 8)
        $display("counters: tenant %0d BACKPRESSURE %0d, model bounds %0d to %0d", t, value, backpressure_lo[t],
                 backpressure_hi[t]);
      check(value >= backpressure_lo[t] && value <= backpressure_hi[t], $sformatf(
            "counters: tenant %0d BACKPRESSURE %0d outside the model bounds %0d to %0d",
            t,
            value,
            backpressure_lo[t],
            backpressure_hi[t]
            ));
    end
    check(backpressure_lo[3] > 1000, $sformatf(
          "counters: tenant 3 certainly waited for budget in only %0d cycles", backpressure_lo[3]));
    check(xoff_errors == 0 && occupancy_errors == 0, "counters: buffer model disagreed");
  endtask

  // TEST PROCESSES
  initial begin
    wait (started);
    if (test_name == "throughput_backlogged") begin
      test_throughput_backlogged();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fairness_flood_alone") begin
      test_fairness_flood(1'b0);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fairness_flood_shared") begin
      test_fairness_flood(1'b1);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "interleaved_rounds") begin
      test_interleaved_rounds();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "xoff_honoured") begin
      test_xoff(1'b1);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "xoff_ignored") begin
      test_xoff(1'b0);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "single_source_chains") begin
      test_single_source_chains();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "mixed_chains_order") begin
      test_mixed_chains_order();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "counters") begin
      test_counters();
      finish_test();
    end
  end
