// Unit testbench of the pass scheduler.
module tb_pass_sched;
  import pac_pkg::*;

  localparam int PipeRing = 512;
  localparam int MinDelay = 12;
  localparam int TurnSlack = Tenants - 2;
  localparam int WatchdogCycles = 400000;
  localparam int DoneSlack = 2;
  localparam int ShareTolerancePercent = 2;
  localparam int FloodFloorPercent = 95;
  localparam real PassRateFloor = 0.97;
  localparam int MaxReported = 20;
  localparam int DrainLimit = 40000;

  localparam int DemandOff = 0;
  localparam int DemandBacklog = 1;
  localparam int DemandRandom = 2;

  localparam int UpdateOff = 0;
  localparam int UpdateContinuous = 1;
  localparam int UpdateRandom = 2;

  // DUT PORTS
  logic                              clk;
  logic                              rst_n;
  pac_tenant_cfg_t [    Tenants-1:0] regs_tenant_cfg;
  logic            [   GapWidth-1:0] regs_update_gap;
  logic            [    Tenants-1:0] kb_sched_ready_nonempty;
  logic            [    Tenants-1:0] kb_sched_wait_nonempty;
  logic                              upd_sched_slot_request;
  logic                              sched_upd_slot_grant_sc0;
  logic                              upd_sched_control_valid;
  pac_control_e                      upd_sched_control_kind;
  logic            [TenantWidth-1:0] upd_sched_control_tenant;
  logic                              sched_upd_control_ready;
  pac_complete_t                     bm_complete_rb0;
  pac_pass_kind_e                    sched_grant_kind_sc0;
  logic            [TenantWidth-1:0] sched_grant_tenant_sc0;
  logic                              sched_grant_generation_sc0;
  logic            [    Tenants-1:0] sched_regs_fence_pending;
  logic            [    Tenants-1:0] sched_regs_flip_pending;
  logic            [    Tenants-1:0] sched_regs_fence_done;
  logic            [    Tenants-1:0] sched_regs_flip_done;

  pac_pass_sched u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_tenant_cfg           (regs_tenant_cfg),
      .regs_update_gap           (regs_update_gap),
      .kb_sched_ready_nonempty   (kb_sched_ready_nonempty),
      .kb_sched_wait_nonempty    (kb_sched_wait_nonempty),
      .upd_sched_slot_request    (upd_sched_slot_request),
      .sched_upd_slot_grant_sc0  (sched_upd_slot_grant_sc0),
      .upd_sched_control_valid   (upd_sched_control_valid),
      .upd_sched_control_kind    (upd_sched_control_kind),
      .upd_sched_control_tenant  (upd_sched_control_tenant),
      .sched_upd_control_ready   (sched_upd_control_ready),
      .bm_complete_rb0           (bm_complete_rb0),
      .sched_grant_kind_sc0      (sched_grant_kind_sc0),
      .sched_grant_tenant_sc0    (sched_grant_tenant_sc0),
      .sched_grant_generation_sc0(sched_grant_generation_sc0),
      .sched_regs_fence_pending  (sched_regs_fence_pending),
      .sched_regs_flip_pending   (sched_regs_flip_pending),
      .sched_regs_fence_done     (sched_regs_fence_done),
      .sched_regs_flip_done      (sched_regs_flip_done)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // RANDOM NUMBERS
  // A private generator keeps runs identical in every simulator for one seed.
  longint unsigned rng_state;

  function automatic int unsigned random_word();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return 32'(rng_state >> 16);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return random_range(0, 99) < percent;
  endfunction

  // ERRORS
  longint cycle = 0;
  int     error_count;

  function automatic void fail(string message);
    error_count++;
    if (error_count <= MaxReported) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // TRAFFIC SETTINGS
  int             demand_mode            [ Tenants];
  int             arrival_percent        [ Tenants];
  int             pass_min               [ Tenants];
  int             pass_max               [ Tenants];
  int             limit_cfg              [ Tenants];
  int             reserve_cfg            [ Tenants];
  int             update_mode;
  int             update_idle_max;
  int             control_percent;
  int             control_tenant_span;
  int             delay_extra_max;
  int             delay_long_percent;
  bit             arrivals_on;

  // KEY BUFFER MODEL
  bit             entry_busy             [ Entries];
  int             entry_tenant           [ Entries];
  int             entry_passes           [ Entries];
  int             entry_passes_done      [ Entries];
  bit             entry_generation       [ Entries];
  bit             entry_inflight         [ Entries];
  int             wait_list              [ Tenants] [      $];
  int             ready_list             [ Tenants] [      $];
  int             occupancy              [ Tenants];
  int             inflight_keys          [ Tenants];
  int             pipe_ring              [PipeRing];
  int             complete_entry;

  // UPDATE ENGINE MODEL
  int             update_idle;
  int             update_since;
  int             update_wait;
  bit             fence_open             [ Tenants];
  bit             flip_open              [ Tenants];
  bit             fence_snapshot         [ Tenants] [Entries];
  int             fence_late             [ Tenants];
  int             flip_late              [ Tenants];
  int             fences_done;
  int             flips_done;
  int             fences_immediate;

  // CORNER CASES REACHED
  int             cover_fence_with_first;
  int             cover_flip_with_first;
  int             cover_flip_immediate;
  int             cover_control_blocked;
  int             cover_update_waiting;
  int             cover_count_both;
  int             cover_resets;

  // REFERENCE SCHEDULER
  int             ref_credit             [ Tenants];
  int             ref_last;
  bit             ref_generation         [ Tenants];
  int             ref_count              [ Tenants] [      2];
  bit             ref_fence_pending      [ Tenants];
  bit             ref_flip_pending       [ Tenants];
  longint         ref_last_update;
  bit             ref_eligible           [ Tenants];
  bit             exp_slot;
  int             exp_tenant;
  bit             exp_refill;
  bit             exp_generation;
  bit             exp_ready;
  pac_pass_kind_e exp_kind;
  bit             exp_fence_done         [ Tenants];
  bit             exp_flip_done          [ Tenants];
  bit             exp_fence_accept       [ Tenants];
  bit             exp_flip_accept        [ Tenants];

  // SERVICE BOUND MONITOR
  int             bound_wait             [ Tenants];
  int             bound_slots            [ Tenants];
  bit             bound_window_ok        [ Tenants];
  bit             bound_settled;
  int             weight_seen            [ Tenants];
  int             bound_max_wait;
  int             bound_min_margin;
  int             bound_checked_windows;

  // STATISTICS
  longint         stat_cycles;
  longint         stat_passes;
  longint         stat_first;
  longint         stat_slots;
  longint         stat_refills;
  longint         stat_tenant_passes     [ Tenants];
  longint         stat_tenant_idle       [ Tenants];
  longint         total_passes;
  longint         total_slots;
  longint         total_controls;

  // NEXT INPUTS
  bit             drive_ready            [ Tenants];
  bit             drive_wait             [ Tenants];
  bit             drive_request;
  bit             drive_control_valid;
  pac_control_e   drive_control_kind;
  int             drive_control_tenant;
  pac_complete_t  drive_complete;

  function automatic int weight_of(int tenant);
    return int'(regs_tenant_cfg[tenant].weight);
  endfunction

  function automatic int weight_sum();
    int sum;
    sum = 0;
    for (int t = 0; t < Tenants; t++) begin
      sum += weight_of(t);
    end
    return sum;
  endfunction

  // RESET OF EVERY MODEL
  task automatic model_reset();
    for (int e = 0; e < Entries; e++) begin
      entry_busy[e] = 1'b0;
      entry_inflight[e] = 1'b0;
    end
    for (int t = 0; t < Tenants; t++) begin
      wait_list[t].delete();
      ready_list[t].delete();
      occupancy[t] = 0;
      inflight_keys[t] = 0;
      fence_open[t] = 1'b0;
      flip_open[t] = 1'b0;
      fence_late[t] = 0;
      flip_late[t] = 0;
      for (int e = 0; e < Entries; e++) begin
        fence_snapshot[t][e] = 1'b0;
      end
      ref_credit[t] = 0;
      ref_generation[t] = 1'b0;
      ref_count[t][0] = 0;
      ref_count[t][1] = 0;
      ref_fence_pending[t] = 1'b0;
      ref_flip_pending[t] = 1'b0;
      bound_wait[t] = 0;
      bound_slots[t] = 0;
      bound_window_ok[t] = 1'b1;
      weight_seen[t] = weight_of(t);
      drive_ready[t] = 1'b0;
      drive_wait[t] = 1'b0;
    end
    for (int slot = 0; slot < PipeRing; slot++) begin
      pipe_ring[slot] = -1;
    end
    complete_entry = -1;
    ref_last = Tenants - 1;
    ref_last_update = cycle - 1000;
    bound_settled = 1'b1;
    update_idle = 0;
    update_since = 1000;
    update_wait = 0;
    drive_request = 1'b0;
    drive_control_valid = 1'b0;
    drive_control_kind = ControlFence;
    drive_control_tenant = 0;
    drive_complete = '0;
  endtask

  // REFERENCE EVALUATION
  task automatic reference_evaluate();
    int pick;
    exp_ready = (upd_sched_control_kind == ControlFence) ?
        !ref_fence_pending[upd_sched_control_tenant] : !ref_flip_pending[upd_sched_control_tenant];
    for (int t = 0; t < Tenants; t++) begin
      exp_fence_accept[t] = upd_sched_control_valid && exp_ready &&
          upd_sched_control_kind == ControlFence && int'(upd_sched_control_tenant) == t;
      exp_flip_accept[t] = upd_sched_control_valid && exp_ready &&
          upd_sched_control_kind == ControlFlip && int'(upd_sched_control_tenant) == t;
      ref_eligible[t] = kb_sched_ready_nonempty[t] ||
          (kb_sched_wait_nonempty[t] && !ref_flip_pending[t]);
    end

    exp_slot = upd_sched_slot_request && (cycle - ref_last_update >= longint'(regs_update_gap));
    pick = -1;
    exp_refill = 1'b0;
    if (!exp_slot) begin
      for (int step = 1; step <= Tenants; step++) begin
        int t;
        t = (ref_last + step) % Tenants;
        if (pick < 0 && ref_eligible[t] && ref_credit[t] > 0) begin
          pick = t;
        end
      end
      if (pick < 0) begin
        for (int step = 1; step <= Tenants; step++) begin
          int t;
          t = (ref_last + step) % Tenants;
          if (pick < 0 && ref_eligible[t]) begin
            pick = t;
          end
        end
        exp_refill = pick >= 0;
      end
    end
    exp_tenant = pick;
    if (exp_slot) begin
      exp_kind = PassUpdate;
    end else if (pick < 0) begin
      exp_kind = PassNone;
    end else if (kb_sched_ready_nonempty[pick]) begin
      exp_kind = PassNext;
    end else begin
      exp_kind = PassFirst;
    end
    exp_generation = (pick >= 0) ? ref_generation[pick] : 1'b0;

    // A first pass in the cycle a fence or flip is taken belongs before it
    for (int t = 0; t < Tenants; t++) begin
      bit current;
      bit first_now;
      current = ref_generation[t];
      first_now = exp_kind == PassFirst && exp_tenant == t;
      exp_fence_done[t] = (ref_fence_pending[t] && ref_count[t][!current] == 0) ||
          (exp_fence_accept[t] && ref_count[t][current] == 0 && !first_now);
      exp_flip_done[t] = (ref_flip_pending[t] || (exp_flip_accept[t] && !first_now)) &&
          ref_count[t][0] == 0 && ref_count[t][1] == 0;
    end
  endtask

  task automatic reference_update();
    if (exp_refill) begin
      for (int t = 0; t < Tenants; t++) begin
        ref_credit[t] = weight_of(t);
      end
    end
    if (exp_tenant >= 0) begin
      ref_credit[exp_tenant]--;
      ref_last = exp_tenant;
    end
    if (exp_slot) begin
      ref_last_update = cycle;
    end
    if (exp_kind == PassFirst) begin
      ref_count[exp_tenant][exp_generation]++;
    end
    if (bm_complete_rb0.valid && !bm_complete_rb0.recirculate) begin
      ref_count[bm_complete_rb0.tenant][bm_complete_rb0.generation]--;
    end
    for (int t = 0; t < Tenants; t++) begin
      if (exp_fence_accept[t]) begin
        ref_generation[t] = !ref_generation[t];
      end
      ref_fence_pending[t] = (ref_fence_pending[t] || exp_fence_accept[t]) && !exp_fence_done[t];
      ref_flip_pending[t]  = (ref_flip_pending[t] || exp_flip_accept[t]) && !exp_flip_done[t];
    end
  endtask

  task automatic reference_compare();
    if (sched_grant_kind_sc0 !== exp_kind) begin
      fail($sformatf("grant kind %0d, reference %0d", sched_grant_kind_sc0, exp_kind));
    end else if ((exp_kind == PassFirst || exp_kind == PassNext) &&
                 int'(sched_grant_tenant_sc0) != exp_tenant) begin
      fail($sformatf("grant tenant %0d, reference %0d", sched_grant_tenant_sc0, exp_tenant));
    end else if (exp_kind == PassFirst && sched_grant_generation_sc0 !== exp_generation) begin
      fail($sformatf("generation %0d, reference %0d", sched_grant_generation_sc0, exp_generation));
    end
    if (sched_upd_slot_grant_sc0 !== exp_slot) begin
      fail($sformatf("update slot grant %0d, reference %0d", sched_upd_slot_grant_sc0, exp_slot));
    end
    if (sched_upd_control_ready !== exp_ready) begin
      fail($sformatf("control ready %0d, reference %0d", sched_upd_control_ready, exp_ready));
    end
    for (int t = 0; t < Tenants; t++) begin
      if (sched_regs_fence_pending[t] !== ref_fence_pending[t] ||
          sched_regs_flip_pending[t] !== ref_flip_pending[t] ||
          sched_regs_fence_done[t] !== exp_fence_done[t] ||
          sched_regs_flip_done[t] !== exp_flip_done[t]) begin
        fail($sformatf(
             "tenant %0d fence %0d/%0d flip %0d/%0d, reference %0d/%0d %0d/%0d",
             t,
             sched_regs_fence_pending[t],
             sched_regs_fence_done[t],
             sched_regs_flip_pending[t],
             sched_regs_flip_done[t],
             ref_fence_pending[t],
             exp_fence_done[t],
             ref_flip_pending[t],
             exp_flip_done[t]
             ));
      end
    end
  endtask

  // SERVICE BOUND
  // Each cycle a tenant is eligible and not granted counts toward its window.
  // The window is judged only while no weight write can have left a credit
  // above its weight.
  task automatic bound_monitor(int granted);
    bit changed;
    changed = 1'b0;
    for (int t = 0; t < Tenants; t++) begin
      if (weight_seen[t] != weight_of(t)) begin
        changed = 1'b1;
      end
      weight_seen[t] = weight_of(t);
    end
    if (changed) begin
      bound_settled = 1'b0;
    end
    for (int t = 0; t < Tenants; t++) begin
      if (ref_eligible[t] && granted != t) begin
        int bound;
        if (bound_wait[t] == 0) begin
          bound_window_ok[t] = 1'b1;
        end
        bound_window_ok[t] = bound_window_ok[t] && bound_settled;
        bound_wait[t]++;
        bound_slots[t] += int'(sched_upd_slot_grant_sc0);
        bound = weight_sum() - weight_of(t) + TurnSlack + bound_slots[t];
        if (bound_window_ok[t]) begin
          if (bound_wait[t] > bound) begin
            fail($sformatf("tenant %0d waited %0d cycles, bound %0d", t, bound_wait[t], bound));
          end
          if (bound_wait[t] > bound_max_wait) begin
            bound_max_wait = bound_wait[t];
          end
          if (bound - bound_wait[t] < bound_min_margin) begin
            bound_min_margin = bound - bound_wait[t];
          end
        end
      end else begin
        if (bound_wait[t] > 0 && bound_window_ok[t]) begin
          bound_checked_windows++;
        end
        bound_wait[t]  = 0;
        bound_slots[t] = 0;
      end
    end
    if (exp_refill) begin
      bound_settled = 1'b1;
    end
  endtask

  // BUFFER BUDGET
  function automatic int budget_of(int tenant);
    int pool;
    int shared_used;
    int room;
    int budget;
    pool = Entries;
    shared_used = 0;
    for (int t = 0; t < Tenants; t++) begin
      pool -= reserve_cfg[t];
      if (occupancy[t] > reserve_cfg[t]) begin
        shared_used += occupancy[t] - reserve_cfg[t];
      end
    end
    room = reserve_cfg[tenant] - occupancy[tenant];
    if (room < 0) begin
      room = 0;
    end
    budget = limit_cfg[tenant] - occupancy[tenant];
    if (room + pool - shared_used < budget) begin
      budget = room + pool - shared_used;
    end
    return (budget > 0) ? budget : 0;
  endfunction

  function automatic int free_entry();
    for (int e = 0; e < Entries; e++) begin
      if (!entry_busy[e]) begin
        return e;
      end
    end
    return -1;
  endfunction

  task automatic schedule_pass(int entry);
    int target;
    int delay;
    delay = MinDelay + random_range(0, delay_extra_max);
    if (chance(delay_long_percent)) begin
      delay += random_range(0, 60);
    end
    target = int'(cycle) + delay;
    while (pipe_ring[target%PipeRing] >= 0) begin
      target++;
    end
    if (target - int'(cycle) >= PipeRing - 2) begin
      fail("pipeline model overflow");
    end
    pipe_ring[target%PipeRing] = entry;
  endtask

  // ONE CYCLE OF EVERY MODEL
  task automatic model_cycle();
    pac_pass_kind_e kind;
    int             tenant;
    int             granted;
    bit             control_fire;
    int             control_tenant;

    kind = sched_grant_kind_sc0;
    tenant = int'(sched_grant_tenant_sc0);
    granted = (kind == PassFirst || kind == PassNext) ? tenant : -1;

    reference_evaluate();
    reference_compare();

    // Grant rules seen from the key buffer
    if (kind == PassNext && ready_list[tenant].size() == 0) begin
      fail($sformatf("next pass of tenant %0d without a ready key", tenant));
    end
    if (kind == PassFirst) begin
      if (wait_list[tenant].size() == 0) begin
        fail($sformatf("first pass of tenant %0d without a waiting key", tenant));
      end
      if (kb_sched_ready_nonempty[tenant]) begin
        fail($sformatf("tenant %0d got a new key ahead of its ready pass", tenant));
      end
      if (flip_open[tenant]) begin
        fail($sformatf("first pass of tenant %0d while its flip is pending", tenant));
      end
      if (sched_regs_flip_done[tenant]) begin
        fail($sformatf("first pass of tenant %0d as its flip completes", tenant));
      end
    end
    if (kind == PassNone) begin
      for (int t = 0; t < Tenants; t++) begin
        if (kb_sched_ready_nonempty[t]) begin
          fail($sformatf("idle slot while tenant %0d has a ready pass", t));
        end
      end
    end

    // Update slot spacing
    if (sched_upd_slot_grant_sc0) begin
      if (!upd_sched_slot_request) begin
        fail("update slot without a request");
      end
      if (update_since < int'(regs_update_gap)) begin
        fail($sformatf(
             "update slot %0d cycles after the previous one, gap %0d", update_since, regs_update_gap
             ));
      end
      update_since = 1;
      update_wait  = 0;
    end else begin
      update_since++;
      if (upd_sched_slot_request) begin
        update_wait++;
        if (update_wait >= int'(regs_update_gap)) begin
          fail($sformatf("update request waited %0d cycles, gap %0d", update_wait, regs_update_gap
               ));
        end
      end else begin
        update_wait = 0;
      end
    end

    bound_monitor(granted);

    // Fence and flip acceptance
    control_fire   = upd_sched_control_valid && sched_upd_control_ready;
    control_tenant = int'(upd_sched_control_tenant);
    if (upd_sched_control_valid && !sched_upd_control_ready) begin
      cover_control_blocked++;
    end
    if (upd_sched_slot_request && !sched_upd_slot_grant_sc0) begin
      cover_update_waiting++;
    end
    if (kind == PassFirst && bm_complete_rb0.valid && !bm_complete_rb0.recirculate &&
        int'(bm_complete_rb0.tenant) == tenant) begin
      cover_count_both++;
    end
    if (control_fire) begin
      total_controls++;
      if (upd_sched_control_kind == ControlFence) begin
        fence_open[control_tenant] = 1'b1;
        for (int e = 0; e < Entries; e++) begin
          fence_snapshot[control_tenant][e] = entry_busy[e] && entry_inflight[e] &&
              entry_tenant[e] == control_tenant;
        end

        // A first pass in the same cycle belongs before the fence
        if (kind == PassFirst && tenant == control_tenant && wait_list[tenant].size() > 0) begin
          fence_snapshot[control_tenant][wait_list[tenant][0]] = 1'b1;
          cover_fence_with_first++;
        end
      end else begin
        flip_open[control_tenant] = 1'b1;
        if (kind == PassFirst && tenant == control_tenant) begin
          cover_flip_with_first++;
        end
      end
    end

    // Completion of this cycle
    if (complete_entry >= 0) begin
      int e;
      e = complete_entry;
      if (entry_passes_done[e] < entry_passes[e]) begin
        ready_list[entry_tenant[e]].push_back(e);
      end else begin
        entry_busy[e] = 1'b0;
        entry_inflight[e] = 1'b0;
        occupancy[entry_tenant[e]]--;
        inflight_keys[entry_tenant[e]]--;
        fence_snapshot[entry_tenant[e]][e] = 1'b0;
      end
    end

    // Fence and flip completion
    for (int t = 0; t < Tenants; t++) begin
      bit snapshot_empty;
      snapshot_empty = 1'b1;
      for (int e = 0; e < Entries; e++) begin
        if (fence_snapshot[t][e]) begin
          snapshot_empty = 1'b0;
        end
      end
      if (sched_regs_fence_done[t]) begin
        if (!fence_open[t]) begin
          fail($sformatf("fence done for tenant %0d without a fence", t));
        end
        if (!snapshot_empty) begin
          fail($sformatf("fence of tenant %0d done before its earlier keys", t));
        end
        if (control_fire && upd_sched_control_kind == ControlFence && control_tenant == t) begin
          fences_immediate++;
        end
        fence_open[t] = 1'b0;
        fence_late[t] = 0;
        fences_done++;
      end else if (fence_open[t] && snapshot_empty) begin
        fence_late[t]++;
        if (fence_late[t] > DoneSlack) begin
          fail($sformatf("fence of tenant %0d not done %0d cycles after drain", t, fence_late[t]));
        end
      end
      if (sched_regs_flip_done[t]) begin
        if (!flip_open[t]) begin
          fail($sformatf("flip done for tenant %0d without a flip", t));
        end
        if (inflight_keys[t] != 0) begin
          fail($sformatf("flip of tenant %0d done with %0d keys in flight", t, inflight_keys[t]));
        end
        if (control_fire && upd_sched_control_kind == ControlFlip && control_tenant == t) begin
          cover_flip_immediate++;
        end
        flip_open[t] = 1'b0;
        flip_late[t] = 0;
        flips_done++;
      end else if (flip_open[t] && inflight_keys[t] == 0) begin
        flip_late[t]++;
        if (flip_late[t] > DoneSlack) begin
          fail($sformatf("flip of tenant %0d not done %0d cycles after drain", t, flip_late[t]));
        end
      end
    end

    // Grant applied to the key buffer
    if (kind == PassFirst && wait_list[tenant].size() > 0) begin
      int e;
      e = wait_list[tenant].pop_front();
      entry_inflight[e] = 1'b1;
      entry_passes_done[e] = 1;
      entry_generation[e] = sched_grant_generation_sc0;
      inflight_keys[tenant]++;
      schedule_pass(e);
    end
    if (kind == PassNext && ready_list[tenant].size() > 0) begin
      int e;
      e = ready_list[tenant].pop_front();
      entry_passes_done[e]++;
      schedule_pass(e);
    end

    // Statistics
    stat_cycles++;
    if (granted >= 0) begin
      stat_passes++;
      total_passes++;
      stat_tenant_passes[granted]++;
      if (kind == PassFirst) begin
        stat_first++;
      end
    end
    if (sched_upd_slot_grant_sc0) begin
      stat_slots++;
      total_slots++;
    end
    if (exp_refill) begin
      stat_refills++;
    end
    for (int t = 0; t < Tenants; t++) begin
      if (!ref_eligible[t]) begin
        stat_tenant_idle[t]++;
      end
    end

    reference_update();

    // Arrivals, one key per cycle at most
    // Senders top up the shortest wait list first, as they would when they hold
    // keys back on xoff, so a backlogged tenant never runs dry for lack of arrivals.
    if (arrivals_on) begin
      int candidates[$];
      int shortest;
      shortest = Entries;
      for (int t = 0; t < Tenants; t++) begin
        bit wants;
        wants = demand_mode[t] == DemandBacklog ||
            (demand_mode[t] == DemandRandom && chance(arrival_percent[t]));
        if (wants && budget_of(t) > 0) begin
          if (wait_list[t].size() < shortest) begin
            shortest = wait_list[t].size();
            candidates.delete();
          end
          if (wait_list[t].size() == shortest) begin
            candidates.push_back(t);
          end
        end
      end
      if (candidates.size() > 0) begin
        int t;
        int e;
        t = candidates[random_range(0, candidates.size()-1)];
        e = free_entry();
        if (e < 0) begin
          fail("budget allowed a key with no free entry");
        end else begin
          entry_busy[e] = 1'b1;
          entry_inflight[e] = 1'b0;
          entry_tenant[e] = t;
          entry_passes[e] = random_range(pass_min[t], pass_max[t]);
          entry_passes_done[e] = 0;
          occupancy[t]++;
          wait_list[t].push_back(e);
        end
      end
    end

    // Update engine requests
    if (sched_upd_slot_grant_sc0) begin
      drive_request = (update_mode == UpdateContinuous);
      update_idle   = random_range(0, update_idle_max);
    end else if (!upd_sched_slot_request && update_mode != UpdateOff) begin
      if (update_idle == 0) begin
        drive_request = 1'b1;
      end else begin
        update_idle--;
      end
    end

    // Fence and flip requests, held until accepted
    if (control_fire) begin
      drive_control_valid = 1'b0;
    end
    if (!drive_control_valid && control_percent > 0 && chance(control_percent)) begin
      drive_control_valid  = 1'b1;
      drive_control_kind   = chance(50) ? ControlFlip : ControlFence;
      drive_control_tenant = random_range(0, control_tenant_span - 1);
    end

    // Key buffer flags and completion for the next cycle
    for (int t = 0; t < Tenants; t++) begin
      drive_ready[t] = ready_list[t].size() > 0;
      drive_wait[t]  = wait_list[t].size() > 0;
    end
    complete_entry = pipe_ring[int'((cycle+1)%longint'(PipeRing))];
    pipe_ring[int'((cycle+1)%longint'(PipeRing))] = -1;
    drive_complete = '0;
    if (complete_entry >= 0) begin
      drive_complete.valid = 1'b1;
      drive_complete.recirculate = entry_passes_done[complete_entry] < entry_passes[complete_entry];
      drive_complete.entry = EntryWidth'(complete_entry);
      drive_complete.tenant = TenantWidth'(entry_tenant[complete_entry]);
      drive_complete.generation = entry_generation[complete_entry];
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_cycle();
    end
    for (int t = 0; t < Tenants; t++) begin
      kb_sched_ready_nonempty[t] <= drive_ready[t];
      kb_sched_wait_nonempty[t]  <= drive_wait[t];
    end
    upd_sched_slot_request <= drive_request;
    upd_sched_control_valid <= drive_control_valid;
    upd_sched_control_kind <= drive_control_kind;
    upd_sched_control_tenant <= TenantWidth'(drive_control_tenant);
    bm_complete_rb0 <= drive_complete;
    cycle <= cycle + 1;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "TEST FAILED tb_pass_sched: watchdog at cycle %0d", cycle);
    end
  end

  // PHASE HELPERS
  task automatic run_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic clear_stats();
    stat_cycles  = 0;
    stat_passes  = 0;
    stat_first   = 0;
    stat_slots   = 0;
    stat_refills = 0;
    for (int t = 0; t < Tenants; t++) begin
      stat_tenant_passes[t] = 0;
      stat_tenant_idle[t]   = 0;
    end
  endtask

  task automatic set_weights_equal(int weight);
    for (int t = 0; t < Tenants; t++) begin
      regs_tenant_cfg[t].weight = WeightWidth'(weight);
    end
  endtask

  task automatic set_traffic(int demand, int low, int high, int limit);
    for (int t = 0; t < Tenants; t++) begin
      demand_mode[t] = demand;
      arrival_percent[t] = 0;
      pass_min[t] = low;
      pass_max[t] = high;
      limit_cfg[t] = limit;
      reserve_cfg[t] = int'(DefaultReserve);
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    run_cycles(cycles);
    rst_n = 1'b1;
    cover_resets++;
  endtask

  function automatic string share_line();
    string line;
    line = "";
    for (int t = 0; t < Tenants; t++) begin
      line = {line, $sformatf(" %0.4f", real'(stat_tenant_passes[t]) / real'(stat_passes))};
    end
    return line;
  endfunction

  // Shares must match the weights when every tenant stays eligible all window.
  task automatic check_shares(string name);
    int  sum;
    real worst;
    sum   = weight_sum();
    worst = 0.0;
    for (int t = 0; t < Tenants; t++) begin
      real expected;
      real deviation;
      if (stat_tenant_idle[t] != 0) begin
        fail($sformatf("%s: tenant %0d not backlogged for %0d cycles", name, t, stat_tenant_idle[t]
             ));
      end
      expected  = real'(stat_passes) * real'(weight_of(t)) / real'(sum);
      deviation = (real'(stat_tenant_passes[t]) - expected) / expected;
      if (deviation < 0.0) begin
        deviation = -deviation;
      end
      if (deviation > worst) begin
        worst = deviation;
      end
      if (deviation * 100.0 > real'(ShareTolerancePercent)) begin
        fail($sformatf(
             "%s: tenant %0d has %0d passes, expected %0.1f",
             name,
             t,
             stat_tenant_passes[t],
             expected
             ));
      end
    end
    $display("%s: cycles %0d passes per cycle %0.4f worst share error %0.2f%%", name, stat_cycles,
             real'(stat_passes) / real'(stat_cycles), worst * 100.0);
    $display("%s: shares%s", name, share_line());
  endtask

  task automatic check_pass_rate(string name, bit count_slots);
    real rate;
    rate = real'(stat_passes + (count_slots ? stat_slots : 0)) / real'(stat_cycles);
    if (rate < PassRateFloor) begin
      fail($sformatf("%s: %0.4f slots per cycle", name, rate));
    end
  endtask

  // PHASES
  task automatic phase_equal();
    set_weights_equal(3);
    set_traffic(DemandBacklog, 1, 4, int'(DefaultLimit));
    run_cycles(1000);
    clear_stats();
    run_cycles(20000);
    check_shares("equal weights");
    check_pass_rate("equal weights", 1'b0);
  endtask

  task automatic phase_unequal();
    set_traffic(DemandBacklog, 1, 4, int'(DefaultLimit));
    for (int t = 0; t < Tenants; t++) begin
      regs_tenant_cfg[t].weight = WeightWidth'(t + 1);
    end

    // Limits follow the weights so that the buffer, not the scheduler, never
    // runs a heavy tenant dry.
    for (int t = 0; t < Tenants; t++) begin
      limit_cfg[t] = reserve_cfg[t] + (Entries / 2) * (t + 1) / weight_sum();
    end
    run_cycles(1000);
    clear_stats();
    run_cycles(20000);
    check_shares("weights 1 to 16");
    check_pass_rate("weights 1 to 16", 1'b0);
  endtask

  task automatic phase_heavy();
    set_weights_equal(1);
    regs_tenant_cfg[0].weight = 8'd255;
    set_traffic(DemandBacklog, 1, 4, 6);
    limit_cfg[0] = LimitMax;
    run_cycles(2000);
    clear_stats();
    run_cycles(40000);
    check_shares("weight 255 beside 1");
    check_pass_rate("weight 255 beside 1", 1'b0);
  endtask

  // One tenant holds the largest buffer share and sends only four-pass keys.
  task automatic phase_flood(int weight, int flooder, int other_low, int other_high);
    string name;
    real   fair;
    real   worst;
    name = $sformatf("flood weight %0d passes %0d-%0d", weight, other_low, other_high);
    set_weights_equal(weight);
    set_traffic(DemandBacklog, other_low, other_high, int'(DefaultLimit));
    pass_min[flooder]  = MaxChain;
    pass_max[flooder]  = MaxChain;
    limit_cfg[flooder] = LimitMax;
    run_cycles(2000);
    clear_stats();
    run_cycles(20000);
    fair  = 1.0 / real'(Tenants);
    worst = 1.0;
    for (int t = 0; t < Tenants; t++) begin
      real share;
      share = real'(stat_tenant_passes[t]) / real'(stat_passes);
      if (t != flooder) begin
        if (share / fair < worst) begin
          worst = share / fair;
        end
        if (share * 100.0 < fair * real'(FloodFloorPercent)) begin
          fail($sformatf("%s: tenant %0d share %0.4f", name, t, share));
        end
      end
    end
    $display("%s: passes per cycle %0.4f flooder share %0.4f lowest other %0.1f%% of fair", name,
             real'(stat_passes) / real'(stat_cycles),
             real'(stat_tenant_passes[flooder]) / real'(stat_passes), worst * 100.0);
    $display("%s: shares%s", name, share_line());
    check_pass_rate(name, 1'b0);
  endtask

  task automatic phase_updates(int gap, int cycles);
    string  name;
    longint floor_slots;
    name = $sformatf("updates at gap %0d", gap);
    set_weights_equal(2);
    set_traffic(DemandBacklog, 1, 4, int'(DefaultLimit));
    regs_update_gap = GapWidth'(gap);
    update_mode = UpdateContinuous;
    run_cycles(200);
    clear_stats();
    run_cycles(cycles);
    floor_slots = stat_cycles / longint'(gap);
    if (stat_slots < floor_slots) begin
      fail($sformatf("%s: %0d update slots in %0d cycles", name, stat_slots, stat_cycles));
    end
    $display("%s: update slots per cycle %0.4f passes per cycle %0.4f", name,
             real'(stat_slots) / real'(stat_cycles), real'(stat_passes) / real'(stat_cycles));
    check_shares(name);
    check_pass_rate(name, 1'b1);
    update_mode = UpdateOff;
    run_cycles(100);
  endtask

  task automatic randomize_settings();
    int style;
    style = random_range(0, 3);
    for (int t = 0; t < Tenants; t++) begin
      case (style)
        0: regs_tenant_cfg[t].weight = WeightWidth'(random_range(1, 4));
        1: regs_tenant_cfg[t].weight = WeightWidth'(random_range(1, 255));
        2: regs_tenant_cfg[t].weight = WeightWidth'(chance(20) ? 255 : random_range(1, 8));
        default: ;
      endcase
      case (random_range(
          0, 4
      ))
        0: demand_mode[t] = DemandOff;
        1, 2: demand_mode[t] = DemandBacklog;
        default: demand_mode[t] = DemandRandom;
      endcase
      arrival_percent[t] = random_range(1, 30);
      pass_min[t] = random_range(1, MaxChain);
      pass_max[t] = random_range(pass_min[t], MaxChain);
      limit_cfg[t] = random_range(LimitMin, LimitMax);
    end
    case (random_range(
        0, 3
    ))
      0: regs_update_gap = GapWidth'(UpdateGapMin);
      1: regs_update_gap = GapWidth'(UpdateGapMax);
      default: regs_update_gap = GapWidth'(random_range(UpdateGapMin, UpdateGapMax));
    endcase
    update_mode = random_range(UpdateOff, UpdateRandom);
    update_idle_max = chance(50) ? 4 : 200;
    control_percent = random_range(0, 10);
    control_tenant_span = chance(50) ? 3 : Tenants;
    delay_extra_max = chance(70) ? 8 : 40;
    delay_long_percent = random_range(0, 10);
  endtask

  task automatic phase_random(int chunks);
    clear_stats();
    for (int chunk = 0; chunk < chunks; chunk++) begin
      randomize_settings();
      if (chunk % 7 == 5) begin
        int split_point;
        split_point = random_range(50, 1900);
        run_cycles(split_point);
        apply_reset(random_range(1, 4));
        run_cycles(2000 - split_point);
      end else begin
        run_cycles(2000);
      end
    end
    $display("random traffic: cycles %0d passes per cycle %0.4f update slots %0d refills %0d",
             stat_cycles, real'(stat_passes) / real'(stat_cycles), stat_slots, stat_refills);
  endtask

  function automatic bit drained();
    for (int t = 0; t < Tenants; t++) begin
      if (occupancy[t] != 0 || fence_open[t] || flip_open[t] || sched_regs_fence_pending[t] ||
          sched_regs_flip_pending[t]) begin
        return 1'b0;
      end
    end
    return !upd_sched_control_valid && !upd_sched_slot_request;
  endfunction

  task automatic phase_drain();
    int waited;
    arrivals_on = 1'b0;
    update_mode = UpdateOff;
    control_percent = 0;
    waited = 0;
    while (!drained() && waited < DrainLimit) begin
      run_cycles(1);
      waited++;
    end
    if (!drained()) begin
      fail("keys, fences or flips left after the drain");
    end
    $display("drain: %0d cycles", waited);
  endtask

  // MAIN
  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(unsigned'(seed) * 32'd2654435761);
    error_count = 0;
    bound_max_wait = 0;
    bound_min_margin = 1 << 30;
    bound_checked_windows = 0;
    total_passes = 0;
    total_slots = 0;
    total_controls = 0;
    fences_done = 0;
    flips_done = 0;
    fences_immediate = 0;
    cover_fence_with_first = 0;
    cover_flip_with_first = 0;
    cover_flip_immediate = 0;
    cover_control_blocked = 0;
    cover_update_waiting = 0;
    cover_count_both = 0;
    cover_resets = 0;
    for (int t = 0; t < Tenants; t++) begin
      regs_tenant_cfg[t] = '0;
      regs_tenant_cfg[t].enable = 1'b1;
      regs_tenant_cfg[t].weight = DefaultWeight;
      regs_tenant_cfg[t].limit = DefaultLimit;
      regs_tenant_cfg[t].reserve = DefaultReserve;
      regs_tenant_cfg[t].xoff_level = DefaultXoffLevel;
    end
    regs_update_gap = DefaultUpdateGap;
    set_traffic(DemandBacklog, 1, 4, int'(DefaultLimit));
    update_mode = UpdateOff;
    update_idle_max = 4;
    control_percent = 0;
    control_tenant_span = Tenants;
    delay_extra_max = 8;
    delay_long_percent = 2;
    arrivals_on = 1'b1;
    $display("tb_pass_sched: seed %0d", seed);

    rst_n = 1'b0;
    run_cycles(4);
    rst_n = 1'b1;

    phase_equal();
    phase_unequal();
    phase_heavy();
    phase_flood(255, 5, 1, 1);
    phase_flood(1, 9, 1, 4);
    phase_updates(int'(DefaultUpdateGap), 10000);
    phase_updates(UpdateGapMin, 4000);
    phase_updates(UpdateGapMax, 4000);
    phase_random(28);
    phase_drain();

    $display("service bound: %0d windows checked, longest wait %0d, least margin %0d",
             bound_checked_windows, bound_max_wait, bound_min_margin);
    $display("totals: passes %0d update slots %0d controls %0d fences %0d (%0d at once) flips %0d",
             total_passes, total_slots, total_controls, fences_done, fences_immediate, flips_done);
    $display("corners: fence with a first pass %0d, flip with a first pass %0d, flip at once %0d",
             cover_fence_with_first, cover_flip_with_first, cover_flip_immediate);
    $display("corners: control blocked %0d, update waiting %0d, count up and down %0d, resets %0d",
             cover_control_blocked, cover_update_waiting, cover_count_both, cover_resets);
    if (fences_done == 0 || flips_done == 0 || bound_checked_windows == 0 ||
        fences_immediate == 0 || cover_fence_with_first == 0 || cover_flip_with_first == 0 ||
        cover_flip_immediate == 0 || cover_control_blocked == 0 || cover_update_waiting == 0 ||
        cover_count_both == 0 || cover_resets == 0) begin
      fail("a corner case was never reached");
    end
    if (error_count != 0) begin
      $fatal(1, "TEST FAILED tb_pass_sched: %0d errors", error_count);
    end
    $display("TEST PASSED tb_pass_sched");
    $finish;
  end

endmodule
