// FULL ROWS AND A FULL STASH
// Both ways share one secret key, so every connection has the same row in both ways. Row r takes eight
// connections; further creates of the row go to the stash, two per tenant, and the walks of the cuckoo
// engine can never end on a free slot.
task automatic test_full_rows(int max_walk);
  int r;
  ct_conn_t row_conns[$];
  ct_conn_t stashed[$];
  logic [31:0] data;
  logic [31:0] status_word;
  logic [31:0] walks_before;
  int first;
  start(1'b1);
  reg_write(RegMaxWalk, max_walk);
  r = random_below(ROWS_PER_WAY);

  // fill both rows
  for (int i = 0; i < 2 * SlotsPerRow; i++) begin
    ct_conn_t c;
    c = conn_in_rows(1, 17, r, r);
    row_conns.push_back(c);
    void'(send_expect(conn_key(c, 0, 0, 1'b1), StatusNew, StUnreplied));
  end
  drain();
  reg_read(RegStashUsed, data);
  ct_check(data == 0, $sformatf("STASH_USED %0d with the rows just full", data));

  // tenant 2 with no charge: two creates one cycle apart both take the stash
  u_keys.hold = 1'b1;
  first = next_tag;
  for (int i = 0; i < 2; i++) begin
    ct_conn_t c;
    c = conn_in_rows(2, 17, r, r);
    stashed.push_back(c);
    void'(send_expect(conn_key(c, 0, 0, 1'b1), StatusNew, StUnreplied));
  end
  u_keys.hold = 1'b0;
  drain();
  check_consecutive(first, 2, "two creates of tenant 2 with full rows");

  // tenant 3 with one charge: of two creates one cycle apart, the second is FULL
  begin
    ct_conn_t c;
    c = conn_in_rows(3, 6, r, r);
    stashed.push_back(c);
    void'(send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusNew, StSynSent));
    drain();
    u_keys.hold = 1'b1;
    first = next_tag;
    c = conn_in_rows(3, 6, r, r);
    stashed.push_back(c);
    void'(send_expect(conn_key(c, 0, FlagSyn, 1'b1), StatusNew, StSynSent));
    void'(send_expect(conn_key(conn_in_rows(3, 6, r, r), 0, FlagSyn, 1'b1), StatusFull, StNone));
    u_keys.hold = 1'b0;
    drain();
    check_consecutive(first, 2, "two creates of tenant 3 with full rows");
  end

  // the stash fills to its 32 entries, two for every tenant
  for (int t = 0; t < TenantCount; t++) begin
    if (t == 2 || t == 3) continue;
    for (int i = 0; i < 2; i++) begin
      ct_conn_t c;
      c = conn_in_rows(t, 17, r, r);
      stashed.push_back(c);
      void'(send_expect(conn_key(c, 0, 0, 1'b1), StatusNew, StUnreplied));
    end
    void'(send_expect(conn_key(conn_in_rows(t, 17, r, r), 0, 0, 1'b1), StatusFull, StNone));
  end
  drain();
  reg_read(RegStashUsed, data);
  ct_check(data == StashEntries, $sformatf("STASH_USED %0d with every tenant at two charged entries", data));
  for (int t = 0; t < TenantCount; t++) begin
    reg_read(RegStashCharge + 4 * t, data);
    ct_check(data == 2, $sformatf("STASH_CHARGE[%0d] %0d, 2 expected", t, data));
  end

  // every connection still answers while the walks run
  reg_value(RegWalkLimits, walks_before);
  foreach (row_conns[i]) void'(send_expect(conn_key(row_conns[i], 1, 0, 1'b0), StatusHit, StReplied));
  foreach (stashed[i]) void'(send(conn_key(stashed[i], 1, stashed[i].protocol == 6 ? FlagSyn | FlagAck : 0, 1'b0)));
  drain();
  repeat (2000) @(posedge clk);
  reg_value(RegWalkLimits, data);
  figure("full_rows_walk_limits", data - walks_before);
  ct_check(data != walks_before, "no walk ended at MAX_WALK with every row full");
  reg_value(RegMoves, data);
  figure("full_rows_moves", data);

  // deleting the row's connections lets the stash drain into the table
  for (int i = 0; i < row_conns.size(); i++) mailbox(CmdDelete, row_conns[i], i % 2, 0, status_word);
  for (int i = 0; i < stashed.size() - 2 * SlotsPerRow; i++) mailbox(CmdDelete, stashed[i], 0, 0, status_word);
  for (int polls = 0; polls < 200; polls++) begin
    reg_value(RegStashUsed, data);
    if (data == 0) break;
    repeat (20) @(posedge clk);
  end
  ct_check(data == 0, $sformatf("STASH_USED %0d with 8 connections left for the row's 8 slots", data));
  for (int i = stashed.size() - 2 * SlotsPerRow; i < stashed.size(); i++) void'(send(conn_key(stashed[i], 0, stashed[i].protocol == 6 ? FlagSyn : 0, 1'b0)));
  drain();
