  // TABLE EDGE TESTS
  string edge_test_names[$] = '{"chain_last_row", "spill_last_four"};

  localparam int EdgeWidth = 10;
  localparam int EdgeDeadProtocol = 200;  // no probe key carries it
  localparam int EdgeSpillEntries[4] = '{60, 61, 62, 63};
  localparam int EdgeSpillReversed[4] = '{63, 62, 61, 60};
  localparam int EdgeSpillSpread[4] = '{12, 29, 46, 63};  // one per quarter, each a different entry mod 4

  function automatic tb_rule_t edge_rule(int priority_value, int index);
    tb_rule_t r;
    r = empty_rule();
    r.src_port_hi = 65535;
    r.dst_port_hi = 65535;
    r.proto_any = 1'b1;
    r.rule_priority = priority_value;
    r.rule_index = index;
    r.action = random_below(256);
    return r;
  endfunction

  function automatic tb_key_t edge_key(int entry);
    tb_key_t key;
    key = tb_lib::random_key(int'(next_random()));
    key.dst_addr[AddressBits-EdgeWidth+:EdgeWidth] = EdgeWidth'(entry);
    key.proto = random_below(2) != 0 ? 6 : 17;
    return key;
  endfunction

  task automatic expect_no_errors(string when);
    reg_expect(RegErrStatus, 32'h0, 32'h7F, $sformatf("ERR_STATUS %s", when));
    reg_expect(RegUpdateErrorCount, 32'h0, '1, $sformatf("UPDATE_ERROR_COUNT %s", when));
    reg_expect(RegLookupErrorCount, 32'h0, '1, $sformatf("LOOKUP_ERROR_COUNT %s", when));
  endtask

  // CHAIN ENDING ON THE LAST BUCKET ROW
  // Entry e points at a chain of 1 + e % 4 rows that ends on row BUCKET_ROWS - 1, so every valid
  // INDEX_WRITE has pointer + length = BUCKET_ROWS. The chains share the last four rows: three rows of
  // rules that only protocol 200 matches, then the live row. No probe key carries protocol 200, so
  // every key walks its whole chain and is decided in the last row, merged with the spill.
  task automatic test_chain_last_row();
    tb_rule_t rules[$];
    tb_rule_t filler[$];
    tb_rule_t live[$];
    tb_rule_t other[$];
    tb_layout layout;
    tb_layout other_layout;
    int last_row;
    int first_row;
    int port_top;
    int walked[ChainLimit];
    longint passes;
    longint value;
    watchdog(1500000);
    reg_write(RegUpdateGap, 2);
    last_row = BUCKET_ROWS - 1;
    first_row = BUCKET_ROWS - ChainLimit;

    // RULES
    for (int k = 0; k < (ChainLimit - 1) * SlotsPerRow; k++) begin
      tb_rule_t r;
      r = edge_rule(4000 - k, 1000 + k);
      r.proto_any = 1'b0;
      r.proto = EdgeDeadProtocol;
      filler.push_back(r);
    end

    // Overlapping port ranges and paired priorities, so the row order and the index decide ties.
    for (int s = 0; s < SlotsPerRow; s++) begin
      tb_rule_t r;
      r = edge_rule(900 - 100 * (s / 2), 2000 + SlotsPerRow - s);
      r.dst_port_lo = 5000 * s;
      r.dst_port_hi = 5000 * s + 7000;
      r.proto_any = (s % 2 == 1);
      r.proto = r.proto_any ? 0 : 6;
      live.push_back(r);
    end
    tb_sort_rules(live);
    port_top = 5000 * (SlotsPerRow - 1) + 7000;
    rules = filler;
    foreach (live[s]) rules.push_back(live[s]);

    // LAYOUT
    layout = new();
    layout.width = EdgeWidth;
    layout.base = 0;
    msb_positions(EdgeWidth, layout.position);
    for (int row = 0; row < ChainLimit; row++) begin
      layout.row_number.push_back(first_row + row);
      for (int s = 0; s < SlotsPerRow; s++) begin
        layout.row_slot.push_back(row < ChainLimit - 1 ? filler[row*SlotsPerRow+s] : live[s]);
        layout.row_slot_valid.push_back(1'b1);
      end
    end
    for (int entry = 0; entry < (1 << EdgeWidth); entry++) begin
      int length;
      length = 1 + entry % ChainLimit;
      layout.index_pointer.push_back(BUCKET_ROWS - length);
      layout.index_length.push_back(length);
      layout.index_valid.push_back(1'b1);
    end
    layout.largest_chain = ChainLimit;

    // one spill rule inside the live ranges, one above them
    begin
      tb_rule_t r;
      r = edge_rule(850, 2500);
      r.dst_port_lo = 9000;
      r.dst_port_hi = 16000;
      layout.spill.push_back(r);
      rules.push_back(r);
      r = edge_rule(10, 2501);
      r.dst_port_lo = 60000;
      r.proto_any = 1'b0;
      r.proto = 17;
      layout.spill.push_back(r);
      rules.push_back(r);
    end
    load_tenant(0, layout, rules);
    $display("chain_last_row: chains of 1 to %0d rows end on row %0d of %0d", ChainLimit, last_row, BUCKET_ROWS);

    // a single-pass tenant on the same sources, so results complete out of order
    other_layout = cluster_layout(seed + 7, 24, EdgeWidth, 1024, 64, 3000, other);
    check(other_layout != null, "cluster layout failed");
    if (other_layout == null) return;
    load_tenant(1, other_layout, other);
    expect_no_errors("after the chains to the last row were written");

    // TRAFFIC
    foreach (walked[l]) walked[l] = 0;
    passes = 0;
    u_sink.ready_percent = 70;
    set_sources(1'b1, 20);
    for (int i = 0; i < 600; i++) begin
      tb_key_t key;
      int entry;
      int pick;
      int length;
      int walk;
      entry = random_below(1 << EdgeWidth);
      length = 1 + entry % ChainLimit;
      key = edge_key(entry);
      pick = random_below(100);
      if (pick < 65) begin
        tb_rule_t r;
        r = live[random_below(SlotsPerRow)];
        key.dst_port = r.dst_port_lo + random_below(r.dst_port_hi - r.dst_port_lo + 1);
        if (!r.proto_any) key.proto = r.proto;
      end else if (pick < 88) begin
        key.dst_port = port_top + 1 + random_below(65536 - port_top - 1);
      end else begin
        key.dst_port = live[SlotsPerRow-1].dst_port_lo + random_below(500);
      end
      walk = layout_passes(layout, key);
      passes += longint'(walk);
      if (walk == length && tb_linear_search(live, key) >= 0)
        walked[length-1]++;
      push_key(0, key, random_below(SourceCount));
      if (random_below(3) == 0) push_keys(1, other, 1, 70);
    end
    drain(400000);

    // CHECKS
    for (int l = 0; l < ChainLimit; l++) begin
      $display("chain_last_row: %0d keys decided by a last-row rule after %0d passes", walked[l], l + 1);
      check(walked[l] >= 40, $sformatf("only %0d keys walked a chain of %0d rows to a last-row rule", walked[l],
                                       l + 1));
    end
    read_counter(0, CounterPass, value);
    check(value == passes, $sformatf("tenant 0 PASS counter %0d, %0d passes from walking the chains", value,
                                     passes));
    check(u_scoreboard.status_count[0][StatusHit] > 300, $sformatf(
          "only %0d HIT results for the chained tenant", u_scoreboard.status_count[0][StatusHit]));
    check_counters(0, 1'b0);
    check_counters(1, 1'b1);
    expect_no_errors("after the traffic");
  endtask

  // SPILL CHOICE AMONG FOUR ENTRIES
  // Four spill rules of tenant 0, each tied to one key field, so a key picks any subset of them. Two
  // pairs share a priority and the lower index wins. Index entries 1 to 4 each hold one bucket rule,
  // above, between or below them, and entry 5 a rule that never matches. The four rules are placed in
  // spill entries 60 to 63, then in reverse order there, then one per quarter of the table.
  function automatic void spill_choice_rules(ref tb_rule_t spill[4], ref tb_rule_t bucket[$]);
    int bucket_priority[4] = '{3000, 2500, 2000, 5};
    int bucket_index[4] = '{60, 25, 33, 70};
    spill[0] = edge_rule(2000, 41);
    spill[0].src_port_lo = 1000;
    spill[0].src_port_hi = 1999;
    spill[1] = edge_rule(2500, 30);
    spill[1].dst_port_lo = 2000;
    spill[1].dst_port_hi = 2999;
    spill[2] = edge_rule(2500, 22);
    spill[2].proto_any = 1'b0;
    spill[2].proto = 17;
    spill[3] = edge_rule(2000, 17);
    spill[3].src_len = 1;
    spill[3].src_addr = tb_prefix_mask(1);
    bucket.delete();
    for (int b = 0; b < 5; b++) begin
      tb_rule_t r;
      r = edge_rule(b < 4 ? bucket_priority[b] : 3500, b < 4 ? bucket_index[b] : 80);
      r.dst_len = EdgeWidth;
      r.dst_addr = '0;
      r.dst_addr[AddressBits-EdgeWidth+:EdgeWidth] = EdgeWidth'(b + 1);
      if (b == 4) begin
        r.proto_any = 1'b0;
        r.proto = EdgeDeadProtocol;
      end
      bucket.push_back(r);
    end
  endfunction

  function automatic tb_rule_t dead_spill_rule(int entry);
    tb_rule_t r;
    r = edge_rule(4000 - entry, 600 + entry);
    r.proto_any = 1'b0;
    r.proto = EdgeDeadProtocol;
    return r;
  endfunction

  function automatic tb_rule_t foreign_spill_rule(int entry);
    return edge_rule(4095, 500 + entry);
  endfunction

  // Writes the whole spill table: the four rules at their entries, and every other entry either a
  // rule of tenant 1, which must never be chosen for tenant 0, or a tenant 0 rule that never matches.
  task automatic place_spill_choice(tb_rule_t spill[4], int entries[4]);
    tb_beat_t beats[$];
    for (int e = 0; e < SpillCount; e++) begin
      int which;
      which = -1;
      for (int i = 0; i < 4; i++) if (entries[i] == e) which = i;
      if (which >= 0) spill_write_beats(0, e, rule_image(spill[which], 0, 1'b1), beats);
      else if (e % 2 == 0) spill_write_beats(1, e, rule_image(foreign_spill_rule(e), 1, 1'b1), beats);
      else spill_write_beats(0, e, rule_image(dead_spill_rule(e), 0, 1'b1), beats);
      send_update(beats);
    end
    fence_barrier(0);
  endtask

  task automatic test_spill_last_four();
    tb_rule_t spill[4];
    tb_rule_t bucket[$];
    tb_rule_t rules[$];
    tb_layout layout;
    int placement[3][4];
    string placement_name[3] = '{"entries 60 to 63", "entries 63 to 60", "entries 12, 29, 46 and 63"};
    watchdog(2000000);
    reg_write(RegUpdateGap, 2);
    spill_choice_rules(spill, bucket);
    placement[0] = EdgeSpillEntries;
    placement[1] = EdgeSpillReversed;
    placement[2] = EdgeSpillSpread;

    // every tenant 0 rule that any placement writes
    foreach (spill[i]) rules.push_back(spill[i]);
    foreach (bucket[b]) rules.push_back(bucket[b]);
    for (int e = 1; e < SpillCount; e += 2) rules.push_back(dead_spill_rule(e));

    // LAYOUT
    // entries 1 to 5 each hold one bucket rule in a row of their own, the rest are not valid
    layout = new();
    layout.width = EdgeWidth;
    layout.base = 0;
    msb_positions(EdgeWidth, layout.position);
    foreach (bucket[b]) begin
      layout.row_number.push_back(16 + b);
      for (int s = 0; s < SlotsPerRow; s++) begin
        layout.row_slot.push_back(s == 0 ? bucket[b] : empty_rule());
        layout.row_slot_valid.push_back(s == 0);
      end
    end
    for (int entry = 0; entry < (1 << EdgeWidth); entry++) begin
      bit used;
      used = entry >= 1 && entry <= bucket.size();
      layout.index_pointer.push_back(used ? 16 + entry - 1 : 0);
      layout.index_length.push_back(used ? 1 : 0);
      layout.index_valid.push_back(used);
    end
    layout.largest_chain = 1;
    load_tenant(0, layout, rules, 1'b0);
    place_spill_choice(spill, placement[0]);
    enable_tenant(0, rules);

    for (int phase = 0; phase < 3; phase++) begin
      int chosen[4];
      int contested;
      int bucket_wins;
      if (phase > 0) place_spill_choice(spill, placement[phase]);
      foreach (chosen[i]) chosen[i] = 0;
      contested = 0;
      bucket_wins = 0;
      u_sink.ready_percent = (phase == 1) ? 40 : 90;
      set_sources(1'b1, 10);

      // every subset of the four rules against every bucket case, three times
      for (int round = 0; round < 3; round++) begin
        for (int mask = 0; mask < 16; mask++) begin
          for (int kind = 0; kind <= bucket.size(); kind++) begin
            tb_key_t key;
            int best;
            int matched;
            key = edge_key(kind == 0 ? 8 + random_below(1000) : kind);
            key.src_port = mask[0] ? 1000 + random_below(1000) : 2000 + random_below(63536);
            key.dst_port = mask[1] ? 2000 + random_below(1000) : 3000 + random_below(62536);
            key.proto = mask[2] ? 17 : 6;
            key.src_addr[AddressBits-1] = mask[3];
            matched = 0;
            foreach (spill[i]) if (tb_rule_matches(spill[i], key)) matched++;
            check(matched == $countones(4'(mask)), $sformatf("key for spill subset %b matches %0d spill rules",
                                                             4'(mask), matched));
            best = tb_linear_search(rules, key);
            if (matched >= 2) begin
              contested++;
              if (best >= 0 && best < 4) chosen[best]++;
            end
            if (matched >= 1 && best >= 4) bucket_wins++;
            push_key(0, key, random_below(SourceCount));
          end
        end
      end
      drain(400000);
      $display("spill_last_four: %s, %0d keys with two or more spill hits, won by rules %0d %0d %0d %0d, %0d bucket wins over a spill hit",
               placement_name[phase], contested, chosen[0], chosen[1], chosen[2], chosen[3], bucket_wins);
      // each rule that outranks another of the four must have won against it
      foreach (spill[i]) begin
        bit outranks;
        outranks = 1'b0;
        foreach (spill[j]) if (tb_rule_better(spill[i], spill[j])) outranks = 1'b1;
        if (outranks)
          check(chosen[i] > 0, $sformatf("%s: spill rule %0d never won against another spill hit",
                                         placement_name[phase], spill[i].rule_index));
      end
      check(bucket_wins > 0, $sformatf("%s: no bucket rule won over a spill hit", placement_name[phase]));
    end
    check_counters(0, 1'b1);
    expect_no_errors("after the traffic");
  endtask

  initial begin
    wait (started);
    if (test_name == "chain_last_row") begin
      test_chain_last_row();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "spill_last_four") begin
      test_spill_last_four();
      finish_test();
    end
  end
