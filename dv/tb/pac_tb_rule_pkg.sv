package pac_tb_rule_pkg;

  // VARIANT
`ifdef PAC_V6
  localparam int TbAddrWidth = 128;
  localparam int TbSlots = 4;
  localparam int TbRuleWidth = 384;
  localparam int TbRuleIndexLimit = 16384;
`else
  localparam int TbAddrWidth = 32;
  localparam int TbSlots = 8;
  localparam int TbRuleWidth = 192;
  localparam int TbRuleIndexLimit = 32768;
`endif
  localparam int TbPriorityLimit = 4096;
  localparam int TbMaxChain = 4;

  typedef struct {
    logic [127:0] src_addr;
    int           src_len;
    logic [127:0] dst_addr;
    int           dst_len;
    int           src_port_lo;
    int           src_port_hi;
    int           dst_port_lo;
    int           dst_port_hi;
    int           proto;
    bit           proto_any;
    int           rule_priority;
    int           rule_index;
    int           action;
  } tb_rule_t;

  typedef struct {
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    int           src_port;
    int           dst_port;
    int           proto;
  } tb_key_t;

  // RANDOM NUMBERS

  // Generators use their own splitmix64 stream so that one seed gives the same rule set and keys in
  // every simulator, and so that they leave the caller's $urandom state untouched.
  function automatic longint unsigned tb_next_random(ref longint unsigned state);
    longint unsigned mixed;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic longint unsigned tb_seed_state(int seed, int stream);
    longint unsigned state;
    state = {32'(seed), 32'(stream)} ^ 64'h5DEE_CE66_D1CE_4E5B;
    void'(tb_next_random(state));
    return state;
  endfunction

  // inclusive range
  function automatic int tb_random_range(ref longint unsigned state, input int low, input int high);
    longint unsigned span;
    if (high <= low) return low;
    span = longint'(high) - longint'(low) + 1;
    return low + int'(tb_next_random(state) % span);
  endfunction

  // true with the given chance in percent
  function automatic bit tb_random_chance(ref longint unsigned state, input int percent);
    return tb_random_range(state, 0, 99) < percent;
  endfunction

  function automatic logic [127:0] tb_random_address(ref longint unsigned state);
    logic [127:0] value;
    value[127:64] = tb_next_random(state);
    value[63:0] = tb_next_random(state);
    return value & tb_address_mask();
  endfunction

  // ADDRESS HELPERS

  function automatic logic [127:0] tb_address_mask();
    logic [127:0] mask;
    mask = '0;
    for (int b = 0; b < TbAddrWidth; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  // bits of the address that a prefix of this length fixes
  function automatic logic [127:0] tb_prefix_mask(int len);
    if (len <= 0) return '0;
    if (len >= TbAddrWidth) return tb_address_mask();
    return (tb_address_mask() << (TbAddrWidth - len)) & tb_address_mask();
  endfunction

  function automatic bit tb_prefix_matches(logic [127:0] rule_addr, int len, logic [127:0] key_addr);
    logic [127:0] mask;
    mask = tb_prefix_mask(len);
    return ((rule_addr ^ key_addr) & mask) == '0;
  endfunction

  // bit p of {src_addr, dst_addr}: 0 or 1 when the rule fixes it, -1 when it is a wildcard
  function automatic int tb_rule_select_bit(tb_rule_t r, int position);
    int bit_number;
    int len;
    logic [127:0] addr;
    if (position < TbAddrWidth) begin
      bit_number = position;
      len = r.dst_len;
      addr = r.dst_addr;
    end else begin
      bit_number = position - TbAddrWidth;
      len = r.src_len;
      addr = r.src_addr;
    end
    if (len < TbAddrWidth && bit_number < TbAddrWidth - len) return -1;
    return addr[bit_number] ? 1 : 0;
  endfunction

  function automatic bit tb_key_select_bit(tb_key_t k, int position);
    if (position < TbAddrWidth) return k.dst_addr[position];
    return k.src_addr[position-TbAddrWidth];
  endfunction

  // MATCH AND ORDER

  function automatic bit tb_rule_matches(tb_rule_t r, tb_key_t k);
    if (!tb_prefix_matches(r.src_addr, r.src_len, k.src_addr)) return 1'b0;
    if (!tb_prefix_matches(r.dst_addr, r.dst_len, k.dst_addr)) return 1'b0;
    if (k.src_port < r.src_port_lo || k.src_port > r.src_port_hi) return 1'b0;
    if (k.dst_port < r.dst_port_lo || k.dst_port > r.dst_port_hi) return 1'b0;
    if (!r.proto_any && r.proto != k.proto) return 1'b0;
    return 1'b1;
  endfunction

  // a comes before b in the total order
  function automatic bit tb_rule_better(tb_rule_t a, tb_rule_t b);
    if (a.rule_priority != b.rule_priority) return a.rule_priority > b.rule_priority;
    return a.rule_index < b.rule_index;
  endfunction

  // Merge sort, stable, so rules with the same priority and index keep their input order.
  function automatic void tb_sort_rules(ref tb_rule_t rules[$]);
    tb_rule_t source[$];
    tb_rule_t target[$];
    int count;
    count = rules.size();
    if (count < 2) return;
    source = rules;
    target = rules;
    for (int run = 1; run < count; run = run * 2) begin
      for (int left = 0; left < count; left = left + 2 * run) begin
        int middle;
        int right;
        int i;
        int j;
        int out;
        middle = (left + run < count) ? left + run : count;
        right = (left + 2 * run < count) ? left + 2 * run : count;
        i = left;
        j = middle;
        out = left;
        while (i < middle || j < right) begin
          if (j >= right || (i < middle && !tb_rule_better(source[j], source[i]))) begin
            target[out] = source[i];
            i++;
          end else begin
            target[out] = source[j];
            j++;
          end
          out++;
        end
      end
      source = target;
    end
    rules = source;
  endfunction

  // best matching rule by linear search, -1 when none matches
  function automatic int tb_linear_search(const ref tb_rule_t rules[$], input tb_key_t k);
    int best;
    best = -1;
    foreach (rules[i]) begin
      if (tb_rule_matches(rules[i], k)) begin
        if (best < 0 || tb_rule_better(rules[i], rules[best])) best = i;
      end
    end
    return best;
  endfunction

  // BIT IMAGE

  function automatic logic [383:0] tb_rule_pack(tb_rule_t r, int tenant, bit valid);
    logic [383:0] image;
    image = '0;
`ifdef PAC_V6
    image[7:0] = 8'(r.action);
    image[21:8] = 14'(r.rule_index);
    image[33:22] = 12'(r.rule_priority);
    image[37:34] = 4'(tenant);
    image[38] = valid;
    image[39] = r.proto_any;
    image[47:40] = 8'(r.proto);
    image[63:48] = 16'(r.dst_port_hi);
    image[79:64] = 16'(r.dst_port_lo);
    image[95:80] = 16'(r.src_port_hi);
    image[111:96] = 16'(r.src_port_lo);
    image[119:112] = 8'(r.dst_len);
    image[247:120] = r.dst_addr;
    image[255:248] = 8'(r.src_len);
    image[383:256] = r.src_addr;
