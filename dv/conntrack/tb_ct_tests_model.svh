// QUEUE AT THE MERGE
// A create of A, then a key of A that moves it to its next state, with the second key taken 0 to 12 idle
// cycles after the first and nothing else on the key port. Over the sweep the create's row write is still
// queued, drains or has drained when the second key reads its bank.
task automatic test_model_queue_at_merge();
  int distances[int];
  start();
  for (int round = 0; round < 2; round++) begin
    for (int gap = 0; gap <= 12; gap++) begin
      ct_conn_t c;
      bit tcp;
      int first;
      int second;
      tcp = round == 1;
      c = random_conn(gap, tcp ? 6 : 17);
      drain();
      if (gap == 0) begin
        u_keys.hold = 1'b1;
        first = send_expect(conn_key(c, 0, tcp ? FlagSyn : 0, 1'b1), StatusNew, tcp ? StSynSent : StUnreplied);
        second = send_expect(conn_key(c, 1, tcp ? class_flags(ClsSynAck) : 0, 1'b0), StatusHit,
                             tcp ? StSynRecv : StReplied);
        @(negedge clk);
        u_keys.hold = 1'b0;
      end else begin
        // pushes at the falling edge, so the key is shown from the next rising edge
        longint taken;
        @(negedge clk);
        taken = u_keys.accepted;
        first = send_expect(conn_key(c, 0, tcp ? FlagSyn : 0, 1'b1), StatusNew, tcp ? StSynSent : StUnreplied);
        while (u_keys.accepted == taken) @(negedge clk);
        repeat (gap - 1) @(negedge clk);
        second = send_expect(conn_key(c, 1, tcp ? class_flags(ClsSynAck) : 0, 1'b0), StatusHit,
                             tcp ? StSynRecv : StReplied);
      end
      drain();
      if (u_board.seen_hs.exists(first) && u_board.seen_hs.exists(second)) begin
        longint distance;
        distance = u_board.seen_hs[second] - u_board.seen_hs[first];
        distances[int'(distance)] = 1;
        ct_check(distance == gap + 1, $sformatf("round %0d gap %0d: keys taken %0d cycles apart, %0d wanted", round,
                                                gap, distance, gap + 1));
      end
      ct_check(model_state(c) == (tcp ? StSynRecv : StReplied), $sformatf(
               "round %0d gap %0d: the model holds A in %s after the second key", round, gap,
               state_name(model_state(c))));
    end
  end
  figure("model_queue_at_merge_distances", distances.num());
endtask

// DECIDE WITHOUT FORWARDING
// A create of A and a key of A that moves it on, taken in consecutive cycles.
task automatic test_model_decide_unforwarded();
  start();
  for (int round = 0; round < 16; round++) begin
    ct_conn_t c;
    bit tcp;
    int first;
    tcp = round % 2 == 1;
    c = random_conn(round, tcp ? 6 : 17);
    u_keys.hold = 1'b1;
    first = send_expect(conn_key(c, 0, tcp ? FlagSyn : 0, 1'b1), StatusNew, tcp ? StSynSent : StUnreplied);
    void'(send_expect(conn_key(c, 1, tcp ? class_flags(ClsSynAck) : 0, round % 4 >= 2), StatusHit,
                      tcp ? StSynRecv : StReplied));
    @(negedge clk);
    u_keys.hold = 1'b0;
    drain();
    check_consecutive(first, 2, $sformatf("round %0d: create and key of A", round));
  end
endtask

// STASH AND COUNT WITHOUT FORWARDING
// Both rows of A hold eight other connections, so creates of A go to the stash. Two creates of A in
// consecutive cycles must leave one entry, and creates of A and B at LIMIT = count + 1 give NEW then LIMIT.
task automatic test_model_stash_unforwarded();
  logic [31:0] data;
  logic [31:0] status_word;
  int first;
  int r0;
  int r1;
  start();
  r0 = random_below(ROWS_PER_WAY);
  r1 = random_below(ROWS_PER_WAY);
  for (int i = 0; i < 2 * SlotsPerRow; i++)
    void'(send_expect(conn_key(conn_with_rows(0, 17, r0, r1), 0, 0, 1'b1), StatusNew, StUnreplied));
  drain();

  // two creates of A
  begin
    ct_conn_t a;
    a = conn_with_rows(5, 17, r0, r1);
    u_keys.hold = 1'b1;
    first = send_expect(conn_key(a, 0, 0, 1'b1), StatusNew, StUnreplied);
    void'(send_expect(conn_key(a, 0, 0, 1'b1), StatusHit, StUnreplied));
    @(negedge clk);
    u_keys.hold = 1'b0;
    drain();
    check_consecutive(first, 2, "two creates of A into full rows");
    reg_read(RegStashUsed, data);
    ct_check(data == 1, $sformatf("STASH_USED %0d after two creates of A, one entry expected", data));
    reg_read(RegStashCharge + 4 * 5, data);
    ct_check(data == 1, $sformatf("STASH_CHARGE[5] %0d after two creates of A, 1 expected", data));
    reg_read(RegCount + 4 * 5, data);
    ct_check(data == 1, $sformatf("COUNT[5] %0d after two creates of A, 1 expected", data));
    mailbox(CmdDelete, a, 0, 0, status_word);
    ct_check(status_word[6:4] == StatusHit, $sformatf("DELETE of A: MBOX_STATUS 0x%08h", status_word));
    mailbox(CmdDelete, a, 1, 0, status_word);
    ct_check(status_word[6:4] == StatusMiss, $sformatf("second DELETE of A: MBOX_STATUS 0x%08h, a second entry",
                                                       status_word));
  end

  // creates of A and B at LIMIT = count + 1, first with no connection, then with one to three
  for (int round = 0; round < 2; round++) begin
    ct_conn_t a;
    ct_conn_t b;
    int tenant;
    int existing;
    tenant = 6 + round;
    existing = round == 0 ? 0 : 1 + random_below(3);
    for (int i = 0; i < existing; i++)
      void'(send_expect(conn_key(random_conn(tenant, 17), 0, 0, 1'b1), StatusNew, StUnreplied));
    drain();
    reg_write(RegLimit + 4 * tenant, existing + 1);
    a = conn_with_rows(tenant, 17, r0, r1);
    b = conn_with_rows(tenant, 17, r0, r1);
    u_keys.hold = 1'b1;
    first = send_expect(conn_key(a, 0, 0, 1'b1), StatusNew, StUnreplied);
    void'(send_expect(conn_key(b, 0, 0, 1'b1), StatusLimit, StNone));
    @(negedge clk);
    u_keys.hold = 1'b0;
    drain();
    check_consecutive(first, 2, $sformatf("round %0d: creates of A and B at the limit", round));
    reg_read(RegCount + 4 * tenant, data);
    ct_check(data == existing + 1, $sformatf("round %0d: COUNT[%0d] %0d at LIMIT %0d", round, tenant, data,
                                             existing + 1));
    void'(send_expect(conn_key(b, 0, 0, 1'b0), StatusMiss, StNone));
    void'(send_expect(conn_key(a, 1, 0, 1'b0), StatusHit, StReplied));
    drain();
  end
