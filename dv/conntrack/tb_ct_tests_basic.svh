// RESET AND CLEAR
task automatic test_reset_clear();
  logic [31:0] data;
  logic [1:0] response;
  bit ok;
  longint request_edge;
  longint response_edge;
  longint cycles;
  longint limit;
  ct_conn_t c;
  int tag;
  longint accepted_before;
  limit = ROWS_PER_WAY / 4 + 16;

  // a read in the first cycle after reset ends
  reset_block();
  u_axil.read(RegId, data, response, ok, request_edge, response_edge);
  ct_check(ok && response === RespOkay && data == IdValue, $sformatf(
           "ID read in the first cycle after reset: ok %0d %s 0x%08h", ok, resp_name(response), data));
  $display("first read after reset: AR taken %0d cycles after reset ended", request_edge - reset_end);

  // refused while the clear runs
  reg_write(RegCtrl, 1, RespSlverr);
  reg_write(RegHashKey0, 32'h1234_5678, RespSlverr);
  reg_write(RegMboxCommand, CmdLookup, RespSlverr);
  reg_read(RegCtrl, data);
  reg_read(RegHashKey0, data);
  c = random_conn(2, 6);
  tag = send(conn_key(c, 0, FlagSyn, 1'b1));

  // ENABLE again and again until the clear has ended, then the key must pass
  cycles = -1;
  for (int tries = 0; tries < 400; tries++) begin
    longint written;
    axil_write(RegCtrl, 1, 4'hF, response, ok, written, 1'b1);
    if (ok && response === RespOkay) begin
      cycles = written - reset_end;
      u_board.model.clear_done = 1'b1;
      break;
    end
    ct_check(written - reset_end <= limit + 8, $sformatf("ENABLE refused at cycle %0d, %0d after reset", written,
                                                         written - reset_end));
  end
  ct_check(cycles >= 0 && cycles <= limit + 8, $sformatf("ENABLE first accepted %0d cycles after reset, limit %0d",
                                                         cycles, limit));
  figure("enable_after_reset_cycles", cycles);
  drain(2000);
  ct_check(u_board.seen_result.exists(tag), "the key waiting through the clear got no result");

  // disabled: the key port stays closed
  enable(1'b0);
  accepted_before = u_keys.accepted;
  tag = send(conn_key(c, 1, FlagSyn | FlagAck, 1'b0));
  repeat (200) @(posedge clk);
  ct_check(u_keys.accepted == accepted_before, "a key was taken while ENABLE was 0");
  enable(1'b1);
  drain(2000);

  // second reset in the middle of nothing, with polling of CLEAR_BUSY
  reset_block(7);
  wait_clear(cycles);
  ct_check(cycles <= limit + 8, $sformatf("CLEAR_BUSY seen clear %0d cycles after reset, limit %0d", cycles, limit));
  figure("clear_cycles", cycles);
  reg_read(RegStatus, data);
  reg_read(RegTick, data);
  accepted_before = u_keys.accepted;
  tag = send(conn_key(c, 0, FlagAck, 1'b0));
  repeat (50) @(posedge clk);
  ct_check(u_keys.accepted == accepted_before, "a key was taken after the clear with ENABLE 0");
  set_random_hash();
  enable(1'b1);
  drain(2000);
  ct_check(u_board.seen_result.exists(tag) && u_board.seen_result[tag][7:5] == StatusMiss,
           "the connection survived the reset");
endtask

// REGISTERS
task automatic test_registers();
  logic [31:0] data;
  longint cycles;
  int rw[$];
  int unaligned[7];
  reset_block();
  wait_clear(cycles);

  // every address and a few unaligned ones
  for (int a = 0; a < 'h1000; a += 4) reg_read(a, data);
  unaligned = '{1, 2, 3, 'h0A, 'h181, 'h233, 'h402};
  foreach (unaligned[i]) reg_read(unaligned[i], data);

  // read-write registers take random values, reserved bits ignored
  for (int a = 0; a < 'h1000; a += 4) if (u_board.model.reg_kind(a) == 2 && a != RegMboxCommand && a != RegCtrl) rw.push_back(a);
  for (int round = 0; round < 3; round++) begin
    foreach (rw[i]) begin
      logic [31:0] value;
      value = next_random();
      // reserved bits of LIMIT only in the last round, which is the one that tests them
      if (rw[i] >= RegLimit && rw[i] < RegLimit + 64) value = round < 2 ? random_below(u_board.model.capacity + 2) : value;
      if (round == 2) begin
        // legal field values with reserved bits set
        case (rw[i])
          RegTickCycles: value = {8'hA5, 24'(8 + random_below(1000))};
          RegScanGap: value = {16'hFFFF, 16'(1 + random_below(16))};
          RegMaintGap: value = {27'h5A5A5A5, 5'(2 + random_below(3))};
          RegMaxWalk: value = {24'hFFFFFF, 8'(1 + random_below(255))};
          default: ;
        endcase
        if (rw[i] >= RegLimit && rw[i] < RegLimit + 64) value = {12'hFFF, 20'(random_below(u_board.model.capacity + 1))};
        if (rw[i] >= RegTimeout && rw[i] < RegTimeout + 40) value = random_below(32768);
      end
      reg_write(rw[i], value);
      reg_read(rw[i], data);
    end
  end
  reg_write(RegCtrl, 32'hFFFF_FFFE);
  reg_read(RegCtrl, data);

  // partial strobes, read-only and unused addresses
  foreach (rw[i]) begin
    logic [1:0] response;
    reg_write_full(rw[i], next_random(), 4'(1 + random_below(14)), RespSlverr, response);
    reg_read(rw[i], data);
  end
  for (int a = 0; a < 'h1000; a += 4) if (u_board.model.reg_kind(a) != 2) begin
    reg_write(a, next_random(), RespSlverr);
  end
  reg_write(RegCtrl + 1, 0, RespSlverr);
  reg_write(RegLimit + 2, 0, RespSlverr);
  for (int a = 0; a < 'h1000; a += 4) reg_read(a, data);

  // write rules
  reg_write(RegScanGap, 16);
  reg_write(RegMaintGap, 4);
  reg_write(RegTickCycles, 0, RespSlverr);
  reg_write(RegTickCycles, (ROWS_PER_WAY * 64 + 16383) / 16384 - 1, RespSlverr);
  reg_write(RegTickCycles, (ROWS_PER_WAY * 64 + 16383) / 16384, RespOkay);
  reg_write(RegScanGap, 17, RespSlverr);
  reg_write(RegMaintGap, 5, RespSlverr);
  reg_write(RegTickCycles, 1000);
  reg_write(RegScanGap, 0, RespSlverr);
  reg_write(RegScanGap, 1, RespOkay);
  reg_write(RegMaintGap, 1, RespSlverr);
  reg_write(RegMaintGap, 17, RespSlverr);
  reg_write(RegMaintGap, 2, RespOkay);
  reg_write(RegMaintGap, 16, RespOkay);
  reg_write(RegMaxWalk, 0, RespSlverr);
  reg_write(RegMaxWalk, 'h100, RespSlverr);
  reg_write(RegMaxWalk, 1, RespOkay);
  reg_write(RegTimeout + 4 * StClose, 'h8000, RespSlverr);
  reg_write(RegTimeout + 4 * StClose, 'h7FFF, RespOkay);
  reg_write(RegTimeout + 4 * StReplied, 32'h8000_0001, RespSlverr);
  reg_write(RegLimit + 4 * 5, u_board.model.capacity + 1, RespSlverr);
  reg_write(RegLimit + 4 * 5, u_board.model.capacity, RespOkay);
  for (int a = 0; a < 'h1000; a += 4) if (u_board.model.reg_kind(a) != 0) reg_read(a, data);

  // secret keys: refused while enabled and while a connection is counted
  begin
    ct_conn_t c;
    logic [31:0] status_word;
    reg_write(RegHashKey1 + 4, 32'hDEAD_BEEF, RespOkay);
    enable(1'b1);
    reg_write(RegHashKey1 + 4, 32'h0BAD_F00D, RespSlverr);
    c = random_conn(9, 6);
    void'(send(conn_key(c, 0, FlagSyn, 1'b1)));
    drain(2000);
    enable(1'b0);
    reg_write(RegHashKey0, 32'h0BAD_F00D, RespSlverr);
    // mailbox rules
    reg_write(RegMboxTenant, {16'b0, 8'd6, 4'b0, 4'd9});
    reg_write(RegMboxCommand, {24'b0, 4'd8, 2'b0, 2'(CmdInsert)}, RespSlverr);
    reg_write(RegMboxCommand, {24'b0, 4'd15, 2'b0, 2'(CmdInsert)}, RespSlverr);
    reg_write(RegMboxTenant, {16'b0, 8'd17, 4'b0, 4'd9});
    reg_write(RegMboxCommand, {24'b0, 4'd7, 2'b0, 2'(CmdInsert)}, RespSlverr);
    reg_write(RegMboxCommand, {24'b0, 4'd0, 2'b0, 2'(CmdInsert)}, RespSlverr);
    reg_write(RegMboxCommand, {24'b0, 4'd10, 2'b0, 2'(CmdInsert)}, RespSlverr);
    mailbox(CmdDelete, c, 0, 0, status_word);
    reg_write(RegHashKey0, 32'h0BAD_F00D, RespOkay);
    // a second FLUSH before the first completes; the scanner is stopped while disabled
    flush_tenant(4, status_word);
    reg_read(RegFlushPending, data);
    ct_check(data[4] == 1'b1, $sformatf("FLUSH_PENDING 0x%04h, bit 4 expected", data[15:0]));
    reg_read(RegEpochs, data);
    ct_check(data[15:0] == 16'h0010, $sformatf("EPOCHS 0x%04h after a FLUSH of tenant 4", data[15:0]));
    reg_write(RegMboxCommand, CmdFlush, RespSlverr);
    flush_tenant(5, status_word);
  end
  for (int a = 0; a < 'h1000; a += 4) if (u_board.model.reg_kind(a) != 0) reg_read(a, data);
  enable(1'b1);
endtask

// SINGLE TENANT
task automatic test_smoke();
  ct_conn_t c;
  ct_conn_t u;
  ct_conn_t other;
  start();
  c = random_conn(3, 6);
  void'(send_expect(conn_key(c, 0, FlagAck, 1'b0), StatusMiss, StNone));
  void'(send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusNew, StSynSent));
  void'(send_expect(conn_key(c, 1, FlagSyn | FlagAck, 1'b0), StatusHit, StSynRecv));
  void'(send_expect(conn_key(c, 0, FlagAck, 1'b0), StatusHit, StEstablished));
  for (int i = 0; i < 20; i++) void'(send_expect(conn_key(c, i % 2, FlagAck, random_below(2)), StatusHit, StEstablished));
  // the same 5-tuple in another tenant is another connection
  other = c;
  other.tenant = 4;
  void'(send_expect(conn_key(other, 0, FlagAck, 1'b0), StatusMiss, StNone));
  void'(send_expect(conn_key(other, 1, FlagSyn, 1'b1), StatusNew, StSynSent));
  void'(send_expect(conn_key(c, 1, FlagAck, 1'b0), StatusHit, StEstablished));
  u = random_conn(3, 17);
  void'(send_expect(conn_key(u, 1, 0, 1'b1), StatusNew, StUnreplied));
  void'(send_expect(conn_key(u, 1, FlagRst, 1'b0), StatusHit, StUnreplied));
  void'(send_expect(conn_key(u, 0, 0, 1'b0), StatusHit, StReplied));
  void'(send_expect(conn_key(u, 1, 0, 1'b1), StatusHit, StReplied));
  drain();
  repeat (100) begin
    void'(send(conn_key(random_conn(3, random_below(2) ? 6 : 17), random_below(2), FlagSyn, 1'b1)));
    repeat (random_below(4)) @(posedge clk);
  end
  drain();
  ct_check(u_board.model.count[3] == 102 && u_board.model.count[4] == 1, "connections counted");
