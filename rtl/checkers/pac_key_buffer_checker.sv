// Assertions on the key buffer lists and budget, checked against a shadow state per entry.
module pac_key_buffer_checker
  import pac_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input pac_tenant_cfg_t [    Tenants-1:0]                  regs_tenant_cfg,
    input logic                                               ig_kb_push_ig1,
    input logic            [    Tenants-1:0]                  kb_ig_budget_ok,
    input logic            [    Tenants-1:0]                  key_xoff,
    input logic            [    Tenants-1:0]                  kb_sched_ready_nonempty,
    input logic            [    Tenants-1:0]                  kb_sched_wait_nonempty,
    input pac_pass_kind_e                                     sched_grant_kind_sc0,
    input logic            [TenantWidth-1:0]                  sched_grant_tenant_sc0,
    input pac_pass_t                                          kb_ks_pass_ks0,
    input pac_complete_t                                      bm_complete_rb0,
    input logic            [    Tenants-1:0]                  kb_regs_empty,
    input logic            [BudgetWidth-1:0]                  kb_regs_shared_free,
    input logic            [TenantWidth-1:0]                  push_tenant_ig1,
    input logic            [ EntryWidth-1:0]                  alloc_entry_ig1,
    input logic            [   EntryWidth:0]                  fresh_q,
    input logic                                               fresh_available,
    input logic            [   EntryWidth:0]                  free_count_q,
    input logic                                               free_nonempty_q,
    input logic                                               recirculate_rb0,
    input logic                                               release_rb0,
    input logic            [ EntryWidth-1:0]                  entry_rb0,
    input logic            [TenantWidth-1:0]                  tenant_rb0,
    input logic                                               pop_sc0,
    input logic            [ EntryWidth-1:0]                  pop_entry_sc0,
    input logic            [  2*Tenants-1:0][   EntryWidth:0] list_count_q,
    input logic            [  2*Tenants-1:0]                  list_nonempty_q,
    input logic            [    Tenants-1:0][   EntryWidth:0] occupancy_q,
    input logic            [   EntryWidth:0]                  shared_used_q,
    input logic            [    Tenants-1:0][BudgetWidth-1:0] limit_q,
    input logic            [    Tenants-1:0][BudgetWidth-1:0] reserve_q,
    input logic signed     [           13:0]                  pool_q,
    input logic                                               next_ig1_enable,
    input logic            [ EntryWidth-1:0]                  next_ig1_address,
    input logic                                               next_rb0_enable,
    input logic            [ EntryWidth-1:0]                  next_rb0_address,
    input logic                                               pass_sc1,
    input logic                                               next_sc1,
    input logic            [ EntryWidth-1:0]                  entry_sc1
);

  localparam int CountWidth = EntryWidth + 1;
  localparam int SumWidth = 16;

  typedef enum logic [1:0] {
    EntryFree,
    EntryWaiting,
    EntryReady,
    EntryFlight
  } entry_state_e;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Only the valid bit of the completion is read here.
  logic unused_complete;

  assign unused_complete = ^bm_complete_rb0;

  // SHADOW ENTRIES
  entry_state_e                   shadow_state [Entries];
  logic         [TenantWidth-1:0] shadow_tenant[Entries];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < Entries; entry++) begin
        shadow_state[entry] <= EntryFree;
      end
    end else begin
      if (ig_kb_push_ig1) begin
        shadow_state[alloc_entry_ig1]  <= EntryWaiting;
        shadow_tenant[alloc_entry_ig1] <= push_tenant_ig1;
      end
      if (pop_sc0) begin
        shadow_state[pop_entry_sc0] <= EntryFlight;
      end
      if (recirculate_rb0) begin
        shadow_state[entry_rb0] <= EntryReady;
      end
      if (release_rb0) begin
        shadow_state[entry_rb0] <= EntryFree;
      end
    end
  end

  // Shadow counts
  logic [   Tenants-1:0][CountWidth-1:0] shadow_waiting;
  logic [   Tenants-1:0][CountWidth-1:0] shadow_ready;
  logic [   Tenants-1:0][CountWidth-1:0] shadow_held;
  logic [CountWidth-1:0]                 shadow_free;

  always_comb begin
    shadow_waiting = '0;
    shadow_ready   = '0;
    shadow_held    = '0;
    shadow_free    = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (shadow_state[entry] == EntryFree) begin
        shadow_free += 1'b1;
      end else begin
        shadow_held[shadow_tenant[entry]] += 1'b1;
      end
      if (shadow_state[entry] == EntryWaiting) begin
        shadow_waiting[shadow_tenant[entry]] += 1'b1;
      end
      if (shadow_state[entry] == EntryReady) begin
        shadow_ready[shadow_tenant[entry]] += 1'b1;
      end
    end
  end

  // Budget terms from the registered state
  logic        [CountWidth-1:0] free_entries;
  logic        [  SumWidth-1:0] shared_expected;
  logic        [  SumWidth-1:0] reserve_outstanding;
  logic signed [          13:0] shared_used_signed;

  assign free_entries       = CountWidth'(Entries) - fresh_q + free_count_q;
  assign shared_used_signed = 14'(shared_used_q);

  always_comb begin
    shared_expected     = '0;
    reserve_outstanding = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (occupancy_q[tenant] > CountWidth'(reserve_q[tenant])) begin
        shared_expected += SumWidth'(occupancy_q[tenant]) - SumWidth'(reserve_q[tenant]);
      end else begin
        reserve_outstanding += SumWidth'(reserve_q[tenant]) - SumWidth'(occupancy_q[tenant]);
      end
    end
  end

  // Settings and grants of earlier cycles
  // The admission flag of a cycle was computed in the cycle before from the
  // settings registered then, and a pass leaves GrantToKs0 cycles after its grant.
  logic                                             active_prev;
  logic           [GrantToKs0-1:0]                  active_history;
  logic           [   Tenants-1:0][ CountWidth-1:0] limit_prev;
  logic           [   Tenants-1:0][ CountWidth-1:0] reserve_prev;
  logic signed    [          13:0]                  pool_prev;
  pac_pass_kind_e [GrantToKs0-1:0]                  kind_history;
  logic           [GrantToKs0-1:0][TenantWidth-1:0] tenant_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_prev    <= 1'b0;
      active_history <= '0;
    end else begin
      active_prev    <= 1'b1;
      active_history <= {active_history[GrantToKs0-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      limit_prev[tenant]   <= CountWidth'(limit_q[tenant]);
      reserve_prev[tenant] <= CountWidth'(reserve_q[tenant]);
    end
    pool_prev      <= pool_q;
    kind_history   <= {kind_history[GrantToKs0-2:0], sched_grant_kind_sc0};
    tenant_history <= {tenant_history[GrantToKs0-2:0], sched_grant_tenant_sc0};
  end

  // LIST OPERATIONS
  a_alloc_free_entry :
  assert property (ig_kb_push_ig1 |-> fresh_available || free_nonempty_q)
  else $error("key pushed with no free entry");

  a_alloc_unused :
  assert property (ig_kb_push_ig1 |-> shadow_state[alloc_entry_ig1] == EntryFree)
  else $error("entry %0d allocated while in use", alloc_entry_ig1);

  a_grant_first_nonempty :
  assert property (sched_grant_kind_sc0 == PassFirst
      |-> kb_sched_wait_nonempty[sched_grant_tenant_sc0])
  else $error("first pass for tenant %0d with no waiting key", sched_grant_tenant_sc0);

  a_grant_next_nonempty :
  assert property (sched_grant_kind_sc0 == PassNext
      |-> kb_sched_ready_nonempty[sched_grant_tenant_sc0])
  else $error("next pass for tenant %0d with no ready key", sched_grant_tenant_sc0);

  entry_state_e pop_state;

  assign pop_state = (sched_grant_kind_sc0 == PassFirst) ? EntryWaiting : EntryReady;

  a_pop_listed :
  assert property (pop_sc0 |-> shadow_tenant[pop_entry_sc0] == sched_grant_tenant_sc0
      && shadow_state[pop_entry_sc0] == pop_state)
  else $error("entry %0d popped from the wrong list", pop_entry_sc0);

  a_complete_in_flight :
  assert property (bm_complete_rb0.valid |-> shadow_state[entry_rb0] == EntryFlight
      && shadow_tenant[entry_rb0] == tenant_rb0)
  else $error("entry %0d completed while not in flight", entry_rb0);

  a_next_ports_apart :
  assert property (next_ig1_enable && next_rb0_enable |-> next_ig1_address != next_rb0_address)
  else $error("two next pointer writes to entry %0d", next_ig1_address);

  a_key_read_apart :
  assert property (ig_kb_push_ig1 && pass_sc1 |-> alloc_entry_ig1 != entry_sc1)
  else $error("key storage read and written at entry %0d", entry_sc1);

  a_context_read_apart :
  assert property (recirculate_rb0 && next_sc1 |-> entry_rb0 != entry_sc1)
  else $error("context storage read and written at entry %0d", entry_sc1);

  // COUNTS
  a_free_count :
  assert property (free_entries == shadow_free && free_nonempty_q == (free_count_q != '0)
      && fresh_q <= CountWidth'(Entries))
  else $error("free list holds %0d entries, shadow %0d", free_entries, shadow_free);

  a_shared_used :
  assert property (SumWidth'(shared_used_q) == shared_expected)
  else $error("shared usage %0d, expected %0d", shared_used_q, shared_expected);

  a_pool_backed :
  assert property (shared_used_signed <= pool_q)
  else $error("shared usage %0d above the pool of %0d", shared_used_q, pool_q);

  a_reserve_backed :
  assert property (SumWidth'(free_entries) >= reserve_outstanding)
  else $error("%0d free entries for %0d reserved", free_entries, reserve_outstanding);

  a_shared_free_reported :
  assert property (##1 kb_regs_shared_free == $past(
      shared_used_signed < pool_q ? BudgetWidth'(pool_q - shared_used_signed) : '0
  ))
  else $error("%0d free shared entries reported", kb_regs_shared_free);

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant
    a_wait_count :
    assert property (list_count_q[tenant] == shadow_waiting[tenant]
        && list_nonempty_q[tenant] == (list_count_q[tenant] != '0))
    else $error("wait list of tenant %0d holds %0d", tenant, list_count_q[tenant]);

    a_ready_count :
    assert property (list_count_q[Tenants+tenant] == shadow_ready[tenant]
        && list_nonempty_q[Tenants+tenant] == (list_count_q[Tenants+tenant] != '0))
    else $error("ready list of tenant %0d holds %0d", tenant, list_count_q[Tenants+tenant]);

    a_occupancy :
    assert property (occupancy_q[tenant] == shadow_held[tenant]
        && kb_regs_empty[tenant] == (occupancy_q[tenant] == '0))
    else $error("tenant %0d occupancy %0d", tenant, occupancy_q[tenant]);

    // BUDGET
    logic push_here;

    assign push_here = ig_kb_push_ig1 && push_tenant_ig1 == TenantWidth'(tenant);

    a_limit_at_admission :
    assert property (push_here |-> occupancy_q[tenant] < limit_prev[tenant])
    else $error("tenant %0d admitted at its limit", tenant);

    a_shared_at_admission :
    assert property (push_here && occupancy_q[tenant] >= reserve_prev[tenant]
        |-> shared_used_signed < pool_prev)
    else $error("tenant %0d admitted into a full shared pool", tenant);

    a_reserve_granted :
    assert property (active_prev && occupancy_q[tenant] < reserve_prev[tenant]
        && occupancy_q[tenant] < limit_prev[tenant] |-> kb_ig_budget_ok[tenant])
    else $error("tenant %0d below its reserve without budget", tenant);

    // Shared usage is kept incrementally, so a reserve may change only while the
    // tenant is below both the old and the new value.
    a_reserve_change_when_idle :
    assert property (regs_tenant_cfg[tenant].reserve != reserve_q[tenant]
        |-> occupancy_q[tenant] < CountWidth'(regs_tenant_cfg[tenant].reserve)
        && occupancy_q[tenant] < CountWidth'(reserve_q[tenant]))
    else $error("reserve of tenant %0d changed while it holds entries", tenant);
  end

  // PASS OUTPUT
  logic pass_ks0;

  assign pass_ks0 = kb_ks_pass_ks0.kind == PassFirst || kb_ks_pass_ks0.kind == PassNext;

  a_pass_follows_grant :
  assert property (active_history == '1 |-> kb_ks_pass_ks0.kind == kind_history[GrantToKs0-1])
  else $error("pass kind %0d does not follow the grant", kb_ks_pass_ks0.kind);

  a_pass_tenant :
  assert property (active_history == '1 && pass_ks0
      |-> kb_ks_pass_ks0.tenant == tenant_history[GrantToKs0-1])
  else $error("pass tenant %0d does not follow the grant", kb_ks_pass_ks0.tenant);

  a_marker_bare :
  assert property (!pass_ks0 |-> kb_ks_pass_ks0 == pac_pass_t'({kb_ks_pass_ks0.kind, ($bits(
      pac_pass_t
  ) - 2)'(0)}))
  else $error("update marker or empty slot carries fields");

  // LIST ORDER
  // Entries are stamped as they join a list, and a pass takes the entry of its
  // list with the oldest stamp.
  localparam int StampWidth = 32;

  logic [StampWidth-1:0] stamp_q;
  logic [StampWidth-1:0] shadow_stamp[Entries];
  logic                  pop_oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ig_kb_push_ig1) begin
      shadow_stamp[alloc_entry_ig1] <= stamp_q;
    end
    if (recirculate_rb0) begin
      shadow_stamp[entry_rb0] <= stamp_q;
    end
  end

  always_comb begin
    pop_oldest = 1'b1;
    for (int entry = 0; entry < Entries; entry++) begin
      if (shadow_state[entry] == pop_state && shadow_tenant[entry] == sched_grant_tenant_sc0
          && shadow_stamp[entry] < shadow_stamp[pop_entry_sc0]) begin
        pop_oldest = 1'b0;
      end
    end
  end

  a_pop_oldest :
  assert property (pop_sc0 |-> pop_oldest)
  else $error("entry %0d popped ahead of an older entry of its list", pop_entry_sc0);

  // CONSERVATION
  // Free entries, listed entries and entries in flight add up to the buffer.
  logic [SumWidth-1:0] listed_total;
  logic [SumWidth-1:0] flight_total;

  always_comb begin
    listed_total = '0;
    flight_total = '0;
    for (int list = 0; list < 2 * Tenants; list++) begin
      listed_total += SumWidth'(list_count_q[list]);
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (shadow_state[entry] == EntryFlight) begin
        flight_total += 1'b1;
      end
    end
  end

  a_conservation :
  assert property (SumWidth'(free_entries) + listed_total + flight_total == SumWidth'(Entries))
  else
    $error(
        "%0d free, %0d listed and %0d in flight entries", free_entries, listed_total, flight_total
    );

  // BUDGET EXACT
  // The admission flag equals the budget of the specification, from the counts
  // of this cycle and the settings registered in the cycle before.
  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_budget
    logic signed [13:0] limit_room;
    logic signed [13:0] pooled_room;
    logic               budget_positive;

    always_comb begin
      limit_room  = 14'(limit_prev[tenant]) - 14'(occupancy_q[tenant]);
      pooled_room = pool_prev - shared_used_signed;
      if (occupancy_q[tenant] < reserve_prev[tenant]) begin
        pooled_room += 14'(reserve_prev[tenant]) - 14'(occupancy_q[tenant]);
      end
      budget_positive = limit_room > 0 && pooled_room > 0;
    end

    a_budget_exact :
    assert property (active_prev |-> kb_ig_budget_ok[tenant] == budget_positive)
    else
      $error(
          "tenant %0d admission flag %0b, budget rooms %0d and %0d",
          tenant,
          kb_ig_budget_ok[tenant],
          limit_room,
          pooled_room
      );
  end

  // RESET
  // Checked from the second cycle of reset, because a reset that is low from
  // time zero reaches the flops only at the first clock edge in simulation.
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> key_xoff == '0 && kb_ig_budget_ok == '0)
  else $error("xoff or budget high in reset");

endmodule

bind pac_key_buffer pac_key_buffer_checker u_checker (.*);