endtask

// MOVES UNDER TRAFFIC
// Connection E finds both its rows full and goes to the stash. The way-0 occupants of its row can move to
// their free way-1 rows, so the engine swaps them while every connection involved gets a packet in
// nearly every cycle.
task automatic test_move_traffic();
  logic [31:0] data;
  logic [31:0] moves_before;
  start();
  for (int round = 0; round < 6; round++) begin
    ct_conn_t e;
    ct_conn_t group[$];
    int r0;
    int r1;
    e = random_conn(round, 17);
    r0 = conn_row(e, 0);
    r1 = conn_row(e, 1);
    // way-0 row r0
    for (int i = 0; i < SlotsPerRow; i++) group.push_back(conn_in_rows(random_below(16), 17, r0, -1));
    // way-1 row r1, each with its way-0 row filled first
    for (int i = 0; i < SlotsPerRow; i++) begin
      ct_conn_t x;
      int s;
      do begin
        x = conn_in_rows(random_below(16), 17, -1, r1);
        s = conn_row(x, 0);
      end while (s == r0);
      for (int j = 0; j < SlotsPerRow; j++) void'(send(conn_key(conn_in_rows(random_below(16), 6, s, -1), 0, FlagSyn, 1'b1)));
      group.push_back(x);
    end
    drain();
    foreach (group[i]) void'(send(conn_key(group[i], 0, 0, 1'b1)));
    drain();
    reg_value(RegMoves, moves_before);

    // E arrives, then packets of all nine in a random order, one per cycle
    u_keys.hold = 1'b1;
    void'(send(conn_key(e, 0, 0, 1'b1)));
    group.push_back(e);
    for (int i = 0; i < 600; i++) void'(send(conn_key(group[random_below(group.size())], random_below(2), 0, 1'b0)));
    u_keys.hold = 1'b0;
    drain();
    reg_value(RegMoves, data);
    figure($sformatf("move_traffic_moves_round%0d", round), data - moves_before);
    reg_value(RegStashUsed, data);
    ct_check(data == 0, $sformatf("round %0d: STASH_USED %0d after the moves", round, data));
  end
  reg_value(RegMoves, data);
  ct_check(data != 0, "no move was counted");
endtask

