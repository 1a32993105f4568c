// Unit testbench of the bucket match and the spill table against a linear-search model.
module tb_match;
  import pac_pkg::*;

  // The model functions take whole rules and keys and read only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int BucketRows = 256;
  localparam int ExpectDepth = 16;
  localparam int MaxInFlight = 48;
  localparam int DrainLimit = 2000;
  localparam int IndexSpace = 1 << RuleIndexWidth;
  localparam int MaxPrefix = (1 << PrefixWidth) - 1;
  localparam int PassBitsRounded = (($bits(pac_pass_t) + 31) / 32) * 32;

  // CLOCK AND RESET
  logic clk;
  // The checkers use the reset in disable iff as well as the design in its flops
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  pac_pass_t                        ks_pass_ix0;
  pac_pass_t                        ix_bm_pass_bk0;
  logic                             ix_update_select_bk0;
  pac_update_t                      upd_command;
  logic          [RowDataWidth-1:0] upd_row_data;
  pac_match_t                       spill_bm_match_rs0;
  logic                             spill_bm_valid_rs0;
  logic          [  EntryWidth-1:0] spill_bm_entry_rs0;
  logic                             bm_upd_retire;
  pac_complete_t                    bm_complete_rb0;

  pac_spill_table u_spill_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .ks_pass_ix0       (ks_pass_ix0),
      .upd_command       (upd_command),
      .upd_row_data      (upd_row_data),
      .spill_bm_match_rs0(spill_bm_match_rs0),
      .spill_bm_valid_rs0(spill_bm_valid_rs0),
      .spill_bm_entry_rs0(spill_bm_entry_rs0)
  );

  pac_bucket_match #(
      .BUCKET_ROWS(BucketRows)
  ) u_bucket_match (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ix_bm_pass_bk0      (ix_bm_pass_bk0),
      .ix_update_select_bk0(ix_update_select_bk0),
      .upd_command         (upd_command),
      .upd_row_data        (upd_row_data),
      .spill_bm_match_rs0  (spill_bm_match_rs0),
      .spill_bm_valid_rs0  (spill_bm_valid_rs0),
      .spill_bm_entry_rs0  (spill_bm_entry_rs0),
      .bm_upd_retire       (bm_upd_retire),
      .bm_complete_rb0     (bm_complete_rb0)
  );

  // BANK ADDRESS SELECT
  // Driven as the index stage drives it, by a flop without reset that loads the model's
  // slot kind at IX1 every clock. It therefore holds through a reset until the next edge.
  logic update_ix1;

  always_ff @(posedge clk) begin
    ix_update_select_bk0 <= update_ix1;
  end

  // BANK PINS
  localparam int BankAddrWidth = $clog2(BucketRows);

  logic [Banks-1:0]                    bank_enable;
  logic [Banks-1:0]                    bank_write;
  logic [Banks-1:0][BankAddrWidth-1:0] bank_address;

  for (genvar b = 0; b < Banks; b++) begin : g_bank_pins
    assign bank_enable[b]  = u_bucket_match.g_bank[b].u_bank.enable;
    assign bank_write[b]   = u_bucket_match.g_bank[b].u_bank.write;
    assign bank_address[b] = u_bucket_match.g_bank[b].u_bank.address;
  end

  // MODEL STATE
  typedef struct {
    pac_pass_t               ix0;         // as seen by the spill table
    pac_pass_t               bk0;         // as seen by the bucket match
    pac_update_t             command;
    logic [RowDataWidth-1:0] row_data;
    pac_match_t              spill_best;  // spill search at IX0
  } slot_t;

  typedef struct {
    bit            valid;
    bit            check_chain;
    pac_complete_t value;
  } complete_expect_t;

  typedef struct {
    bit                    valid;
    logic [EntryWidth-1:0] entry;
    pac_match_t            best;
  } spill_expect_t;

  typedef struct {
    logic [EntryWidth-1:0] entry;
    pac_context_t          chain;
  } next_pass_t;

  pac_rule_t                           bucket_model              [  BucketRows] [Slots];
  pac_rule_t                           spill_rule_model          [SpillEntries];
  logic             [ TenantWidth-1:0] spill_owner_model         [SpillEntries];
  bit                                  spill_valid_model         [SpillEntries];
  int                                  index_live                [  IndexSpace];

  pac_stored_key_t                     entry_key                 [     Entries];
  logic                                entry_generation          [     Entries];
  bit                                  entry_busy                [     Entries];
  int                                  busy_count;
  next_pass_t                          next_queue                [           $];

  slot_t                               pipe_ix0;
  slot_t                               pipe_ix1;
  slot_t                               pipe_bk0;
  complete_expect_t                    complete_expect           [ ExpectDepth];
  spill_expect_t                       spill_expect              [ ExpectDepth];

  pac_update_t                         held_command;
  logic             [RowDataWidth-1:0] held_row_data;
  int                                  hold_until;
  bit                                  retire_expect;

  int                                  errors;
  int                                  cycle;

  // COVERAGE COUNTS
  int                                  count_bucket_only;
  int                                  count_spill_only;
  int                                  count_bucket_beats_spill;
  int                                  count_spill_beats_bucket;
  int                                  count_tie_bucket_wins;
  int                                  count_tie_spill_wins;
  int                                  count_miss;
  int                                  count_disabled;
  int                                  count_error;
  int                                  count_skip_hit;
  int                                  count_recirculate;
  int                                  count_next_hit;
  int                                  count_full_width;
  int                                  count_over_width;
  int                                  count_wildcard;
  int                                  count_port_edge;
  int                                  count_tenant_reject;
  int                                  count_first_slot_not_best;
  int                                  count_spill_writes;
  int                                  count_row_writes;
  int                                  count_slot_writes;

  // RANDOM HELPERS
  function automatic int unsigned pick(int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [AddrWidth-1:0] random_address();
    logic [AddrWidth-1:0] value;
    for (int i = 0; i < AddrWidth / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [RowDataWidth-1:0] random_row_data();
    logic [RowDataWidth-1:0] value;
    for (int i = 0; i < RowDataWidth / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [3:0] pick_tenant();
    logic [3:0] favourites[4] = '{4'd3, 4'd7, 4'd8, 4'd12};
    if (chance(85)) begin
      return favourites[pick(4)];
    end
    return 4'($urandom);
  endfunction

  function automatic logic [PrefixWidth-1:0] random_length();
    int roll;
    roll = pick(100);
    if (roll < 20) begin
      return '0;
    end else if (roll < 35) begin
      return PrefixWidth'(AddrWidth);
    end else if (roll < 42) begin
      return PrefixWidth'($urandom_range(MaxPrefix, AddrWidth + 1));
    end
    return PrefixWidth'($urandom_range(AddrWidth - 1, 1));
  endfunction

  function automatic void random_range(output logic [PortWidth-1:0] low,
                                       output logic [PortWidth-1:0] high);
    int roll;
    logic [PortWidth-1:0] a;
    logic [PortWidth-1:0] b;
    roll = pick(100);
    a = PortWidth'($urandom);
    b = PortWidth'($urandom);
    if (roll < 30) begin
      low  = '0;
      high = '1;
    end else if (roll < 50) begin
      low  = a;
      high = a;
    end else if (roll < 90) begin
      low  = (a < b) ? a : b;
      high = (a < b) ? b : a;
    end else begin
      low  = (a < b) ? b : a;
      high = (a < b) ? a : b;
    end
  endfunction

  function automatic logic [RuleIndexWidth-1:0] allocate_index();
    int value;
    do begin
      value = pick(IndexSpace);
    end while (index_live[value] != 0);
    index_live[value]++;
    return RuleIndexWidth'(value);
  endfunction

  function automatic void release_index(pac_rule_t rule);
    if (index_live[rule.rule_index] > 0) begin
      index_live[rule.rule_index]--;
    end
  endfunction

  function automatic pac_rule_t random_rule(logic [TenantWidth-1:0] tenant);
    pac_rule_t rule;
    rule = '0;
    rule.src_addr = random_address();
    rule.dst_addr = random_address();
    rule.src_len = random_length();
    rule.dst_len = random_length();
    random_range(rule.src_port_lo, rule.src_port_hi);
    random_range(rule.dst_port_lo, rule.dst_port_hi);
    rule.proto_any = chance(40);
    rule.proto = chance(70) ? (chance(50) ? 8'd6 : 8'd17) : 8'($urandom);
    rule.valid = chance(92);
    rule.tenant = tenant;
    if (chance(60)) begin
      rule.rule_priority = PriorityWidth'($urandom_range(7, 0));
    end else if (chance(10)) begin
      rule.rule_priority = chance(50) ? '1 : '0;
    end else begin
      rule.rule_priority = PriorityWidth'($urandom);
    end
    rule.rule_index = allocate_index();
    rule.action = 8'($urandom);
    return rule;
  endfunction

  // Wide rules make several rows, slots and spill entries match one key
  function automatic pac_rule_t widen(pac_rule_t rule);
    pac_rule_t wide;
    wide = rule;
    wide.src_len = '0;
    wide.dst_len = chance(50) ? '0 : rule.dst_len;
    wide.src_port_lo = '0;
    wide.src_port_hi = '1;
    wide.proto_any = 1'b1;
    return wide;
  endfunction

  // REFERENCE MATCH
  function automatic bit prefix_match(logic [AddrWidth-1:0] rule_address,
                                      logic [AddrWidth-1:0] key_address, int length);
    if (length == 0) begin
      return 1'b1;
    end
    if (length >= AddrWidth) begin
      return rule_address == key_address;
    end
    return (rule_address >> (AddrWidth - length)) == (key_address >> (AddrWidth - length));
  endfunction

  function automatic bit fields_match(pac_rule_t rule, pac_key_t key);
    return prefix_match(rule.src_addr, key.src_addr, int'(rule.src_len)) && prefix_match(
        rule.dst_addr, key.dst_addr, int'(rule.dst_len)) && (key.src_port >= rule.src_port_lo) &&
        (key.src_port <= rule.src_port_hi) && (key.dst_port >= rule.dst_port_lo) &&
        (key.dst_port <= rule.dst_port_hi) && (rule.proto_any || (rule.proto == key.proto));
  endfunction

  function automatic bit rule_matches(pac_rule_t rule, pac_key_t key);
    return rule.valid && (rule.tenant == key.tenant) && fields_match(rule, key);
  endfunction

  function automatic bit better(pac_match_t a, pac_match_t b);
    if (!a.hit) begin
      return 1'b0;
    end
    if (!b.hit) begin
      return 1'b1;
    end
    if (a.rule_priority != b.rule_priority) begin
      return a.rule_priority > b.rule_priority;
    end
    return a.rule_index < b.rule_index;
  endfunction

  function automatic pac_match_t as_match(pac_rule_t rule);
    pac_match_t value;
    value.hit = 1'b1;
    value.rule_priority = rule.rule_priority;
    value.rule_index = rule.rule_index;
    value.action = rule.action;
    return value;
  endfunction

  function automatic pac_match_t spill_search(pac_key_t key);
    pac_match_t best;
    best = '0;
    for (int e = 0; e < SpillEntries; e++) begin
      if (spill_valid_model[e] && (spill_owner_model[e] == key.tenant) && rule_matches(
              spill_rule_model[e], key
          )) begin
        if (better(as_match(spill_rule_model[e]), best)) begin
          best = as_match(spill_rule_model[e]);
        end
      end else if (spill_valid_model[e] && fields_match(spill_rule_model[e], key)) begin
        count_tenant_reject++;
      end
    end
    return best;
  endfunction

  function automatic int bucket_search(int row, pac_key_t key);
    for (int s = 0; s < Slots; s++) begin
      if (rule_matches(bucket_model[row][s], key)) begin
        return s;
      end
      if (bucket_model[row][s].valid && fields_match(bucket_model[row][s], key)) begin
        count_tenant_reject++;
      end
    end
    return -1;
  endfunction

  function automatic void note_winner(pac_rule_t rule, pac_key_t key);
    if ((int'(rule.src_len) == AddrWidth) || (int'(rule.dst_len) == AddrWidth)) begin
      count_full_width++;
    end
    if ((int'(rule.src_len) > AddrWidth) || (int'(rule.dst_len) > AddrWidth)) begin
      count_over_width++;
    end
    if ((rule.src_len == '0) || (rule.dst_len == '0)) begin
      count_wildcard++;
    end
    if ((key.src_port == rule.src_port_lo) || (key.src_port == rule.src_port_hi)
        || (key.dst_port == rule.dst_port_lo) || (key.dst_port == rule.dst_port_hi)) begin
      count_port_edge++;
    end
  endfunction

  // KEY GENERATION
  function automatic logic [AddrWidth-1:0] inside_prefix(logic [AddrWidth-1:0] address,
                                                         logic [PrefixWidth-1:0] length);
    logic [AddrWidth-1:0] keep;
    logic [AddrWidth-1:0] ones;
    ones = '1;
    if (length == '0) begin
      keep = '0;
    end else if (int'(length) >= AddrWidth) begin
      keep = '1;
    end else begin
      keep = ~(ones >> length);
    end
    return (address & keep) | (random_address() & ~keep);
  endfunction

  function automatic logic [PortWidth-1:0] port_near(logic [PortWidth-1:0] low,
                                                     logic [PortWidth-1:0] high);
    int roll;
    roll = pick(100);
    if (roll < 30) begin
      return low;
    end else if (roll < 60) begin
      return high;
    end else if (roll < 66) begin
      return low - 1'b1;
    end else if (roll < 72) begin
      return high + 1'b1;
    end else if (low <= high) begin
      return PortWidth'($urandom_range(int'(high), int'(low)));
    end
    return PortWidth'($urandom);
  endfunction

  function automatic pac_key_t key_from_rule(pac_rule_t rule);
    pac_key_t key;
    key.tenant   = chance(90) ? rule.tenant : pick_tenant();
    key.src_addr = inside_prefix(rule.src_addr, rule.src_len);
    key.dst_addr = inside_prefix(rule.dst_addr, rule.dst_len);
    if (chance(8)) begin
      key.src_addr = key.src_addr ^ (AddrWidth'(1) << pick(AddrWidth));
    end
    if (chance(8)) begin
      key.dst_addr = key.dst_addr ^ (AddrWidth'(1) << pick(AddrWidth));
    end
    key.src_port = port_near(rule.src_port_lo, rule.src_port_hi);
    key.dst_port = port_near(rule.dst_port_lo, rule.dst_port_hi);
    key.proto = chance(90) ? rule.proto : 8'($urandom);
    key.tag = 16'($urandom);
    return key;
  endfunction

  function automatic pac_key_t make_key(int row, int length);
    int roll;
    pac_key_t key;
    roll = pick(100);
    if (roll < 50) begin
      key = key_from_rule(bucket_model[row+pick(length)][pick(Slots)]);
    end else if (roll < 75) begin
      key = key_from_rule(spill_rule_model[pick(SpillEntries)]);
    end else begin
      key.tenant = pick_tenant();
      key.src_addr = random_address();
      key.dst_addr = random_address();
      key.src_port = PortWidth'($urandom);
      key.dst_port = PortWidth'($urandom);
      key.proto = chance(50) ? 8'd6 : 8'($urandom);
      key.tag = 16'($urandom);
    end
    return key;
  endfunction

  function automatic pac_pass_t random_pass();
    pac_pass_t pass;
    logic [PassBitsRounded-1:0] bits;
    for (int i = 0; i < PassBitsRounded; i += 32) begin
      bits[i+:32] = $urandom;
    end
    pass = bits[$bits(pac_pass_t)-1:0];
    return pass;
  endfunction

  // SLOT BUILDERS
  function automatic slot_t bubble_slot();
    slot_t slot;
    slot.ix0 = random_pass();
    slot.ix0.kind = PassNone;
    slot.bk0 = random_pass();
    slot.bk0.kind = PassNone;
    slot.command = '0;
    slot.row_data = '0;
    slot.spill_best = '0;
    return slot;
  endfunction

  function automatic int allocate_entry();
    int start;
    start = pick(Entries);
    for (int i = 0; i < Entries; i++) begin
      if (!entry_busy[(start+i)%Entries]) begin
        return (start + i) % Entries;
      end
    end
    return -1;
  endfunction

  // Claims the entry for the key and fills the first pass of a chain of length rows at row
  function automatic slot_t claim_first_pass(slot_t slot, int entry, pac_key_t key, int row,
                                             int length);
    entry_busy[entry] = 1'b1;
    busy_count++;
    entry_key[entry].key = key;
    entry_key[entry].source = SourceWidth'($urandom);
    entry_key[entry].rob_slot = RobSlotWidth'($urandom);
    entry_generation[entry] = 1'($urandom);

    slot.bk0.kind = PassFirst;
    slot.bk0.entry = EntryWidth'(entry);
    slot.bk0.tenant = key.tenant;
    slot.bk0.generation = entry_generation[entry];
    slot.bk0.source = entry_key[entry].source;
    slot.bk0.rob_slot = entry_key[entry].rob_slot;
    slot.bk0.key = key;
    slot.bk0.disabled = 1'b0;
    slot.bk0.error = 1'b0;
    slot.bk0.skip = 1'b0;
    slot.bk0.chain.row = RowWidth'(row);
    slot.bk0.chain.rows_left = RowsLeftWidth'(length - 1);
    return slot;
  endfunction

  function automatic slot_t first_slot(int entry);
    slot_t slot;
    int length;
    int row;
    int roll;
    pac_key_t key;
    length = 1 + pick(MaxChain);
    row = pick(BucketRows - length + 1);
    slot = bubble_slot();
    key = make_key(row, length);
    slot = claim_first_pass(slot, entry, key, row, length);
    roll = pick(100);
    slot.bk0.disabled = roll < 8;
    slot.bk0.error = (roll >= 8) && (roll < 13);
    slot.bk0.skip = (roll >= 13) && (roll < 23);

    // Key select sets disabled, and error for an invalid epoch set. The index
    // stage adds error for a bad chain and skip for an invalid entry.
    slot.ix0 = slot.bk0;
    slot.ix0.error = slot.bk0.error && chance(50);
    slot.ix0.skip = 1'b0;
    slot.ix0.chain = random_pass().chain;
    return slot;
  endfunction

  function automatic slot_t next_slot(next_pass_t next);
    slot_t slot;
    int entry;
    entry = int'(next.entry);
    slot = bubble_slot();
    slot.bk0.kind = PassNext;
    slot.bk0.entry = next.entry;
    slot.bk0.tenant = entry_key[entry].key.tenant;
    slot.bk0.generation = entry_generation[entry];
    slot.bk0.source = entry_key[entry].source;
    slot.bk0.rob_slot = entry_key[entry].rob_slot;
    slot.bk0.key = entry_key[entry].key;
    slot.bk0.disabled = 1'b0;
    slot.bk0.error = 1'b0;
    slot.bk0.skip = 1'b0;
    slot.bk0.chain = next.chain;
    slot.ix0 = slot.bk0;
    return slot;
  endfunction

  function automatic slot_t row_write_slot(int row);
    slot_t slot;
    slot = bubble_slot();
    slot.ix0.kind = PassUpdate;
    slot.bk0.kind = PassUpdate;
    slot.command = junk_command();
    slot.command.opcode = OpRowWrite;
    slot.command.tenant = pick_tenant();
    slot.command.row = RowWidth'(row);
    slot.command.bank_mask = '1;
    slot.command.spill_entry = SpillEntryWidth'($urandom);
    slot.row_data = random_row_data();
    for (int s = 0; s < Slots; s++) begin
      pac_rule_t rule;
      rule = random_rule(chance(85) ? slot.command.tenant : pick_tenant());
      if (chance(20)) begin
        rule = widen(rule);
      end
      slot.row_data[s*RuleWidth+:RuleWidth] = rule;
    end
    return slot;
  endfunction

  function automatic slot_t slot_write_slot();
    slot_t slot;
    int s;
    pac_rule_t rule;
    slot = bubble_slot();
    s = pick(Slots);
    slot.ix0.kind = PassUpdate;
    slot.bk0.kind = PassUpdate;
    slot.command.opcode = OpSlotWrite;
    slot.command.tenant = pick_tenant();
    slot.command.row = RowWidth'(pick(BucketRows));
    slot.command.bank_mask = Banks'(((1 << BanksPerSlot) - 1) << (s * BanksPerSlot));
    slot.command.spill_entry = SpillEntryWidth'($urandom);
    slot.row_data = random_row_data();
    rule = random_rule(slot.command.tenant);
    slot.row_data[s*RuleWidth+:RuleWidth] = rule;
    return slot;
  endfunction

  function automatic slot_t spill_write_slot(int entry);
    slot_t slot;
    pac_rule_t rule;
    slot = bubble_slot();
    slot.ix0.kind = PassUpdate;
    slot.bk0.kind = PassUpdate;
    slot.command.opcode = OpSpillWrite;
    slot.command.tenant = pick_tenant();
    slot.command.spill_entry = SpillEntryWidth'(entry);
    slot.command.row = RowWidth'($urandom);
    slot.command.bank_mask = Banks'($urandom);
    slot.row_data = random_row_data();
    rule = random_rule(slot.command.tenant);
    if (chance(50)) begin
      rule = widen(rule);
    end
    slot.row_data[RuleWidth-1:0] = rule;
    return slot;
  endfunction

  function automatic slot_t other_update_slot();
    slot_t slot;
    pac_opcode_e opcodes[3] = '{OpIndexWrite, OpEpochFlip, OpFence};
    slot = bubble_slot();
    slot.ix0.kind = PassUpdate;
    slot.bk0.kind = PassUpdate;
    slot.command.opcode = opcodes[pick(3)];
    slot.command.tenant = pick_tenant();
    slot.command.row = RowWidth'($urandom);
    slot.command.bank_mask = Banks'($urandom);
    slot.command.spill_entry = SpillEntryWidth'($urandom);
    slot.row_data = random_row_data();
    return slot;
  endfunction

  function automatic pac_update_t junk_command();
    pac_update_t command;
    logic [95:0] bits;
    bits = {$urandom, $urandom, $urandom};
    command = bits[$bits(pac_update_t)-1:0];
    if (chance(50)) begin
      command.opcode = chance(50) ? OpRowWrite : OpSpillWrite;
    end
    return command;
  endfunction

  // MODEL AT IX0
  function automatic void model_ix0(ref slot_t slot);
    slot.spill_best = '0;
    if ((slot.ix0.kind == PassFirst) && !slot.ix0.disabled && !slot.ix0.error) begin
      slot.spill_best = spill_search(slot.ix0.key);
      spill_expect[(cycle+SpillLatency)%ExpectDepth].valid = 1'b1;
      spill_expect[(cycle+SpillLatency)%ExpectDepth].entry = slot.ix0.entry;
      spill_expect[(cycle+SpillLatency)%ExpectDepth].best = slot.spill_best;
    end
    if ((slot.ix0.kind == PassUpdate) && (slot.command.opcode == OpSpillWrite)) begin
      pac_rule_t rule;
      int entry;
      rule  = slot.row_data[RuleWidth-1:0];
      entry = int'(slot.command.spill_entry);
      release_index(spill_rule_model[entry]);
      spill_rule_model[entry]  = rule;
      spill_owner_model[entry] = slot.command.tenant;
      spill_valid_model[entry] = rule.valid;
      count_spill_writes++;
    end
  endfunction

  // MODEL AT BK0
  function automatic void model_bk0(slot_t slot);
    pac_pass_t pass;
    complete_expect_t outcome;
    pac_match_t spill;
    pac_match_t bucket;
    pac_rule_t bucket_rule;
    int slot_hit;
    int row;

    pass = slot.bk0;
    if ((pass.kind == PassFirst) || (pass.kind == PassNext)) begin
      outcome.valid = 1'b1;
      outcome.check_chain = 1'b0;
      outcome.value = '0;
      outcome.value.valid = 1'b1;
      outcome.value.entry = pass.entry;
      outcome.value.tenant = pass.tenant;
      outcome.value.generation = pass.generation;
      outcome.value.source = pass.source;
      outcome.value.rob_slot = pass.rob_slot;
      outcome.value.result.source = pass.source;
      outcome.value.result.tenant = pass.key.tenant;
      outcome.value.result.tag = pass.key.tag;
      spill = (pass.kind == PassFirst) ? slot.spill_best : pass.chain.spill;
      row = int'(pass.chain.row);
      bucket = '0;
      slot_hit = -1;
      if (!pass.disabled && !pass.error && !pass.skip) begin
        slot_hit = bucket_search(row, pass.key);
        if (slot_hit >= 0) begin
          bucket_rule = bucket_model[row][slot_hit];
          bucket = as_match(bucket_rule);
          for (int s = slot_hit + 1; s < Slots; s++) begin
            if (rule_matches(
                    bucket_model[row][s], pass.key
                ) && better(
                    as_match(bucket_model[row][s]), bucket
                )) begin
              count_first_slot_not_best++;
            end
          end
        end
      end

      if (pass.disabled) begin
        outcome.value.result.status = StatusDisabled;
        count_disabled++;
      end else if (pass.error) begin
        outcome.value.result.status = StatusError;
        count_error++;
      end else if (bucket.hit) begin
        pac_match_t winner;
        winner = better(spill, bucket) ? spill : bucket;
        outcome.value.result.status = StatusHit;
        outcome.value.result.rule_priority = winner.rule_priority;
        outcome.value.result.rule_index = ResultIndexWidth'(winner.rule_index);
        outcome.value.result.action = winner.action;
        if (!spill.hit) begin
          count_bucket_only++;
        end else if (spill.rule_priority == bucket.rule_priority) begin
          if (better(spill, bucket)) begin
            count_tie_spill_wins++;
          end else begin
            count_tie_bucket_wins++;
          end
        end else if (better(spill, bucket)) begin
          count_spill_beats_bucket++;
        end else begin
          count_bucket_beats_spill++;
        end
        if (pass.kind == PassNext) begin
          count_next_hit++;
        end
        if (!better(spill, bucket)) begin
          note_winner(bucket_rule, pass.key);
        end
      end else if (pass.skip || (pass.chain.rows_left == '0)) begin
        if (spill.hit) begin
          outcome.value.result.status = StatusHit;
          outcome.value.result.rule_priority = spill.rule_priority;
          outcome.value.result.rule_index = ResultIndexWidth'(spill.rule_index);
          outcome.value.result.action = spill.action;
          count_spill_only++;
          if (pass.skip) begin
            count_skip_hit++;
          end
        end else begin
          outcome.value.result.status = StatusMiss;
          count_miss++;
        end
      end else begin
        outcome.value.result.status = StatusMiss;
        outcome.value.recirculate = 1'b1;
        outcome.check_chain = 1'b1;
        outcome.value.chain.row = pass.chain.row + 1'b1;
        outcome.value.chain.rows_left = pass.chain.rows_left - 1'b1;
        outcome.value.chain.spill = spill;
        outcome.value.chain.epoch = pass.chain.epoch;
        count_recirculate++;
      end
      complete_expect[(cycle+Bk0ToRb0)%ExpectDepth] = outcome;
    end
    model_row_write(slot);
  endfunction

  function automatic void model_row_write(slot_t slot);
    int row;
    if ((slot.bk0.kind == PassUpdate)
        && ((slot.command.opcode == OpRowWrite) || (slot.command.opcode == OpSlotWrite))) begin
      row = int'(slot.command.row);
      for (int s = 0; s < Slots; s++) begin
        if (slot.command.bank_mask[s*BanksPerSlot]) begin
          release_index(bucket_model[row][s]);
          bucket_model[row][s] = slot.row_data[s*RuleWidth+:RuleWidth];
        end
      end
      if (slot.command.opcode == OpRowWrite) begin
        count_row_writes++;
      end else begin
        count_slot_writes++;
      end
    end
  endfunction

  // OUTPUT CHECKS
  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 10) begin
      $fatal(1, "TEST FAILED tb_match: too many errors");
    end
  endtask

  task automatic check_outputs();
    complete_expect_t outcome;
    spill_expect_t spill;
    outcome = complete_expect[cycle%ExpectDepth];
    spill = spill_expect[cycle%ExpectDepth];
    complete_expect[cycle%ExpectDepth].valid = 1'b0;
    spill_expect[cycle%ExpectDepth].valid = 1'b0;

    if (spill_bm_valid_rs0 !== spill.valid) begin
      fail($sformatf("spill valid %b, expected %b", spill_bm_valid_rs0, spill.valid));
    end else if (spill.valid) begin
      if (spill_bm_entry_rs0 !== spill.entry) begin
        fail($sformatf("spill entry %0d, expected %0d", spill_bm_entry_rs0, spill.entry));
      end
      if (spill_bm_match_rs0.hit !== spill.best.hit) begin
        fail($sformatf("spill hit %b, expected %b", spill_bm_match_rs0.hit, spill.best.hit));
      end else if (spill.best.hit && (spill_bm_match_rs0 !== spill.best)) begin
        fail($sformatf("spill best %h, expected %h", spill_bm_match_rs0, spill.best));
      end
    end

    if (bm_complete_rb0.valid !== outcome.valid) begin
      fail($sformatf("complete valid %b, expected %b", bm_complete_rb0.valid, outcome.valid));
    end else if (outcome.valid) begin
      pac_complete_t seen;
      seen = bm_complete_rb0;
      if (!outcome.check_chain) begin
        seen.chain = '0;
      end
      if (seen !== outcome.value) begin
        fail($sformatf(
             "complete %h, expected %h (status %0d/%0d)",
             seen,
             outcome.value,
             seen.result.status,
             outcome.value.result.status
             ));
      end
      if (outcome.value.recirculate) begin
        next_pass_t next;
        next.entry = outcome.value.entry;
        next.chain = outcome.value.chain;
        next_queue.push_back(next);
      end else begin
        entry_busy[outcome.value.entry] = 1'b0;
        busy_count--;
      end
    end
  endtask

  // DRIVE
  task automatic drive(slot_t ix0, slot_t bk0);
    ks_pass_ix0 = ix0.ix0;
    ix_bm_pass_bk0 = bk0.bk0;
    if (ix0.ix0.kind == PassUpdate) begin
      held_command = ix0.command;
      held_row_data = ix0.row_data;
      hold_until = cycle + Ix0ToBk0;
    end
    if (cycle <= hold_until) begin
      upd_command  = held_command;
      upd_row_data = held_row_data;
    end else begin
      upd_command  = junk_command();
      upd_row_data = random_row_data();
    end
    retire_expect = bk0.bk0.kind == PassUpdate;
  endtask

  task automatic step(slot_t slot);
    pipe_bk0   = pipe_ix1;
    pipe_ix1   = pipe_ix0;
    pipe_ix0   = slot;
    update_ix1 = pipe_ix1.bk0.kind == PassUpdate;
    model_ix0(pipe_ix0);
    model_bk0(pipe_bk0);
    drive(pipe_ix0, pipe_bk0);
    #1;
    if (bm_upd_retire !== retire_expect) begin
      fail($sformatf("retire %b, expected %b", bm_upd_retire, retire_expect));
    end
    check_banks(pipe_bk0);
  endtask

  // A write pin is high for the banks of a row or slot write alone, and a write goes to the
  // command's row whatever row the pass carries.
  task automatic check_banks(slot_t slot);
    pac_pass_t             pass;
    bit                    read;
    logic      [Banks-1:0] write;
    pass = slot.bk0;
    read = ((pass.kind == PassFirst) || (pass.kind == PassNext))
        && !pass.disabled && !pass.error && !pass.skip;
    write = '0;
    if ((pass.kind == PassUpdate)
        && ((slot.command.opcode == OpRowWrite) || (slot.command.opcode == OpSlotWrite))) begin
      write = slot.command.bank_mask;
    end
    if ((bank_write !== write) || (bank_enable !== (write | {Banks{read}}))) begin
      fail($sformatf(
           "bank enables %b writes %b, expected %b %b",
           bank_enable,
           bank_write,
           write | {Banks{read}},
           write
           ));
    end
    for (int b = 0; b < Banks; b++) begin
      if (write[b] && (bank_address[b] !== BankAddrWidth'(slot.command.row))) begin
        fail($sformatf(
             "bank %0d written at row %0d, expected %0d", b, bank_address[b], slot.command.row));
      end
      if (read && (bank_address[b] !== BankAddrWidth'(pass.chain.row))) begin
        fail($sformatf("bank %0d read at row %0d, expected %0d", b, bank_address[b], pass.chain.row
             ));
      end
    end
  endtask

  task automatic clear_pipeline();
    pipe_ix0   = bubble_slot();
    pipe_ix1   = bubble_slot();
    pipe_bk0   = bubble_slot();
    update_ix1 = 1'b0;
    for (int i = 0; i < ExpectDepth; i++) begin
      complete_expect[i].valid = 1'b0;
      spill_expect[i].valid = 1'b0;
    end
    for (int i = 0; i < Entries; i++) begin
      entry_busy[i] = 1'b0;
    end
    busy_count = 0;
    next_queue.delete();
    hold_until = -1;
  endtask

  // Reset asserts after the falling edge. It clears the pipeline and the spill valid bits, and
  // the banks keep their rows. The row or slot write that would be at BK0 in this cycle still
  // lands whole on the edge that ends it, from the select flop and the held command.
  task automatic apply_reset(int cycles);
    slot_t landing;
    landing = pipe_ix1;
    if (landing.bk0.kind != PassUpdate) begin
      landing = bubble_slot();
    end
    clear_pipeline();
    for (int e = 0; e < SpillEntries; e++) begin
      spill_valid_model[e] = 1'b0;
    end
    rst_n = 1'b0;
    ks_pass_ix0 = '0;
    ix_bm_pass_bk0 = '0;
    model_row_write(landing);
    #1;
    check_banks(landing);

    // Junk commands after the first edge, where the select flop is low and nothing may write
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      upd_command  = junk_command();
      upd_row_data = random_row_data();
      if (chance(50)) begin
        upd_command.opcode = chance(50) ? OpRowWrite : OpSlotWrite;
      end
      #1;
      check_banks(bubble_slot());
    end
    rst_n = 1'b1;
  endtask

  // Update slots keep the command held from IX0 to BK0, as the update engine does.
  function automatic bit update_free();
    return cycle > hold_until;
  endfunction

  task automatic traffic_cycle(bit new_keys, bit updates);
    slot_t slot;
    int entry;
    int roll;
    slot = bubble_slot();
    roll = pick(100);
    if (updates && update_free() && (roll < 18)) begin
      int kind;
      kind = pick(100);
      if (kind < 30) begin
        slot = row_write_slot(pick(BucketRows));
      end else if (kind < 55) begin
        slot = slot_write_slot();
      end else if (kind < 85) begin
        slot = spill_write_slot(pick(SpillEntries));
      end else begin
        slot = other_update_slot();
      end
    end else if ((next_queue.size() > 0) && chance(60)) begin
      slot = next_slot(next_queue.pop_front());
    end else if (new_keys && (busy_count < MaxInFlight) && chance(85)) begin
      entry = allocate_entry();
      if (entry >= 0) begin
        slot = first_slot(entry);
      end
    end
    step(slot);
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    check_outputs();
  endtask

  task automatic fill_spill();
    for (int e = 0; e < SpillEntries; e++) begin
      tick();
      step(spill_write_slot(e));
      repeat (Ix0ToBk0) begin
        tick();
        step(bubble_slot());
      end
    end
  endtask

  // DIRECTED RESET CASES
  // Full-width prefixes and single ports, so one key matches this rule and no other
  function automatic pac_rule_t exact_rule(logic [TenantWidth-1:0] tenant);
    pac_rule_t rule;
    rule = random_rule(tenant);
    rule.src_len = PrefixWidth'(AddrWidth);
    rule.dst_len = PrefixWidth'(AddrWidth);
    rule.src_port_hi = rule.src_port_lo;
    rule.dst_port_hi = rule.dst_port_lo;
    rule.proto_any = 1'b0;
    rule.valid = 1'b1;
    return rule;
  endfunction

  function automatic pac_key_t exact_key(pac_rule_t rule);
    pac_key_t key;
    key.tenant = rule.tenant;
    key.src_addr = rule.src_addr;
    key.dst_addr = rule.dst_addr;
    key.src_port = rule.src_port_lo;
    key.dst_port = rule.dst_port_lo;
    key.proto = rule.proto;
    key.tag = 16'($urandom);
    return key;
  endfunction

  function automatic logic [Banks-1:0] slot_banks(logic [Slots-1:0] slots);
    logic [Banks-1:0] mask;
    for (int s = 0; s < Slots; s++) begin
      mask[s*BanksPerSlot+:BanksPerSlot] = {BanksPerSlot{slots[s]}};
    end
    return mask;
  endfunction

  // Exact rules in the slots of the mask, random bits elsewhere
  function automatic slot_t exact_write_slot(pac_opcode_e opcode, int row, logic [Slots-1:0] slots);
    slot_t slot;
    slot = bubble_slot();
    slot.ix0.kind = PassUpdate;
    slot.bk0.kind = PassUpdate;
    slot.command = junk_command();
    slot.command.opcode = opcode;
    slot.command.tenant = pick_tenant();
    slot.command.row = RowWidth'(row);
    slot.command.bank_mask = slot_banks(slots);
    slot.row_data = random_row_data();
    for (int s = 0; s < Slots; s++) begin
      if (slots[s]) begin
        slot.row_data[s*RuleWidth+:RuleWidth] = exact_rule(slot.command.tenant);
      end
    end
    return slot;
  endfunction

  // Clean first pass of a one-row chain
  function automatic slot_t lookup_slot(int row, pac_key_t key);
    slot_t slot;
    int entry;
    entry = allocate_entry();
    slot = claim_first_pass(bubble_slot(), entry, key, row, 1);
    slot.ix0 = slot.bk0;
    slot.ix0.chain = random_pass().chain;
    return slot;
  endfunction

  task automatic issue(slot_t queue[$]);
    foreach (queue[index]) begin
      tick();
      step(queue[index]);
    end
  endtask

  // A full row write lays down known rules, then a second write to the row is at BK0 (stage 0)
  // or at IX1 (stage 1) when reset asserts. Keys of both rule sets then read every slot back.
  task automatic reset_write_case(pac_opcode_e opcode, logic [Slots-1:0] slots, int stage);
    int        row;
    slot_t     kept;
    slot_t     fresh;
    slot_t     queue[$];
    pac_rule_t want;

    // Known rules, then the write caught by the reset
    row = pick(BucketRows);
    kept = exact_write_slot(OpRowWrite, row, '1);
    fresh = exact_write_slot(opcode, row, slots);
    queue.push_back(kept);
    repeat (Ix0ToBk0) begin
      queue.push_back(bubble_slot());
    end
    queue.push_back(fresh);
    repeat (Ix0ToBk0 - 1 - stage) begin
      queue.push_back(bubble_slot());
    end
    issue(queue);
    tick();
    apply_reset(3);
    for (int s = 0; s < Slots; s++) begin
      want = (stage == 0) && slots[s] ? fresh.row_data[s*RuleWidth+:RuleWidth]
                                      : kept.row_data[s*RuleWidth+:RuleWidth];
      if (bucket_model[row][s] !== want) begin
        fail($sformatf("reset case %0d: model row %0d slot %0d is not the expected rule", stage,
                       row, s));
      end
    end

    // Read back
    queue.delete();
    for (int s = 0; s < Slots; s++) begin
      queue.push_back(lookup_slot(row, exact_key(kept.row_data[s*RuleWidth+:RuleWidth])));
      if (slots[s]) begin
        queue.push_back(lookup_slot(row, exact_key(fresh.row_data[s*RuleWidth+:RuleWidth])));
      end
    end
    repeat (Bk0ToRb0 + Ix0ToBk0 + 2) begin
      queue.push_back(bubble_slot());
    end
    issue(queue);
    if (busy_count > 0) begin
      fail($sformatf("reset case %0d: %0d lookups never completed", stage, busy_count));
    end
  endtask

  // TEST SEQUENCE
  int seed;
  int traffic_cycles;
  int drain_cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", traffic_cycles)) begin
      traffic_cycles = 20000;
    end
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    for (int i = 0; i < IndexSpace; i++) begin
      index_live[i] = 0;
    end
    for (int e = 0; e < SpillEntries; e++) begin
      spill_rule_model[e]  = '0;
      spill_owner_model[e] = '0;
      spill_valid_model[e] = 1'b0;
    end
    clear_pipeline();
    upd_command = '0;
    upd_row_data = '0;
    ks_pass_ix0 = '0;
    ix_bm_pass_bk0 = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill every row and spill entry through update slots
    for (int row = 0; row < BucketRows; row++) begin
      tick();
      step(row_write_slot(row));
      repeat (Ix0ToBk0) begin
        tick();
        step(bubble_slot());
      end
    end
    fill_spill();

    // Random traffic with a reset in the middle
    for (int i = 0; i < traffic_cycles; i++) begin
      tick();
      if (i == traffic_cycles / 2) begin
        apply_reset(3);
        fill_spill();
      end else begin
        traffic_cycle(1'b1, 1'b1);
      end
    end

    // Drain every key
    drain_cycles = 0;
    while ((busy_count > 0) && (drain_cycles < DrainLimit)) begin
      tick();
      drain_cycles++;
      traffic_cycle(1'b0, 1'b0);
    end
    if (busy_count > 0) begin
      fail($sformatf("%0d keys never completed", busy_count));
    end
    repeat (SpillLatency + 2) begin
      tick();
      step(bubble_slot());
    end

    // Row and slot writes at BK0 and at IX1 when reset asserts
    for (int index = 0; index < 10; index++) begin
      pac_opcode_e      opcode;
      logic [Slots-1:0] slots;
      opcode = OpRowWrite;
      slots  = '1;
      case (index % 5)
        1: slots = Slots'($urandom_range((1 << Slots) - 2, 1));
        2, 4: begin
          opcode = OpSlotWrite;
          slots  = Slots'(1 << pick(Slots));
        end
        default: ;
      endcase
      reset_write_case(opcode, slots, int'(index % 5 >= 3));
    end

    $display("bucket only %0d, spill only %0d, bucket over spill %0d, spill over bucket %0d",
             count_bucket_only, count_spill_only, count_bucket_beats_spill,
             count_spill_beats_bucket);
    $display("ties won by bucket %0d, by spill %0d, first slot not best %0d",
             count_tie_bucket_wins, count_tie_spill_wins, count_first_slot_not_best);
    $display("miss %0d, disabled %0d, error %0d, skip hit %0d, recirculate %0d, next-pass hit %0d",
             count_miss, count_disabled, count_error, count_skip_hit, count_recirculate,
             count_next_hit);
    $display("winners: full width %0d, over width %0d, wildcard %0d, port edge %0d",
             count_full_width, count_over_width, count_wildcard, count_port_edge);
    $display("tenant rejects %0d, writes: row %0d, slot %0d, spill %0d", count_tenant_reject,
             count_row_writes, count_slot_writes, count_spill_writes);

    // Every case the test is meant to reach must have been reached
    if ((count_bucket_only == 0) || (count_spill_only == 0) || (count_bucket_beats_spill == 0)
        || (count_spill_beats_bucket == 0) || (count_tie_bucket_wins == 0)
        || (count_tie_spill_wins == 0) || (count_miss == 0) || (count_disabled == 0)
        || (count_error == 0) || (count_skip_hit == 0) || (count_recirculate == 0)
        || (count_next_hit == 0) || (count_full_width == 0) || (count_over_width == 0)
        || (count_wildcard == 0) || (count_port_edge == 0) || (count_tenant_reject == 0)
        || (count_first_slot_not_best == 0)) begin
      fail("a stimulus goal was not reached");
    end

    if (errors == 0) begin
      $display("%s variant, seed %0d, %0d cycles", IsV6 ? "V6" : "V4", seed, cycle);
      $display("TEST PASSED tb_match");
    end else begin
      $fatal(1, "TEST FAILED tb_match: %0d errors", errors);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #20_000_000;
    $fatal(1, "TEST FAILED tb_match: watchdog expired at cycle %0d", cycle);
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