endtask

// TCP TABLE
// Every state, class and direction once, each on its own connection.
task automatic test_tcp_table();
  ct_conn_t c;
  int path[$];
  start();
  for (int s = 0; s < 8; s++) begin
    for (int cls = 0; cls < 6; cls++) begin
      for (int dir = 0; dir < 2; dir++) begin
        // path of (class, direction) pairs to state s
        path.delete();
        path.push_back(ClsSyn << 1 | 0);
        case (s)
          StSynRecv: path.push_back(ClsSynAck << 1 | 1);
          StEstablished: path = '{ClsSyn << 1, ClsSynAck << 1 | 1, ClsAck << 1};
          StFinWait: path = '{ClsSyn << 1, ClsSynAck << 1 | 1, ClsAck << 1, ClsFin << 1};
          StCloseWait: path = '{ClsSyn << 1, ClsSynAck << 1 | 1, ClsAck << 1, ClsFin << 1 | 1};
          StLastAck: path = '{ClsSyn << 1, ClsSynAck << 1 | 1, ClsAck << 1, ClsFin << 1, ClsFin << 1 | 1};
          StTimeWait: path = '{ClsSyn << 1, ClsSynAck << 1 | 1, ClsAck << 1, ClsFin << 1, ClsFin << 1 | 1, ClsAck << 1};
          StClose: path.push_back(ClsRst << 1 | 1);
          default: ;
        endcase
        c = random_conn(s + 1, 6);
        foreach (path[i]) void'(send(conn_key(c, path[i] & 1, class_flags(path[i] >> 1), i == 0)));
        begin
          int flags;
          int next;
          flags = class_flags(cls);
          // other flags ride along and are ignored
          if (random_below(2)) flags |= 'h28;
          next = tcp_next(s, cls, dir);
          void'(send_expect(conn_key(c, dir, flags, random_below(2)), next < 0 ? StatusInvalid : StatusHit,
                            next < 0 ? s : next));
          // the state held
          void'(send_expect(conn_key(c, 0, FlagRst, 1'b0), StatusHit, StClose));
        end
        if (random_below(4) == 0) drain();
      end
    end
  end
  drain();

  // no connection: create set only opens on SYN
  for (int cls = 0; cls < 6; cls++) begin
    c = random_conn(12, 6);
    void'(send_expect(conn_key(c, 0, class_flags(cls), 1'b0), StatusMiss, StNone));
    void'(send_expect(conn_key(c, 0, class_flags(cls), 1'b1), cls == ClsSyn ? StatusNew : StatusInvalid,
                      cls == ClsSyn ? StSynSent : StNone));
  end

  // other protocols, with and without ports, flags ignored
  for (int p = 0; p < 6; p++) begin
    int protocol;
    protocol = p == 0 ? 17 : p == 1 ? 1 : p == 2 ? 0 : p == 3 ? 255 : p == 4 ? 47 : 58;
    c = random_conn(13, protocol);
    if (p % 2) begin
      c.a_port = 0;
      c.b_port = 0;
    end
    void'(send_expect(conn_key(c, 0, random_below(256), 1'b0), StatusMiss, StNone));
    void'(send_expect(conn_key(c, 0, random_below(256), 1'b1), StatusNew, StUnreplied));
    void'(send_expect(conn_key(c, 0, random_below(256), random_below(2)), StatusHit, StUnreplied));
    void'(send_expect(conn_key(c, 1, random_below(256), random_below(2)), StatusHit, StReplied));
    void'(send_expect(conn_key(c, 0, random_below(256), random_below(2)), StatusHit, StReplied));
    void'(send_expect(conn_key(c, 1, random_below(256), random_below(2)), StatusHit, StReplied));
  end

  // both endpoints equal: the source is always the low endpoint and the originator
  c = random_conn(14, 6);
  c.b_addr = c.a_addr;
  c.b_port = c.a_port;
  void'(send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusNew, StSynSent));
  void'(send_expect(conn_key(c, 1, FlagSyn | FlagAck, 1'b0), StatusInvalid, StSynSent));
  void'(send_expect(conn_key(c, 1, FlagAck, 1'b0), StatusInvalid, StSynSent));
  c.protocol = 17;
  void'(send_expect(conn_key(c, 0, 0, 1'b1), StatusNew, StUnreplied));
  void'(send_expect(conn_key(c, 1, 0, 1'b1), StatusHit, StUnreplied));
  drain();
