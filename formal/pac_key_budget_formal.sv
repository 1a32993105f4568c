// Proof harness of the admission budget against shadow counts of the held keys.
module pac_key_budget_formal
  import pac_pkg::*;
(
    input logic                   clk,
    input logic                   push_ig1,
    input logic [TenantWidth-1:0] push_tenant_ig1,
    input logic [SourceWidth-1:0] push_source_ig1,
    input logic                   push_headroom_ig1,
    input logic                   release_rb0,
    input logic [TenantWidth-1:0] tenant_rb0,
    input logic [SourceWidth-1:0] source_rb0,
    input logic                   release_headroom_rb0,
    input logic                   write_valid,
    input logic [TenantWidth-1:0] write_tenant,
    input logic [BudgetWidth-1:0] write_limit,
    input logic [BudgetWidth-1:0] write_reserve,
    input logic [BudgetWidth-1:0] write_xoff_level
);

  localparam int CountWidth = EntryWidth + 1;
  localparam int CameWidth = CountWidth + 1;  // a limit and every headroom entry
  localparam int HeadroomWidth = $clog2(HeadroomPerSource + 1);
  localparam int CutStages = BudgetCutDelay;  // settings of the last three cycles
  localparam int SumWidth = 12;  // sixteen settings of eight bits

  typedef logic [SumWidth-1:0] sum_t;

  // RESET
  // Reset is applied in the first cycle only.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // The admission flags leave reset low and are valid from the second cycle on.
  logic flags_valid = 1'b0;

  always_ff @(posedge clk) begin
    flags_valid <= rst_n;
  end

  // SETTINGS
  // The BUFFER fields are a register, as in the register block, written by a free
  // commit that is constrained below.
  pac_tenant_cfg_t [Tenants-1:0] regs_tenant_cfg;
  logic [BudgetWidth-1:0] regs_kb_reserve_sum;
  sum_t reserve_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        regs_tenant_cfg[tenant].enable     <= 1'b0;
        regs_tenant_cfg[tenant].weight     <= DefaultWeight;
        regs_tenant_cfg[tenant].limit      <= DefaultLimit;
        regs_tenant_cfg[tenant].reserve    <= DefaultReserve;
        regs_tenant_cfg[tenant].xoff_level <= DefaultXoffLevel;
      end
    end else if (write_valid) begin
      regs_tenant_cfg[write_tenant].limit      <= write_limit;
      regs_tenant_cfg[write_tenant].reserve    <= write_reserve;
      regs_tenant_cfg[write_tenant].xoff_level <= write_xoff_level;
    end
  end

  // The register block keeps the reserve sum in a register of its own, and so does
  // the harness, because a sum with one term replaced is slow for the solver.
  sum_t reserve_sum_q;

  always_comb begin
    reserve_sum = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_sum += sum_t'(regs_tenant_cfg[tenant].reserve);
    end
  end

  assign regs_kb_reserve_sum = BudgetWidth'(reserve_sum_q);

  // Settings as admission sees them, index 0 one cycle old
  logic [CutStages-1:0][Tenants-1:0][BudgetWidth-1:0] limit_past;
  logic [CutStages-1:0][Tenants-1:0][BudgetWidth-1:0] reserve_past;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_past   <= {(CutStages * Tenants) {DefaultLimit}};
      reserve_past <= {(CutStages * Tenants) {DefaultReserve}};
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        limit_past[0][tenant]   <= regs_tenant_cfg[tenant].limit;
        reserve_past[0][tenant] <= regs_tenant_cfg[tenant].reserve;
      end
      for (int stage = 1; stage < CutStages; stage++) begin
        limit_past[stage]   <= limit_past[stage-1];
        reserve_past[stage] <= reserve_past[stage-1];
      end
    end
  end

  // DESIGN
  logic [    Tenants-1:0] ig_kb_tenant_push_ig1;
  logic [    Tenants-1:0] kb_ig_ordinary_ok;
  logic [    Sources-1:0] kb_ig_headroom_free;
  logic [    Tenants-1:0] kb_ig_headroom_ok;
  logic [    Tenants-1:0] key_xoff;
  logic [    Tenants-1:0] kb_regs_empty;
  logic [BudgetWidth-1:0] kb_regs_shared_free;
  logic [BudgetWidth-1:0] kb_regs_headroom_held;

  // One push per cycle, sent once more as a one-hot tenant
  assign ig_kb_tenant_push_ig1 = push_ig1 ? Tenants'(1) << push_tenant_ig1 : '0;

  pac_key_budget u_budget (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_tenant_cfg      (regs_tenant_cfg),
      .regs_kb_reserve_sum  (regs_kb_reserve_sum),
      .push_ig1             (push_ig1),
      .push_source_ig1      (push_source_ig1),
      .push_headroom_ig1    (push_headroom_ig1),
      .ig_kb_tenant_push_ig1(ig_kb_tenant_push_ig1),
      .release_rb0          (release_rb0),
      .tenant_rb0           (tenant_rb0),
      .source_rb0           (source_rb0),
      .release_headroom_rb0 (release_headroom_rb0),
      .kb_ig_ordinary_ok    (kb_ig_ordinary_ok),
      .kb_ig_headroom_free  (kb_ig_headroom_free),
      .kb_ig_headroom_ok    (kb_ig_headroom_ok),
      .key_xoff             (key_xoff),
      .kb_regs_empty        (kb_regs_empty),
      .kb_regs_shared_free  (kb_regs_shared_free),
      .kb_regs_headroom_held(kb_regs_headroom_held)
  );

  // SHADOW COUNTS
  // Keys held by kind of admission, and the headroom and ordinary keys after the
  // conversions that the unit announces in convert_q. A released headroom key
  // leaves as an ordinary one when its tenant and source have no headroom key
  // left, since the keys of one tenant and source are alike.
  logic [Tenants-1:0][CameWidth-1:0] came_ordinary;
  logic [Tenants-1:0][Sources-1:0][CameWidth-1:0] came_headroom;
  logic [Tenants-1:0][Sources-1:0][HeadroomWidth-1:0] headroom;
  logic [Tenants-1:0][CountWidth-1:0] ordinary;

  logic [Tenants-1:0][Sources-1:0] converting;
  logic [Tenants-1:0][Sources-1:0][HeadroomWidth-1:0] headroom_after_convert;
  logic [Tenants-1:0][Sources-1:0] headroom_released;
  logic [Tenants-1:0][Sources-1:0] headroom_pushed;
  logic [Tenants-1:0][Sources-1:0][HeadroomWidth-1:0] headroom_next;
  logic [Tenants-1:0][CountWidth-1:0] ordinary_next;
  logic [Tenants-1:0] releasing;
  logic [Tenants-1:0] ordinary_pushed;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      releasing[tenant] = release_rb0 && tenant_rb0 == TenantWidth'(tenant);
      ordinary_pushed[tenant] = push_ig1 && !push_headroom_ig1
          && push_tenant_ig1 == TenantWidth'(tenant);
      for (int source = 0; source < Sources; source++) begin
        converting[tenant][source] = u_budget.convert_q[tenant]
            && u_budget.convert_source_q[tenant] == SourceWidth'(source);
        headroom_after_convert[tenant][source] = headroom[tenant][source]
            - HeadroomWidth'(converting[tenant][source]);
        headroom_released[tenant][source] = releasing[tenant] && release_headroom_rb0
            && source_rb0 == SourceWidth'(source) && headroom_after_convert[tenant][source] != '0;
        headroom_pushed[tenant][source] = push_ig1 && push_headroom_ig1
            && push_tenant_ig1 == TenantWidth'(tenant) && push_source_ig1 == SourceWidth'(source);
        headroom_next[tenant][source] = headroom_after_convert[tenant][source]
            - HeadroomWidth'(headroom_released[tenant][source])
            + HeadroomWidth'(headroom_pushed[tenant][source]);
      end
      ordinary_next[tenant] = ordinary[tenant] + CountWidth'(u_budget.convert_q[tenant])
          + CountWidth'(ordinary_pushed[tenant])
          - CountWidth'(releasing[tenant] && headroom_released[tenant] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      came_ordinary <= '0;
      came_headroom <= '0;
      headroom      <= '0;
      ordinary      <= '0;
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        came_ordinary[tenant] <= came_ordinary[tenant] + CameWidth'(ordinary_pushed[tenant])
            - CameWidth'(releasing[tenant] && !release_headroom_rb0);
        for (int source = 0; source < Sources; source++) begin
          came_headroom[tenant][source] <= came_headroom[tenant][source]
              + CameWidth'(headroom_pushed[tenant][source])
              - CameWidth'(releasing[tenant] && release_headroom_rb0
              && source_rb0 == SourceWidth'(source));
        end
      end
      headroom <= headroom_next;
      ordinary <= ordinary_next;
    end
  end

  // Sums over tenants and sources
  sum_t [Tenants-1:0] held;
  sum_t [Tenants-1:0] came;
  sum_t [Tenants-1:0] headroom_by_tenant;
  sum_t [Sources-1:0] headroom_by_source;
  sum_t keys_held;
  sum_t shared_used_seen;  // with the reserves that admission sees
  sum_t shared_used_now;
  sum_t reserve_sum_seen;

  always_comb begin
    keys_held = '0;
    shared_used_seen = '0;
    shared_used_now = '0;
    reserve_sum_seen = '0;
    headroom_by_source = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      headroom_by_tenant[tenant] = '0;
      came[tenant] = sum_t'(came_ordinary[tenant]);
      for (int source = 0; source < Sources; source++) begin
        headroom_by_tenant[tenant] += sum_t'(headroom[tenant][source]);
        headroom_by_source[source] += sum_t'(headroom[tenant][source]);
        came[tenant] += sum_t'(came_headroom[tenant][source]);
      end
      held[tenant] = sum_t'(ordinary[tenant]) + headroom_by_tenant[tenant];
      keys_held += held[tenant];
      reserve_sum_seen += sum_t'(reserve_past[1][tenant]);
      if (sum_t'(ordinary[tenant]) > sum_t'(reserve_past[1][tenant])) begin
        shared_used_seen += sum_t'(ordinary[tenant]) - sum_t'(reserve_past[1][tenant]);
      end
      if (sum_t'(ordinary[tenant]) > sum_t'(regs_tenant_cfg[tenant].reserve)) begin
        shared_used_now += sum_t'(ordinary[tenant]) - sum_t'(regs_tenant_cfg[tenant].reserve);
      end
    end
  end

  // ENVIRONMENT
  // The ingress pushes a key only as the kind that the flags of this cycle allow,
  // and the key buffer releases only a key it holds, with the tenant, source and
  // kind recorded at its admission.
  always_comb begin
    if (!rst_n) begin
      m_reset_push : assume (!push_ig1);
      m_reset_release : assume (!release_rb0);
      m_reset_write : assume (!write_valid);
    end else begin
      m_push_ordinary :
      assume (!push_ig1 || push_headroom_ig1 || kb_ig_ordinary_ok[push_tenant_ig1]);
      m_push_headroom :
      assume (!push_ig1 || !push_headroom_ig1 || (kb_ig_headroom_free[push_source_ig1]
          && kb_ig_headroom_ok[push_tenant_ig1]));
      m_release_held :
      assume (!release_rb0 || (release_headroom_rb0
          ? came_headroom[tenant_rb0][source_rb0] != '0 : came_ordinary[tenant_rb0] != '0));
    end
  end

  // Commits of the register block come at least four cycles apart, because a
  // write is started only after the response to the last one has been taken.
  localparam int CommitGap = 4;

  logic [1:0] since_commit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_commit_q <= 2'(CommitGap - 1);
    end else if (write_valid) begin
      since_commit_q <= '0;
    end else if (since_commit_q != 2'(CommitGap - 1)) begin
      since_commit_q <= since_commit_q + 1'b1;
    end
  end

  // Field rules, the reserve sum, no reserve change while the tenant holds keys,
  // and the raise rule, all as the register block checks them in its commit cycle
  sum_t reserve_sum_written;
  sum_t reserve_raise;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_sum_q <= sum_t'(Tenants * DefaultReserve);
    end else if (write_valid) begin
      reserve_sum_q <= reserve_sum_written;
    end
  end

  always_comb begin
    reserve_sum_written = reserve_sum_q - sum_t'(regs_tenant_cfg[write_tenant].reserve)
        + sum_t'(write_reserve);
    reserve_raise = write_reserve > regs_tenant_cfg[write_tenant].reserve
        ? sum_t'(write_reserve) - sum_t'(regs_tenant_cfg[write_tenant].reserve) : '0;
  end

  always_comb begin
    if (rst_n && write_valid) begin
      m_commit_gap : assume (since_commit_q == 2'(CommitGap - 1));
      m_limit_range : assume (int'(write_limit) >= LimitMin && int'(write_limit) <= LimitMax);
      m_reserve_range : assume (int'(write_reserve) >= ReserveMin && write_reserve <= write_limit);
      m_xoff_range : assume (write_xoff_level < write_limit && write_xoff_level < write_reserve);
      m_reserve_sum : assume (reserve_sum_written <= sum_t'(ReserveSumMax));
      m_reserve_busy :
      assume (write_reserve == regs_tenant_cfg[write_tenant].reserve
          || kb_regs_empty[write_tenant]);
      m_reserve_raise :
      assume (reserve_raise == '0 || reserve_raise + sum_t'(kb_regs_headroom_held)
          + sum_t'(ReserveRaiseMargin) <= sum_t'(kb_regs_shared_free));
    end
  end

  // BUDGET RULES
  // Ordinary keys rise only within the limit of three cycles ago, the headroom
  // keys of a source stay within its headroom entries, the shared entries in use
  // stay within the pool both for the reserves that admission sees and for those
  // written, a tenant with a headroom key admits no ordinary key, and a tenant
  // below its reserve always has budget for an ordinary key.
  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_rule
    always_comb begin
      if (rst_n && ordinary_next[tenant] > ordinary[tenant]) begin
        a_limit : assert (int'(ordinary_next[tenant]) <= int'(limit_past[CutStages-1][tenant]));
      end
      if (rst_n && headroom_by_tenant[tenant] != '0) begin
        a_convert_first : assert (!kb_ig_ordinary_ok[tenant]);
      end
      if (flags_valid && headroom_by_tenant[tenant] == '0
          && int'(ordinary[tenant]) < int'(reserve_past[CutStages-1][tenant])) begin
        a_reserve_budget : assert (kb_ig_ordinary_ok[tenant]);
      end
    end
  end

  // The admission rules of the last cycle, for the counts task. It assumes them
  // only for past cycles, so the proofs of the counts and of the rules do not
  // lean on each other in the same cycle.
  logic [Tenants-1:0] admission_kept;
  logic               admission_kept_q;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      admission_kept[tenant] = (ordinary_next[tenant] <= ordinary[tenant]
          || int'(ordinary_next[tenant]) <= int'(limit_past[CutStages-1][tenant]))
          && (headroom_by_tenant[tenant] == '0 || !kb_ig_ordinary_ok[tenant]);
    end
  end

  always_ff @(posedge clk) begin
    admission_kept_q <= !rst_n || admission_kept == '1;
  end

  always_comb begin
    if (rst_n) begin
      i_past_admission : assert (admission_kept_q);
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_source_rule
    always_comb begin
      if (rst_n) begin
        a_sum_headroom_source : assert (headroom_by_source[source] <= sum_t'(HeadroomPerSource));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_pool_seen : assert (shared_used_seen + reserve_sum_seen <= sum_t'(ReserveSumMax));
      a_pool_now : assert (shared_used_now + reserve_sum <= sum_t'(ReserveSumMax));
      a_pool_entries : assert (keys_held <= sum_t'(Entries));
    end
  end

  // INVARIANTS
  // The unit's counts equal the shadow counts, each kind of key is released from
  // keys of that kind, and the shared count is never below the shared entries of
  // the shadow. It can be above them only at the proof size, where a reserve
  // raised from its reset value of zero leaves the keys admitted before admission
  // sees the raise counted as shared.
  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant
    always_comb begin
      if (rst_n) begin
        i_ordinary : assert (u_budget.occupancy_q[tenant] == ordinary[tenant]);
        i_held : assert (held[tenant] == came[tenant]);
        i_came_ordinary : assert (came_ordinary[tenant] <= CameWidth'(ordinary[tenant]));
        i_ordinary_bound : assert (int'(ordinary[tenant]) <= LimitMax);
      end
      if (rst_n && u_budget.convert_q[tenant]) begin
        i_convert_headroom : assert (headroom[tenant][u_budget.convert_source_q[tenant]] != '0);
      end
    end

    for (genvar source = 0; source < Sources; source++) begin : g_source
      always_comb begin
        if (rst_n) begin
          i_headroom : assert (u_budget.headroom_q[tenant][source] == headroom[tenant][source]);
          i_came_headroom :
          assert (CameWidth'(headroom[tenant][source]) <= came_headroom[tenant][source]);
        end
      end
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_source_count
    always_comb begin
      if (rst_n) begin
        i_sum_source_headroom :
        assert (sum_t'(u_budget.source_headroom_q[source]) == headroom_by_source[source]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      i_pool_count : assert (sum_t'(u_budget.shared_used_q) >= shared_used_seen);
      i_pool_bound :
      assert (sum_t'(u_budget.shared_used_q) + sum_t'(u_budget.convert_shared_q)
          + reserve_sum_seen <= sum_t'(ReserveSumMax));
      i_pool_converts : assert (u_budget.convert_shared_q <= $countones(u_budget.convert_q));
      i_reserve_sum : assert (reserve_sum_q <= sum_t'(ReserveSumMax));
      i_pool_reserve_sum : assert (reserve_sum_q == reserve_sum);
    end
  end

  // Flags for the register block and the ingress follow the counts, and the
  // unit's copies of the settings follow the settings of one and two cycles ago.
  sum_t headroom_all;
  sum_t reserve_sum_past;
  sum_t shared_free_past;

  always_comb begin
    headroom_all = '0;
    reserve_sum_past = '0;
    for (int source = 0; source < Sources; source++) begin
      headroom_all += headroom_by_source[source];
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_sum_past += sum_t'(reserve_past[0][tenant]);
    end
    shared_free_past = sum_t'(ReserveSumMax) > reserve_sum_past + sum_t'(u_budget.shared_used_q)
        ? sum_t'(ReserveSumMax) - reserve_sum_past - sum_t'(u_budget.shared_used_q) : '0;
  end

  always_comb begin
    if (rst_n && !flags_valid) begin
      i_flags_reset :
      assert (kb_ig_headroom_free == '0 && kb_ig_headroom_ok == '0 && kb_ig_ordinary_ok == '0);
    end
    if (rst_n) begin
      i_sum_headroom_held : assert (sum_t'(kb_regs_headroom_held) == headroom_all);
      i_pool_free_flag : assert (sum_t'(kb_regs_shared_free) == shared_free_past);
      i_pool_view : assert (u_budget.pool_view == 10'(ReserveSumMax) - 10'(reserve_sum_seen));
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_source_flag
    always_comb begin
      if (flags_valid) begin
        i_sum_headroom_free :
        assert (kb_ig_headroom_free[source]
            == (headroom_by_source[source] < sum_t'(HeadroomPerSource)));
      end
    end
  end

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant_flag
    always_comb begin
      if (rst_n) begin
        a_sum_headroom_tenant : assert (headroom_by_tenant[tenant] <= sum_t'(HeadroomPerTenant));
      end
      if (flags_valid) begin
        i_sum_headroom_ok :
        assert (kb_ig_headroom_ok[tenant]
            == (headroom_by_tenant[tenant] < sum_t'(HeadroomPerTenant)));
      end
    end
  end

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_view
    logic signed [9:0] limit_room;
    logic signed [9:0] reserve_room;

    assign limit_room   = 10'(limit_past[1][tenant]) - 10'(ordinary[tenant]);
    assign reserve_room = 10'(reserve_past[1][tenant]) - 10'(ordinary[tenant]);

    always_comb begin
      if (rst_n) begin
        i_empty_flag : assert (kb_regs_empty[tenant] == (held[tenant] == '0));
        i_limit_ahead : assert (u_budget.limit_ahead[tenant] == limit_past[0][tenant]);
        i_reserve_ahead : assert (u_budget.reserve_ahead[tenant] == reserve_past[0][tenant]);
        i_reserve_view : assert (u_budget.reserve_view[tenant] == reserve_past[1][tenant]);
      end
    end

    for (genvar offset = 0; offset < 8; offset++) begin : g_offset
      always_comb begin
        if (rst_n) begin
          i_limit_table :
          assert (u_budget.limit_table_q[tenant][offset] == (limit_room > 10'(offset - 4)));
          i_reserve_table :
          assert (u_budget.reserve_table_q[tenant][offset] == (reserve_room > 10'(offset - 4)));
        end
      end
    end
  end

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_settings
    always_comb begin
      if (rst_n) begin
        i_settings :
        assert ((int'(regs_tenant_cfg[tenant].reserve) >= ReserveMin
            || regs_tenant_cfg[tenant].reserve == DefaultReserve)
            && regs_tenant_cfg[tenant].reserve <= regs_tenant_cfg[tenant].limit
            && int'(regs_tenant_cfg[tenant].limit) <= LimitMax);
      end
    end

    for (genvar stage = 0; stage < CutStages; stage++) begin : g_stage
      always_comb begin
        if (rst_n) begin
          i_past_settings : assert (int'(limit_past[stage][tenant]) <= LimitMax);
        end
      end
    end
  end

  // Sums over tenants are hard for the solver when many terms change at once, so
  // the counts task assumes the source sums for past cycles only, and the sums
  // task proves them for the current cycle from the counts.
  logic [Sources-1:0] sums_kept;
  logic [Sources-1:0] headroom_room;
  logic               sums_kept_q;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      headroom_room[source] = headroom_by_source[source] < sum_t'(HeadroomPerSource);
      sums_kept[source] = sum_t'(u_budget.source_headroom_q[source]) == headroom_by_source[source]
          && headroom_by_source[source] <= sum_t'(HeadroomPerSource);
    end
  end

  always_ff @(posedge clk) begin
    sums_kept_q <= !rst_n || (sums_kept == '1 && sum_t'(kb_regs_headroom_held) == headroom_all
        && (!flags_valid || kb_ig_headroom_free == headroom_room));
  end

  always_comb begin
    if (rst_n) begin
      i_past_sums : assert (sums_kept_q);
    end
  end

  // COVERS
  // A headroom key held on each source, each reached on its own. All four at once
  // need the pool or a limit filled first, about ten cycles, which is too deep for
  // the time the cover task may take.
  for (genvar source = 0; source < Sources; source++) begin : g_source_cover
    always_comb begin
      if (rst_n) begin
        c_headroom_source : cover (headroom_by_source[source] != '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_conversion : cover (u_budget.convert_q != '0);
      c_reserve_raise :
      cover (write_valid && write_reserve > regs_tenant_cfg[write_tenant].reserve);
      c_limit_cut :
      cover (write_valid && write_limit < regs_tenant_cfg[write_tenant].limit
          && ordinary[write_tenant] != '0);
    end
  end

endmodule