endtask

// MOVE OF A DELETED STASH CONNECTION
// K waits in the stash with both its rows full, so its walks never end. It is deleted by the mailbox while
// they run, and X, whose rows are full and differ from K's in way 1, is created around the DELETE so that it
// can take K's stash entry under a MOVE of K still in flight.
task automatic test_model_move_unchecked();
  logic [31:0] data;
  logic [31:0] status_word;
  start();
  for (int round = 0; round < 7; round++) begin
    ct_conn_t k;
    ct_conn_t x;
    ct_conn_t fillers[$];
    int r0;
    int r1;
    int s1;
    int delay;
    longint command_edge;
    // rows of their own in every round
    r0 = round * (ROWS_PER_WAY / 8) + random_below(ROWS_PER_WAY / 8);
    r1 = round * (ROWS_PER_WAY / 8) + random_below(ROWS_PER_WAY / 16);
    s1 = round * (ROWS_PER_WAY / 8) + ROWS_PER_WAY / 16 + random_below(ROWS_PER_WAY / 16);
    delay = 4 * round;

    // rows r0 and r1 of K, then row s1 of way 1 behind the full row r0
    fillers.delete();
    for (int i = 0; i < 2 * SlotsPerRow; i++) fillers.push_back(conn_with_rows(0, 17, r0, r1));
    for (int i = 0; i < SlotsPerRow; i++) fillers.push_back(conn_with_rows(1, 17, r0, s1));
    foreach (fillers[i]) void'(send_expect(conn_key(fillers[i], 0, 0, 1'b1), StatusNew, StUnreplied));
    drain();

    // K to the stash, and walks on it
    k = conn_with_rows(2 + 2 * round, 17, r0, r1);
    x = conn_with_rows(3 + 2 * round, 17, r0, s1);
    void'(send_expect(conn_key(k, 0, 0, 1'b1), StatusNew, StUnreplied));
    drain();
    repeat (100 + random_below(200)) @(posedge clk);

    // DELETE of K with the create of X a few cycles after the command is taken
    mailbox_key(k, 1'b0);
    command_edge = aw_edge;
    fork
      begin
        mailbox_run(CmdDelete, 0, status_word);
        ct_check(status_word[6:4] == StatusHit, $sformatf("round %0d: DELETE of K gave MBOX_STATUS 0x%08h", round,
                                                          status_word));
      end
      begin
        while (aw_edge == command_edge) @(negedge clk);
        repeat (delay) @(negedge clk);
        void'(send_expect(conn_key(x, 0, 0, 1'b1), StatusNew, StUnreplied));
      end
    join
    drain();

    // X answers from wherever the walks put it, K is gone
    for (int i = 0; i < 4; i++) begin
      void'(send_expect(conn_key(x, 0, 0, 1'b0), StatusHit, StUnreplied));
      void'(send_expect(conn_key(k, 0, 0, 1'b0), StatusMiss, StNone));
      drain();
      repeat (50 + random_below(100)) @(posedge clk);
    end
    mailbox(CmdLookup, k, 1, 0, status_word);
    ct_check(status_word[6:4] == StatusMiss, $sformatf("round %0d: LOOKUP of K after its DELETE gave 0x%08h", round,
                                                       status_word));
    mailbox(CmdLookup, x, 0, 0, status_word);
    ct_check(status_word[6:4] == StatusHit, $sformatf("round %0d: LOOKUP of X gave 0x%08h", round, status_word));
    void'(send_expect(conn_key(x, 1, 0, 1'b0), StatusHit, StReplied));
    drain();
  end
  reg_value(RegMoves, data);
  figure("model_move_unchecked_moves", data);
  ct_check(data != 0, "no move was counted while K walked");
