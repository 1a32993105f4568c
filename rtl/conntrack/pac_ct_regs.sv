// AXI4-Lite registers, write rules and mailbox of the connection tracker.
module pac_ct_regs
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input logic clk,
    input logic rst_n,
    input logic [AxilAddrWidth-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AxilDataWidth-1:0] s_axil_wdata,
    input logic [AxilDataWidth/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [AxilAddrWidth-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [AxilDataWidth-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic regs_enable,
    output logic [Ways-1:0][HashKeyWidth-1:0] regs_hash_key,
    output logic [TickCyclesWidth-1:0] regs_tick_cycles,
    output logic regs_tick_restart,
    output logic [ScanGapWidth-1:0] regs_scan_gap,
    output logic [MaintGapWidth-1:0] regs_maint_gap,
    output logic [MaxWalkWidth-1:0] regs_max_walk,
    output logic [States-1:0][TimeoutWidth-1:0] regs_timeout,
    output logic [Tenants-1:0][LimitWidth-1:0] regs_limit,
    output logic regs_ingress_mailbox_valid,
    output pac_ct_mailbox_t regs_ingress_mailbox,
    input logic ingress_regs_mailbox_ready,
    input logic track_regs_mailbox_done_cc0,
    input pac_ct_mailbox_reply_t track_regs_mailbox_reply_cc0,
    input logic table_clear_busy,
    input logic [StampWidth-1:0] aging_regs_tick,
    input logic [Tenants-1:0] aging_regs_flush_pending,
    input logic [Tenants-1:0] aging_regs_epochs,
    input logic [Tenants-1:0][CountWidth-1:0] track_regs_count,
    input logic [Tenants-1:0][ChargeWidth-1:0] stash_regs_charge,
    input logic [StashIndexWidth:0] stash_regs_used,
    input logic track_regs_result_valid_cc0,
    input logic [TenantWidth-1:0] track_regs_result_tenant_cc0,
    input pac_ct_status_e track_regs_result_status_cc0,
    input logic aging_regs_event_sent,
    input logic aging_regs_event_dropped,
    input logic aging_regs_pass_done,
    input logic cuckoo_regs_move_done,
    input logic cuckoo_regs_walk_limit
);

  // MAP CONSTANTS
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [AxilDataWidth-1:0] IdValue = 32'h5043_5401;
  localparam int WordWidth = 32;
  localparam int AddrWords = AddrWidth / WordWidth;
  localparam int IndexWidth = 4;
  localparam int KindWidth = $clog2(CountKinds);
  localparam int WindowWidth = AxilAddrWidth - 6;
  localparam logic [WindowWidth-1:0] WindowGlobal = 6'h00;  // 0x000
  localparam logic [WindowWidth-1:0] WindowScanPasses = 6'h01;  // 0x040
  localparam logic [WindowWidth-1:0] WindowTimeout = 6'h02;  // 0x080
  localparam logic [WindowWidth-1:0] WindowStashCharge = 6'h03;  // 0x0C0
  localparam logic [WindowWidth-1:0] WindowHashKey0 = 6'h04;  // 0x100
  localparam logic [WindowWidth-1:0] WindowHashKey1 = 6'h05;  // 0x140
  localparam logic [WindowWidth-1:0] WindowLimit = 6'h06;  // 0x180
  localparam logic [WindowWidth-1:0] WindowCount = 6'h07;  // 0x1C0
  localparam logic [WindowWidth-1:0] WindowMailbox = 6'h08;  // 0x200
  localparam logic [WindowWidth-1:0] WindowResults = 6'h10;  // 0x400, one per status
  localparam logic [IndexWidth-1:0] WordFirstCounter = 4'hC;  // EVENTS_SENT at 0x030
  localparam logic [KindWidth-1:0] KindScanPasses = 3'd4;

  // SIZES
  localparam int RowsLog2 = $clog2(ROWS_PER_WAY);
  localparam int Capacity = SlotsPerOp * ROWS_PER_WAY + StashEntries;
  localparam int ScanSumWidth = ScanGapWidth + 1;
  localparam int ScanProductWidth = TickCyclesWidth + ScanPassTicksLog2 + 1;
  localparam int ScanMaintShift = 2;  // 4 * MAINT_GAP
  localparam int ScanSlackCycles = 32;

  // Listed from REPLIED (9) down to SYN_SENT (0)
  localparam logic [States-1:0][TimeoutWidth-1:0] TimeoutReset = {
    15'd18000,
    15'd3000,
    15'd1000,
    15'd12000,
    15'd3000,
    15'd6000,
    15'd12000,
    15'd32767,
    15'd6000,
    15'd12000
  };

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegConfig,
    RegCtrl,
    RegStatus,
    RegTickCycles,
    RegTick,
    RegScanGap,
    RegMaintGap,
    RegMaxWalk,
    RegFlushPending,
    RegEpochs,
    RegStashUsed,
    RegCounter,
    RegTimeout,
    RegStashCharge,
    RegHashKey0,
    RegHashKey1,
    RegLimit,
    RegCount,
    RegMboxTenant,
    RegMboxPorts,
    RegMboxSrcAddr,
    RegMboxDstAddr,
    RegMboxCommand,
    RegMboxStatus,
    RegResults
  } register_e;

  typedef struct packed {
    register_e             name;
    logic [IndexWidth-1:0] index;  // tenant, state or word
    logic [KindWidth-1:0]  kind;   // counter or result status
  } address_t;

  typedef struct packed {
    logic [15:0]              reserved;
    logic [ProtocolWidth-1:0] protocol;
    logic [3:0]               spare;
    logic [TenantWidth-1:0]   tenant;
  } mbox_tenant_word_t;

  typedef struct packed {
    logic [23:0]     reserved;
    logic [3:0]      state;
    logic [1:0]      spare;
    pac_ct_command_e command;
  } mbox_command_word_t;

  function automatic address_t decode_address(input logic [AxilAddrWidth-1:0] address);
    address_t                   decoded;
    logic     [WindowWidth-1:0] window;
    logic     [ IndexWidth-1:0] word;
    decoded = '0;
    decoded.name = RegNone;
    window = address[AxilAddrWidth-1:6];
    word = address[5:2];
    decoded.index = word;
    if (address[1:0] == 2'b00) begin
      case (window)
        WindowGlobal: begin
          case (word)
            4'h0: decoded.name = RegId;
            4'h1: decoded.name = RegConfig;
            4'h2: decoded.name = RegCtrl;
            4'h3: decoded.name = RegStatus;
            4'h4: decoded.name = RegTickCycles;
            4'h5: decoded.name = RegTick;
            4'h6: decoded.name = RegScanGap;
            4'h7: decoded.name = RegMaintGap;
            4'h8: decoded.name = RegMaxWalk;
            4'h9: decoded.name = RegFlushPending;
            4'hA: decoded.name = RegEpochs;
            4'hB: decoded.name = RegStashUsed;
            default: decoded.name = RegCounter;
          endcase
          decoded.kind = KindWidth'(word - WordFirstCounter);
        end
        WindowScanPasses: begin
          if (word == '0) begin
            decoded.name = RegCounter;
            decoded.kind = KindScanPasses;
          end
        end
        WindowTimeout: begin
          if (int'(word) < States) decoded.name = RegTimeout;
        end
        WindowStashCharge: decoded.name = RegStashCharge;
        WindowHashKey0: begin
          if (int'(word) < HashKeyWords) decoded.name = RegHashKey0;
        end
        WindowHashKey1: begin
          if (int'(word) < HashKeyWords) decoded.name = RegHashKey1;
        end
        WindowLimit: decoded.name = RegLimit;
        WindowCount: decoded.name = RegCount;
        WindowMailbox: begin
          decoded.index = {2'b00, word[1:0]};
          case (word)
            4'h0: decoded.name = RegMboxTenant;
            4'h1: decoded.name = RegMboxPorts;
            4'h4, 4'h5, 4'h6, 4'h7: if (int'(word[1:0]) < AddrWords) decoded.name = RegMboxSrcAddr;
            4'h8, 4'h9, 4'hA, 4'hB: if (int'(word[1:0]) < AddrWords) decoded.name = RegMboxDstAddr;
            4'hC: decoded.name = RegMboxCommand;
            4'hD: decoded.name = RegMboxStatus;
            default: decoded.name = RegNone;
          endcase
        end
        default: begin
          if (window >= WindowResults && int'(window) - int'(WindowResults) < CountKinds) begin
            decoded.name = RegResults;
            decoded.kind = KindWidth'(window - WindowResults);
          end
        end
      endcase
    end
    return decoded;
  endfunction

  // STATE
  logic                  [           Ways-1:0][HashKeyWords-1:0][WordWidth-1:0] hash_key_q;
  logic                  [    TenantWidth-1:0]                                  mbox_tenant_q;
  logic                  [  ProtocolWidth-1:0]                                  mbox_protocol_q;
  logic                  [      PortWidth-1:0]                                  mbox_src_port_q;
  logic                  [      PortWidth-1:0]                                  mbox_dst_port_q;
  logic                  [      AddrWords-1:0][   WordWidth-1:0]                mbox_src_addr_q;
  logic                  [      AddrWords-1:0][   WordWidth-1:0]                mbox_dst_addr_q;
  pac_ct_command_e                                                              mbox_command_q;
  logic                  [                3:0]                                  mbox_state_q;
  logic                                                                         mailbox_pending_q;
  pac_ct_mailbox_reply_t                                                        mailbox_reply_q;
  logic                                                                         count_busy_q;

  // WRITE CHANNELS
  logic                                                                         aw_held_q;
  logic                                                                         w_held_q;
  logic                                                                         write_started_q;
  address_t                                                                     write_address_q;
  logic                  [  AxilDataWidth-1:0]                                  write_data_q;
  logic                  [AxilDataWidth/8-1:0]                                  write_strobe_q;
  logic                                                                         write_start_wr0;

  assign s_axil_awready  = rst_n && !aw_held_q;
  assign s_axil_wready   = rst_n && !w_held_q;
  assign write_start_wr0 = aw_held_q && w_held_q && !write_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      write_started_q <= 1'b0;
    end else if (s_axil_bvalid && s_axil_bready) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      write_started_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
      end
      if (write_start_wr0) begin
        write_started_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_address_q <= decode_address(s_axil_awaddr);
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data_q   <= s_axil_wdata;
      write_strobe_q <= s_axil_wstrb;
    end
  end

  // WRITE CHECKS, FIRST CYCLE
  mbox_tenant_word_t                        write_tenant;
  mbox_command_word_t                       write_command;
  logic                                     unused_write_bits;
  logic                                     insert_state_ok_wr0;
  logic                                     writable_wr0;
  logic                                     field_error_wr0;
  logic               [TickCyclesWidth-1:0] scan_tick_cycles_wr0;
  logic               [   ScanGapWidth-1:0] scan_gap_wr0;
  logic               [  MaintGapWidth-1:0] scan_maint_gap_wr0;
  logic               [   ScanSumWidth-1:0] scan_sum_wr0;

  assign write_tenant = mbox_tenant_word_t'(write_data_q);
  assign write_command = mbox_command_word_t'(write_data_q);
  assign unused_write_bits = ^{write_tenant.reserved, write_tenant.spare, write_command.reserved,
                               write_command.spare, write_address_q.kind};

  assign insert_state_ok_wr0 = mbox_protocol_q == ProtocolTcp
      ? int'(write_command.state) <= int'(StateClose)
      : int'(write_command.state) inside {int'(StateUnreplied), int'(StateReplied)};

  always_comb begin
    writable_wr0 = 1'b1;
    field_error_wr0 = 1'b0;
    case (write_address_q.name)
      RegTickCycles: field_error_wr0 = write_data_q[TickCyclesWidth-1:0] == '0;
      RegScanGap: field_error_wr0 = write_data_q[ScanGapWidth-1:0] == '0;
      RegMaintGap: begin
        field_error_wr0 = int'(write_data_q[MaintGapWidth-1:0]) < MaintGapMin
            || int'(write_data_q[MaintGapWidth-1:0]) > MaintGapMax;
      end
      RegMaxWalk: field_error_wr0 = write_data_q[MaxWalkWidth-1:0] == '0;
      RegTimeout: field_error_wr0 = write_data_q[AxilDataWidth-1:TimeoutWidth] != '0;
      RegLimit: field_error_wr0 = int'(write_data_q[LimitWidth-1:0]) > Capacity;
      RegMboxCommand: begin
        field_error_wr0 = write_command.command == CommandInsert && !insert_state_ok_wr0;
      end
      RegCtrl, RegHashKey0, RegHashKey1, RegMboxTenant, RegMboxPorts, RegMboxSrcAddr,
          RegMboxDstAddr:
      ;
      default: writable_wr0 = 1'b0;
    endcase
  end

  // The scan rule is summed here with the written value in place of its register, and
  // compared in the next cycle.
  assign scan_tick_cycles_wr0 = write_address_q.name == RegTickCycles
      ? write_data_q[TickCyclesWidth-1:0] : regs_tick_cycles;
  assign scan_gap_wr0 = write_address_q.name == RegScanGap
      ? write_data_q[ScanGapWidth-1:0] : regs_scan_gap;
  assign scan_maint_gap_wr0 = write_address_q.name == RegMaintGap
      ? write_data_q[MaintGapWidth-1:0] : regs_maint_gap;
  assign scan_sum_wr0 = ScanSumWidth'(scan_gap_wr0)
      + (ScanSumWidth'(scan_maint_gap_wr0) << ScanMaintShift) + ScanSumWidth'(ScanSlackCycles);

  // WRITE CHECKS, SECOND CYCLE AND COMMIT
  // The state rules read the live flags in the commit cycle, except the tenant counts,
  // which are taken one cycle old to keep their OR tree off the commit path.
  logic                        write_valid_wr1;
  logic                        write_static_error_wr1;
  logic [    ScanSumWidth-1:0] scan_sum_wr1;
  logic [ TickCyclesWidth-1:0] scan_tick_cycles_wr1;
  logic [ScanProductWidth-1:0] scan_rows_wr1;
  logic [ScanProductWidth-1:0] scan_ticks_wr1;
  logic                        rule_error_wr1;
  logic                        write_error_wr1;
  logic                        commit_wr1;
  logic                        command_commit_wr1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_wr1 <= 1'b0;
      count_busy_q <= 1'b0;
    end else begin
      write_valid_wr1 <= write_start_wr0;
      count_busy_q <= track_regs_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_start_wr0) begin
      write_static_error_wr1 <= write_strobe_q != '1 || !writable_wr0 || field_error_wr0;
      scan_sum_wr1 <= scan_sum_wr0;
      scan_tick_cycles_wr1 <= scan_tick_cycles_wr0;
    end
  end

  assign scan_rows_wr1  = ScanProductWidth'(scan_sum_wr1) << RowsLog2;
  assign scan_ticks_wr1 = ScanProductWidth'(scan_tick_cycles_wr1) << ScanPassTicksLog2;

  always_comb begin
    rule_error_wr1 = 1'b0;
    case (write_address_q.name)
      RegCtrl: rule_error_wr1 = write_data_q[0] && table_clear_busy;
      RegTickCycles, RegScanGap, RegMaintGap: rule_error_wr1 = scan_rows_wr1 > scan_ticks_wr1;
      RegHashKey0, RegHashKey1: begin
        rule_error_wr1 = regs_enable || table_clear_busy || mailbox_pending_q || count_busy_q;
      end
      RegMboxTenant, RegMboxPorts, RegMboxSrcAddr, RegMboxDstAddr: begin
        rule_error_wr1 = mailbox_pending_q;
      end
      RegMboxCommand: begin
        rule_error_wr1 = mailbox_pending_q || table_clear_busy
            || (write_command.command == CommandFlush && aging_regs_flush_pending[mbox_tenant_q]);
      end
      default: ;
    endcase
  end

  assign write_error_wr1 = write_static_error_wr1 || rule_error_wr1;
  assign commit_wr1 = write_valid_wr1 && !write_error_wr1;

  // TICK RESTART
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tick_restart <= 1'b0;
    end else begin
      regs_tick_restart <= commit_wr1 && write_address_q.name == RegTickCycles;
    end
  end
  assign command_commit_wr1 = commit_wr1 && write_address_q.name == RegMboxCommand;

  // WRITE RESPONSE
  // The reset also gates both response valids, so that none is offered in
  // reset whatever state the flops start in.
  logic write_response_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_response_q <= 1'b0;
      s_axil_bresp     <= RespOkay;
    end else if (write_valid_wr1) begin
      write_response_q <= 1'b1;
      s_axil_bresp     <= write_error_wr1 ? RespSlverr : RespOkay;
    end else if (s_axil_bready) begin
      write_response_q <= 1'b0;
    end
  end

  assign s_axil_bvalid = rst_n && write_response_q;

  // CONFIGURATION AND MAILBOX KEY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable <= 1'b0;
      regs_tick_cycles <= TickCyclesWidth'(TickCyclesDefault);
      regs_scan_gap <= ScanGapWidth'(ScanGapDefault);
      regs_maint_gap <= MaintGapWidth'(MaintGapDefault);
      regs_max_walk <= MaxWalkWidth'(MaxWalkDefault);
      mbox_tenant_q <= '0;
      mbox_protocol_q <= '0;
      mbox_src_port_q <= '0;
      mbox_dst_port_q <= '0;
      mbox_command_q <= CommandLookup;
      mbox_state_q <= '0;
    end else if (commit_wr1) begin
      case (write_address_q.name)
        RegCtrl: regs_enable <= write_data_q[0];
        RegTickCycles: regs_tick_cycles <= write_data_q[TickCyclesWidth-1:0];
        RegScanGap: regs_scan_gap <= write_data_q[ScanGapWidth-1:0];
        RegMaintGap: regs_maint_gap <= write_data_q[MaintGapWidth-1:0];
        RegMaxWalk: regs_max_walk <= write_data_q[MaxWalkWidth-1:0];
        RegMboxTenant: begin
          mbox_tenant_q   <= write_tenant.tenant;
          mbox_protocol_q <= write_tenant.protocol;
        end
        RegMboxPorts: {mbox_src_port_q, mbox_dst_port_q} <= write_data_q;
        RegMboxCommand: begin
          mbox_command_q <= write_command.command;
          mbox_state_q   <= write_command.state;
        end
        default: ;
      endcase
    end
  end

  for (genvar state = 0; state < States; state++) begin : g_timeout
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_timeout[state] <= TimeoutReset[state];
      end else if (commit_wr1 && write_address_q.name == RegTimeout
                   && int'(write_address_q.index) == state) begin
        regs_timeout[state] <= write_data_q[TimeoutWidth-1:0];
      end
    end
  end

  // A LIMIT field above the capacity cannot be written, and at sizes whose capacity
  // does not fit the field the reset value is the largest field value.
  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_limit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_limit[tenant] <= LimitWidth'(Capacity);
      end else if (commit_wr1 && write_address_q.name == RegLimit
                   && int'(write_address_q.index) == tenant) begin
        regs_limit[tenant] <= write_data_q[LimitWidth-1:0];
      end
    end
  end

  // SECRET KEYS
  // Word 0 of a way is the top word of its key, where the hash takes k[0].
  for (genvar way = 0; way < Ways; way++) begin : g_way
    register_e key_register;

    assign key_register = way == 0 ? RegHashKey0 : RegHashKey1;

    for (genvar word = 0; word < HashKeyWords; word++) begin : g_word
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hash_key_q[way][word] <= '0;
        end else if (commit_wr1 && write_address_q.name == key_register
                     && int'(write_address_q.index) == word) begin
          hash_key_q[way][word] <= write_data_q;
        end
      end

      assign regs_hash_key[way][HashKeyWidth-1-word*WordWidth-:WordWidth] = hash_key_q[way][word];
    end
  end

  // MAILBOX ADDRESSES
  for (genvar word = 0; word < AddrWords; word++) begin : g_mbox_addr
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mbox_src_addr_q[word] <= '0;
        mbox_dst_addr_q[word] <= '0;
      end else begin
        if (commit_wr1 && write_address_q.name == RegMboxSrcAddr
            && int'(write_address_q.index) == word) begin
          mbox_src_addr_q[word] <= write_data_q;
        end
        if (commit_wr1 && write_address_q.name == RegMboxDstAddr
            && int'(write_address_q.index) == word) begin
          mbox_dst_addr_q[word] <= write_data_q;
        end
      end
    end
  end

  // MAILBOX HANDSHAKE AND REPLY
  // The key and command registers cannot be written while PENDING is 1, so the request
  // is driven from them directly.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mailbox_pending_q <= 1'b0;
      regs_ingress_mailbox_valid <= 1'b0;
      mailbox_reply_q <= '0;
    end else begin
      if (command_commit_wr1) begin
        mailbox_pending_q <= 1'b1;
      end else if (track_regs_mailbox_done_cc0) begin
        mailbox_pending_q <= 1'b0;
      end
      if (command_commit_wr1) begin
        regs_ingress_mailbox_valid <= 1'b1;
      end else if (ingress_regs_mailbox_ready) begin
        regs_ingress_mailbox_valid <= 1'b0;
      end
      if (track_regs_mailbox_done_cc0) begin
        mailbox_reply_q <= track_regs_mailbox_reply_cc0;
      end
    end
  end

  always_comb begin
    regs_ingress_mailbox = '0;
    regs_ingress_mailbox.command = mbox_command_q;
    regs_ingress_mailbox.insert_state = mbox_command_q == CommandInsert
        ? pac_ct_state_e'(mbox_state_q) : StateSynSent;
    regs_ingress_mailbox.packet.tenant = mbox_tenant_q;
    regs_ingress_mailbox.packet.protocol = mbox_protocol_q;
    regs_ingress_mailbox.packet.src_port = mbox_src_port_q;
    regs_ingress_mailbox.packet.dst_port = mbox_dst_port_q;
    regs_ingress_mailbox.packet.src_addr = mbox_src_addr_q;
    regs_ingress_mailbox.packet.dst_addr = mbox_dst_addr_q;
  end

  // READ CHANNEL
  // Every read takes two cycles from its address to its response register, so the
  // register mux and the counter port each have a cycle of their own.
  logic                         read_busy_q;
  logic                         read_valid_rd1;
  logic                         read_valid_rd2;
  address_t                     read_address_q;
  logic     [AxilDataWidth-1:0] read_data_rd1;
  logic                         read_error_rd1;
  logic                         read_counter_rd1;
  logic     [AxilDataWidth-1:0] read_data_rd2;
  logic                         read_error_rd2;
  logic                         read_counter_rd2;
  logic                         regs_counters_read_rd1;
  logic                         regs_counters_results_rd1;
  logic     [AxilDataWidth-1:0] counters_regs_data_rd2;

  assign s_axil_arready = rst_n && !read_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q <= 1'b0;
      read_valid_rd1 <= 1'b0;
      read_valid_rd2 <= 1'b0;
    end else begin
      read_valid_rd1 <= s_axil_arvalid && s_axil_arready;
      read_valid_rd2 <= read_valid_rd1;
      if (s_axil_arvalid && s_axil_arready) begin
        read_busy_q <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        read_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      read_address_q <= decode_address(s_axil_araddr);
    end
  end

  // READ MUX
  assign read_counter_rd1 = read_address_q.name inside {RegCounter, RegResults};
  assign regs_counters_read_rd1 = read_valid_rd1 && read_counter_rd1;
  assign regs_counters_results_rd1 = read_address_q.name == RegResults;

  always_comb begin
    read_data_rd1  = '0;
    read_error_rd1 = 1'b0;
    case (read_address_q.name)
      RegId: read_data_rd1 = IdValue;
      RegConfig: read_data_rd1 = {IsV6, (AxilDataWidth - 1)'(ROWS_PER_WAY)};
      RegCtrl: read_data_rd1 = AxilDataWidth'(regs_enable);
      RegStatus: read_data_rd1 = AxilDataWidth'({mailbox_pending_q, table_clear_busy});
      RegTickCycles: read_data_rd1 = AxilDataWidth'(regs_tick_cycles);
      RegTick: read_data_rd1 = AxilDataWidth'(aging_regs_tick);
      RegScanGap: read_data_rd1 = AxilDataWidth'(regs_scan_gap);
      RegMaintGap: read_data_rd1 = AxilDataWidth'(regs_maint_gap);
      RegMaxWalk: read_data_rd1 = AxilDataWidth'(regs_max_walk);
      RegFlushPending: read_data_rd1 = AxilDataWidth'(aging_regs_flush_pending);
      RegEpochs: read_data_rd1 = AxilDataWidth'(aging_regs_epochs);
      RegStashUsed: read_data_rd1 = AxilDataWidth'(stash_regs_used);
      RegCounter, RegResults: ;
      RegTimeout: begin
        for (int state = 0; state < States; state++) begin
          if (int'(read_address_q.index) == state) begin
            read_data_rd1 = AxilDataWidth'(regs_timeout[state]);
          end
        end
      end
      RegStashCharge: read_data_rd1 = AxilDataWidth'(stash_regs_charge[read_address_q.index]);
      RegHashKey0, RegHashKey1: begin
        for (int word = 0; word < HashKeyWords; word++) begin
          if (int'(read_address_q.index) == word) begin
            read_data_rd1 = hash_key_q[read_address_q.name==RegHashKey1][word];
          end
        end
      end
      RegLimit: read_data_rd1 = AxilDataWidth'(regs_limit[read_address_q.index]);
      RegCount: read_data_rd1 = AxilDataWidth'(track_regs_count[read_address_q.index]);
      RegMboxTenant: read_data_rd1 = AxilDataWidth'({mbox_protocol_q, 4'b0000, mbox_tenant_q});
      RegMboxPorts: read_data_rd1 = {mbox_src_port_q, mbox_dst_port_q};
      RegMboxSrcAddr, RegMboxDstAddr: begin
        for (int word = 0; word < AddrWords; word++) begin
          if (int'(read_address_q.index) == word) begin
            read_data_rd1 = read_address_q.name == RegMboxSrcAddr
                ? mbox_src_addr_q[word] : mbox_dst_addr_q[word];
          end
        end
      end
      RegMboxCommand: read_data_rd1 = AxilDataWidth'({mbox_state_q, 2'b00, mbox_command_q});
      RegMboxStatus: begin
        read_data_rd1 = AxilDataWidth'({
          mailbox_reply_q.state,
          mailbox_reply_q.reply,
          mailbox_reply_q.status,
          3'b000,
          mailbox_pending_q
        });
      end
      default: read_error_rd1 = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_rd2 <= '0;
      read_error_rd2 <= 1'b0;
      read_counter_rd2 <= 1'b0;
    end else if (read_valid_rd1) begin
      read_data_rd2 <= read_data_rd1;
      read_error_rd2 <= read_error_rd1;
      read_counter_rd2 <= read_counter_rd1;
    end
  end

  // COUNTERS
  pac_ct_counters u_counters (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .track_regs_result_valid_cc0 (track_regs_result_valid_cc0),
      .track_regs_result_tenant_cc0(track_regs_result_tenant_cc0),
      .track_regs_result_status_cc0(track_regs_result_status_cc0),
      .aging_regs_event_sent       (aging_regs_event_sent),
      .aging_regs_event_dropped    (aging_regs_event_dropped),
      .aging_regs_pass_done        (aging_regs_pass_done),
      .cuckoo_regs_move_done       (cuckoo_regs_move_done),
      .cuckoo_regs_walk_limit      (cuckoo_regs_walk_limit),
      .regs_counters_read_rd1      (regs_counters_read_rd1),
      .regs_counters_results_rd1   (regs_counters_results_rd1),
      .regs_counters_kind_rd1      (read_address_q.kind),
      .regs_counters_tenant_rd1    (read_address_q.index),
      .counters_regs_data_rd2      (counters_regs_data_rd2)
  );

  // READ RESPONSE
  logic read_response_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_response_q <= 1'b0;
      s_axil_rdata    <= '0;
      s_axil_rresp    <= RespOkay;
    end else if (read_valid_rd2) begin
      read_response_q <= 1'b1;
      s_axil_rdata    <= read_counter_rd2 ? counters_regs_data_rd2 : read_data_rd2;
      s_axil_rresp    <= read_error_rd2 ? RespSlverr : RespOkay;
    end else if (s_axil_rready) begin
      read_response_q <= 1'b0;
    end
  end

  assign s_axil_rvalid = rst_n && read_response_q;

endmodule
