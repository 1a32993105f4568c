module tb_top;
  import pac_tb_rule_pkg::*;
  import pac_tb_builder_pkg::*;
  import pac_tb_pkg::*;

  parameter int BUCKET_ROWS = 4096;
  parameter int INDEX_DEPTH = 65536;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // Reset falls before the first clock edge, so every flop sees an edge of its asynchronous reset.
  initial #0.5 rst_n = 1'b0;

  // PORTS
  wire [SourceCount-1:0]              key_tvalid;
  wire [SourceCount-1:0]              key_tready;
  wire [SourceCount-1:0][KeyBits-1:0] key_tdata;
  wire [TenantCount-1:0]              key_xoff;
  wire                                result_tvalid;
  wire                                result_tready;
  wire [ ResultBits-1:0]              result_tdata;
  wire                                update_tvalid;
  wire                                update_tready;
  wire [   BeatBits-1:0]              update_tdata;
  wire                                update_tlast;
  wire                                update_tuser;
  wire [           11:0]              s_axil_awaddr;
  wire                                s_axil_awvalid;
  wire                                s_axil_awready;
  wire [           31:0]              s_axil_wdata;
  wire [            3:0]              s_axil_wstrb;
  wire                                s_axil_wvalid;
  wire                                s_axil_wready;
  wire [            1:0]              s_axil_bresp;
  wire                                s_axil_bvalid;
  wire                                s_axil_bready;
  wire [           11:0]              s_axil_araddr;
  wire                                s_axil_arvalid;
  wire                                s_axil_arready;
  wire [           31:0]              s_axil_rdata;
  wire [            1:0]              s_axil_rresp;
  wire                                s_axil_rvalid;
  wire                                s_axil_rready;
  wire                                irq;

  // DESIGN
  pac_top #(
      .BUCKET_ROWS(BUCKET_ROWS),
      .INDEX_DEPTH(INDEX_DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .key_tvalid    (key_tvalid),
      .key_tready    (key_tready),
      .key_tdata     (key_tdata),
      .key_xoff      (key_xoff),
      .result_tvalid (result_tvalid),
      .result_tready (result_tready),
      .result_tdata  (result_tdata),
      .update_tvalid (update_tvalid),
      .update_tready (update_tready),
      .update_tdata  (update_tdata),
      .update_tlast  (update_tlast),
      .update_tuser  (update_tuser),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  // KEY SOURCES
  tb_key_source #(
      .SOURCE(0)
  ) u_source0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_tvalid(key_tvalid[0]),
      .key_tready(key_tready[0]),
      .key_tdata (key_tdata[0]),
      .key_xoff  (key_xoff)
  );

  tb_key_source #(
      .SOURCE(1)
  ) u_source1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_tvalid(key_tvalid[1]),
      .key_tready(key_tready[1]),
      .key_tdata (key_tdata[1]),
      .key_xoff  (key_xoff)
  );

  tb_key_source #(
      .SOURCE(2)
  ) u_source2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_tvalid(key_tvalid[2]),
      .key_tready(key_tready[2]),
      .key_tdata (key_tdata[2]),
      .key_xoff  (key_xoff)
  );

  tb_key_source #(
      .SOURCE(3)
  ) u_source3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_tvalid(key_tvalid[3]),
      .key_tready(key_tready[3]),
      .key_tdata (key_tdata[3]),
      .key_xoff  (key_xoff)
  );

  // RESULTS
  tb_result_sink u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .result_tvalid(result_tvalid),
      .result_tready(result_tready),
      .result_tdata (result_tdata)
  );

  // UPDATES
  tb_update_driver u_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .update_tvalid(update_tvalid),
      .update_tready(update_tready),
      .update_tdata (update_tdata),
      .update_tlast (update_tlast),
      .update_tuser (update_tuser)
  );

  // REGISTERS
  tb_axil_master u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  // SCOREBOARD
  tb_scoreboard u_scoreboard (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_tvalid   (key_tvalid),
      .key_tready   (key_tready),
      .key_tdata    (key_tdata),
      .result_tvalid(result_tvalid),
      .result_tready(result_tready),
      .result_tdata (result_tdata),
      .update_tvalid(update_tvalid),
      .update_tready(update_tready),
      .axil_awready (s_axil_awready),
      .axil_wready  (s_axil_wready),
      .axil_arready (s_axil_arready),
      .axil_bvalid  (s_axil_bvalid),
      .axil_rvalid  (s_axil_rvalid),
      .key_xoff     (key_xoff),
      .irq          (irq)
  );

  // TEST STATE
  string       test_name = "";
  int          seed = 1;
  int unsigned random_state = 32'h1;
  longint      cycle = 0;
  longint      deadline = 2_000_000;
  int          spill_next = 0;  // first free spill entry

  always @(posedge clk) cycle <= cycle + 1;

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > deadline) begin
      $fatal(1, "TEST FAILED %s: watchdog expired at cycle %0d", test_name, cycle);
    end
  end

  task automatic watchdog(longint cycles);
    deadline = cycle + cycles;
  endtask

  // RANDOM NUMBERS
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int random_below(int limit);
    if (limit <= 1) return 0;
    return int'(next_random() % limit);
  endfunction

  // FAILURES
  function automatic void fail(string message);
    tb_lib::fail(message);
  endfunction

  function automatic void check(bit condition, string message);
    tb_lib::check(condition, message);
  endfunction

  // RESET
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    spill_next = 0;
    repeat (ResetSyncEdges + 1) @(posedge clk);
  endtask

  // REQUEST SERVERS
  initial begin
    forever begin
      tb_axil_request_t request;
      logic [1:0] response;
      bit ok;
      while (tb_requests::write_queue.size() == 0) @(posedge clk);
      request = tb_requests::write_queue.pop_front();
      u_axil.write(request.address, request.data, request.strobe, response, ok);
      tb_requests::serve_write(response, ok);
    end
  end

  initial begin
    forever begin
      tb_axil_request_t request;
      logic [1:0] response;
      logic [31:0] data;
      bit ok;
      while (tb_requests::read_queue.size() == 0) @(posedge clk);
      request = tb_requests::read_queue.pop_front();
      u_axil.read(request.address, data, response, ok);
      tb_requests::serve_read(data, response, ok);
    end
  end

  initial begin
    forever begin
      tb_update_request request;
      bit ok;
      while (tb_requests::update_queue.size() == 0) @(posedge clk);
      request = tb_requests::update_queue.pop_front();
      u_update.send_framed(request.beats, request.user, request.last, ok);
      tb_requests::serve_update(ok);
    end
  end

  // ok is 0 when reset cut the transfer
  task automatic axil_write_raw(int address, logic [31:0] data, logic [3:0] strobe, output logic [1:0] response,
                                output bit ok);
    int ticket;
    ticket = tb_requests::post_write(address, data, strobe);
    while (tb_requests::write_served <= ticket) @(posedge clk);
    tb_requests::take_write(ticket, response, ok);
  endtask

  task automatic axil_read_raw(int address, output logic [31:0] data, output logic [1:0] response, output bit ok);
    int ticket;
    ticket = tb_requests::post_read(address);
    while (tb_requests::read_served <= ticket) @(posedge clk);
    tb_requests::take_read(ticket, data, response, ok);
  endtask

  task automatic update_raw(tb_update_request request, output bit ok);
    int ticket;
    ticket = tb_requests::post_update(request);
    while (tb_requests::update_served <= ticket) @(posedge clk);
    ok = tb_requests::take_update(ticket);
  endtask

  // REGISTER ACCESS
  task automatic reg_write_strobe(int address, logic [31:0] data, logic [3:0] strobe, logic [1:0] expected);
    logic [1:0] response;
    bit ok;
    axil_write_raw(address, data, strobe, response, ok);
    tb_lib::check_write(address, data, strobe, expected, response, ok);
  endtask

  task automatic reg_write(int address, logic [31:0] data, logic [1:0] expected = RespOkay);
    reg_write_strobe(address, data, 4'hF, expected);
  endtask

  task automatic reg_read(int address, output logic [31:0] data, input logic [1:0] expected = RespOkay);
    logic [1:0] response;
    bit ok;
    axil_read_raw(address, data, response, ok);
    tb_lib::check_read(address, expected, response, ok);
  endtask

  task automatic reg_expect(int address, logic [31:0] value, logic [31:0] mask, string what);
    logic [31:0] data;
    reg_read(address, data);
    tb_lib::check_value(address, data, value, mask, what);
  endtask

  task automatic read_counter(int tenant, int counter, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(counter_register(tenant, counter, 1'b0), low);
    reg_read(counter_register(tenant, counter, 1'b1), high);
    value = {16'b0, high[15:0], low};
  endtask

  // UPDATE COMMANDS
  // update slots owed to each tenant since the last reset
  longint slot_commands[TenantCount];

  always @(negedge rst_n) foreach (slot_commands[t]) slot_commands[t] = 0;

  task automatic send_update(tb_beat_t beats[$]);
    tb_update_request request;
    bit ok;
    request = new();
    request.frame(beats);
    update_raw(request, ok);
    check(ok, "update command not taken");
    if (ok && int'(beats[0][3:0]) >= OpRowWrite && int'(beats[0][3:0]) <= OpSpillWrite) slot_commands[beats[0][7:4]]++;
  endtask

  task automatic send_control(int opcode, int tenant);
    tb_beat_t beats[$];
    control_beats(opcode, tenant, beats);
    send_update(beats);
  endtask

  // Waits until the tenant's fence count passes the value it had before the FENCE was sent.
  task automatic fence_barrier(int tenant, int limit = 50000);
    logic [31:0] count_before;
    logic [31:0] now;
    longint start;
    reg_read(tenant_register(tenant, TenantDoneCount), count_before);
    send_control(OpFence, tenant);
    start = cycle;
    do begin
      reg_read(tenant_register(tenant, TenantDoneCount), now);
    end while (now[15:0] == count_before[15:0] && cycle - start < longint'(limit) && rst_n);
    check(now[15:0] == 16'(count_before[15:0] + 1), $sformatf(
          "tenant %0d FENCE: fence count 0x%04h count_before, 0x%04h after %0d cycles",
          tenant,
          count_before[15:0],
          now[15:0],
          cycle - start
          ));
  endtask

  // LOADER
  // Writes the active epoch set, the whole index region, the rows and the spill entries of a disabled
  // tenant, waits for a fence so that every write has taken its slot, then enables the tenant.
  task automatic load_tenant(int tenant, tb_layout layout, tb_rule_t rules[$], bit enable = 1'b1, int weight = 1);
    logic [31:0] active;
    int epoch;
    tb_beat_t beats[$];
    reg_read(RegActiveEpoch, active);
    epoch = int'(active[tenant]);
    program_epoch(tenant, epoch, layout);
    write_region(tenant, layout);
    write_rows(tenant, layout);
    write_spill(tenant, layout);
    fence_barrier(tenant);
    if (enable) enable_tenant(tenant, rules, weight);
  endtask

  task automatic program_epoch(int tenant, int epoch, tb_layout layout);
    reg_write(epoch_region_register(tenant, epoch), region_value(layout.base, layout.width, 1'b1));
    for (int word = 0; word < 4; word++)
      reg_write(epoch_select_register(tenant, epoch, word), select_value(layout.position, word));
  endtask

  task automatic write_region(int tenant, tb_layout layout);
    tb_beat_t beats[$];
    for (int entry = 0; entry < (1 << layout.width); entry++) begin
      if (entry < layout.index_valid.size())
        index_write_beats(tenant, layout.base + entry, layout.index_pointer[entry], layout.index_length[entry],
                          layout.index_valid[entry], beats);
      else index_write_beats(tenant, layout.base + entry, 0, 0, 1'b0, beats);
      send_update(beats);
    end
  endtask

  task automatic write_rows(int tenant, tb_layout layout);
    tb_beat_t beats[$];
    foreach (layout.row_number[k]) begin
      logic [RuleBits-1:0] image[SlotsPerRow];
      for (int s = 0; s < SlotsPerRow; s++)
      image[s] = rule_image(layout.row_slot[k*SlotsPerRow+s], tenant, layout.row_slot_valid[k*SlotsPerRow+s]);
      row_write_beats(tenant, layout.row_number[k], image, beats);
      send_update(beats);
    end
  endtask

  task automatic write_spill(int tenant, tb_layout layout);
    tb_beat_t beats[$];
    foreach (layout.spill[e]) begin
      check(spill_next < SpillCount, "spill table full");
      spill_write_beats(tenant, spill_next, rule_image(layout.spill[e], tenant, 1'b1), beats);
      send_update(beats);
      spill_next++;
    end
  endtask

  task automatic enable_tenant(int tenant, tb_rule_t rules[$], int weight = 1);
    u_scoreboard.open_version(tenant, 1'b1, rules);
    reg_write(tenant_register(tenant, TenantConfig), config_value(1'b1, weight));
    u_scoreboard.settle(tenant);
  endtask

  task automatic disable_tenant(int tenant, int weight = 1);
    tb_rule_t none[$];
    u_scoreboard.open_version(tenant, 1'b0, none);
    reg_write(tenant_register(tenant, TenantConfig), config_value(1'b0, weight));
    u_scoreboard.settle(tenant);
  endtask

  // TRAFFIC
  // Keys reach the sources through one queue, so the call sites stay small.
  typedef struct {
    int      tenant;
    int      source;
    tb_key_t key;
  } tb_key_request_t;

  tb_key_request_t key_requests[$];

  always @(posedge clk) begin
    while (key_requests.size() != 0) begin
      tb_key_request_t request;
      request = key_requests.pop_front();
      case (request.source)
        0: u_source0.push(request.tenant, request.key);
        1: u_source1.push(request.tenant, request.key);
        2: u_source2.push(request.tenant, request.key);
        default: u_source3.push(request.tenant, request.key);
      endcase
    end
  end

  function automatic void push_keys(int tenant, tb_rule_t rules[$], int count, int hit_percent, int source = -1);
    for (int i = 0; i < count; i++) begin
      tb_key_request_t request;
      if (rules.size() != 0 && random_below(100) < hit_percent)
        request.key = tb_lib::key_for_rule(rules[random_below(rules.size())], int'(next_random()));
      else request.key = tb_lib::random_key(int'(next_random()));
      request.tenant = tenant;
      request.source = (source < 0) ? random_below(SourceCount) : source;
      key_requests.push_back(request);
    end
  endfunction

  function automatic void push_key(int tenant, tb_key_t key, int source);
    tb_key_request_t request;
    request.tenant = tenant;
    request.source = source;
    request.key = key;
    key_requests.push_back(request);
  endfunction

  function automatic int keys_waiting();
    return key_requests.size() + u_source0.queued + u_source1.queued + u_source2.queued + u_source3.queued;
  endfunction

  function automatic void set_sources(bit honour_xoff, int gap_percent);
    u_source0.honour_xoff = honour_xoff;
    u_source1.honour_xoff = honour_xoff;
    u_source2.honour_xoff = honour_xoff;
    u_source3.honour_xoff = honour_xoff;
    u_source0.gap_percent = gap_percent;
    u_source1.gap_percent = gap_percent;
    u_source2.gap_percent = gap_percent;
    u_source3.gap_percent = gap_percent;
  endfunction

  function automatic void hold_sources(bit hold);
    u_source0.hold_all = hold;
    u_source1.hold_all = hold;
    u_source2.hold_all = hold;
    u_source3.hold_all = hold;
  endfunction

  // Waits for every queued key to be taken and answered.
  task automatic drain(int limit = 200000);
    longint start;
    start = cycle;
    while ((keys_waiting() != 0 || u_scoreboard.outstanding() != 0) && cycle - start < longint'(limit)) @(posedge clk);
    check(keys_waiting() == 0 && u_scoreboard.outstanding() == 0, $sformatf(
          "drain: %0d keys not taken and %0d keys without a result after %0d cycles",
          keys_waiting(),
          u_scoreboard.outstanding(),
          limit
          ));
    repeat (4) @(posedge clk);
  endtask

  // RESULT SUMMARY
  function automatic longint status_total(int status);
    longint total;
    total = 0;
    for (int t = 0; t < TenantCount; t++) total += u_scoreboard.status_count[t][status];
    return total;
  endfunction

  task automatic print_summary();
    $display("results %0d: HIT %0d, MISS %0d, DISABLED %0d, ERROR %0d; latency min %0d max %0d over %0d results",
             u_scoreboard.results, status_total(StatusHit), status_total(StatusMiss), status_total(StatusDisabled),
             status_total(StatusError), u_scoreboard.latency_min, u_scoreboard.latency_max, u_scoreboard.latency_count);
  endtask

  // Counter check against the scoreboard totals since the last reset.
  task automatic check_counters(int tenant, bit check_passes);
    longint value;
    read_counter(tenant, CounterHit, value);
    check(
        value == u_scoreboard.status_count[tenant][StatusHit], $sformatf(
        "tenant %0d HIT counter %0d, %0d HIT results seen", tenant, value, u_scoreboard.status_count[tenant][StatusHit]
        ));
    read_counter(tenant, CounterMiss, value);
    check(value == u_scoreboard.status_count[tenant][StatusMiss], $sformatf(
          "tenant %0d MISS counter %0d, %0d MISS results seen",
          tenant,
          value,
          u_scoreboard.status_count[tenant][StatusMiss]
          ));
    read_counter(tenant, CounterUpdateSlot, value);
    check(value == slot_commands[tenant], $sformatf(
          "tenant %0d UPDATE_SLOT counter %0d, %0d slot commands sent", tenant, value, slot_commands[tenant]));
    if (check_passes) begin
      read_counter(tenant, CounterPass, value);
      check(value == u_scoreboard.accepted[tenant], $sformatf(
            "tenant %0d PASS counter %0d, %0d single-pass keys accepted", tenant, value, u_scoreboard.accepted[tenant]
            ));
    end
  endtask

  // name of the top module, which may wrap this one
  function automatic string top_name();
    string path;
    path = $sformatf("%m");
    for (int c = 0; c < path.len(); c++) if (path[c] == ".") return path.substr(0, c - 1);
    return path;
  endfunction

  task automatic finish_test();
    check(u_scoreboard.mismatches == 0, $sformatf("%0d result mismatches", u_scoreboard.mismatches));
    check(u_scoreboard.outstanding() == 0, $sformatf("%0d keys without a result", u_scoreboard.outstanding()));
    print_summary();
    if (tb_failures == 0 && u_scoreboard.mismatches == 0 && tb_checks > 0 && u_scoreboard.results > 0) begin
      $display("TEST PASSED %s %s (%0d checks, %0d results)", top_name(), test_name, tb_checks, u_scoreboard.results);
    end else begin
      $error("TEST FAILED %s: %0d failures, %0d mismatches, %0d checks, %0d results", test_name, tb_failures,
             u_scoreboard.mismatches, tb_checks, u_scoreboard.results);
    end
    $finish;
  endtask

  // LAYOUTS
  // A single-pass layout of cluster rules over the top destination bits.
  function automatic tb_layout cluster_layout(int tenant_seed, int count, int width, int base, int first_row,
                                              int first_index, ref tb_rule_t rules[$]);
    int position[16];
    tb_lib::gen_cluster(count, SlotsPerRow > 6 ? 6 : SlotsPerRow, width, tenant_seed, first_index, rules);
    msb_positions(width, position);
    return tb_lib::spread_layout(rules, position, width, base, first_row, BUCKET_ROWS, 1 << 16);
  endfunction

  `include "tb_tests_lookup.svh"
  `include "tb_tests_control.svh"
  `include "tb_tests_traffic.svh"
  `include "tb_tests_update.svh"
  `include "tb_tests_isolation.svh"
  `include "tb_tests_coverage.svh"
  `include "tb_tests_edges.svh"

  // MAIN
  // Each test runs in a process of its own, which keeps the code the simulator builds for any one
  // process small.
  bit started = 1'b0;
  string test_names[16] = '{
      "single_tenant",
      "all_tenants",
      "backpressure",
      "latency",
      "chain_last_slot",
      "wildcard_replicated",
      "spill_tie",
      "builder_acl",
      "builder_firewall",
      "hitless_update",
      "update_malformed",
      "register_errors",
      "reset_traffic",
      "reset_values",
      "lookup_error",
      "mask_change"
  };
  bit known_test;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "single_tenant";
    tb_test_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'(seed) * 32'h9E37_79B9 + 32'h2F;
    if (random_state == 0) random_state = 32'h1;
    u_source0.set_seed(seed);
    u_source1.set_seed(seed);
    u_source2.set_seed(seed);
    u_source3.set_seed(seed);
    u_sink.set_seed(seed);
    u_update.set_seed(seed);
    u_axil.set_seed(seed);
    known_test = 1'b0;
    foreach (test_names[i]) if (test_names[i] == test_name) known_test = 1'b1;
    foreach (traffic_test_names[i]) if (traffic_test_names[i] == test_name) known_test = 1'b1;
    foreach (update_test_names[i]) if (update_test_names[i] == test_name) known_test = 1'b1;
    foreach (isolation_test_names[i]) if (isolation_test_names[i] == test_name) known_test = 1'b1;
    foreach (coverage_test_names[i]) if (coverage_test_names[i] == test_name) known_test = 1'b1;
    foreach (edge_test_names[i]) if (edge_test_names[i] == test_name) known_test = 1'b1;
    if (!known_test) $fatal(1, "TEST FAILED %s: no such test", test_name);
    $display("test %s seed %0d variant V%0d BUCKET_ROWS %0d INDEX_DEPTH %0d", test_name, seed, VariantNumber,
             BUCKET_ROWS, INDEX_DEPTH);
    apply_reset(4);
    started = 1'b1;
  end

  initial begin
    wait (started);
    if (test_name == "single_tenant") begin
      test_single_tenant();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "all_tenants") begin
      test_all_tenants();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "backpressure") begin
      test_backpressure();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "latency") begin
      test_latency();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "chain_last_slot") begin
      test_chain_last_slot();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "wildcard_replicated") begin
      test_wildcard_replicated();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "spill_tie") begin
      test_spill_tie();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "builder_acl") begin
      test_builder(0);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "builder_firewall") begin
      test_builder(1);
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "hitless_update") begin
      test_hitless_update();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "update_malformed") begin
      test_update_malformed();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "register_errors") begin
      test_register_errors();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "reset_traffic") begin
      test_reset_traffic();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "reset_values") begin
      test_reset_values();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "mask_change") begin
      test_mask_change();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "lookup_error") begin
      test_lookup_error();
      finish_test();
    end
  end

endmodule