endtask

// BACK TO BACK
task automatic check_consecutive(int first_tag, int count, string what);
  for (int i = 1; i < count; i++) begin
    int a;
    int b;
    a = (first_tag + i - 1) % 65536;
    b = (first_tag + i) % 65536;
    ct_check(u_board.seen_hs.exists(a) && u_board.seen_hs.exists(b) && u_board.seen_hs[b] == u_board.seen_hs[a] + 1,
             $sformatf("%s: keys %0d and %0d not taken in consecutive cycles", what, i - 1, i));
  end
endtask

task automatic test_back_to_back();
  ct_conn_t c;
  int first;
  int tenant;
  start();

  // a whole handshake and close in consecutive cycles
  for (int round = 0; round < 20; round++) begin
    c = random_conn(round % 16, 6);
    u_keys.hold = 1'b1;
    first = send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusNew, StSynSent);
    void'(send_expect(conn_key(c, 1, FlagSyn | FlagAck, 1'b0), StatusHit, StSynRecv));
    void'(send_expect(conn_key(c, 0, FlagAck, 1'b0), StatusHit, StEstablished));
    void'(send_expect(conn_key(c, 1, FlagAck, 1'b0), StatusHit, StEstablished));
    void'(send_expect(conn_key(c, 0, FlagFin | FlagAck, 1'b0), StatusHit, StFinWait));
    void'(send_expect(conn_key(c, 1, FlagFin | FlagAck, 1'b0), StatusHit, StLastAck));
    void'(send_expect(conn_key(c, 0, FlagAck, 1'b0), StatusHit, StTimeWait));
    void'(send_expect(conn_key(c, 0, FlagSyn, 1'b0), StatusHit, StSynSent));
    void'(send_expect(conn_key(c, 0, FlagRst, 1'b0), StatusHit, StClose));
    u_keys.hold = 1'b0;
    drain();
    check_consecutive(first, 9, "handshake");
  end

  // two SYNs of a new connection in consecutive cycles
  for (int round = 0; round < 16; round++) begin
    c = random_conn(round, round % 3 == 0 ? 17 : 6);
    u_keys.hold = 1'b1;
    first = send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusNew, c.protocol == 6 ? StSynSent : StUnreplied);
    void'(send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusHit, c.protocol == 6 ? StSynSent : StUnreplied));
    u_keys.hold = 1'b0;
    drain();
    check_consecutive(first, 2, "two SYNs");
  end

  // the same with the tenant one below its limit
  for (int round = 0; round < 8; round++) begin
    tenant = round;
    reg_write(RegLimit + 4 * tenant, u_board.model.count[tenant] + 1);
    c = random_conn(tenant, 6);
    u_keys.hold = 1'b1;
    first = send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusNew, StSynSent);
    void'(send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusHit, StSynSent));
    void'(send_expect(conn_key(random_conn(tenant, 6), 0, FlagSyn, 1'b1), StatusLimit, StNone));
    void'(send_expect(conn_key(c, 1, FlagSyn | FlagAck, 1'b1), StatusHit, StSynRecv));
    u_keys.hold = 1'b0;
    drain();
    check_consecutive(first, 4, "two SYNs at the limit");
  end

  // one connection, packets every cycle for a while, both directions
  c = random_conn(7, 6);
  void'(send(conn_key(c, 0, FlagSyn, 1'b1)));
  void'(send(conn_key(c, 1, FlagSyn | FlagAck, 1'b0)));
  u_keys.hold = 1'b1;
  first = send(conn_key(c, 0, FlagAck, 1'b0));
  for (int i = 0; i < 200; i++) void'(send(conn_key(c, random_below(2), FlagAck | (random_below(8) == 0 ? FlagFin : 0), 1'b0)));
  u_keys.hold = 1'b0;
  drain();
