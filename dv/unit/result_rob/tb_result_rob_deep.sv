// Unit testbench of the result reorder buffers at 2,048 slots per source.
module tb_result_rob_deep;
  import pac_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  localparam int DeepSlots = 2048;  // ROB_SLOTS default of the specification
  localparam int DeepSlotWidth = $clog2(DeepSlots);
  localparam int AllSlots = Sources * DeepSlots;
  localparam int HeldMax = 2;  // entries of the output stage
  localparam int ReadyLag = 6;  // cycles a completed result may take to become ready
  localparam int RoundLimit = Sources - 1 + HeldMax;
  localparam int WatchdogCycles = 400000;
  localparam int ErrorLimit = 20;
  localparam int SettleCycles = 40;
  localparam int DrainLimit = 3 * AllSlots;
  localparam int PhaseCycles = 6000;
  localparam int Phases = 6;
  localparam int HoldAfterFull = 1500;
  localparam int WrapsWanted = 3;

  // CLOCK
  bit   clk = 1'b0;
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
      .ROB_SLOTS(DeepSlots)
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

  // REFERENCE MODEL
  // Every allocation gets a serial number. A source keeps its serials in
  // allocation order until the result leaves the port.
  int serial_source[int];
  int serial_slot[int];
  int serial_alloc_cycle[int];
  int serial_done_cycle[int];  // -1 until completed
  logic [ResultWidth-1:0] serial_data[int];

  int expected[Sources][$];  // allocated, not yet sent
  int pending[$];  // allocated, not yet completed
  int held_serial[Sources];  // completion withheld, -1 for none
  int next_serial = 0;

  // KNOBS
  int unsigned alloc_percent = 0;
  int unsigned complete_percent = 0;
  int unsigned ready_percent = 0;
  int unsigned noise_percent = 0;
  int unsigned stall_percent = 0;
  int unsigned oldest_percent = 0;
  int unsigned min_latency = 1;
  bit [Sources-1:0] source_enable = '1;
  bit [Sources-1:0] hold_oldest = '0;
  int favour_source = -1;
  int unsigned favour_percent = 0;
  bit log_sources = 1'b0;
  int logged_sources[$];

  // ROUND ROBIN STATE
  int ready_since[Sources];
  int others_sent[Sources];
  bit rotation_check = 1'b0;
  int rotation_seen = 0;
  int recent_sources[Sources-1];

  // STATISTICS
  int cycle = 0;
  int errors = 0;
  int allocations = 0;
  int completions = 0;
  int noise_completions = 0;
  int deliveries = 0;
  int discarded = 0;
  int resets = 0;
  int stall_cycles = 0;
  int reset_with_ready = 0;
  int alloc_count[Sources];
  int wraps[Sources];
  int last_tail[Sources];
  int full_cycles[Sources];
  int full_in_traffic[Sources];
  int stall_left = 0;
  int others_while_full = 0;
  bit traffic_phase = 1'b0;

  // HELPERS
  function automatic int unsigned chance(int unsigned percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  task automatic report_error(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) $fatal(1, "TEST FAILED tb_result_rob_deep: %0d errors", errors);
  endtask

  function automatic logic [ResultWidth-1:0] random_result(int source, int serial);
    pac_result_t result;
    result = {$urandom(), $urandom()};
    result.pad = '0;
    result.source = SourceWidth'(source);
    result.tag = TagWidth'(serial);
    return result;
  endfunction

  function automatic int outstanding(int source);
    return expected[source].size();
  endfunction

  // Leading completed results of a source, the only ones that can sit in the output stage
  function automatic int completed_head(int source);
    int count;
    count = 0;
    for (int position = 0; position < expected[source].size(); position++) begin
      if (count >= HeldMax) break;
      if (serial_done_cycle[expected[source][position]] < 0) break;
      count++;
    end
    return count;
  endfunction

  function automatic bit model_empty();
    bit empty;
    empty = pending.size() == 0;
    for (int source = 0; source < Sources; source++) begin
      if (expected[source].size() != 0) empty = 1'b0;
    end
    return empty;
  endfunction

  function automatic void forget(int serial);
    serial_source.delete(serial);
    serial_slot.delete(serial);
    serial_alloc_cycle.delete(serial);
    serial_done_cycle.delete(serial);
    serial_data.delete(serial);
  endfunction

  task automatic clear_model();
    for (int source = 0; source < Sources; source++) begin
      discarded += expected[source].size();
      for (int position = 0; position < expected[source].size(); position++) begin
        forget(expected[source][position]);
      end
      expected[source].delete();
      held_serial[source] = -1;
      ready_since[source] = 0;
      others_sent[source] = 0;
      last_tail[source]   = -1;
    end
    pending.delete();
    stall_left = 0;
    rotation_check = 1'b0;
  endtask

  task automatic drive_idle();
    ig_rob_alloc_ig1 = 1'b0;
    ig_rob_source_ig1 = '0;
    bm_complete_rb0 = '0;
    result_tready = 1'b0;
  endtask

  // FULL FLAGS
  // A slot is released when its result moves into the output stage, which
  // the testbench cannot see. The stage holds at most two results, and only
  // the completed oldest results of a source can be among them.
  task automatic check_full();
    int held;
    int staged_max;
    for (int source = 0; source < Sources; source++) begin
      held = outstanding(source);
      staged_max = completed_head(source);
      if (rob_ig_full[source] && held < DeepSlots) begin
        report_error($sformatf(
                     "source %0d full with %0d slots taken, expected room for %0d",
                     source,
                     held,
                     DeepSlots
                     ));
      end
      if (rob_ig_full[source] && held > DeepSlots + staged_max) begin
        report_error($sformatf(
                     "source %0d full late, %0d results outstanding of which at most %0d left the slots",
                     source,
                     held,
                     staged_max
                     ));
      end
      if (!rob_ig_full[source] && held - staged_max >= DeepSlots) begin
        report_error($sformatf(
                     "source %0d not full with %0d slots taken",
                     source,
                     held - staged_max
                     ));
      end
      if (rob_ig_full[source]) begin
        full_cycles[source]++;
        if (traffic_phase) full_in_traffic[source]++;
      end
    end
  endtask

  // ROUND ROBIN
  // A source whose oldest result has been complete for ReadyLag cycles waits
  // for at most one result of every other source, plus the two results that
  // may already sit in the output stage.
  task automatic track_round_robin(int sender);
    int oldest;
    for (int source = 0; source < Sources; source++) begin
      if (source == sender) begin
        others_sent[source] = 0;
        ready_since[source] = cycle + ReadyLag;
        continue;
      end
      if (expected[source].size() == 0) begin
        others_sent[source] = 0;
        continue;
      end
      oldest = expected[source][0];
      if (serial_done_cycle[oldest] < 0 || serial_done_cycle[oldest] + ReadyLag > cycle
          || ready_since[source] > cycle) begin
        others_sent[source] = 0;
        continue;
      end
      others_sent[source]++;
      if (others_sent[source] > RoundLimit) begin
        report_error($sformatf(
                     "source %0d ready since cycle %0d passed over by %0d results of other sources",
                     source,
                     serial_done_cycle[oldest] > ready_since[source] ?
                         serial_done_cycle[oldest] : ready_since[source],
                     others_sent[source]
                     ));
        others_sent[source] = 0;
      end
    end
  endtask

  // With every source backlogged the port must visit every source in turn.
  // The results staged before the port opened, and the history they fill,
  // are not checked.
  task automatic track_rotation(int sender);
    bit backlogged;
    if (!rotation_check) return;
    backlogged = 1'b1;
    for (int source = 0; source < Sources; source++) begin
      if (expected[source].size() < 2) backlogged = 1'b0;
    end
    if (backlogged && rotation_seen >= HeldMax + Sources - 1) begin
      for (int back = 0; back < Sources - 1; back++) begin
        if (recent_sources[back] == sender) begin
          report_error($sformatf(
                       "source %0d sent again within %0d results with every source backlogged",
                       sender,
                       back + 1
                       ));
        end
      end
    end
    for (int back = Sources - 2; back > 0; back--) recent_sources[back] = recent_sources[back-1];
    recent_sources[0] = sender;
    rotation_seen++;
  endtask

  // RESULT PORT
  task automatic drive_result_port();
    pac_result_t result;
    int          source;
    int          serial;

    if (stall_left != 0) begin
      stall_left--;
      result_tready = 1'b0;
    end else if (chance(stall_percent) != 0) begin
      stall_left = $urandom_range(60, 1);
      result_tready = 1'b0;
    end else begin
      result_tready = chance(ready_percent) != 0;
    end
    if (result_tvalid && !result_tready) stall_cycles++;
    if (!(result_tvalid && result_tready)) return;

    result = result_tdata;
    source = int'(result.source);
    deliveries++;
    if (log_sources) logged_sources.push_back(source);
    if (expected[source].size() == 0) begin
      report_error($sformatf("result %h on source %0d, which has none outstanding", result_tdata,
                             source));
      return;
    end
    serial = expected[source][0];
    if (serial_done_cycle[serial] < 0) begin
      report_error($sformatf(
                   "source %0d sent %h before its oldest result (tag %h) was completed",
                   source,
                   result_tdata,
                   serial_data[serial][TagWidth-1:0]
                   ));
    end else if (serial_data[serial] != result_tdata) begin
      report_error($sformatf(
                   "source %0d sent %h, expected %h (allocated at cycle %0d, slot %0d)",
                   source,
                   result_tdata,
                   serial_data[serial],
                   serial_alloc_cycle[serial],
                   serial_slot[serial]
                   ));
    end
    void'(expected[source].pop_front());
    forget(serial);
    track_round_robin(source);
    track_rotation(source);
  endtask

  // COMPLETION
  function automatic bit may_complete(int serial);
    int source;
    source = serial_source[serial];
    if (cycle - serial_alloc_cycle[serial] < int'(min_latency)) return 1'b0;
    if (hold_oldest[source] && held_serial[source] == serial) return 1'b0;
    return 1'b1;
  endfunction

  task automatic pick_held();
    for (int source = 0; source < Sources; source++) begin
      if (!hold_oldest[source]) begin
        held_serial[source] = -1;
      end else if (held_serial[source] < 0 || serial_done_cycle.exists(held_serial[source]) == 0
                   || serial_done_cycle[held_serial[source]] >= 0) begin
        held_serial[source] = -1;
        for (int position = 0; position < expected[source].size(); position++) begin
          if (serial_done_cycle[expected[source][position]] < 0) begin
            held_serial[source] = expected[source][position];
            break;
          end
        end
      end
    end
  endtask

  task automatic drive_completion(bit force_complete);
    int index;
    int serial;
    int tries;

    bm_complete_rb0 = '0;
    bm_complete_rb0.entry = EntryWidth'($urandom());
    bm_complete_rb0.tenant = TenantWidth'($urandom());
    bm_complete_rb0.generation = 1'($urandom());
    bm_complete_rb0.source = SourceWidth'($urandom());
    bm_complete_rb0.rob_slot = RobSlotWidth'($urandom());
    bm_complete_rb0.result = {$urandom(), $urandom()};
    pick_held();

    index = -1;
    if (pending.size() != 0 && (force_complete || chance(complete_percent) != 0)) begin
      for (tries = 0; tries < 4 && index < 0; tries++) begin
        if (chance(oldest_percent) != 0) begin
          index = 0;
        end else begin
          index = $urandom_range(pending.size() - 1, 0);
        end
        if (!may_complete(pending[index])) index = -1;
      end
    end

    if (index >= 0) begin
      serial = pending[index];
      pending.delete(index);
      serial_done_cycle[serial] = cycle + 1;
      bm_complete_rb0.valid = 1'b1;
      bm_complete_rb0.recirculate = 1'b0;
      bm_complete_rb0.source = SourceWidth'(serial_source[serial]);
      bm_complete_rb0.rob_slot = RobSlotWidth'(serial_slot[serial]);
      bm_complete_rb0.result = serial_data[serial];
      completions++;
    end else if (chance(noise_percent) != 0) begin
      // A pass that goes round again carries stale slot fields and must not write.
      bm_complete_rb0.valid = 1'b1;
      bm_complete_rb0.recirculate = 1'b1;
      noise_completions++;
    end
  endtask

  // ALLOCATION
  task automatic drive_allocation(int forced_source);
    int source;
    int open_count;
    int open_sources[Sources];
    int serial;
    int slot;

    ig_rob_alloc_ig1  = 1'b0;
    ig_rob_source_ig1 = SourceWidth'($urandom());

    open_count = 0;
    for (int candidate = 0; candidate < Sources; candidate++) begin
      // The model stops a source that never reports full, so the run goes on.
      if (!rob_ig_full[candidate] && source_enable[candidate]
          && outstanding(candidate) < DeepSlots + HeldMax) begin
        open_sources[open_count] = candidate;
        open_count++;
      end
    end
    if (forced_source >= 0) begin
      if (rob_ig_full[forced_source]) return;
      source = forced_source;
    end else if (open_count != 0 && chance(alloc_percent) != 0) begin
      source = open_sources[$urandom_range(open_count - 1, 0)];
      if (favour_source >= 0 && !rob_ig_full[favour_source] && chance(favour_percent) != 0) begin
        source = favour_source;
      end
    end else begin
      return;
    end

    slot = int'(rob_ig_tail[source]);
    if (slot >= DeepSlots) begin
      report_error($sformatf("source %0d offers slot %0d of %0d", source, slot, DeepSlots));
    end
    // A slot may be offered again only once its result could have left the slots.
    for (int position = 0; position < expected[source].size(); position++) begin
      if (position < HeldMax && serial_done_cycle[expected[source][position]] >= 0) continue;
      if (serial_slot[expected[source][position]] == slot) begin
        report_error($sformatf(
                     "source %0d offers slot %0d, still held by the result allocated at cycle %0d",
                     source,
                     slot,
                     serial_alloc_cycle[expected[source][position]]
                     ));
        break;
      end
    end
    if (last_tail[source] >= 0 && slot < last_tail[source]) wraps[source]++;
    last_tail[source] = slot;

    serial = next_serial++;
    serial_source[serial] = source;
    serial_slot[serial] = slot;
    serial_alloc_cycle[serial] = cycle + 1;
    serial_done_cycle[serial] = -1;
    serial_data[serial] = random_result(source, serial);
    expected[source].push_back(serial);
    pending.push_back(serial);
    ig_rob_alloc_ig1 = 1'b1;
    ig_rob_source_ig1 = SourceWidth'(source);
    alloc_count[source]++;
    allocations++;
  endtask

  // CYCLE
  // Inputs change on the falling edge, so every check below sees the state
  // after the last rising edge.
  bit driving = 1'b0;
  bit force_complete = 1'b0;
  int forced_alloc_source = -1;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "TEST FAILED tb_result_rob_deep: watchdog after %0d cycles", cycle);
    end
    if (!rst_n) begin
      if (result_tvalid) report_error("result_tvalid high in reset");
      drive_idle();
    end else if (driving) begin
      check_full();
      drive_result_port();
      drive_completion(force_complete);
      drive_allocation(forced_alloc_source);
      forced_alloc_source = -1;
    end
  end

  // HANDSHAKE ASSERTIONS
  property result_held;
    @(posedge clk) disable iff (!rst_n) result_tvalid && !result_tready |=>
        result_tvalid && $stable(result_tdata);
  endproperty

  property valid_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(result_tvalid) && !$isunknown(rob_ig_full);
  endproperty

  property data_known;
    @(posedge clk) disable iff (!rst_n) result_tvalid |-> !$isunknown(result_tdata);
  endproperty

  property allocation_has_room;
    @(posedge clk) disable iff (!rst_n) ig_rob_alloc_ig1 |-> !rob_ig_full[ig_rob_source_ig1];
  endproperty

  assert property (result_held)
  else report_error("result changed or withdrawn while stalled");
  assert property (valid_known)
  else report_error("result_tvalid or a full flag unknown");
  assert property (data_known)
  else report_error("result_tdata unknown while valid");
  assert property (allocation_has_room)
  else report_error("testbench allocated on a full source");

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

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apply_reset(int length);
    @(negedge clk);
    #0.2;
    rst_n = 1'b0;
    driving = 1'b0;
    for (int source = 0; source < Sources; source++) begin
      if (completed_head(source) != 0) reset_with_ready++;
    end
    clear_model();
    resets++;
    repeat (length) @(negedge clk);
    #0.2;
    rst_n = 1'b1;
    drive_idle();
    // The first cycle after reset must take an allocation on every source.
    if (rob_ig_full != '0) begin
      report_error($sformatf("full flags %b in the first cycle after reset", rob_ig_full));
    end
    driving = 1'b1;
  endtask

  task automatic drain(string label);
    int waited;
    set_knobs(0, 100, 100, 10, 0, 0);
    hold_oldest = '0;
    waited = 0;
    while (!model_empty() && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (!model_empty()) begin
      report_error($sformatf(
                   "%s: %0d results not completed, %0d %0d %0d %0d not sent",
                   label,
                   pending.size(),
                   expected[0].size(),
                   expected[1].size(),
                   expected[2].size(),
                   expected[3].size()
                   ));
    end
    wait_cycles(8);
  endtask

  // Fill every source with the port stalled, complete in random order, and
  // let two results into the output stage, which frees exactly two slots.
  task automatic fill_test();
    int waited;
    int extra[Sources];
    int extra_total;
    int start_deliveries;
    int start_cycle;

    set_knobs(100, 0, 0, 0, 0, 0);
    waited = 0;
    while (rob_ig_full != '1 && waited < 2 * AllSlots) begin
      @(negedge clk);
      waited++;
    end
    set_knobs(0, 0, 0, 0, 0, 0);
    wait_cycles(SettleCycles);
    for (int source = 0; source < Sources; source++) begin
      if (outstanding(source) != DeepSlots || !rob_ig_full[source]) begin
        report_error($sformatf(
                     "fill: source %0d took %0d keys with the port stalled, full %b, expected %0d",
                     source,
                     outstanding(source),
                     rob_ig_full[source],
                     DeepSlots
                     ));
      end
    end

    set_knobs(0, 100, 0, 25, 0, 0);
    waited = 0;
    while (pending.size() != 0 && waited < 2 * AllSlots) begin
      @(negedge clk);
      waited++;
    end
    set_knobs(0, 0, 0, 0, 0, 0);
    wait_cycles(SettleCycles);

    for (int source = 0; source < Sources; source++) extra[source] = alloc_count[source];
    for (int round = 0; round < 4 * HeldMax; round++) begin
      for (int source = 0; source < Sources; source++) begin
        if (!rob_ig_full[source] && outstanding(source) < DeepSlots + HeldMax) begin
          forced_alloc_source = source;
          wait_cycles(2);
        end
      end
      wait_cycles(4);
    end
    extra_total = 0;
    for (int source = 0; source < Sources; source++) begin
      extra[source] = alloc_count[source] - extra[source];
      extra_total += extra[source];
    end
    if (extra_total != HeldMax) begin
      report_error($sformatf(
                   "fill: %0d slots freed with the port stalled and all results complete, expected %0d",
                   extra_total,
                   HeldMax
                   ));
    end

    // The staged results leave first, and they are the results whose slots were freed.
    start_deliveries = deliveries;
    start_cycle = cycle;
    for (int back = 0; back < Sources - 1; back++) recent_sources[back] = -1;
    rotation_seen  = 0;
    rotation_check = 1'b1;
    logged_sources.delete();
    log_sources = 1'b1;
    set_knobs(0, 0, 100, 20, 0, 0);
    waited = 0;
    while (deliveries - start_deliveries < AllSlots && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    rotation_check = 1'b0;
    log_sources = 1'b0;
    for (int index = 0; index < HeldMax && index < logged_sources.size(); index++) begin
      if (extra[logged_sources[index]] == 0) begin
        report_error($sformatf(
                     "fill: result %0d after the stall came from source %0d, which had no slot freed",
                     index,
                     logged_sources[index]
                     ));
      end else begin
        extra[logged_sources[index]]--;
      end
    end
    if (deliveries - start_deliveries != AllSlots) begin
      report_error($sformatf(
                   "fill: %0d of %0d results sent", deliveries - start_deliveries, AllSlots));
    end
    $display("fill: %0d results in %0d cycles with the port open", deliveries - start_deliveries,
             cycle - start_cycle);
    drain("fill");
  endtask

  // Mixed traffic, with some sources' oldest result withheld so that they fill
  // up while the others flow.
  task automatic random_phase(int profile, int reset_at);
    case (profile % 6)
      0: set_knobs(60, 60, 90, 20, 0, 10);
      1: set_knobs(90, 40, 70, 20, 1, 0);
      2: set_knobs(80, 95, 100, 10, 0, 40);
      3: set_knobs(85, 70, 40, 30, 2, 5);
      4: set_knobs(95, 90, 95, 10, 0, 0);
      default: set_knobs(70, 50, 80, 20, 1, 20);
    endcase
    min_latency = (profile % 2 == 0) ? 1 : $urandom_range(40, 12);
    hold_oldest = '0;
    if (profile % 3 == 2) hold_oldest[$urandom_range(Sources - 1, 0)] = 1'b1;
    if (profile % 4 == 1) hold_oldest = Sources'($urandom());
    favour_source = -1;
    traffic_phase = 1'b1;
    for (int step = 0; step < PhaseCycles; step++) begin
      if (step == PhaseCycles / 2) hold_oldest = '0;
      if (step == reset_at) apply_reset(1 + $urandom_range(3, 0));
      @(negedge clk);
    end
    traffic_phase = 1'b0;
    hold_oldest = '0;
    min_latency = 1;
  endtask

  // One source's oldest result is withheld until the source is full. The
  // other sources must keep sending meanwhile.
  task automatic isolation_test(int held_source);
    int waited;
    set_knobs(90, 80, 90, 10, 0, 10);
    min_latency = 1;
    hold_oldest = '0;
    hold_oldest[held_source] = 1'b1;
    favour_source = held_source;
    favour_percent = 70;
    traffic_phase = 1'b1;
    waited = 0;
    while (!rob_ig_full[held_source] && waited < 4 * DeepSlots) begin
      @(negedge clk);
      waited++;
    end
    logged_sources.delete();
    log_sources = 1'b1;
    wait_cycles(HoldAfterFull);
    log_sources = 1'b0;
    foreach (logged_sources[index]) begin
      if (logged_sources[index] != held_source) others_while_full++;
    end
    if (outstanding(held_source) != DeepSlots || !rob_ig_full[held_source]) begin
      report_error($sformatf(
                   "isolation: source %0d holds %0d results behind its oldest, full %b, expected %0d",
                   held_source,
                   outstanding(held_source),
                   rob_ig_full[held_source],
                   DeepSlots
                   ));
    end
    hold_oldest = '0;
    favour_source = -1;
    traffic_phase = 1'b0;
    drain("isolation");
  endtask

  // Wrap every source several times at a high rate with the port mostly open.
  task automatic wrap_phase();
    int goal[Sources];
    bit done;
    int waited;
    for (int source = 0; source < Sources; source++) begin
      goal[source] = alloc_count[source] + WrapsWanted * DeepSlots;
    end
    set_knobs(100, 95, 95, 10, 0, 30);
    min_latency = 1;
    traffic_phase = 1'b1;
    waited = 0;
    done = 1'b0;
    while (!done && waited < 4 * WrapsWanted * AllSlots) begin
      @(negedge clk);
      waited++;
      done = 1'b1;
      for (int source = 0; source < Sources; source++) begin
        source_enable[source] = alloc_count[source] < goal[source];
        if (source_enable[source]) done = 1'b0;
      end
    end
    source_enable = '1;
    traffic_phase = 1'b0;
    drain("wrap");
  endtask

  // Reset with many completed results in the slots, then fill the same slots
  // again. No result from before the reset may come out.
  task automatic reset_refill_test();
    int waited;
    set_knobs(100, 80, 0, 10, 0, 0);
    wait_cycles(AllSlots / 2);
    apply_reset(2);
    set_knobs(100, 0, 0, 0, 0, 0);
    waited = 0;
    while (rob_ig_full != '1 && waited < 2 * AllSlots) begin
      @(negedge clk);
      waited++;
    end
    set_knobs(0, 60, 100, 20, 0, 0);
    wait_cycles(AllSlots / 2);
    drain("refill");
  endtask

  task automatic require(string name, int count, int wanted);
    $display("  %s: %0d", name, count);
    if (count < wanted) report_error($sformatf("%s reached %0d times, wanted %0d", name, count,
                                               wanted));
  endtask

  // MAIN
  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_result_rob_deep: seed %0d, %0d slots per source", seed, DeepSlots);
    if (RobSlotWidth < DeepSlotWidth) begin
      report_error($sformatf(
                   "slot fields are %0d bits wide and cannot name %0d slots", RobSlotWidth,
                   DeepSlots));
    end
    for (int source = 0; source < Sources; source++) begin
      alloc_count[source] = 0;
      wraps[source] = 0;
      full_cycles[source] = 0;
      full_in_traffic[source] = 0;
    end

    // Reset gets a falling edge so that a random start state is cleared at once.
    rst_n = 1'b1;
    drive_idle();
    #0.1;
    rst_n = 1'b0;
    clear_model();
    wait_cycles(3);
    #0.2;
    rst_n = 1'b1;
    if (rob_ig_full != '0) begin
      report_error($sformatf("full flags %b in the first cycle after reset", rob_ig_full));
    end
    driving = 1'b1;

    set_knobs(40, 50, 80, 20, 0, 0);
    wait_cycles(300);
    drain("start");

    fill_test();
    wrap_phase();
    for (int source = 0; source < Sources; source++) isolation_test(source);
    for (int phase = 0; phase < Phases; phase++) begin
      random_phase(phase, (phase % 4 == 3) ? $urandom_range(PhaseCycles - 1, 1) : PhaseCycles);
    end
    drain("random");
    reset_refill_test();

    // Nothing may come out once every result has left.
    set_knobs(0, 0, 100, 20, 0, 0);
    wait_cycles(40);
    if (result_tvalid) report_error("result_tvalid high with no result outstanding");

    $display("tb_result_rob_deep: %0d allocations, %0d completions, %0d noise passes",
             allocations, completions, noise_completions);
    $display("tb_result_rob_deep: %0d results, %0d discarded by %0d resets, %0d stalled cycles",
             deliveries, discarded, resets, stall_cycles);
    $display("tb_result_rob_deep: cases reached");
    for (int source = 0; source < Sources; source++) begin
      require($sformatf("source %0d allocations", source), alloc_count[source],
              WrapsWanted * DeepSlots);
      require($sformatf("source %0d slot index wraps", source), wraps[source], WrapsWanted);
      require($sformatf("source %0d full in mixed traffic", source), full_in_traffic[source], 1);
    end
    require("results of other sources sent while one source was full", others_while_full, 1);
    require("reset with completed results in the slots", reset_with_ready, 1);
    require("stalled cycles", stall_cycles, 1);
    if (allocations != deliveries + discarded) begin
      report_error($sformatf(
                   "%0d allocations, %0d results sent and %0d discarded",
                   allocations,
                   deliveries,
                   discarded
                   ));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_result_rob_deep");
    end else begin
      $fatal(1, "TEST FAILED tb_result_rob_deep: %0d errors", errors);
    end
    $finish;
  end

endmodule