// EXPIRED ENTRY MET BY A CREATE
// The scanner is slowed to one row in a thousand cycles so the dead entry is still in place when the create
// comes. A timeout raise afterwards must not bring back a second entry.
task automatic test_replace_expired();
  logic [31:0] data;
  logic [31:0] status_word;
  int scan_gap;
  scan_gap = 1000 - 48;
  start(1'b0, 64);
  reg_write(RegScanGap, scan_gap);
  reg_write(RegTimeout + 4 * StUnreplied, 5);
  reg_write(RegTimeout + 4 * StSynSent, 5);
  for (int round = 0; round < 8; round++) begin
    ct_conn_t c;
    longint replaced_before;
    int tenant;
    tenant = round % 16;
    // rows late in the pass in both ways
    do c = random_conn(tenant, round % 2 ? 6 : 17); while (conn_row(c, 0) < ROWS_PER_WAY / 2 || conn_row(c, 1) < ROWS_PER_WAY / 2);
    void'(send(conn_key(c, 0, round % 2 ? FlagSyn : 0, 1'b1)));
    drain();
    repeat (64 * 8) @(posedge clk);
    void'(send_expect(conn_key(c, 0, round % 2 ? FlagAck : 0, 1'b0), StatusMiss, StNone));
    drain();
    replaced_before = u_board.model.events_by_cause[CauseReplaced];
    // recreate from the other side, so the originator changes
    void'(send_expect(conn_key(c, 1, round % 2 ? FlagSyn : 0, 1'b1), StatusNew, round % 2 ? StSynSent : StUnreplied));
    drain();
    settle_events(100);
    ct_check(u_board.model.events_by_cause[CauseReplaced] == replaced_before + 1, $sformatf(
             "round %0d: no REPLACED event for the expired connection", round));
    // raise the timeout: one entry answers, with the new originator
    reg_write(RegTimeout + 4 * StUnreplied, 32767);
    reg_write(RegTimeout + 4 * StSynSent, 32767);
    void'(send(conn_key(c, 1, round % 2 ? FlagSyn : 0, 1'b0)));
    void'(send(conn_key(c, 0, round % 2 ? FlagSyn | FlagAck : 0, 1'b0)));
    drain();
    mailbox(CmdLookup, c, 1, 0, status_word);
    reg_read(RegCount + 4 * tenant, data);
    ct_check(data == u_board.model.count[tenant], $sformatf("round %0d: COUNT[%0d] %0d, the model has %0d", round,
                                                           tenant, data, u_board.model.count[tenant]));
    mailbox(CmdDelete, c, 0, 0, status_word);
    mailbox(CmdLookup, c, 0, 0, status_word);
    ct_check(status_word[6:4] == StatusMiss, $sformatf("round %0d: a second entry answers after the DELETE", round));
    void'(send_expect(conn_key(c, 0, round % 2 ? FlagAck : 0, 1'b0), StatusMiss, StNone));
    drain();
    reg_write(RegTimeout + 4 * StUnreplied, 5);
    reg_write(RegTimeout + 4 * StSynSent, 5);
  end
endtask

// FLUSH UNDER TRAFFIC
// Tenant 6 keeps 200 established connections and a full row with two stash entries whose walks never end;
// its packets keep flowing (create clear) while its FLUSH runs.
task automatic test_flush_traffic();
  ct_conn_t mine[$];
  ct_conn_t others[$];
  logic [31:0] data;
  logic [31:0] status_word;
  int r;
  bit stop;
  start(1'b1);
  reg_write(RegScanGap, 1);
  r = random_below(ROWS_PER_WAY);
  for (int i = 0; i < 2 * SlotsPerRow + 2; i++) mine.push_back(conn_in_rows(6, 17, r, r));
  // the others keep out of row r, so the stash holds tenant 6's two entries alone
  while (mine.size() < 2 * SlotsPerRow + 2 + 200) begin
    ct_conn_t c;
    c = random_conn(6, 6);
    if (conn_row(c, 0) != r) mine.push_back(c);
  end
  while (others.size() < 200) begin
    ct_conn_t c;
    c = random_conn(1 + random_below(5), 6);
    if (conn_row(c, 0) != r) others.push_back(c);
  end
  foreach (mine[i]) begin
    void'(send(conn_key(mine[i], 0, mine[i].protocol == 6 ? FlagSyn : 0, 1'b1)));
    if (mine[i].protocol == 6) begin
      void'(send(conn_key(mine[i], 1, FlagSyn | FlagAck, 1'b0)));
      void'(send(conn_key(mine[i], 0, FlagAck, 1'b0)));
    end
  end
  foreach (others[i]) void'(send(conn_key(others[i], 0, FlagSyn, 1'b1)));
  drain();
  reg_read(RegStashUsed, data);
  ct_check(data == 2, $sformatf("STASH_USED %0d, tenant 6 should hold 2 entries", data));

  stop = 1'b0;
  fork
    begin
      while (!stop) begin
        if (random_below(2)) void'(send(conn_key(mine[random_below(mine.size())], random_below(2), FlagAck, 1'b0)));
        else void'(send(guided_key(others[random_below(others.size())])));
        while (u_keys.waiting() > 16) @(posedge clk);
      end
    end
    begin
      repeat (300) @(posedge clk);
      flush_tenant(6, status_word);
      reg_read(RegFlushPending, data);
      ct_check(data[6], "FLUSH_PENDING[6] not set after the FLUSH");
      reg_write(RegMboxCommand, CmdFlush, RespSlverr);
      wait_flush_done(6, 400000);
      reg_value(RegCount + 4 * 6, data);
      ct_check(data == 0, $sformatf("COUNT[6] %0d when FLUSH_PENDING[6] fell", data));
      repeat (500) @(posedge clk);
      stop = 1'b1;
    end
  join
  drain();
  settle_events();
  reg_read(RegEpochs, data);
  ct_check(u_board.model.count[6] == 0, $sformatf("%0d connections of tenant 6 had no FLUSHED event",
                                                  u_board.model.count[6]));
  figure("flush_traffic_flushed_events", u_board.model.events_by_cause[CauseFlushed]);
  reg_read(RegStashUsed, data);
  ct_check(data == 0, $sformatf("STASH_USED %0d after the flush removed the stash entries", data));
  reg_write(RegScanGap, 16);
