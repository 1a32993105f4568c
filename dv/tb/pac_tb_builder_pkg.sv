package pac_tb_builder_pkg;
  import pac_tb_rule_pkg::*;

  // key selection modes
  localparam int TbMethodMsb = 0;
  localparam int TbMethodGain = 1;          // equation 5 as published
  localparam int TbMethodReplicaGain = 2;   // equation 5 on replica counts, chosen bit by bit
  localparam int TbSelectSpace = 2 * TbAddrWidth;
  localparam int TbChainSlots = TbMaxChain * TbSlots;
  localparam int TbPackWindow = 16;         // recent rows searched when packing

  // Self-check effort, which a testbench can lower for very large sets
  int tb_check_random_keys = 2000;
  bit tb_check_every_rule = 1'b1;
  int tb_check_seed = 1;

  // Cleared by tests that expect a build to be refused, so the refusal is printed instead of raised
  bit tb_build_raise_errors = 1'b1;

  class tb_layout;
    int width;
    int base;
    int position[16];
    int index_pointer[$];
    int index_length[$];
    bit index_valid[$];
    int row_number[$];
    tb_rule_t row_slot[$];
    bit row_slot_valid[$];
    tb_rule_t spill[$];
    int largest_chain;
    real mean_chain;
    int rows_used;
    real fill;
    int rows_left;
    int replicas;

    // further results
    int method;
    int rule_count;
    int subtables;                          // non-empty index entries
    int largest_subtable;                   // rules, before overflow goes to the spill
    int chains;                             // distinct chains after sharing
    int shared_rows;                        // rows that serve more than one chain
    int slots_used;
    int reserve_rows;
    real mean_passes;                       // bound over index entries, one pass for an empty one
    int check_keys;
    int check_errors;
    bit failed;
    string failure;
  endclass

  // Rows kept free for shadow writes: a four-row chain at least, and 1/32 of the row budget.
  function automatic int tb_reserve_rows(int row_limit);
    int reserve;
    reserve = row_limit / 32;
    return (reserve < TbMaxChain) ? TbMaxChain : reserve;
  endfunction

  function automatic void tb_fail(tb_layout layout, string text);
    layout.failed = 1'b1;
    if (layout.failure == "") layout.failure = text;
    if (tb_build_raise_errors) $error("tb_build: %s", text);
    else $display("tb_build: refused as expected: %s", text);
  endfunction

  function automatic int tb_popcount(int value);
    int count;
    count = 0;
    for (int b = 0; b < 32; b++) count += value[b];
    return count;
  endfunction

  // 0, 1 or 2 (wildcard) for every rule and select position. A static array, because dynamic ones index
  // slowly in some simulators.
  byte unsigned tb_bit_state[TbRuleIndexLimit*TbSelectSpace];

  function automatic void tb_bit_states(const ref tb_rule_t rules[$]);
    for (int i = 0; i < rules.size() && i < TbRuleIndexLimit; i++) begin
      for (int p = 0; p < TbSelectSpace; p++) begin
        int state;
        state = tb_rule_select_bit(rules[i], p);
        tb_bit_state[i*TbSelectSpace+p] = (state < 0) ? 8'd2 : 8'(state);
      end
    end
  endfunction

  // KEY SELECTION, MSB

  // The split between destination and source MSBs is the one the rest of the builder copes with best:
  // fewest rules forced to spill, then fewest rows before sharing, then the most even split.
  function automatic void tb_select_msb(const ref tb_rule_t rules[$], input int width, input int threshold,
                                        output int selected[16]);
    int best_split;
    int best_cost[3];
    int entries;
    int counts[];
    entries = 1 << width;
    best_split = -1;
    for (int split = 0; split <= width; split++) begin
      int cost[3];
      int position_list[16];
      for (int i = 0; i < width; i++) begin
        if (i < split) position_list[i] = TbAddrWidth - 1 - i;
        else position_list[i] = TbSelectSpace - 1 - (i - split);
      end
      counts = new[entries];
      cost[0] = 0;
      cost[1] = 0;
      cost[2] = (2 * split > width) ? 2 * split - width : width - 2 * split;
      foreach (rules[r]) begin
        int fixed_mask;
        int fixed_value;
        int wild_mask;
        int sub;
        fixed_mask = 0;
        fixed_value = 0;
        for (int b = 0; b < width; b++) begin
          int state;
          state = tb_rule_select_bit(rules[r], position_list[b]);
          if (state >= 0) begin
            fixed_mask |= 1 << b;
            if (state == 1) fixed_value |= 1 << b;
          end
        end
        wild_mask = ~fixed_mask & (entries - 1);
        if ((1 << tb_popcount(wild_mask)) > threshold) begin
          cost[0]++;
          continue;
        end
        sub = wild_mask;
        forever begin
          counts[fixed_value|sub]++;
          if (sub == 0) break;
          sub = (sub - 1) & wild_mask;
        end
      end
      for (int v = 0; v < entries; v++) begin
        if (counts[v] > TbChainSlots) cost[0] += counts[v] - TbChainSlots;
        cost[1] += (counts[v] + TbSlots - 1) / TbSlots;
      end
      if (best_split < 0 || cost[0] < best_cost[0] ||
          (cost[0] == best_cost[0] && (cost[1] < best_cost[1] ||
                                       (cost[1] == best_cost[1] && cost[2] < best_cost[2])))) begin
        best_split = split;
        best_cost = cost;
      end
    end

    // interleave the two addresses, dst first, then continue past width with the next MSBs
    begin
      int dst_taken;
      int src_taken;
      dst_taken = 0;
      src_taken = 0;
      for (int i = 0; i < 16; i++) begin
        bit take_dst;
        if (i < width) take_dst = (dst_taken < best_split) && (i % 2 == 0 || src_taken >= width - best_split);
        else take_dst = (i % 2 == 0);
        if (take_dst) begin
          selected[i] = TbAddrWidth - 1 - dst_taken;
          dst_taken++;
        end else begin
          selected[i] = TbSelectSpace - 1 - src_taken;
          src_taken++;
        end
      end
    end
  endfunction

  // KEY SELECTION, INFORMATION GAIN

  function automatic real tb_xlog(real value);
    if (value <= 0.0) return 0.0;
    return value * $ln(value) / $ln(2.0);
  endfunction

  // Equation 5 for one bit, with the weights of N0, N1 and the wildcard term already summed. The
  // wildcard term counts on both sides and twice in the total.
  function automatic real tb_gain(real zeros, real ones, real wilds);
    real total;
    total = zeros + ones + 2.0 * wilds;
    if (total <= 0.0) return 0.0;
    return tb_xlog(total) / total - (tb_xlog(zeros + wilds) + tb_xlog(ones + wilds) + 2.0 * wilds) / total;
  endfunction

  // Gain of every candidate bit over the whole set. A rule weighs 2^m, m being its wildcard bits among
  // all candidate bits, and adds 2^(m-1) to the wildcard term of a bit it leaves open. The weights are
  // kept unscaled, which a real holds up to m = 256.
  function automatic void tb_gain_scores(const ref tb_rule_t rules[$], output real score[TbSelectSpace]);
    real zero[TbSelectSpace];
    real one[TbSelectSpace];
    real wild[TbSelectSpace];
    int count;
    count = rules.size();
    if (count > TbRuleIndexLimit) count = TbRuleIndexLimit;
    tb_bit_states(rules);
    foreach (zero[p]) begin
      zero[p] = 0.0;
      one[p] = 0.0;
      wild[p] = 0.0;
    end
    for (int i = 0; i < count; i++) begin
      int offset;
      int open_bits;
      real weight;
      offset = i * TbSelectSpace;
      open_bits = 0;
      /*verilator unroll_disable*/
      for (int p = 0; p < TbSelectSpace; p++) if (tb_bit_state[offset+p] == 8'd2) open_bits++;
      weight = 2.0 ** open_bits;
      /*verilator unroll_disable*/
      for (int p = 0; p < TbSelectSpace; p++) begin
        case (tb_bit_state[offset+p])
          8'd0: zero[p] += weight;
          8'd1: one[p] += weight;
          default: wild[p] += weight / 2.0;
        endcase
      end
    end
    /*verilator unroll_disable*/
    for (int p = 0; p < TbSelectSpace; p++) score[p] = tb_gain(zero[p], one[p], wild[p]);
  endfunction

  // Ranking of two positions by gain. The reference leaves ties open, so the more significant bit
  // goes first, as in the MSB key, and the destination before the source.
  function automatic bit tb_gain_ahead(const ref real score[TbSelectSpace], input int left, input int right);
    int left_bit;
    int right_bit;
    if (score[left] > score[right] + 1.0e-12) return 1'b1;
    if (score[right] > score[left] + 1.0e-12) return 1'b0;
    left_bit = left % TbAddrWidth;
    right_bit = right % TbAddrWidth;
    if (left_bit != right_bit) return left_bit > right_bit;
    return left < right;
  endfunction

  // The bits with the highest gain, computed once over the whole set, half of them from each address.
  // An odd width gives its last bit to the address whose next bit ranks higher. The key lists the
  // chosen bits by rank, and the positions past the width continue the ranking.
  function automatic void tb_select_gain(const ref tb_rule_t rules[$], input int width, output int selected[16]);
    real score[TbSelectSpace];
    int ranked[2][$];
    int taken[2];
    int chosen[$];
    bit used[TbSelectSpace];
    tb_gain_scores(rules, score);

    // rank each address on its own
    /*verilator unroll_disable*/
    for (int field = 0; field < 2; field++) begin
      /*verilator unroll_disable*/
      for (int b = 0; b < TbAddrWidth; b++) begin
        int p;
        int at;
        p = field * TbAddrWidth + b;
        at = 0;
        while (at < ranked[field].size() && tb_gain_ahead(score, ranked[field][at], p)) at++;
        ranked[field].insert(at, p);
      end
    end

    // half the width from each, the odd bit to the better next one
    taken[0] = width / 2;
    taken[1] = width / 2;
    if (width % 2 == 1) begin
      if (tb_gain_ahead(score, ranked[0][taken[0]], ranked[1][taken[1]])) taken[0]++;
      else taken[1]++;
    end
    foreach (used[p]) used[p] = 1'b0;
    /*verilator unroll_disable*/
    for (int field = 0; field < 2; field++) begin
      /*verilator unroll_disable*/
      for (int n = 0; n < taken[field]; n++) begin
        int at;
        at = 0;
        while (at < chosen.size() && tb_gain_ahead(score, chosen[at], ranked[field][n])) at++;
        chosen.insert(at, ranked[field][n]);
        used[ranked[field][n]] = 1'b1;
      end
    end

    // the rest of the select fields
    /*verilator unroll_disable*/
    for (int i = 0; i < 16; i++) begin
      if (i < width) begin
        selected[i] = chosen[i];
      end else begin
        int next;
        next = -1;
        /*verilator unroll_disable*/
        for (int p = 0; p < TbSelectSpace; p++) if (!used[p] && (next < 0 || tb_gain_ahead(score, p, next))) next = p;
        selected[i] = next;
        used[next] = 1'b1;
      end
    end
  endfunction

  // Greedy selection over the partition built so far. Every replica of a rule is one entry of its cell,
  // so a rule weighs as many times as it is replicated under the bits already chosen. A bit's gain is
  // equation 5 per cell on replica counts, weighted by cell size. Rules that pass the replication
  // threshold leave the statistics because they will be spilled, and a bit is only taken while at most
  // half the spill goes to such rules, because the gain alone would favour bits that push wide rules out
  // of the cells.
  function automatic void tb_select_replica_gain(const ref tb_rule_t rules[$], input int width,
                                                 input int threshold, input int spill_limit,
                                                 output int selected[16]);
    int replica_rule[$];
    int replica_cell[$];
    int copies[];
    bit used[TbSelectSpace];
    real score[TbSelectSpace];
    int count;
    int dropped;
    count = rules.size();
    dropped = 0;
    tb_bit_states(rules);
    copies = new[count];
    foreach (used[p]) used[p] = 1'b0;
    for (int i = 0; i < count; i++) begin
      replica_rule.push_back(i);
      replica_cell.push_back(0);
      copies[i] = 1;
    end

    for (int step = 0; step < width; step++) begin
      int cells;
      int cell_count[];
      int cell_start[];
      int order[];
      int total_zero[TbSelectSpace];
      int total_one[TbSelectSpace];
      int total_wild[TbSelectSpace];
      int pushed[TbSelectSpace];
      int best;
      int next_rule[$];
      int next_cell[$];

      // group replicas by cell
      cells = 1 << step;
      cell_count = new[cells];
      cell_start = new[cells + 1];
      order = new[replica_rule.size()];
      foreach (replica_cell[r]) cell_count[replica_cell[r]]++;
      cell_start[0] = 0;
      for (int c = 0; c < cells; c++) cell_start[c+1] = cell_start[c] + cell_count[c];
      for (int c = 0; c < cells; c++) cell_count[c] = cell_start[c];
      foreach (replica_cell[r]) begin
        order[cell_count[replica_cell[r]]] = r;
        cell_count[replica_cell[r]]++;
      end

      // gain of every unused bit
      foreach (score[p]) begin
        score[p] = 0.0;
        total_zero[p] = 0;
        total_one[p] = 0;
        total_wild[p] = 0;
      end
      for (int c = 0; c < cells; c++) begin
        int zero[TbSelectSpace];
        int one[TbSelectSpace];
        int wild[TbSelectSpace];
        int size;
        size = cell_start[c+1] - cell_start[c];
        if (size == 0) continue;
        foreach (zero[p]) begin
          zero[p] = 0;
          one[p] = 0;
          wild[p] = 0;
        end
        for (int o = cell_start[c]; o < cell_start[c+1]; o++) begin
          int offset;
          offset = replica_rule[order[o]] * TbSelectSpace;
          /*verilator unroll_disable*/
          for (int p = 0; p < TbSelectSpace; p++) begin
            case (tb_bit_state[offset+p])
              8'd0: zero[p]++;
              8'd1: one[p]++;
              default: wild[p]++;
            endcase
          end
        end
        /*verilator unroll_disable*/
        for (int p = 0; p < TbSelectSpace; p++) begin
          total_zero[p] += zero[p];
          total_one[p] += one[p];
          total_wild[p] += wild[p];
          if (size > 1 && !used[p]) score[p] += real'(size) * tb_gain(zero[p], one[p], wild[p]);
        end
      end

      // rules each bit would push past the threshold
      foreach (pushed[p]) pushed[p] = 0;
      for (int i = 0; i < count; i++) begin
        if (copies[i] > threshold || 2 * copies[i] <= threshold) continue;
        /*verilator unroll_disable*/
        for (int p = 0; p < TbSelectSpace; p++) if (tb_bit_state[i*TbSelectSpace+p] == 8'd2) pushed[p]++;
      end

      // The unconditional gain breaks ties, which matters once most cells hold one replica.
      best = -1;
      /*verilator unroll_disable*/
      for (int p = TbSelectSpace - 1; p >= 0; p--) begin
        bit allowed;
        bit best_allowed;
        if (used[p]) continue;
        score[p] = score[p] + 1.0e-6 * tb_gain(total_zero[p], total_one[p], total_wild[p]);
        allowed = (dropped + pushed[p] <= spill_limit / 2);
        best_allowed = (best >= 0) && (dropped + pushed[best] <= spill_limit / 2);
        if (best < 0 || (allowed && !best_allowed) ||
            (allowed && best_allowed && score[p] > score[best] + 1.0e-12) ||
            (!allowed && !best_allowed && (pushed[p] < pushed[best] ||
                                           (pushed[p] == pushed[best] && score[p] > score[best] + 1.0e-12))))
          best = p;
      end
      if (best < 0) best = 0;
      dropped += pushed[best];
      selected[step] = best;
      used[best] = 1'b1;

      // split the cells on the chosen bit
      for (int r = 0; r < replica_rule.size(); r++) begin
        int rule;
        rule = replica_rule[r];
        case (tb_bit_state[rule*TbSelectSpace+best])
          8'd0: begin
            next_rule.push_back(rule);
            next_cell.push_back(replica_cell[r]);
          end
          8'd1: begin
            next_rule.push_back(rule);
            next_cell.push_back(replica_cell[r] | (1 << step));
          end
          default: begin
            if (2 * copies[rule] <= threshold) begin
              next_rule.push_back(rule);
              next_cell.push_back(replica_cell[r]);
              next_rule.push_back(rule);
              next_cell.push_back(replica_cell[r] | (1 << step));
            end
          end
        endcase
      end
      foreach (copies[i]) if (tb_bit_state[i*TbSelectSpace+best] == 8'd2) copies[i] = 2 * copies[i];
      replica_rule = next_rule;
      replica_cell = next_cell;

      // positions past the index width follow the last scores
      if (step == width - 1) begin
        for (int extra = width; extra < 16; extra++) begin
          int next;
          next = -1;
          /*verilator unroll_disable*/
          for (int p = TbSelectSpace - 1; p >= 0; p--) begin
            if (!used[p] && (next < 0 || score[p] > score[next] + 1.0e-12)) next = p;
          end
          selected[extra] = next;
          used[next] = 1'b1;
        end
      end
    end
  endfunction

  // SUB-TABLES

  function automatic longint unsigned tb_list_hash(const ref int list[], input int first, input int size);
    longint unsigned state;
    longint unsigned hash;
    state = 64'(size);
    hash = 0;
    for (int i = first; i < first + size; i++) begin
      state = state ^ 64'(list[i]);
      hash = hash ^ tb_next_random(state);
    end
    return hash;
  endfunction

  // Sorted union of two rule-id lists, both in the total order (ascending ids).
  function automatic void tb_union(input int left[$], input int right[$], ref int merged[$]);
    int i;
    int j;
    merged.delete();
    i = 0;
    j = 0;
    while (i < left.size() || j < right.size()) begin
      if (j >= right.size() || (i < left.size() && left[i] < right[j])) begin
        merged.push_back(left[i]);
        i++;
      end else if (i >= left.size() || right[j] < left[i]) begin
        merged.push_back(right[j]);
        j++;
      end else begin
        merged.push_back(left[i]);
        i++;
        j++;
      end
    end
  endfunction

  // BUILDER

  // The body is a static method because Verilator inlines package functions at every call site.
  class tb_builder_core;
    static function tb_layout build(tb_rule_t rules[$], int width, int method, int base, int first_row,
                                    int row_limit, int spill_limit, int replication_threshold);
      tb_layout layout;
      tb_rule_t sorted[$];
      int count;
      int entries;
      int fixed_mask[];
      int fixed_value[];
      int wild_count[];
      bit spilled[];
      int table_count[];
      int table_start[];
      int table_rule[];
      int chain_first_row[];
      int chain_length[];
      int row_rules[$][$];
      int row_members[$];
      int window[$];
      int first_with_hash[longint unsigned];
      int replica_total;
      int placed_rules;
      int reserve;

      layout = new();
      layout.width = width;
      layout.base = base;
      layout.method = method;
      layout.failure = "";
      count = rules.size();
      layout.rule_count = count;
      sorted = rules;
      tb_sort_rules(sorted);
      if (width < 10 || width > 16) begin
        tb_fail(layout, $sformatf("index width %0d outside 10..16", width));
        return layout;
      end
      entries = 1 << width;
      reserve = tb_reserve_rows(row_limit);
      layout.reserve_rows = reserve;

      if (method != TbMethodMsb && method != TbMethodGain && method != TbMethodReplicaGain) begin
        tb_fail(layout, $sformatf("unknown key selection method %0d", method));
        return layout;
      end

      // fields the rule format cannot hold, and repeated indices, which make results ambiguous
      begin
        bit seen[int];
        foreach (sorted[i]) begin
          tb_rule_t r;
          r = sorted[i];
          if (seen.exists(r.rule_index)) tb_fail(layout, $sformatf("rule index %0d appears twice", r.rule_index));
          seen[r.rule_index] = 1'b1;
          if (r.rule_index < 0 || r.rule_index >= TbRuleIndexLimit || r.rule_priority < 0 ||
              r.rule_priority >= TbPriorityLimit || r.src_len < 0 || r.dst_len < 0 || r.src_port_lo < 0 ||
              r.src_port_hi > 65535 || r.dst_port_lo < 0 || r.dst_port_hi > 65535 || r.proto < 0 || r.proto > 255 ||
              r.action < 0 || r.action > 255)
            tb_fail(layout, $sformatf("rule outside the format: %s", tb_rule_string(r)));
          if (layout.failed) return layout;
        end
      end

      // KEY POSITIONS
      case (method)
        TbMethodMsb: tb_select_msb(sorted, width, replication_threshold, layout.position);
        TbMethodGain: tb_select_gain(sorted, width, layout.position);
        default: tb_select_replica_gain(sorted, width, replication_threshold, spill_limit, layout.position);
      endcase

      // FIXED BITS PER RULE
      fixed_mask = new[count];
      fixed_value = new[count];
      wild_count = new[count];
      spilled = new[count];
      for (int i = 0; i < count; i++) begin
        for (int b = 0; b < width; b++) begin
          int state;
          state = tb_rule_select_bit(sorted[i], layout.position[b]);
          if (state >= 0) begin
            fixed_mask[i] |= 1 << b;
            if (state == 1) fixed_value[i] |= 1 << b;
          end
        end
        wild_count[i] = width - tb_popcount(fixed_mask[i]);
      end

      // SPILL BY REPLICATION
      begin
        int wanted;
        wanted = 0;
        for (int i = 0; i < count; i++) begin
          if ((1 << wild_count[i]) > replication_threshold) begin
            wanted++;
            spilled[i] = 1'b1;
            layout.spill.push_back(sorted[i]);
          end
        end
        if (wanted > spill_limit) begin
          tb_fail(layout, $sformatf("%0d rules replicate past %0d, the spill takes %0d", wanted,
                                    replication_threshold, spill_limit));
          return layout;
        end
      end

      // SUB-TABLE SIZES AND OVERFLOW
      table_count = new[entries];
      for (int i = 0; i < count; i++) begin
        int wild_mask;
        int sub;
        if (spilled[i]) continue;
        wild_mask = ~fixed_mask[i] & (entries - 1);
        sub = wild_mask;
        forever begin
          table_count[fixed_value[i]|sub]++;
          if (sub == 0) break;
          sub = (sub - 1) & wild_mask;
        end
      end
      foreach (table_count[v]) if (table_count[v] > layout.largest_subtable) layout.largest_subtable = table_count[v];

      // Overflowing sub-tables give rules up to the spill, largest first. The victim is the rule found in
      // the most overflowing sub-tables, then the most replicated, then the last in the total order.
      forever begin
        int worst;
        int victim;
        int victim_hits;
        int wild_mask;
        int sub;
        worst = -1;
        for (int v = 0; v < entries; v++) begin
          if (table_count[v] > TbChainSlots && (worst < 0 || table_count[v] > table_count[worst])) worst = v;
        end
        if (worst < 0) break;
        if (layout.spill.size() >= spill_limit) begin
          int over;
          over = 0;
          for (int v = 0; v < entries; v++) if (table_count[v] > TbChainSlots) over++;
          tb_fail(layout, $sformatf("%0d sub-tables hold more than %0d rules (largest %0d) with the spill full",
                                    over, TbChainSlots, table_count[worst]));
          return layout;
        end
        victim = -1;
        victim_hits = 0;
        for (int i = 0; i < count; i++) begin
          int hits;
          if (spilled[i] || ((worst ^ fixed_value[i]) & fixed_mask[i]) != 0) continue;
          hits = 0;
          wild_mask = ~fixed_mask[i] & (entries - 1);
          sub = wild_mask;
          forever begin
            if (table_count[fixed_value[i]|sub] > TbChainSlots) hits++;
            if (sub == 0) break;
            sub = (sub - 1) & wild_mask;
          end
          if (victim < 0 || hits > victim_hits || (hits == victim_hits && wild_count[i] >= wild_count[victim])) begin
            victim = i;
            victim_hits = hits;
          end
        end
        spilled[victim] = 1'b1;
        layout.spill.push_back(sorted[victim]);
        wild_mask = ~fixed_mask[victim] & (entries - 1);
        sub = wild_mask;
        forever begin
          table_count[fixed_value[victim]|sub]--;
          if (sub == 0) break;
          sub = (sub - 1) & wild_mask;
        end
      end
      if (layout.failed) return layout;

      // SUB-TABLE CONTENTS, EACH IN THE TOTAL ORDER
      table_start = new[entries + 1];
      table_start[0] = 0;
      for (int v = 0; v < entries; v++) table_start[v+1] = table_start[v] + table_count[v];
      table_rule = new[table_start[entries]];
      for (int v = 0; v < entries; v++) table_count[v] = 0;
      replica_total = 0;
      placed_rules = 0;
      for (int i = 0; i < count; i++) begin
        int wild_mask;
        int sub;
        if (spilled[i]) continue;
        placed_rules++;
        wild_mask = ~fixed_mask[i] & (entries - 1);
        sub = wild_mask;
        forever begin
          int v;
          v = fixed_value[i] | sub;
          table_rule[table_start[v]+table_count[v]] = i;
          table_count[v]++;
          replica_total++;
          if (sub == 0) break;
          sub = (sub - 1) & wild_mask;
        end
      end
      layout.replicas = replica_total - placed_rules;

      // CHAINS, SHARING AND PACKING
      chain_first_row = new[entries];
      chain_length = new[entries];
      for (int v = 0; v < entries; v++) begin
        longint unsigned hash;
        int size;
        int list[$];
        int best_row;
        int best_added;
        size = table_count[v];
        chain_length[v] = 0;
        if (size == 0) continue;
        layout.subtables++;

        // identical sub-table seen before
        hash = tb_list_hash(table_rule, table_start[v], size);
        if (first_with_hash.exists(hash)) begin
          int other;
          bit same;
          other = first_with_hash[hash];
          same = (table_count[other] == size);
          for (int k = 0; same && k < size; k++) same = (table_rule[table_start[other]+k] == table_rule[table_start[v]+k]);
          if (same) begin
            chain_first_row[v] = chain_first_row[other];
            chain_length[v] = chain_length[other];
            continue;
          end
        end else begin
          first_with_hash[hash] = v;
        end
        layout.chains++;
        for (int k = 0; k < size; k++) list.push_back(table_rule[table_start[v]+k]);

        // a one-row sub-table joins a recent row if the union still fits
        best_row = -1;
        best_added = TbSlots + 1;
        if (size <= TbSlots) begin
          foreach (window[w]) begin
            int merged[$];
            tb_union(row_rules[window[w]], list, merged);
            if (merged.size() <= TbSlots && merged.size() - row_rules[window[w]].size() <= best_added) begin
              best_row = window[w];
              best_added = merged.size() - row_rules[window[w]].size();
            end
          end
        end
        if (best_row >= 0) begin
          int merged[$];
          tb_union(row_rules[best_row], list, merged);
          row_rules[best_row] = merged;
          row_members[best_row]++;
          chain_first_row[v] = best_row;
          chain_length[v] = 1;
          continue;
        end

        // new rows, the last one open to later sub-tables
        chain_first_row[v] = row_rules.size();
        chain_length[v] = (size + TbSlots - 1) / TbSlots;
        for (int row = 0; row < chain_length[v]; row++) begin
          int content[$];
          for (int s = 0; s < TbSlots && row * TbSlots + s < size; s++) content.push_back(list[row*TbSlots+s]);
          row_rules.push_back(content);
          row_members.push_back(1);
        end
        window.push_back(row_rules.size() - 1);
        if (window.size() > TbPackWindow) void'(window.pop_front());
      end

      // ROWS
      layout.rows_used = row_rules.size();
      layout.rows_left = row_limit - layout.rows_used;
      if (layout.rows_used > row_limit - reserve)
        tb_fail(layout, $sformatf("%0d rows needed, %0d allowed with a reserve of %0d", layout.rows_used,
                                  row_limit - reserve, reserve));
      layout.slots_used = 0;
      foreach (row_rules[k]) begin
        layout.row_number.push_back(first_row + k);
        if (row_members[k] > 1) layout.shared_rows++;
        for (int s = 0; s < TbSlots; s++) begin
          tb_rule_t empty;
          empty = '{default: 0};
          if (s < row_rules[k].size()) begin
            layout.row_slot.push_back(sorted[row_rules[k][s]]);
            layout.row_slot_valid.push_back(1'b1);
            layout.slots_used++;
          end else begin
            layout.row_slot.push_back(empty);
            layout.row_slot_valid.push_back(1'b0);
          end
        end
      end
      layout.fill = (layout.rows_used == 0) ? 0.0 : real'(layout.slots_used) / real'(layout.rows_used * TbSlots);

      // INDEX
      layout.largest_chain = 0;
      layout.mean_chain = 0.0;
      layout.mean_passes = 0.0;
      for (int v = 0; v < entries; v++) begin
        bit valid;
        valid = chain_length[v] > 0;
        layout.index_valid.push_back(valid);
        layout.index_pointer.push_back(valid ? first_row + chain_first_row[v] : 0);
        layout.index_length.push_back(chain_length[v]);
        if (chain_length[v] > layout.largest_chain) layout.largest_chain = chain_length[v];
        layout.mean_chain += chain_length[v];
        layout.mean_passes += valid ? chain_length[v] : 1;
      end
      if (layout.subtables > 0) layout.mean_chain = layout.mean_chain / layout.subtables;
      layout.mean_passes = layout.mean_passes / entries;

      tb_check_layout(layout, rules, tb_check_seed);
      return layout;
    endfunction
  endclass

  function automatic tb_layout tb_build(tb_rule_t rules[$], int width, int method, int base, int first_row,
                                        int row_limit, int spill_limit, int replication_threshold);
    return tb_builder_core::build(rules, width, method, base, first_row, row_limit, spill_limit,
                                  replication_threshold);
  endfunction

  // LOOKUP THROUGH THE LAYOUT

  function automatic int tb_layout_address(tb_layout layout, tb_key_t k);
    int value;
    value = 0;
    for (int b = 0; b < layout.width; b++) if (tb_key_select_bit(k, layout.position[b])) value |= 1 << b;
    return value;
  endfunction

  // Index entry, chain rows in order with the first matching slot, then the best spill rule by the
  // total order, as the engine does it.
  function automatic bit tb_layout_lookup(tb_layout layout, tb_key_t k, const ref int row_of_number[int],
                                          output tb_rule_t hit);
    int entry;
    bit found;
    found = 1'b0;
    hit = '{default: 0};
    entry = tb_layout_address(layout, k);
    if (layout.index_valid[entry]) begin
      for (int r = 0; r < layout.index_length[entry] && !found; r++) begin
        int row;
        row = row_of_number[layout.index_pointer[entry]+r];
        for (int s = 0; s < TbSlots && !found; s++) begin
          if (layout.row_slot_valid[row*TbSlots+s] && tb_rule_matches(layout.row_slot[row*TbSlots+s], k)) begin
            hit = layout.row_slot[row*TbSlots+s];
            found = 1'b1;
          end
        end
      end
    end
    foreach (layout.spill[e]) begin
      if (tb_rule_matches(layout.spill[e], k) && (!found || tb_rule_better(layout.spill[e], hit))) begin
        hit = layout.spill[e];
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // CHECKS

  // The reference scans the rules in the total order and stops at the first match. The order is
  // verified first, and the match is written out here on flat arrays, apart from tb_rule_matches, which
  // the layout lookup uses.
  class tb_reference;
    localparam int Stride = 9;
    tb_rule_t rules[$];
    // Fixed-size arrays, because dynamic ones index slowly in some simulators. Unique rule indices
    // bound the rule count.
    int unsigned field[TbRuleIndexLimit*Stride];  // per rule: dst top word and mask, src top word and mask, ports, protocol
    bit [127:0] src_value[TbRuleIndexLimit];
    bit [127:0] src_mask[TbRuleIndexLimit];
    bit [127:0] dst_value[TbRuleIndexLimit];
    bit [127:0] dst_mask[TbRuleIndexLimit];
    int errors;

    function new(tb_rule_t list[$]);
      int count;
      rules = list;
      tb_sort_rules(rules);
      count = rules.size();
      errors = 0;
      for (int i = 0; i + 1 < count; i++) begin
        if (!tb_rule_better(rules[i], rules[i+1])) begin
          $error("tb_reference: rules %0d and %0d out of order", rules[i].rule_index, rules[i+1].rule_index);
          errors++;
        end
      end
      if (count > TbRuleIndexLimit) begin
        $error("tb_reference: %0d rules, more than %0d", count, TbRuleIndexLimit);
        errors++;
        rules = rules[0:TbRuleIndexLimit-1];
      end
      foreach (rules[i]) begin
        src_mask[i] = '0;
        dst_mask[i] = '0;
        for (int b = 0; b < TbAddrWidth; b++) begin
          src_mask[i][TbAddrWidth-1-b] = (b < rules[i].src_len);
          dst_mask[i][TbAddrWidth-1-b] = (b < rules[i].dst_len);
        end
        src_value[i] = rules[i].src_addr & src_mask[i];
        dst_value[i] = rules[i].dst_addr & dst_mask[i];
        field[i*Stride+0] = dst_value[i][TbAddrWidth-1-:32];
        field[i*Stride+1] = dst_mask[i][TbAddrWidth-1-:32];
        field[i*Stride+2] = src_value[i][TbAddrWidth-1-:32];
        field[i*Stride+3] = src_mask[i][TbAddrWidth-1-:32];
        field[i*Stride+4] = rules[i].dst_port_lo;
        field[i*Stride+5] = rules[i].dst_port_hi;
        field[i*Stride+6] = rules[i].src_port_lo;
        field[i*Stride+7] = rules[i].src_port_hi;
        field[i*Stride+8] = rules[i].proto_any ? 32'hFFFF_FFFF : rules[i].proto;
      end
    endfunction

    // The top address words decide alone in V4 and filter in V6.
    function int search(tb_key_t k);
      int unsigned key_dst;
      int unsigned key_src;
      int unsigned dst_port;
      int unsigned src_port;
      int unsigned proto;
      int unsigned count;
      key_dst = k.dst_addr[TbAddrWidth-1-:32];
      key_src = k.src_addr[TbAddrWidth-1-:32];
      dst_port = k.dst_port;
      src_port = k.src_port;
      proto = k.proto;
      count = rules.size();
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned base;
        base = i * Stride;
        if (((key_dst ^ field[base]) & field[base+1]) != 0) continue;
        if (((key_src ^ field[base+2]) & field[base+3]) != 0) continue;
        if (dst_port < field[base+4] || dst_port > field[base+5]) continue;
        if (src_port < field[base+6] || src_port > field[base+7]) continue;
        if (field[base+8] != 32'hFFFF_FFFF && field[base+8] != proto) continue;
        if (TbAddrWidth > 32) begin
          if (((k.dst_addr ^ dst_value[i]) & dst_mask[i]) != '0) continue;
          if (((k.src_addr ^ src_value[i]) & src_mask[i]) != '0) continue;
        end
        return int'(i);
      end
      return -1;
    endfunction
  endclass

  // Structure: every row is in the total order, and for every index entry the rules of its chain that
  // the entry's selected bits allow are, with repeats dropped, in the total order and include every
  // unspilled rule those bits allow. A rule that fixes a selected bit to the other value can never
  // match a key of that entry, so this proves the lookup for all keys. Keys: random ones, and one inside
  // and one next to every rule, compared with the reference.
  function automatic void tb_check_layout(tb_layout layout, tb_rule_t rules[$], int seed);
    localparam int ErrorLimit = 20;
    tb_reference reference;
    int row_of_number[int];
    bit in_spill[int];
    int entries;
    int errors;
    int keys;
    int rows;
    entries = 1 << layout.width;
    errors = 0;
    rows = layout.row_number.size();
    foreach (layout.row_number[k]) row_of_number[layout.row_number[k]] = k;
    foreach (layout.spill[e]) in_spill[layout.spill[e].rule_index] = 1'b1;

    // shape
    if (layout.index_valid.size() != entries || layout.index_pointer.size() != entries ||
        layout.index_length.size() != entries || layout.row_slot.size() != rows * TbSlots ||
        layout.row_slot_valid.size() != rows * TbSlots) begin
      $error("tb_check_layout: array sizes do not match width %0d and %0d rows", layout.width, rows);
      errors++;
    end

    // rows in the total order, valid slots first
    for (int k = 0; k < rows && errors <= ErrorLimit; k++) begin
      for (int s = 1; s < TbSlots; s++) begin
        int here;
        here = k * TbSlots + s;
        if (layout.row_slot_valid[here] && (!layout.row_slot_valid[here-1] ||
                                            !tb_rule_better(layout.row_slot[here-1], layout.row_slot[here]))) begin
          $error("tb_check_layout: row %0d slot %0d out of the total order", layout.row_number[k], s);
          errors++;
        end
      end
    end

    // chains of every entry
    for (int v = 0; v < entries && errors <= ErrorLimit; v++) begin
      int seen[int];
      tb_rule_t last;
      bit have_last;
      if (!layout.index_valid[v]) continue;
      if (layout.index_length[v] < 1 || layout.index_length[v] > TbMaxChain) begin
        $error("tb_check_layout: entry %0d has length %0d", v, layout.index_length[v]);
        errors++;
        continue;
      end
      have_last = 1'b0;
      for (int r = 0; r < layout.index_length[v]; r++) begin
        int row;
        if (!row_of_number.exists(layout.index_pointer[v] + r)) begin
          $error("tb_check_layout: entry %0d reaches row %0d, which the layout does not write", v,
                 layout.index_pointer[v] + r);
          errors++;
          break;
        end
        row = row_of_number[layout.index_pointer[v]+r];
        for (int s = 0; s < TbSlots; s++) begin
          tb_rule_t candidate;
          bit allowed;
          if (!layout.row_slot_valid[row*TbSlots+s]) continue;
          candidate = layout.row_slot[row*TbSlots+s];
          allowed = 1'b1;
          for (int b = 0; b < layout.width; b++) begin
            int state;
            state = tb_rule_select_bit(candidate, layout.position[b]);
            if (state >= 0 && state != ((v >> b) & 1)) allowed = 1'b0;
          end
          if (!allowed || seen.exists(candidate.rule_index)) continue;
          if (have_last && !tb_rule_better(last, candidate)) begin
            $error("tb_check_layout: entry %0d chain has rule %0d after rule %0d", v, candidate.rule_index,
                   last.rule_index);
            errors++;
          end
          seen[candidate.rule_index] = 1;
          last = candidate;
          have_last = 1'b1;
        end
      end
    end

    // every unspilled rule is in the chain of every entry its bits allow
    foreach (rules[i]) begin
      int fixed_mask;
      int fixed_value;
      int wild_mask;
      int sub;
      if (in_spill.exists(rules[i].rule_index)) continue;
      fixed_mask = 0;
      fixed_value = 0;
      for (int b = 0; b < layout.width; b++) begin
        int state;
        state = tb_rule_select_bit(rules[i], layout.position[b]);
        if (state >= 0) begin
          fixed_mask |= 1 << b;
          if (state == 1) fixed_value |= 1 << b;
        end
      end
      wild_mask = ~fixed_mask & (entries - 1);
      sub = wild_mask;
      forever begin
        int v;
        bit present;
        v = fixed_value | sub;
        present = 1'b0;
        if (layout.index_valid[v]) begin
          for (int r = 0; r < layout.index_length[v] && !present; r++) begin
            int row;
            if (!row_of_number.exists(layout.index_pointer[v] + r)) break;
            row = row_of_number[layout.index_pointer[v]+r];
            for (int s = 0; s < TbSlots; s++) begin
              if (layout.row_slot_valid[row*TbSlots+s] && layout.row_slot[row*TbSlots+s].rule_index == rules[i].rule_index)
                present = 1'b1;
            end
          end
        end
        if (!present) begin
          $error("tb_check_layout: rule %0d is missing from entry %0d", rules[i].rule_index, v);
          errors++;
        end
        if (sub == 0 || errors > ErrorLimit) break;
        sub = (sub - 1) & wild_mask;
      end
      if (errors > ErrorLimit) break;
    end

    // keys through the layout against the reference
    reference = new(rules);
    errors += reference.errors;
    keys = 0;
    for (int n = 0; n < tb_check_random_keys + (tb_check_every_rule ? 2 * rules.size() : 0); n++) begin
      tb_key_t k;
      tb_rule_t hit;
      bit found;
      int expected;
      if (n < tb_check_random_keys) begin
        k = tb_random_key(seed * 7919 + n);
      end else begin
        int rule;
        rule = (n - tb_check_random_keys) / 2;
        k = tb_key_for_rule(reference.rules[rule], seed + n);
        if (n % 2 == 1) begin
          int flip;
          flip = layout.position[(n / 2) % layout.width];
          if (flip < TbAddrWidth) k.dst_addr[flip] = ~k.dst_addr[flip];
          else k.src_addr[flip-TbAddrWidth] = ~k.src_addr[flip-TbAddrWidth];
        end
      end
      found = tb_layout_lookup(layout, k, row_of_number, hit);
      expected = reference.search(k);
      keys++;
      if (found != (expected >= 0) ||
          (found && (hit.rule_index != reference.rules[expected].rule_index ||
                     hit.rule_priority != reference.rules[expected].rule_priority ||
                     hit.action != reference.rules[expected].action))) begin
        $error("tb_check_layout: key src %h dst %h ports %0d %0d proto %0d gives %s, linear search %s",
               k.src_addr, k.dst_addr, k.src_port, k.dst_port, k.proto,
               found ? $sformatf("rule %0d", hit.rule_index) : "miss",
               (expected >= 0) ? $sformatf("rule %0d", reference.rules[expected].rule_index) : "miss");
        errors++;
        if (errors > ErrorLimit) break;
      end
    end
    layout.check_keys = keys;
    layout.check_errors = errors;
    if (errors > 0) begin
      layout.failed = 1'b1;
      if (layout.failure == "") layout.failure = $sformatf("self-check found %0d errors", errors);
    end
  endfunction

  // REPORTS

  function automatic string tb_positions_string(tb_layout layout);
    string text;
    text = "";
    for (int i = 0; i < 16; i++) begin
      string name;
      if (layout.position[i] < TbAddrWidth) name = $sformatf("d%0d", layout.position[i]);
      else name = $sformatf("s%0d", layout.position[i] - TbAddrWidth);
      text = {text, (i == 0) ? "" : (i == layout.width) ? " | " : " ", name};
    end
    return text;
  endfunction

  function automatic string tb_method_name(int method);
    case (method)
      TbMethodMsb: return "MSB";
      TbMethodGain: return "gain";
      TbMethodReplicaGain: return "replica gain";
      default: return $sformatf("method %0d", method);
    endcase
  endfunction

  function automatic void tb_print_layout_stats(string name, tb_layout layout);
    string method;
    method = tb_method_name(layout.method);
    $display("%s: %s width %0d, %0d rules, spill %0d, sub-tables %0d (largest %0d rules), chains %0d, replicas %0d, largest chain %0d, mean chain %0.3f, passes per key <= %0.3f",
             name, method, layout.width, layout.rule_count, layout.spill.size(), layout.subtables,
             layout.largest_subtable, layout.chains, layout.replicas, layout.largest_chain, layout.mean_chain,
             layout.mean_passes);
    $display("%s: rows used %0d (shared %0d), slots %0d, fill %0.3f, rows left %0d (reserve %0d), self-check %0d keys, %0d errors%s",
             name, layout.rows_used, layout.shared_rows, layout.slots_used, layout.fill, layout.rows_left,
             layout.reserve_rows, layout.check_keys, layout.check_errors,
             layout.failed ? {", refused: ", layout.failure} : "");
  endfunction

endpackage