endtask

// MOVE THROUGH AN EXPIRED CONNECTION
// Both rows of E hold six live connections and two V that expire while E walks, with the scanner at a short
// SCAN_GAP. Each V must leave with one AGED event within a pass, and answer MISS from one tick after its
// timeout.
task automatic test_model_move_carries_dead();
  int scan_gap;
  int timeout;
  longint pass_bound;
  logic [31:0] data;
  scan_gap = 2;
  timeout = 3;
  start(1'b0, 4);
  reg_write(RegScanGap, scan_gap);
  pass_bound = longint'(ROWS_PER_WAY) * (scan_gap + 4 * MaintGapReset + 32);
  reg_write(RegTimeout + 4 * StUnreplied, 32767);
  reg_write(RegTimeout + 4 * StReplied, 32767);
  for (int round = 0; round < 3; round++) begin
    ct_conn_t keepers[$];
    ct_conn_t victims[$];
    ct_conn_t e;
    longint aged_before;
    longint expired_edge;
    int r0;
    int r1;
    r0 = round * (ROWS_PER_WAY / 4) + random_below(ROWS_PER_WAY / 4);
    r1 = round * (ROWS_PER_WAY / 4) + random_below(ROWS_PER_WAY / 4);
    aged_before = u_board.model.events_by_cause[CauseAged];

    // six keepers and two victims in a random order, then E in the stash
    for (int i = 0; i < 2 * SlotsPerRow; i++) begin
      ct_conn_t c;
      bit victim;
      victim = victims.size() < 2 && (random_below(4) == 0 || 2 * SlotsPerRow - i <= 2 - victims.size());
      c = conn_with_rows(victim ? 12 : 10, 17, r0, r1);
      void'(send_expect(conn_key(c, 0, 0, 1'b1), StatusNew, StUnreplied));
      if (victim) victims.push_back(c);
      else begin
        void'(send_expect(conn_key(c, 1, 0, 1'b0), StatusHit, StReplied));
        keepers.push_back(c);
      end
    end
    e = conn_with_rows(11, 17, r0, r1);
    void'(send_expect(conn_key(e, 0, 0, 1'b1), StatusNew, StUnreplied));
    void'(send_expect(conn_key(e, 1, 0, 1'b0), StatusHit, StReplied));
    keepers.push_back(e);
    drain();
    reg_read(RegStashUsed, data);
    ct_check(data == 1, $sformatf("round %0d: STASH_USED %0d with E past its full rows", round, data));
    repeat (200 + random_below(400)) @(posedge clk);

    // the victims expire while E walks
    reg_write(RegTimeout + 4 * StUnreplied, timeout);
    expired_edge = cycle + (timeout + 2) * 4 + 4 * TickSlack;
    while (cycle < expired_edge) @(posedge clk);
    for (int pass = 0; pass < 8; pass++) begin
      foreach (victims[i]) void'(send_expect(conn_key(victims[i], i % 2, 0, 1'b0), StatusMiss, StNone));
      drain();
      repeat (pass_bound / 8) @(posedge clk);
    end
    settle_events();

    ct_check(u_board.model.events_by_cause[CauseAged] == aged_before + victims.size(), $sformatf(
             "round %0d: %0d AGED events for %0d expired connections", round,
             u_board.model.events_by_cause[CauseAged] - aged_before, victims.size()));
    foreach (victims[i])
      ct_check(model_state(victims[i]) == StNone, $sformatf("round %0d: expired connection %0d never left", round, i));
    reg_read(RegStashUsed, data);
    ct_check(data == 0, $sformatf("round %0d: STASH_USED %0d with a slot freed for E", round, data));
    foreach (keepers[i]) void'(send_expect(conn_key(keepers[i], 0, 0, 1'b0), StatusHit, StReplied));
    drain();
    reg_write(RegTimeout + 4 * StUnreplied, 32767);
  end
  figure("model_move_carries_dead_removal_latency_max", u_board.model.removal_latency_max);
  ct_check(u_board.model.removal_latency_max <= pass_bound + 64, $sformatf(
           "an expired connection waited %0d cycles for its removal, one pass is at most %0d",
           u_board.model.removal_latency_max, pass_bound));
