module tb_builder;
  import pac_tb_rule_pkg::*;
  import pac_tb_builder_pkg::*;

  localparam int BucketRows = 4096;
  localparam int SpillEntries = 64;
  localparam string TenRulesPath = "dv/tests/cases/ten_rules.txt";

  int seed;
  int errors;
  string summary[$];

  // WATCHDOG
  // Every build runs in zero time, so this only catches a schedule that never finishes.
  initial begin
    #10ms;
    $fatal(1, "TEST FAILED tb_builder: watchdog");
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // SUMMARY TABLE
  // Columns are padded here because simulators differ in how they pad a formatted number.
  function automatic string pad(string text, int width, bit left = 1'b0);
    string spaces;
    spaces = "";
    for (int i = text.len(); i < width; i++) spaces = {spaces, " "};
    return left ? {text, spaces} : {spaces, text};
  endfunction

  function automatic string summary_line(string name, string width, string spill, string replicas, string largest_table,
                                         string largest_chain, string mean_chain, string rows, string fill,
                                         string rows_left, string result);
    return {pad(name, 34, 1'b1), pad(width, 5), pad(spill, 7), pad(replicas, 9), pad(largest_table, 10),
            pad(largest_chain, 6), pad(mean_chain, 6), pad(rows, 7), pad(fill, 6), pad(rows_left, 8), "  ", result};
  endfunction

  function automatic void add_summary(string name, tb_layout layout);
    string result;
    result = layout.failed ? layout.failure : "fits";
    if (layout.failed && layout.rows_used == 0 && layout.subtables == 0)
      summary.push_back(summary_line(name, $sformatf("%0d", layout.width), "--", "--", "--", "--", "--", "--", "--",
                                     "--", result));
    else
      summary.push_back(summary_line(name, $sformatf("%0d", layout.width), $sformatf("%0d", layout.spill.size()),
                                     $sformatf("%0d", layout.replicas), $sformatf("%0d", layout.largest_subtable),
                                     $sformatf("%0d", layout.largest_chain), $sformatf("%0.2f", layout.mean_chain),
                                     $sformatf("%0d", layout.rows_used), $sformatf("%0.2f", layout.fill),
                                     $sformatf("%0d", layout.rows_left), result));
  endfunction

  // A build that need not fit may be refused for capacity, but never for a self-check error.
  function automatic tb_layout run_build(string name, tb_rule_t rules[$], int width, int method,
                                         int row_limit, int threshold, bit must_fit, int base = 0,
                                         int first_row = 0, int spill_limit = SpillEntries);
    tb_layout layout;
    tb_build_raise_errors = must_fit;
    layout = tb_build(rules, width, method, base, first_row, row_limit, spill_limit, threshold);
    tb_build_raise_errors = 1'b1;
    tb_print_layout_stats(name, layout);
    $display("%s: positions %s", name, tb_positions_string(layout));
    add_summary(name, layout);
    if (layout.check_errors > 0) fail($sformatf("%s: self-check failed: %s", name, layout.failure));
    else if (layout.failed && must_fit) fail($sformatf("%s: build failed: %s", name, layout.failure));
    else if (layout.failed) $display("%s: no layout (capacity study): %s", name, layout.failure);
    else if (layout.check_keys == 0) fail($sformatf("%s: self-check ran no keys", name));
    return layout;
  endfunction

  // BIT IMAGE
  // Every field is set alone to all ones, which must light exactly its own bits of the rule format.
  typedef struct {
    string name;
    int low;
    int width;
  } field_t;

  function automatic void check_pack();
    field_t fields[$];
    logic [383:0] seen;
    int used;
`ifdef PAC_V6
    fields = '{'{"action", 0, 8}, '{"rule_index", 8, 14}, '{"rule_priority", 22, 12}, '{"tenant", 34, 4},
               '{"valid", 38, 1}, '{"proto_any", 39, 1}, '{"proto", 40, 8}, '{"dst_port_hi", 48, 16},
               '{"dst_port_lo", 64, 16}, '{"src_port_hi", 80, 16}, '{"src_port_lo", 96, 16},
               '{"dst_len", 112, 8}, '{"dst_addr", 120, 128}, '{"src_len", 248, 8}, '{"src_addr", 256, 128}};
`else
    fields = '{'{"action", 0, 8}, '{"rule_index", 8, 15}, '{"rule_priority", 23, 12}, '{"tenant", 35, 4},
               '{"valid", 39, 1}, '{"proto_any", 40, 1}, '{"proto", 41, 8}, '{"dst_port_hi", 49, 16},
               '{"dst_port_lo", 65, 16}, '{"src_port_hi", 81, 16}, '{"src_port_lo", 97, 16},
               '{"dst_len", 113, 6}, '{"dst_addr", 119, 32}, '{"src_len", 151, 6}, '{"src_addr", 157, 32}};
`endif
    seen = '0;
    used = 0;
    foreach (fields[f]) begin
      tb_rule_t r;
      logic [383:0] image;
      logic [383:0] expected;
      int tenant;
      bit valid;
      r = '{default: 0};
      tenant = 0;
      valid = 1'b0;
      case (fields[f].name)
        "action": r.action = -1;
        "rule_index": r.rule_index = -1;
        "rule_priority": r.rule_priority = -1;
        "tenant": tenant = -1;
        "valid": valid = 1'b1;
        "proto_any": r.proto_any = 1'b1;
        "proto": r.proto = -1;
        "dst_port_hi": r.dst_port_hi = -1;
        "dst_port_lo": r.dst_port_lo = -1;
        "src_port_hi": r.src_port_hi = -1;
        "src_port_lo": r.src_port_lo = -1;
        "dst_len": r.dst_len = -1;
        "dst_addr": r.dst_addr = '1;
        "src_len": r.src_len = -1;
        "src_addr": r.src_addr = '1;
        default: fail($sformatf("check_pack: unknown field %s", fields[f].name));
      endcase
      image = tb_rule_pack(r, tenant, valid);
      expected = '0;
      for (int b = 0; b < fields[f].width; b++) expected[fields[f].low+b] = 1'b1;
      if (image !== expected) fail($sformatf("check_pack: field %s packs to %h", fields[f].name, image));
      if ((seen & expected) != '0) fail($sformatf("check_pack: field %s overlaps another", fields[f].name));
      seen |= expected;
      used += fields[f].width;
    end
    if (used != TbRuleWidth - ((TbRuleWidth == 192) ? 3 : 0))
      fail($sformatf("check_pack: fields cover %0d bits of %0d", used, TbRuleWidth));

    // one whole rule with distinct field values
    begin
      tb_rule_t r;
      logic [383:0] image;
      r = '{default: 0};
      r.action = 165;
      r.rule_index = 12345;
      r.rule_priority = 3000;
      r.proto = 17;
      r.dst_port_lo = 1000;
      r.dst_port_hi = 2000;
      r.src_port_lo = 7;
      r.src_port_hi = 9;
      r.dst_len = 24;
      r.src_len = 16;
      r.dst_addr = 128'hC0A8_0100 << (TbAddrWidth - 32);
      r.src_addr = 128'h0A01_0000 << (TbAddrWidth - 32);
      image = tb_rule_pack(r, 9, 1'b1);
`ifdef PAC_V6
      if (image[7:0] != 8'hA5 || image[21:8] != 14'd12345 || image[33:22] != 12'd3000 || image[37:34] != 4'd9 ||
          image[38] != 1'b1 || image[39] != 1'b0 || image[47:40] != 8'd17 || image[63:48] != 16'd2000 ||
          image[79:64] != 16'd1000 || image[95:80] != 16'd9 || image[111:96] != 16'd7 ||
          image[119:112] != 8'd24 || image[247:216] != 32'hC0A8_0100 || image[255:248] != 8'd16 ||
          image[383:352] != 32'h0A01_0000)
        fail($sformatf("check_pack: sample rule packs to %h", image));
`else
      if (image[7:0] != 8'hA5 || image[22:8] != 15'd12345 || image[34:23] != 12'd3000 || image[38:35] != 4'd9 ||
          image[39] != 1'b1 || image[40] != 1'b0 || image[48:41] != 8'd17 || image[64:49] != 16'd2000 ||
          image[80:65] != 16'd1000 || image[96:81] != 16'd9 || image[112:97] != 16'd7 ||
          image[118:113] != 6'd24 || image[150:119] != 32'hC0A8_0100 || image[156:151] != 6'd16 ||
          image[188:157] != 32'h0A01_0000 || image[191:189] != 3'd0)
        fail($sformatf("check_pack: sample rule packs to %h", image));
`endif
    end
  endfunction

  // MATCH EDGES
  // Prefix lengths 0 and full width, a length past the width, range ends and the protocol wildcard.
  function automatic void check_match();
    tb_rule_t r;
    tb_key_t k;
    r = '{default: 0};
    r.src_addr = 128'h1 << (TbAddrWidth - 1);
    r.src_len = 1;
    r.dst_addr = 128'h5;
    r.dst_len = TbAddrWidth;
    r.src_port_lo = 10;
    r.src_port_hi = 20;
    r.dst_port_lo = 443;
    r.dst_port_hi = 443;
    r.proto = 6;
    k.src_addr = (128'h1 << (TbAddrWidth - 1)) | 128'h7;
    k.dst_addr = 128'h5;
    k.src_port = 10;
    k.dst_port = 443;
    k.proto = 6;
    if (!tb_rule_matches(r, k)) fail("check_match: low range end, host and one-bit prefix do not match");
    k.src_port = 20;
    if (!tb_rule_matches(r, k)) fail("check_match: high range end does not match");
    k.src_port = 21;
    if (tb_rule_matches(r, k)) fail("check_match: port past the range matches");
    k.src_port = 15;
    k.dst_addr = 128'h4;
    if (tb_rule_matches(r, k)) fail("check_match: host rule matches another host");
    r.dst_len = TbAddrWidth + 7;
    if (tb_rule_matches(r, k)) fail("check_match: length past the width is not every bit");
    r.dst_len = 0;
    if (!tb_rule_matches(r, k)) fail("check_match: length 0 is not a wildcard");
    k.src_addr = 128'h7;
    if (tb_rule_matches(r, k)) fail("check_match: source prefix bit ignored");
    k.src_addr = 128'h1 << (TbAddrWidth - 1);
    k.proto = 17;
    if (tb_rule_matches(r, k)) fail("check_match: protocol ignored");
    r.proto_any = 1'b1;
    if (!tb_rule_matches(r, k)) fail("check_match: protocol wildcard does not match");
  endfunction

  // RULE FILE FIELDS
  function automatic void check_parse();
    logic [127:0] addr;
    int len;
    int low;
    int high;
    if (!tb_parse_address("10.1.2.0/24", addr, len) || len != 24 || addr != (128'h0A01_0200 << (TbAddrWidth - 32)))
      fail($sformatf("check_parse: dotted quad gives %h/%0d", addr, len));
    if (!tb_parse_address("0xC0A8/16", addr, len) || len != 16 || addr != (128'hC0A8 << (TbAddrWidth - 16)))
      fail($sformatf("check_parse: hex gives %h/%0d", addr, len));
    if (!tb_parse_address("0110*", addr, len) || len != 4 || addr != (128'h6 << (TbAddrWidth - 4)))
      fail($sformatf("check_parse: bit prefix gives %h/%0d", addr, len));
    if (!tb_parse_address("*", addr, len) || len != 0) fail("check_parse: wildcard address");
    if (tb_parse_address("10.1.2/24", addr, len) || tb_parse_address("10.1.2.300/24", addr, len) ||
        tb_parse_address("0x1G/8", addr, len) || tb_parse_address("012*", addr, len))
      fail("check_parse: a bad address was accepted");
    if (!tb_parse_range("1024-65535", 65535, low, high) || low != 1024 || high != 65535)
      fail($sformatf("check_parse: range gives %0d-%0d", low, high));
    if (!tb_parse_range("53", 65535, low, high) || low != 53 || high != 53)
      fail($sformatf("check_parse: single port gives %0d-%0d", low, high));
    if (tb_parse_range("9-3", 65535, low, high) || tb_parse_range("70000", 65535, low, high) ||
        tb_parse_range("1-x", 65535, low, high))
      fail("check_parse: a bad range was accepted");
  endfunction

  // TABLE 1 CASE
  // Expected results worked out by hand from the table. Four-bit prefixes sit at the top of each address.
  function automatic tb_key_t table_key(int src_top, int dst_top, int src_port, int dst_port, int proto);
    tb_key_t k;
    k.src_addr = 128'(src_top) << (TbAddrWidth - 4);
    k.dst_addr = 128'(dst_top) << (TbAddrWidth - 4);
    k.src_port = src_port;
    k.dst_port = dst_port;
    k.proto = proto;
    return k;
  endfunction

  // Gain of the top four bits of each address by equation 5 over Table 1, worked out apart from the
  // testbench (the reference reports no selection for this table). Every lower bit is open in all ten
  // rules and gains nothing. Order: source, then destination, most significant bit first.
  function automatic void check_ten_rules_gain(const ref tb_rule_t rules[$], input tb_layout layout);
    real expected_score[8] = '{0.349925973, 0.084939302, 0.089731180, 0.0,
                               0.344611413, 0.188309811, 0.029640534, 0.029640534};
    // key bits by rank, +n for the nth destination bit from the top and -n for the nth source bit
    int expected_rank[10] = '{-1, 1, 2, -3, -2, 3, 4, -4, 5, -5};
    real score[TbSelectSpace];
    tb_gain_scores(rules, score);
    for (int k = 0; k < 4; k++) begin
      real source_score;
      real destination_score;
      source_score = score[TbSelectSpace-1-k];
      destination_score = score[TbAddrWidth-1-k];
      if (source_score < expected_score[k] - 1.0e-6 || source_score > expected_score[k] + 1.0e-6)
        fail($sformatf("ten rules: gain of source bit %0d below the top is %0.9f, equation 5 gives %0.9f", k,
                       source_score, expected_score[k]));
      if (destination_score < expected_score[4+k] - 1.0e-6 || destination_score > expected_score[4+k] + 1.0e-6)
        fail($sformatf("ten rules: gain of destination bit %0d below the top is %0.9f, equation 5 gives %0.9f", k,
                       destination_score, expected_score[4+k]));
    end
    for (int p = 0; p < TbSelectSpace; p++) begin
      if (p % TbAddrWidth < TbAddrWidth - 4 && (score[p] < -1.0e-9 || score[p] > 1.0e-9))
        fail($sformatf("ten rules: open position %0d gains %0.9f", p, score[p]));
    end
    $display("ten rules: equation 5 gains, source %0.6f %0.6f %0.6f %0.6f, destination %0.6f %0.6f %0.6f %0.6f",
             score[TbSelectSpace-1], score[TbSelectSpace-2], score[TbSelectSpace-3], score[TbSelectSpace-4],
             score[TbAddrWidth-1], score[TbAddrWidth-2], score[TbAddrWidth-3], score[TbAddrWidth-4]);

    // five bits from each address, ranked by gain, ties to the more significant bit, then the destination
    foreach (expected_rank[i]) begin
      int expected;
      int code;
      code = expected_rank[i];
      expected = (code > 0) ? TbAddrWidth - code : TbSelectSpace + code;
      if (layout.position[i] != expected)
        fail($sformatf("ten rules: key bit %0d is position %0d, equation 5 ranks position %0d there", i,
                       layout.position[i], expected));
    end
  endfunction

  function automatic void check_ten_rules();
    tb_rule_t rules[$];
    tb_layout layouts[3];
    tb_key_t keys[5];
    int expected_index[5] = '{3, 6, 8, 10, -1};
    int expected_action[5] = '{1, 1, 0, 1, 0};

    tb_load_rules(TenRulesPath, rules);
    if (rules.size() != 10) begin
      fail($sformatf("ten rules: %0d rules loaded from %s", rules.size(), TenRulesPath));
      return;
    end
    keys[0] = table_key('b0110, 'b0110, 10, 11, 11);
    keys[1] = table_key('b0111, 'b1100, 3, 7, 10);
    keys[2] = table_key('b1101, 'b0110, 0, 5, 11);
    keys[3] = table_key('b1110, 'b0011, 15, 9, 10);
    keys[4] = table_key('b0000, 'b0000, 0, 0, 0);

    layouts[0] = run_build("ten rules msb", rules, 10, TbMethodMsb, BucketRows, 1024, 1'b1);
    layouts[1] = run_build("ten rules gain", rules, 10, TbMethodGain, BucketRows, 1024, 1'b1);
    layouts[2] = run_build("ten rules replica gain", rules, 10, TbMethodReplicaGain, BucketRows, 1024, 1'b1);
    check_ten_rules_gain(rules, layouts[1]);
    foreach (keys[n]) begin
      int best;
      best = tb_linear_search(rules, keys[n]);
      if ((best < 0) != (expected_index[n] < 0) ||
          (best >= 0 && (rules[best].rule_index != expected_index[n] || rules[best].action != expected_action[n])))
        fail($sformatf("ten rules: key %0d linear search gives %0d, table gives %0d", n,
                       (best < 0) ? -1 : rules[best].rule_index, expected_index[n]));
      foreach (layouts[m]) begin
        int row_of_number[int];
        tb_rule_t hit;
        bit found;
        foreach (layouts[m].row_number[k]) row_of_number[layouts[m].row_number[k]] = k;
        found = tb_layout_lookup(layouts[m], keys[n], row_of_number, hit);
        if (found != (expected_index[n] >= 0) || (found && hit.rule_index != expected_index[n]))
          fail($sformatf("ten rules: key %0d through the %s layout gives %0d, table gives %0d", n,
                         tb_method_name(layouts[m].method), found ? hit.rule_index : -1, expected_index[n]));
      end
    end

    // Equal priorities fall to the lower index, here rules 5 and 6.
    if (!tb_rule_better(rules[4], rules[5]) || tb_rule_better(rules[5], rules[4]))
      fail("ten rules: rule 5 does not come before rule 6 at equal priority");

    // With a low threshold the wide rules move to the spill list.
    begin
      tb_layout layout;
      layout = run_build("ten rules spill", rules, 10, TbMethodGain, BucketRows, 4, 1'b1);
      if (layout.spill.size() == 0) fail("ten rules spill: threshold 4 spilled nothing");
    end
  endfunction

  // REFUSALS
  // The builder must refuse what the engine cannot hold.
  function automatic void check_refusals();
    tb_rule_t rules[$];
    tb_layout layout;
    int saved_keys;
    saved_keys = tb_check_random_keys;
    tb_check_random_keys = 50;
    tb_build_raise_errors = 1'b0;

    // more wide rules than spill entries
    tb_gen_acl(200, seed + 11, rules);
    for (int i = 0; i <= SpillEntries; i++) begin
      rules[i].src_len = 0;
      rules[i].dst_len = 0;
    end
    layout = tb_build(rules, 10, TbMethodGain, 0, 0, BucketRows, SpillEntries, 16);
    if (!layout.failed) fail("refusals: 65 fully wild rules did not overflow the spill");

    // more rules than rows
    tb_gen_acl(2000, seed + 12, rules);
    layout = tb_build(rules, 12, TbMethodReplicaGain, 0, 0, 64, SpillEntries, 16);
    if (!layout.failed) fail("refusals: 2000 rules fitted into 64 rows");

    // one key value for every rule, more than a chain and the spill hold
    tb_gen_acl(200, seed + 13, rules);
    foreach (rules[i]) begin
      rules[i].dst_addr = 128'h1;
      rules[i].dst_len = TbAddrWidth;
      rules[i].src_addr = 128'h2;
      rules[i].src_len = TbAddrWidth;
    end
    layout = tb_build(rules, 10, TbMethodMsb, 0, 0, BucketRows, SpillEntries, 16);
    if (!layout.failed) fail("refusals: 200 rules on one key value did not fail");

    // a repeated rule index
    tb_gen_acl(100, seed + 14, rules);
    rules[7].rule_index = rules[3].rule_index;
    layout = tb_build(rules, 10, TbMethodMsb, 0, 0, BucketRows, SpillEntries, 16);
    if (!layout.failed) fail("refusals: a repeated rule index was accepted");

    tb_check_random_keys = saved_keys;
    tb_build_raise_errors = 1'b1;
  endfunction

  // PLACEMENT
  // A layout placed at an offset in the index and the bucket rows, as for a second tenant, and an empty set.
  function automatic void check_placement();
    tb_rule_t rules[$];
    tb_layout layout;
    int first_row;
    first_row = 1000;
    tb_gen_acl(1024, seed + 21, rules);
    layout = run_build("placed 1K", rules, 11, TbMethodReplicaGain, 600, 16, 1'b1, 2048, first_row);
    if (layout.base != 2048 || layout.index_valid.size() != 2048)
      fail($sformatf("placed 1K: base %0d with %0d entries", layout.base, layout.index_valid.size()));
    foreach (layout.row_number[k]) begin
      if (layout.row_number[k] != first_row + k) begin
        fail($sformatf("placed 1K: row %0d written at %0d", k, layout.row_number[k]));
        break;
      end
    end
    foreach (layout.index_valid[v]) begin
      if (layout.index_valid[v] && (layout.index_pointer[v] < first_row ||
                                    layout.index_pointer[v] + layout.index_length[v] > first_row + layout.rows_used)) begin
        fail($sformatf("placed 1K: entry %0d points at rows %0d to %0d", v, layout.index_pointer[v],
                       layout.index_pointer[v] + layout.index_length[v] - 1));
        break;
      end
    end

    rules.delete();
    layout = run_build("empty set", rules, 10, TbMethodGain, BucketRows, 16, 1'b1);
    if (layout.rows_used != 0 || layout.spill.size() != 0) fail("empty set: rows or spill used");
    foreach (layout.index_valid[v]) if (layout.index_valid[v]) fail($sformatf("empty set: entry %0d valid", v));
  endfunction

  // GENERATED SETS

  // Indices unique and in range, priorities in range with some ties, ranges ordered, and the address
  // shape of the style.
  function automatic void check_set(string name, string style, int count, tb_rule_t rules[$]);
    bit seen_index[int];
    int seen_priority[int];
    int ties;
    int long_dst;
    int wild_src;
    int wild_proto;
    int exact_dport;
    ties = 0;
    long_dst = 0;
    wild_src = 0;
    wild_proto = 0;
    exact_dport = 0;
    if (rules.size() != count) fail($sformatf("%s: generator gave %0d rules", name, rules.size()));
    foreach (rules[i]) begin
      if (seen_index.exists(rules[i].rule_index)) fail($sformatf("%s: index %0d repeated", name, rules[i].rule_index));
      seen_index[rules[i].rule_index] = 1'b1;
      if (rules[i].rule_index < 0 || rules[i].rule_index >= TbRuleIndexLimit ||
          rules[i].rule_priority < 0 || rules[i].rule_priority >= TbPriorityLimit ||
          rules[i].src_port_lo > rules[i].src_port_hi || rules[i].dst_port_lo > rules[i].dst_port_hi ||
          rules[i].src_port_hi > 65535 || rules[i].dst_port_hi > 65535 || rules[i].proto > 255 ||
          rules[i].src_len < 0 || rules[i].src_len > TbAddrWidth || rules[i].dst_len < 0 ||
          rules[i].dst_len > TbAddrWidth)
        fail($sformatf("%s: rule out of range: %s", name, tb_rule_string(rules[i])));
      if (seen_priority.exists(rules[i].rule_priority)) ties++;
      seen_priority[rules[i].rule_priority] = 1;
      if (rules[i].dst_len >= TbAddrWidth * 3 / 4) long_dst++;
      if (rules[i].src_len == 0) wild_src++;
      if (rules[i].proto_any) wild_proto++;
      if (rules[i].dst_port_lo == rules[i].dst_port_hi) exact_dport++;
    end
    $display("%s: set has %0d%% long destinations, %0d%% wild sources, %0d%% wild protocols, %0d%% exact destination ports, %0d priority ties",
             name, 100 * long_dst / count, 100 * wild_src / count, 100 * wild_proto / count,
             100 * exact_dport / count, ties);
    if (ties == 0) fail($sformatf("%s: no priority ties", name));
    if (style == "acl" && (long_dst < count / 2 || wild_src > count / 4 || wild_proto > count / 10))
      fail($sformatf("%s: not ACL-shaped", name));
    if (style == "firewall" && (wild_src < count / 3 || wild_proto < count / 4 || exact_dport < count / 2))
      fail($sformatf("%s: not firewall-shaped", name));
  endfunction

  // Which builds must fit. Firewall-style sets replicate more than ACL-style ones, and MSB keys split
  // clustered prefixes badly, so those builds are printed as capacity studies past the smallest size.
  // The equation 5 key takes half its bits from the source, where wildcard sources replicate past the
  // threshold, so those builds are capacity studies at every size.
  function automatic bit required(string style, int size_number, int method);
    if (method == TbMethodGain) return 1'b0;
`ifdef PAC_V6
    if (style == "acl") return method == TbMethodReplicaGain || size_number == 0;
    return method == TbMethodReplicaGain && size_number == 0;
`else
    if (style == "acl") return 1'b1;
    return size_number == 0 || (method == TbMethodReplicaGain && size_number == 1);
`endif
  endfunction

  function automatic void check_generated(string style, int size_number, int count, int width, int row_limit,
                                          int threshold);
    tb_rule_t rules[$];
    string name;
    if (style == "acl") tb_gen_acl(count, seed + count, rules);
    else tb_gen_firewall(count, seed + count, rules);
    name = $sformatf("%s %0dK", style, count / 1024);
    check_set(name, style, count, rules);
    void'(run_build({name, " msb"}, rules, width, TbMethodMsb, row_limit, threshold,
                    required(style, size_number, TbMethodMsb)));
    void'(run_build({name, " gain"}, rules, width, TbMethodGain, row_limit, threshold,
                    required(style, size_number, TbMethodGain)));
    void'(run_build({name, " replica gain"}, rules, width, TbMethodReplicaGain, row_limit, threshold,
                    required(style, size_number, TbMethodReplicaGain)));

    // Equation 5 again with no replication threshold and an unbounded spill, to show the chains its key
    // gives. The spill is searched by every self-check key, so fewer keys are used.
    begin
      int saved_keys;
      bit saved_every;
      saved_keys = tb_check_random_keys;
      saved_every = tb_check_every_rule;
      tb_check_random_keys = 500;
      tb_check_every_rule = 1'b0;
      void'(run_build({name, " gain, limits lifted"}, rules, width, TbMethodGain, row_limit, 1 << width, 1'b0, 0, 0,
                      count));
      tb_check_random_keys = saved_keys;
      tb_check_every_rule = saved_every;
    end
  endfunction

  initial begin
    int sizes[3];
    int widths[3];
    int limits[3];
    int threshold;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_check_seed = seed;
    if (!$value$plusargs("threshold=%d", threshold)) threshold = 16;
    $display("tb_builder: seed %0d, %0d slots per row, address width %0d", seed, TbSlots, TbAddrWidth);

    check_pack();
    check_match();
    check_parse();
    check_ten_rules();
    check_refusals();
    check_placement();

    // One tenant cannot hold the largest set in BucketRows rows (its slots alone fill them), so that
    // set is sized against twice as many rows.
`ifdef PAC_V6
    sizes = '{1024, 8192, 16384};
    widths = '{11, 13, 14};
`else
    sizes = '{1024, 8192, 32768};
    widths = '{10, 12, 14};
`endif
    limits = '{BucketRows, BucketRows, 2 * BucketRows};
    foreach (sizes[n]) begin
      check_generated("acl", n, sizes[n], widths[n], limits[n], threshold);
      check_generated("firewall", n, sizes[n], widths[n], limits[n], threshold);
    end

    $display("summary: %s", summary_line("build", "width", "spill", "replicas", "sub-table", "chain", "mean", "rows",
                                         "fill", "left", "result"));
    foreach (summary[i]) $display("summary: %s", summary[i]);

    if (errors == 0) $display("TEST PASSED tb_builder");
    else $fatal(1, "TEST FAILED tb_builder: %0d errors", errors);
    $finish;
  end

endmodule
