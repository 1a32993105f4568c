  // RESERVE RAISES WITH HEADROOM KEYS HELD
  // Holders 0 to 2 send four-pass keys at weight 1 on sources 0 to 2, which ignore key_xoff, so each
  // keeps LIMIT = RESERVE = 4 ordinary keys and the three headroom keys of its source. Runners 3 to 5
  // send single-pass keys at weight 255 on source 3, which honours key_xoff, and stay inside their
  // reserves. No tenant takes a shared entry, so shared_free is 116 less the reserves, and only the
  // headroom keys of the holders separate the raise rule from the one without H.
  //
  // A runner's first headroom key needs LIMIT ordinary keys held and one more admitted, so a runner
  // that never has more than LIMIT keys taken and not answered holds none. The runners check this at
  // LIMIT = RESERVE = 12 with XOFF_LEVEL 7, where key_xoff rises at five keys held as at the default
  // level with a limit of 8. At a limit of 8 their port counts reach 10 with the keys in the slice and
  // in the pipeline after release, which leaves the check no room.
  localparam int RaiseTarget = 15;
  localparam int RaiseTargetLimit = 28;
  localparam int RaiseHolders = 3;
  localparam int RaiseRunnerSource = 3;
  localparam int HolderLimit = 4;
  localparam int HolderWeight = 1;
  localparam int RunnerLimit = 12;
  localparam int RunnerLevel = 7;
  localparam int RunnerWeight = 255;
  localparam int RaiseMargin = 4;
  localparam int RaiseGuard = 24;  // cycles sampled on either side of a write
  localparam int RaiseRounds = 4;
  localparam int SharedFreeGoal = 26;  // idle reserves are raised until this many are free
  localparam int RaiseInside = 4;
  localparam int RaiseBetween = 18;
  localparam int RaiseOutside = 24;

  bit     raise_sampling = 1'b0;
  int     raise_least[RaiseHolders];
  int     raise_most[RaiseHolders];
  longint raise_results[RaiseHolders];
  int     raise_head_lo;
  int     raise_head_hi;
  int     raise_between_refused;
  bit     runner_watch = 1'b0;
  int     runner_keys_most[RaiseHolders];  // keys taken and not answered, per runner
  longint runner_xoff_cycles;

  // Headroom keys of holder t from the port counts, which lag the key buffer. A holder is alone on
  // its source, so taken less answered counts its ordinary and headroom keys, the keys in its slice
  // (two while key_tready is low, at most one otherwise) and a released key whose result has not left.
  function automatic void holder_head(int tenant, output int least, output int most);
    int open;
    open  = int'(u_scoreboard.accepted[tenant] - tenant_results(tenant));
    most  = open - HolderLimit;
    least = open - (key_tready[tenant] ? 1 : SliceDepth) - HolderLimit;
  endfunction

  always @(posedge clk) begin
    if (raise_sampling) begin
      for (int t = 0; t < RaiseHolders; t++) begin
        int least;
        int most;
        holder_head(t, least, most);
        if (least < raise_least[t]) raise_least[t] = least;
        if (most > raise_most[t]) raise_most[t] = most;
      end
    end
  end

  always @(posedge clk) begin
    if (runner_watch) begin
      for (int r = 0; r < RaiseHolders; r++) begin
        int open;
        open = int'(u_scoreboard.accepted[RaiseHolders+r] - tenant_results(RaiseHolders + r));
        if (open > runner_keys_most[r]) runner_keys_most[r] = open;
        if (key_xoff[RaiseHolders+r]) runner_xoff_cycles++;
      end
    end
  end

  function automatic bit runners_without_headroom();
    for (int r = 0; r < RaiseHolders; r++) if (runner_keys_most[r] > RunnerLimit) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_runners(string what);
    for (int r = 0; r < RaiseHolders; r++)
    check(runner_keys_most[r] <= RunnerLimit, $sformatf(
          "%s: runner %0d had %0d keys taken and not answered, above its LIMIT of %0d, so it may hold headroom keys",
          what, RaiseHolders + r, runner_keys_most[r], RunnerLimit));
  endtask

  function automatic int clamp_head(int keys);
    return keys < 0 ? 0 : keys > HeadroomPerSource ? HeadroomPerSource : keys;
  endfunction

  function automatic int model_shared_free();
    int free;
    free = OrdinaryEntries;
    for (int t = 0; t < TenantCount; t++) free -= model_reserve[t];
    return free;
  endfunction

  // One raise of the target's RESERVE from 4. The outcome is judged only where every headroom count the
  // bounds allow, one cycle either way, gives the same answer, and an accepted raise is undone.
  task automatic raise_case(string what, int raise);
    logic [1:0] response;
    logic [1:0] expected;
    bit ok;
    int free;
    bit accept;
    bit refuse;
    bit old_accepts;
    free = model_shared_free();
    for (int t = 0; t < RaiseHolders; t++) begin
      raise_least[t] = 1 << 20;
      raise_most[t] = -(1 << 20);
      raise_results[t] = tenant_results(t);
    end
    raise_sampling = 1'b1;
    repeat (RaiseGuard) @(posedge clk);
    axil_write_raw(tenant_register(RaiseTarget, TenantBuffer),
                   buffer_value(RaiseTargetLimit, ReserveMin + raise, DefaultXoffLevel), 4'hF, response, ok);
    repeat (RaiseGuard) @(posedge clk);
    raise_sampling = 1'b0;

    // A key released up to RaiseGuard cycles before the end has its result out by then, so a holder
    // without results in the window released nothing around the write. The runners count for no
    // headroom key only while their port counts show it, and for all of source 3's otherwise.
    check_runners(what);
    raise_head_lo = 0;
    raise_head_hi = runners_without_headroom() ? 0 : HeadroomPerSource;
    for (int t = 0; t < RaiseHolders; t++) begin
      int released;
      released = tenant_results(t) != raise_results[t] ? 1 : 0;
      raise_head_lo += clamp_head(raise_least[t] - released);
      raise_head_hi += clamp_head(raise_most[t]);
    end

    accept = raise <= free - (raise_head_hi + 1) - RaiseMargin;
    refuse = raise > free - (raise_head_lo - 1) - RaiseMargin;
    old_accepts = raise <= free - RaiseMargin;
    $display("reserve_raise_headroom: %s, raise %0d with %0d shared entries free and %0d to %0d headroom keys, %s",
             what, raise, free, raise_head_lo, raise_head_hi,
             accept ? "OKAY expected" : refuse ? "SLVERR expected" : "undecided");
    check(accept || refuse, $sformatf("%s: the headroom count (%0d to %0d) leaves the outcome of a raise by %0d open",
                                      what, raise_head_lo, raise_head_hi, raise));
    expected = accept ? RespOkay : RespSlverr;
    check(ok && response == expected, $sformatf("%s: raise of RESERVE by %0d answered %s, %s expected", what, raise,
                                                ok ? tb_lib::response_name(response) : "nothing",
                                                tb_lib::response_name(expected)));
    if (refuse && old_accepts && ok && response == RespSlverr) raise_between_refused++;

    if (ok && response == RespOkay) begin
      reg_expect(tenant_register(RaiseTarget, TenantBuffer),
                 buffer_value(RaiseTargetLimit, ReserveMin + raise, DefaultXoffLevel), 32'hFFFFFF,
                 $sformatf("%s: BUFFER after the raise", what));
      set_buffer(RaiseTarget, RaiseTargetLimit, ReserveMin, DefaultXoffLevel);
    end else begin
      reg_expect(tenant_register(RaiseTarget, TenantBuffer),
                 buffer_value(RaiseTargetLimit, ReserveMin, DefaultXoffLevel), 32'hFFFFFF,
                 $sformatf("%s: BUFFER after a refused raise", what));
    end
  endtask

  task automatic test_reserve_raise_headroom();
    int lo;
    int extra;
    longint start;
    watchdog(1500000);
    traffic_reset_state();
    raise_between_refused = 0;
    foreach (runner_keys_most[r]) runner_keys_most[r] = 0;
    runner_xoff_cycles = 0;
    runner_watch = 1'b1;
    reg_write(RegUpdateGap, 2);

    // PLAN
    for (int t = 0; t < RaiseHolders; t++) begin
      load_mixed(t, HolderWeight);
      expect_enabled[t] = 1'b1;
      set_buffer(t, HolderLimit, HolderLimit, DefaultXoffLevel);
      traffic_mix[t] = '{0, 0, 0, 1};
      traffic_source_mask[t] = 1 << t;
      traffic_backlog[t] = 8;
    end
    for (int t = RaiseHolders; t < 2 * RaiseHolders; t++) begin
      load_mixed(t, RunnerWeight);
      expect_enabled[t] = 1'b1;
      set_buffer(t, RunnerLimit, RunnerLimit, RunnerLevel);
      traffic_mix[t] = '{1, 0, 0, 0};
      traffic_source_mask[t] = 1 << RaiseRunnerSource;
      traffic_backlog[t] = 16;
    end
    set_buffer(RaiseTarget, RaiseTargetLimit, ReserveMin, DefaultXoffLevel);

    // idle tenants take reserve until SharedFreeGoal entries are free
    extra = model_shared_free() - SharedFreeGoal;
    for (int t = 2 * RaiseHolders; t < RaiseTarget && extra > 0; t++) begin
      int step;
      step = extra < 4 ? extra : 4;
      set_buffer(t, DefaultLimit, ReserveMin + step, DefaultXoffLevel);
      extra -= step;
    end
    check(model_shared_free() == SharedFreeGoal, $sformatf("%0d shared entries free, %0d planned",
                                                           model_shared_free(), SharedFreeGoal));

    // EMPTY BUFFER
    // With no key held the rules with and without H agree, so the middle raise is taken.
    raise_case("empty buffer", RaiseBetween);

    // HEADROOM FILLED
    u_source0.honour_xoff = 1'b0;
    u_source1.honour_xoff = 1'b0;
    u_source2.honour_xoff = 1'b0;
    u_source3.honour_xoff = 1'b1;
    u_source0.gap_percent = 0;
    u_source1.gap_percent = 0;
    u_source2.gap_percent = 0;
    u_source3.gap_percent = 0;
    start_feeding();
    start = cycle;
    do begin
      @(posedge clk);
      lo = 0;
      for (int t = 0; t < RaiseHolders; t++) begin
        int least;
        int most;
        holder_head(t, least, most);
        lo += clamp_head(least);
      end
    end while (lo < RaiseHolders * HeadroomPerSource && cycle - start < 20000);
    check(lo == RaiseHolders * HeadroomPerSource, $sformatf(
          "holders hold at least %0d headroom keys after %0d cycles, %0d expected", lo, cycle - start,
          RaiseHolders * HeadroomPerSource));

    for (int round = 0; round < RaiseRounds; round++) begin
      repeat (100 + random_below(400)) @(posedge clk);
      raise_case($sformatf("round %0d inside", round), RaiseInside);
      raise_case($sformatf("round %0d between the rules", round), RaiseBetween);
      raise_case($sformatf("round %0d outside", round), RaiseOutside);
    end
    check(raise_between_refused > 0, "no raise that the rule without H accepts was refused");
    $display("reserve_raise_headroom: %0d raises between the two rules refused", raise_between_refused);

    stop_feeding();
    drain(600000);
    runner_watch = 1'b0;
    check_runners("whole run");
    check(runner_xoff_cycles > 0, "the runners' key_xoff never rose, so honouring it was not exercised");
    $display("reserve_raise_headroom: runners held at most %0d, %0d and %0d keys taken and not answered, LIMIT %0d, key_xoff high in %0d runner cycles",
             runner_keys_most[0], runner_keys_most[1], runner_keys_most[2], RunnerLimit, runner_xoff_cycles);
    for (int t = 0; t < 2 * RaiseHolders; t++) check_counters(t, 1'b0);
  endtask

  initial begin
    wait (started);
    if (test_name == "reserve_raise_headroom") begin
      test_reserve_raise_headroom();
      finish_test();
    end
  end