endtask

// FULL EVENT QUEUE
// The event port stalls while 300 connections age out at once. Removals go on, the excess events are dropped
// and counted, and the two counts add up to the removals.
task automatic test_event_overflow();
  logic [31:0] sent;
  logic [31:0] dropped;
  logic [31:0] data;
  int created;
  start(1'b0, 4);
  // the pace can be changed for diagnosis
  begin
    int scan_gap;
    int maint_gap;
    scan_gap = 4;
    maint_gap = 2;
    void'($value$plusargs("scan_gap=%d", scan_gap));
    void'($value$plusargs("maint_gap=%d", maint_gap));
    reg_write(RegScanGap, scan_gap);
    reg_write(RegMaintGap, maint_gap);
  end
  reg_write(RegTimeout + 4 * StUnreplied, 3);
  u_events.stall = 1'b1;
  created = 300;
  for (int i = 0; i < created; i++) void'(send(conn_key(random_conn(random_below(16), 17), 0, 0, 1'b1)));
  drain();
  $display("keys taken %0d, results %0d, last key at cycle %0d, last result at cycle %0d, events %0d", u_board.keys_taken,
           u_board.results, u_board.last_key_edge, u_board.last_result_edge, u_board.events);
  repeat (3 * ROWS_PER_WAY * 6) @(posedge clk);
  for (int t = 0; t < TenantCount; t++) begin
    reg_value(RegCount + 4 * t, data);
    ct_check(data == 0, $sformatf("COUNT[%0d] %0d: removals waited for the stalled event port", t, data));
  end
  u_events.stall = 1'b0;
  settle_events();
  reg_value(RegEventsSent, sent);
  reg_value(RegEventsDropped, dropped);
  figure("event_overflow_sent", sent);
  figure("event_overflow_dropped", dropped);
  ct_check(sent == u_board.events, $sformatf("EVENTS_SENT %0d, %0d events taken", sent, u_board.events));
  ct_check(sent <= 16 + 2 && dropped > 0, $sformatf("%0d events sent past a stalled port, %0d dropped", sent, dropped));
  ct_check(sent + dropped == created, $sformatf("EVENTS_SENT %0d + EVENTS_DROPPED %0d, %0d removals", sent, dropped,
                                                created));
  // the model saw only the sent ones; the rest were removed without events
  ct_check(u_board.model.total_entries() == created - sent, "model bookkeeping of the dropped events");
  u_board.model.entries.delete();
  for (int t = 0; t < TenantCount; t++) u_board.model.count[t] = 0;
  u_board.model.rows0.delete();
  u_board.model.rows1.delete();
endtask

