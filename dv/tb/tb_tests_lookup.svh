// SINGLE TENANT
task automatic test_single_tenant();
  tb_rule_t rules  [$];
  tb_layout layout;
  watchdog(600000);
  reg_expect(RegId, {8'h01, 8'(VariantNumber), 16'hAC1D}, '1, "ID");
  reg_expect(RegBucketRows, BUCKET_ROWS, '1, "BUCKET_ROWS");
  reg_expect(RegIndexDepth, INDEX_DEPTH, '1, "INDEX_DEPTH");
  reg_write(RegUpdateGap, 2);

  layout = cluster_layout(seed, 48, 10, 0, 0, 0, rules);
  check(layout != null, "cluster layout failed");
  if (layout == null) return;
  check(layout.largest_chain == 1, $sformatf("cluster layout has a chain of %0d", layout.largest_chain));

  // a disabled tenant answers DISABLED
  push_keys(0, rules, 40, 50);
  drain();

  load_tenant(0, layout, rules);
  push_keys(0, rules, 1500, 75);
  drain();
  check_counters(0, 1'b1);
endtask

// ALL TENANTS
task automatic test_all_tenants();
  tb_rule_t rules[TenantCount][$];
  tb_layout layout;
  int tenants;
  int rows_per_tenant;
  int rule_count;
  watchdog(2000000);
  tenants = INDEX_DEPTH / 1024 < TenantCount ? INDEX_DEPTH / 1024 : TenantCount;
  rows_per_tenant = BUCKET_ROWS / TenantCount;
  rule_count = rows_per_tenant < 48 ? rows_per_tenant : 48;
  reg_write(RegUpdateGap, 2);
  $display("all_tenants: %0d tenants, %0d rules each", tenants, rule_count);

  /*verilator unroll_disable*/
  for (int t = 0; t < tenants; t++) begin
    layout = cluster_layout(seed * 31 + t, rule_count, 10, t * 1024, t * rows_per_tenant, t * 1000, rules[t]);
    check(layout != null, $sformatf("cluster layout for tenant %0d failed", t));
    if (layout == null) return;
    load_tenant(t, layout, rules[t], 1'b1, 1 + t % 4);
  end

  // own keys, then keys made from the next tenant's rules to probe isolation
  /*verilator unroll_disable*/
  for (int round = 0; round < 3; round++) begin
    /*verilator unroll_disable*/
    for (int t = 0; t < tenants; t++) push_keys(t, rules[t], 60, 75);
    /*verilator unroll_disable*/
    for (int t = 0; t < tenants; t++) push_keys(t, rules[(t+1)%tenants], 15, 100);
  end
  drain();
  /*verilator unroll_disable*/
  for (int t = 0; t < tenants; t++) check_counters(t, 1'b1);
endtask

// BACKPRESSURE ON EVERY PORT
task automatic test_backpressure();
  tb_rule_t rules[TenantCount][$];
  tb_layout layout;
  int tenants;
  watchdog(3000000);
  tenants = INDEX_DEPTH / 1024 < 8 ? INDEX_DEPTH / 1024 : 8;
  u_update.gap_percent = 30;
  u_axil.delay_limit = 4;
  reg_write(RegUpdateGap, 3);
  /*verilator unroll_disable*/
  for (int t = 0; t < tenants; t++) begin
    int limit;
    int level;
    limit = 4 + random_below(21);
    level = random_below(4);
    reg_write(tenant_register(t, TenantBuffer), buffer_value(limit, DefaultReserve, level));
    layout = cluster_layout(seed * 17 + t, 32, 10, t * 1024, t * 64, t * 1000, rules[t]);
    check(layout != null, "cluster layout failed");
    if (layout == null) return;
    load_tenant(t, layout, rules[t], 1'b1, 1 + random_below(8));
  end

  // xoff honoured on two sources and ignored on the other two
  set_sources(1'b1, 30);
  u_source2.honour_xoff = 1'b0;
  u_source3.honour_xoff = 1'b0;
  u_sink.ready_percent  = 35;
  /*verilator unroll_disable*/
  for (int t = 0; t < tenants; t++) push_keys(t, rules[t], 200, 70);
  repeat (1500) @(posedge clk);

  // result port stopped outright for a while
  u_sink.stall = 1'b1;
  /*verilator unroll_disable*/
  for (int t = 0; t < tenants; t++) push_keys(t, rules[t], 100, 70);
  repeat (600) @(posedge clk);
  u_sink.stall = 1'b0;
  drain(400000);
  /*verilator unroll_disable*/
  for (int t = 0; t < tenants; t++) check_counters(t, 1'b1);
endtask

// IDLE LATENCY
task automatic test_latency();
  tb_rule_t rules[$];
  tb_rule_t none[$];
  tb_layout layout;
  longint worst;
  longint best;
  longint disabled_worst;
  watchdog(400000);
  reg_write(RegUpdateGap, 2);
  layout = cluster_layout(seed, 32, 10, 0, 0, 0, rules);
  check(layout != null, "cluster layout failed");
  if (layout == null) return;
  load_tenant(0, layout, rules);
  repeat (50) @(posedge clk);

  worst = 0;
  best  = 1000;
  /*verilator unroll_disable*/
  for (int i = 0; i < 24; i++) begin
    longint results_before;
    results_before = u_scoreboard.results;
    push_keys(0, rules, 1, (i % 3 == 0) ? 0 : 100, i % SourceCount);
    while (u_scoreboard.results == results_before && u_scoreboard.outstanding() + keys_waiting() != 0) @(posedge clk);
    if (u_scoreboard.last_latency > worst) worst = u_scoreboard.last_latency;
    if (u_scoreboard.last_latency < best) best = u_scoreboard.last_latency;
    repeat (40) @(posedge clk);
  end
  disabled_worst = 0;
  /*verilator unroll_disable*/
  for (int i = 0; i < 4; i++) begin
    longint results_before;
    results_before = u_scoreboard.results;
    push_keys(1, none, 1, 0, i);
    while (u_scoreboard.results == results_before && u_scoreboard.outstanding() + keys_waiting() != 0) @(posedge clk);
    if (u_scoreboard.last_latency > disabled_worst) disabled_worst = u_scoreboard.last_latency;
    repeat (40) @(posedge clk);
  end
  $display("idle single-pass latency, key handshake to result TVALID: min %0d, max %0d cycles (DISABLED: %0d)", best,
           worst, disabled_worst);
  check(worst <= 20, $sformatf("idle single-pass latency %0d cycles, above 20", worst));
  drain();
endtask

// FOUR-ROW CHAIN MATCHING IN ITS LAST SLOT
task automatic test_chain_last_slot();
  tb_rule_t chain[$];
  tb_rule_t other[$];
  tb_layout layout;
  tb_layout other_layout;
  int count;
  int pointer;
  longint four_pass;
  watchdog(800000);
  reg_write(RegUpdateGap, 2);
  count   = ChainLimit * SlotsPerRow;
  pointer = 16;

  // every slot but the last holds an exact destination that the probe keys avoid
  /*verilator unroll_disable*/
  for (int k = 0; k < count; k++) begin
    tb_rule_t r;
    r = empty_rule();
    r.src_port_hi = 65535;
    r.dst_port_hi = 65535;
    r.proto_any = 1'b1;
    r.rule_priority = 4000 - 8 * k;
    r.rule_index = 100 + k;
    r.action = 1 + k;
    if (k < count - 1) begin
      r.dst_addr = tb_lib::random_address(int'(next_random()));
      r.dst_len  = AddressBits;
    end else begin
      r.dst_port_lo = 1000;
      r.dst_port_hi = 1999;
      r.proto_any = 1'b0;
      r.proto = 6;
    end
    chain.push_back(r);
  end

  layout = new();
  layout.width = 10;
  layout.base = 0;
  msb_positions(10, layout.position);
  /*verilator unroll_disable*/
  for (int e = 0; e < 1024; e++) begin
    layout.index_pointer.push_back(pointer);
    layout.index_length.push_back(ChainLimit);
    layout.index_valid.push_back(1'b1);
  end
  /*verilator unroll_disable*/
  for (int k = 0; k < ChainLimit; k++) begin
    layout.row_number.push_back(pointer + k);
    /*verilator unroll_disable*/
    for (int s = 0; s < SlotsPerRow; s++) begin
      layout.row_slot.push_back(chain[k*SlotsPerRow+s]);
      layout.row_slot_valid.push_back(1'b1);
    end
  end
  load_tenant(0, layout, chain);

  // a single-pass tenant on the same sources, so results complete out of order
  other_layout = cluster_layout(seed + 5, 24, 10, 1024, 64, 2000, other);
  check(other_layout != null, "cluster layout failed");
  if (other_layout == null) return;
  load_tenant(1, other_layout, other);
  repeat (50) @(posedge clk);

  // one idle four-pass key
  begin
    tb_key_t key;
    key = tb_lib::random_key(int'(next_random()));
    key.dst_port = 1500;
    key.proto = 6;
    push_key(0, key, 0);
    drain();
    four_pass = u_scoreboard.last_latency;
    $display("idle four-pass latency, last slot hit: %0d cycles", four_pass);
  end

  /*verilator unroll_disable*/
  for (int i = 0; i < 200; i++) begin
    tb_key_t key;
    int kind;
    kind = random_below(10);
    if (kind < 5) begin
      key = tb_lib::random_key(int'(next_random()));
      key.dst_port = 1000 + random_below(1000);
      key.proto = 6;
    end else if (kind < 7) begin
      key = tb_lib::random_key(int'(next_random()));
      key.dst_port = 2000 + random_below(60000);
    end else begin
      key = tb_lib::key_for_rule(chain[random_below(count-1)], int'(next_random()));
    end
    push_key(0, key, random_below(SourceCount));
    push_keys(1, other, 1 + random_below(3), 70);
  end
  drain();
  check(u_scoreboard.status_count[0][StatusHit] > 100, $sformatf(
        "only %0d HIT results for the chained tenant", u_scoreboard.status_count[0][StatusHit]));
  check_counters(0, 1'b0);
  check_counters(1, 1'b1);
endtask

// KEYS ON MANY RULES' WILDCARDS
task automatic test_wildcard_replicated();
  tb_rule_t rules[$];
  tb_rule_t wild[$];
  tb_layout layout;
  int position[16];
  int wildcard_count;
  watchdog(800000);
  reg_write(RegUpdateGap, 2);
  wildcard_count = (SlotsPerRow == 8) ? 20 : 9;
  tb_lib::gen_cluster(24, 2, 10, seed, 0, rules);
  /*verilator unroll_disable*/
  for (int k = 0; k < wildcard_count; k++) begin
    tb_rule_t r;
    r = empty_rule();
    r.src_len = random_below(9);
    r.src_addr = tb_lib::random_address(int'(next_random())) & tb_prefix_mask(r.src_len);
    r.src_port_hi = 65535;
    r.dst_port_lo = random_below(60000);
    r.dst_port_hi = r.dst_port_lo + random_below(5000);
    r.proto_any = random_below(2) != 0;
    r.proto = r.proto_any ? 0 : 17;
    r.rule_priority = random_below(4096);
    r.rule_index = 500 + k;
    r.action = random_below(256);
    wild.push_back(r);
    rules.push_back(r);
  end
  msb_positions(10, position);
  layout = tb_lib::spread_layout(rules, position, 10, 0, 0, BUCKET_ROWS, 1 << 16);
  check(layout != null, "wildcard layout failed");
  if (layout == null) return;
  $display("wildcard layout: largest chain %0d, mean chain %0.2f, rows %0d", layout.largest_chain, layout.mean_chain,
           layout.rows_used);
  check(layout.largest_chain >= 3, $sformatf("wildcard layout has chains of only %0d rows", layout.largest_chain));
  load_tenant(0, layout, rules);
  push_keys(0, wild, 500, 100);
  push_keys(0, rules, 500, 80);
  drain();
  check_counters(0, 1'b0);
endtask

// SPILL HIT AND BUCKET HIT AT EQUAL PRIORITY
task automatic test_spill_tie();
  tb_rule_t bucket[$];
  tb_rule_t rules[$];
  tb_rule_t probes[$];
  tb_layout layout;
  int position[16];
  watchdog(600000);
  reg_write(RegUpdateGap, 2);
  tb_lib::gen_cluster(24, 3, 10, seed, 0, bucket);
  foreach (bucket[i]) begin
    bucket[i].rule_index = 2 * i + 1;
    rules.push_back(bucket[i]);
  end

  // spill copies with a wildcard destination, same priority, one index below or above
  /*verilator unroll_disable*/
  for (int i = 0; i < 12; i++) begin
    tb_rule_t r;
    r = bucket[2*i];
    r.dst_len = 0;
    r.dst_addr = '0;
    r.rule_index = (i % 2 == 0) ? 2 * (2 * i) : 2 * (2 * i) + 2;
    r.action = (bucket[2*i].action + 101) % 256;
    rules.push_back(r);
    probes.push_back(bucket[2*i]);
  end
  msb_positions(10, position);
  layout = tb_lib::spread_layout(rules, position, 10, 0, 0, BUCKET_ROWS, 4);
  check(layout != null, "spill layout failed");
  if (layout == null) return;
  check(layout.spill.size() == 12, $sformatf("%0d rules in the spill list, 12 expected", layout.spill.size()));
  load_tenant(0, layout, rules);

  // answers pile up behind a stopped result port
  u_sink.stall = 1'b1;
  push_keys(0, probes, 150, 100);
  push_keys(0, rules, 100, 80);
  repeat (800) @(posedge clk);
  u_sink.stall = 1'b0;
  drain();
  u_sink.ready_percent = 30;
  push_keys(0, probes, 200, 100);
  drain();
  check_counters(0, 1'b1);
endtask

// BUILDER LAYOUTS
task automatic test_builder(int kind);
  tb_rule_t rules[$];
  tb_layout layout;
  bit usable;
  watchdog(3000000);
  reg_write(RegUpdateGap, 2);
  if (kind == 0) tb_lib::gen_acl(400, seed, rules);
  else tb_lib::gen_firewall(400, seed, rules);
  layout = tb_lib::build(rules, 11, (kind == 0) ? TbMethodGain : TbMethodReplicaGain, 0, 0, BUCKET_ROWS, 32, 64);
  usable = layout != null && layout.width >= 10 && layout.width <= 16 &&
      layout.index_valid.size() == (1 << layout.width) && layout.index_pointer.size() == (1 << layout.width) &&
      layout.index_length.size() == (1 << layout.width) &&
      layout.row_slot.size() == layout.row_number.size() * SlotsPerRow &&
      layout.row_slot_valid.size() == layout.row_slot.size() && layout.spill.size() <= 32;
  check(usable, "table builder returned an unusable layout");
  if (!usable) return;
  tb_print_layout_stats(kind == 0 ? "acl" : "firewall", layout);
  load_tenant(0, layout, rules);
  push_keys(0, rules, 2000, 85);
  drain(400000);
  check_counters(0, 1'b0);
endtask

// HITLESS UPDATE UNDER TRAFFIC
// Each step adds or removes one rule. The new sub-table goes to fresh rows and one INDEX_WRITE swaps
// it in, or a one-row chain is rewritten in place, so every key sees the list before or after the step.
task automatic test_hitless_update();
  tb_rule_t rules[$];
  tb_rule_t extra[$];
  tb_layout layout;
  int position[16];
  int free_row;
  bit traffic_on;
  int current_pointer[1024];
  int current_length[1024];
  int in_place;
  watchdog(3000000);
  reg_write(RegUpdateGap, 8);
  // half-full rows leave room for inserts that keep a chain at one row
  msb_positions(10, position);
  tb_lib::gen_cluster(40, SlotsPerRow / 2, 10, seed, 0, rules);
  layout = tb_lib::spread_layout(rules, position, 10, 0, 0, BUCKET_ROWS, 1 << 16);
  check(layout != null, "cluster layout failed");
  if (layout == null) return;
  load_tenant(0, layout, rules);
  foreach (current_pointer[e]) begin
    current_pointer[e] = layout.index_pointer[e];
    current_length[e]  = layout.index_valid[e] ? layout.index_length[e] : 0;
  end
  in_place = 0;
  free_row = layout.rows_used + 8;
  tb_lib::gen_cluster(40, 1, 10, seed + 99, 5000, extra);
  u_sink.ready_percent = 80;
  set_sources(1'b1, 10);

  traffic_on = 1'b1;
  fork
    begin
      while (traffic_on) begin
        if (keys_waiting() < 16) push_keys(0, rules, 8, 80);
        repeat (4) @(posedge clk);
      end
    end
    begin
      /*verilator unroll_disable*/
      for (int step = 0; step < 24; step++) begin
        tb_rule_t next[$];
        tb_rule_t changed;
        tb_layout whole;
        int entry;
        tb_beat_t beats[$];
        next = rules;
        if (step % 3 != 2 || rules.size() < 2) begin
          // insert into an existing sub-table at a random priority
          changed = extra[step];
          changed.dst_addr = rules[random_below(rules.size())].dst_addr;
          changed.dst_len = AddressBits;
          next.push_back(changed);
        end else begin
          int victim;
          victim  = random_below(next.size());
          changed = next[victim];
          next.delete(victim);
        end
        entry = tb_rule_select_entry(changed, position, 10);
        whole = tb_lib::spread_layout(next, position, 10, 0, 0, BUCKET_ROWS, 1 << 16);
        check(whole != null, "layout after update failed");
        if (whole == null) break;

        // A row that only a one-row chain reaches is rewritten where keys read it.
        if ((step % 2 == 1 || in_place == 0) && current_length[entry] == 1 && whole.index_valid[entry] &&
            whole.index_length[entry] == 1)
        begin
          logic [RuleBits-1:0] image[SlotsPerRow];
          int row;
          row = whole.index_pointer[entry];
          /*verilator unroll_disable*/
          for (int s = 0; s < SlotsPerRow; s++)
          image[s] = rule_image(whole.row_slot[row*SlotsPerRow+s], 0, whole.row_slot_valid[row*SlotsPerRow+s]);
          row_write_beats(0, current_pointer[entry], image, beats);
          u_scoreboard.open_version(0, 1'b1, next);
          send_update(beats);
          fence_barrier(0);
          u_scoreboard.settle(0);
          rules = next;
          in_place++;
          continue;
        end

        // shadow rows, then the swap
        if (whole.index_valid[entry]) begin
          /*verilator unroll_disable*/
          for (int k = 0; k < whole.index_length[entry]; k++) begin
            int row;
            logic [RuleBits-1:0] image[SlotsPerRow];
            row = whole.index_pointer[entry] + k;
            /*verilator unroll_disable*/
            for (int s = 0; s < SlotsPerRow; s++)
            image[s] = rule_image(whole.row_slot[row*SlotsPerRow+s], 0, whole.row_slot_valid[row*SlotsPerRow+s]);
            row_write_beats(0, free_row + k, image, beats);
            send_update(beats);
          end
        end
        u_scoreboard.open_version(0, 1'b1, next);
        index_write_beats(0, entry, free_row, whole.index_length[entry], whole.index_valid[entry], beats);
        send_update(beats);
        fence_barrier(0);
        u_scoreboard.settle(0);
        current_pointer[entry] = free_row;
        current_length[entry]  = whole.index_valid[entry] ? whole.index_length[entry] : 0;
        if (whole.index_valid[entry]) free_row += whole.index_length[entry];
        rules = next;
      end
      traffic_on = 1'b0;
    end
  join
  drain(400000);
  $display("hitless_update: %0d of 24 steps rewrote a one-row chain in place", in_place);
  check(in_place > 0, "no step rewrote a row in place");
  check_counters(0, 1'b0);
endtask

// index entry of a rule that fixes every selected bit
function automatic int tb_rule_select_entry(tb_rule_t r, int position[16], int width);
  int entry;
  entry = 0;
  /*verilator unroll_disable*/
  for (int j = 0; j < width; j++) begin
    int fixed;
    fixed = tb_rule_select_bit(r, position[j]);
    if (fixed > 0) entry |= 1 << j;
  end
  return entry;
endfunction

// KEY-MASK CHANGE UNDER TRAFFIC
// The same rule list moves to a wider region with its own rows, then EPOCH_FLIP switches the key
// selection while keys keep arriving, so every result must still follow the one list.
task automatic test_mask_change();
  tb_rule_t rules[$];
  tb_layout layout[2];
  int position[16];
  int flips;
  bit traffic_on;
  watchdog(3000000);
  reg_write(RegUpdateGap, 4);
  layout[0] = cluster_layout(seed, 40, 10, 0, 0, 0, rules);
  check(layout[0] != null, "cluster layout failed");
  if (layout[0] == null) return;
  load_tenant(0, layout[0], rules);

  // top destination bits in the other order, one bit wider
  /*verilator unroll_disable*/
  for (int i = 0; i < 16; i++) position[i] = (i < 11) ? AddressBits - 1 - i : 0;
  layout[1] = tb_lib::spread_layout(rules, position, 11, 2048, layout[0].rows_used + 16, BUCKET_ROWS, 1 << 16);
  check(layout[1] != null, "second layout failed");
  if (layout[1] == null) return;
  u_sink.ready_percent = 70;
  set_sources(1'b1, 20);
  flips = 0;
  traffic_on = 1'b1;
  fork
    begin
      while (traffic_on) begin
        if (keys_waiting() < 24) push_keys(0, rules, 8, 80);
        repeat (3) @(posedge clk);
      end
    end
    begin
      /*verilator unroll_disable*/
      for (int step = 0; step < 4; step++) begin
        logic [31:0] data;
        logic [31:0] done_before;
        int target;
        int inactive;
        longint start;
        target = (step % 2 == 0) ? 1 : 0;
        reg_read(RegActiveEpoch, data);
        inactive = data[0] ? 0 : 1;
        check(inactive == (step % 2 == 0 ? 1 : 0), $sformatf("ACTIVE_EPOCH bit 0 is %b before flip %0d", data[0], step
              ));

        // the inactive set gets the other layout, in place for the first flip of each
        program_epoch(0, inactive, layout[target]);
        if (step < 2) begin
          write_region(0, layout[target]);
          write_rows(0, layout[target]);
        end
        reg_read(tenant_register(0, TenantDoneCount), done_before);
        send_control(OpEpochFlip, 0);
        flips++;
        start = cycle;
        do
        reg_read(tenant_register(0, TenantDoneCount), data);
        while (data[31:16] == done_before[31:16] && cycle - start < 100000);
        check(data[31:16] == 16'(done_before[31:16] + 1), $sformatf("EPOCH_FLIP %0d did not complete", step));
        repeat (200) @(posedge clk);
      end
      traffic_on = 1'b0;
    end
  join
  drain(400000);
  reg_expect(RegActiveEpoch, 32'h0, 32'h1, "ACTIVE_EPOCH after four flips");
  check_counters(0, 1'b0);
endtask