endtask

// MAILBOX
task automatic test_mailbox();
  ct_conn_t c;
  ct_conn_t u;
  logic [31:0] status_word;
  logic [31:0] data;
  longint cycles;
  reset_block();
  wait_clear(cycles);
  set_random_hash();

  // commands run while disabled
  c = random_conn(6, 6);
  mailbox(CmdLookup, c, 0, 0, status_word);
  mailbox(CmdInsert, c, 0, StEstablished, status_word);
  mailbox(CmdLookup, c, 0, 0, status_word);
  mailbox(CmdLookup, c, 1, 0, status_word);
  reg_read(RegCount + 4 * 6, data);
  ct_check(data == 1, $sformatf("COUNT[6] %0d after an INSERT", data));
  enable(1'b1);

  // keys see the inserted connection with its originator
  void'(send_expect(conn_key(c, 1, FlagFin, 1'b0), StatusHit, StCloseWait));
  drain();
  mailbox(CmdLookup, c, 0, 0, status_word);
  ct_check(status_word[6:4] == StatusHit && status_word[11:8] == StCloseWait && status_word[7] == 1'b0,
           $sformatf("LOOKUP after the FIN: MBOX_STATUS 0x%08h", status_word));

  // overwrite, from the same side and from the other side
  mailbox(CmdInsert, c, 0, StLastAck, status_word);
  mailbox(CmdInsert, c, 1, StTimeWait, status_word);
  mailbox(CmdLookup, c, 1, 0, status_word);
  void'(send_expect(conn_key(c, 0, FlagSyn, 1'b0), StatusHit, StSynSent));
  drain();

  // delete, live then absent
  mailbox(CmdDelete, c, 1, 0, status_word);
  ct_check(status_word[6:4] == StatusHit, "DELETE of a live connection is HIT");
  mailbox(CmdDelete, c, 0, 0, status_word);
  ct_check(status_word[6:4] == StatusMiss, "DELETE of an absent connection is MISS");
  mailbox(CmdLookup, c, 0, 0, status_word);
  void'(send_expect(conn_key(c, 0, FlagAck, 1'b0), StatusMiss, StNone));
  drain();

  // other protocols
  u = random_conn(6, 17);
  mailbox(CmdInsert, u, 1, StReplied, status_word);
  void'(send_expect(conn_key(u, 0, 0, 1'b0), StatusHit, StReplied));
  drain();
  mailbox(CmdInsert, u, 0, StUnreplied, status_word);
  void'(send_expect(conn_key(u, 1, 0, 1'b0), StatusHit, StUnreplied));
  void'(send_expect(conn_key(u, 0, 0, 1'b0), StatusHit, StReplied));
  drain();

  // LIMIT by INSERT
  reg_write(RegLimit + 4 * 6, u_board.model.count[6]);
  mailbox(CmdInsert, random_conn(6, 6), 0, StSynSent, status_word);
  ct_check(status_word[6:4] == StatusLimit, "INSERT at the limit is LIMIT");
  mailbox(CmdInsert, u, 1, StReplied, status_word);
  ct_check(status_word[6:4] == StatusHit, "INSERT over a live connection at the limit is HIT");
  reg_write(RegLimit + 4 * 6, u_board.model.capacity);

  // FLUSH: connections die at once, leave by the scanner, and the epoch flips
  for (int i = 0; i < 20; i++) void'(send(conn_key(random_conn(8, random_below(2) ? 6 : 17), 0, FlagSyn, 1'b1)));
  drain();
  flush_tenant(8, status_word);
  reg_read(RegFlushPending, data);
  ct_check(data[8], "FLUSH_PENDING[8] set after the FLUSH");
  reg_write(RegMboxCommand, CmdFlush, RespSlverr);
  mailbox(CmdLookup, c, 0, 0, status_word);
  reg_write(RegScanGap, 1);
  wait_flush_done(8, 200000);
  settle_events();
  reg_read(RegEpochs, data);
  ct_check(u_board.model.count[8] == 0, $sformatf("%0d flushed connections of tenant 8 not removed",
                                                  u_board.model.count[8]));
  flush_tenant(8, status_word);
  wait_flush_done(8, 200000);
  reg_read(RegEpochs, data);
  ct_check(data[8] == 1'b0, "the second FLUSH of tenant 8 flips its epoch back");
  reg_write(RegScanGap, 16);
endtask

// Polls FLUSH_PENDING until the tenant's bit falls.
task automatic wait_flush_done(int tenant, int limit);
  logic [31:0] data;
  longint start;
  start = cycle;
  do begin
    reg_value(RegFlushPending, data);
    repeat (50) @(posedge clk);
  end while (data[tenant] && cycle - start < limit);
  ct_check(!data[tenant], $sformatf("FLUSH_PENDING[%0d] still set after %0d cycles", tenant, limit));
  u_board.model.flush_pending[tenant] = data[tenant];
endtask

// RESULT ORDER UNDER BACKPRESSURE
task automatic test_result_order();
  ct_conn_t pool[$];
  start();
  for (int i = 0; i < 64; i++) pool.push_back(random_conn(random_below(16), random_below(3) ? 6 : 17));
  u_results.ready_percent = 30;
  for (int i = 0; i < 6000; i++) begin
    ct_conn_t c;
    int cls;
    c = pool[random_below(pool.size())];
    cls = model_state(c) == StNone ? ClsSyn : random_below(6);
    void'(send(conn_key(c, random_below(2), class_flags(cls), random_below(4) != 0)));
    if (i % 500 == 0) u_results.ready_percent = 10 + random_below(90);
    if (random_below(8) == 0) repeat (random_below(3)) @(posedge clk);
    while (u_keys.waiting() > 40) @(posedge clk);
  end
  drain();
  u_results.ready_percent = 100;
  figure("result_order_results", u_board.results);
endtask

// RANDOM MIXED TRAFFIC
// Connections of fifteen tenants, keys with gaps, random readiness on every port, aging with short timeouts,
// register reads and mailbox commands on tenant 15 alongside.
typedef struct {
  ct_conn_t c;
} ct_pool_item_t;

function automatic ct_key_t guided_key(ct_conn_t c);
  int state;
  int cls;
  bit reply;
  state = model_state(c);
  reply = random_below(2);
  if (c.protocol != 6) return conn_key(c, reply, random_below(256), random_below(2));
  if (state == StNone) return conn_key(c, 0, random_below(8) ? FlagSyn : class_flags(random_below(6)), random_below(8) != 0);
  if (random_below(10) == 0) return conn_key(c, reply, random_below(256), random_below(2));
  case (state)
    StSynSent: cls = random_below(3) ? ClsSynAck : ClsSyn;
    StSynRecv: cls = random_below(3) ? ClsAck : ClsSynAck;
    StEstablished: cls = random_below(8) ? ClsAck : ClsFin;
    StFinWait, StCloseWait, StLastAck: cls = random_below(2) ? ClsAck : ClsFin;
    default: cls = random_below(4) ? ClsSyn : ClsRst;
  endcase
  if (random_below(30) == 0) cls = ClsRst;
  if (cls == ClsSynAck) reply = 1'b1;
  if (cls == ClsSyn || (state == StSynRecv && cls == ClsAck)) reply = 1'b0;
  return conn_key(c, reply, class_flags(cls), random_below(4) == 0);
endfunction

task automatic set_short_timeouts(int scale);
  for (int s = 0; s < StateCount; s++) begin
    int value;
    value = s == StClose ? 1 + random_below(3) : s == StTimeWait ? 2 + random_below(4) : 4 + random_below(scale);
    reg_write(RegTimeout + 4 * s, value);
  end
endtask

task automatic test_random_traffic(bit fast_scan);
  ct_conn_t pool[$];
  ct_conn_t mailbox_pool[$];
  int keys;
  logic [31:0] data;
  logic [31:0] status_word;
  keys = 12000;
  start(1'b0, 8);
  set_short_timeouts(60);
  // the fastest scan pace the rules allow
  if (fast_scan) begin
    reg_write(RegScanGap, 1);
    reg_write(RegMaintGap, 2);
  end
  for (int i = 0; i < 400; i++) pool.push_back(random_conn(random_below(15), random_below(4) ? 6 : 1 + random_below(40)));
  for (int i = 0; i < 8; i++) mailbox_pool.push_back(random_conn(15, random_below(2) ? 6 : 17));
  u_results.ready_percent = 70;
  u_events.ready_percent = 60;
  u_keys.gap_percent = 20;
  u_axil.delay_limit = 3;
  fork
    begin
      for (int i = 0; i < keys; i++) begin
        void'(send(guided_key(pool[random_below(pool.size())])));
        while (u_keys.waiting() > 24) @(posedge clk);
        if (i % 1000 == 999) begin
          u_results.ready_percent = 20 + random_below(81);
          u_events.ready_percent = 40 + random_below(61);
          u_keys.gap_percent = random_below(50);
        end
      end
    end
    begin
      // registers and mailbox alongside
      for (int i = 0; i < 40; i++) begin
        ct_conn_t m;
        m = mailbox_pool[random_below(mailbox_pool.size())];
        case (random_below(4))
          0: mailbox(CmdLookup, m, random_below(2), 0, status_word);
          1: mailbox(CmdInsert, m, random_below(2), m.protocol == 6 ? random_below(8) : 8 + random_below(2), status_word);
          2: mailbox(CmdDelete, m, random_below(2), 0, status_word);
          default: begin
            reg_read(RegTick, data);
            reg_read(RegCtrl, data);
            reg_read(RegId, data);
          end
        endcase
        repeat (random_below(200)) @(posedge clk);
      end
    end
  join
  drain(400000);
  u_results.ready_percent = 100;
  u_events.ready_percent = 100;
  u_axil.delay_limit = 0;
  settle_events();
  reg_read(RegEventsDropped, data);
  figure("random_traffic_results", u_board.results);
  figure("random_traffic_events", u_board.events);
  figure("random_traffic_events_dropped", data);
endtask

task automatic run_basic_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_clear": begin
      watchdog(200000);
      test_reset_clear();
    end
    "registers": begin
      watchdog(400000);
      test_registers();
    end
    "smoke": begin
      watchdog(100000);
      test_smoke();
    end
    "tcp_table": begin
      watchdog(200000);
      test_tcp_table();
    end
    "back_to_back": begin
      watchdog(200000);
      test_back_to_back();
    end
    "mailbox": begin
      watchdog(1000000);
      test_mailbox();
    end
    "result_order": begin
      watchdog(400000);
      test_result_order();
    end
    "random_traffic": begin
      watchdog(1500000);
      test_random_traffic(1'b0);
    end
    "fast_scan": begin
      watchdog(300000);
      test_random_traffic(1'b1);
    end
    default: found = 1'b0;
  endcase
endtask