// REGISTER WRITES UNDER TRAFFIC
task automatic test_register_traffic();
  ct_conn_t pool[$];
  bit stop;
  logic [31:0] data;
  start(1'b0, 16);
  set_short_timeouts(200);
  for (int i = 0; i < 300; i++) pool.push_back(random_conn(random_below(16), random_below(4) ? 6 : 17));
  stop = 1'b0;
  u_results.ready_percent = 80;
  fork
    begin
      while (!stop) begin
        void'(send(guided_key(pool[random_below(pool.size())])));
        while (u_keys.waiting() > 16) @(posedge clk);
      end
    end
    begin
      for (int i = 0; i < 150; i++) begin
        int t;
        t = random_below(16);
        case (random_below(7))
          0: reg_write(RegLimit + 4 * t, random_below(30));
          1: reg_write(RegLimit + 4 * t, u_board.model.capacity);
          2: reg_write(RegMaxWalk, 1 + random_below(64));
          3: reg_write(RegMaintGap, 2 + random_below(3));
          4: reg_write(RegScanGap, 1 + random_below(16));
          5: reg_write(RegTimeout + 4 * random_below(StateCount), 20 + random_below(200));
          default: begin
            reg_read(RegTick, data);
            reg_read(RegMaxWalk, data);
          end
        endcase
        repeat (random_below(100)) @(posedge clk);
      end
      stop = 1'b1;
    end
  join
  u_results.ready_percent = 100;
  drain();
endtask

// RESET UNDER TRAFFIC
task automatic test_reset_traffic();
  ct_conn_t pool[$];
  logic [31:0] data;
  longint cycles;
  for (int round = 0; round < 3; round++) begin
    start(1'b0, 16);
    set_short_timeouts(100);
    pool.delete();
    for (int i = 0; i < 200; i++) pool.push_back(random_conn(random_below(16), random_below(4) ? 6 : 17));
    u_results.ready_percent = 60;
    u_events.ready_percent = 60;
    repeat (2000 + random_below(3000)) begin
      if (u_keys.waiting() < 16) void'(send(guided_key(pool[random_below(pool.size())])));
      @(posedge clk);
    end
    // reset alone, with keys, results and events in flight
    u_keys.queue.delete();
    reset_block(1 + random_below(5));
    u_results.ready_percent = 100;
    u_events.ready_percent = 100;
    for (int a = 0; a < 'h80; a += 4) reg_read(a, data);
    for (int t = 0; t < TenantCount; t++) reg_read(RegCount + 4 * t, data);
    wait_clear(cycles);
    for (int t = 0; t < TenantCount; t++) begin
      reg_read(RegCount + 4 * t, data);
      ct_check(data == 0, $sformatf("COUNT[%0d] %0d after reset", t, data));
    end
  end
  start(1'b0, 16);
  foreach (pool[i]) void'(send(conn_key(pool[i], 0, FlagAck, 1'b0)));
  drain();
endtask

// GAPS OF ONE CONNECTION ON A BUSY BANK
// Each packet of C moves it to another state, so every packet depends on the one before. Between two packets
// of C come gap - 1 keys of other connections on C's bank.
task automatic test_gap_sweep();
  ct_conn_t c;
  ct_conn_t bank[$];
  int cycle_classes[8];
  int cycle_dirs[8];
  int step;
  start();
  c = random_conn(9, 6);
  for (int i = 0; i < 40; i++) begin
    ct_conn_t o;
    o = conn_in_rows(random_below(16), 17, -1, -1);
    while (conn_row(o, 0) % 4 != conn_row(c, 0) % 4) o = random_conn(o.tenant, 17);
    bank.push_back(o);
  end
  foreach (bank[i]) void'(send(conn_key(bank[i], 0, 0, 1'b1)));
  void'(send(conn_key(c, 0, FlagSyn, 1'b1)));
  drain();
  // SYN_SENT, SYN_RECV, ESTABLISHED, FIN_WAIT, LAST_ACK, TIME_WAIT, SYN_SENT again
  cycle_classes = '{ClsSynAck, ClsAck, ClsFin, ClsFin, ClsAck, ClsSyn, ClsRst, ClsSyn};
  cycle_dirs = '{1, 0, 0, 1, 0, 0, 1, 0};
  step = 0;
  for (int round = 0; round < 4; round++) begin
    for (int gap = 1; gap <= 12; gap++) begin
      u_keys.hold = 1'b1;
      for (int k = 0; k < 4; k++) begin
        void'(send(conn_key(c, cycle_dirs[step%8], class_flags(cycle_classes[step%8]), 1'b0)));
        step++;
        for (int j = 0; j < gap - 1; j++) void'(send(conn_key(bank[random_below(bank.size())], random_below(2), 0, 1'b1)));
      end
      u_keys.hold = 1'b0;
      drain();
    end
  end