endtask

// CREATE BESIDE ITS DEAD ENTRY
// A expires while the scanner, slowed to one row in a thousand cycles, is still far from its rows. The next
// create of A must reuse the dead entry with a REPLACED event, so after a timeout raise only one entry answers.
task automatic test_model_create_beside_dead();
  logic [31:0] data;
  logic [31:0] status_word;
  start(1'b0, 64);
  reg_write(RegScanGap, 1000 - 48);
  reg_write(RegTimeout + 4 * StUnreplied, 5);
  for (int round = 0; round < 6; round++) begin
    ct_conn_t c;
    longint replaced_before;
    longint aged_before;
    int tenant;
    tenant = 4 + round;
    // rows late in the pass in both ways
    do c = random_conn(tenant, 17); while (conn_row(c, 0) < ROWS_PER_WAY / 2 || conn_row(c, 1) < ROWS_PER_WAY / 2);
    void'(send_expect(conn_key(c, 0, 0, 1'b1), StatusNew, StUnreplied));
    drain();
    repeat (64 * 8) @(posedge clk);
    replaced_before = u_board.model.events_by_cause[CauseReplaced];
    aged_before = u_board.model.events_by_cause[CauseAged];
    void'(send_expect(conn_key(c, round % 2, 0, 1'b1), StatusNew, StUnreplied));
    drain();
    settle_events(100);
    ct_check(u_board.model.events_by_cause[CauseReplaced] == replaced_before + 1, $sformatf(
             "round %0d: %0d REPLACED events for the expired connection, 1 expected", round,
             u_board.model.events_by_cause[CauseReplaced] - replaced_before));
    ct_check(u_board.model.events_by_cause[CauseAged] == aged_before, $sformatf(
             "round %0d: %0d AGED events beside the REPLACED one", round,
             u_board.model.events_by_cause[CauseAged] - aged_before));
    reg_read(RegCount + 4 * tenant, data);
    ct_check(data == 1, $sformatf("round %0d: COUNT[%0d] %0d after the second create, 1 expected", round, tenant,
                                  data));

    // one entry answers once the timeout is raised
    reg_write(RegTimeout + 4 * StUnreplied, 32767);
    void'(send_expect(conn_key(c, 1 - round % 2, 0, 1'b0), StatusHit, StReplied));
    drain();
    mailbox(CmdDelete, c, 0, 0, status_word);
    ct_check(status_word[6:4] == StatusHit, $sformatf("round %0d: DELETE of A gave MBOX_STATUS 0x%08h", round,
                                                      status_word));
    mailbox(CmdDelete, c, 1, 0, status_word);
    ct_check(status_word[6:4] == StatusMiss, $sformatf("round %0d: second DELETE of A gave MBOX_STATUS 0x%08h", round,
                                                       status_word));
    void'(send_expect(conn_key(c, 0, 0, 1'b0), StatusMiss, StNone));
    drain();
    reg_write(RegTimeout + 4 * StUnreplied, 5);
  end
endtask

task automatic run_model_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "model_queue_at_merge": begin
      watchdog(500000);
      test_model_queue_at_merge();
    end
    "model_decide_unforwarded": begin
      watchdog(500000);
      test_model_decide_unforwarded();
    end
    "model_stash_unforwarded": begin
      watchdog(500000);
      test_model_stash_unforwarded();
    end
    "model_move_unchecked": begin
      watchdog(1000000);
      test_model_move_unchecked();
    end
    "model_move_carries_dead": begin
      watchdog(1000000);
      test_model_move_carries_dead();
    end
    "model_create_beside_dead": begin
      watchdog(1000000);
      test_model_create_beside_dead();
    end
    default: found = 1'b0;
  endcase
endtask
