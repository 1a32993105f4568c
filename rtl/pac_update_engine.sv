// Update command port, from staging and checks to slot and control requests.
module pac_update_engine
  import pac_pkg::*;
#(
    parameter int BUCKET_ROWS = 4096,
    parameter int INDEX_DEPTH = 65536
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      update_tvalid,
    output logic                                      update_tready,
    input  logic           [UpdateDataWidth-1:0]      update_tdata,
    input  logic                                      update_tlast,
    input  logic                                      update_tuser,
    input  pac_epoch_cfg_t [        Tenants-1:0][1:0] regs_epoch_cfg,
    output logic                                      upd_sched_slot_request,
    output logic           [    TenantWidth-1:0]      upd_sched_slot_tenant,
    input  logic                                      sched_upd_slot_grant_sc0,
    output logic                                      upd_sched_control_valid,
    output pac_control_e                              upd_sched_control_kind,
    output logic           [    TenantWidth-1:0]      upd_sched_control_tenant,
    input  logic                                      sched_upd_control_ready,
    input  logic                                      bm_upd_retire,
    output pac_update_t                               upd_command,
    output logic           [   RowDataWidth-1:0]      upd_row_data,
    output logic           [        ErrBits-1:0]      upd_regs_error
);

  localparam int HeaderFieldWidth = 16;
  localparam int ErrorQueueDepth = 2;
  localparam int ErrorCountWidth = $clog2(ErrorQueueDepth + 1);
  localparam int StagingWidth = UpdateHeaderWidth + RowDataWidth;  // last beat is part padding

  // COMMAND HEADER
  typedef struct packed {
    logic [11:0]                 spare;
    logic                        entry_valid;
    logic [ChainWidth-1:0]       entry_length;
    logic [HeaderFieldWidth-1:0] pointer;       // slot in the low bits for SLOT_WRITE
    logic [HeaderFieldWidth-1:0] target;        // row, index address or spill entry
    logic [7:0]                  reserved;
    logic [TenantWidth-1:0]      tenant;
    pac_opcode_e                 opcode;
  } header_t;

  typedef enum logic [1:0] {
    ReceiveIdle,
    ReceiveCommand,
    ReceiveDiscard
  } receive_state_e;

  function automatic logic opcode_known(input pac_opcode_e opcode);
    return opcode inside {OpRowWrite, OpSlotWrite, OpIndexWrite, OpSpillWrite, OpEpochFlip, OpFence};
  endfunction

  function automatic logic [IndexAddrWidth-1:0] region_mask(
      input logic [IndexWidthFieldWidth-1:0] width);
    logic [IndexAddrWidth-1:0] mask;
    for (int bit_index = 0; bit_index < IndexAddrWidth; bit_index++) begin
      mask[bit_index] = bit_index >= int'(width);
    end
    return mask;
  endfunction

  // RECEIVE STATE
  receive_state_e                                    receive_state_q;
  logic           [UpdateBeatWidth-1:0]              beat_count_q;
  logic           [UpdateBeatWidth-1:0]              beats_expected_q;
  logic           [   StagingWidth-1:0]              staging_q;

  // STAGE SIGNALS
  logic                                              beat_fire_up0;
  pac_opcode_e                                       beat_opcode_up0;
  logic           [UpdateBeatWidth-1:0]              beat_opcode_beats_up0;
  logic                                              beat_write_up0;
  logic           [UpdateBeatWidth-1:0]              beat_index_up0;
  logic                                              command_end_up0;
  logic           [        ErrBits-1:0]              command_error_up0;
  logic                                              receive_error_valid_up0;
  logic           [        ErrBits-1:0]              receive_error_up0;
  receive_state_e                                    receive_state_next;
  logic           [UpdateBeatWidth-1:0]              beat_count_next;
  logic           [UpdateBeatWidth-1:0]              beats_expected_next;

  logic                                              command_valid_up1;
  logic           [        ErrBits-1:0]              command_error_up1;
  logic           [        ErrBits-1:0]              check_error_up1;
  logic                                              command_valid_up2;
  logic           [        ErrBits-1:0]              command_error_up2;
  logic                                              command_drop_up2;
  logic                                              issued_retire_up2;
  logic                                              issue_load_up2;
  logic                                              staging_release_up2;

  // STAGED COMMAND
  logic                                              unused_header_bits;
  header_t                                           staged_header;
  logic           [   RowDataWidth-1:0]              staged_payload;
  pac_rule_t      [          Slots-1:0]              staged_rules;
  logic           [      SlotWidth-1:0]              staged_slot;

  // ISSUED COMMAND
  logic                                              issued_valid_q;
  logic                                              issued_granted_q;
  logic                                              issued_control_q;
  pac_control_e                                      issued_control_kind_q;
  logic           [    TenantWidth-1:0]              issued_tenant_q;
  pac_update_t                                       issued_command_q;  // no reset
  logic           [   RowDataWidth-1:0]              issued_row_data_q;  // no reset
  logic                                              issue_control_up2;
  pac_update_t                                       issue_command_up2;
  logic           [   RowDataWidth-1:0]              issue_row_data_up2;

  // ERROR REPORTS
  logic           [ErrorCountWidth-1:0]              error_count_q;
  logic           [ErrorQueueDepth-1:0][ErrBits-1:0] error_queue_q;
  logic           [ErrorCountWidth-1:0]              error_count_next;
  logic           [ErrorQueueDepth-1:0][ErrBits-1:0] error_queue_next;

  // PORT READY
  assign staging_release_up2 = issue_load_up2 || command_drop_up2;
  // A load in a retire cycle frees the staging buffer without raising update_tready, which
  // keeps the port ready off the pipeline. The next beat is taken a cycle later.
  assign update_tready = rst_n && !command_valid_up1
      && (!command_valid_up2 || command_drop_up2 || !issued_valid_q);
  assign beat_fire_up0 = update_tvalid && update_tready;

  // RECEIVE
  always_comb begin
    beat_opcode_up0 = pac_opcode_e'(update_tdata[3:0]);
    beat_opcode_beats_up0 = UpdateBeatWidth'(pac_command_beats(beat_opcode_up0));
    beat_write_up0 = 1'b0;
    beat_index_up0 = beat_count_q;
    command_end_up0 = 1'b0;
    command_error_up0 = '0;
    receive_error_valid_up0 = 1'b0;
    receive_error_up0 = '0;
    receive_state_next = receive_state_q;
    beat_count_next = beat_count_q;
    beats_expected_next = beats_expected_q;

    if (beat_fire_up0 && update_tuser) begin
      // A first beat inside a command drops the partial command and starts a new one
      if (receive_state_q == ReceiveCommand) begin
        receive_error_valid_up0 = 1'b1;
        receive_error_up0[ErrLength] = 1'b1;
      end
      beat_write_up0 = 1'b1;
      beat_index_up0 = '0;
      beat_count_next = UpdateBeatWidth'(1);
      beats_expected_next = beat_opcode_beats_up0;
      if (beat_opcode_beats_up0 == UpdateBeatWidth'(1) || update_tlast) begin
        command_end_up0 = 1'b1;
        command_error_up0[ErrOpcode] = !opcode_known(beat_opcode_up0);
        command_error_up0[ErrLength] = (beat_opcode_beats_up0 == UpdateBeatWidth'(1))
            != update_tlast;
        receive_state_next = update_tlast ? ReceiveIdle : ReceiveDiscard;
      end else begin
        receive_state_next = ReceiveCommand;
      end
    end else if (beat_fire_up0) begin
      case (receive_state_q)
        ReceiveCommand: begin
          beat_write_up0  = 1'b1;
          beat_count_next = beat_count_q + UpdateBeatWidth'(1);
          if (beat_count_next == beats_expected_q || update_tlast) begin
            command_end_up0 = 1'b1;
            command_error_up0[ErrLength] = (beat_count_next == beats_expected_q) != update_tlast;
            receive_state_next = update_tlast ? ReceiveIdle : ReceiveDiscard;
          end
        end
        ReceiveDiscard: begin
          if (update_tlast) begin
            receive_state_next = ReceiveIdle;
          end
        end
        default: begin
          receive_error_valid_up0 = 1'b1;
          receive_error_up0[ErrFraming] = 1'b1;
          receive_state_next = update_tlast ? ReceiveIdle : ReceiveDiscard;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_state_q <= ReceiveIdle;
      beat_count_q <= '0;
      beats_expected_q <= '0;
    end else begin
      receive_state_q <= receive_state_next;
      beat_count_q <= beat_count_next;
      beats_expected_q <= beats_expected_next;
    end
  end

  // STAGING BUFFER
  for (genvar beat = 0; beat < UpdateMaxBeats; beat++) begin : g_staging
    localparam int Low = beat * UpdateDataWidth;
    localparam int Width = (StagingWidth - Low < UpdateDataWidth) ? StagingWidth - Low
        : UpdateDataWidth;

    always_ff @(posedge clk) begin
      if (beat_write_up0 && beat_index_up0 == UpdateBeatWidth'(beat)) begin
        staging_q[Low+:Width] <= update_tdata[Width-1:0];
      end
    end
  end

  assign staged_header = header_t'(staging_q[UpdateHeaderWidth-1:0]);
  assign staged_payload = staging_q[UpdateHeaderWidth+:RowDataWidth];
  assign unused_header_bits = ^{staged_header.spare, staged_header.reserved};
  assign staged_rules = staged_payload;
  assign staged_slot = staged_header.pointer[SlotWidth-1:0];

  // CHECKS
  logic [Slots-1:0] rule_tenant_error_up1;
  logic             row_error_up1;
  logic             slot_error_up1;
  logic             entry_error_up1;
  logic             chain_error_up1;
  logic [      1:0] region_hit_up1;
  logic             region_error_up1;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      rule_tenant_error_up1[slot] = staged_rules[slot].tenant != staged_header.tenant;
    end

    row_error_up1 = 32'(staged_header.target) >= BUCKET_ROWS;
    slot_error_up1 = 32'(staged_slot) >= Slots;
    entry_error_up1 = 32'(staged_header.target[7:0]) >= SpillEntries;
    chain_error_up1 = staged_header.entry_valid
        && (staged_header.entry_length == '0 || 32'(staged_header.entry_length) > MaxChain
            || 32'(staged_header.pointer) + 32'(staged_header.entry_length) > BUCKET_ROWS);

    for (int epoch = 0; epoch < 2; epoch++) begin
      region_hit_up1[epoch] = regs_epoch_cfg[staged_header.tenant][epoch].valid
          && ((staged_header.target ^ regs_epoch_cfg[staged_header.tenant][epoch].base)
              & region_mask(regs_epoch_cfg[staged_header.tenant][epoch].width)) == '0;
    end
    region_error_up1 = region_hit_up1 == '0 || 32'(staged_header.target) >= INDEX_DEPTH;

    // Commands already cut short or of unknown kind get no further checks
    check_error_up1  = command_error_up1;
    if (command_error_up1 == '0) begin
      case (staged_header.opcode)
        OpRowWrite: begin
          check_error_up1[ErrTenant] = |rule_tenant_error_up1;
          check_error_up1[ErrRange]  = row_error_up1;
        end
        OpSlotWrite: begin
          check_error_up1[ErrTenant] = rule_tenant_error_up1[0];
          check_error_up1[ErrRange]  = row_error_up1 || slot_error_up1;
        end
        OpIndexWrite: begin
          check_error_up1[ErrRegion] = region_error_up1;
          check_error_up1[ErrRange]  = chain_error_up1;
        end
        OpSpillWrite: begin
          check_error_up1[ErrTenant] = rule_tenant_error_up1[0];
          check_error_up1[ErrRange]  = entry_error_up1;
        end
        default: ;
      endcase
    end
  end

  // CHECK PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_up1 <= 1'b0;
      command_error_up1 <= '0;
      command_valid_up2 <= 1'b0;
      command_error_up2 <= '0;
    end else begin
      command_valid_up1 <= command_end_up0;
      if (command_end_up0) begin
        command_error_up1 <= command_error_up0;
      end
      command_valid_up2 <= command_valid_up1 || (command_valid_up2 && !staging_release_up2);
      if (command_valid_up1) begin
        command_error_up2 <= check_error_up1;
      end
    end
  end

  assign command_drop_up2 = command_valid_up2 && command_error_up2 != '0;
  // A command can load in the retire cycle of the one before, because the row write lands on
  // the edge that ends that cycle.
  assign issued_retire_up2 = issued_granted_q && bm_upd_retire;
  assign issue_load_up2 = command_valid_up2 && command_error_up2 == '0
      && (!issued_valid_q || issued_retire_up2);

  // ISSUE
  assign issue_control_up2 = staged_header.opcode inside {OpEpochFlip, OpFence};

  always_comb begin
    issue_command_up2 = '0;
    issue_command_up2.opcode = issue_control_up2 ? OpNone : staged_header.opcode;
    issue_command_up2.tenant = staged_header.tenant;
    issue_row_data_up2 = '0;
    case (staged_header.opcode)
      OpRowWrite: begin
        issue_command_up2.row = staged_header.target[RowWidth-1:0];
        issue_command_up2.bank_mask = '1;
        issue_row_data_up2 = staged_payload;
      end
      OpSlotWrite: begin
        issue_command_up2.row = staged_header.target[RowWidth-1:0];
        for (int bank = 0; bank < Banks; bank++) begin
          issue_command_up2.bank_mask[bank] = bank / BanksPerSlot == int'(staged_slot);
        end
        for (int slot = 0; slot < Slots; slot++) begin
          if (slot == int'(staged_slot)) begin
            issue_row_data_up2[slot*RuleWidth+:RuleWidth] = staged_rules[0];
          end
        end
      end
      OpIndexWrite: begin
        issue_command_up2.index_address = staged_header.target;
        issue_command_up2.index_entry.valid = staged_header.entry_valid;
        issue_command_up2.index_entry.length = staged_header.entry_length;
        issue_command_up2.index_entry.pointer = staged_header.pointer[RowWidth-1:0];
      end
      OpSpillWrite: begin
        issue_command_up2.spill_entry = staged_header.target[SpillEntryWidth-1:0];
        issue_row_data_up2[RuleWidth-1:0] = staged_rules[0];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid_q        <= 1'b0;
      issued_granted_q      <= 1'b0;
      issued_control_q      <= 1'b0;
      issued_control_kind_q <= ControlFence;
      issued_tenant_q       <= '0;
    end else if (issue_load_up2) begin
      issued_valid_q        <= 1'b1;
      issued_granted_q      <= 1'b0;
      issued_control_q      <= issue_control_up2;
      issued_control_kind_q <= (staged_header.opcode == OpEpochFlip) ? ControlFlip : ControlFence;
      issued_tenant_q       <= staged_header.tenant;
    end else if (upd_sched_slot_request && sched_upd_slot_grant_sc0) begin
      issued_granted_q <= 1'b1;
    end else if (issued_retire_up2) begin
      issued_valid_q   <= 1'b0;
      issued_granted_q <= 1'b0;
    end else if (upd_sched_control_valid && sched_upd_control_ready) begin
      issued_valid_q <= 1'b0;
    end
  end

  // upd_command is these flops alone and has no reset, because it drives RAM address and data
  // pins downstream and a reset late in a cycle must not move a write the macros are taking.
  // Consumers qualify it with their slot kind. A retired command clears its opcode here.
  always_ff @(posedge clk) begin
    if (issue_load_up2) begin
      issued_command_q  <= issue_command_up2;
      issued_row_data_q <= issue_row_data_up2;
    end else if (issued_retire_up2) begin
      issued_command_q.opcode <= OpNone;
    end
  end

  // SCHEDULER REQUESTS
  // The request tenant is a reset copy, because the scheduler decodes its pending bits
  // ahead of the request valid.
  assign upd_sched_slot_request = issued_valid_q && !issued_control_q && !issued_granted_q;
  assign upd_sched_slot_tenant = issued_tenant_q;
  assign upd_sched_control_valid = issued_valid_q && issued_control_q;
  assign upd_sched_control_kind = issued_control_kind_q;
  assign upd_sched_control_tenant = issued_tenant_q;

  assign upd_command = issued_command_q;
  assign upd_row_data = issued_row_data_q;

  // ERROR REPORTS
  // A drop and a cut or stray beat can be reported in one cycle, and each needs a pulse of
  // its own, so reports queue here in stream order. Two entries are enough because the
  // cycle before a drop never reports: the port is not ready while the command is in UP1.
  always_comb begin
    error_queue_next = error_queue_q;
    error_count_next = error_count_q;
    if (error_count_q != '0) begin
      error_queue_next[0] = error_queue_q[1];
      error_count_next = error_count_q - 1'b1;
    end
    if (command_drop_up2) begin
      error_queue_next[0] = command_error_up2;
      error_count_next = ErrorCountWidth'(1);
    end
    if (receive_error_valid_up0) begin
      error_queue_next[error_count_next[0]] = receive_error_up0;
      error_count_next = error_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_count_q  <= '0;
      error_queue_q  <= '0;
      upd_regs_error <= '0;
    end else begin
      error_count_q  <= error_count_next;
      error_queue_q  <= error_queue_next;
      upd_regs_error <= (error_count_q != '0) ? error_queue_q[0] : '0;
    end
  end

endmodule
