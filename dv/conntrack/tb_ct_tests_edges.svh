// FULL STASH
// Four row pairs each take eight connections of tenant 0 with exactly those rows, so later creates of the
// pairs go to the stash and no walk ends on a free slot. Tenants 1 to 15 then take two entries each, and tenant
// 0 the last two beside FULL for tenants at their cap. The walks swap tenant 0's connections into the stash,
// but the charges stay with the tenants whose creates placed them.
task automatic check_stash(int used, inout int charges[TenantCount], input string what);
  logic [31:0] data;
  int sum;
  reg_value(RegStashUsed, data);
  ct_check(data == used, $sformatf("%s: STASH_USED %0d, %0d expected", what, data, used));
  sum = 0;
  for (int t = 0; t < TenantCount; t++) begin
    reg_value(RegStashCharge + 4 * t, data);
    sum += int'(data);
    if (charges[t] >= 0)
      ct_check(data == charges[t], $sformatf("%s: STASH_CHARGE[%0d] %0d, %0d expected", what, t, data, charges[t]));
    charges[t] = int'(data);
  end
  ct_check(sum == used, $sformatf("%s: the charges add up to %0d, STASH_USED is %0d", what, sum, used));
endtask

function automatic ct_conn_t pair_conn(int tenant, int row0[4], int row1[4]);
  int p;
  p = random_below(4);
  return conn_with_rows(tenant, tenant % 2 ? 6 : 17, row0[p], row1[p]);
endfunction

function automatic ct_key_t opening_key(ct_conn_t c);
  return conn_key(c, 0, c.protocol == 6 ? FlagSyn : 0, 1'b1);
endfunction

function automatic int opening_state(ct_conn_t c);
  return c.protocol == 6 ? StSynSent : StUnreplied;
endfunction

task automatic test_full_stash();
  int row0[4];
  int row1[4];
  int charges[TenantCount];
  logic [31:0] data;
  int first;
  start();
  for (int p = 0; p < 4; p++) begin
    row0[p] = (p * ROWS_PER_WAY / 4) + random_below(ROWS_PER_WAY / 4);
    row1[p] = (p * ROWS_PER_WAY / 4) + random_below(ROWS_PER_WAY / 4);
  end

  // the row pairs
  for (int p = 0; p < 4; p++)
    for (int i = 0; i < 2 * SlotsPerRow; i++) begin
      ct_conn_t c;
      c = conn_with_rows(0, 17, row0[p], row1[p]);
      void'(send_expect(opening_key(c), StatusNew, StUnreplied));
    end
  drain();
  foreach (charges[t]) charges[t] = 0;
  check_stash(0, charges, "rows just full");

  // tenants 1 to 15: two creates one cycle apart take the stash, the third is FULL
  for (int t = 1; t < TenantCount; t++) begin
    ct_conn_t c;
    u_keys.hold = 1'b1;
    first = next_tag;
    for (int i = 0; i < StashCap; i++) begin
      c = pair_conn(t, row0, row1);
      void'(send_expect(opening_key(c), StatusNew, opening_state(c)));
    end
    c = pair_conn(t, row0, row1);
    void'(send_expect(opening_key(c), StatusFull, StNone));
    u_keys.hold = 1'b0;
    drain();
    check_consecutive(first, 3, $sformatf("creates of tenant %0d into full rows", t));
  end
  repeat (500) @(posedge clk);
  foreach (charges[t]) charges[t] = t == 0 ? 0 : StashCap;
  check_stash(30, charges, "fifteen tenants at their cap");

  // in consecutive cycles: tenants at their cap get FULL, tenant 0 below its cap gets NEW twice
  u_keys.hold = 1'b1;
  first = next_tag;
  for (int i = 0; i < StashCap; i++) begin
    ct_conn_t c;
    void'(send_expect(opening_key(pair_conn(1 + random_below(15), row0, row1)), StatusFull, StNone));
    c = pair_conn(0, row0, row1);
    void'(send_expect(opening_key(c), StatusNew, opening_state(c)));
  end
  void'(send_expect(opening_key(pair_conn(0, row0, row1)), StatusFull, StNone));
  u_keys.hold = 1'b0;
  drain();
  check_consecutive(first, 2 * StashCap + 1, "FULL at the cap beside NEW below it");

  // the stash is full and every tenant at its cap
  repeat (500) @(posedge clk);
  foreach (charges[t]) charges[t] = StashCap;
  check_stash(StashEntries, charges, "stash full");
  u_keys.hold = 1'b1;
  first = next_tag;
  for (int i = 0; i < 8; i++) void'(send_expect(opening_key(pair_conn(random_below(16), row0, row1)), StatusFull,
                                                StNone));
  u_keys.hold = 1'b0;
  drain();
  check_consecutive(first, 8, "creates into a full stash");
  reg_value(RegWalkLimits, data);
  figure("full_stash_walk_limits", data);
  ct_check(data != 0, "no walk ended at MAX_WALK with every row pair full");
  repeat (500) @(posedge clk);
  check_stash(StashEntries, charges, "stash still full");