endtask

// DELETE AND EXPIRY DURING WALKS
// Ten connections share one row in both ways, so two wait in the stash and walks run without end. DELETEs
// hit connections wherever the walks have put them, then the rest expire and each must leave once, within a
// pass.
task automatic test_walk_delete();
  ct_conn_t row_conns[$];
  logic [31:0] data;
  logic [31:0] status_word;
  int r;
  longint pass_bound;
  start(1'b1, 4);
  pass_bound = longint'(ROWS_PER_WAY) * (16 + 4 * 4 + 32);
  reg_write(RegTimeout + 4 * StUnreplied, 32767);
  for (int round = 0; round < 3; round++) begin
    r = random_below(ROWS_PER_WAY);
    row_conns.delete();
    for (int i = 0; i < 2 * SlotsPerRow + 2; i++) begin
      row_conns.push_back(conn_in_rows(i % 2 ? 10 : 11, 17, r, r));
      void'(send(conn_key(row_conns[i], 0, 0, 1'b1)));
    end
    drain();
    repeat (200 + random_below(300)) @(posedge clk);
    // deletes in the middle of the walks
    for (int i = 0; i < 3; i++) begin
      int pick;
      pick = random_below(row_conns.size());
      mailbox(CmdDelete, row_conns[pick], random_below(2), 0, status_word);
      ct_check(status_word[6:4] == StatusHit, $sformatf("round %0d: DELETE of a live walking connection gave %s",
                                                        round, status_name(status_word[6:4])));
      repeat (random_below(50)) @(posedge clk);
      mailbox(CmdLookup, row_conns[pick], 0, 0, status_word);
      void'(send_expect(conn_key(row_conns[pick], 0, 0, 1'b0), StatusMiss, StNone));
      foreach (row_conns[j]) if (j != pick) void'(send(conn_key(row_conns[j], 1, 0, 1'b0)));
      row_conns.delete(pick);
      drain();
    end
    // expiry during the walks
    reg_write(RegTimeout + 4 * StUnreplied, 2);
    reg_write(RegTimeout + 4 * StReplied, 2);
    repeat (pass_bound + 40 * 4) @(posedge clk);
    settle_events();
    ct_check(u_board.model.total_entries() == 0, $sformatf("round %0d: %0d expired connections still in place", round,
                                                           u_board.model.total_entries()));
    reg_value(RegStashUsed, data);
    ct_check(data == 0, $sformatf("round %0d: STASH_USED %0d after every connection left", round, data));
    reg_write(RegTimeout + 4 * StUnreplied, 32767);
    reg_write(RegTimeout + 4 * StReplied, 32767);
  end
  figure("walk_delete_removal_latency_max", u_board.model.removal_latency_max);
  ct_check(u_board.model.removal_latency_max <= pass_bound + 64, $sformatf(
           "a dead connection waited %0d cycles during walks, one pass is at most %0d",
           u_board.model.removal_latency_max, pass_bound));
endtask

task automatic run_corner_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "full_rows": begin
      watchdog(1000000);
      test_full_rows(MaxWalkReset);
    end
    "walk_limit": begin
      watchdog(1000000);
      test_full_rows(1 + random_below(4));
    end
    "move_traffic": begin
      watchdog(1000000);
      test_move_traffic();
    end
    "replace_expired": begin
      watchdog(1000000);
      test_replace_expired();
    end
    "flush_traffic": begin
      watchdog(1000000);
      test_flush_traffic();
    end
    "event_overflow": begin
      watchdog(1000000);
      test_event_overflow();
    end
    "register_traffic": begin
      watchdog(1000000);
      test_register_traffic();
    end
    "reset_traffic": begin
      watchdog(1000000);
      test_reset_traffic();
    end
    "gap_sweep": begin
      watchdog(500000);
      test_gap_sweep();
    end
    "walk_delete": begin
      watchdog(2000000);
      test_walk_delete();
    end
    default: found = 1'b0;
  endcase
endtask
