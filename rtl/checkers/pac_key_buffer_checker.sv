// Assertions on the key buffer lists and budget, checked against a shadow state per entry.
module pac_key_buffer_checker
  import pac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input pac_tenant_cfg_t [Tenants-1:0] regs_tenant_cfg,
    input logic ig_kb_push_ig1,
    input pac_stored_key_t ig_kb_key_ig1,
    input logic [Tenants-1:0] ig_kb_tenant_push_ig1,
    input logic ig_kb_headroom_ig1,
    input logic [Tenants-1:0] kb_ig_ordinary_ok,
    input logic [Sources-1:0] kb_ig_headroom_free,
    input logic [Tenants-1:0] kb_ig_headroom_ok,
    input logic [Tenants-1:0] key_xoff,
    input logic [Tenants-1:0] kb_sched_ready_nonempty,
    input logic [Tenants-1:0] kb_sched_wait_nonempty,
    input pac_pass_kind_e sched_grant_kind_sc0,
    input logic [TenantWidth-1:0] sched_grant_tenant_sc0,
    input pac_pass_t kb_ks_pass_ks0,
    input pac_complete_t bm_complete_rb0,
    input logic [Tenants-1:0] kb_regs_empty,
    input logic [BudgetWidth-1:0] kb_regs_shared_free,
    input logic [BudgetWidth-1:0] kb_regs_headroom_held,
    input logic [EntryWidth-1:0] alloc_entry_ig1,
    input logic [EntryWidth:0] fresh_q,
    input logic fresh_available,
    input logic [EntryWidth:0] free_count_q,
    input logic free_nonempty_q,
    input logic recirculate_rb0,
    input logic release_rb0,
    input logic [EntryWidth-1:0] entry_rb0,
    input logic [TenantWidth-1:0] tenant_rb0,
    input logic [SourceWidth-1:0] source_rb0,
    input logic release_headroom_rb0,
    input logic pop_sc0,
    input logic [EntryWidth-1:0] pop_entry_sc0,
    input logic [2*Tenants-1:0][EntryWidth:0] list_count_q,
    input logic [2*Tenants-1:0] list_nonempty_q,
    input logic [Tenants-1:0][EntryWidth:0] occupancy_q,
    input logic [Tenants-1:0][Sources-1:0][$clog2(HeadroomPerSource+1)-1:0] headroom_q,
    input logic [Sources-1:0][$clog2(HeadroomPerSource+1)-1:0] source_headroom_q,
    input logic [EntryWidth:0] shared_used_q,
    input logic [Tenants-1:0] convert_q,
    input logic [Tenants-1:0][SourceWidth-1:0] convert_source_q,
    input logic [TenantWidth:0] convert_shared_q,
    input logic [Entries-1:0] headroom_key_q,
    input logic next_ig1_enable,
    input logic [EntryWidth-1:0] next_ig1_address,
    input logic next_rb0_enable,
    input logic [EntryWidth-1:0] next_rb0_address,
    input logic pass_sc1,
    input logic next_sc1,
    input logic [EntryWidth-1:0] entry_sc1
);

  localparam int CountWidth = EntryWidth + 1;
  localparam int SumWidth = 16;
  localparam int HeadroomWidth = $clog2(HeadroomPerSource + 1);
  localparam int History = BudgetCutDelay + 1;
  localparam int PipeLatency = Ks0ToIx0 + Ix0ToBk0 + Bk0ToRb0;  // KS0 to RB0

  typedef logic signed [SumWidth-1:0] sum_t;

  typedef enum logic [1:0] {
    EntryFree,
    EntryWaiting,
    EntryReady,
    EntryFlight
  } entry_state_e;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Only the valid bit and the identity fields of the completion are read here.
  logic unused_complete;

  assign unused_complete = ^bm_complete_rb0;

  // SETTINGS HISTORY
  // setting_history[k] holds the settings of k cycles ago. Admission in this
  // cycle uses those of BudgetCutDelay cycles ago, xoff those of one cycle ago.
  pac_tenant_cfg_t [   History-1:0][Tenants-1:0] setting_history;
  logic                                          active_prev;
  logic            [GrantToKs0-1:0]              active_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 0; age < History; age++) begin
        for (int tenant = 0; tenant < Tenants; tenant++) begin
          setting_history[age][tenant].enable     <= 1'b0;
          setting_history[age][tenant].weight     <= DefaultWeight;
          setting_history[age][tenant].limit      <= DefaultLimit;
          setting_history[age][tenant].reserve    <= DefaultReserve;
          setting_history[age][tenant].xoff_level <= DefaultXoffLevel;
        end
      end
      active_prev    <= 1'b0;
      active_history <= '0;
    end else begin
      setting_history[0] <= regs_tenant_cfg;
      for (int age = 1; age < History; age++) begin
        setting_history[age] <= setting_history[age-1];
      end
      active_prev    <= 1'b1;
      active_history <= {active_history[GrantToKs0-2:0], 1'b1};
    end
  end

  // Index 0 of setting_history is last cycle's, so admission uses BudgetCutDelay - 1.
  pac_tenant_cfg_t [Tenants-1:0] admit_cfg;
  pac_tenant_cfg_t [Tenants-1:0] xoff_cfg;

  assign admit_cfg = setting_history[BudgetCutDelay-1];
  assign xoff_cfg  = setting_history[0];

  // SHADOW ENTRIES
  entry_state_e                   shadow_state   [Entries];
  logic         [TenantWidth-1:0] shadow_tenant  [Entries];
  logic         [SourceWidth-1:0] shadow_source  [Entries];
  logic                           shadow_headroom[Entries];  // admitted as a headroom key

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < Entries; entry++) begin
        shadow_state[entry] <= EntryFree;
      end
    end else begin
      if (ig_kb_push_ig1) begin
        shadow_state[alloc_entry_ig1]    <= EntryWaiting;
        shadow_tenant[alloc_entry_ig1]   <= ig_kb_key_ig1.key.tenant;
        shadow_source[alloc_entry_ig1]   <= ig_kb_key_ig1.source;
        shadow_headroom[alloc_entry_ig1] <= ig_kb_headroom_ig1;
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
  logic [   Tenants-1:0][CountWidth-1:0]                 shadow_waiting;
  logic [   Tenants-1:0][CountWidth-1:0]                 shadow_ready;
  logic [   Tenants-1:0][CountWidth-1:0]                 shadow_held;
  logic [   Tenants-1:0][   Sources-1:0][CountWidth-1:0] shadow_headroom_held;
  logic [CountWidth-1:0]                                 shadow_free;

  always_comb begin
    shadow_waiting       = '0;
    shadow_ready         = '0;
    shadow_held          = '0;
    shadow_headroom_held = '0;
    shadow_free          = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (shadow_state[entry] == EntryFree) begin
        shadow_free += 1'b1;
      end else begin
        shadow_held[shadow_tenant[entry]] += 1'b1;
        if (shadow_headroom[entry]) begin
          shadow_headroom_held[shadow_tenant[entry]][shadow_source[entry]] += 1'b1;
        end
      end
      if (shadow_state[entry] == EntryWaiting) begin
        shadow_waiting[shadow_tenant[entry]] += 1'b1;
      end
      if (shadow_state[entry] == EntryReady) begin
        shadow_ready[shadow_tenant[entry]] += 1'b1;
      end
    end
  end

  // REFERENCE BUDGET
  // Taken from the specification: ordinary keys, headroom keys and the settings
  // admission uses in this cycle. Conversions go first, in tenant order, and a
  // tenant at or above its reserve takes a shared entry for each.
  logic [Tenants-1:0][               CountWidth-1:0]                    ordinary_start;
  logic [Tenants-1:0][                  Sources-1:0][HeadroomWidth-1:0] headroom_start;
  logic [Tenants-1:0][HeadroomWidth+SourceWidth-1:0]                    headroom_total;
  logic [Sources-1:0][HeadroomWidth+TenantWidth-1:0]                    source_total;
  sum_t                                                                 reserve_sum_admit;
  sum_t                                                                 reserve_sum_now;
  sum_t                                                                 shared_start;
  sum_t                                                                 shared_free_admit;
  sum_t                                                                 shared_free_after;
  sum_t                                                                 shared_free_now;
  sum_t                                                                 ordinary_total;
  sum_t                                                                 convert_shared_expected;
  logic [Tenants-1:0]                                                   convert_expected;
  logic [Tenants-1:0]                                                   ordinary_expected;
  logic [Tenants-1:0]                                                   xoff_expected;

  function automatic sum_t budget_of(sum_t limit, sum_t reserve, sum_t held, sum_t shared_free);
    sum_t pooled;
    sum_t smaller;
    pooled  = (reserve > held ? reserve - held : sum_t'(0)) + shared_free;
    smaller = (limit - held) < pooled ? limit - held : pooled;
    return smaller > 0 ? smaller : sum_t'(0);
  endfunction

  always_comb begin
    headroom_total    = '0;
    source_total      = '0;
    reserve_sum_admit = '0;
    reserve_sum_now   = '0;
    shared_start      = '0;
    ordinary_total    = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      ordinary_start[tenant] = occupancy_q[tenant];
      for (int source = 0; source < Sources; source++) begin
        headroom_start[tenant][source] = headroom_q[tenant][source];
        headroom_total[tenant] += (HeadroomWidth + SourceWidth)'(headroom_start[tenant][source]);
        source_total[source] += (HeadroomWidth + TenantWidth)'(headroom_start[tenant][source]);
      end
      reserve_sum_admit += sum_t'(admit_cfg[tenant].reserve);
      reserve_sum_now += sum_t'(xoff_cfg[tenant].reserve);
      ordinary_total += sum_t'(occupancy_q[tenant]) + sum_t'(convert_q[tenant]);
      if (ordinary_start[tenant] > CountWidth'(admit_cfg[tenant].reserve)) begin
        shared_start += sum_t'(ordinary_start[tenant]) - sum_t'(admit_cfg[tenant].reserve);
      end
    end
    shared_free_admit = sum_t'(ReserveSumMax) - reserve_sum_admit - shared_start;
    shared_free_now = sum_t'(ReserveSumMax) - reserve_sum_now - shared_start;

    shared_free_after = shared_free_admit;
    convert_shared_expected = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      convert_expected[tenant] = 1'b0;
      if (headroom_total[tenant] != '0 && budget_of(
              sum_t'(admit_cfg[tenant].limit),
              sum_t'(admit_cfg[tenant].reserve),
              sum_t'(ordinary_start[tenant]),
              shared_free_after
          ) > 0) begin
        convert_expected[tenant] = 1'b1;
        if (ordinary_start[tenant] >= CountWidth'(admit_cfg[tenant].reserve)) begin
          shared_free_after -= 1;
          convert_shared_expected += 1;
        end
      end
    end

    for (int tenant = 0; tenant < Tenants; tenant++) begin
      ordinary_expected[tenant] = headroom_total[tenant] == '0 && budget_of(
        sum_t'(admit_cfg[tenant].limit),
        sum_t'(admit_cfg[tenant].reserve),
        sum_t'(ordinary_start[tenant]),
        shared_free_after
      ) > 0;
      xoff_expected[tenant] = budget_of(
        sum_t'(xoff_cfg[tenant].limit),
        sum_t'(xoff_cfg[tenant].reserve),
        sum_t'(ordinary_start[tenant]),
        shared_free_now
      ) - sum_t'(headroom_total[tenant]) <= sum_t'(xoff_cfg[tenant].xoff_level);
    end
  end

  // Settings and grants of earlier cycles for the pass output
  pac_pass_kind_e [GrantToKs0-1:0]                  kind_history;
  logic           [GrantToKs0-1:0][TenantWidth-1:0] tenant_history;

  always_ff @(posedge clk) begin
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
      && shadow_tenant[entry_rb0] == tenant_rb0 && shadow_source[entry_rb0] == source_rb0)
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

  a_push_tenant_onehot :
  assert property (ig_kb_tenant_push_ig1 == (ig_kb_push_ig1
      ? Tenants'(1) << ig_kb_key_ig1.key.tenant : Tenants'(0)))
  else $error("one-hot push %h for tenant %0d", ig_kb_tenant_push_ig1, ig_kb_key_ig1.key.tenant);

  a_headroom_kind_recorded :
  assert property (release_rb0 |-> headroom_key_q[entry_rb0] == shadow_headroom[entry_rb0])
  else $error("entry %0d released with the wrong kind", entry_rb0);

  a_headroom_kind_released :
  assert property (release_rb0 |-> release_headroom_rb0 == shadow_headroom[entry_rb0])
  else $error("entry %0d released with the headroom bit of another pass", entry_rb0);

  // COMPLETION LATENCY
  // The headroom bit of a release comes from a delay line of PipeLatency cycles, so
  // every pass at KS0 must complete exactly that much later. Passes issued before a
  // reset are not followed.
  logic [$clog2(PipeLatency+1)-1:0] settled_cycles;
  logic                             pass_ks0;

  assign pass_ks0 = kb_ks_pass_ks0.kind == PassFirst || kb_ks_pass_ks0.kind == PassNext;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_cycles <= '0;
    end else if (settled_cycles != $bits(settled_cycles)'(PipeLatency)) begin
      settled_cycles <= settled_cycles + 1'b1;
    end
  end

  a_completion_latency :
  assert property (settled_cycles == $bits(
      settled_cycles
  )'(PipeLatency) |-> bm_complete_rb0.valid == $past(
      pass_ks0, PipeLatency
  ))
  else $error("completion not %0d cycles after its pass at KS0", PipeLatency);

  a_completion_entry :
  assert property (settled_cycles == $bits(
      settled_cycles
  )'(PipeLatency) && bm_complete_rb0.valid |-> entry_rb0 == $past(
      kb_ks_pass_ks0.entry, PipeLatency
  ))
  else
    $error(
        "completion of entry %0d, but entry %0d was issued %0d cycles before",
        entry_rb0,
        $past(
            kb_ks_pass_ks0.entry, PipeLatency
        ),
        PipeLatency
    );

  // COUNTS
  logic [CountWidth-1:0] free_entries;

  assign free_entries = CountWidth'(Entries) - fresh_q + free_count_q;

  a_free_count :
  assert property (free_entries == shadow_free && free_nonempty_q == (free_count_q != '0)
      && fresh_q <= CountWidth'(Entries))
  else $error("free list holds %0d entries, shadow %0d", free_entries, shadow_free);

  a_shared_used :
  assert property (sum_t'(shared_used_q) == shared_start)
  else $error("shared usage %0d, expected %0d", shared_used_q, shared_start);

  a_convert_shared_count :
  assert property (sum_t'(convert_shared_q) == convert_shared_expected)
  else
    $error(
        "%0d conversions into shared entries, expected %0d",
        convert_shared_q,
        convert_shared_expected
    );

  // Ordinary keys fit outside the headroom entries.
  a_ordinary_fit :
  assert property (ordinary_total <= sum_t'(ReserveSumMax))
  else $error("%0d ordinary keys outside %0d entries", ordinary_total, ReserveSumMax);

  // Reserves are backed: the entries outside the headroom that no ordinary key
  // holds cover every reserve not yet used, so shared_free is not below zero.
  // Admission and conversion never break this, so a cycle can end with less than
  // zero only if it began so or if a raised reserve reached admission in it.
  // The raise rule of the register block keeps a margin for one shared entry a
  // cycle, which conversions of several tenants in one cycle can exceed.
  sum_t shared_free_earlier_view;  // this cycle's counts, last cycle's admission settings

  always_comb begin
    sum_t reserve_sum;
    sum_t shared;
    reserve_sum = '0;
    shared = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_sum += sum_t'(setting_history[BudgetCutDelay][tenant].reserve);
      if (ordinary_start[tenant] > CountWidth'(setting_history[BudgetCutDelay][tenant].reserve))
          begin
        shared += sum_t'(ordinary_start[tenant])
            - sum_t'(setting_history[BudgetCutDelay][tenant].reserve);
      end
    end
    shared_free_earlier_view = sum_t'(ReserveSumMax) - reserve_sum - shared;
  end

  a_reserve_backed :
  assert property (##1 shared_free_earlier_view >= ($past(
      shared_free_admit
  ) < 0 ? $past(
      shared_free_admit
  ) : sum_t'(0)))
  else $error("shared_free fell to %0d through admission or conversion", shared_free_earlier_view);

  a_shared_free_reported :
  assert property (active_prev |-> kb_regs_shared_free == (shared_free_now <= 0 ? '0
      : BudgetWidth'(shared_free_now)))
  else
    $error("%0d free shared entries reported, expected %0d", kb_regs_shared_free, shared_free_now);

  for (genvar source = 0; source < Sources; source++) begin : g_source
    a_headroom_per_source :
    assert property (source_total[source] == (HeadroomWidth + TenantWidth)'(source_headroom_q[source])
        && source_total[source] <= (HeadroomWidth + TenantWidth)'(HeadroomPerSource))
    else $error("source %0d holds %0d headroom keys", source, source_total[source]);

    a_headroom_free_exact :
    assert property (active_prev |-> kb_ig_headroom_free[source]
        == (source_headroom_q[source] < HeadroomWidth'(HeadroomPerSource)))
    else $error("source %0d headroom flag %b", source, kb_ig_headroom_free[source]);

    a_headroom_push_room :
    assert property (ig_kb_push_ig1 && ig_kb_headroom_ig1 && ig_kb_key_ig1.source == SourceWidth'(
        source) |-> source_headroom_q[source] < HeadroomWidth'(HeadroomPerSource))
    else $error("headroom key pushed on source %0d with its headroom taken", source);
  end

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant
    a_wait_count :
    assert property (list_count_q[tenant] == shadow_waiting[tenant]
        && list_nonempty_q[tenant] == (list_count_q[tenant] != '0))
    else $error("wait list of tenant %0d holds %0d", tenant, list_count_q[tenant]);

    a_ready_count :
    assert property (list_count_q[Tenants+tenant] == shadow_ready[tenant]
        && list_nonempty_q[Tenants+tenant] == (list_count_q[Tenants+tenant] != '0))
    else $error("ready list of tenant %0d holds %0d", tenant, list_count_q[Tenants+tenant]);

    a_held :
    assert property (sum_t'(shadow_held[tenant]) == sum_t'(occupancy_q[tenant])
        + sum_t'(headroom_total[tenant]) && kb_regs_empty[tenant] == (shadow_held[tenant] == '0))
    else
      $error(
          "tenant %0d holds %0d, counted %0d ordinary and %0d headroom",
          tenant,
          shadow_held[tenant],
          occupancy_q[tenant],
          headroom_total[tenant]
      );

    // Headroom keys are counted, not named, so the count of a source must not
    // exceed the keys of that tenant and source that came in as headroom keys.
    for (genvar source = 0; source < Sources; source++) begin : g_source
      a_headroom_named :
      assert property (CountWidth'(headroom_start[tenant][source])
          <= shadow_headroom_held[tenant][source])
      else
        $error(
            "tenant %0d source %0d counts %0d headroom keys",
            tenant,
            source,
            headroom_start[tenant][source]
        );
    end

    // ADMISSION
    logic push_here;
    logic push_ordinary;
    logic push_headroom;

    assign push_here     = ig_kb_tenant_push_ig1[tenant];
    assign push_ordinary = push_here && !ig_kb_headroom_ig1;
    assign push_headroom = push_here && ig_kb_headroom_ig1;

    a_ordinary_within_budget :
    assert property (push_ordinary |-> ordinary_expected[tenant])
    else $error("ordinary key of tenant %0d admitted without budget", tenant);

    a_headroom_per_tenant :
    assert property (headroom_total[tenant]
        <= (HeadroomWidth + SourceWidth)'(HeadroomPerTenant))
    else $error("tenant %0d holds %0d headroom keys", tenant, headroom_total[tenant]);

    a_headroom_ok_exact :
    assert property (active_prev |-> kb_ig_headroom_ok[tenant]
        == (headroom_total[tenant] < (HeadroomWidth + SourceWidth)'(HeadroomPerTenant)))
    else
      $error(
          "tenant %0d headroom flag %b with %0d headroom keys",
          tenant,
          kb_ig_headroom_ok[tenant],
          headroom_total[tenant]
      );

    a_headroom_push_tenant_room :
    assert property (push_headroom
        |-> headroom_total[tenant] < (HeadroomWidth + SourceWidth)'(HeadroomPerTenant))
    else $error("headroom key of tenant %0d pushed with its headroom keys taken", tenant);

    a_headroom_only_without_budget :
    assert property (push_headroom |-> !ordinary_expected[tenant])
    else $error("key of tenant %0d taken into headroom with budget", tenant);

    a_conversion_first :
    assert property (push_ordinary |-> headroom_total[tenant] == '0 && !convert_q[tenant])
    else $error("tenant %0d admitted an ordinary key ahead of a conversion", tenant);

    a_limit_at_admission :
    assert property (push_ordinary || convert_q[tenant]
        |-> ordinary_start[tenant] < CountWidth'(admit_cfg[tenant].limit))
    else $error("tenant %0d took an ordinary entry at its limit", tenant);

    a_ordinary_ok_exact :
    assert property (active_prev |-> kb_ig_ordinary_ok[tenant] == ordinary_expected[tenant])
    else
      $error(
          "tenant %0d ordinary flag %b, expected %b (ordinary %0d, headroom %0d, free shared %0d)",
          tenant,
          kb_ig_ordinary_ok[tenant],
          ordinary_expected[tenant],
          ordinary_start[tenant],
          headroom_total[tenant],
          shared_free_after
      );

    a_reserve_granted :
    assert property (active_prev && headroom_total[tenant] == '0 && shared_free_admit >= 0
        && ordinary_start[tenant] < CountWidth'(admit_cfg[tenant].reserve)
        && ordinary_start[tenant] < CountWidth'(admit_cfg[tenant].limit)
        |-> kb_ig_ordinary_ok[tenant])
    else $error("tenant %0d below its reserve without budget", tenant);

    // CONVERSION
    a_convert_exact :
    assert property (convert_q[tenant] == convert_expected[tenant])
    else
      $error(
          "tenant %0d conversion %b, expected %b",
          tenant,
          $sampled(
              convert_q[tenant]
          ),
          $sampled(
              convert_expected[tenant]
          )
      );

    a_convert_source_held :
    assert property (convert_q[tenant] |-> headroom_start[tenant][convert_source_q[tenant]] != '0)
    else
      $error(
          "tenant %0d converts on source %0d without a headroom key",
          tenant,
          convert_source_q[tenant]
      );

    // XOFF
    a_xoff_exact :
    assert property (active_prev |-> key_xoff[tenant] == xoff_expected[tenant])
    else $error("tenant %0d xoff %b, expected %b", tenant, key_xoff[tenant], xoff_expected[tenant]);

    // Shared usage is kept incrementally, so a reserve may change only while the
    // tenant is below both the old and the new value, in the settings the register
    // block shows and in the copy that admission uses.
    a_reserve_change_when_idle :
    assert property (regs_tenant_cfg[tenant].reserve != xoff_cfg[tenant].reserve
        |-> ordinary_start[tenant] < CountWidth'(regs_tenant_cfg[tenant].reserve)
        && ordinary_start[tenant] < CountWidth'(xoff_cfg[tenant].reserve))
    else $error("reserve of tenant %0d changed while it holds entries", tenant);

    a_reserve_change_reaches_admission :
    assert property (setting_history[BudgetCutDelay-2][tenant].reserve
        != admit_cfg[tenant].reserve
        |-> occupancy_q[tenant] <= CountWidth'(admit_cfg[tenant].reserve)
        && occupancy_q[tenant] <= CountWidth'(setting_history[BudgetCutDelay-2][tenant].reserve))
    else $error("reserve of tenant %0d reaches admission while it is used", tenant);
  end

  // PASS OUTPUT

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
  // Every entry is free, on one tenant list or in flight, and these add up to
  // the buffer.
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

  // RESET
  // Checked from the second cycle of reset, because a reset that is low from
  // time zero reaches the flops only at the first clock edge in simulation.
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> key_xoff == '0
      && kb_ig_ordinary_ok == '0 && kb_ig_headroom_free == '0 && kb_ig_headroom_ok == '0)
  else $error("xoff or admission flags high in reset");

endmodule

// The budget state sits in the budget unit, so it is connected by name.
bind pac_key_buffer pac_key_buffer_checker u_checker (
    .occupancy_q      (u_budget.occupancy_q),
    .headroom_q       (u_budget.headroom_q),
    .source_headroom_q(u_budget.source_headroom_q),
    .shared_used_q    (u_budget.shared_used_q),
    .convert_q        (u_budget.convert_q),
    .convert_source_q (u_budget.convert_source_q),
    .convert_shared_q (u_budget.convert_shared_q),
    .*
);
