// Assertions on the tracker's register block and mailbox.
module pac_ct_regs_checker
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic            [  AxilAddrWidth-1:0]                   s_axil_awaddr,
    input logic                                                    s_axil_awvalid,
    input logic                                                    s_axil_awready,
    input logic            [  AxilDataWidth-1:0]                   s_axil_wdata,
    input logic            [AxilDataWidth/8-1:0]                   s_axil_wstrb,
    input logic                                                    s_axil_wvalid,
    input logic                                                    s_axil_wready,
    input logic            [                1:0]                   s_axil_bresp,
    input logic                                                    s_axil_bvalid,
    input logic                                                    s_axil_bready,
    input logic            [  AxilAddrWidth-1:0]                   s_axil_araddr,
    input logic                                                    s_axil_arvalid,
    input logic                                                    s_axil_arready,
    input logic            [  AxilDataWidth-1:0]                   s_axil_rdata,
    input logic            [                1:0]                   s_axil_rresp,
    input logic                                                    s_axil_rvalid,
    input logic                                                    s_axil_rready,
    input logic                                                    regs_enable,
    input logic            [           Ways-1:0][HashKeyWidth-1:0] regs_hash_key,
    input logic            [TickCyclesWidth-1:0]                   regs_tick_cycles,
    input logic            [   ScanGapWidth-1:0]                   regs_scan_gap,
    input logic            [  MaintGapWidth-1:0]                   regs_maint_gap,
    input logic            [   MaxWalkWidth-1:0]                   regs_max_walk,
    input logic            [         States-1:0][TimeoutWidth-1:0] regs_timeout,
    input logic            [        Tenants-1:0][  LimitWidth-1:0] regs_limit,
    input logic                                                    regs_ingress_mailbox_valid,
    input pac_ct_mailbox_t                                         regs_ingress_mailbox,
    input logic                                                    ingress_regs_mailbox_ready,
    input logic                                                    track_regs_mailbox_done_cc0,
    input logic                                                    table_clear_busy,
    input logic            [        Tenants-1:0]                   aging_regs_flush_pending,
    input logic            [        Tenants-1:0][  CountWidth-1:0] track_regs_count,
    input logic                                                    mailbox_pending_q
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int Capacity = SlotsPerOp * ROWS_PER_WAY + StashEntries;

  // BYTE ADDRESSES
  localparam logic [AxilAddrWidth-1:0] AddressCtrl = 12'h008;
  localparam logic [AxilAddrWidth-1:0] AddressTickCycles = 12'h010;
  localparam logic [AxilAddrWidth-1:0] AddressScanGap = 12'h018;
  localparam logic [AxilAddrWidth-1:0] AddressMaintGap = 12'h01C;
  localparam logic [AxilAddrWidth-1:0] AddressMaxWalk = 12'h020;
  localparam logic [AxilAddrWidth-1:0] AddressTimeout = 12'h080;
  localparam logic [AxilAddrWidth-1:0] AddressHashKey0 = 12'h100;
  localparam logic [AxilAddrWidth-1:0] AddressHashKey1 = 12'h140;
  localparam logic [AxilAddrWidth-1:0] AddressLimit = 12'h180;
  localparam logic [AxilAddrWidth-1:0] AddressMboxCommand = 12'h230;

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

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BUILD SIZE
  initial begin
    a_rows_per_way :
    assert (ROWS_PER_WAY == (1 << $clog2(
        ROWS_PER_WAY
    )) && ROWS_PER_WAY >= RowsPerWayMin && ROWS_PER_WAY <= (1 << RowFieldWidth))
    else $error("ROWS_PER_WAY %0d is no power of two from 1024 to 65536", ROWS_PER_WAY);
  end

  // WRITES AS SEEN ON THE BUS
  // A response is new in its first cycle, and an accepted write has already changed its
  // register in that cycle.
  logic [  AxilAddrWidth-1:0] write_address_seen;
  logic [  AxilDataWidth-1:0] write_data_seen;
  logic [AxilDataWidth/8-1:0] write_strobe_seen;
  logic [  AxilAddrWidth-1:0] read_address_seen;
  logic                       rvalid_before;
  logic                       r_handshake_before;
  logic                       response_new_read;
  logic                       bvalid_before;
  logic                       b_handshake_before;
  logic                       response_new;
  logic                       accepted_new;
  logic                       aw_open;
  logic                       w_open;
  logic                       ar_open;

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_address_seen <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data_seen   <= s_axil_wdata;
      write_strobe_seen <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      read_address_seen <= s_axil_araddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_before <= 1'b0;
      b_handshake_before <= 1'b0;
      rvalid_before <= 1'b0;
      r_handshake_before <= 1'b0;
      aw_open <= 1'b0;
      w_open <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      bvalid_before <= s_axil_bvalid;
      b_handshake_before <= s_axil_bvalid && s_axil_bready;
      rvalid_before <= s_axil_rvalid;
      r_handshake_before <= s_axil_rvalid && s_axil_rready;
      if (s_axil_bvalid && s_axil_bready) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) aw_open <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_open <= 1'b1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        ar_open <= 1'b0;
      end else if (s_axil_arvalid && s_axil_arready) begin
        ar_open <= 1'b1;
      end
    end
  end

  assign response_new = s_axil_bvalid && (!bvalid_before || b_handshake_before);
  assign accepted_new = response_new && s_axil_bresp == RespOkay;
  assign response_new_read = s_axil_rvalid && (!rvalid_before || r_handshake_before);

  // REGISTER MAP
  function automatic logic writable(input logic [AxilAddrWidth-1:0] address);
    int offset;
    offset = int'(address);
    return offset inside {'h008, 'h010, 'h018, 'h01C, 'h020, 'h200, 'h204, 'h230}
        || (offset >= 'h080 && offset < 'h080 + 4 * States && offset % 4 == 0)
        || (offset >= 'h100 && offset < 'h100 + 4 * HashKeyWords && offset % 4 == 0)
        || (offset >= 'h140 && offset < 'h140 + 4 * HashKeyWords && offset % 4 == 0)
        || (offset >= 'h180 && offset < 'h1C0 && offset % 4 == 0)
        || (offset >= 'h210 && offset < 'h210 + AddrWidth / 8 && offset % 4 == 0)
        || (offset >= 'h220 && offset < 'h220 + AddrWidth / 8 && offset % 4 == 0);
  endfunction

  function automatic logic readable(input logic [AxilAddrWidth-1:0] address);
    int offset;
    offset = int'(address);
    return writable(
        address
    ) || (offset <= 'h040 && offset % 4 == 0) ||
        (offset >= 'h0C0 && offset < 'h100 && offset % 4 == 0) ||
        (offset >= 'h1C0 && offset < 'h200 && offset % 4 == 0) || offset == 'h234 ||
        (offset >= 'h400 && offset < 'h400 + 'h40 * CountKinds && offset % 4 == 0);
  endfunction

  function automatic logic accepted_at(input logic [AxilAddrWidth-1:0] address);
    return accepted_new && write_address_seen == address;
  endfunction

  // SHADOW REGISTERS
  // Each follows only the writes that were answered OKAY, so a refused write that
  // changes its register fails the compare.
  logic                                               shadow_enable;
  logic [TickCyclesWidth-1:0]                         shadow_tick_cycles;
  logic [   ScanGapWidth-1:0]                         shadow_scan_gap;
  logic [  MaintGapWidth-1:0]                         shadow_maint_gap;
  logic [   MaxWalkWidth-1:0]                         shadow_max_walk;
  logic [         States-1:0][TimeoutWidth-1:0]       shadow_timeout;
  logic [        Tenants-1:0][  LimitWidth-1:0]       shadow_limit;
  logic [           Ways-1:0][HashKeyWords-1:0][31:0] shadow_hash_key;
  logic [           Ways-1:0][HashKeyWords-1:0][31:0] hash_key_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_enable <= 1'b0;
      shadow_tick_cycles <= TickCyclesWidth'(TickCyclesDefault);
      shadow_scan_gap <= ScanGapWidth'(ScanGapDefault);
      shadow_maint_gap <= MaintGapWidth'(MaintGapDefault);
      shadow_max_walk <= MaxWalkWidth'(MaxWalkDefault);
      shadow_timeout <= TimeoutReset;
      shadow_limit <= {Tenants{LimitWidth'(Capacity)}};
      shadow_hash_key <= '0;
    end else begin
      if (accepted_at(AddressCtrl)) shadow_enable <= write_data_seen[0];
      if (accepted_at(AddressTickCycles))
        shadow_tick_cycles <= write_data_seen[TickCyclesWidth-1:0];
      if (accepted_at(AddressScanGap)) shadow_scan_gap <= write_data_seen[ScanGapWidth-1:0];
      if (accepted_at(AddressMaintGap)) shadow_maint_gap <= write_data_seen[MaintGapWidth-1:0];
      if (accepted_at(AddressMaxWalk)) shadow_max_walk <= write_data_seen[MaxWalkWidth-1:0];
      for (int state = 0; state < States; state++) begin
        if (accepted_at(AddressTimeout + AxilAddrWidth'(4 * state))) begin
          shadow_timeout[state] <= write_data_seen[TimeoutWidth-1:0];
        end
      end
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (accepted_at(AddressLimit + AxilAddrWidth'(4 * tenant))) begin
          shadow_limit[tenant] <= write_data_seen[LimitWidth-1:0];
        end
      end
      for (int word = 0; word < HashKeyWords; word++) begin
        if (accepted_at(AddressHashKey0 + AxilAddrWidth'(4 * word))) begin
          shadow_hash_key[0][word] <= write_data_seen;
        end
        if (accepted_at(AddressHashKey1 + AxilAddrWidth'(4 * word))) begin
          shadow_hash_key[1][word] <= write_data_seen;
        end
      end
    end
  end

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      for (int word = 0; word < HashKeyWords; word++) begin
        hash_key_words[way][word] = regs_hash_key[way][HashKeyWidth-1-32*word-:32];
      end
    end
  end

  // The shadow takes a new value at the end of the response's first cycle, so the
  // compare is made on the cycles that follow it.
  a_enable_shadow :
  assert property (!response_new |-> regs_enable == shadow_enable)
  else $error("CTRL.ENABLE changed without an accepted write");

  a_tick_cycles_shadow :
  assert property (!response_new |-> regs_tick_cycles == shadow_tick_cycles)
  else $error("TICK_CYCLES changed without an accepted write");

  a_scan_gap_shadow :
  assert property (!response_new |-> regs_scan_gap == shadow_scan_gap)
  else $error("SCAN_GAP changed without an accepted write");

  a_maint_gap_shadow :
  assert property (!response_new |-> regs_maint_gap == shadow_maint_gap)
  else $error("MAINT_GAP changed without an accepted write");

  a_max_walk_shadow :
  assert property (!response_new |-> regs_max_walk == shadow_max_walk)
  else $error("MAX_WALK changed without an accepted write");

  a_timeout_shadow :
  assert property (!response_new |-> regs_timeout == shadow_timeout)
  else $error("a TIMEOUT changed without an accepted write");

  a_limit_shadow :
  assert property (!response_new |-> regs_limit == shadow_limit)
  else $error("a LIMIT changed without an accepted write");

  a_hash_key_shadow :
  assert property (!response_new |-> hash_key_words == shadow_hash_key)
  else $error("a HASH_KEY word changed without an accepted write");

  a_response_after_commit :
  assert property (response_new |=> regs_enable == shadow_enable
                   && regs_tick_cycles == shadow_tick_cycles && regs_scan_gap == shadow_scan_gap
                   && regs_maint_gap == shadow_maint_gap && regs_max_walk == shadow_max_walk
                   && regs_timeout == shadow_timeout && regs_limit == shadow_limit
                   && hash_key_words == shadow_hash_key)
  else $error("register not at its written value in the cycle after the write response");

  // WRITE RULES AS INVARIANTS
  logic [63:0] scan_rows;
  logic [63:0] scan_ticks;

  assign scan_rows  = 64'(ROWS_PER_WAY) * (64'(regs_scan_gap) + 4 * 64'(regs_maint_gap) + 32);
  assign scan_ticks = 64'(16384) * 64'(regs_tick_cycles);

  a_settings_range :
  assert property (regs_tick_cycles != '0 && regs_scan_gap != '0 && regs_max_walk != '0
                   && int'(regs_maint_gap) >= MaintGapMin && int'(regs_maint_gap) <= MaintGapMax)
  else $error("TICK_CYCLES, SCAN_GAP, MAINT_GAP or MAX_WALK out of range");

  a_scan_rule :
  assert property (scan_rows <= scan_ticks)
  else $error("scan rule broken: %0d row cycles against %0d", scan_rows, scan_ticks);

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_limit
    a_limit_capacity :
    assert property (int'(regs_limit[tenant]) <= Capacity)
    else $error("LIMIT[%0d] above the capacity", tenant);
  end

  a_enable_after_clear :
  assert property ($rose(regs_enable) |-> !$past(table_clear_busy))
  else $error("ENABLE set while the clear ran");

  a_hash_key_quiet :
  assert property ($changed(
      regs_hash_key
  ) |-> $past(
      !regs_enable && !table_clear_busy && !mailbox_pending_q
  ) && $past(
      track_regs_count == '0, 2
  ))
  else $error("HASH_KEY written while enabled, clearing, pending or holding connections");

  // MAILBOX
  logic command_accepted;

  assign command_accepted = accepted_new && write_address_seen == AddressMboxCommand;

  a_pending_by_command :
  assert property ($rose(mailbox_pending_q) |-> command_accepted)
  else $error("PENDING set without an accepted MBOX_COMMAND write");

  a_command_sets_pending :
  assert property (command_accepted |-> mailbox_pending_q && regs_ingress_mailbox_valid)
  else $error("accepted MBOX_COMMAND write did not start the command");

  a_pending_by_reply :
  assert property ($fell(mailbox_pending_q) |-> $past(track_regs_mailbox_done_cc0))
  else $error("PENDING cleared without a reply");

  a_reply_while_pending :
  assert property (track_regs_mailbox_done_cc0 |-> mailbox_pending_q && !regs_ingress_mailbox_valid)
  else $error("mailbox reply with no command in flight");

  a_request_pending :
  assert property (regs_ingress_mailbox_valid |-> mailbox_pending_q)
  else $error("mailbox request without PENDING");

  a_request_held :
  assert property (regs_ingress_mailbox_valid && !ingress_regs_mailbox_ready |=>
                   regs_ingress_mailbox_valid && $stable(
      regs_ingress_mailbox
  ))
  else $error("mailbox request dropped or changed before ready");

  a_key_held_while_pending :
  assert property (mailbox_pending_q && $past(mailbox_pending_q) |-> $stable(regs_ingress_mailbox))
  else $error("mailbox key or command changed while PENDING");

  a_command_after_clear :
  assert property ($rose(mailbox_pending_q) |-> !$past(table_clear_busy))
  else $error("mailbox command accepted while the clear ran");

  logic mailbox_flush_pending;

  assign mailbox_flush_pending = aging_regs_flush_pending[regs_ingress_mailbox.packet.tenant];

  a_flush_not_pending :
  assert property ($rose(
      mailbox_pending_q
  ) && regs_ingress_mailbox.command == CommandFlush |-> !$past(
      mailbox_flush_pending
  ))
  else $error("FLUSH accepted for a tenant whose flush is pending");

  a_insert_state :
  assert property (regs_ingress_mailbox_valid && regs_ingress_mailbox.command == CommandInsert
                   |-> (regs_ingress_mailbox.packet.protocol == ProtocolTcp
                        ? int'(regs_ingress_mailbox.insert_state) <= int'(StateClose)
                        : regs_ingress_mailbox.insert_state inside {StateUnreplied, StateReplied}))
  else $error("INSERT state does not suit the protocol");

  a_request_unused_zero :
  assert property (regs_ingress_mailbox_valid |-> regs_ingress_mailbox.packet.tag == '0
                   && regs_ingress_mailbox.packet.create == 1'b0
                   && regs_ingress_mailbox.packet.tcp_flags == '0)
  else $error("mailbox packet carries tag, create or flags");

  // RESET
  // Checked from the second cycle of reset, because a reset that is low from time zero
  // reaches the flops only at the first clock edge in simulation.
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready
                   && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid
                   && !regs_ingress_mailbox_valid)
  else $error("AXI4-Lite port or mailbox request active in reset");

  // AXI4-LITE, SLAVE RULES
  a_one_write :
  assert property (!(aw_open && s_axil_awready) && !(w_open && s_axil_wready))
  else $error("second write address or data taken before the response");

  a_one_read :
  assert property (ar_open |-> !s_axil_arready)
  else $error("second read address taken before the response");

  a_bvalid_after_both :
  assert property (s_axil_bvalid |-> aw_open && w_open)
  else $error("write response before address and data");

  a_rvalid_after_address :
  assert property (s_axil_rvalid |-> ar_open)
  else $error("read response without a read");

  a_bvalid_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("write response dropped or changed before bready");

  a_rvalid_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("read response dropped or changed before rready");

  a_response_codes :
  assert property ((s_axil_bvalid |-> s_axil_bresp inside {RespOkay, RespSlverr})
                   and (s_axil_rvalid |-> s_axil_rresp inside {RespOkay, RespSlverr}))
  else $error("response code other than OKAY or SLVERR");

  a_refused_read_zero :
  assert property (s_axil_rvalid && s_axil_rresp == RespSlverr |-> s_axil_rdata == '0)
  else $error("refused read returns data");

  a_accepted_write_legal :
  assert property (accepted_new |-> write_strobe_seen == '1 && writable(write_address_seen))
  else
    $error("write to 0x%03h with strobe 0x%h answered OKAY", write_address_seen, write_strobe_seen);

  a_read_response_code :
  assert property (response_new_read |-> (s_axil_rresp == RespOkay) == readable(read_address_seen))
  else $error("read of 0x%03h answered %0d", read_address_seen, s_axil_rresp);

  a_control_known :
  assert property (!$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        regs_ingress_mailbox_valid,
        mailbox_pending_q
      }
  ))
  else $error("AXI4-Lite or mailbox control output unknown");

  // AXI4-LITE, MASTER RULES
  a_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("write address dropped or changed before awready");

  a_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else $error("write data dropped or changed before wready");

  a_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else $error("read address dropped or changed before arready");

endmodule

bind pac_ct_regs pac_ct_regs_checker #(.ROWS_PER_WAY(ROWS_PER_WAY)) u_checker (.*);
