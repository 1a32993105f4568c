// Unit testbench of the update engine against a command-level model.
module tb_update_engine;
  import pac_pkg::*;

  parameter int BUCKET_ROWS = 512;
  parameter int INDEX_DEPTH = 8192;

  localparam int WatchdogCycles = 600000;
  localparam int ErrorLimit = 20;
  localparam int DrainCycles = 4000;
  localparam int CommandBits = UpdateMaxBeats * UpdateDataWidth;
  localparam int RandomPhases = 12;
  localparam int CommandsPerPhase = 300;
  localparam int RetireDelayMax = 10;
  localparam int GrantToRetire = 6;  // SC0 to BK0
  localparam int SlotSpacingMin = 7;  // cycles between slots, whatever UPDATE_GAP says
  localparam int SpacingCommands = 24;
  localparam int UpdateGapMax = 64;

  // FAULTS A COMMAND CAN CARRY
  typedef enum int {
    FaultNone,
    FaultOpcode,
    FaultEarlyLast,
    FaultMissingLast,
    FaultCut,
    FaultStray,
    FaultTenant,
    FaultRange,
    FaultRegion,
    FaultKinds
  } fault_e;

  typedef struct {
    logic [UpdateDataWidth-1:0] data;
    logic                       last;
    logic                       user;
  } beat_t;

  typedef struct {
    logic                    control;
    pac_control_e            kind;
    logic [TenantWidth-1:0]  tenant;
    pac_update_t             command;
    logic [RowDataWidth-1:0] row_data;
  } expected_t;

  // CLOCK
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DEVICE UNDER TEST
  logic                                      update_tvalid;
  logic                                      update_tready;
  logic           [UpdateDataWidth-1:0]      update_tdata;
  logic                                      update_tlast;
  logic                                      update_tuser;
  pac_epoch_cfg_t [        Tenants-1:0][1:0] regs_epoch_cfg;
  logic                                      upd_sched_slot_request;
  logic           [    TenantWidth-1:0]      upd_sched_slot_tenant;
  logic                                      sched_upd_slot_grant_sc0;
  logic                                      upd_sched_control_valid;
  pac_control_e                              upd_sched_control_kind;
  logic           [    TenantWidth-1:0]      upd_sched_control_tenant;
  logic                                      sched_upd_control_ready;
  logic                                      bm_upd_retire;
  pac_update_t                               upd_command;
  logic           [   RowDataWidth-1:0]      upd_row_data;
  logic           [        ErrBits-1:0]      upd_regs_error;

  pac_update_engine #(
      .BUCKET_ROWS(BUCKET_ROWS),
      .INDEX_DEPTH(INDEX_DEPTH)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .update_tvalid           (update_tvalid),
      .update_tready           (update_tready),
      .update_tdata            (update_tdata),
      .update_tlast            (update_tlast),
      .update_tuser            (update_tuser),
      .regs_epoch_cfg          (regs_epoch_cfg),
      .upd_sched_slot_request  (upd_sched_slot_request),
      .upd_sched_slot_tenant   (upd_sched_slot_tenant),
      .sched_upd_slot_grant_sc0(sched_upd_slot_grant_sc0),
      .upd_sched_control_valid (upd_sched_control_valid),
      .upd_sched_control_kind  (upd_sched_control_kind),
      .upd_sched_control_tenant(upd_sched_control_tenant),
      .sched_upd_control_ready (sched_upd_control_ready),
      .bm_upd_retire           (bm_upd_retire),
      .upd_command             (upd_command),
      .upd_row_data            (upd_row_data),
      .upd_regs_error          (upd_regs_error)
  );

  // MODEL STATE
  beat_t send_queue[$];
  logic [UpdateDataWidth-1:0] open_beats[$];  // beats of the command being received
  bit discarding;
  logic [ErrBits-1:0] expected_errors[$];
  expected_t expected_commands[$];

  // KNOBS
  int unsigned valid_percent;
  int unsigned grant_percent;
  int unsigned ready_percent;
  int unsigned retire_delay_min;
  int unsigned retire_delay_max;
  int unsigned update_gap;

  // SCHEDULER MODEL STATE
  bit slot_in_flight;
  int unsigned retire_countdown;
  pac_update_t flight_command;
  logic [RowDataWidth-1:0] flight_row_data;
  bit stream_holding;
  int last_grant_cycle;
  bit record_grants;
  int grant_cycles[$];

  // RESET STATE
  bit command_issued;  // since the last reset
  bit payload_held;  // no command issued yet since the last reset
  pac_update_t reset_command;
  logic [RowDataWidth-1:0] reset_row_data;

  // STATISTICS
  int unsigned cycle;
  int unsigned errors;
  int unsigned resets;
  int unsigned opcodes_issued[16];
  int unsigned error_bits_seen[ErrBits];
  int unsigned faults_sent[FaultKinds];
  int unsigned commands_sent;
  int unsigned first_cycle_beats;

  // FUNCTIONS
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  task automatic report_error(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) $fatal(1, "TEST FAILED tb_update_engine: %0d errors", errors);
  endtask

  function automatic int command_beats(int opcode);
    case (opcode)
      1: return 7;
      2, 4: return IsV6 ? 2 : 1;
      default: return 1;
    endcase
  endfunction

  function automatic bit opcode_known(int opcode);
    return opcode >= 1 && opcode <= 6;
  endfunction

  function automatic logic [CommandBits-1:0] random_bits();
    logic [CommandBits-1:0] bits;
    for (int word = 0; word < CommandBits / 32; word++) bits[word*32+:32] = $urandom();
    return bits;
  endfunction

  function automatic int unsigned rule_tenant_lsb(int slot);
    pac_rule_t probe;
    probe = '0;
    probe.tenant = '1;
    for (int bit_index = 0; bit_index < RuleWidth; bit_index++) begin
      if (probe[bit_index]) return slot * RuleWidth + bit_index;
    end
    return 0;
  endfunction

  // MODEL OF THE COMMAND CHECKS
  function automatic bit inside_region(int tenant, int address);
    bit found;
    found = 1'b0;
    for (int epoch = 0; epoch < 2; epoch++) begin
      if (regs_epoch_cfg[tenant][epoch].valid
          && address >= int'(regs_epoch_cfg[tenant][epoch].base)
          && address < int'(regs_epoch_cfg[tenant][epoch].base)
                       + (1 << regs_epoch_cfg[tenant][epoch].width)) begin
        found = 1'b1;
      end
    end
    return found && address < INDEX_DEPTH;
  endfunction

  task automatic evaluate_command(bit last);
    logic      [      CommandBits-1:0] bits;
    logic      [     RowDataWidth-1:0] payload;
    logic      [UpdateHeaderWidth-1:0] header;
    logic      [          ErrBits-1:0] found;
    pac_rule_t                         rule;
    expected_t                         item;
    int                                opcode;
    int                                tenant;
    int                                target;
    int                                slot;
    int                                pointer;
    int                                length;
    int                                rules;

    bits = '0;
    foreach (open_beats[beat]) bits[beat*UpdateDataWidth+:UpdateDataWidth] = open_beats[beat];
    header = bits[UpdateHeaderWidth-1:0];
    payload = bits[UpdateHeaderWidth+:RowDataWidth];
    opcode = int'(header[3:0]);
    tenant = int'(header[7:4]);
    target = int'(header[31:16]);
    slot = int'(header[34:32]);
    pointer = int'(header[47:32]);
    length = int'(header[50:48]);
    found = '0;

    if (!opcode_known(opcode)) found[ErrOpcode] = 1'b1;
    if (open_beats.size() != command_beats(opcode) || !last) found[ErrLength] = 1'b1;
    if (found == '0) begin
      rules = (opcode == 1) ? Slots : (opcode == 2 || opcode == 4) ? 1 : 0;
      for (int index = 0; index < rules; index++) begin
        rule = payload[index*RuleWidth+:RuleWidth];
        if (int'(rule.tenant) != tenant) found[ErrTenant] = 1'b1;
      end
      case (opcode)
        1: if (target >= BUCKET_ROWS) found[ErrRange] = 1'b1;
        2: if (target >= BUCKET_ROWS || slot >= Slots) found[ErrRange] = 1'b1;
        3: begin
          if (!inside_region(tenant, target)) found[ErrRegion] = 1'b1;
          if (header[51] && (length == 0 || length > 4 || pointer + length > BUCKET_ROWS)) begin
            found[ErrRange] = 1'b1;
          end
        end
        4: if (int'(header[23:16]) >= SpillEntries) found[ErrRange] = 1'b1;
        default: ;
      endcase
    end

    if (found != '0) begin
      expected_errors.push_back(found);
      return;
    end

    item.control = opcode == 5 || opcode == 6;
    item.kind = (opcode == 5) ? ControlFlip : ControlFence;
    item.tenant = TenantWidth'(tenant);
    item.command = '0;
    item.command.opcode = pac_opcode_e'(opcode);
    item.command.tenant = TenantWidth'(tenant);
    item.row_data = '0;
    rule = payload[RuleWidth-1:0];
    case (opcode)
      1: begin
        item.command.row = RowWidth'(target);
        item.command.bank_mask = '1;
        item.row_data = payload;
      end
      2: begin
        item.command.row = RowWidth'(target);
        for (int bank = 0; bank < Banks; bank++) begin
          item.command.bank_mask[bank] = (bank >> (BanksPerSlot - 1)) == slot;
        end
        item.row_data[slot*RuleWidth+:RuleWidth] = rule;
      end
      3: begin
        item.command.index_address = IndexAddrWidth'(target);
        item.command.index_entry.valid = header[51];
        item.command.index_entry.length = ChainWidth'(length);
        item.command.index_entry.pointer = RowWidth'(pointer);
      end
      4: begin
        item.command.spill_entry = SpillEntryWidth'(header[23:16]);
        item.row_data[RuleWidth-1:0] = rule;
      end
      default: ;
    endcase
    expected_commands.push_back(item);
  endtask

  // Stream rules: a first beat opens a command and cuts any open one, a last beat or
  // the expected beat count closes it, and stray beats are discarded up to a last beat.
  task automatic model_beat(beat_t beat);
    int needed;
    if (beat.user) begin
      if (open_beats.size() != 0) expected_errors.push_back(ErrBits'(1) << ErrLength);
      open_beats.delete();
      discarding = 1'b0;
      open_beats.push_back(beat.data);
    end else if (open_beats.size() != 0) begin
      open_beats.push_back(beat.data);
    end else if (discarding) begin
      if (beat.last) discarding = 1'b0;
      return;
    end else begin
      expected_errors.push_back(ErrBits'(1) << ErrFraming);
      discarding = !beat.last;
      return;
    end

    needed = command_beats(int'(open_beats[0][3:0]));
    if (open_beats.size() == needed || beat.last) begin
      evaluate_command(beat.last);
      open_beats.delete();
      discarding = !beat.last;
    end
  endtask

  task automatic clear_model();
    open_beats.delete();
    discarding = 1'b0;
    expected_errors.delete();
    expected_commands.delete();
    slot_in_flight   = 1'b0;
    retire_countdown = 0;
    stream_holding   = 1'b0;
    last_grant_cycle = -UpdateGapMax;
  endtask

  // COMMAND GENERATOR
  task automatic push_beats(logic [CommandBits-1:0] bits, int count, int last_at, bit first_user);
    beat_t beat;
    for (int index = 0; index < count; index++) begin
      beat.data = bits[index*UpdateDataWidth+:UpdateDataWidth];
      beat.user = first_user && index == 0;
      beat.last = index == last_at;
      send_queue.push_back(beat);
    end
  endtask

  task automatic push_stray();
    int count;
    count = $urandom_range(3, 1);
    push_beats(random_bits(), count, chance(80) ? count - 1 : -1, 1'b0);
  endtask

  function automatic int pick_opcode();
    case ($urandom_range(
        11, 0
    ))
      0, 1, 2: return 1;
      3, 4: return 2;
      5, 6: return 3;
      7, 8: return 4;
      9: return 5;
      default: return 6;
    endcase
  endfunction

  task automatic add_command(int opcode, fault_e fault);
    logic      [CommandBits-1:0] bits;
    pac_rule_t                   rule;
    int                          tenant;
    int                          beats;
    int                          rules;
    int                          length;
    int                          pointer;
    int                          epoch;
    int                          sent;

    bits   = random_bits();
    tenant = $urandom_range(Tenants - 1, 0);
    if (fault == FaultOpcode) opcode = chance(30) ? 0 : $urandom_range(15, 7);
    bits[3:0] = 4'(opcode);
    bits[7:4] = 4'(tenant);

    // rule tenants follow the header unless the fault says otherwise
    rules = (opcode == 1) ? Slots : (opcode == 2 || opcode == 4) ? 1 : 0;
    for (int index = 0; index < rules; index++) begin
      rule = bits[UpdateHeaderWidth+index*RuleWidth+:RuleWidth];
      rule.tenant = TenantWidth'(tenant);
      bits[UpdateHeaderWidth+index*RuleWidth+:RuleWidth] = rule;
    end
    if (fault == FaultTenant && rules != 0) begin
      int index;
      index = $urandom_range(rules - 1, 0);
      rule = bits[UpdateHeaderWidth+index*RuleWidth+:RuleWidth];
      rule.tenant = TenantWidth'(tenant + $urandom_range(Tenants - 1, 1));
      bits[UpdateHeaderWidth+index*RuleWidth+:RuleWidth] = rule;
    end

    case (opcode)
      1, 2: begin
        bits[31:16] = (fault == FaultRange && (opcode == 1 || IsV6 == 1'b0 || chance(50))) ?
            16'($urandom_range(65535, BUCKET_ROWS)) : 16'($urandom_range(BUCKET_ROWS - 1, 0));
        if (opcode == 2) begin
          bits[34:32] = (fault == FaultRange && IsV6 && int'(bits[31:16]) < BUCKET_ROWS)
              ? 3'($urandom_range(7, Slots)) : 3'($urandom_range(Slots - 1, 0));
        end
      end
      3: begin
        epoch = $urandom_range(1, 0);
        if (!regs_epoch_cfg[tenant][epoch].valid) epoch = 1 - epoch;
        if (fault == FaultRegion || !regs_epoch_cfg[tenant][epoch].valid) begin
          bits[31:16] = 16'($urandom());
        end else begin
          bits[31:16] = regs_epoch_cfg[tenant][epoch].base |
              16'($urandom_range((1 << regs_epoch_cfg[tenant][epoch].width) - 1, 0));
        end
        bits[51] = (fault == FaultRange) ? 1'b1 : chance(80);
        if (fault == FaultRange) begin
          case ($urandom_range(
              2, 0
          ))
            0: length = 0;
            1: length = $urandom_range(7, 5);
            default: length = $urandom_range(4, 1);
          endcase
          pointer = (length >= 1 && length <= 4) ? $urandom_range(
              65535 - length, BUCKET_ROWS - length + 1) : $urandom_range(BUCKET_ROWS - 1, 0);
        end else if (bits[51]) begin
          length  = $urandom_range(4, 1);
          pointer = $urandom_range(BUCKET_ROWS - length, 0);
        end else begin
          length  = $urandom_range(7, 0);
          pointer = $urandom_range(65535, 0);
        end
        bits[50:48] = 3'(length);
        bits[47:32] = 16'(pointer);
      end
      4: begin
        bits[23:16] = (fault == FaultRange) ? 8'($urandom_range(255, SpillEntries)) :
            8'($urandom_range(SpillEntries - 1, 0));
      end
      default: ;
    endcase

    beats = command_beats(opcode);
    if ((fault == FaultEarlyLast || fault == FaultCut) && beats == 1) fault = FaultMissingLast;
    faults_sent[fault]++;
    commands_sent++;
    case (fault)
      FaultEarlyLast: begin
        sent = $urandom_range(beats - 1, 1);
        push_beats(bits, sent, sent - 1, 1'b1);
      end
      FaultCut: begin
        sent = $urandom_range(beats - 1, 1);
        push_beats(bits, sent, -1, 1'b1);
      end
      FaultMissingLast: begin
        push_beats(bits, beats, -1, 1'b1);
        if (chance(70)) push_stray();
      end
      FaultStray: begin
        push_stray();
        push_beats(bits, beats, beats - 1, 1'b1);
      end
      default: push_beats(bits, beats, beats - 1, 1'b1);
    endcase
  endtask

  task automatic add_random_command(int unsigned fault_percent);
    fault_e fault;
    fault = FaultNone;
    if (chance(fault_percent)) fault = fault_e'($urandom_range(FaultKinds - 1, 1));
    add_command(pick_opcode(), fault);
  endtask

  // EPOCH SETS
  task automatic random_epoch_sets();
    int width_max;
    int width;
    width_max = $clog2(INDEX_DEPTH);
    if (width_max > IndexWidthMax) width_max = IndexWidthMax;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        regs_epoch_cfg[tenant][epoch] = '0;
        for (int position = 0; position < SelectBits; position++) begin
          regs_epoch_cfg[tenant][epoch].position[position] = SelectPositionWidth'($urandom());
        end
        regs_epoch_cfg[tenant][epoch].valid = chance(75);
        if (chance(5) && width_max < IndexWidthMax) begin
          // reaches past the index, so the upper part must still be refused
          width = width_max + 1;
          regs_epoch_cfg[tenant][epoch].base = '0;
        end else begin
          width = $urandom_range(width_max, IndexWidthMin);
          regs_epoch_cfg[tenant][epoch].base =
              IndexAddrWidth'($urandom_range((INDEX_DEPTH >> width) - 1, 0) << width);
        end
        regs_epoch_cfg[tenant][epoch].width = IndexWidthFieldWidth'(width);
      end
    end
  endtask

  // One valid region per tenant inside the index, so no INDEX_WRITE is refused
  task automatic open_epoch_sets();
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      regs_epoch_cfg[tenant][0] = '0;
      regs_epoch_cfg[tenant][0].valid = 1'b1;
      regs_epoch_cfg[tenant][0].width = IndexWidthFieldWidth'(IndexWidthMin);
      regs_epoch_cfg[tenant][1] = '0;
    end
  endtask

  // PER-CYCLE STIMULUS AND SCOREBOARD
  task automatic drive_stream();
    logic [CommandBits-1:0] noise;
    if (!stream_holding) begin
      if (send_queue.size() != 0 && chance(valid_percent)) begin
        update_tvalid = 1'b1;
        update_tdata  = send_queue[0].data;
        update_tlast  = send_queue[0].last;
        update_tuser  = send_queue[0].user;
      end else begin
        noise = random_bits();
        update_tvalid = 1'b0;
        update_tdata = noise[UpdateDataWidth-1:0];
        update_tlast = 1'($urandom());
        update_tuser = 1'($urandom());
      end
    end
    if (update_tvalid && update_tready) begin
      model_beat(send_queue.pop_front());
      stream_holding = 1'b0;
    end else begin
      stream_holding = update_tvalid;
    end
  endtask

  task automatic check_slot(pac_update_t command, logic [RowDataWidth-1:0] row_data);
    expected_t item;
    if (expected_commands.size() == 0) begin
      report_error($sformatf("unexpected slot request, opcode %0d", command.opcode));
      return;
    end
    item = expected_commands.pop_front();
    if (item.control) begin
      report_error($sformatf(
                   "slot request opcode %0d, expected control %s tenant %0d",
                   command.opcode,
                   item.kind.name(),
                   item.tenant
                   ));
    end else if (command != item.command) begin
      report_error($sformatf("slot command %p, expected %p", command, item.command));
    end else if (row_data != item.row_data) begin
      report_error($sformatf("row data of opcode %0d differs from the model", command.opcode));
    end else if (upd_sched_slot_tenant != item.tenant) begin
      report_error($sformatf("slot tenant %0d, expected %0d", upd_sched_slot_tenant, item.tenant));
    end
    opcodes_issued[int'(command.opcode)]++;
  endtask

  task automatic check_control();
    expected_t item;
    if (expected_commands.size() == 0) begin
      report_error("unexpected control request");
      return;
    end
    item = expected_commands.pop_front();
    if (!item.control) begin
      report_error(
          $sformatf(
          "control %s, expected slot opcode %0d", upd_sched_control_kind.name(), item.command.opcode
          ));
    end else if (upd_sched_control_kind != item.kind || upd_sched_control_tenant != item.tenant)
        begin
      report_error($sformatf(
                   "control %s tenant %0d, expected %s tenant %0d",
                   upd_sched_control_kind.name(),
                   upd_sched_control_tenant,
                   item.kind.name(),
                   item.tenant
                   ));
    end
    opcodes_issued[(item.kind==ControlFlip)?5 : 6]++;
  endtask

  // The issued command has no reset, so it must come through a reset unchanged and show
  // OpNone outside a slot only once a command has been issued after the reset.
  task automatic check_issued_command();
    if (upd_sched_slot_request || upd_sched_control_valid) begin
      command_issued = 1'b1;
      payload_held   = 1'b0;
    end
    if (payload_held && (upd_command !== reset_command || upd_row_data !== reset_row_data)) begin
      report_error("issued command changed by a reset");
      payload_held = 1'b0;
    end
    if (command_issued && !slot_in_flight && !upd_sched_slot_request
        && upd_command.opcode != OpNone) begin
      report_error($sformatf("opcode %0d shown with no slot command", upd_command.opcode));
    end
  endtask

  task automatic drive_scheduler();
    bit gap_met;
    sched_upd_slot_grant_sc0 = 1'b0;
    bm_upd_retire = 1'b0;
    sched_upd_control_ready = 1'b0;
    gap_met = int'(cycle) - last_grant_cycle >= int'(update_gap);

    if (slot_in_flight) begin
      if (upd_command != flight_command || upd_row_data != flight_row_data) begin
        report_error("update command changed while its slot is in flight");
      end
      if (upd_sched_slot_request || upd_sched_control_valid) begin
        report_error("new request while a slot is in flight");
      end
      if (retire_countdown == 0) begin
        bm_upd_retire  = 1'b1;
        slot_in_flight = 1'b0;
      end else begin
        retire_countdown--;
      end
    end else if (upd_sched_slot_request && gap_met && chance(grant_percent)) begin
      sched_upd_slot_grant_sc0 = 1'b1;
      check_slot(upd_command, upd_row_data);
      flight_command   = upd_command;
      flight_row_data  = upd_row_data;
      slot_in_flight   = 1'b1;
      retire_countdown = $urandom_range(retire_delay_max, retire_delay_min);
      last_grant_cycle = int'(cycle);
      if (record_grants) grant_cycles.push_back(int'(cycle));
    end

    if (upd_sched_control_valid) begin
      if (upd_sched_slot_request) report_error("control and slot requests together");
      sched_upd_control_ready = 1'b1;
      if (chance(ready_percent)) begin
        check_control();
      end else begin
        sched_upd_control_ready = 1'b0;
      end
    end
  endtask

  task automatic check_errors();
    logic [ErrBits-1:0] want;
    if (upd_regs_error == '0) return;
    for (int bit_index = 0; bit_index < ErrBits; bit_index++) begin
      if (upd_regs_error[bit_index]) error_bits_seen[bit_index]++;
    end
    if (expected_errors.size() == 0) begin
      report_error($sformatf("unexpected error report %b", upd_regs_error));
      return;
    end
    want = expected_errors.pop_front();
    if (upd_regs_error != want) begin
      report_error($sformatf("error report %b, expected %b", upd_regs_error, want));
    end
  endtask

  bit after_reset;

  always @(negedge clk) begin
    cycle++;
    if (!rst_n || cycle == 1) begin
      // the falling edge at time zero can come before the reset has reached the flops
      if (cycle > 1 && update_tready) report_error("update_tready high in reset");
      if (cycle > 1 && (upd_sched_slot_request || upd_sched_control_valid
                        || upd_regs_error != '0)) begin
        report_error("request or error report in reset");
      end
      sched_upd_slot_grant_sc0 = 1'b0;
      bm_upd_retire = 1'b0;
      sched_upd_control_ready = 1'b0;
      update_tvalid = 1'b0;
      after_reset = 1'b1;
      command_issued = 1'b0;
    end else begin
      check_errors();
      check_issued_command();
      drive_scheduler();
      drive_stream();
      if (after_reset) begin
        if (!update_tready) report_error("update_tready low in the first cycle after reset");
        if (update_tvalid && update_tready) first_cycle_beats++;
        after_reset = 1'b0;
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $fatal(1, "TEST FAILED tb_update_engine: watchdog after %0d cycles", cycle);
    end
  end

  // SEQUENCES
  task automatic set_knobs(int unsigned valid, int unsigned grant, int unsigned ready,
                           int unsigned retire_max);
    valid_percent = valid;
    grant_percent = grant;
    ready_percent = ready;
    retire_delay_min = 0;
    retire_delay_max = retire_max;
    update_gap = 1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit model_idle();
    return send_queue.size() == 0 && expected_errors.size() == 0
        && expected_commands.size() == 0 && !slot_in_flight && !stream_holding;
  endfunction

  task automatic drain(string label);
    int unsigned waited;
    waited = 0;
    while (!model_idle() && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end
    if (!model_idle()) begin
      report_error($sformatf(
                   "%s: %0d beats unsent, %0d commands and %0d errors not seen",
                   label,
                   send_queue.size(),
                   expected_commands.size(),
                   expected_errors.size()
                   ));
    end
    wait_cycles(8);
    if (upd_sched_slot_request || upd_sched_control_valid) begin
      report_error($sformatf("%s: request left after drain", label));
    end
  endtask

  task automatic assert_reset();
    rst_n = 1'b0;
    clear_model();
    command_issued = 1'b0;
    payload_held   = 1'b1;
    reset_command  = upd_command;
    reset_row_data = upd_row_data;
  endtask

  // Reset is applied after a falling edge, early or just ahead of the rising edge, so it
  // discards what the model took there.
  task automatic apply_reset(int unsigned length);
    @(negedge clk);
    if (chance(50)) #0.2;
    else #0.9;
    assert_reset();
    resets++;
    repeat (length) @(negedge clk);
    #0.2;
    rst_n = 1'b1;
  endtask

  task automatic directed_kinds();
    set_knobs(100, 100, 100, 6);
    for (int opcode = 1; opcode <= 6; opcode++) add_command(opcode, FaultNone);
    drain("kinds");
    for (int fault = 1; fault < FaultKinds; fault++) begin
      for (int opcode = 1; opcode <= 6; opcode++) add_command(opcode, fault_e'(fault));
      add_command(3, FaultNone);
    end
    drain("faults");
  endtask

  // While the issued command waits for its grant, a whole second command must be taken,
  // and the port must then stall until the first one leaves.
  task automatic two_commands_held();
    int unsigned taken;
    set_knobs(100, 0, 0, 6);
    add_command(6, FaultNone);
    add_command(1, FaultNone);
    add_command(5, FaultNone);
    wait_cycles(40);
    taken = 9 - send_queue.size();
    if (send_queue.size() != 1) begin
      report_error($sformatf("%0d of 9 beats taken with the first command held", taken));
    end
    if (update_tready) report_error("update_tready high with both commands held");
    set_knobs(100, 100, 100, 6);
    drain("two commands held");
  endtask

  // Back-to-back one-beat slot commands must get a slot every 7 cycles, or every UPDATE_GAP
  // cycles where that is larger. The scheduler model grants as soon as the gap allows and
  // retires each slot when it reaches BK0.
  task automatic slot_spacing();
    int gaps[$];
    int opcodes[$];
    int expected;
    int span;
    int mismatches;
    gaps = '{2, 3, 4, 5, 6, 7, 8, 9, 13, UpdateGapMax};
    for (int opcode = 1; opcode <= 4; opcode++) begin
      if (command_beats(opcode) == 1) opcodes.push_back(opcode);
    end
    open_epoch_sets();
    foreach (gaps[index]) begin
      set_knobs(100, 100, 100, GrantToRetire - 1);
      retire_delay_min = GrantToRetire - 1;
      update_gap = gaps[index];
      expected = (gaps[index] > SlotSpacingMin) ? gaps[index] : SlotSpacingMin;
      grant_cycles.delete();
      record_grants = 1'b1;
      for (int command = 0; command < SpacingCommands; command++) begin
        add_command(opcodes[$urandom_range(opcodes.size()-1, 0)], FaultNone);
      end
      drain("slot spacing");
      record_grants = 1'b0;
      if (grant_cycles.size() != SpacingCommands) begin
        report_error($sformatf(
                     "slot spacing at gap %0d: %0d of %0d slots granted",
                     gaps[index],
                     grant_cycles.size(),
                     SpacingCommands
                     ));
        continue;
      end
      mismatches = 0;
      for (int slot = 1; slot < SpacingCommands; slot++) begin
        if (grant_cycles[slot] - grant_cycles[slot-1] != expected) mismatches++;
      end
      span = grant_cycles[SpacingCommands-1] - grant_cycles[0];
      $display("tb_update_engine: gap %0d, one slot every %0.2f cycles, expected %0d", gaps[index],
               real'(span) / (SpacingCommands - 1), expected);
      if (mismatches != 0) begin
        report_error($sformatf(
                     "slot spacing at gap %0d: %0d of %0d spacings differ from %0d cycles",
                     gaps[index],
                     mismatches,
                     SpacingCommands - 1,
                     expected
                     ));
      end
    end
  endtask

  task automatic random_phase(int unsigned fault_percent);
    set_knobs($urandom_range(100, 30), $urandom_range(100, 10), $urandom_range(100, 10),
              $urandom_range(RetireDelayMax, 0));
    update_gap = $urandom_range(10, 1);
    for (int index = 0; index < CommandsPerPhase; index++) begin
      add_random_command(fault_percent);
      if (send_queue.size() > 40) begin
        while (send_queue.size() > 20) @(negedge clk);
      end
    end
    drain("random phase");
  endtask

  task automatic reset_phase();
    set_knobs($urandom_range(100, 50), $urandom_range(100, 20), $urandom_range(100, 20),
              $urandom_range(RetireDelayMax, 0));
    update_gap = $urandom_range(10, 1);
    for (int index = 0; index < 60; index++) add_random_command(20);
    wait_cycles($urandom_range(120, 5));
    apply_reset($urandom_range(4, 1));
    drain("after reset");
  endtask

  // MAIN
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // a falling edge on the reset, so flops that start at random see it before any clock
    rst_n = 1'b1;
    #0.1;
    assert_reset();
    update_tvalid = 1'b0;
    update_tdata = '0;
    update_tlast = 1'b0;
    update_tuser = 1'b0;
    sched_upd_slot_grant_sc0 = 1'b0;
    sched_upd_control_ready = 1'b0;
    bm_upd_retire = 1'b0;
    random_epoch_sets();
    set_knobs(100, 100, 100, 6);
    wait_cycles(4);
    #0.2;
    rst_n = 1'b1;

    directed_kinds();
    two_commands_held();
    slot_spacing();
    for (int phase = 0; phase < RandomPhases; phase++) begin
      random_epoch_sets();
      random_phase((phase % 3 == 0) ? 0 : (phase % 3 == 1) ? 25 : 70);
      if (phase % 2 == 0) reset_phase();
    end

    // A beat offered in the first cycle after reset must be taken.
    set_knobs(100, 100, 100, 6);
    apply_reset(2);
    add_command(6, FaultNone);
    drain("first cycle");

    for (int opcode = 1; opcode <= 6; opcode++) begin
      if (opcodes_issued[opcode] == 0) report_error($sformatf("opcode %0d never issued", opcode));
    end
    for (int bit_index = 0; bit_index < ErrLookup; bit_index++) begin
      if (error_bits_seen[bit_index] == 0) begin
        report_error($sformatf("error bit %0d never reported", bit_index));
      end
    end
    if (first_cycle_beats == 0) report_error("no beat offered in a first cycle after reset");

    $display("tb_update_engine: %0d commands, %0d resets", commands_sent, resets);
    for (int opcode = 1; opcode <= 6; opcode++) begin
      $display("  opcode %0d issued %0d times", opcode, opcodes_issued[opcode]);
    end
    for (int bit_index = 0; bit_index < ErrBits; bit_index++) begin
      $display("  error bit %0d reported %0d times", bit_index, error_bits_seen[bit_index]);
    end
    if (errors != 0) $fatal(1, "TEST FAILED tb_update_engine: %0d errors", errors);
    $display("TEST PASSED tb_update_engine");
    $finish;
  end

endmodule
