  // UPDATE PROTOCOL TESTS
  string update_test_names[$] = '{
      "insert_rate",
      "insert_rate_firewall",
      "hitless_saturated",
      "fence_flip_rules",
      "fence_after_gap_pass",
      "scoreboard_catches_mixture",
      "spill_update_traffic",
      "reset_each_port",
      "register_header",
      "reserve_raise_headroom",
      "update_slot_spacing"
  };

  // TARGETS AND PIPELINE FIGURES
  localparam int InsertCycleTarget = 64;
  localparam int GrantToResult = 14;  // grant at h+2 to result valid at h+16
  localparam int InsertBase = 320;
  localparam int InsertCount = 64;
  localparam int InsertWidth = 11;
  localparam int InsertReplication = 8;  // more index entries than this go to the spill
  localparam int ReplicationLimit = 128;  // with the spill full, a rule is refused above this
  localparam int ShadowEntryLimit = 2048;
  localparam int PoisonIndex = (1 << RuleIndexBits) - 1;

  // TRAFFIC FLOWS
  // Every flow tenant keeps a few keys queued at the sources, so its wait list never runs dry.
  bit       flow_on = 1'b0;
  bit       flow_tenant[TenantCount];
  int       flow_hit_percent[TenantCount];
  int       flow_pool_percent[TenantCount];
  int       flow_source[TenantCount];
  int       flow_depth = 12;
  int       flow_sources = SourceCount;  // flows without a source of their own use sources below this
  tb_rule_t flow_rules[TenantCount][$];
  tb_key_t  flow_pool[TenantCount][$];

  function automatic void flow_clear();
    flow_sources = SourceCount;
    for (int t = 0; t < TenantCount; t++) begin
      flow_tenant[t] = 1'b0;
      flow_hit_percent[t] = 80;
      flow_pool_percent[t] = 0;
      flow_source[t] = -1;
      flow_pool[t].delete();
    end
  endfunction

  function automatic int tenant_backlog(int tenant);
    int total;
    total = u_source0.upstream[tenant].size() + u_source1.upstream[tenant].size() +
        u_source2.upstream[tenant].size() + u_source3.upstream[tenant].size();
    foreach (key_requests[i]) if (key_requests[i].tenant == tenant) total++;
    return total;
  endfunction

  function automatic void flow_push(int tenant, int count);
    for (int i = 0; i < count; i++) begin
      tb_key_t key;
      int source;
      if (flow_pool[tenant].size() != 0 && random_below(100) < flow_pool_percent[tenant])
        key = flow_pool[tenant][random_below(flow_pool[tenant].size())];
      else if (flow_rules[tenant].size() != 0 && random_below(100) < flow_hit_percent[tenant])
        key = tb_lib::key_for_rule(flow_rules[tenant][random_below(flow_rules[tenant].size())], int'(next_random()));
      else key = tb_lib::random_key(int'(next_random()));
      source = (flow_source[tenant] < 0) ? random_below(flow_sources) : flow_source[tenant];
      push_key(tenant, key, source);
    end
  endfunction

  task automatic flow_run();
    while (flow_on) begin
      for (int t = 0; t < TenantCount; t++) if (flow_tenant[t] && tenant_backlog(t) < flow_depth) flow_push(t, 8);
      repeat (2) @(posedge clk);
    end
  endtask

  task automatic flow_start();
    flow_on = 1'b1;
    fork
      flow_run();
    join_none
  endtask

  // Stops topping up. Keys already queued still go out.
  task automatic flow_stop();
    flow_on = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // KEY LOG
  typedef struct {
    int         tenant;
    int         source;
    int         tag;
    tb_key_t    key;
    longint     accepted;
    longint     answered;
    tb_result_t result;
  } key_record_t;

  key_record_t key_open[SourceCount][$];
  key_record_t key_log[$];
  bit          key_log_on = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SourceCount; s++) key_open[s].delete();
    end else begin
      for (int s = 0; s < SourceCount; s++) begin
        if (key_tvalid[s] && key_tready[s]) begin
          key_record_t record;
          tb_port_key_t item;
          item = key_unpack(key_tdata[s]);
          record.tenant = item.tenant;
          record.source = s;
          record.tag = item.tag;
          record.key = item.key;
          record.accepted = cycle;
          record.answered = -1;
          key_open[s].push_back(record);
        end
      end
      if (result_tvalid && result_tready) begin
        tb_result_t result;
        result = result_unpack(result_tdata);
        if (key_open[result.source].size() != 0) begin
          key_record_t record;
          record = key_open[result.source].pop_front();
          record.answered = cycle;
          record.result = result;
          if (key_log_on) key_log.push_back(record);
        end
      end
    end
  end

  // keys of a tenant accepted before a cycle and still without a result
  function automatic int keys_in_flight(int tenant, longint cutoff);
    int total;
    total = 0;
    for (int s = 0; s < SourceCount; s++)
    foreach (key_open[s][i]) if (key_open[s][i].tenant == tenant && key_open[s][i].accepted < cutoff) total++;
    return total;
  endfunction

  // PORT MONITOR
  longint port_first[string];  // first handshake per port since the last clear
  longint update_handshakes = 0;
  longint fence_handshake_cycle = -1;  // last FENCE header beat taken
  bit     read_address_taken = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((|(key_tvalid & key_tready)) && !port_first.exists("key")) port_first["key"] = cycle;
      if (update_tvalid && update_tready && !port_first.exists("update")) port_first["update"] = cycle;
      if (s_axil_awvalid && s_axil_awready && !port_first.exists("aw")) port_first["aw"] = cycle;
      if (s_axil_wvalid && s_axil_wready && !port_first.exists("w")) port_first["w"] = cycle;
      if (s_axil_arvalid && s_axil_arready && !port_first.exists("ar")) port_first["ar"] = cycle;
      if (result_tvalid && result_tready && !port_first.exists("result")) port_first["result"] = cycle;
      if (s_axil_arvalid && s_axil_arready) read_address_taken = 1'b1;
      if (update_tvalid && update_tready) begin
        update_handshakes++;
        if (update_tuser && int'(update_tdata[3:0]) == OpFence) fence_handshake_cycle = cycle;
      end
    end
  end

  // COMMANDS
  bit ticket_watch = 1'b0;
  int ticket_checked = 0;

  // Every command a test posts must be taken whole.
  always @(posedge clk) begin
    if (ticket_watch) begin
      while (ticket_checked < tb_requests::update_served) begin
        check(tb_requests::take_update(ticket_checked), $sformatf("update command %0d not taken", ticket_checked));
        ticket_checked++;
      end
    end else begin
      ticket_checked = tb_requests::update_served;
    end
  end

  function automatic tb_update_request make_command(tb_beat_t beats[$]);
    tb_update_request request;
    request = new();
    request.frame(beats);
    return request;
  endfunction

  // Queues a command without waiting and returns its ticket.
  function automatic int post_command(tb_update_request request);
    int opcode;
    opcode = int'(request.beats[0][3:0]);
    if (opcode >= OpRowWrite && opcode <= OpSpillWrite) slot_commands[int'(request.beats[0][7:4])]++;
    return tb_requests::post_update(request);
  endfunction

  function automatic int post_control(int opcode, int tenant);
    tb_beat_t beats[$];
    control_beats(opcode, tenant, beats);
    return post_command(make_command(beats));
  endfunction

  task automatic wait_ticket(int ticket);
    while (tb_requests::update_served <= ticket) @(posedge clk);
  endtask

  task automatic read_done(int tenant, output int fences, output int flips);
    logic [31:0] data;
    reg_read(tenant_register(tenant, TenantDoneCount), data);
    fences = int'(data[15:0]);
    flips  = int'(data[31:16]);
  endtask

  // Polls DONE_COUNT until the fence field reaches the target. Returns the cycle of the read that
  // first showed it, or -1.
  task automatic wait_fences(int tenant, int target, int limit, output longint seen);
    int fences;
    int flips;
    longint start;
    start = cycle;
    seen  = -1;
    do begin
      read_done(tenant, fences, flips);
    end while (16'(fences - target) != 0 && cycle - start < longint'(limit));
    if (16'(fences - target) == 0) seen = cycle;
  endtask

  task automatic wait_flips(int tenant, int target, int limit, output longint seen);
    int fences;
    int flips;
    longint start;
    start = cycle;
    seen  = -1;
    do begin
      read_done(tenant, fences, flips);
    end while (16'(flips - target) != 0 && cycle - start < longint'(limit));
    if (16'(flips - target) == 0) seen = cycle;
  endtask

  task automatic read_passes(output longint passes[TenantCount]);
    for (int t = 0; t < TenantCount; t++) read_counter(t, CounterPass, passes[t]);
  endtask

  // VERSIONS
  // Ends every version of the tenant older than the given one, as settle() does for all but the last.
  function automatic void close_versions(int tenant, int number);
    foreach (u_scoreboard.versions[tenant][v])
    if (u_scoreboard.versions[tenant][v].number < number && u_scoreboard.versions[tenant][v].end_cycle < 0)
      u_scoreboard.versions[tenant][v].end_cycle = u_scoreboard.cycle;
    while (u_scoreboard.versions[tenant].size() > 1 && u_scoreboard.versions[tenant][0].end_cycle >= 0 &&
           u_scoreboard.versions[tenant][0].end_cycle < u_scoreboard.oldest_pending_cycle())
      void'(u_scoreboard.versions[tenant].pop_front());
  endfunction

  function automatic int open_rules(int tenant, tb_rule_t rules[$]);
    u_scoreboard.open_version(tenant, 1'b1, rules);
    return u_scoreboard.version_count - 1;
  endfunction

  // RULE HELPERS
  function automatic tb_rule_t entry_rule(int entry, int width, int index, int priority_value, bit exact);
    tb_rule_t r;
    r = empty_rule();
    r.dst_addr = tb_lib::random_address(int'(next_random()));
    for (int b = 0; b < width; b++) r.dst_addr[AddressBits-width+b] = 1'(entry >> b);
    r.dst_len = exact ? AddressBits : width + random_below(AddressBits - width + 1);
    r.src_port_hi = 65535;
    r.dst_port_hi = 65535;
    r.proto_any = 1'b1;
    r.rule_priority = priority_value;
    r.rule_index = index;
    r.action = random_below(256);
    return r;
  endfunction

  function automatic tb_key_t entry_key(int entry, int width);
    tb_key_t key;
    key = tb_lib::random_key(int'(next_random()));
    for (int b = 0; b < width; b++) key.dst_addr[AddressBits-width+b] = 1'(entry >> b);
    return key;
  endfunction

  function automatic tb_rule_t poison_rule();
    tb_rule_t r;
    r = empty_rule();
    r.src_port_hi = 65535;
    r.dst_port_hi = 65535;
    r.proto_any = 1'b1;
    r.rule_priority = 4095;
    r.rule_index = PoisonIndex;
    r.action = 'hEE;
    return r;
  endfunction

  function automatic void row_beats(int tenant, int row, tb_rule_t rules[$], ref tb_beat_t beats[$]);
    logic [RuleBits-1:0] image[SlotsPerRow];
    for (int s = 0; s < SlotsPerRow; s++)
    image[s] = (s < rules.size()) ? rule_image(rules[s], tenant, 1'b1) : rule_image(empty_rule(), tenant, 1'b0);
    row_write_beats(tenant, row, image, beats);
  endfunction

  function automatic void delete_rule(ref tb_rule_t rules[$], input int index);
    for (int i = 0; i < rules.size(); i++) begin
      if (rules[i].rule_index == index) begin
        rules.delete(i);
        return;
      end
    end
  endfunction

  // Background tenants with single-row cluster layouts, regions at (t + 1) * 1024 and 64 rows each from
  // row 2048.
  task automatic load_background(int first, int last, int count, int weight);
    for (int t = first; t <= last; t++) begin
      tb_layout layout;
      tb_rule_t rules[$];
      layout = cluster_layout(seed * 13 + t, count, 10, (t + 1) * 1024, 2048 + (t - 1) * 64, t * 1000, rules);
      check(layout != null, $sformatf("cluster layout for tenant %0d failed", t));
      if (layout == null) return;
      flow_rules[t] = rules;
      load_tenant(t, layout, rules, 1'b1, weight);
      flow_tenant[t] = 1'b1;
    end
  endtask

  // SHADOW TABLES
  // The testbench's copy of what software wrote for a tenant: index entries, row contents, free row
  // blocks and spill entries. Changes go to free blocks of ChainLimit rows and are swapped in with
  // INDEX_WRITE, and unlinked blocks come back only after a fence.
  int       shadow_width                                        [TenantCount];
  int       shadow_base                                         [TenantCount];
  int       shadow_position                                     [TenantCount]                 [16];
  int       shadow_pointer                                      [TenantCount][ShadowEntryLimit];
  int       shadow_length                                       [TenantCount][ShadowEntryLimit];  // 0 when invalid
  tb_rule_t shadow_slot                                         [BUCKET_ROWS*SlotsPerRow];
  int       shadow_fill                                         [BUCKET_ROWS];
  int       shadow_users                                        [BUCKET_ROWS];
  bit       shadow_block                                        [BUCKET_ROWS];  // first row of a free-pool block
  bit       shadow_written                                      [BUCKET_ROWS];
  int       shadow_free                                         [TenantCount][$];
  int       shadow_held                                         [TenantCount][$];
  int       shadow_held_serial                                  [TenantCount][$];
  int       shadow_spill_free                                   [TenantCount][$];
  int       shadow_spill_number                                 [TenantCount][$];
  int       shadow_spill_index                                  [TenantCount][$];
  int       shadow_spill_held                                   [TenantCount][$];
  int       shadow_spill_held_serial                            [TenantCount][$];
  tb_rule_t shadow_rules                                        [TenantCount][$];
  int       shadow_serial                                       [TenantCount];
  int       shadow_reused                                       [TenantCount];

  task automatic shadow_load(int tenant, tb_layout layout, tb_rule_t rules[$], int pool_first, int blocks,
                             int spill_first, int spill_free_first, int spill_free_last);
    int entries;
    shadow_width[tenant] = layout.width;
    shadow_base[tenant] = layout.base;
    for (int i = 0; i < 16; i++) shadow_position[tenant][i] = layout.position[i];
    entries = 1 << layout.width;
    for (int e = 0; e < entries; e++) begin
      shadow_pointer[tenant][e] = layout.index_pointer[e];
      shadow_length[tenant][e]  = layout.index_valid[e] ? layout.index_length[e] : 0;
    end
    foreach (layout.row_number[k]) begin
      int row;
      row = layout.row_number[k];
      shadow_fill[row] = 0;
      shadow_users[row] = 0;
      shadow_written[row] = 1'b1;
      for (int s = 0; s < SlotsPerRow; s++) begin
        if (layout.row_slot_valid[k*SlotsPerRow+s]) begin
          shadow_slot[row*SlotsPerRow+shadow_fill[row]] = layout.row_slot[k*SlotsPerRow+s];
          shadow_fill[row]++;
        end
      end
    end
    for (int e = 0; e < entries; e++)
    for (int k = 0; k < shadow_length[tenant][e]; k++) shadow_users[shadow_pointer[tenant][e]+k]++;

    shadow_free[tenant].delete();
    shadow_held[tenant].delete();
    shadow_held_serial[tenant].delete();
    for (int b = 0; b < blocks; b++) begin
      int first;
      first = pool_first + b * ChainLimit;
      check(first + ChainLimit <= BUCKET_ROWS && shadow_users[first] == 0, $sformatf(
            "tenant %0d free block at row %0d overlaps the layout", tenant, first));
      shadow_block[first] = 1'b1;
      shadow_free[tenant].push_back(first);
    end

    shadow_spill_number[tenant].delete();
    shadow_spill_index[tenant].delete();
    shadow_spill_held[tenant].delete();
    shadow_spill_held_serial[tenant].delete();
    shadow_spill_free[tenant].delete();
    foreach (layout.spill[i]) begin
      shadow_spill_number[tenant].push_back(spill_first + i);
      shadow_spill_index[tenant].push_back(layout.spill[i].rule_index);
    end
    for (int n = spill_free_first; n <= spill_free_last; n++) shadow_spill_free[tenant].push_back(n);
    shadow_rules[tenant]  = rules;
    shadow_serial[tenant] = 0;
    shadow_reused[tenant] = 0;
  endtask

  function automatic bit rule_allowed(int tenant, tb_rule_t rule, int entry);
    for (int b = 0; b < shadow_width[tenant]; b++) begin
      int state;
      state = tb_rule_select_bit(rule, shadow_position[tenant][b]);
      if (state >= 0 && state != ((entry >> b) & 1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // rules of an entry's chain that its bits allow, repeats dropped, in chain order
  function automatic void shadow_members(int tenant, int entry, ref tb_rule_t list[$]);
    bit seen[int];
    list.delete();
    for (int k = 0; k < shadow_length[tenant][entry]; k++) begin
      int row;
      row = shadow_pointer[tenant][entry] + k;
      for (int s = 0; s < shadow_fill[row]; s++) begin
        tb_rule_t r;
        r = shadow_slot[row*SlotsPerRow+s];
        if (!seen.exists(r.rule_index) && rule_allowed(tenant, r, entry)) begin
          seen[r.rule_index] = 1'b1;
          list.push_back(r);
        end
      end
    end
  endfunction

  // Plans one insert or removal and appends its commands. Returns 1 when planned in the buckets, 2 when
  // planned in the spill, 0 when free blocks run short (nothing changes) and -1 when the rule cannot be
  // placed or is not there.
  function automatic int shadow_plan(int tenant, tb_rule_t rule, bit remove, int threshold,
                                     ref tb_update_request commands[$], output int slots, output int beats);
    int width;
    int fixed_mask;
    int fixed_value;
    int wild_mask;
    int wild;
    int sub;
    int affected[$];
    tb_rule_t lists[$][$];
    string signatures[$];
    int length_of[string];
    int block_of[string];
    int blocks_needed;
    bit use_spill;
    tb_beat_t command[$];
    slots = 0;
    beats = 0;
    width = shadow_width[tenant];
    fixed_mask = 0;
    fixed_value = 0;
    wild = 0;
    for (int b = 0; b < width; b++) begin
      int state;
      state = tb_rule_select_bit(rule, shadow_position[tenant][b]);
      if (state >= 0) begin
        fixed_mask |= 1 << b;
        if (state == 1) fixed_value |= 1 << b;
      end else begin
        wild++;
      end
    end
    wild_mask = ~fixed_mask & ((1 << width) - 1);

    // a spilled rule is freed in place
    if (remove) begin
      for (int i = 0; i < shadow_spill_index[tenant].size(); i++) begin
        if (shadow_spill_index[tenant][i] == rule.rule_index) begin
          int number;
          number = shadow_spill_number[tenant][i];
          spill_write_beats(tenant, number, rule_image(rule, tenant, 1'b0), command);
          commands.push_back(make_command(command));
          slots = 1;
          beats = command.size();
          shadow_spill_number[tenant].delete(i);
          shadow_spill_index[tenant].delete(i);
          shadow_serial[tenant]++;
          shadow_spill_held[tenant].push_back(number);
          shadow_spill_held_serial[tenant].push_back(shadow_serial[tenant]);
          delete_rule(shadow_rules[tenant], rule.rule_index);
          return 2;
        end
      end
    end

    // new sub-table of every affected entry
    use_spill = !remove && (longint'(1) << wild) > longint'(threshold) && shadow_spill_free[tenant].size() != 0;
    if (!remove && !use_spill && (longint'(1) << wild) > longint'(ReplicationLimit)) return -1;
    if (!use_spill) begin
      sub = wild_mask;
      forever begin
        int entry;
        tb_rule_t list[$];
        bit present;
        entry = fixed_value | sub;
        shadow_members(tenant, entry, list);
        present = 1'b0;
        for (int i = 0; i < list.size(); i++) begin
          if (list[i].rule_index == rule.rule_index) begin
            present = 1'b1;
            if (remove) list.delete(i);
            break;
          end
        end
        if (remove ? present : !present) begin
          if (!remove) list.push_back(rule);
          tb_sort_rules(list);
          if (list.size() > ChainLimit * SlotsPerRow) begin
            use_spill = 1'b1;
            break;
          end
          affected.push_back(entry);
          lists.push_back(list);
        end
        if (sub == 0) break;
        sub = (sub - 1) & wild_mask;
      end
      if (use_spill && shadow_spill_free[tenant].size() == 0) return -1;
    end

    if (use_spill) begin
      int number;
      number = shadow_spill_free[tenant].pop_front();
      spill_write_beats(tenant, number, rule_image(rule, tenant, 1'b1), command);
      commands.push_back(make_command(command));
      slots = 1;
      beats = command.size();
      shadow_spill_number[tenant].push_back(number);
      shadow_spill_index[tenant].push_back(rule.rule_index);
      shadow_rules[tenant].push_back(rule);
      shadow_serial[tenant]++;
      return 2;
    end
    if (affected.size() == 0) return -1;

    // one block per distinct sub-table
    blocks_needed = 0;
    foreach (affected[a]) begin
      string signature;
      signature = "";
      foreach (lists[a][i]) signature = {signature, $sformatf("%0d,", lists[a][i].rule_index)};
      signatures.push_back(signature);
      if (!length_of.exists(signature)) begin
        length_of[signature] = (lists[a].size() + SlotsPerRow - 1) / SlotsPerRow;
        if (length_of[signature] > 0) blocks_needed++;
      end
    end
    if (blocks_needed > shadow_free[tenant].size()) return 0;
    shadow_serial[tenant]++;

    // new chains
    foreach (affected[a]) begin
      int block;
      if (block_of.exists(signatures[a])) continue;
      if (length_of[signatures[a]] == 0) begin
        block_of[signatures[a]] = 0;
        continue;
      end
      block = shadow_free[tenant].pop_front();
      if (shadow_written[block]) shadow_reused[tenant]++;
      block_of[signatures[a]] = block;
      for (int k = 0; k < length_of[signatures[a]]; k++) begin
        tb_rule_t content[$];
        int row;
        row = block + k;
        for (int s = 0; s < SlotsPerRow && k * SlotsPerRow + s < lists[a].size(); s++)
        content.push_back(lists[a][k*SlotsPerRow+s]);
        shadow_fill[row] = content.size();
        foreach (content[s]) shadow_slot[row*SlotsPerRow+s] = content[s];
        shadow_written[row] = 1'b1;
        shadow_users[row] = 0;
        row_beats(tenant, row, content, command);
        commands.push_back(make_command(command));
        slots++;
        beats += command.size();
      end
    end

    // swaps
    foreach (affected[a]) begin
      int entry;
      int pointer;
      int length;
      int old_pointer;
      int old_length;
      entry = affected[a];
      length = length_of[signatures[a]];
      pointer = block_of[signatures[a]];
      old_pointer = shadow_pointer[tenant][entry];
      old_length = shadow_length[tenant][entry];
      for (int k = 0; k < old_length; k++) shadow_users[old_pointer+k]--;
      if (old_length > 0 && shadow_block[old_pointer] && shadow_users[old_pointer] == 0) begin
        shadow_held[tenant].push_back(old_pointer);
        shadow_held_serial[tenant].push_back(shadow_serial[tenant]);
      end
      for (int k = 0; k < length; k++) shadow_users[pointer+k]++;
      shadow_pointer[tenant][entry] = pointer;
      shadow_length[tenant][entry]  = length;
      index_write_beats(tenant, shadow_base[tenant] + entry, pointer, length, length > 0, command);
      commands.push_back(make_command(command));
      slots++;
      beats += command.size();
    end

    if (remove) delete_rule(shadow_rules[tenant], rule.rule_index);
    else shadow_rules[tenant].push_back(rule);
    return 1;
  endfunction

  // Blocks and spill entries unlinked by changes up to this serial are free again. Blocks go to the
  // front of the free list, so the next change writes into rows that keys read until the fence.
  function automatic void shadow_release(int tenant, int serial);
    while (shadow_held[tenant].size() != 0 && shadow_held_serial[tenant][0] <= serial) begin
      shadow_free[tenant].push_front(shadow_held[tenant].pop_front());
      void'(shadow_held_serial[tenant].pop_front());
    end
    while (shadow_spill_held[tenant].size() != 0 && shadow_spill_held_serial[tenant][0] <= serial) begin
      shadow_spill_free[tenant].push_back(shadow_spill_held[tenant].pop_front());
      void'(shadow_spill_held_serial[tenant].pop_front());
    end
  endfunction

  // CHANGE STREAMS
  int     stream_changes  [TenantCount];
  int     stream_refused  [TenantCount];
  int     stream_spilled  [TenantCount];
  longint stream_slots    [TenantCount];
  int     stream_slots_max[TenantCount];
  longint stream_beats    [TenantCount];
  int     stream_beats_max[TenantCount];
  longint stream_row_wait [TenantCount];
  longint stream_first    [TenantCount];
  longint stream_last     [TenantCount];
  int     stream_posted   [TenantCount];  // serial of the last change posted
  int     stream_fenced   [TenantCount];  // serial covered by the last fence seen done
  bit     stream_done     [TenantCount];
  int     stream_version  [TenantCount][$];  // scoreboard version of each serial, from serial 1
  int     stream_fences   [TenantCount];
  longint stream_fence_max[TenantCount];
  int     fence_base      [TenantCount];
  longint stream_fence_last[TenantCount];  // cycle the last fence was seen done

  task automatic stream_reset(int tenant);
    int fences;
    int flips;
    stream_changes[tenant] = 0;
    stream_refused[tenant] = 0;
    stream_spilled[tenant] = 0;
    stream_slots[tenant] = 0;
    stream_slots_max[tenant] = 0;
    stream_beats[tenant] = 0;
    stream_beats_max[tenant] = 0;
    stream_row_wait[tenant] = 0;
    stream_first[tenant] = -1;
    stream_last[tenant] = -1;
    stream_posted[tenant] = shadow_serial[tenant];
    stream_fenced[tenant] = shadow_serial[tenant];
    stream_done[tenant] = 1'b0;
    stream_version[tenant].delete();
    for (int s = 0; s < shadow_serial[tenant]; s++) stream_version[tenant].push_back(-1);
    stream_fences[tenant] = 0;
    stream_fence_max[tenant] = 0;
    stream_fence_last[tenant] = -1;
    read_done(tenant, fences, flips);
    fence_base[tenant] = fences;
  endtask

  // Plans, versions and posts one change. Returns the plan status and the last ticket.
  task automatic stream_one(int tenant, tb_rule_t rule, bit remove, int threshold, output int status,
                            output int last_ticket);
    tb_update_request commands[$];
    int slots;
    int beats;
    longint wait_start;
    wait_start  = cycle;
    last_ticket = -1;
    do begin
      commands.delete();
      status = shadow_plan(tenant, rule, remove, threshold, commands, slots, beats);
      if (status == 0) @(posedge clk);
    end while (status == 0 && cycle - wait_start < 50000);
    stream_row_wait[tenant] += cycle - wait_start;
    if (status == 0) begin
      fail($sformatf("tenant %0d: no free row block for 50000 cycles", tenant));
      return;
    end
    if (status < 0) begin
      stream_refused[tenant]++;
      return;
    end
    stream_version[tenant].push_back(open_rules(tenant, shadow_rules[tenant]));
    if (stream_first[tenant] < 0) stream_first[tenant] = cycle;
    foreach (commands[k]) last_ticket = post_command(commands[k]);
    flow_rules[tenant] = shadow_rules[tenant];
    stream_posted[tenant] = shadow_serial[tenant];
    stream_changes[tenant]++;
    if (status == 2) stream_spilled[tenant]++;
    stream_slots[tenant] += longint'(slots);
    stream_beats[tenant] += longint'(beats);
    if (slots > stream_slots_max[tenant]) stream_slots_max[tenant] = slots;
    if (beats > stream_beats_max[tenant]) stream_beats_max[tenant] = beats;
  endtask

  // Posts the changes one after another, keeping at most window changes not yet taken. A removal takes
  // a random rule of the current list.
  task automatic stream_run(int tenant, tb_rule_t changes[$], bit removes[$], int threshold, int window, int pace);
    int pending[$];
    int last_ticket;
    foreach (changes[i]) begin
      int status;
      tb_rule_t rule;
      if (pace > 0) repeat (random_below(pace + 1)) @(posedge clk);
      while (pending.size() >= window) begin
        wait_ticket(pending[0]);
        void'(pending.pop_front());
      end
      rule = changes[i];
      if (removes[i]) begin
        if (shadow_rules[tenant].size() < 2) continue;
        rule = shadow_rules[tenant][random_below(shadow_rules[tenant].size())];
      end
      stream_one(tenant, rule, removes[i], threshold, status, last_ticket);
      if (status == 0) break;
      if (last_ticket >= 0) pending.push_back(last_ticket);
    end
    foreach (pending[i]) wait_ticket(pending[i]);
    stream_last[tenant] = cycle;
    stream_done[tenant] = 1'b1;
  endtask

  // Fences the tenant behind every batch of posted changes, one fence at a time so that none waits in
  // the stream, and frees rows and old versions once DONE_COUNT includes it.
  task automatic fence_agent(int tenant, int limit);
    while (!(stream_done[tenant] && stream_fenced[tenant] == stream_posted[tenant])) begin
      if (stream_posted[tenant] > stream_fenced[tenant]) begin
        int covered;
        int ticket;
        longint start;
        longint seen;
        covered = stream_posted[tenant];
        ticket = post_control(OpFence, tenant);
        stream_fences[tenant]++;
        start = cycle;
        wait_fences(tenant, fence_base[tenant] + stream_fences[tenant], limit, seen);
        check(seen >= 0, $sformatf("tenant %0d fence %0d not done within %0d cycles", tenant, stream_fences[tenant],
                                   limit));
        if (seen < 0) return;
        if (seen - start > stream_fence_max[tenant]) stream_fence_max[tenant] = seen - start;
        stream_fence_last[tenant] = seen;
        shadow_release(tenant, covered);
        if (stream_version[tenant][covered-1] >= 0) close_versions(tenant, stream_version[tenant][covered-1]);
        stream_fenced[tenant] = covered;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  function automatic void print_stream(string name, int tenant);
    real changes;
    changes = (stream_changes[tenant] == 0) ? 1.0 : real'(stream_changes[tenant]);
    $display("%s: tenant %0d, %0d changes (%0d to the spill, %0d refused), slots per change mean %0.2f largest %0d, beats per change mean %0.2f largest %0d",
             name, tenant, stream_changes[tenant], stream_spilled[tenant], stream_refused[tenant],
             real'(stream_slots[tenant]) / changes, stream_slots_max[tenant], real'(stream_beats[tenant]) / changes,
             stream_beats_max[tenant]);
    $display("%s: tenant %0d, %0d fences (longest %0d cycles from post to DONE_COUNT), %0d row blocks reused, %0d cycles waiting for rows",
             name, tenant, stream_fences[tenant], stream_fence_max[tenant], shadow_reused[tenant],
             stream_row_wait[tenant]);
  endfunction

  // INSERT RATE
  // Builder-placed rules are inserted one after another while all 16 tenants keep the pipeline full.
  task automatic test_insert_rate(int kind);
    tb_rule_t all[$];
    tb_rule_t base[$];
    tb_rule_t inserts[$];
    bit removes[$];
    tb_layout layout;
    string name;
    int spill_first;
    longint passes_before[TenantCount];
    longint passes_after[TenantCount];
    longint window_start;
    longint window_end;
    longint pass_total;
    real cycles_per_insert;
    watchdog(3000000);
    name = (kind == 0) ? "insert_rate" : "insert_rate_firewall";
    flow_clear();
    reg_write(RegUpdateGap, 2);
    load_background(1, TenantCount - 1, 24, 1);

    // tenant 0 from the builder, the rest of the set inserted later
    if (kind == 0) tb_lib::gen_acl(InsertBase + InsertCount, seed, all);
    else tb_lib::gen_firewall(InsertBase + InsertCount, seed, all);
    for (int i = 0; i < all.size(); i++) begin
      if (i < InsertBase) base.push_back(all[i]);
      else begin
        inserts.push_back(all[i]);
        removes.push_back(1'b0);
      end
    end
    layout = tb_lib::build(base, InsertWidth, (kind == 0) ? TbMethodGain : TbMethodReplicaGain, 0, 0, 2048, 32, 32);
    check(layout != null && !layout.failed, $sformatf("%s: table builder failed: %s", name,
                                                      (layout == null) ? "no layout" : layout.failure));
    if (layout == null || layout.failed) return;
    tb_print_layout_stats(name, layout);
    spill_first = spill_next;
    load_tenant(0, layout, base);
    shadow_load(0, layout, base, layout.rows_used + 8, 256, spill_first, spill_next, SpillCount - 1);
    flow_rules[0]  = base;
    flow_tenant[0] = 1'b1;

    // saturated traffic at the default gap
    reg_write(RegUpdateGap, DefaultUpdateGap);
    u_sink.ready_percent = 100;
    set_sources(1'b1, 0);
    ticket_watch = 1'b1;
    flow_start();
    repeat (400) @(posedge clk);
    stream_reset(0);
    read_passes(passes_before);
    window_start = cycle;
    fork
      begin
        stream_run(0, inserts, removes, InsertReplication, 2, 0);
        read_passes(passes_after);
        window_end = cycle;
      end
      fence_agent(0, 100000);
    join
    flow_stop();
    drain(400000);
    ticket_watch = 1'b0;

    // figures
    pass_total = 0;
    for (int t = 0; t < TenantCount; t++) pass_total += passes_after[t] - passes_before[t];
    print_stream(name, 0);
    // an insert is complete once the fence behind it is done
    cycles_per_insert = (stream_changes[0] == 0) ? 1.0e9 :
        real'(stream_fence_last[0] - stream_first[0]) / real'(stream_changes[0]);
    $display("%s: %0d inserts taken in %0d cycles and fenced in %0d cycles under traffic, %0.1f cycles per insert (%0.4f inserts per cycle), target at most %0d cycles per insert",
             name, stream_changes[0], stream_last[0] - stream_first[0], stream_fence_last[0] - stream_first[0],
             cycles_per_insert, 1.0 / cycles_per_insert, InsertCycleTarget);
    $display("%s: %0.3f passes per cycle over all tenants during the inserts (%0d passes in %0d cycles)", name,
             real'(pass_total) / real'(window_end - window_start), pass_total, window_end - window_start);
    check(cycles_per_insert <= real'(InsertCycleTarget), $sformatf(
          "%s: %0.1f cycles per insert, target at most %0d", name, cycles_per_insert, InsertCycleTarget));
    check(stream_refused[0] * 10 <= InsertCount, $sformatf(
          "%s: %0d of %0d inserts could not be placed", name, stream_refused[0], InsertCount));
    for (int t = 0; t < TenantCount; t++) check_counters(t, 1'b0);
  endtask

  // HITLESS SWAPS ON SEVERAL TENANTS
  // Four tenants with chains of three and four rows take inserts and removals at once, each with its
  // own fences, while sixteen tenants keep the pipeline full. The swapped tenants have weights 4 to 7
  // against 1 for the background, so that each carries a good share of the lookups while its changes
  // run.
  localparam int HitlessTenants = 4;
  localparam int HitlessChanges = 30;
  localparam int HitlessWeightBase = 4;
  localparam int BackgroundWeight = 1;
  localparam int HitMarginPercent = 10;  // below the offered hit fraction
  tb_rule_t hitless_changes[HitlessTenants][$];
  bit       hitless_removes[HitlessTenants][$];

  function automatic int hitless_weight(int tenant);
    return tenant < HitlessTenants ? HitlessWeightBase + tenant : BackgroundWeight;
  endfunction

  // HIT floor of a swapped tenant over the changes: its weighted share of the lookup slots, at the
  // most passes a key can take, times the offered hit fraction less a margin. Every tenant keeps
  // keys queued throughout, so the weighted share is what the scheduler owes it.
  function automatic longint hitless_floor(int tenant, longint cycles, longint slots);
    longint weight_sum;
    int hit_percent;
    weight_sum = 0;
    for (int t = 0; t < TenantCount; t++) if (flow_tenant[t]) weight_sum += longint'(hitless_weight(t));
    hit_percent = flow_hit_percent[tenant] - HitMarginPercent;
    return (cycles - slots) * longint'(hitless_weight(tenant)) * longint'(hit_percent) /
        (weight_sum * longint'(ChainLimit * 100));
  endfunction

  task automatic hitless_tenant(int tenant);
    fork
      stream_run(tenant, hitless_changes[tenant], hitless_removes[tenant], 16, 2, 40);
      fence_agent(tenant, 100000);
    join
  endtask

  task automatic test_hitless_saturated();
    tb_rule_t rules[HitlessTenants][$];
    tb_rule_t changes[HitlessTenants][$];
    bit removes[HitlessTenants][$];
    tb_layout layout[HitlessTenants];
    int position[16];
    longint passes_before[HitlessTenants];
    longint passes_after[HitlessTenants];
    longint hits_during[HitlessTenants];
    longint results_during[HitlessTenants];
    longint slots_before;
    longint slots_after;
    longint window_start;
    longint window_end;
    watchdog(3000000);
    flow_clear();
    reg_write(RegUpdateGap, 2);
    load_background(HitlessTenants, TenantCount - 1, 24, BackgroundWeight);
    msb_positions(10, position);
    for (int t = 0; t < HitlessTenants; t++) begin
      int spill_first;
      tb_rule_t extra[$];
      tb_lib::gen_cluster(60, 2 * SlotsPerRow + 2, 10, seed * 7 + t, t * 1000, rules[t]);
      layout[t] = tb_lib::spread_layout(rules[t], position, 10, t * 1024, t * 256, BUCKET_ROWS, 1 << 16);
      check(layout[t] != null, "chained cluster layout failed");
      if (layout[t] == null) return;
      $display("hitless_saturated: tenant %0d, %0d rules, largest chain %0d, mean chain %0.2f, %0d rows", t,
               rules[t].size(), layout[t].largest_chain, layout[t].mean_chain, layout[t].rows_used);
      spill_first = spill_next;
      load_tenant(t, layout[t], rules[t], 1'b1, hitless_weight(t));
      shadow_load(t, layout[t], rules[t], t * 256 + layout[t].rows_used + 4, 24, spill_first, 48 + 4 * t,
                  48 + 4 * t + 3);
      flow_rules[t] = rules[t];
      flow_tenant[t] = 1'b1;
      flow_hit_percent[t] = 85;

      // inserts land in existing sub-tables at random priorities, one change in three removes a rule
      tb_lib::gen_cluster(HitlessChanges, 1, 10, seed * 11 + t, t * 1000 + 500, extra);
      for (int i = 0; i < HitlessChanges; i++) begin
        tb_rule_t r;
        r = extra[i];
        r.dst_addr = rules[t][random_below(rules[t].size())].dst_addr;
        r.dst_len = AddressBits;
        changes[t].push_back(r);
        removes[t].push_back(i % 3 == 2);
      end
    end

    u_sink.ready_percent = 90;
    set_sources(1'b1, 0);
    ticket_watch = 1'b1;
    flow_start();
    repeat (300) @(posedge clk);
    for (int t = 0; t < HitlessTenants; t++) stream_reset(t);
    for (int t = 0; t < HitlessTenants; t++) begin
      hitless_changes[t] = changes[t];
      hitless_removes[t] = removes[t];
    end

    // counts at the start of the changes
    slots_before = 0;
    for (int t = 0; t < HitlessTenants; t++) begin
      longint slots;
      read_counter(t, CounterUpdateSlot, slots);
      slots_before += slots;
      read_counter(t, CounterPass, passes_before[t]);
      hits_during[t] = -u_scoreboard.status_count[t][StatusHit];
      results_during[t] = -tenant_results(t);
    end
    window_start = cycle;

    // One branch per tenant with a constant argument, because a loop of forks gave every process the
    // last tenant in Verilator.
    fork
      hitless_tenant(0);
      hitless_tenant(1);
      hitless_tenant(2);
      hitless_tenant(3);
    join

    // Results are counted as they leave, so a few keys taken before the changes count and a few taken
    // during them do not. The slot counters are read outside the window, which only lowers the floor.
    window_end = cycle;
    for (int t = 0; t < HitlessTenants; t++) begin
      hits_during[t] += u_scoreboard.status_count[t][StatusHit];
      results_during[t] += tenant_results(t);
      read_counter(t, CounterPass, passes_after[t]);
    end
    slots_after = 0;
    for (int t = 0; t < HitlessTenants; t++) begin
      longint slots;
      read_counter(t, CounterUpdateSlot, slots);
      slots_after += slots;
    end
    flow_stop();
    drain(400000);
    ticket_watch = 1'b0;
    $display("hitless_saturated: changes ran for %0d cycles with %0d update slots", window_end - window_start,
             slots_after - slots_before);
    for (int t = 0; t < HitlessTenants; t++) begin
      longint hit_floor;
      hit_floor = hitless_floor(t, window_end - window_start, slots_after - slots_before);
      print_stream("hitless_saturated", t);
      $display("hitless_saturated: tenant %0d, WEIGHT %0d, %0d passes, %0d HIT of %0d results during the changes, floor %0d",
               t, hitless_weight(t), passes_after[t] - passes_before[t], hits_during[t], results_during[t],
               hit_floor);
      check(stream_changes[t] >= HitlessChanges * 3 / 4, $sformatf(
            "tenant %0d: only %0d of %0d changes were made", t, stream_changes[t], HitlessChanges));
      check(hit_floor > 0 && hits_during[t] >= hit_floor, $sformatf(
            "tenant %0d: %0d HIT results during the changes, floor %0d", t, hits_during[t], hit_floor));
      check_counters(t, 1'b0);
    end
  endtask

  // FENCES AND FLIPS
  localparam int QuickTenant = 0;  // single-pass keys, takes updates while others wait
  localparam int SlowTenant = 1;  // four-pass keys at weight 1 behind busy tenants
  localparam int HeldTenant = 2;  // fence held behind a waiting command
  localparam int FlipTenant = 3;  // flip held behind a waiting command

  // A chain of ChainLimit rows whose rules no random key matches, behind every entry.
  function automatic tb_layout slow_chain_layout(int base, int first_row, ref tb_rule_t chain[$]);
    tb_layout layout;
    chain.delete();
    for (int k = 0; k < ChainLimit * SlotsPerRow; k++) begin
      tb_rule_t r;
      r = empty_rule();
      r.dst_addr = tb_lib::random_address(int'(next_random()));
      r.dst_len = AddressBits;
      r.src_port_hi = 65535;
      r.dst_port_hi = 65535;
      r.proto_any = 1'b1;
      r.rule_priority = 4000 - 8 * k;
      r.rule_index = 100 + k;
      r.action = 1 + k;
      chain.push_back(r);
    end
    layout = new();
    layout.width = 10;
    layout.base = base;
    msb_positions(10, layout.position);
    for (int e = 0; e < 1024; e++) begin
      layout.index_pointer.push_back(first_row);
      layout.index_length.push_back(ChainLimit);
      layout.index_valid.push_back(1'b1);
    end
    for (int k = 0; k < ChainLimit; k++) begin
      layout.row_number.push_back(first_row + k);
      for (int s = 0; s < SlotsPerRow; s++) begin
        layout.row_slot.push_back(chain[k*SlotsPerRow+s]);
        layout.row_slot_valid.push_back(1'b1);
      end
    end
    return layout;
  endfunction

  // One row of port-range rules behind every entry.
  function automatic tb_layout port_row_layout(int base, int row, ref tb_rule_t rules[$]);
    tb_layout layout;
    rules.delete();
    for (int s = 0; s < SlotsPerRow; s++) begin
      tb_rule_t r;
      r = empty_rule();
      r.src_port_hi = 65535;
      r.dst_port_lo = s * 4000;
      r.dst_port_hi = s * 4000 + 2999;
      r.proto_any = 1'b1;
      r.rule_priority = 3000 - s;
      r.rule_index = 300 + s;
      r.action = 50 + s;
      rules.push_back(r);
    end
    layout = new();
    layout.width = 10;
    layout.base = base;
    msb_positions(10, layout.position);
    for (int e = 0; e < 1024; e++) begin
      layout.index_pointer.push_back(row);
      layout.index_length.push_back(1);
      layout.index_valid.push_back(1'b1);
    end
    layout.row_number.push_back(row);
    for (int s = 0; s < SlotsPerRow; s++) begin
      layout.row_slot.push_back(rules[s]);
      layout.row_slot_valid.push_back(1'b1);
    end
    return layout;
  endfunction

  function automatic tb_layout moved_layout(tb_layout layout, int base);
    tb_layout copy;
    copy = new();
    copy.width = layout.width;
    copy.base = base;
    copy.position = layout.position;
    copy.index_pointer = layout.index_pointer;
    copy.index_length = layout.index_length;
    copy.index_valid = layout.index_valid;
    return copy;
  endfunction

  // Every key of the slow tenant takes ChainLimit passes one after another, so a pass count one above a
  // multiple of ChainLimit means a key has just had its first pass and has a long way to go.
  task automatic wait_first_pass(int tenant);
    longint passes;
    longint start;
    longint first;
    read_counter(tenant, CounterPass, first);
    start = cycle;
    do read_counter(tenant, CounterPass, passes); while ((passes == first || passes % longint'(ChainLimit) != 1) &&
                                                         cycle - start < 20000);
    check(passes % longint'(ChainLimit) == 1, "slow tenant: no first pass seen");
  endtask

  task automatic read_bits(int address, int bit_number, output bit value);
    logic [31:0] data;
    reg_read(address, data);
    value = data[bit_number];
  endtask

  // One insert for a tenant with its fence, waited for. Returns the cycles from post to DONE_COUNT.
  task automatic change_and_fence(int tenant, tb_rule_t rule, output longint cycles);
    int status;
    int last_ticket;
    longint start;
    longint seen;
    start = cycle;
    stream_one(tenant, rule, 1'b0, 16, status, last_ticket);
    check(status > 0, $sformatf("tenant %0d: insert could not be planned", tenant));
    void'(post_control(OpFence, tenant));
    stream_fences[tenant]++;
    wait_fences(tenant, fence_base[tenant] + stream_fences[tenant], 20000, seen);
    check(seen >= 0, $sformatf("tenant %0d: fence after an insert not done", tenant));
    shadow_release(tenant, shadow_serial[tenant]);
    close_versions(tenant, stream_version[tenant][shadow_serial[tenant]-1]);
    stream_fenced[tenant] = shadow_serial[tenant];
    cycles = seen - start;
  endtask

  // Polls the held tenants' registers, then the slow tenant's counts. A sample counts only when the slow
  // tenant's first command was still pending after it, so the held commands cannot have been taken yet.
  task automatic judge_held(string what, bit by_flip, int slow_base, int held_fences, int flip_flips, bit with_flip,
                            int limit, output int samples);
    longint start;
    samples = 0;
    start   = cycle;
    forever begin
      logic [31:0] fence_pending;
      logic [31:0] flip_pending;
      logic [31:0] held_status;
      logic [31:0] flip_status;
      int fences;
      int flips;
      int held_done;
      int flip_done;
      int slow_fences;
      int slow_flips;
      reg_read(RegFencePending, fence_pending);
      reg_read(RegFlipPending, flip_pending);
      reg_read(tenant_register(HeldTenant, TenantStatus), held_status);
      reg_read(tenant_register(FlipTenant, TenantStatus), flip_status);
      read_done(HeldTenant, held_done, flips);
      read_done(FlipTenant, fences, flip_done);
      read_done(SlowTenant, slow_fences, slow_flips);
      if (16'((by_flip ? slow_flips : slow_fences) - slow_base) != 0 || cycle - start > longint'(limit)) break;
      samples++;
      if (held_done != held_fences || fence_pending[HeldTenant] || held_status[0] ||
          (with_flip && (flip_done != flip_flips || flip_pending[FlipTenant] || flip_status[1]))) begin
        $display("%s: sample %0d in cycle %0d, slow tenant DONE_COUNT fences %0d flips %0d", what, samples, cycle,
                 slow_fences, slow_flips);
        limit = 0;
      end
      check(held_done == held_fences, $sformatf(
            "%s: tenant %0d fence count %0d, expected %0d while the command ahead of its FENCE waits", what,
            HeldTenant, held_done, held_fences));
      check(!fence_pending[HeldTenant] && !held_status[0], $sformatf(
            "%s: tenant %0d fence pending (FENCE_PENDING 0x%04h, STATUS 0x%0h) before its FENCE can have been taken",
            what, HeldTenant, fence_pending[15:0], held_status));
      if (with_flip) begin
        check(flip_done == flip_flips, $sformatf(
              "%s: tenant %0d flip count %0d, expected %0d while the command ahead of its EPOCH_FLIP waits", what,
              FlipTenant, flip_done, flip_flips));
        check(!flip_pending[FlipTenant] && !flip_status[1], $sformatf(
              "%s: tenant %0d flip pending (FLIP_PENDING 0x%04h, STATUS 0x%0h) before its EPOCH_FLIP can have been taken",
              what, FlipTenant, flip_pending[15:0], flip_status));
      end
    end
  endtask

  task automatic test_fence_flip_rules();
    tb_rule_t chain[$];
    tb_rule_t ports[$];
    tb_rule_t quick_rules[$];
    tb_layout slow_layout;
    tb_layout port_layout;
    tb_layout quick_layout;
    tb_layout flip_layout;
    tb_rule_t extra[$];
    logic [31:0] data;
    int fences;
    int flips;
    int slow_fences;
    int slow_flips;
    int held_fences;
    int flip_flips;
    int samples;
    int ticket;
    longint seen;
    longint start;
    longint quick_cycles;
    longint first_post;
    bit pending;
    watchdog(3000000);
    flow_clear();
    reg_write(RegUpdateGap, 2);

    // tenants
    quick_layout = cluster_layout(seed, 32, 10, 0, 0, 0, quick_rules);
    check(quick_layout != null, "cluster layout failed");
    if (quick_layout == null) return;
    load_tenant(QuickTenant, quick_layout, quick_rules, 1'b1, 32);
    shadow_load(QuickTenant, quick_layout, quick_rules, quick_layout.rows_used + 8, 16, spill_next, 0, -1);
    slow_layout = slow_chain_layout(2048, 2048, chain);
    load_tenant(SlowTenant, slow_layout, chain, 1'b1, 1);
    port_layout = port_row_layout(16384, 2060, ports);
    program_epoch(SlowTenant, 1, port_layout);
    write_region(SlowTenant, port_layout);
    write_rows(SlowTenant, port_layout);
    fence_barrier(SlowTenant);

    // busy tenants with four-pass keys too, so each has a pass ready in every turn
    for (int t = 2; t <= 9; t++) begin
      tb_layout layout;
      tb_rule_t busy_rules[$];
      layout = slow_chain_layout((t + 1) * 1024, 2048 + (t - 1) * 64, busy_rules);
      flow_rules[t] = busy_rules;
      load_tenant(t, layout, busy_rules, 1'b1, 32);
      flow_tenant[t] = 1'b1;
      flow_hit_percent[t] = 0;
      if (t == FlipTenant) flip_layout = moved_layout(layout, 17408);
    end
    program_epoch(FlipTenant, 1, flip_layout);
    write_region(FlipTenant, flip_layout);
    fence_barrier(FlipTenant);

    // FENCE PER TENANT
    for (int i = 0; i < 3; i++) begin
      int tenant;
      int before_fences[4];
      int before_flips[4];
      tenant = (i == 0) ? QuickTenant : (i == 1) ? HeldTenant : FlipTenant;
      for (int t = 0; t < 4; t++) read_done(t, before_fences[t], before_flips[t]);
      fence_barrier(tenant);
      for (int t = 0; t < 4; t++) begin
        read_done(t, fences, flips);
        check(fences == ((t == tenant) ? before_fences[t] + 1 : before_fences[t]) && flips == before_flips[t],
              $sformatf("FENCE for tenant %0d: tenant %0d DONE_COUNT went from %0d/%0d to %0d/%0d (fences/flips)",
                        tenant, t, before_fences[t], before_flips[t], fences, flips));
      end
    end

    // Traffic, the slow tenant with four-pass keys only. It sends on a source of its own, because its
    // results would otherwise hold back the reorder buffers that the busy tenants need.
    flow_sources = SourceCount - 1;
    flow_source[SlowTenant] = SourceCount - 1;
    flow_tenant[QuickTenant] = 1'b1;
    flow_rules[QuickTenant] = quick_rules;
    flow_tenant[SlowTenant] = 1'b1;
    flow_rules[SlowTenant] = chain;
    flow_hit_percent[SlowTenant] = 0;
    u_sink.ready_percent = 100;
    set_sources(1'b1, 0);
    ticket_watch = 1'b1;
    key_log.delete();
    key_log_on = 1'b1;
    flow_start();
    start = cycle;
    begin
      longint passes;
      do begin
        read_counter(SlowTenant, CounterPass, passes);
      end while (passes < 12 && cycle - start < 100000);
      check(passes >= 12, "slow tenant got no passes");
    end
    stream_reset(QuickTenant);
    begin
      longint passes_before[TenantCount];
      longint passes_after[TenantCount];
      string text;
      read_passes(passes_before);
      start = cycle;
      repeat (2000) @(posedge clk);
      read_passes(passes_after);
      text = "";
      for (int t = 0; t < 10; t++) text = {text, $sformatf(" %0d (%0d keys)", passes_after[t] - passes_before[t], keys_in_flight(t, cycle))};
      $display("fence_flip_rules: passes of tenants 0 to 9 over %0d cycles:%s", cycle - start, text);
    end

    // A FENCE FOR ANOTHER TENANT IS NOT DELAYED
    read_done(SlowTenant, slow_fences, slow_flips);
    wait_first_pass(SlowTenant);
    ticket = post_control(OpFence, SlowTenant);
    start = cycle;
    first_post = cycle;
    do read_bits(tenant_register(SlowTenant, TenantStatus), 0, pending); while (!pending && cycle - start < 2000);
    check(pending, "slow tenant: STATUS fence-pending bit never seen after its FENCE");
    tb_lib::gen_cluster(1, 1, 10, seed + 71, 900, extra);
    change_and_fence(QuickTenant, extra[0], quick_cycles);
    read_bits(RegFencePending, SlowTenant, pending);
    $display("fence_flip_rules: tenant %0d insert and fence took %0d cycles while tenant %0d's fence was pending",
             QuickTenant, quick_cycles, SlowTenant);
    check(pending, $sformatf("slow tenant's fence finished before tenant %0d's insert and fence (%0d cycles)",
                             QuickTenant, quick_cycles));

    // A SECOND FENCE WAITS, WITH THE STREAM BEHIND IT
    read_done(HeldTenant, held_fences, flips);
    read_done(FlipTenant, fences, flip_flips);
    ticket = post_control(OpFence, SlowTenant);
    ticket = post_control(OpFence, HeldTenant);
    ticket = post_control(OpEpochFlip, FlipTenant);
    judge_held("second FENCE", 1'b0, slow_fences, held_fences, flip_flips, 1'b1, 100000, samples);
    $display("fence_flip_rules: slow tenant FENCE posted in cycle %0d, seen done in cycle %0d, %0d samples while its second FENCE waited",
             first_post, cycle, samples);
    check(samples > 0, "the first fence of the slow tenant was done before the held commands could be sampled");
    wait_fences(SlowTenant, slow_fences + 2, 100000, seen);
    check(seen >= 0, "second FENCE of the slow tenant not done");
    wait_fences(HeldTenant, held_fences + 1, 20000, seen);
    check(seen >= 0, "FENCE held behind the slow tenant's second FENCE not done");
    wait_flips(FlipTenant, flip_flips + 1, 20000, seen);
    check(seen >= 0, "EPOCH_FLIP held behind the slow tenant's second FENCE not done");
    reg_expect(RegActiveEpoch, 32'(1 << FlipTenant), 32'(1 << FlipTenant) | 32'(1 << SlowTenant), "ACTIVE_EPOCH");

    // A SECOND FLIP WAITS, A FENCE DOES NOT WAIT FOR A FLIP
    read_done(SlowTenant, slow_fences, slow_flips);
    read_done(HeldTenant, held_fences, flips);
    wait_first_pass(SlowTenant);
    void'(open_rules(SlowTenant, ports));
    ticket = post_control(OpEpochFlip, SlowTenant);
    start  = cycle;
    first_post = cycle;
    do read_bits(tenant_register(SlowTenant, TenantStatus), 1, pending); while (!pending && cycle - start < 2000);
    check(pending, "slow tenant: STATUS flip-pending bit never seen after its EPOCH_FLIP");
    ticket = post_control(OpFence, SlowTenant);
    begin
      bit both;
      both  = 1'b0;
      start = cycle;
      do begin
        read_bits(tenant_register(SlowTenant, TenantStatus), 1, pending);
        read_done(SlowTenant, fences, flips);
        reg_read(tenant_register(SlowTenant, TenantStatus), data);
        if (data[0] && data[1]) both = 1'b1;
        if (fences == slow_fences + 1 && flips == slow_flips && data[1]) both = 1'b1;
      end while (!both && flips == slow_flips && cycle - start < 100000);
      check(both, "slow tenant: FENCE sent during a pending flip was not taken before the flip finished");
    end
    void'(open_rules(SlowTenant, chain));
    ticket = post_control(OpEpochFlip, SlowTenant);
    ticket = post_control(OpFence, HeldTenant);
    judge_held("second EPOCH_FLIP", 1'b1, slow_flips, held_fences, 0, 1'b0, 100000, samples);
    $display("fence_flip_rules: slow tenant EPOCH_FLIP posted in cycle %0d, seen done in cycle %0d, %0d samples while its second EPOCH_FLIP waited",
             first_post, cycle, samples);
    check(samples > 0, "the first flip of the slow tenant was done before the held FENCE could be sampled");
    wait_flips(SlowTenant, slow_flips + 2, 100000, seen);
    check(seen >= 0, "second EPOCH_FLIP of the slow tenant not done");
    wait_fences(SlowTenant, slow_fences + 1, 20000, seen);
    check(seen >= 0, "FENCE sent during the slow tenant's flip not done");
    wait_fences(HeldTenant, held_fences + 1, 20000, seen);
    check(seen >= 0, "FENCE held behind the second EPOCH_FLIP not done");
    u_scoreboard.settle(SlowTenant);
    reg_expect(RegActiveEpoch, 32'(1 << FlipTenant), 32'(1 << FlipTenant) | 32'(1 << SlowTenant),
               "ACTIVE_EPOCH after two flips of the slow tenant");

    // EPOCH_FLIP PAUSES FIRST PASSES, DRAINS, FLIPS AND COUNTS
    begin
      longint first_seen;
      longint last_pending;
      int keys_after;
      int early;
      read_done(SlowTenant, slow_fences, slow_flips);
      wait_first_pass(SlowTenant);
      void'(open_rules(SlowTenant, ports));
      ticket = post_control(OpEpochFlip, SlowTenant);
      first_seen = -1;
      last_pending = -1;
      start = cycle;
      do begin
        longint asked;
        asked = cycle;
        reg_read(tenant_register(SlowTenant, TenantStatus), data);
        if (data[1]) begin
          if (first_seen < 0) first_seen = cycle;
          last_pending = asked;
        end
        read_done(SlowTenant, fences, flips);
      end while (flips == slow_flips && cycle - start < 100000);
      check(flips == int'(16'(slow_flips + 1)), $sformatf("EPOCH_FLIP: flip count %0d, expected %0d", flips, slow_flips + 1));
      check(fences == slow_fences, "EPOCH_FLIP changed the fence count");
      check(first_seen >= 0, "EPOCH_FLIP: pending bit never seen while the slow tenant drained");
      u_scoreboard.settle(SlowTenant);
      reg_expect(tenant_register(SlowTenant, TenantStatus), 32'h4, 32'h7, "slow tenant STATUS after the flip");
      reg_expect(RegActiveEpoch, 32'(1 << FlipTenant) | 32'(1 << SlowTenant), 32'hFFFF, "ACTIVE_EPOCH after the flip");
      repeat (400) @(posedge clk);
      flow_stop();
      drain(400000);

      // keys taken after the flip was pending get their first pass only after it finished
      keys_after = 0;
      early = 0;
      foreach (key_log[i]) begin
        if (key_log[i].tenant != SlowTenant || first_seen < 0 || key_log[i].accepted <= first_seen) continue;
        keys_after++;
        if (key_log[i].answered < last_pending + longint'(GrantToResult)) begin
          early++;
          if (early <= 3)
            $error("EPOCH_FLIP: slow tenant key tag %0d taken in cycle %0d answered in cycle %0d, but the flip was still pending in cycle %0d",
                   key_log[i].tag, key_log[i].accepted, key_log[i].answered, last_pending);
        end
      end
      $display("fence_flip_rules: flip pending from cycle %0d to at least %0d, %0d slow tenant keys taken meanwhile, %0d answered too early",
               first_seen, last_pending, keys_after, early);
      check(keys_after > 0, "no key of the slow tenant was taken while its flip was pending");
      check(early == 0, $sformatf("%0d keys of the slow tenant were passed while its flip was pending", early));
    end
    key_log_on = 1'b0;
    ticket_watch = 1'b0;
    check_counters(QuickTenant, 1'b0);
    check_counters(SlowTenant, 1'b0);
  endtask

  // FENCE AFTER A GAP-CYCLE PASS
  // UPDATE_GAP 2 and keys of the tenant in every cycle, so some first pass lands between the ROW_WRITE
  // and INDEX_WRITE slots. Once DONE_COUNT shows the fence, the old rows are overwritten with a rule
  // that is in no version, so a key still reading them gives a result the scoreboard refuses.
  localparam int GapEntry = 345;
  localparam int GapIterations = 16;

  task automatic test_fence_after_gap_pass();
    tb_rule_t long_rules[$];
    tb_rule_t target[$];
    tb_rule_t poison[$];
    tb_layout layout;
    int long_entries[3] = '{17, 600, 901};
    int groups[2] = '{100, 104};
    int lengths[4] = '{4, 1, 2, 4};
    int current;
    int old_length;
    int next_index;
    longint fence_time_max;
    int held_max;
    int in_flight_max;
    watchdog(3000000);
    flow_clear();
    reg_write(RegUpdateGap, 2);

    // layout: the target entry on a one-row chain, three entries on one four-row chain
    for (int k = 0; k < ChainLimit * SlotsPerRow; k++)
    long_rules.push_back(entry_rule(long_entries[0], 10, 2000 + k, 3000 - k, 1'b1));
    for (int k = 0; k < SlotsPerRow - 1; k++) target.push_back(entry_rule(GapEntry, 10, 10 + k, random_below(4096), 1'b1));
    tb_sort_rules(target);
    next_index = 100;
    layout = new();
    layout.width = 10;
    layout.base = 0;
    msb_positions(10, layout.position);
    for (int e = 0; e < 1024; e++) begin
      bit long_entry;
      long_entry = (e == long_entries[0] || e == long_entries[1] || e == long_entries[2]);
      layout.index_pointer.push_back(long_entry ? 8 : (e == GapEntry) ? groups[0] : 0);
      layout.index_length.push_back(long_entry ? ChainLimit : (e == GapEntry) ? 1 : 0);
      layout.index_valid.push_back(long_entry || e == GapEntry);
    end
    for (int k = 0; k < ChainLimit; k++) begin
      layout.row_number.push_back(8 + k);
      for (int s = 0; s < SlotsPerRow; s++) begin
        layout.row_slot.push_back(long_rules[k*SlotsPerRow+s]);
        layout.row_slot_valid.push_back(1'b1);
      end
    end
    layout.row_number.push_back(groups[0]);
    for (int s = 0; s < SlotsPerRow; s++) begin
      layout.row_slot.push_back(s < target.size() ? target[s] : empty_rule());
      layout.row_slot_valid.push_back(s < target.size());
    end
    begin
      tb_rule_t all[$];
      all = long_rules;
      foreach (target[i]) all.push_back(target[i]);
      load_tenant(0, layout, all);
    end
    for (int s = 0; s < SlotsPerRow; s++) poison.push_back(poison_rule());

    // Busy tenants with four-pass keys at weight 32 on three sources. Switched on for the second half,
    // they leave the tenant one pass every few hundred cycles, so its chained keys wait between passes.
    for (int t = 1; t <= 8; t++) begin
      tb_layout busy;
      tb_rule_t busy_rules[$];
      busy = slow_chain_layout((t + 1) * 1024, 2048 + (t - 1) * 64, busy_rules);
      flow_rules[t] = busy_rules;
      load_tenant(t, busy, busy_rules, 1'b1, 32);
      flow_hit_percent[t] = 0;
    end
    flow_sources = SourceCount - 1;
    flow_source[0] = SourceCount - 1;
    current = 0;
    old_length = 1;
    fence_time_max = 0;
    held_max = 0;
    in_flight_max = 0;

    flow_tenant[0] = 1'b1;
    flow_pool_percent[0] = 100;
    flow_depth = 16;
    u_sink.ready_percent = 100;
    set_sources(1'b1, 0);
    ticket_watch = 1'b1;
    flow_start();

    for (int iteration = 0; iteration < GapIterations; iteration++) begin
      tb_rule_t next[$];
      tb_rule_t all[$];
      tb_beat_t beats[$];
      int length;
      int free_group;
      int count;
      int fences;
      int flips;
      int version;
      int held;
      int in_flight;
      longint posted;
      longint seen;
      bit stalled;

      if (iteration == GapIterations / 2) begin
        for (int t = 1; t <= 8; t++) flow_tenant[t] = 1'b1;
        repeat (500) @(posedge clk);
      end

      // keys: hits and misses in the target entry, misses through the four-row chain
      flow_pool[0].delete();
      for (int i = 0; i < 24; i++) flow_pool[0].push_back(tb_lib::key_for_rule(target[random_below(target.size())],
                                                                                int'(next_random())));
      for (int i = 0; i < 24; i++) flow_pool[0].push_back(entry_key(GapEntry, 10));
      for (int i = 0; i < 16; i++) flow_pool[0].push_back(entry_key(long_entries[i%3], 10));
      repeat (60) @(posedge clk);

      // the next chain of the target entry
      length = lengths[iteration%4];
      count  = length * SlotsPerRow - random_below(SlotsPerRow);
      for (int i = 0; i < count; i++) next.push_back(entry_rule(GapEntry, 10, next_index++, random_below(4096), 1'b1));
      tb_sort_rules(next);
      all = long_rules;
      foreach (next[i]) all.push_back(next[i]);
      free_group = 1 - current;
      stalled = (iteration % 2 == 1);
      if (stalled) u_sink.stall = 1'b1;

      // ROW_WRITE, INDEX_WRITE and FENCE back to back
      read_done(0, fences, flips);
      version = open_rules(0, all);
      for (int k = 0; k < length; k++) begin
        tb_rule_t content[$];
        for (int s = 0; s < SlotsPerRow && k * SlotsPerRow + s < next.size(); s++) content.push_back(next[k*SlotsPerRow+s]);
        row_beats(0, groups[free_group] + k, content, beats);
        void'(post_command(make_command(beats)));
      end
      index_write_beats(0, GapEntry, groups[free_group], length, 1'b1, beats);
      void'(post_command(make_command(beats)));
      fence_handshake_cycle = -1;
      void'(post_control(OpFence, 0));
      posted = cycle;
      wait_fences(0, fences + 1, 20000, seen);
      check(seen >= 0, $sformatf("iteration %0d: fence not done within 20000 cycles%s", iteration,
                                 stalled ? " with the result port stalled" : ""));
      if (seen < 0) break;
      read_done(0, count, flips);
      check(count == int'(16'(fences + 1)), $sformatf("iteration %0d: fence count %0d after one FENCE, expected %0d",
                                                iteration, count, fences + 1));
      held = keys_in_flight(0, fence_handshake_cycle);
      if (held > held_max) held_max = held;
      $display("fence_after_gap_pass: iteration %0d, chain of %0d rows to %0d rows%s%s, FENCE post to DONE_COUNT %0d cycles, %0d keys taken before the FENCE without a result",
               iteration, old_length, length, stalled ? ", result port stalled" : "",
               (iteration >= GapIterations / 2) ? ", busy tenants" : "", seen - posted, held);
      if (seen - posted > fence_time_max) fence_time_max = seen - posted;
      close_versions(0, version);

      // old rows are free now: fill them with a rule no version has, last row first
      for (int k = old_length - 1; k >= 0; k--) begin
        row_beats(0, groups[current] + k, poison, beats);
        void'(post_command(make_command(beats)));
      end
      repeat (80) @(posedge clk);
      in_flight = keys_in_flight(0, fence_handshake_cycle);
      if (in_flight > in_flight_max) in_flight_max = in_flight;
      if (stalled) u_sink.stall = 1'b0;
      current = free_group;
      old_length = length;
      target = next;
    end
    flow_stop();
    drain(400000);
    ticket_watch = 1'b0;
    $display("fence_after_gap_pass: %0d swaps, longest FENCE post to DONE_COUNT %0d cycles, up to %0d keys taken before the FENCE still without a result when DONE_COUNT showed it (%0d after the old rows were overwritten)",
             GapIterations, fence_time_max, held_max, in_flight_max);
    check(held_max > 0, "no key taken before a FENCE was still unanswered when the fence was seen done");
    check_counters(0, 1'b0);
  endtask

  // THE VERSION CHECK CAN FAIL
  // The second row of a two-row chain is rewritten in place while chained keys read it, which the
  // software contract forbids. The scoreboard is given the mixed rule set as a legal version, because
  // a mismatch there raises $error and ends the run, and the test applies the scoreboard's version
  // check with only the two real versions.
  localparam int MixtureEntry = 613;

  task automatic test_scoreboard_catches_mixture();
    tb_rule_t first_row[$];
    tb_rule_t second_row[$];
    tb_rule_t old_rules[$];
    tb_rule_t after[$];
    tb_rule_t mixed[$];
    tb_rule_t new_first[$];
    tb_rule_t new_second[$];
    tb_rule_t moved;
    tb_layout layout;
    tb_beat_t beats[$];
    tb_version legal[2];
    string names[2] = '{"before", "after"};
    int caught;
    int judged;
    int after_number;
    watchdog(1000000);
    flow_clear();
    reg_write(RegUpdateGap, 2);

    // full first row, three rules in the second, all exact destinations
    for (int s = 0; s < SlotsPerRow; s++) first_row.push_back(entry_rule(MixtureEntry, 10, 10 + s, 3000 - 10 * s, 1'b1));
    for (int s = 0; s < 3; s++) second_row.push_back(entry_rule(MixtureEntry, 10, 50 + s, 1000 - 10 * s, 1'b1));
    old_rules = first_row;
    foreach (second_row[i]) old_rules.push_back(second_row[i]);
    layout = new();
    layout.width = 10;
    layout.base = 0;
    msb_positions(10, layout.position);
    for (int e = 0; e < 1024; e++) begin
      layout.index_pointer.push_back((e == MixtureEntry) ? 200 : 0);
      layout.index_length.push_back((e == MixtureEntry) ? 2 : 0);
      layout.index_valid.push_back(e == MixtureEntry);
    end
    for (int k = 0; k < 2; k++) begin
      layout.row_number.push_back(200 + k);
      for (int s = 0; s < SlotsPerRow; s++) begin
        layout.row_slot.push_back(k == 0 ? first_row[s] : (s < 3 ? second_row[s] : empty_rule()));
        layout.row_slot_valid.push_back(k == 0 || s < 3);
      end
    end
    load_tenant(0, layout, old_rules);

    // removing the first rule moves the best rule of the second row up
    moved = second_row[0];
    after = old_rules;
    delete_rule(after, first_row[0].rule_index);
    new_first = first_row[1:$];
    new_first.push_back(moved);
    new_second = second_row[1:$];
    mixed = first_row;
    foreach (new_second[i]) mixed.push_back(new_second[i]);

    flow_tenant[0] = 1'b1;
    flow_pool_percent[0] = 100;
    for (int i = 0; i < 48; i++) flow_pool[0].push_back(tb_lib::key_for_rule(moved, int'(next_random())));
    for (int i = 0; i < 16; i++) flow_pool[0].push_back(tb_lib::key_for_rule(old_rules[random_below(old_rules.size())],
                                                                              int'(next_random())));
    u_sink.ready_percent = 100;
    set_sources(1'b1, 0);
    key_log.delete();
    key_log_on = 1'b1;
    legal[0] = new();
    legal[0].number = -1;
    legal[0].enabled = 1'b1;
    legal[0].rules = old_rules;
    legal[0].start_cycle = 0;
    legal[0].end_cycle = -1;
    flow_start();
    repeat (300) @(posedge clk);

    // second row first, while keys sit between their passes
    void'(open_rules(0, mixed));
    after_number = open_rules(0, after);
    legal[1] = new();
    legal[1].number = -2;
    legal[1].enabled = 1'b1;
    legal[1].rules = after;
    legal[1].start_cycle = cycle;
    legal[1].end_cycle = -1;
    row_beats(0, 201, new_second, beats);
    send_update(beats);
    repeat (40) @(posedge clk);
    row_beats(0, 200, new_first, beats);
    send_update(beats);
    fence_barrier(0);
    legal[0].end_cycle = cycle;
    close_versions(0, after_number);
    repeat (300) @(posedge clk);
    flow_stop();
    drain();
    key_log_on = 1'b0;

    // the scoreboard's version check against the two real versions
    caught = 0;
    judged = 0;
    foreach (key_log[i]) begin
      bit matched;
      string tried;
      if (key_log[i].tenant != 0) continue;
      judged++;
      matched = 1'b0;
      tried = "";
      foreach (legal[v]) begin
        tb_expect_t expect_value;
        if (legal[v].start_cycle > key_log[i].answered) continue;
        if (legal[v].end_cycle >= 0 && legal[v].end_cycle < key_log[i].accepted) continue;
        expect_value = reference_lookup(legal[v], key_log[i].key);
        if (expect_equal(expect_value, key_log[i].result)) matched = 1'b1;
        tried = {tried, $sformatf(" [%s: %s]", names[v], expect_string(expect_value))};
      end
      if (!matched) begin
        caught++;
        if (caught <= 3)
          $display("scoreboard_catches_mixture: key tag %0d taken in cycle %0d, answered in cycle %0d: seen %s, expected%s",
                   key_log[i].tag, key_log[i].accepted, key_log[i].answered, result_string(key_log[i].result), tried);
      end
    end
    $display("scoreboard_catches_mixture: %0d of %0d results matched neither the rule set before nor after the change",
             caught, judged);
    check(judged > 0, "no result of the tenant was judged");
    check(caught > 0, "the in-place rewrite of a chained row gave no result outside both versions");
  endtask

  // SPILL UPDATES UNDER TRAFFIC
  // Each spill entry is rewritten in place, and the changes move the tie between a spill rule and the
  // bucket rule of equal priority from one side to the other, also while the result port is stalled.
  localparam int SpillTenants = 4;
  localparam int SpillSteps = 48;

  task automatic test_spill_update_traffic();
    tb_rule_t rules[SpillTenants][$];
    tb_rule_t partner[SpillTenants][$];  // bucket rule each spill rule ties with
    tb_rule_t spilled[SpillTenants][$];  // current spill rules
    bit spill_valid[SpillTenants][$];
    int spill_entry[SpillTenants][$];
    tb_layout layout;
    int position[16];
    int moved_entry;
    watchdog(3000000);
    flow_clear();
    reg_write(RegUpdateGap, 4);
    msb_positions(10, position);
    for (int t = 0; t < SpillTenants; t++) begin
      tb_rule_t bucket[$];
      tb_rule_t probes[$];
      int first;
      tb_lib::gen_cluster(24, 3, 10, seed * 5 + t, 0, bucket);
      foreach (bucket[i]) begin
        bucket[i].rule_index = 2 * i + 1;
        rules[t].push_back(bucket[i]);
      end
      for (int i = 0; i < 6; i++) begin
        tb_rule_t r;
        r = bucket[2*i];
        r.dst_len = 0;
        r.dst_addr = '0;
        r.rule_index = (i % 2 == 0) ? 2 * (2 * i) : 2 * (2 * i) + 2;
        r.action = (bucket[2*i].action + 101) % 256;
        rules[t].push_back(r);
        partner[t].push_back(bucket[2*i]);
        probes.push_back(bucket[2*i]);
      end
      layout = tb_lib::spread_layout(rules[t], position, 10, t * 1024, t * 64, BUCKET_ROWS, 4);
      check(layout != null && layout.spill.size() == 6, "spill layout failed");
      if (layout == null) return;
      first = spill_next;
      load_tenant(t, layout, rules[t]);
      foreach (layout.spill[i]) begin
        spilled[t].push_back(layout.spill[i]);
        spill_valid[t].push_back(1'b1);
        spill_entry[t].push_back(first + i);
      end
      flow_tenant[t] = 1'b1;
      flow_rules[t] = rules[t];
      flow_hit_percent[t] = 90;
      foreach (probes[i]) flow_pool[t].push_back(tb_lib::key_for_rule(probes[i], int'(next_random())));
      for (int i = 0; i < 24; i++)
      flow_pool[t].push_back(tb_lib::key_for_rule(probes[random_below(probes.size())], int'(next_random())));
      flow_pool_percent[t] = 50;
    end
    load_background(SpillTenants, 11, 24, 1);
    u_sink.ready_percent = 90;
    set_sources(1'b1, 0);
    flow_start();
    repeat (300) @(posedge clk);
    moved_entry = -1;

    for (int step = 0; step < SpillSteps; step++) begin
      int t;
      int k;
      int variant;
      tb_rule_t r;
      tb_rule_t list[$];
      tb_beat_t beats[$];
      int version;
      t = random_below(SpillTenants);
      k = random_below(spilled[t].size());
      variant = random_below(6);
      if (step >= 20 && step < 32) variant = 0;

      // the entry taken over by tenant 2 only changes its action, so no rule index repeats
      if (t == 2 && spill_entry[t][k] == moved_entry) variant = 3;
      if (step == 20) u_sink.stall = 1'b1;
      if (step == 32) u_sink.stall = 1'b0;

      // the entry moves from tenant 1 to tenant 2
      if (step == 12) begin
        t = 1;
        k = 0;
        variant = 6;
      end
      r = spilled[t][k];
      case (variant)
        0: begin
          r.rule_priority = partner[t][k].rule_priority;
          r.rule_index = (r.rule_index < partner[t][k].rule_index) ? partner[t][k].rule_index + 1 :
              partner[t][k].rule_index - 1;
        end
        1: r.rule_priority = partner[t][k].rule_priority + 1;
        2: r.rule_priority = (partner[t][k].rule_priority > 0) ? partner[t][k].rule_priority - 1 : 0;
        3: r.action = (r.action + 37) % 256;
        default: ;
      endcase
      if (variant == 4) spill_valid[t][k] = !spill_valid[t][k];
      else spill_valid[t][k] = (variant != 6);
      spilled[t][k] = r;

      // rule list: bucket rules and the valid spill rules
      list = rules[t][0:23];
      foreach (spilled[t][i]) if (spill_valid[t][i]) list.push_back(spilled[t][i]);
      version = open_rules(t, list);
      spill_write_beats(t, spill_entry[t][k], rule_image(r, t, spill_valid[t][k]), beats);
      send_update(beats);
      flow_rules[t] = list;
      fence_barrier(t);
      close_versions(t, version);

      if (variant == 6) begin
        tb_rule_t taken;
        tb_rule_t other[$];
        moved_entry = spill_entry[1][0];
        spilled[1].delete(0);
        spill_valid[1].delete(0);
        spill_entry[1].delete(0);
        partner[1].delete(0);
        taken = partner[2][0];
        taken.dst_len = 0;
        taken.dst_addr = '0;
        taken.rule_index = 60;
        taken.action = 200;
        spilled[2].push_back(taken);
        spill_valid[2].push_back(1'b1);
        spill_entry[2].push_back(moved_entry);
        partner[2].push_back(partner[2][0]);
        other = rules[2][0:23];
        foreach (spilled[2][i]) if (spill_valid[2][i]) other.push_back(spilled[2][i]);
        version = open_rules(2, other);
        spill_write_beats(2, moved_entry, rule_image(taken, 2, 1'b1), beats);
        send_update(beats);
        flow_rules[2] = other;
        fence_barrier(2);
        close_versions(2, version);
        $display("spill_update_traffic: spill entry %0d freed by tenant 1 and taken by tenant 2", moved_entry);
      end
      repeat (random_below(80)) @(posedge clk);
    end
    u_sink.stall = 1'b0;
    flow_stop();
    drain(400000);
    check(moved_entry >= 0, "no spill entry changed owner");
    for (int t = 0; t < SpillTenants; t++) check_counters(t, 1'b1);
  endtask

  // RESET ON EVERY PORT
  // Each round puts one port in the middle of a transfer and asserts reset there, then offers a
  // transfer on every port from the cycle rst_n rises.
  function automatic void cut_command(ref tb_beat_t beats[$]);
    logic [2047:0] image;
    image = '0;
    image[HeaderBits-1:0] = header_value(OpRowWrite, 0);
    image[31:16] = 16'd1000;
    for (int k = 1; k < 7; k++) image[k*BeatBits+:HeaderBits] = (k % 2 == 1) ? header_value(OpFence, 2) :
        header_value(OpEpochFlip, 3);
    beats.delete();
    for (int k = 0; k < 7; k++) beats.push_back(image[k*BeatBits+:BeatBits]);
  endfunction

  task automatic test_reset_each_port();
    tb_rule_t rules[2][$];
    tb_layout layout[2];
    string round_names[5] = '{"key port", "update port", "AXI4-Lite write", "AXI4-Lite read", "result port"};
    string first_ports[5] = '{"key", "update", "aw", "w", "ar"};
    watchdog(3000000);
    flow_clear();
    reg_write(RegUpdateGap, 2);
    for (int t = 0; t < 2; t++) begin
      layout[t] = cluster_layout(seed * 3 + t, 32, 10, t * 1024, t * 64, t * 1000, rules[t]);
      check(layout[t] != null, "cluster layout failed");
      if (layout[t] == null) return;
      load_tenant(t, layout[t], rules[t]);
      flow_rules[t] = rules[t];
      flow_tenant[t] = 1'b1;
    end

    for (int round = 0; round < 5; round++) begin
      tb_beat_t command[$];
      tb_update_request tail;
      logic [31:0] data;
      logic [1:0] response;
      longint start;
      longint release_cycle;
      longint beats_before;
      int taken;
      bit ok;
      bit mid;
      string state;

      // traffic
      u_sink.stall = 1'b0;
      u_sink.ready_percent = 70;
      set_sources(1'b1, 0);
      hold_sources(1'b0);
      flow_start();
      repeat (150 + random_below(200)) @(posedge clk);

      // bring the port into the middle of a transfer
      start = cycle;
      mid = 1'b0;
      taken = 0;
      case (round)
        0: begin
          u_sink.stall = 1'b1;
          while (!(|(key_tvalid & ~key_tready)) && cycle - start < 5000) @(negedge clk);
          mid   = |(key_tvalid & ~key_tready);
          state = $sformatf("key_tvalid %b key_tready %b", key_tvalid, key_tready);
        end
        1: begin
          cut_command(command);
          beats_before = u_update.beats_sent;
          void'(post_command(make_command(command)));
          while (u_update.beats_sent < beats_before + 3 && cycle - start < 5000) @(negedge clk);
          taken = int'(u_update.beats_sent - beats_before);
          mid   = taken > 0 && taken < 7;
          state = $sformatf("%0d of 7 beats of a ROW_WRITE taken", taken);
        end
        2: begin
          u_axil.delay_limit = 12;
          fork
            begin
              logic [1:0] cut_response;
              bit cut_ok;
              axil_write_raw(RegUpdateGap, 32'd5, 4'hF, cut_response, cut_ok);
            end
          join_none
          // The master notices a reset in its AW and W waits but not in its delay before BREADY, so the
          // reset goes where AW or W is offered.
          while (!(s_axil_awvalid || s_axil_wvalid) && cycle - start < 5000) @(negedge clk);
          mid   = u_axil.write_busy && (s_axil_awvalid || s_axil_wvalid);
          state = $sformatf("AWVALID %b WVALID %b BVALID %b", s_axil_awvalid, s_axil_wvalid, s_axil_bvalid);
        end
        3: begin
          u_axil.delay_limit = 0;
          read_address_taken = 1'b0;
          fork
            begin
              logic [31:0] cut_data;
              logic [1:0] cut_response;
              bit cut_ok;
              axil_read_raw(RegId, cut_data, cut_response, cut_ok);
            end
          join_none
          while (!read_address_taken && cycle - start < 5000) @(negedge clk);
          mid   = u_axil.read_busy && read_address_taken && !s_axil_rvalid;
          state = $sformatf("ARVALID %b RVALID %b RREADY %b, AR taken %b", s_axil_arvalid, s_axil_rvalid, s_axil_rready,
                            read_address_taken);
        end
        default: begin
          u_sink.stall = 1'b1;
          while (!result_tvalid && cycle - start < 5000) @(negedge clk);
          repeat (4) @(negedge clk);
          mid   = result_tvalid && !result_tready;
          state = $sformatf("result_tvalid %b result_tready %b", result_tvalid, result_tready);
        end
      endcase
      $display("reset_each_port: %s round, reset in cycle %0d with %s", round_names[round], cycle, state);
      check(mid, $sformatf("%s round: port not in the middle of a transfer when reset was asserted (%s)",
                           round_names[round], state));

      // reset in mid-traffic
      @(negedge clk);
      rst_n = 1'b0;
      flow_on = 1'b0;
      repeat (2) @(negedge clk);
      u_sink.stall = 1'b0;
      u_sink.ready_percent = 100;
      u_axil.delay_limit = 0;
      for (int s = 0; s < SourceCount; s++) push_key(s % 2, tb_lib::random_key(int'(next_random())), s);
      @(negedge clk);
      port_first.delete();
      spill_next = 0;
      @(negedge clk);
      rst_n = 1'b1;
      release_cycle = cycle;

      // a transfer on every port from the first cycle
      fork
        begin
          axil_write_raw(RegIrqEnable, 32'h7F, 4'hF, response, ok);
          check(ok && response == RespOkay, "IRQ_ENABLE write in the first cycle after reset");
        end
        begin
          axil_read_raw(RegId, data, response, ok);
          check(ok && response == RespOkay && data == {8'h01, 8'(VariantNumber), 16'hAC1D}, $sformatf(
                "ID read in the first cycle after reset: 0x%08h", data));
        end
        begin
          // the tail of the cut command comes first, as a sender that missed the reset would send it
          if (round == 1 && taken > 0 && taken < 7) begin
            tail = new();
            for (int k = taken; k < 7; k++) begin
              tail.beats.push_back(command[k]);
              tail.user.push_back(1'b0);
              tail.last.push_back(k == 6);
            end
            update_raw(tail, ok);
            check(ok, "tail of the cut command not taken");
          end
          control_beats(OpFence, 1, command);
          send_update(command);
        end
      join
      repeat (40) @(posedge clk);
      foreach (first_ports[p]) begin
        longint edge_number;
        edge_number = port_first.exists(first_ports[p]) ? port_first[first_ports[p]] - release_cycle + 1 : -1;
        $display("reset_each_port: %s round, first %s handshake on rising edge %0d after rst_n rose",
                 round_names[round], first_ports[p], edge_number);
        check(edge_number == longint'(ResetSyncEdges) + 1, $sformatf(
              "%s round: %s port, a transfer offered since rst_n rose was taken on rising edge %0d, not %0d",
              round_names[round], first_ports[p], edge_number, ResetSyncEdges + 1));
      end
      check(port_first.exists("result"), $sformatf("%s round: no result after reset", round_names[round]));

      // registers after reset
      reg_expect(RegUpdateGap, DefaultUpdateGap, '1, $sformatf("%s round: UPDATE_GAP after reset", round_names[round]));
      reg_expect(RegIrqEnable, 32'h7F, '1, $sformatf("%s round: IRQ_ENABLE written in the first cycle",
                                                      round_names[round]));
      reg_expect(tenant_register(1, TenantDoneCount), 1, '1, $sformatf("%s round: FENCE sent after reset",
                                                                       round_names[round]));
      reg_expect(tenant_register(2, TenantDoneCount), 0, '1, $sformatf("%s round: tenant 2 DONE_COUNT",
                                                                       round_names[round]));
      reg_expect(tenant_register(3, TenantDoneCount), 0, '1, $sformatf("%s round: tenant 3 DONE_COUNT",
                                                                       round_names[round]));
      reg_expect(RegActiveEpoch, 0, 32'hFFFF, $sformatf("%s round: ACTIVE_EPOCH", round_names[round]));
      if (round == 1) begin
        reg_expect(RegErrStatus, 32'(1 << ErrFraming), 32'h7F, "ERR_STATUS after the tail of a cut command");
        reg_expect(RegUpdateErrorCount, 1, '1, "UPDATE_ERROR_COUNT after the tail of a cut command");
        check(irq, "irq low after a framing error with IRQ_ENABLE set");
      end else begin
        reg_expect(RegErrStatus, 0, 32'h7F, $sformatf("%s round: ERR_STATUS", round_names[round]));
        reg_expect(RegUpdateErrorCount, 0, '1, $sformatf("%s round: UPDATE_ERROR_COUNT", round_names[round]));
      end
      reg_write(RegErrStatus, 32'h7F);
      reg_write(RegIrqEnable, 32'h0);

      // results afterwards over the kept memories
      drain(400000);
      for (int t = 0; t < 2; t++) begin
        program_epoch(t, 0, layout[t]);
        enable_tenant(t, rules[t]);
        push_keys(t, rules[t], 150, 80);
      end
      drain(400000);
      check_counters(0, 1'b0);
    end
  endtask

  // REGISTER HEADER
  import "DPI-C" function int tb_header_count();
  import "DPI-C" function string tb_header_name(input int item);
  import "DPI-C" function longint tb_header_value(input int item);
  import "DPI-C" function int tb_header_address(input string name, input int first, input int second, input int third);

  longint header_expected[string];
  string  header_access[string];  // register name to RO, RW or W1C

  // Expected register map
  function automatic void header_map();
    header_expected.delete();
    header_access.delete();
    header_expected["PAC_RESP_OKAY"] = longint'(RespOkay);
    header_expected["PAC_RESP_SLVERR"] = longint'(RespSlverr);

    // global registers
    header_expected["PAC_ID"] = longint'(RegId);
    header_expected["PAC_ID_RESET_V4"] = longint'('h0104AC1D);
    header_expected["PAC_ID_RESET_V6"] = longint'('h0106AC1D);
    header_expected["PAC_ID_MAGIC_SHIFT"] = longint'(0);
    header_expected["PAC_ID_MAGIC_MASK"] = longint'('h0000FFFF);
    header_expected["PAC_ID_MAGIC_VALUE"] = longint'('hAC1D);
    header_expected["PAC_ID_VARIANT_SHIFT"] = longint'(16);
    header_expected["PAC_ID_VARIANT_MASK"] = longint'('h00FF0000);
    header_expected["PAC_ID_VARIANT_V4"] = longint'(4);
    header_expected["PAC_ID_VARIANT_V6"] = longint'(6);
    header_expected["PAC_ID_VERSION_SHIFT"] = longint'(24);
    header_expected["PAC_ID_VERSION_MASK"] = longint'('hFF000000);
    header_expected["PAC_ID_VERSION_VALUE"] = longint'(1);
    header_expected["PAC_UPDATE_GAP"] = longint'(RegUpdateGap);
    header_expected["PAC_UPDATE_GAP_RESET"] = longint'(8);
    header_expected["PAC_UPDATE_GAP_GAP_SHIFT"] = longint'(0);
    header_expected["PAC_UPDATE_GAP_GAP_MASK"] = longint'('h7F);
    header_expected["PAC_UPDATE_GAP_MIN"] = longint'(2);
    header_expected["PAC_UPDATE_GAP_MAX"] = longint'(64);
    header_expected["PAC_ERR_STATUS"] = longint'(RegErrStatus);
    header_expected["PAC_ERR_STATUS_RESET"] = longint'(0);
    header_expected["PAC_ERR_STATUS_MASK"] = longint'('h7F);
    header_expected["PAC_IRQ_ENABLE"] = longint'(RegIrqEnable);
    header_expected["PAC_IRQ_ENABLE_RESET"] = longint'(0);
    header_expected["PAC_IRQ_ENABLE_MASK"] = longint'('h7F);
    header_expected["PAC_UPDATE_ERROR_COUNT"] = longint'(RegUpdateErrorCount);
    header_expected["PAC_UPDATE_ERROR_COUNT_RESET"] = longint'(0);
    header_expected["PAC_LOOKUP_ERROR_COUNT"] = longint'(RegLookupErrorCount);
    header_expected["PAC_LOOKUP_ERROR_COUNT_RESET"] = longint'(0);
    header_expected["PAC_FENCE_PENDING"] = longint'(RegFencePending);
    header_expected["PAC_FENCE_PENDING_RESET"] = longint'(0);
    header_expected["PAC_FENCE_PENDING_MASK"] = longint'('hFFFF);
    header_expected["PAC_FLIP_PENDING"] = longint'(RegFlipPending);
    header_expected["PAC_FLIP_PENDING_RESET"] = longint'(0);
    header_expected["PAC_FLIP_PENDING_MASK"] = longint'('hFFFF);
    header_expected["PAC_ACTIVE_EPOCH"] = longint'(RegActiveEpoch);
    header_expected["PAC_ACTIVE_EPOCH_RESET"] = longint'(0);
    header_expected["PAC_ACTIVE_EPOCH_MASK"] = longint'('hFFFF);
    header_expected["PAC_XOFF"] = longint'(RegXoff);
    header_expected["PAC_XOFF_RESET"] = longint'(0);
    header_expected["PAC_XOFF_MASK"] = longint'('hFFFF);
    header_expected["PAC_BUCKET_ROWS"] = longint'(RegBucketRows);
    header_expected["PAC_INDEX_DEPTH"] = longint'(RegIndexDepth);
    header_expected["PAC_ERR_OPCODE"] = longint'(1 << ErrOpcode);
    header_expected["PAC_ERR_LENGTH"] = longint'(1 << ErrLength);
    header_expected["PAC_ERR_TENANT"] = longint'(1 << ErrTenant);
    header_expected["PAC_ERR_REGION"] = longint'(1 << ErrRegion);
    header_expected["PAC_ERR_RANGE"] = longint'(1 << ErrRange);
    header_expected["PAC_ERR_FRAMING"] = longint'(1 << ErrFraming);
    header_expected["PAC_ERR_LOOKUP"] = longint'(1 << ErrLookup);
    header_access["PAC_ID"] = "RO";
    header_access["PAC_UPDATE_GAP"] = "RW";
    header_access["PAC_ERR_STATUS"] = "W1C";
    header_access["PAC_IRQ_ENABLE"] = "RW";
    header_access["PAC_UPDATE_ERROR_COUNT"] = "RO";
    header_access["PAC_LOOKUP_ERROR_COUNT"] = "RO";
    header_access["PAC_FENCE_PENDING"] = "RO";
    header_access["PAC_FLIP_PENDING"] = "RO";
    header_access["PAC_ACTIVE_EPOCH"] = "RO";
    header_access["PAC_XOFF"] = "RO";
    header_access["PAC_BUCKET_ROWS"] = "RO";
    header_access["PAC_INDEX_DEPTH"] = "RO";

    // tenant registers
    header_expected["PAC_TENANTS"] = longint'(TenantCount);
    header_expected["PAC_TENANT_BASE"] = longint'(TenantBlockBase);
    header_expected["PAC_TENANT_STRIDE"] = longint'(TenantBlockStride);
    header_expected["PAC_CONFIG_OFFSET"] = longint'(TenantConfig);
    header_expected["PAC_CONFIG_RESET"] = longint'('h100);
    header_expected["PAC_CONFIG_ENABLE_SHIFT"] = longint'(0);
    header_expected["PAC_CONFIG_ENABLE_MASK"] = longint'('h1);
    header_expected["PAC_CONFIG_WEIGHT_SHIFT"] = longint'(8);
    header_expected["PAC_CONFIG_WEIGHT_MASK"] = longint'('hFF00);
    header_expected["PAC_BUFFER_OFFSET"] = longint'(TenantBuffer);
    header_expected["PAC_BUFFER_RESET"] = longint'(BufferResetValue);
    header_expected["PAC_BUFFER_LIMIT_SHIFT"] = longint'(0);
    header_expected["PAC_BUFFER_LIMIT_MASK"] = longint'('hFF);
    header_expected["PAC_BUFFER_RESERVE_SHIFT"] = longint'(8);
    header_expected["PAC_BUFFER_RESERVE_MASK"] = longint'('hFF00);
    header_expected["PAC_BUFFER_XOFF_LEVEL_SHIFT"] = longint'(16);
    header_expected["PAC_BUFFER_XOFF_LEVEL_MASK"] = longint'('hFF0000);
    header_expected["PAC_BUFFER_LIMIT_MIN"] = longint'(4);
    header_expected["PAC_BUFFER_LIMIT_MAX"] = longint'(LimitMax);
    header_expected["PAC_BUFFER_RESERVE_MIN"] = longint'(4);
    header_expected["PAC_BUFFER_RESERVE_TOTAL_MAX"] = longint'(OrdinaryEntries);
    header_expected["PAC_BUFFER_RESERVE_RAISE_MARGIN"] = longint'(4);
    header_expected["PAC_BUFFER_XOFF_LEVEL_MAX"] = longint'(LimitMax) - 1;
    header_expected["PAC_STATUS_OFFSET"] = longint'(TenantStatus);
    header_expected["PAC_STATUS_RESET"] = longint'(0);
    header_expected["PAC_STATUS_FENCE_PENDING_SHIFT"] = longint'(0);
    header_expected["PAC_STATUS_FENCE_PENDING_MASK"] = longint'('h1);
    header_expected["PAC_STATUS_FLIP_PENDING_SHIFT"] = longint'(1);
    header_expected["PAC_STATUS_FLIP_PENDING_MASK"] = longint'('h2);
    header_expected["PAC_STATUS_ACTIVE_EPOCH_SHIFT"] = longint'(2);
    header_expected["PAC_STATUS_ACTIVE_EPOCH_MASK"] = longint'('h4);
    header_expected["PAC_DONE_COUNT_OFFSET"] = longint'(TenantDoneCount);
    header_expected["PAC_DONE_COUNT_RESET"] = longint'(0);
    header_expected["PAC_DONE_COUNT_FENCE_SHIFT"] = longint'(0);
    header_expected["PAC_DONE_COUNT_FENCE_MASK"] = longint'('hFFFF);
    header_expected["PAC_DONE_COUNT_FLIP_SHIFT"] = longint'(16);
    header_expected["PAC_DONE_COUNT_FLIP_MASK"] = longint'('hFFFF0000);
    header_expected["PAC_EPOCH_SETS"] = longint'(2);
    header_expected["PAC_EPOCH_OFFSET"] = longint'(TenantEpochBase);
    header_expected["PAC_EPOCH_STRIDE"] = longint'(TenantEpochStride);
    header_expected["PAC_REGION_RESET"] = longint'(0);
    header_expected["PAC_REGION_BASE_SHIFT"] = longint'(0);
    header_expected["PAC_REGION_BASE_MASK"] = longint'('hFFFF);
    header_expected["PAC_REGION_WIDTH_SHIFT"] = longint'(16);
    header_expected["PAC_REGION_WIDTH_MASK"] = longint'('h1F0000);
    header_expected["PAC_REGION_VALID_SHIFT"] = longint'(31);
    header_expected["PAC_REGION_VALID_MASK"] = longint'('h80000000);
    header_expected["PAC_REGION_WIDTH_MIN"] = longint'(10);
    header_expected["PAC_REGION_WIDTH_MAX"] = longint'(16);
    header_expected["PAC_SELECT_WORDS"] = longint'(4);
    header_expected["PAC_SELECT_RESET"] = longint'(0);
    header_expected["PAC_SELECT_POSITION_MASK_V4"] = longint'('h3F);
    header_expected["PAC_SELECT_POSITION_MASK_V6"] = longint'('hFF);
    header_access["PAC_CONFIG"] = "RW";
    header_access["PAC_BUFFER"] = "RW";
    header_access["PAC_STATUS"] = "RO";
    header_access["PAC_DONE_COUNT"] = "RO";
    header_access["PAC_REGION"] = "RW";
    header_access["PAC_SELECT"] = "RW";

    // counters
    header_expected["PAC_COUNTER_BASE"] = longint'(CounterBlockBase);
    header_expected["PAC_COUNTER_STRIDE"] = longint'(TenantBlockStride);
    header_expected["PAC_COUNTER_KIND_STRIDE"] = longint'(8);
    header_expected["PAC_COUNTER_RESET"] = longint'(0);
    header_expected["PAC_COUNTER_PASS"] = longint'(CounterPass);
    header_expected["PAC_COUNTER_HIT"] = longint'(CounterHit);
    header_expected["PAC_COUNTER_MISS"] = longint'(CounterMiss);
    header_expected["PAC_COUNTER_BACKPRESSURE"] = longint'(CounterBackpressure);
    header_expected["PAC_COUNTER_UPDATE_SLOT"] = longint'(CounterUpdateSlot);
    header_expected["PAC_COUNTER_KINDS"] = longint'(CounterKinds);
    header_expected["PAC_COUNTER_HI_MASK"] = longint'('hFFFF);
    header_access["PAC_COUNTER"] = "RO";

    // update commands
    header_expected["PAC_UPDATE_BEAT_BITS"] = longint'(BeatBits);
    header_expected["PAC_UPDATE_HEADER_BITS"] = longint'(HeaderBits);
    header_expected["PAC_OP_ROW_WRITE"] = longint'(OpRowWrite);
    header_expected["PAC_OP_SLOT_WRITE"] = longint'(OpSlotWrite);
    header_expected["PAC_OP_INDEX_WRITE"] = longint'(OpIndexWrite);
    header_expected["PAC_OP_SPILL_WRITE"] = longint'(OpSpillWrite);
    header_expected["PAC_OP_EPOCH_FLIP"] = longint'(OpEpochFlip);
    header_expected["PAC_OP_FENCE"] = longint'(OpFence);
    header_expected["PAC_BEATS_ROW_WRITE"] = longint'(7);
    header_expected["PAC_BEATS_SLOT_WRITE_V4"] = longint'(1);
    header_expected["PAC_BEATS_SLOT_WRITE_V6"] = longint'(2);
    header_expected["PAC_BEATS_INDEX_WRITE"] = longint'(1);
    header_expected["PAC_BEATS_SPILL_WRITE_V4"] = longint'(1);
    header_expected["PAC_BEATS_SPILL_WRITE_V6"] = longint'(2);
    header_expected["PAC_BEATS_EPOCH_FLIP"] = longint'(1);
    header_expected["PAC_BEATS_FENCE"] = longint'(1);
    header_expected["PAC_HDR_OPCODE_SHIFT"] = longint'(0);
    header_expected["PAC_HDR_OPCODE_MASK"] = longint'('hF);
    header_expected["PAC_HDR_TENANT_SHIFT"] = longint'(4);
    header_expected["PAC_HDR_TENANT_MASK"] = longint'('hF0);
    header_expected["PAC_HDR_ROW_SHIFT"] = longint'(16);
    header_expected["PAC_HDR_ROW_MASK"] = longint'('hFFFF0000);
    header_expected["PAC_HDR_SLOT_SHIFT"] = longint'(32);
    header_expected["PAC_HDR_SLOT_MASK"] = 64'h0000_0007_0000_0000;
    header_expected["PAC_HDR_INDEX_ADDRESS_SHIFT"] = longint'(16);
    header_expected["PAC_HDR_INDEX_ADDRESS_MASK"] = longint'('hFFFF0000);
    header_expected["PAC_HDR_POINTER_SHIFT"] = longint'(32);
    header_expected["PAC_HDR_POINTER_MASK"] = 64'h0000_FFFF_0000_0000;
    header_expected["PAC_HDR_LENGTH_SHIFT"] = longint'(48);
    header_expected["PAC_HDR_LENGTH_MASK"] = 64'h0007_0000_0000_0000;
    header_expected["PAC_HDR_ENTRY_VALID_SHIFT"] = longint'(51);
    header_expected["PAC_HDR_ENTRY_VALID_MASK"] = 64'h0008_0000_0000_0000;
    header_expected["PAC_HDR_SPILL_ENTRY_SHIFT"] = longint'(16);
    header_expected["PAC_HDR_SPILL_ENTRY_MASK"] = longint'('hFF0000);
  endfunction

  // reset value of a register
  function automatic logic [31:0] spec_reset(int address);
    if (address == RegId) return {8'h01, 8'(VariantNumber), 16'hAC1D};
    if (address == RegUpdateGap) return DefaultUpdateGap;
    if (address == RegBucketRows) return BUCKET_ROWS;
    if (address == RegIndexDepth) return INDEX_DEPTH;
    if (address >= TenantBlockBase && address < TenantBlockBase + TenantCount * TenantBlockStride) begin
      int offset;
      offset = (address - TenantBlockBase) % TenantBlockStride;
      if (offset == TenantConfig) return config_value(1'b0, DefaultWeight);
      if (offset == TenantBuffer) return buffer_value(DefaultLimit, DefaultReserve, DefaultXoffLevel);
    end
    return 0;
  endfunction

  task automatic test_register_header();
    longint header[string];
    int count;
    int unknown;
    int compared;
    int reads;
    int addresses[$];
    watchdog(400000);

    // constants
    header_map();
    count = tb_header_count();
    check(count > 0, "register header: no constants through DPI-C");
    for (int i = 0; i < count; i++) header[tb_header_name(i)] = tb_header_value(i);
    unknown = 0;
    compared = 0;
    foreach (header[name]) begin
      if (name == "PAC_ACCESS_RO" || name == "PAC_ACCESS_RW" || name == "PAC_ACCESS_W1C") continue;
      if (name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_ACCESS") begin
        string register_name;
        register_name = name.substr(0, name.len() - 8);
        if (!header_access.exists(register_name)) begin
          unknown++;
          fail($sformatf("register header: %s names a register the specification does not have", name));
        end else begin
          compared++;
          check(header[name] == header[{"PAC_ACCESS_", header_access[register_name]}], $sformatf(
                "register header: %s is %0d, the specification gives %s", name, header[name],
                header_access[register_name]));
        end
        continue;
      end
      if (!header_expected.exists(name)) begin
        unknown++;
        fail($sformatf("register header: %s = 0x%0h has no counterpart in the specification", name, header[name]));
        continue;
      end
      compared++;
      check(header[name] == header_expected[name], $sformatf(
            "register header: %s = 0x%0h, the specification gives 0x%0h", name, header[name], header_expected[name]));
    end
    foreach (header_expected[name])
    check(header.exists(name), $sformatf("register header: %s from the specification is missing", name));
    foreach (header_access[name])
    check(header.exists({name, "_ACCESS"}), $sformatf("register header: %s_ACCESS is missing", name));
    check(header["PAC_ACCESS_RO"] != header["PAC_ACCESS_RW"] && header["PAC_ACCESS_RO"] != header["PAC_ACCESS_W1C"] &&
          header["PAC_ACCESS_RW"] != header["PAC_ACCESS_W1C"], "register header: access codes not distinct");

    // addresses from the macros with arguments
    for (int t = 0; t < TenantCount; t++) begin
      check(tb_header_address("PAC_CONFIG", t, 0, 0) == tenant_register(t, TenantConfig), $sformatf(
            "PAC_CONFIG(%0d)", t));
      check(tb_header_address("PAC_BUFFER", t, 0, 0) == tenant_register(t, TenantBuffer), $sformatf(
            "PAC_BUFFER(%0d)", t));
      check(tb_header_address("PAC_STATUS", t, 0, 0) == tenant_register(t, TenantStatus), $sformatf(
            "PAC_STATUS(%0d)", t));
      check(tb_header_address("PAC_DONE_COUNT", t, 0, 0) == tenant_register(t, TenantDoneCount), $sformatf(
            "PAC_DONE_COUNT(%0d)", t));
      for (int e = 0; e < 2; e++) begin
        check(tb_header_address("PAC_REGION", t, e, 0) == epoch_region_register(t, e), $sformatf(
              "PAC_REGION(%0d, %0d) = 0x%03h, expected 0x%03h", t, e, tb_header_address("PAC_REGION", t, e, 0),
              epoch_region_register(t, e)));
        for (int w = 0; w < 4; w++)
        check(tb_header_address("PAC_SELECT", t, e, w) == epoch_select_register(t, e, w), $sformatf(
              "PAC_SELECT(%0d, %0d, %0d) = 0x%03h, expected 0x%03h", t, e, w, tb_header_address("PAC_SELECT", t, e, w),
              epoch_select_register(t, e, w)));
      end
      for (int c = 0; c < CounterKinds; c++) begin
        check(tb_header_address("PAC_COUNTER_LO", t, c, 0) == counter_register(t, c, 1'b0), $sformatf(
              "PAC_COUNTER_LO(%0d, %0d)", t, c));
        check(tb_header_address("PAC_COUNTER_HI", t, c, 0) == counter_register(t, c, 1'b1), $sformatf(
              "PAC_COUNTER_HI(%0d, %0d)", t, c));
      end
    end
    for (int p = 0; p < 16; p++)
    check(tb_header_address("PAC_SELECT_POSITION_SHIFT", p, 0, 0) == (p % 4) * 8, $sformatf(
          "PAC_SELECT_POSITION_SHIFT(%0d)", p));
    $display("register_header: %0d constants compared with the specification, %0d without a counterpart", compared,
             unknown);

    // every register at the header's address after reset
    foreach (header_access[name]) begin
      if (header.exists(name) && name != "PAC_CONFIG" && name != "PAC_BUFFER" && name != "PAC_STATUS" &&
          name != "PAC_DONE_COUNT" && name != "PAC_REGION" && name != "PAC_SELECT" && name != "PAC_COUNTER")
        addresses.push_back(int'(header[name]));
    end
    for (int t = 0; t < TenantCount; t++) begin
      addresses.push_back(tb_header_address("PAC_CONFIG", t, 0, 0));
      addresses.push_back(tb_header_address("PAC_BUFFER", t, 0, 0));
      addresses.push_back(tb_header_address("PAC_STATUS", t, 0, 0));
      addresses.push_back(tb_header_address("PAC_DONE_COUNT", t, 0, 0));
      for (int e = 0; e < 2; e++) begin
        addresses.push_back(tb_header_address("PAC_REGION", t, e, 0));
        for (int w = 0; w < 4; w++) addresses.push_back(tb_header_address("PAC_SELECT", t, e, w));
      end
      for (int c = 0; c < CounterKinds; c++) begin
        addresses.push_back(tb_header_address("PAC_COUNTER_LO", t, c, 0));
        addresses.push_back(tb_header_address("PAC_COUNTER_HI", t, c, 0));
      end
    end
    reads = 0;
    foreach (addresses[i]) begin
      logic [31:0] data;
      reg_read(addresses[i], data);
      reads++;
      check(data === spec_reset(addresses[i]), $sformatf(
            "register 0x%03h after reset: 0x%08h, the specification gives 0x%08h", addresses[i], data,
            spec_reset(addresses[i])));
    end
    $display("register_header: %0d registers read at the header's addresses after reset", reads);
    check(reads == 12 + TenantCount * (4 + 2 * 5 + 2 * CounterKinds), $sformatf("%0d registers read", reads));

    // disabled tenants answer, so the run has results
    for (int t = 0; t < 4; t++) push_key(t, tb_lib::random_key(int'(next_random())), t);
    drain();
  endtask

  // UPDATE SLOT SPACING
  // Bursts of one-beat INDEX_WRITE commands rewrite valid entries of tenant 0 with their own pointer
  // and length, so every key keeps one expected result. Each burst goes out with update_tvalid high
  // in every cycle, first with the key ports idle and then with eight tenants keeping the pipeline full.
  localparam int SpacingCommands = 80;
  localparam int SpacingSkipped = 3;
  localparam int SpacingIntervals = SpacingCommands - 1 - SpacingSkipped;
  localparam int SpacingFloor = 7;  // slot period whatever UPDATE_GAP says
  localparam int SpacingTenants = 8;
  localparam real SpacingLoadFloor = 0.95;  // passes and slots per cycle, a full pipeline less read skew

  bit     spacing_watch = 1'b0;
  longint spacing_taken[$];  // cycles in which the port took a beat of the burst
  int     spacing_holes = 0;  // cycles inside a burst with update_tvalid low

  always @(posedge clk) begin
    if (rst_n && spacing_watch) begin
      if (update_tvalid && update_tready) spacing_taken.push_back(cycle);
      if (!update_tvalid && spacing_taken.size() > 0 && spacing_taken.size() < SpacingCommands) spacing_holes++;
    end
  end

  task automatic read_spacing_counts(output longint passes, output longint slots);
    logic [31:0] low;
    passes = 0;
    for (int t = 0; t < SpacingTenants; t++) begin
      reg_read(counter_register(t, CounterPass, 1'b0), low);
      passes += longint'(low);
    end
    reg_read(counter_register(0, CounterUpdateSlot, 1'b0), low);
    slots = longint'(low);
  endtask

  // Sends one burst and returns the mean spacing of the commands taken after the first few.
  task automatic spacing_burst(tb_layout layout, int entries[$], int gap, bit loaded, output real mean);
    tb_update_request request;
    tb_beat_t beats[$];
    logic [31:0] data;
    longint passes_before;
    longint passes_after;
    longint slots_before;
    longint slots_after;
    longint window_start;
    longint window_end;
    longint results_before;
    longint span;
    longint shortest;
    longint longest;
    int expected;
    int ticket;
    string load_name;
    expected = (gap > SpacingFloor) ? gap : SpacingFloor;
    load_name = loaded ? "lookups saturating" : "lookups idle";
    mean = 0.0;

    request = new();
    for (int k = 0; k < SpacingCommands; k++) begin
      int entry;
      entry = entries[k%entries.size()];
      index_write_beats(0, layout.base + entry, layout.index_pointer[entry], layout.index_length[entry], 1'b1, beats);
      request.beats.push_back(beats[0]);
      request.user.push_back(1'b1);
      request.last.push_back(1'b1);
    end

    if (!loaded) begin
      check(keys_waiting() == 0 && u_scoreboard.outstanding() == 0, $sformatf(
            "UPDATE_GAP %0d: %0d keys queued and %0d without a result before the idle burst", gap, keys_waiting(),
            u_scoreboard.outstanding()));
    end else begin
      read_spacing_counts(passes_before, slots_before);
    end
    results_before = u_scoreboard.results;
    window_start = cycle;

    // burst
    spacing_taken.delete();
    spacing_holes = 0;
    spacing_watch = 1'b1;
    slot_commands[0] += longint'(SpacingCommands);
    ticket = tb_requests::post_update(request);
    wait_ticket(ticket);
    repeat (2) @(posedge clk);
    spacing_watch = 1'b0;
    check(tb_requests::take_update(ticket), $sformatf("UPDATE_GAP %0d, %s: burst not taken", gap, load_name));
    if (loaded) read_spacing_counts(passes_after, slots_after);
    window_end = cycle;

    check(spacing_taken.size() == SpacingCommands, $sformatf(
          "UPDATE_GAP %0d, %s: %0d beats taken for %0d commands", gap, load_name, spacing_taken.size(),
          SpacingCommands));
    check(spacing_holes == 0, $sformatf(
          "UPDATE_GAP %0d, %s: update_tvalid low in %0d cycles inside the burst", gap, load_name, spacing_holes));
    if (spacing_taken.size() != SpacingCommands) return;

    // The first slot after a quiet spell needs no UPDATE_GAP wait, and the port may take the next
    // commands before their slots while the engine's input stage fills, so the first intervals run
    // short. They are left out.
    span = spacing_taken[SpacingCommands-1] - spacing_taken[SpacingSkipped];
    mean = real'(span) / real'(SpacingIntervals);
    shortest = span;
    longest = 0;
    for (int k = SpacingSkipped + 1; k < SpacingCommands; k++) begin
      longint interval;
      interval = spacing_taken[k] - spacing_taken[k-1];
      if (interval < shortest) shortest = interval;
      if (interval > longest) longest = interval;
    end
    $display("update_slot_spacing: UPDATE_GAP %0d, %s: mean spacing %0.2f cycles over %0d intervals (%0d cycles, shortest %0d, longest %0d, first three %0d %0d %0d), specification %0d",
             gap, load_name, mean, SpacingIntervals, span, shortest, longest, spacing_taken[1] - spacing_taken[0],
             spacing_taken[2] - spacing_taken[1], spacing_taken[3] - spacing_taken[2], expected);

    // The specification fixes the slot period but not the cycle of a period in which the port takes
    // the command behind a slot, so the span may be one cycle off whole periods. A period one cycle
    // off moves it by a cycle per interval.
    check(span >= longint'(expected * SpacingIntervals) - 1 && span <= longint'(expected * SpacingIntervals) + 1,
          $sformatf("UPDATE_GAP %0d, %s: commands taken %0.2f cycles apart on average over %0d intervals, expected %0d",
                    gap, load_name, mean, SpacingIntervals, expected));

    // Each tenant's counter is read in a cycle of its own, so the figure can stray a little either
    // side of 1 for a full pipeline.
    if (loaded) begin
      real load;
      longint passes;
      longint slots;
      passes = longint'(32'(passes_after - passes_before));
      slots = longint'(32'(slots_after - slots_before));
      load = real'(passes + slots) / real'(window_end - window_start);
      $display("update_slot_spacing: UPDATE_GAP %0d, %s: %0d passes and %0d update slots in %0d cycles (%0.3f per cycle), %0d results checked",
               gap, load_name, passes, slots, window_end - window_start, load, u_scoreboard.results - results_before);
      check(load >= SpacingLoadFloor, $sformatf(
            "UPDATE_GAP %0d: %0.3f passes and slots per cycle, the burst did not meet a full pipeline", gap, load));
      check(slots == longint'(SpacingCommands), $sformatf(
            "UPDATE_GAP %0d: %0d update slots counted for %0d commands", gap, slots, SpacingCommands));
      check(u_scoreboard.results > results_before, $sformatf("UPDATE_GAP %0d: no result during the burst", gap));
    end

    // no command dropped
    reg_read(RegUpdateErrorCount, data);
    check(data == 0, $sformatf("UPDATE_GAP %0d, %s: UPDATE_ERROR_COUNT %0d", gap, load_name, data));
    reg_read(RegErrStatus, data);
    check(data == 0, $sformatf("UPDATE_GAP %0d, %s: ERR_STATUS 0x%02h", gap, load_name, data));
  endtask

  task automatic test_update_slot_spacing();
    tb_rule_t rules[$];
    tb_layout layout;
    int entries[$];
    int gaps[3] = '{2, 7, 13};
    real idle_mean[3];
    real loaded_mean[3];
    watchdog(3000000);
    flow_clear();
    reg_write(RegUpdateGap, 2);

    // tenant 0 and the background
    layout = cluster_layout(seed * 13, 48, 10, 0, 0, 0, rules);
    check(layout != null, "cluster layout for tenant 0 failed");
    if (layout == null) return;
    load_tenant(0, layout, rules);
    flow_rules[0] = rules;
    flow_tenant[0] = 1'b1;
    load_background(1, SpacingTenants - 1, 24, 1);
    foreach (layout.index_valid[e]) if (layout.index_valid[e]) entries.push_back(e);
    check(entries.size() != 0, "tenant 0 has no valid index entry");
    if (entries.size() == 0) return;
    $display("update_slot_spacing: %0d rules, %0d valid index entries rewritten in turn", rules.size(), entries.size());

    u_sink.ready_percent = 100;
    u_sink.stall = 1'b0;
    set_sources(1'b1, 0);
    ticket_watch = 1'b1;
    foreach (gaps[g]) begin
      reg_write(RegUpdateGap, gaps[g]);
      spacing_burst(layout, entries, gaps[g], 1'b0, idle_mean[g]);

      flow_start();
      repeat (300) @(posedge clk);
      spacing_burst(layout, entries, gaps[g], 1'b1, loaded_mean[g]);
      flow_stop();
      drain(400000);
    end
    ticket_watch = 1'b0;

    $display("update_slot_spacing: mean spacing idle and saturated, UPDATE_GAP %0d: %0.2f %0.2f, UPDATE_GAP %0d: %0.2f %0.2f, UPDATE_GAP %0d: %0.2f %0.2f cycles",
             gaps[0], idle_mean[0], loaded_mean[0], gaps[1], idle_mean[1], loaded_mean[1], gaps[2], idle_mean[2],
             loaded_mean[2]);
    for (int t = 0; t < SpacingTenants; t++) check_counters(t, 1'b0);
  endtask

  // TEST PROCESSES
  initial begin
    wait (started);
    if (test_name == "insert_rate") begin
      test_insert_rate(0);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "insert_rate_firewall") begin
      test_insert_rate(1);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "hitless_saturated") begin
      test_hitless_saturated();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fence_flip_rules") begin
      test_fence_flip_rules();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "fence_after_gap_pass") begin
      test_fence_after_gap_pass();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "scoreboard_catches_mixture") begin
      test_scoreboard_catches_mixture();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "spill_update_traffic") begin
      test_spill_update_traffic();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "reset_each_port") begin
      test_reset_each_port();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "register_header") begin
      test_register_header();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "update_slot_spacing") begin
      test_update_slot_spacing();
      finish_test();
    end
  end

  `include "tb_tests_reserve.svh"