`else
    image[7:0] = 8'(r.action);
    image[22:8] = 15'(r.rule_index);
    image[34:23] = 12'(r.rule_priority);
    image[38:35] = 4'(tenant);
    image[39] = valid;
    image[40] = r.proto_any;
    image[48:41] = 8'(r.proto);
    image[64:49] = 16'(r.dst_port_hi);
    image[80:65] = 16'(r.dst_port_lo);
    image[96:81] = 16'(r.src_port_hi);
    image[112:97] = 16'(r.src_port_lo);
    image[118:113] = 6'(r.dst_len);
    image[150:119] = r.dst_addr[31:0];
    image[156:151] = 6'(r.src_len);
    image[188:157] = r.src_addr[31:0];
`endif
    return image;
  endfunction

  function automatic string tb_rule_string(tb_rule_t r);
    string text;
    $sformat(text, "index %0d priority %0d src %h/%0d dst %h/%0d sport %0d-%0d dport %0d-%0d proto %s action %0d",
             r.rule_index, r.rule_priority, r.src_addr & tb_address_mask(), r.src_len,
             r.dst_addr & tb_address_mask(), r.dst_len, r.src_port_lo, r.src_port_hi, r.dst_port_lo,
             r.dst_port_hi, r.proto_any ? "*" : $sformatf("%0d", r.proto), r.action);
    return text;
  endfunction

  // GENERATORS

  // Priorities are drawn from a shuffled 0..4095 so that small sets have distinct values, and about one
  // rule in ten copies an earlier priority to give ties that the rule index breaks.
  function automatic void tb_assign_order(ref longint unsigned state, ref tb_rule_t rules[$]);
    int pool[$];
    int index_pool[$];
    if (rules.size() > TbRuleIndexLimit) begin
      $error("tb_assign_order: %0d rules, indices only go to %0d", rules.size(), TbRuleIndexLimit - 1);
      rules = rules[0:TbRuleIndexLimit-1];
    end
    for (int p = 0; p < TbPriorityLimit; p++) pool.push_back(p);
    for (int p = TbPriorityLimit - 1; p > 0; p--) begin
      int other;
      int value;
      other = tb_random_range(state, 0, p);
      value = pool[p];
      pool[p] = pool[other];
      pool[other] = value;
    end
    for (int i = 0; i < TbRuleIndexLimit; i++) index_pool.push_back(i);
    for (int i = TbRuleIndexLimit - 1; i > 0; i--) begin
      int other;
      int value;
      other = tb_random_range(state, 0, i);
      value = index_pool[i];
      index_pool[i] = index_pool[other];
      index_pool[other] = value;
    end
    foreach (rules[i]) begin
      if (i > 0 && tb_random_chance(state, 10)) rules[i].rule_priority = rules[tb_random_range(state, 0, i - 1)].rule_priority;
      else rules[i].rule_priority = pool[i % TbPriorityLimit];
      rules[i].rule_index = index_pool[i];
      rules[i].action = tb_random_range(state, 0, 255);
    end
  endfunction

  // Bits below the prefix are filled with noise in one rule of eight, because a match must ignore them.
  function automatic logic [127:0] tb_place_prefix(ref longint unsigned state, input logic [127:0] base,
                                                   input int len);
    logic [127:0] mask;
    logic [127:0] value;
    mask = tb_prefix_mask(len);
    value = tb_random_address(state);
    value = (base & mask) | (value & ~mask & tb_address_mask());
    if (!tb_random_chance(state, 12)) value = base & mask;
    return value;
  endfunction

  // bits of a site prefix given on a 32-bit scale
  function automatic logic [127:0] tb_site_mask(int len32);
    return tb_prefix_mask(len32 * TbAddrWidth / 32);
  endfunction

  // a site address with everything below its prefix drawn afresh
  function automatic logic [127:0] tb_site_address(ref longint unsigned state, const ref logic [127:0] sites[$],
                                                   input int len32);
    logic [127:0] site;
    logic [127:0] noise;
    site = sites[tb_random_range(state, 0, sites.size() - 1)];
    noise = tb_random_address(state);
    return (site & tb_site_mask(len32)) | (noise & ~tb_site_mask(len32));
  endfunction

  // prefix length on a 32-bit scale, widened for V6
  function automatic int tb_scale_len(ref longint unsigned state, input int len32);
    if (TbAddrWidth == 32 || len32 == 0) return len32;
    if (len32 >= 32) return TbAddrWidth;
    return len32 * (TbAddrWidth / 32) - tb_random_range(state, 0, TbAddrWidth / 32 - 1);
  endfunction

  function automatic void tb_random_ports(ref longint unsigned state, input int specific, input int small_range,
                                          output int low, output int high);
    int pick;
    int well_known[12] = '{80, 443, 22, 53, 25, 123, 161, 179, 389, 445, 3306, 8080};
    pick = tb_random_range(state, 0, 99);
    if (pick < specific) begin
      if (tb_random_chance(state, 50)) low = well_known[tb_random_range(state, 0, 11)];
      else low = tb_random_range(state, 1, 65535);
      high = low;
    end else if (pick < specific + small_range) begin
      low = tb_random_range(state, 1, 65000);
      high = low + tb_random_range(state, 1, 500);
      if (high > 65535) high = 65535;
    end else if (tb_random_chance(state, 80)) begin
      low = 0;
      high = 65535;
    end else begin
      low = 1024;
      high = 65535;
    end
  endfunction

  function automatic void tb_random_protocol(ref longint unsigned state, input int any_percent,
                                             output int proto, output bit proto_any);
    int pick;
    proto_any = tb_random_chance(state, any_percent);
    pick = tb_random_range(state, 0, 99);
    if (pick < 70) proto = 6;
    else if (pick < 92) proto = 17;
    else if (pick < 97) proto = 1;
    else proto = tb_random_range(state, 0, 255);
    if (proto_any) proto = 0;
  endfunction

  // ACL-style: addresses mostly /24 to /32 taken from a pool of site networks, specific destination
  // ports or small ranges, a specific protocol.
  function automatic void tb_gen_acl(int count, int seed, ref tb_rule_t rules[$]);
    longint unsigned state;
    logic [127:0] sites[$];
    int site_count;
    state = tb_seed_state(seed, 1);
    rules.delete();
    site_count = count / 16 + 4;
    for (int s = 0; s < site_count; s++) sites.push_back(tb_random_address(state));
    for (int i = 0; i < count; i++) begin
      tb_rule_t r;
      int len;
      int pick;
      logic [127:0] base;

      // destination
      pick = tb_random_range(state, 0, 99);
      if (pick < 45) len = 32;
      else if (pick < 90) len = tb_random_range(state, 24, 31);
      else len = tb_random_range(state, 16, 23);
      len = tb_scale_len(state, len);
      base = tb_site_address(state, sites, 16);
      r.dst_addr = tb_place_prefix(state, base, len);
      r.dst_len = len;

      // source
      pick = tb_random_range(state, 0, 99);
      if (pick < 30) len = 32;
      else if (pick < 65) len = tb_random_range(state, 24, 31);
      else if (pick < 88) len = tb_random_range(state, 8, 23);
      else len = 0;
      len = tb_scale_len(state, len);
      base = tb_site_address(state, sites, 12);
      r.src_addr = tb_place_prefix(state, base, len);
      r.src_len = len;

      // ports and protocol
      tb_random_ports(state, 10, 10, r.src_port_lo, r.src_port_hi);
      tb_random_ports(state, 65, 20, r.dst_port_lo, r.dst_port_hi);
      tb_random_protocol(state, 5, r.proto, r.proto_any);
      rules.push_back(r);
    end
    tb_assign_order(state, rules);
  endfunction

  // Firewall-style: the source mostly a wildcard or a short prefix, the destination a protected subnet
  // or server, specific destination ports, the protocol often a wildcard. Rules with a destination
  // shorter than /8 are held to one in 64 and at most 24, because only the spill can take them once
  // they replicate past the threshold.
  function automatic void tb_gen_firewall(int count, int seed, ref tb_rule_t rules[$]);
    longint unsigned state;
    logic [127:0] sites[$];
    int site_count;
    int wide_left;
    state = tb_seed_state(seed, 2);
    rules.delete();
    site_count = count / 32 + 4;
    wide_left = (count / 64 < 24) ? count / 64 : 24;
    for (int s = 0; s < site_count; s++) sites.push_back(tb_random_address(state));
    for (int i = 0; i < count; i++) begin
      tb_rule_t r;
      int pick;
      int src_len;
      int dst_len;
      logic [127:0] base;

      // source
      pick = tb_random_range(state, 0, 99);
      if (pick < 60) src_len = 0;
      else if (pick < 85) src_len = tb_random_range(state, 8, 16);
      else if (pick < 92) src_len = tb_random_range(state, 17, 31);
      else src_len = 32;

      // destination
      pick = tb_random_range(state, 0, 99);
      if (wide_left > 0 && tb_random_chance(state, 2)) begin
        dst_len = tb_random_range(state, 0, 7);
        wide_left--;
      end else if (pick < 15) dst_len = tb_random_range(state, 8, 15);
      else if (pick < 50) dst_len = tb_random_range(state, 16, 23);
      else if (pick < 75) dst_len = tb_random_range(state, 24, 31);
      else dst_len = 32;

      src_len = tb_scale_len(state, src_len);
      dst_len = tb_scale_len(state, dst_len);
      base = tb_site_address(state, sites, 12);
      r.dst_addr = tb_place_prefix(state, base, dst_len);
      r.dst_len = dst_len;
      base = tb_site_address(state, sites, 8);
      r.src_addr = tb_place_prefix(state, base, src_len);
      r.src_len = src_len;

      // ports and protocol
      tb_random_ports(state, 15, 10, r.src_port_lo, r.src_port_hi);
      tb_random_ports(state, 75, 12, r.dst_port_lo, r.dst_port_hi);
      tb_random_protocol(state, 45, r.proto, r.proto_any);
      rules.push_back(r);
    end
    tb_assign_order(state, rules);
  endfunction

  // KEYS

  function automatic tb_key_t tb_key_for_rule(tb_rule_t r, int seed);
    longint unsigned state;
    tb_key_t k;
    logic [127:0] mask;
    state = tb_seed_state(seed, 3) ^ 64'(r.rule_index);
    mask = tb_prefix_mask(r.src_len);
    k.src_addr = tb_random_address(state);
    k.src_addr = (r.src_addr & mask) | (k.src_addr & ~mask);
    mask = tb_prefix_mask(r.dst_len);
    k.dst_addr = tb_random_address(state);
    k.dst_addr = (r.dst_addr & mask) | (k.dst_addr & ~mask);

    // range ends are taken often
    k.src_port = tb_random_range(state, r.src_port_lo, r.src_port_hi);
    if (tb_random_chance(state, 30)) k.src_port = r.src_port_lo;
    k.dst_port = tb_random_range(state, r.dst_port_lo, r.dst_port_hi);
    if (tb_random_chance(state, 30)) k.dst_port = r.dst_port_hi;
    k.proto = r.proto;
    if (r.proto_any) k.proto = tb_random_range(state, 0, 255);
    return k;
  endfunction

  function automatic tb_key_t tb_random_key(int seed);
    longint unsigned state;
    tb_key_t k;
    state = tb_seed_state(seed, 4);
    k.src_addr = tb_random_address(state);
    k.dst_addr = tb_random_address(state);
    k.src_port = tb_random_range(state, 0, 65535);
    k.dst_port = tb_random_range(state, 0, 65535);
    k.proto = tb_random_range(state, 0, 255);
    return k;
  endfunction

  // RULE FILES

  function automatic bit tb_is_number(string text);
    if (text.len() == 0 || text.len() > 9) return 1'b0;
    for (int c = 0; c < text.len(); c++) if (text[c] < "0" || text[c] > "9") return 1'b0;
    return 1'b1;
  endfunction

  // pieces between separators; a space separator also splits on tabs and drops empty pieces
  function automatic void tb_split(string text, byte separator, ref string pieces[$]);
    string piece;
    pieces.delete();
    piece = "";
    for (int c = 0; c <= text.len(); c++) begin
      byte character;
      bit blank;
      character = (c < text.len()) ? text[c] : separator;
      blank = (separator == " ") && (character == "\t" || character == "\n" || character == 8'd13);
      if (character == separator || blank) begin
        if (piece.len() > 0 || separator != " ") pieces.push_back(piece);
        piece = "";
      end else begin
        piece = {piece, string'(character)};
      end
    end
  endfunction

  function automatic int tb_hex_digit(byte character);
    int code;
    code = int'(character);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "a" && code <= "f") return code - "a" + 10;
    if (code >= "A" && code <= "F") return code - "A" + 10;
    return -1;
  endfunction

  // One rule per line: index priority src dst sport dport proto action. An address is *, a bit prefix
  // such as 0110*, a dotted quad with /len, or 0x hex with /len. Prefixes are placed at the top of the
  // address, so a V4 file loads into V6 with the same lengths. Ports are *, N or N-M. # starts a comment.
  function automatic bit tb_parse_address(string text, output logic [127:0] addr, output int len);
    string parts[$];
    string octets[$];
    addr = '0;
    len = 0;
    if (text == "*") return 1'b1;
    if (text.len() > 1 && text[text.len()-1] == "*") begin
      len = text.len() - 1;
      if (len > TbAddrWidth) return 1'b0;
      for (int b = 0; b < len; b++) begin
        if (text[b] == "1") addr[TbAddrWidth-1-b] = 1'b1;
        else if (text[b] != "0") return 1'b0;
      end
      return 1'b1;
    end
    tb_split(text, "/", parts);
    if (parts.size() != 2 || !tb_is_number(parts[1])) return 1'b0;
    len = parts[1].atoi();
    if (parts[0].len() > 2 && parts[0].substr(0, 1) == "0x") begin
      int digits;
      digits = parts[0].len() - 2;
      if (4 * digits > TbAddrWidth) return 1'b0;
      for (int c = 2; c < parts[0].len(); c++) begin
        int value;
        value = tb_hex_digit(parts[0][c]);
        if (value < 0) return 1'b0;
        addr = (addr << 4) | 128'(value);
      end
      addr = addr << (TbAddrWidth - 4 * digits);
    end else begin
      tb_split(parts[0], ".", octets);
      if (octets.size() != 4) return 1'b0;
      foreach (octets[o]) begin
        if (!tb_is_number(octets[o]) || octets[o].atoi() > 255) return 1'b0;
        addr = (addr << 8) | 128'(octets[o].atoi());
      end
      addr = addr << (TbAddrWidth - 32);
    end
    addr = addr & tb_address_mask();
    return len <= TbAddrWidth;
  endfunction

  function automatic bit tb_parse_range(string text, input int limit, output int low, output int high);
    string parts[$];
    low = 0;
    high = limit;
    if (text == "*") return 1'b1;
    tb_split(text, "-", parts);
    if (parts.size() == 1) parts.push_back(parts[0]);
    if (parts.size() != 2 || !tb_is_number(parts[0]) || !tb_is_number(parts[1])) return 1'b0;
    low = parts[0].atoi();
    high = parts[1].atoi();
    return low <= high && high <= limit;
  endfunction

  function automatic void tb_load_rules(string path, ref tb_rule_t rules[$]);
    int file;
    int line_number;
    string line;
    rules.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("tb_load_rules: cannot open %s", path);
      return;
    end
    line_number = 0;
    while ($fgets(line, file) != 0) begin
      string field[$];
      int proto_low;
      int proto_high;
      tb_rule_t r;
      bit ok;
      line_number++;
      for (int c = 0; c < line.len(); c++) begin
        if (line[c] == "#") begin
          line = (c == 0) ? "" : line.substr(0, c - 1);
          break;
        end
      end
      tb_split(line, " ", field);
      if (field.size() == 0) continue;
      if (field.size() != 8) begin
        $error("tb_load_rules: %s line %0d has %0d fields, 8 expected", path, line_number, field.size());
        continue;
      end
      r = '{default: 0};
      ok = tb_is_number(field[0]) && tb_is_number(field[1]) && tb_is_number(field[7]);
      r.rule_index = field[0].atoi();
      r.rule_priority = field[1].atoi();
      r.action = field[7].atoi();
      ok &= tb_parse_address(field[2], r.src_addr, r.src_len);
      ok &= tb_parse_address(field[3], r.dst_addr, r.dst_len);
      ok &= tb_parse_range(field[4], 65535, r.src_port_lo, r.src_port_hi);
      ok &= tb_parse_range(field[5], 65535, r.dst_port_lo, r.dst_port_hi);
      ok &= tb_parse_range(field[6], 255, proto_low, proto_high);
      r.proto_any = (field[6] == "*");
      r.proto = r.proto_any ? 0 : proto_low;
      ok &= r.proto_any || proto_low == proto_high;
      ok &= r.rule_index < TbRuleIndexLimit && r.rule_priority < TbPriorityLimit && r.action < 256;
      if (!ok) $error("tb_load_rules: %s line %0d does not parse: %s", path, line_number, line);
      else rules.push_back(r);
    end
    $fclose(file);
  endfunction

endpackage