endtask

// FIRST CYCLES AFTER RESET AND AFTER THE CLEAR
// Accesses on both AXI4-Lite channels and a key are put on the ports in the same cycle. The key port must stay
// closed through the clear and until ENABLE is 1.
typedef struct {
  logic [1:0]  write_response;
  bit          write_ok;
  longint      write_edge;
  logic [31:0] read_data;
  logic [1:0]  read_response;
  bit          read_ok;
  longint      read_edge;
} ct_pair_t;

// Both accesses start in the cycle after the current edge. The model learns of an accepted write at its
// response, as through reg_write.
task automatic access_pair(int write_address, logic [31:0] write_data, int read_address, output ct_pair_t o);
  longint read_request;
  fork
    begin
      u_axil.write(write_address, write_data, 4'hF, o.write_response, o.write_ok, o.write_edge);
      if (o.write_ok && o.write_response === RespOkay) begin
        u_board.model.write_accepted(write_address, write_data, o.write_edge);
        if (write_address == RegCtrl && write_data[0]) u_board.enable_known = 1'b1;
      end
    end
    u_axil.read(read_address, o.read_data, o.read_response, o.read_ok, read_request, o.read_edge);
  join
endtask

task automatic check_first_cycle(ct_pair_t o, longint presented, string what);
  ct_check(o.write_ok && o.read_ok, $sformatf("%s: an access did not complete", what));
  ct_check(aw_edge == presented + 1 && w_edge == presented + 1 && ar_edge == presented + 1, $sformatf(
           "%s: presented after edge %0d, AW taken at %0d, W at %0d, AR at %0d", what, presented, aw_edge, w_edge,
           ar_edge));
endtask

task automatic test_first_cycles();
  ct_pair_t o;
  ct_conn_t c;
  longint presented;
  longint clear_cycles;
  longint boundary;
  longint sweep_end;
  longint accepted_before;
  logic [31:0] status_word;
  logic [31:0] data;
  int tag;
  // one key waits on the port through every reset and clear below
  c = random_conn(3, 6);
  u_keys.queue.delete();
  u_keys.hold = 1'b0;
  tag = send(conn_key(c, 0, FlagSyn, 1'b1));

  // first cycle after reset: CTRL.ENABLE refused, MBOX_COMMAND refused, an ordinary write taken
  for (int round = 0; round < 4; round++) begin
    int address;
    logic [31:0] value;
    logic [1:0] expected;
    int read_address;
    case (round)
      0: {address, value, read_address} = {32'(RegCtrl), 32'h1, 32'(RegStatus)};
      1: {address, value, read_address} = {32'(RegMboxCommand), 32'(CmdLookup), 32'(RegId)};
      2: {address, value, read_address} = {32'(RegMaxWalk), 32'(5 + random_below(50)), 32'(RegMaxWalk)};
      default: {address, value, read_address} = {32'(RegHashKey0), next_random(), 32'(RegHashKey0)};
    endcase
    accepted_before = u_keys.accepted;
    reset_block(1 + random_below(4));
    presented = cycle;
    expected = u_board.model.write_response(address, value, 4'hF, 1'b1);
    access_pair(address, value, read_address, o);
    check_first_cycle(o, presented, $sformatf("round %0d after reset", round));
    ct_check(o.write_response === expected, $sformatf(
             "round %0d: write 0x%03h of 0x%08h in the first cycle after reset: %s, %s expected", round, address, value,
             resp_name(o.write_response), resp_name(expected)));
    ct_check(o.read_response === RespOkay, $sformatf("round %0d: read 0x%03h in the first cycle after reset: %s",
                                                     round, read_address, resp_name(o.read_response)));
    case (read_address)
      RegStatus: ct_check(o.read_data[0], "CLEAR_BUSY 0 in the first cycle after reset");
      RegId: ct_check(o.read_data == IdValue, $sformatf("ID 0x%08h in the first cycle after reset", o.read_data));
      RegMaxWalk: ct_check(o.read_data == MaxWalkReset || o.read_data == value, $sformatf(
                           "MAX_WALK 0x%08h read beside its write of %0d", o.read_data, value));
      default: ct_check(o.read_data == 0, $sformatf("HASH_KEY0[0] 0x%08h after reset", o.read_data));
    endcase
    if (round == 2) begin
      reg_read(RegMaxWalk, data);
      ct_check(data == value, $sformatf("MAX_WALK %0d after its write of %0d", data, value));
    end
    wait_clear(clear_cycles);
    repeat (20) @(posedge clk);
    ct_check(u_keys.accepted == accepted_before, "a key was taken during the clear with ENABLE 0");
  end
  figure("first_cycles_clear_seen_cycles", clear_cycles);

  // first cycle after the clear: the offset sweeps across the end of the clear, found by reading STATUS
  boundary = -1;
  sweep_end = clear_cycles + 2;
  for (longint offset = clear_cycles - 8; offset <= sweep_end; offset++) begin
    bit busy;
    accepted_before = u_keys.accepted;
    reset_block(2);
    while (cycle < reset_end + offset) @(posedge clk);
    presented = cycle;
    access_pair(RegMboxCommand, CmdLookup, RegStatus, o);
    check_first_cycle(o, presented, $sformatf("offset %0d", offset));
    busy = o.read_data[0];
    $display("offset %0d: CLEAR_BUSY %0d, MBOX_COMMAND %s", offset, busy, resp_name(o.write_response));
    if (!busy && boundary < 0) boundary = offset;
    ct_check(busy || o.write_response === RespOkay, $sformatf(
             "offset %0d: MBOX_COMMAND refused in the cycle STATUS reads the clear done", offset));
    ct_check(!(boundary >= 0 && busy), $sformatf("offset %0d: CLEAR_BUSY 1 again after it read 0", offset));
    ct_check(offset < boundary || boundary < 0 || o.write_response === RespOkay, $sformatf(
             "offset %0d: MBOX_COMMAND refused after the clear", offset));
    ct_check(offset <= longint'(ROWS_PER_WAY / 4 + 16) || !busy, $sformatf(
             "offset %0d: CLEAR_BUSY still 1, the specification's bound is %0d", offset, ROWS_PER_WAY / 4 + 16));
    if (o.write_response === RespOkay) begin
      u_board.model.clear_done = 1'b1;
      for (int polls = 0; polls < 100; polls++) begin
        logic [1:0] response;
        longint request_edge;
        longint response_edge;
        reg_read_raw(RegMboxStatus, status_word, response, request_edge, response_edge);
        if (!status_word[0]) begin
          void'(u_board.model.mailbox_done(status_word, o.write_edge, response_edge, "LOOKUP after the clear"));
          break;
        end
      end
      ct_check(!status_word[0], "LOOKUP written in the first cycle after the clear never completed");
    end
    wait_clear(clear_cycles);
    repeat (20) @(posedge clk);
    ct_check(u_keys.accepted == accepted_before, $sformatf("offset %0d: a key was taken with ENABLE 0", offset));
  end
  ct_check(boundary >= 0, "STATUS never read the clear done in the sweep");
  figure("first_cycles_clear_boundary", boundary);

  // ENABLE in the first cycle the clear reads done opens the key port
  reset_block(2);
  while (cycle < reset_end + boundary) @(posedge clk);
  presented = cycle;
  access_pair(RegCtrl, 1, RegStatus, o);
  check_first_cycle(o, presented, "ENABLE after the clear");
  ct_check(o.write_response === RespOkay && !o.read_data[0], $sformatf(
           "ENABLE in the first cycle after the clear: %s, CLEAR_BUSY %0d", resp_name(o.write_response),
           o.read_data[0]));
  u_board.model.clear_done = 1'b1;
  drain(2000);
  ct_check(u_board.seen_result.exists(tag) && u_board.seen_result[tag][7:5] == StatusNew,
           "the key waiting through the clear was not answered NEW once enabled");
endtask

// AGING AND FLUSH DURING WALKS
// Two row pairs each hold more connections than their eight slots, so walks run without end. Pair A has its
// way-0 row early in the scan pass and its way-1 row late, pair B the reverse, so the moves carry connections
// across the scan pointer. Tenant 11 is flushed, then tenants 12 and 13 expire, while keys of other
// connections flow. Every removal is checked by the model, and must come within one scan pass as the test
// measures it.
task automatic test_walk_aging();
  int tenants_a[$];
  int tenants_b[$];
  ct_conn_t group[$];
  ct_conn_t keepers[$];  // tenants 10 and 14, which outlive the test
  ct_conn_t background[$];
  longint pass_bound;
  longint pass_max;
  longint pass_end;
  longint flush_edge;
  longint latency;
  logic [31:0] data;
  logic [31:0] status_word;
  bit stop;
  bit quiet;
  int r0a;
  int r1a;
  int r0b;
  int r1b;
  start(1'b0, 4);
  pass_bound = longint'(ROWS_PER_WAY) * (16 + 4 * 4 + 32);
  reg_write(RegTimeout + 4 * StUnreplied, 32767);
  reg_write(RegTimeout + 4 * StReplied, 32767);
  r0a = random_below(ROWS_PER_WAY / 4);
  r1a = 3 * ROWS_PER_WAY / 4 + random_below(ROWS_PER_WAY / 4);
  r0b = 3 * ROWS_PER_WAY / 4 + random_below(ROWS_PER_WAY / 4);
  r1b = random_below(ROWS_PER_WAY / 4);
  // eight to the rows, then the stash, two per tenant
  tenants_a = '{10, 10, 11, 11, 12, 12, 12, 12, 10, 10, 11, 11, 12, 12};
  tenants_b = '{11, 11, 13, 13, 14, 14, 13, 13, 13, 13, 14, 14};
  foreach (tenants_a[i]) group.push_back(conn_with_rows(tenants_a[i], 17, r0a, r1a));
  foreach (tenants_b[i]) group.push_back(conn_with_rows(tenants_b[i], 17, r0b, r1b));
  foreach (group[i]) begin
    void'(send_expect(conn_key(group[i], 0, 0, 1'b1), StatusNew, StUnreplied));
    if (group[i].tenant == 10 || group[i].tenant == 14) begin
      void'(send_expect(conn_key(group[i], 1, 0, 1'b0), StatusHit, StReplied));
      keepers.push_back(group[i]);
    end
  end
  for (int i = 0; i < 200; i++) background.push_back(random_conn(1 + random_below(9), 6));
  drain();
  reg_value(RegStashUsed, data);
  ct_check(data == 10, $sformatf("STASH_USED %0d with ten connections past the rows of two pairs", data));

  stop = 1'b0;
  quiet = 1'b0;
  pass_max = 0;
  fork
    // traffic: background keys, and the group in its original direction, which keeps UNREPLIED
    begin
      while (!stop) begin
        if (random_below(4) == 0) begin
          if (quiet) void'(send(conn_key(keepers[random_below(keepers.size())], 0, 0, 1'b0)));
          else void'(send(conn_key(group[random_below(group.size())], 0, 0, 1'b0)));
        end else void'(send(guided_key(background[random_below(background.size())])));
        repeat (random_below(4)) @(posedge clk);
        while (u_keys.waiting() > 8) @(posedge clk);
      end
    end
    // scan passes as seen through SCAN_PASSES
    begin
      logic [31:0] passes;
      logic [31:0] passes_before;
      longint previous_end;
      reg_value(RegScanPasses, passes_before);
      previous_end = -1;
      while (!stop) begin
        reg_value(RegScanPasses, passes);
        if (passes != passes_before) begin
          if (previous_end >= 0 && cycle - previous_end > pass_max) pass_max = cycle - previous_end;
          previous_end = cycle;
          passes_before = passes;
        end
      end
    end
    begin
      repeat (3000 + random_below(3000)) @(posedge clk);
      reg_value(RegWalkLimits, data);
      ct_check(data != 0, "no walk ended at MAX_WALK before the flush");

      // flush of tenant 11, in both pairs
      flush_tenant(11, status_word);
      flush_edge = u_board.model.flush_written[11];
      wait_flush_done(11, 4 * pass_bound);
      reg_value(RegCount + 4 * 11, data);
      ct_check(data == 0, $sformatf("COUNT[11] %0d when FLUSH_PENDING[11] fell", data));
      reg_value(RegStashUsed, data);
      ct_check(data == 4, $sformatf("STASH_USED %0d after the flush left ten connections per pair", data));

      // tenants 12 and 13 expire while the walks go on
      quiet = 1'b1;
      repeat (100) @(posedge clk);
      reg_write(RegTimeout + 4 * StUnreplied, 3);
      repeat (2 * pass_bound) @(posedge clk);
      stop = 1'b1;
    end
  join
  drain();
  settle_events();

  figure("walk_aging_pass_max_cycles", pass_max);
  reg_value(RegMoves, data);
  figure("walk_aging_moves", data);
  figure("walk_aging_removal_latency_max", u_board.model.removal_latency_max);
  latency = u_board.model.last_arrival_by_cause[CauseFlushed] - flush_edge;
  figure("walk_aging_flush_latency", latency);
  ct_check(pass_max > 0, "no whole scan pass was timed");
  ct_check(u_board.model.events_by_cause[CauseFlushed] == 6, $sformatf("%0d FLUSHED events, tenant 11 had 6",
                                                                      u_board.model.events_by_cause[CauseFlushed]));
  ct_check(latency <= pass_max + 256 && latency <= pass_bound, $sformatf(
           "the last FLUSHED event came %0d cycles after the FLUSH, the longest pass took %0d", latency, pass_max));
  ct_check(u_board.model.removal_latency_count >= 12, $sformatf("only %0d aging removals were timed",
                                                               u_board.model.removal_latency_count));
  ct_check(u_board.model.removal_latency_max <= pass_max + 256 && u_board.model.removal_latency_max <= pass_bound,
           $sformatf("an expired connection waited %0d cycles for its removal during walks, the longest pass took %0d",
                     u_board.model.removal_latency_max, pass_max));
  for (int t = 11; t <= 13; t++)
    ct_check(u_board.model.count[t] == 0, $sformatf("%0d connections of tenant %0d never left", u_board.model.count[t],
                                                    t));
  reg_value(RegStashUsed, data);
  ct_check(data == 0, $sformatf("STASH_USED %0d with four connections left per pair", data));
  foreach (keepers[i]) void'(send_expect(conn_key(keepers[i], 0, 0, 1'b0), StatusHit, StReplied));
