// Key selection and index stage in series, checked against an independent model of both.
module front_pipeline_case
  import pac_pkg::*;
#(
    parameter int BUCKET_ROWS = 512,
    parameter int INDEX_DEPTH = 8192,
    parameter int OPERATIONS = 20000,
    parameter int STREAM = 0
) (
    input  logic clk,
    output logic done,
    output int   failures
);

  localparam int IndexRamAddrWidth = $clog2(INDEX_DEPTH);
  localparam int WidthLimit = IndexRamAddrWidth < IndexWidthMax ? IndexRamAddrWidth : IndexWidthMax;
  localparam int UpdateSpacing = 3;  // upd_command must hold until its marker has left IX0
  localparam int History = 8;
  localparam int RandomBits = 1024;
  localparam int ResetCycles = 4;

  // DUT
  logic                               rst_n;
  pac_tenant_cfg_t [Tenants-1:0]      regs_tenant_cfg;
  pac_epoch_cfg_t  [Tenants-1:0][1:0] regs_epoch_cfg;
  logic            [Tenants-1:0]      regs_active_epoch;
  pac_pass_t                          kb_ks_pass_ks0;
  pac_pass_t                          ks_pass_ix0;
  logic                               ks_update_select_ix0;
  pac_pass_t                          ix_bm_pass_bk0;
  logic                               ix_update_select_bk0;
  pac_update_t                        upd_command;

  pac_key_select u_key_select (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_tenant_cfg     (regs_tenant_cfg),
      .regs_epoch_cfg      (regs_epoch_cfg),
      .regs_active_epoch   (regs_active_epoch),
      .kb_ks_pass_ks0      (kb_ks_pass_ks0),
      .ks_pass_ix0         (ks_pass_ix0),
      .ks_update_select_ix0(ks_update_select_ix0)
  );

  pac_index_stage #(
      .BUCKET_ROWS(BUCKET_ROWS),
      .INDEX_DEPTH(INDEX_DEPTH)
  ) u_index_stage (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ks_pass_ix0         (ks_pass_ix0),
      .ks_update_select_ix0(ks_update_select_ix0),
      .upd_command         (upd_command),
      .ix_bm_pass_bk0      (ix_bm_pass_bk0),
      .ix_update_select_bk0(ix_update_select_bk0)
  );

  // MODEL STATE
  typedef struct {
    pac_pass_t pass;
    bit check_address;  // enabled tenant with a valid set
    bit check_chain;  // valid entry inside BUCKET_ROWS
    bit ram_enable;
    bit ram_write;
    int write_address;  // index write of an update marker, -1 for none
    pac_index_entry_t overwritten;  // model entry before the write, restored if reset drops it
    bit overwritten_known;
  } expect_t;

  pac_index_entry_t index_model       [INDEX_DEPTH];
  bit               index_known       [INDEX_DEPTH];
  expect_t          expect_ix0        [    History];
  expect_t          expect_bk0        [    History];

  int               count_first;
  int               count_disabled;
  int               count_set_error;
  int               count_skip;
  int               count_chain_error;
  int               count_chain;
  int               count_index_write;
  int               count_other_write;
  int               count_next;
  int               count_hit_recent;
  int               cycle;
  int               last_update_cycle;
  int               target_tenant;
  int               target_address;
  bit               target_valid;

  // RANDOM VALUES
  function automatic logic [RandomBits-1:0] random_bits();
    logic [RandomBits-1:0] bits;
    for (int chunk = 0; chunk < RandomBits / 32; chunk++) begin
      bits[chunk*32+:32] = $urandom();
    end
    return bits;
  endfunction

  function automatic pac_pass_t random_pass(pac_pass_kind_e kind);
    logic      [RandomBits-1:0] bits;
    pac_pass_t                  pass;
    bits = random_bits();
    pass = bits[$bits(pac_pass_t)-1:0];
    pass.kind = kind;
    pass.tenant = pass.key.tenant;
    return pass;
  endfunction

  function automatic pac_index_entry_t random_entry();
    pac_index_entry_t entry;
    int choice;
    entry.valid = $urandom_range(99) < 85;
    choice = int'($urandom_range(99));
    if (choice < 80) begin
      entry.length = ChainWidth'($urandom_range(MaxChain, 1));
    end else begin
      entry.length = ChainWidth'($urandom_range(7));
    end
    choice = int'($urandom_range(99));
    if (choice < 70) begin
      entry.pointer = RowWidth'($urandom_range(BUCKET_ROWS - 1));
    end else if (choice < 90) begin
      entry.pointer = RowWidth'(BUCKET_ROWS - 1 - int'($urandom_range(MaxChain)));
    end else begin
      entry.pointer = RowWidth'($urandom());
    end
    return entry;
  endfunction

  function automatic pac_epoch_cfg_t random_epoch_cfg();
    pac_epoch_cfg_t cfg;
    int width;
    width = int'($urandom_range(WidthLimit, IndexWidthMin));
    cfg.valid = $urandom_range(99) < 90;
    cfg.width = IndexWidthFieldWidth'(width);
    cfg.base = IndexAddrWidth'(int'($urandom_range((INDEX_DEPTH >> width) - 1)) << width);
    for (int select = 0; select < SelectBits; select++) begin
      cfg.position[select] = SelectPositionWidth'($urandom_range(SelectSpace - 1));
    end
    return cfg;
  endfunction

  function automatic void randomize_tenant(int tenant);
    logic [RandomBits-1:0] bits;
    bits = random_bits();
    regs_tenant_cfg[tenant] = bits[$bits(pac_tenant_cfg_t)-1:0];
    regs_tenant_cfg[tenant].enable = $urandom_range(99) < 80;
    regs_active_epoch[tenant] = 1'($urandom_range(1));
    regs_epoch_cfg[tenant][0] = random_epoch_cfg();
    regs_epoch_cfg[tenant][1] = random_epoch_cfg();
  endfunction

  // Set the key bits that the tenant's active set selects to the low bits of
  // an index address, so the key lands on a chosen entry.
  function automatic pac_key_t aim_key(pac_key_t key, int tenant, int address);
    pac_epoch_cfg_t cfg;
    int             position;
    cfg = regs_epoch_cfg[tenant][regs_active_epoch[tenant]];
    for (int select = 0; select < int'(cfg.width); select++) begin
      position = int'(cfg.position[select]);
      if (position < AddrWidth) begin
        key.dst_addr[position] = address[select];
      end else begin
        key.src_addr[position-AddrWidth] = address[select];
      end
    end
    return key;
  endfunction

  // REFERENCE
  function automatic void model_slot(input pac_pass_t pass, output expect_t at_ix0,
                                     output expect_t at_bk0);
    pac_epoch_cfg_t   cfg;
    logic             epoch;
    logic             enabled;
    logic             key_bit;
    int               position;
    int               address;
    int               chain_end;
    pac_index_entry_t entry;

    at_ix0 = empty_slot();
    at_ix0.pass = pass;

    if (pass.kind == PassFirst) begin
      epoch = regs_active_epoch[pass.tenant];
      cfg = regs_epoch_cfg[pass.tenant][epoch];
      enabled = regs_tenant_cfg[pass.tenant].enable;
      address = int'(cfg.base);
      for (int select = 0; select < int'(cfg.width); select++) begin
        position = int'(cfg.position[select]);
        key_bit = position < AddrWidth ? pass.key.dst_addr[position]
                                       : pass.key.src_addr[position-AddrWidth];
        if (key_bit) begin
          address = address | (1 << select);
        end
      end
      at_ix0.pass.disabled = !enabled;
      at_ix0.pass.error = enabled && !cfg.valid;
      at_ix0.pass.skip = 1'b0;
      at_ix0.pass.chain.epoch = epoch;
      at_ix0.pass.index_address = IndexAddrWidth'(address);
      at_ix0.check_address = enabled && cfg.valid;
      count_first++;
      if (!enabled) begin
        count_disabled++;
      end else if (!cfg.valid) begin
        count_set_error++;
      end
    end else if (pass.kind == PassNext) begin
      count_next++;
    end

    at_bk0 = at_ix0;
    if (pass.kind == PassFirst && at_ix0.check_address) begin
      address = int'(at_ix0.pass.index_address);
      entry   = index_model[address];
      if (!index_known[address]) begin
        failures++;
        $error("model: first pass reads unwritten index entry %0d", address);
      end
      chain_end = int'(entry.pointer) + int'(entry.length);
      at_bk0.ram_enable = 1'b1;
      at_bk0.pass.skip = !entry.valid;
      at_bk0.pass.error = entry.valid
          && (entry.length == 0 || int'(entry.length) > MaxChain || chain_end > BUCKET_ROWS);
      if (entry.valid && !at_bk0.pass.error) begin
        at_bk0.check_chain = 1'b1;
        at_bk0.pass.chain.row = entry.pointer;
        at_bk0.pass.chain.rows_left = RowsLeftWidth'(int'(entry.length) - 1);
        count_chain++;
      end else if (entry.valid) begin
        count_chain_error++;
      end else begin
        count_skip++;
      end
      if (target_valid && address == target_address) begin
        count_hit_recent++;
      end
    end
    at_ix0.ram_enable = at_bk0.ram_enable;
  endfunction

  function automatic void model_update(pac_update_t command, inout expect_t at_ix0);
    if (command.opcode == OpIndexWrite) begin
      at_ix0.write_address = int'(command.index_address);
      at_ix0.overwritten = index_model[int'(command.index_address)];
      at_ix0.overwritten_known = index_known[int'(command.index_address)];
      index_model[int'(command.index_address)] = command.index_entry;
      index_known[int'(command.index_address)] = 1'b1;
      at_ix0.ram_enable = 1'b1;
      at_ix0.ram_write = 1'b1;
      count_index_write++;
    end else begin
      count_other_write++;
    end
  endfunction

  // COMPARISON
  function automatic void compare(string stage, pac_pass_t actual, expect_t expected,
                                  bit after_index);
    pac_pass_t want;
    bit        bad;
    want = expected.pass;
    bad  = 1'b0;
    if (actual.kind !== want.kind) begin
      bad = 1'b1;
    end else if (want.kind == PassNext || want.kind == PassUpdate) begin
      bad = actual !== want;
    end else if (want.kind == PassFirst) begin
      bad = actual.entry !== want.entry || actual.tenant !== want.tenant
         || actual.generation !== want.generation || actual.source !== want.source
         || actual.rob_slot !== want.rob_slot || actual.key !== want.key
         || actual.disabled !== want.disabled || actual.error !== want.error
         || actual.skip !== want.skip || actual.chain.epoch !== want.chain.epoch
         || actual.chain.spill !== want.chain.spill;
      if (expected.check_address && actual.index_address !== want.index_address) begin
        bad = 1'b1;
      end
      if (!after_index && actual.chain !== want.chain) begin
        bad = 1'b1;
      end
      if (after_index && expected.check_chain
          && (actual.chain.row !== want.chain.row
              || actual.chain.rows_left !== want.chain.rows_left)) begin
        bad = 1'b1;
      end
    end
    if (bad) begin
      failures++;
      $error("%s cycle %0d: got %p, expected %p", stage, cycle, actual, want);
    end
  endfunction

  function automatic expect_t empty_slot();
    expect_t slot;
    slot.pass = '0;
    slot.pass.kind = PassNone;
    slot.check_address = 1'b0;
    slot.check_chain = 1'b0;
    slot.ram_enable = 1'b0;
    slot.ram_write = 1'b0;
    slot.write_address = -1;
    slot.overwritten = '0;
    slot.overwritten_known = 1'b0;
    return slot;
  endfunction

  function automatic void clear_history();
    for (int slot = 0; slot < History; slot++) begin
      expect_ix0[slot] = empty_slot();
      expect_bk0[slot] = empty_slot();
    end
  endfunction

  // ONE CYCLE
  // Outputs are checked at the falling edge, then the next slot is driven.
  task automatic step(pac_pass_t pass, bit update, pac_update_t command, int reconfigure = -1);
    expect_t at_ix0;
    expect_t at_bk0;
    expect_t seen;

    @(negedge clk);
    compare("ks_pass_ix0", ks_pass_ix0, expect_ix0[(cycle-Ks0ToIx0)%History], 1'b0);
    compare("ix_bm_pass_bk0", ix_bm_pass_bk0, expect_bk0[(cycle-Ks0ToIx0-Ix0ToBk0)%History], 1'b1);
    seen = expect_ix0[(cycle-Ks0ToIx0)%History];

    // Index RAM pins
    if (u_index_stage.u_index_ram.enable !== seen.ram_enable
        || u_index_stage.u_index_ram.write !== seen.ram_write) begin
      failures++;
      $error("index RAM cycle %0d: enable %b write %b, expected %b %b", cycle,
             u_index_stage.u_index_ram.enable, u_index_stage.u_index_ram.write, seen.ram_enable,
             seen.ram_write);
    end
    if (seen.ram_write
        && u_index_stage.u_index_ram.address !== IndexRamAddrWidth'(seen.write_address)) begin
      failures++;
      $error("index RAM cycle %0d: write at %0d, expected %0d", cycle,
             u_index_stage.u_index_ram.address, seen.write_address);
    end
    check_selects(seen.pass.kind, expect_bk0[(cycle-Ks0ToIx0-Ix0ToBk0)%History].pass.kind);

    if (reconfigure >= 0) begin
      randomize_tenant(reconfigure);
    end
    model_slot(pass, at_ix0, at_bk0);
    if (update) begin
      upd_command = command;
      model_update(command, at_ix0);
      at_bk0.ram_enable = at_ix0.ram_enable;
      last_update_cycle = cycle;
    end
    expect_ix0[cycle%History] = at_ix0;
    expect_bk0[cycle%History] = at_bk0;
    kb_ks_pass_ks0 = pass;
    cycle++;
  endtask

  // The address selects follow the slot kinds of IX0 and BK0
  function automatic void check_selects(pac_pass_kind_e kind_ix0, pac_pass_kind_e kind_bk0);
    if (ks_update_select_ix0 !== (kind_ix0 == PassUpdate)
        || ix_update_select_bk0 !== (kind_bk0 == PassUpdate)) begin
      failures++;
      $error("cycle %0d: address selects %b %b for slot kinds %0d %0d", cycle,
             ks_update_select_ix0, ix_update_select_bk0, kind_ix0, kind_bk0);
    end
  endfunction

  function automatic pac_update_t random_command();
    pac_update_t command;
    command.opcode = random_opcode();
    command.tenant = TenantWidth'($urandom());
    command.row = RowWidth'($urandom());
    command.bank_mask = Banks'($urandom());
    command.spill_entry = SpillEntryWidth'($urandom());
    command.index_entry = random_entry();
    command.index_address = IndexAddrWidth'(update_address());
    return command;
  endfunction

  function automatic pac_opcode_e random_opcode();
    int choice;
    choice = int'($urandom_range(99));
    if (choice < 75) begin
      return OpIndexWrite;
    end else if (choice < 85) begin
      return OpRowWrite;
    end else if (choice < 95) begin
      return OpSlotWrite;
    end
    return OpSpillWrite;
  endfunction

  // Most writes go into a tenant's active region and are remembered, so that
  // later keys can be aimed at the entry just written.
  function automatic int update_address();
    int             tenant;
    pac_epoch_cfg_t cfg;
    if ($urandom_range(99) < 60) begin
      tenant = int'($urandom_range(Tenants - 1));
      cfg = regs_epoch_cfg[tenant][regs_active_epoch[tenant]];
      target_tenant = tenant;
      target_address = int'(cfg.base) | int'($urandom_range((1 << int'(cfg.width)) - 1));
      target_valid = 1'b1;
      return target_address;
    end
    return int'($urandom_range(INDEX_DEPTH - 1));
  endfunction

  task automatic idle(int cycles);
    for (int count = 0; count < cycles; count++) begin
      step(random_pass(PassNone), 1'b0, upd_command);
    end
  endtask

  // Reset asserts after the falling edge. The index write at IX0 still lands on the edge that
  // ends the cycle, while the writes of younger markers are lost, so the model takes those back.
  task automatic apply_reset();
    expect_t landing;
    expect_t lost;
    bit      missed;
    @(negedge clk);
    rst_n = 1'b0;
    landing = expect_ix0[(cycle-Ks0ToIx0)%History];
    #1;
    missed = u_index_stage.u_index_ram.enable !== 1'b1 || u_index_stage.u_index_ram.write !== 1'b1
          || u_index_stage.u_index_ram.address !== IndexRamAddrWidth'(landing.write_address);
    if (landing.ram_write && missed) begin
      failures++;
      $error("index RAM in reset cycle %0d: enable %b write %b at %0d, expected the write at %0d",
             cycle, u_index_stage.u_index_ram.enable, u_index_stage.u_index_ram.write,
             u_index_stage.u_index_ram.address, landing.write_address);
    end

    for (int age = 1; age < Ks0ToIx0; age++) begin
      lost = expect_ix0[(cycle-age)%History];
      if (lost.write_address >= 0) begin
        index_model[lost.write_address] = lost.overwritten;
        index_known[lost.write_address] = lost.overwritten_known;
      end
    end
    clear_history();
    kb_ks_pass_ks0 = random_pass(PassNone);
    repeat (ResetCycles) begin
      @(negedge clk);
      if (ks_pass_ix0.kind !== PassNone || ix_bm_pass_bk0.kind !== PassNone) begin
        failures++;
        $error("pipeline slot not empty in reset");
      end
      check_selects(PassNone, PassNone);
    end
    rst_n = 1'b1;
  endtask

  // DIRECTED RESET CASES
  // Distinct select positions, so that a key can be aimed at every entry of the region
  function automatic void aimable_tenant(int tenant);
    pac_epoch_cfg_t cfg;
    int             offset;
    cfg = random_epoch_cfg();
    cfg.valid = 1'b1;
    offset = int'($urandom_range(SelectSpace - 1));
    for (int select = 0; select < SelectBits; select++) begin
      cfg.position[select] = SelectPositionWidth'((offset + select) % SelectSpace);
    end
    regs_tenant_cfg[tenant].enable = 1'b1;
    regs_epoch_cfg[tenant][regs_active_epoch[tenant]] = cfg;
  endfunction

  // Valid chain inside the rows, unlike the other entry in pointer and length
  function automatic pac_index_entry_t chain_entry(pac_index_entry_t other);
    pac_index_entry_t entry;
    do begin
      entry.valid = 1'b1;
      entry.length = ChainWidth'($urandom_range(MaxChain, 1));
      entry.pointer = RowWidth'($urandom_range(BUCKET_ROWS - int'(entry.length)));
    end while (entry.length == other.length || entry.pointer == other.pointer);
    return entry;
  endfunction

  // The second of two index writes to one entry is at IX0 (stage 0) or at KS1 (stage 1) when
  // reset asserts. A first pass aimed at the entry then reads it back.
  task automatic reset_write_case(int stage);
    int               tenant;
    int               address;
    pac_epoch_cfg_t   cfg;
    pac_update_t      command;
    pac_index_entry_t kept;
    pac_index_entry_t fresh;
    pac_index_entry_t want;
    pac_pass_t        pass;
    expect_t          lookup;

    tenant = int'($urandom_range(Tenants - 1));
    aimable_tenant(tenant);
    cfg = regs_epoch_cfg[tenant][regs_active_epoch[tenant]];
    address = int'(cfg.base) | int'($urandom_range((1 << int'(cfg.width)) - 1));

    // Entry before the reset
    kept = chain_entry(index_model[address]);
    command = random_command();
    command.opcode = OpIndexWrite;
    command.index_address = IndexAddrWidth'(address);
    command.index_entry = kept;
    step(random_pass(PassUpdate), 1'b1, command);
    idle(UpdateSpacing);

    // Write caught by the reset
    fresh = chain_entry(kept);
    command.index_entry = fresh;
    step(random_pass(PassUpdate), 1'b1, command);
    idle(Ks0ToIx0 - 1 - stage);
    apply_reset();
    want = stage == 0 ? fresh : kept;
    if (!index_known[address] || index_model[address] !== want) begin
      failures++;
      $error("reset case %0d: model holds %p at %0d, expected %p", stage, index_model[address],
             address, want);
    end

    // Read back
    pass = random_pass(PassFirst);
    pass.key = aim_key(pass.key, tenant, address);
    pass.key.tenant = TenantWidth'(tenant);
    pass.tenant = TenantWidth'(tenant);
    step(pass, 1'b0, upd_command);
    lookup = expect_bk0[(cycle-1)%History];
    if (!lookup.check_chain || int'(lookup.pass.index_address) != address) begin
      failures++;
      $error("reset case %0d: first pass reads %0d, expected a chain at %0d", stage,
             lookup.pass.index_address, address);
    end
    idle(Ks0ToIx0 + Ix0ToBk0);
  endtask

  // PHASES
  initial begin
    int          seed;
    int          choice;
    int          tenant;
    pac_pass_t   pass;
    pac_update_t command;
    int          reset_at;
    int          reconfigure;

    done = 1'b0;
    failures = 0;
    cycle = History;
    last_update_cycle = 0;
    target_valid = 1'b0;
    target_tenant = 0;
    target_address = 0;
    count_first = 0;
    count_disabled = 0;
    count_set_error = 0;
    count_skip = 0;
    count_chain_error = 0;
    count_chain = 0;
    count_index_write = 0;
    count_other_write = 0;
    count_next = 0;
    count_hit_recent = 0;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed * 977 + STREAM);

    rst_n = 1'b0;
    kb_ks_pass_ks0 = random_pass(PassNone);
    upd_command = '0;
    for (int index = 0; index < Tenants; index++) begin
      randomize_tenant(index);
    end
    clear_history();
    apply_reset();

    // Fill every index entry, with next passes and bubbles between the writes.
    for (int address = 0; address < INDEX_DEPTH; address++) begin
      command = random_command();
      command.opcode = OpIndexWrite;
      command.index_address = IndexAddrWidth'(address);
      step(random_pass(PassUpdate), 1'b1, command);
      for (int gap = 1; gap < UpdateSpacing; gap++) begin
        step(random_pass($urandom_range(1) != 0 ? PassNext : PassNone), 1'b0, upd_command);
      end
    end
    target_valid = 1'b0;

    // Mixed traffic with configuration changes and one reset.
    reset_at = OPERATIONS / 2;
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      if (operation == reset_at) begin
        apply_reset();
      end
      reconfigure = -1;
      if ($urandom_range(999) < 5) begin
        reconfigure = int'($urandom_range(Tenants - 1));
      end
      choice = int'($urandom_range(99));
      if (cycle - last_update_cycle >= UpdateSpacing && choice < 15) begin
        step(random_pass(PassUpdate), 1'b1, random_command(), reconfigure);
      end else if (choice < 65) begin
        pass = random_pass(PassFirst);
        if (target_valid && $urandom_range(99) < 40) begin
          tenant = target_tenant;
          pass.key = aim_key(pass.key, tenant, target_address);
          pass.key.tenant = TenantWidth'(tenant);
          pass.tenant = TenantWidth'(tenant);
        end
        step(pass, 1'b0, upd_command, reconfigure);
      end else if (choice < 85) begin
        step(random_pass(PassNext), 1'b0, upd_command, reconfigure);
      end else begin
        step(random_pass(PassNone), 1'b0, upd_command, reconfigure);
      end
    end
    idle(History);

    // Index write at IX0 and at KS1 when reset asserts
    for (int round = 0; round < 4; round++) begin
      reset_write_case(0);
      reset_write_case(1);
    end

    $display("pipeline %0d/%0d: %0d first passes, %0d disabled, %0d set errors, %0d skips,",
             BUCKET_ROWS, INDEX_DEPTH, count_first, count_disabled, count_set_error, count_skip);
    $display("pipeline %0d/%0d: %0d chain errors, %0d chains, %0d next passes, %0d index writes,",
             BUCKET_ROWS, INDEX_DEPTH, count_chain_error, count_chain, count_next,
             count_index_write);
    $display("pipeline %0d/%0d: %0d other update markers, %0d reads of a just written entry",
             BUCKET_ROWS, INDEX_DEPTH, count_other_write, count_hit_recent);
    if (count_disabled == 0 || count_set_error == 0 || count_skip == 0 || count_chain_error == 0
        || count_chain == 0 || count_other_write == 0 || count_hit_recent == 0) begin
      failures++;
      $error("pipeline %0d/%0d: a class of first pass or update was never exercised", BUCKET_ROWS,
             INDEX_DEPTH);
    end
    done = 1'b1;
  end

endmodule
