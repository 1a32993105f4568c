// Unit testbench of the result reorder buffers against a per-source queue model.
module tb_result_rob #(
    parameter int ROB_SLOTS = pac_pkg::RobSlots
);
  import pac_pkg::*;

  localparam int TbRobSlots = ROB_SLOTS;
  localparam int ErrorLimit = 20;
  localparam int AllSlots = Sources * TbRobSlots;
  localparam int DrainCycles = 2 * AllSlots + 1000;
  localparam int PhaseCycles = 4 * TbRobSlots + 2000;
  localparam int Phases = 10;
  localparam int WatchdogCycles = (Phases + 8) * PhaseCycles + 4 * DrainCycles;
  localparam int StageDepth = 2;  // results released and not yet sent
  localparam int HeldMax = 3;  // results read and not yet sent
  localparam int IdleLatency = 4;  // fill to result_tvalid

  // CLOCK
  bit   clk;
  logic rst_n;

  initial begin
    forever #1 clk = ~clk;
  end

  // DEVICE UNDER TEST
  logic                                              ig_rob_alloc_ig1;
  logic          [SourceWidth-1:0]                   ig_rob_source_ig1;
  logic          [    Sources-1:0]                   rob_ig_full;
  logic          [    Sources-1:0][RobSlotWidth-1:0] rob_ig_tail;
  pac_complete_t                                     bm_complete_rb0;
  logic                                              result_tvalid;
  logic                                              result_tready;
  logic          [ResultWidth-1:0]                   result_tdata;

  pac_result_rob #(
      .ROB_SLOTS(TbRobSlots)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ig_rob_alloc_ig1 (ig_rob_alloc_ig1),
      .ig_rob_source_ig1(ig_rob_source_ig1),
      .rob_ig_full      (rob_ig_full),
      .rob_ig_tail      (rob_ig_tail),
      .bm_complete_rb0  (bm_complete_rb0),
      .result_tvalid    (result_tvalid),
      .result_tready    (result_tready),
      .result_tdata     (result_tdata)
  );

  // MODEL
  typedef struct packed {
    logic [SourceWidth-1:0]  source;
    logic [RobSlotWidth-1:0] slot;
    logic [ResultWidth-1:0]  data;
  } pending_t;

  pending_t pending[$];  // allocated, not yet completed
  logic [ResultWidth-1:0] expected[Sources][$];  // allocation order
  int unsigned model_tail[Sources];
  int unsigned outstanding[Sources];  // allocated, not yet sent

  // KNOBS
  int unsigned alloc_percent;
  int unsigned complete_percent;
  int unsigned ready_percent;
  int unsigned noise_percent;
  int unsigned stall_percent;
  int unsigned oldest_percent;
  int force_alloc_source;  // -1 for none
  int only_alloc_source;  // -1 for any
  bit force_complete_oldest;

  // STATISTICS
  int unsigned cycle;
  int unsigned errors;
  int unsigned allocations;
  int unsigned completions;
  int unsigned noise_completions;
  int unsigned deliveries;
  int unsigned stall_cycles;
  int unsigned full_cycles[Sources];
  int unsigned resets;
  int unsigned discarded;
  int unsigned last_fill_cycle;
  int unsigned last_valid_rise_cycle;
  int unsigned first_delivery_cycle;
  int unsigned last_delivery_cycle;
  int unsigned stall_left;
  bit valid_seen;
  bit check_rotation;
  int unsigned rotation_seen;
  int recent_sources[Sources - 1];

  // HELPERS
  function automatic logic [ResultWidth-1:0] random_result(int unsigned source);
    pac_result_t result;
    result = {$urandom(), $urandom()};
    result.pad = '0;
    result.source = SourceWidth'(source);
    return result;
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  task automatic report_error(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) $fatal(1, "TEST FAILED tb_result_rob: %0d errors", errors);
  endtask

  task automatic clear_model();
    pending.delete();
    for (int source = 0; source < Sources; source++) begin
      discarded += outstanding[source];
      expected[source].delete();
      model_tail[source]  = 0;
      outstanding[source] = 0;
    end
    stall_left = 0;
    valid_seen = 1'b0;
  endtask

  task automatic drive_idle();
    ig_rob_alloc_ig1 = 1'b0;
    ig_rob_source_ig1 = '0;
    bm_complete_rb0 = '0;
    result_tready = 1'b0;
  endtask

  function automatic int unsigned model_empty();
    int unsigned empty;
    empty = int'(pending.size() == 0);
    for (int source = 0; source < Sources; source++) begin
      if (expected[source].size() != 0) empty = 0;
    end
    return empty;
  endfunction

  // PER-CYCLE STIMULUS AND SCOREBOARD
  task automatic check_state();
    for (int source = 0; source < Sources; source++) begin
      if (rob_ig_tail[source] != RobSlotWidth'(model_tail[source])) begin
        report_error($sformatf(
                     "source %0d tail %0d, expected %0d",
                     source,
                     rob_ig_tail[source],
                     model_tail[source] % TbRobSlots
                     ));
      end
      if (rob_ig_full[source] && outstanding[source] < TbRobSlots) begin
        report_error($sformatf(
                     "source %0d full with %0d results outstanding", source, outstanding[source]));
      end
      if (!rob_ig_full[source] && outstanding[source] >= TbRobSlots + StageDepth) begin
        report_error($sformatf(
                     "source %0d not full with %0d results outstanding", source, outstanding[source]
                     ));
      end
      if (rob_ig_full[source]) full_cycles[source]++;
    end
  endtask

  task automatic drive_result_port();
    pac_result_t                   result;
    int unsigned                   source;
    logic        [ResultWidth-1:0] want;
    bit                            backlogged;

    if (result_tvalid && !valid_seen) last_valid_rise_cycle = cycle;
    valid_seen = result_tvalid;

    if (stall_left != 0) begin
      stall_left--;
      result_tready = 1'b0;
    end else if (chance(stall_percent) != 0) begin
      stall_left = $urandom_range(40, 1);
      result_tready = 1'b0;
    end else begin
      result_tready = chance(ready_percent) != 0;
    end
    if (result_tvalid && !result_tready) stall_cycles++;

    if (result_tvalid && result_tready) begin
      result = result_tdata;
      source = int'(result.source);
      backlogged = 1'b1;
      for (int other = 0; other < Sources; other++) begin
        if (expected[other].size() == 0) backlogged = 1'b0;
      end
      if (expected[source].size() == 0) begin
        report_error($sformatf("unexpected result %h on source %0d", result_tdata, source));
      end else begin
        want = expected[source].pop_front();
        if (want != result_tdata) begin
          report_error($sformatf("source %0d result %h, expected %h", source, result_tdata, want));
        end
        outstanding[source]--;
      end
      // With every source backlogged the port must visit all sources in turn.
      // The results read before the port opened and the history they fill are
      // not checked.
      if (check_rotation && backlogged && rotation_seen >= HeldMax + Sources - 1) begin
        for (int back = 0; back < Sources - 1; back++) begin
          if (recent_sources[back] == int'(source)) begin
            report_error($sformatf("source %0d sent again within %0d results", source, back + 1));
          end
        end
      end
      for (int back = Sources - 2; back > 0; back--) recent_sources[back] = recent_sources[back-1];
      recent_sources[0] = int'(source);
      rotation_seen++;
      if (deliveries == 0 || first_delivery_cycle == 0) first_delivery_cycle = cycle;
      last_delivery_cycle = cycle;
      deliveries++;
    end
  endtask

  task automatic drive_completion();
    pending_t    entry;
    int unsigned index;

    bm_complete_rb0 = '0;
    bm_complete_rb0.entry = EntryWidth'($urandom());
    bm_complete_rb0.tenant = TenantWidth'($urandom());
    bm_complete_rb0.source = SourceWidth'($urandom());
    bm_complete_rb0.rob_slot = RobSlotWidth'($urandom());
    bm_complete_rb0.result = {$urandom(), $urandom()};

    if (pending.size() != 0 && (force_complete_oldest || chance(complete_percent) != 0)) begin
      if (force_complete_oldest || chance(oldest_percent) != 0) begin
        index = 0;
      end else begin
        index = $urandom_range(pending.size() - 1, 0);
      end
      entry = pending[index];
      pending.delete(index);
      bm_complete_rb0.valid = 1'b1;
      bm_complete_rb0.source = entry.source;
      bm_complete_rb0.rob_slot = entry.slot;
      bm_complete_rb0.result = entry.data;
      force_complete_oldest = 1'b0;
      last_fill_cycle = cycle;
      completions++;
    end else if (chance(noise_percent) != 0) begin
      // A recirculating pass carries stale slot fields and must never write.
      bm_complete_rb0.valid = 1'b1;
      bm_complete_rb0.recirculate = 1'b1;
      noise_completions++;
    end
  endtask

  task automatic drive_allocation();
    int unsigned source;
    int unsigned open_count;
    int unsigned open_sources[Sources];
    pending_t    entry;

    ig_rob_alloc_ig1 = 1'b0;
    ig_rob_source_ig1 = SourceWidth'($urandom());

    open_count = 0;
    for (int candidate = 0; candidate < Sources; candidate++) begin
      if (!rob_ig_full[candidate] && (only_alloc_source < 0 || only_alloc_source == candidate)) begin
        open_sources[open_count] = candidate;
        open_count++;
      end
    end

    if (force_alloc_source >= 0) begin
      if (rob_ig_full[force_alloc_source]) return;
      source = force_alloc_source;
      force_alloc_source = -1;
    end else if (open_count != 0 && chance(alloc_percent) != 0) begin
      source = open_sources[$urandom_range(open_count-1, 0)];
    end else begin
      return;
    end

    ig_rob_alloc_ig1 = 1'b1;
    ig_rob_source_ig1 = SourceWidth'(source);
    entry.source = SourceWidth'(source);
    entry.slot = RobSlotWidth'(model_tail[source]);
    entry.data = random_result(source);
    pending.push_back(entry);
    expected[source].push_back(entry.data);
    model_tail[source] = (model_tail[source] + 1) % TbRobSlots;
    outstanding[source]++;
    allocations++;
  endtask

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (result_tvalid) report_error("result_tvalid high in reset");
      if (rob_ig_full != '0) report_error("full flag set in reset");
      if (rob_ig_tail != '0) report_error("tail not zero in reset");
      drive_idle();
    end else begin
      check_state();
      drive_result_port();
      drive_completion();
      drive_allocation();
    end
  end

  // WATCHDOG
  int unsigned watchdog;

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > WatchdogCycles) begin
      $fatal(1, "TEST FAILED tb_result_rob: watchdog after %0d cycles", watchdog);
    end
  end

  // SEQUENCES
  task automatic set_knobs(int unsigned alloc, int unsigned complete, int unsigned ready,
                           int unsigned noise, int unsigned stall, int unsigned oldest);
    alloc_percent = alloc;
    complete_percent = complete;
    ready_percent = ready;
    noise_percent = noise;
    stall_percent = stall;
    oldest_percent = oldest;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // An allocation in the first cycle after reset must take slot 0.
  task automatic release_reset();
    #0.2;
    rst_n = 1'b1;
    force_alloc_source = $urandom_range(Sources - 1, 0);
    drive_allocation();
  endtask

  task automatic apply_reset(int unsigned length);
    @(negedge clk);
    #0.2;
    rst_n = 1'b0;
    clear_model();
    resets++;
    repeat (length) @(negedge clk);
    release_reset();
  endtask

  task automatic drain(string label);
    int unsigned waited;
    set_knobs(0, 100, 100, 10, 0, 0);
    waited = 0;
    while (model_empty() == 0 && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end
    if (model_empty() == 0) begin
      report_error($sformatf("%s: %0d results not delivered", label, pending.size()));
    end
    wait_cycles(4);
  endtask

  task automatic idle_latency_test();
    for (int source = 0; source < Sources; source++) begin
      set_knobs(0, 0, 100, 0, 0, 0);
      force_alloc_source = source;
      wait_cycles(2 + $urandom_range(4, 0));
      force_complete_oldest = 1'b1;
      wait_cycles(IdleLatency + 2);
      if (last_valid_rise_cycle - last_fill_cycle != IdleLatency) begin
        report_error($sformatf(
                     "source %0d idle latency %0d cycles, expected %0d",
                     source,
                     last_valid_rise_cycle - last_fill_cycle,
                     IdleLatency
                     ));
      end
      drain("idle latency");
    end
  endtask

  task automatic throughput_test();
    int unsigned waited;
    int unsigned start_deliveries;

    // Fill every slot of every source, complete them in random order, then
    // open the port and expect one result per cycle.
    set_knobs(100, 0, 0, 0, 0, 0);
    waited = 0;
    while (rob_ig_full != '1 && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end
    if (rob_ig_full != '1) report_error("sources not full after filling");
    wait_cycles(4);
    if (pending.size() != AllSlots) begin
      report_error($sformatf("%0d slots allocated when full, expected %0d", pending.size(), AllSlots
                   ));
    end

    set_knobs(0, 100, 0, 20, 0, 0);
    waited = 0;
    while (pending.size() != 0 && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end

    start_deliveries = deliveries;
    first_delivery_cycle = 0;
    for (int back = 0; back < Sources - 1; back++) recent_sources[back] = -1;
    rotation_seen  = 0;
    check_rotation = 1'b1;
    set_knobs(0, 0, 100, 0, 0, 0);
    waited = 0;
    while (deliveries - start_deliveries < AllSlots && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end
    check_rotation = 1'b0;
    if (deliveries - start_deliveries != AllSlots) begin
      report_error($sformatf("%0d of %0d results delivered", deliveries - start_deliveries, AllSlots
                   ));
    end else if (last_delivery_cycle - first_delivery_cycle != AllSlots - 1) begin
      report_error(
          $sformatf(
          "%0d results took %0d cycles", AllSlots, last_delivery_cycle - first_delivery_cycle + 1));
    end
    drain("throughput");
  endtask

  // Profile 3 sends all keys on one source behind a slow port, so that the
  // source fills and its slots wrap while the others drain.
  task automatic random_phase(int unsigned profile, int unsigned reset_at);
    only_alloc_source = -1;
    case (profile % 5)
      0: set_knobs(50, 60, 90, 20, 0, 10);
      1: set_knobs(90, 25, 60, 20, 1, 0);
      2: set_knobs(70, 90, 100, 10, 0, 50);
      3: begin
        set_knobs(80, 70, 15, 30, 2, 5);
        only_alloc_source = int'(profile / 5) % Sources;
      end
      default: set_knobs(60, 40, 80, 20, 1, 20);
    endcase
    for (int unsigned step = 0; step < PhaseCycles; step++) begin
      if (step == reset_at) apply_reset(1 + $urandom_range(3, 0));
      @(negedge clk);
    end
    only_alloc_source = -1;
  endtask

  // MAIN
  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset gets a falling edge so that a random start state is cleared at once.
    rst_n = 1'b1;
    drive_idle();
    #0.1;
    rst_n = 1'b0;
    clear_model();
    set_knobs(0, 0, 0, 0, 0, 0);
    force_alloc_source = -1;
    only_alloc_source = -1;
    force_complete_oldest = 1'b0;
    wait_cycles(3);
    release_reset();
    drain("after reset");

    idle_latency_test();
    throughput_test();

    for (int unsigned phase = 0; phase < Phases; phase++) begin
      random_phase(phase, (phase % 3 == 1) ? $urandom_range(PhaseCycles - 1, 1) : PhaseCycles);
    end
    drain("final");

    // Nothing may appear once every result has left.
    set_knobs(0, 0, 100, 20, 0, 0);
    wait_cycles(20);

    $display("tb_result_rob: seed %0d, %0d allocations, %0d completions, %0d noise passes", seed,
             allocations, completions, noise_completions);
    $display("tb_result_rob: %0d results, %0d discarded by %0d resets, %0d stalled cycles",
             deliveries, discarded, resets, stall_cycles);
    $display("tb_result_rob: full cycles per source %0d %0d %0d %0d", full_cycles[0],
             full_cycles[1], full_cycles[2], full_cycles[3]);
    if (allocations != deliveries + discarded) begin
      report_error(
          $sformatf(
          "%0d allocations, %0d results and %0d discarded", allocations, deliveries, discarded));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_result_rob");
    end else begin
      $fatal(1, "TEST FAILED tb_result_rob: %0d errors", errors);
    end
    $finish;
  end

endmodule