endtask

// RESET WITH KEYS WAITING
// Reset falls in the middle of traffic, with no pause before it, while the result port stalls so the internal
// key queue is full and the key source still offers keys. No result of an old key may come out, and the keys
// offered through reset, the clear and the set-up are taken only once ENABLE is 1, then answered as for an
// empty table.
task automatic test_reset_keys();
  ct_conn_t pool[$];
  logic [31:0] data;
  longint cycles;
  longint results_before;
  longint taken_before;
  int waiting;
  int closed;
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

    // stall results until the key port closes on a full queue
    u_results.stall = 1'b1;
    closed = 0;
    for (int i = 0; i < 2000 && closed < 20; i++) begin
      if (u_keys.waiting() < 16) void'(send(guided_key(pool[random_below(pool.size())])));
      @(posedge clk);
      closed = key_tvalid && !key_tready ? closed + 1 : 0;
    end
    ct_check(closed >= 20, $sformatf("round %0d: the key port never closed behind a stalled result port", round));
    figure($sformatf("reset_keys_in_flight_round%0d", round), u_board.outstanding());
    repeat (random_below(20)) @(posedge clk);

    // reset alone
    results_before = u_board.results;
    reset_block(1 + random_below(5));
    u_results.stall = 1'b0;
    u_results.ready_percent = 100;
    u_events.ready_percent = 100;
    waiting = u_keys.waiting();
    taken_before = u_board.keys_taken;
    ct_check(waiting > 0, "no key offered across the reset");
    for (int a = 0; a < 'h48; a += 4) reg_read(a, data);
    wait_clear(cycles);
    for (int t = 0; t < TenantCount; t++) begin
      reg_read(RegCount + 4 * t, data);
      ct_check(data == 0, $sformatf("round %0d: COUNT[%0d] %0d after reset", round, t, data));
    end
    repeat (50) @(posedge clk);
    ct_check(u_board.keys_taken == taken_before && u_board.results == results_before, $sformatf(
             "round %0d: %0d keys taken and %0d results with ENABLE 0 after reset", round,
             u_board.keys_taken - taken_before, u_board.results - results_before));
    set_random_hash();
    enable(1'b1);
    drain();
    ct_check(u_board.keys_taken - taken_before >= waiting, $sformatf(
             "round %0d: %0d keys taken after ENABLE, %0d were waiting", round, u_board.keys_taken - taken_before,
             waiting));
    settle_events();
  end
endtask

task automatic run_edge_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "full_stash": begin
      watchdog(1000000);
      test_full_stash();
    end
    "first_cycles": begin
      watchdog(500000);
      test_first_cycles();
    end
    "walk_aging": begin
      watchdog(3000000);
      test_walk_aging();
    end
    "reset_keys": begin
      watchdog(1000000);
      test_reset_keys();
    end
    default: found = 1'b0;
  endcase
endtask
