// Shared key buffer: entry lists, key and context storage, and the per-tenant admission budget.
module pac_key_buffer
  import pac_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  pac_tenant_cfg_t [    Tenants-1:0] regs_tenant_cfg,
    input  logic                              ig_kb_push_ig1,
    input  pac_stored_key_t                   ig_kb_key_ig1,
    output logic            [    Tenants-1:0] kb_ig_budget_ok,
    output logic            [    Tenants-1:0] key_xoff,
    output logic            [    Tenants-1:0] kb_sched_ready_nonempty,
    output logic            [    Tenants-1:0] kb_sched_wait_nonempty,
    input  pac_pass_kind_e                    sched_grant_kind_sc0,
    input  logic            [TenantWidth-1:0] sched_grant_tenant_sc0,
    input  logic                              sched_grant_generation_sc0,
    output pac_pass_t                         kb_ks_pass_ks0,
    input  pac_complete_t                     bm_complete_rb0,
    output logic            [    Tenants-1:0] kb_regs_empty,
    output logic            [BudgetWidth-1:0] kb_regs_shared_free
);

  localparam int Lists = 2 * Tenants;  // wait lists, then ready lists
  localparam int ListWidth = TenantWidth + 1;
  localparam int CountWidth = EntryWidth + 1;
  localparam int RoomWidth = 14;  // signed budget terms
  localparam int StepWidth = 2;  // change of a count in one cycle, plus one
  localparam int StoredKeyWidth = $bits(pac_stored_key_t);
  localparam int ContextWidth = $bits(pac_context_t);

  typedef logic signed [RoomWidth-1:0] room_t;

  // CONFIGURATION COPY
  // Reserves and the shared pool are sampled in the same cycle, so every budget
  // decision sees one consistent set of them.
  logic  [Tenants-1:0][BudgetWidth-1:0] limit_q;
  logic  [Tenants-1:0][BudgetWidth-1:0] reserve_q;
  logic  [Tenants-1:0][BudgetWidth-1:0] xoff_level_q;
  room_t                                pool_q;
  room_t                                reserve_sum;

  always_comb begin
    reserve_sum = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_sum += room_t'(regs_tenant_cfg[tenant].reserve);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q      <= {Tenants{DefaultLimit}};
      reserve_q    <= {Tenants{DefaultReserve}};
      xoff_level_q <= {Tenants{DefaultXoffLevel}};
      pool_q       <= room_t'(Entries - Tenants * DefaultReserve);
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        limit_q[tenant]      <= regs_tenant_cfg[tenant].limit;
        reserve_q[tenant]    <= regs_tenant_cfg[tenant].reserve;
        xoff_level_q[tenant] <= regs_tenant_cfg[tenant].xoff_level;
      end
      pool_q <= room_t'(Entries) - reserve_sum;
    end
  end

  // EVENTS
  logic                   push_ig1;
  logic [TenantWidth-1:0] push_tenant_ig1;
  logic                   recirculate_rb0;
  logic                   release_rb0;
  logic [ EntryWidth-1:0] entry_rb0;
  logic [TenantWidth-1:0] tenant_rb0;
  logic                   pop_sc0;
  logic [  ListWidth-1:0] pop_list_sc0;

  assign push_ig1        = ig_kb_push_ig1;
  assign push_tenant_ig1 = ig_kb_key_ig1.key.tenant;
  assign recirculate_rb0 = bm_complete_rb0.valid && bm_complete_rb0.recirculate;
  assign release_rb0     = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign entry_rb0       = bm_complete_rb0.entry;
  assign tenant_rb0      = bm_complete_rb0.tenant;
  assign pop_sc0         = sched_grant_kind_sc0 == PassFirst || sched_grant_kind_sc0 == PassNext;
  assign pop_list_sc0    = {sched_grant_kind_sc0 == PassNext, sched_grant_tenant_sc0};

  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{bm_complete_rb0.generation, bm_complete_rb0.source,
                      bm_complete_rb0.rob_slot, bm_complete_rb0.result};
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      unused_inputs ^= ^{regs_tenant_cfg[tenant].enable, regs_tenant_cfg[tenant].weight};
    end
  end

  // NEXT POINTERS
  // Entries on one list are chained through next_q. A pointer is read only after
  // the entry behind it has been appended, so the array needs no reset.
  logic [EntryWidth-1:0] next_q           [Entries];
  logic                  next_ig1_enable;
  logic [EntryWidth-1:0] next_ig1_address;
  logic [EntryWidth-1:0] next_ig1_data;
  logic                  next_rb0_enable;
  logic [EntryWidth-1:0] next_rb0_address;
  logic [EntryWidth-1:0] next_rb0_data;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (next_ig1_enable && next_ig1_address == EntryWidth'(entry)) begin
        next_q[entry] <= next_ig1_data;
      end else if (next_rb0_enable && next_rb0_address == EntryWidth'(entry)) begin
        next_q[entry] <= next_rb0_data;
      end
    end
  end

  // ALLOCATION
  // Entries are handed out in order after reset, then from the free list.
  logic [CountWidth-1:0] fresh_q;
  logic                  fresh_available;
  logic [EntryWidth-1:0] alloc_entry_ig1;
  logic                  free_pop_ig1;

  logic [EntryWidth-1:0] free_head_q;
  logic [EntryWidth-1:0] free_tail_q;
  logic [CountWidth-1:0] free_count_q;
  logic                  free_nonempty_q;
  logic                  free_single;

  assign fresh_available = fresh_q < CountWidth'(Entries);
  assign alloc_entry_ig1 = fresh_available ? fresh_q[EntryWidth-1:0] : free_head_q;
  assign free_pop_ig1    = push_ig1 && !fresh_available;
  assign free_single     = free_count_q == CountWidth'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (push_ig1 && fresh_available) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // FREE LIST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head_q     <= '0;
      free_tail_q     <= '0;
      free_count_q    <= '0;
      free_nonempty_q <= 1'b0;
    end else begin
      if (free_pop_ig1) begin
        free_head_q <= free_single ? entry_rb0 : next_q[free_head_q];
      end else if (release_rb0 && !free_nonempty_q) begin
        free_head_q <= entry_rb0;
      end
      if (release_rb0) begin
        free_tail_q <= entry_rb0;
      end
      free_count_q    <= free_count_q + CountWidth'(release_rb0) - CountWidth'(free_pop_ig1);
      free_nonempty_q <= release_rb0 || (free_nonempty_q && !(free_pop_ig1 && free_single));
    end
  end

  // TENANT LISTS
  // A pop takes the registered second entry as the new head and fetches the entry
  // behind it in the next cycle through the refill read. This keeps the pointer
  // chase out of the path from the late scheduler grant.
  logic [     Lists-1:0][EntryWidth-1:0] list_head_q;
  logic [     Lists-1:0][EntryWidth-1:0] list_second_q;
  logic [     Lists-1:0][EntryWidth-1:0] list_tail_q;
  logic [     Lists-1:0][CountWidth-1:0] list_count_q;
  logic [     Lists-1:0]                 list_nonempty_q;

  logic                                  refill_valid_q;
  logic [ ListWidth-1:0]                 refill_list_q;
  logic [EntryWidth-1:0]                 refill_address_q;
  logic [EntryWidth-1:0]                 refill_entry;

  logic [     Lists-1:0]                 list_append;
  logic [     Lists-1:0][EntryWidth-1:0] list_append_entry;
  logic [     Lists-1:0]                 list_pop;
  logic [     Lists-1:0]                 list_single;
  logic [     Lists-1:0]                 list_several;  // two entries or more
  logic [     Lists-1:0]                 list_refill;
  logic [     Lists-1:0][EntryWidth-1:0] list_second;
  (* keep *)logic [     Lists-1:0][CountWidth-1:0] list_count_less;  // one below the count
  (* keep *)logic [     Lists-1:0][CountWidth-1:0] list_count_held;  // after the append alone
  (* keep *)logic [     Lists-1:0][CountWidth-1:0] list_count_popped;

  assign refill_entry = next_q[refill_address_q];

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      list_append[tenant]               = push_ig1 && push_tenant_ig1 == TenantWidth'(tenant);
      list_append_entry[tenant]         = alloc_entry_ig1;
      list_append[Tenants+tenant]       = recirculate_rb0 && tenant_rb0 == TenantWidth'(tenant);
      list_append_entry[Tenants+tenant] = entry_rb0;
    end
    for (int list = 0; list < Lists; list++) begin
      list_pop[list]    = pop_sc0 && pop_list_sc0 == ListWidth'(list);
      list_single[list] = list_count_q[list] == CountWidth'(1);
      list_several[list] = list_count_q[list] > CountWidth'(1);
      list_refill[list] = refill_valid_q && refill_list_q == ListWidth'(list);
      list_second[list] = list_refill[list] ? refill_entry : list_second_q[list];
      // Both outcomes of a pop are kept as whole sums, so the late pop selects between
      // them rather than entering the carry chain. The append, late from the ingress,
      // is only a carry in.
      list_count_less[list] = list_count_q[list] - 1'b1;
      list_count_held[list] = list_count_q[list] + CountWidth'(list_append[list]);
      list_count_popped[list] = list_count_less[list] + CountWidth'(list_append[list]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_head_q     <= '0;
      list_second_q   <= '0;
      list_tail_q     <= '0;
      list_count_q    <= '0;
      list_nonempty_q <= '0;
    end else begin
      for (int list = 0; list < Lists; list++) begin
        // Only a pop writes the head of a list with several entries, so the data select
        // comes from the count and the grant only enables the write.
        if (list_pop[list] || (list_append[list] && !list_nonempty_q[list])) begin
          list_head_q[list] <= list_several[list] ? list_second[list] : list_append_entry[list];
        end

        // The second entry is written even in a pop cycle, where the refill of the
        // next cycle replaces it before it is read, so the grant does not reach it.
        if (list_append[list] && list_single[list]) begin
          list_second_q[list] <= list_append_entry[list];
        end else if (list_refill[list]) begin
          list_second_q[list] <= refill_entry;
        end

        if (list_append[list]) begin
          list_tail_q[list] <= list_append_entry[list];
        end

        list_count_q[list] <= list_pop[list] ? list_count_popped[list] : list_count_held[list];
        list_nonempty_q[list] <= list_append[list]
            || (list_nonempty_q[list] && !(list_pop[list] && list_single[list]));
      end
    end
  end

  // Popped entry and refill of the popped list
  logic [EntryWidth-1:0] pop_entry_sc0;

  assign pop_entry_sc0 = list_head_q[pop_list_sc0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_valid_q   <= 1'b0;
      refill_list_q    <= '0;
      refill_address_q <= '0;
    end else begin
      refill_valid_q <= pop_sc0;
      if (pop_sc0) begin
        refill_list_q    <= pop_list_sc0;
        refill_address_q <= list_second[pop_list_sc0];
      end
    end
  end

  // Tails are written by at most one append each, and an appended entry is never
  // on a list, so the two write ports never meet.
  always_comb begin
    next_ig1_enable  = push_ig1 && list_nonempty_q[{1'b0, push_tenant_ig1}];
    next_ig1_address = list_tail_q[{1'b0, push_tenant_ig1}];
    next_ig1_data    = alloc_entry_ig1;
    if (recirculate_rb0) begin
      next_rb0_enable  = list_nonempty_q[{1'b1, tenant_rb0}];
      next_rb0_address = list_tail_q[{1'b1, tenant_rb0}];
    end else begin
      next_rb0_enable  = release_rb0 && free_nonempty_q;
      next_rb0_address = free_tail_q;
    end
    next_rb0_data = entry_rb0;
  end

  assign kb_sched_wait_nonempty  = list_nonempty_q[Tenants-1:0];
  assign kb_sched_ready_nonempty = list_nonempty_q[Lists-1:Tenants];

  // OCCUPANCY
  logic  [   Tenants-1:0][CountWidth-1:0] occupancy_q;
  logic  [CountWidth-1:0]                 shared_used_q;
  logic  [   Tenants-1:0]                 occupancy_up;
  logic  [   Tenants-1:0]                 occupancy_down;
  logic                                   same_tenant;
  logic                                   shared_take;
  logic                                   shared_give;

  room_t [   Tenants-1:0]                 limit_room;
  room_t [   Tenants-1:0]                 reserve_room;
  room_t                                  shared_free;
  logic  [   Tenants-1:0]                 at_reserve;
  logic  [   Tenants-1:0]                 over_reserve;

  always_comb begin
    shared_free = pool_q - room_t'(shared_used_q);
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      occupancy_up[tenant]   = push_ig1 && push_tenant_ig1 == TenantWidth'(tenant);
      occupancy_down[tenant] = release_rb0 && tenant_rb0 == TenantWidth'(tenant);
      limit_room[tenant]     = room_t'(limit_q[tenant]) - room_t'(occupancy_q[tenant]);
      reserve_room[tenant]   = room_t'(reserve_q[tenant]) - room_t'(occupancy_q[tenant]);
      at_reserve[tenant]     = reserve_room[tenant] <= room_t'(0);
      over_reserve[tenant]   = reserve_room[tenant] < room_t'(0);
    end
  end

  // A key taken and a key released by one tenant in the same cycle leave its
  // shared usage as it was.
  assign same_tenant = push_ig1 && release_rb0 && push_tenant_ig1 == tenant_rb0;
  assign shared_take = push_ig1 && at_reserve[push_tenant_ig1] && !same_tenant;
  assign shared_give = release_rb0 && over_reserve[tenant_rb0] && !same_tenant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q   <= '0;
      shared_used_q <= '0;
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        occupancy_q[tenant] <= occupancy_q[tenant] + CountWidth'(occupancy_up[tenant])
            - CountWidth'(occupancy_down[tenant]);
      end
      shared_used_q <= shared_used_q + CountWidth'(shared_take) - CountWidth'(shared_give);
    end
  end

  // ADMISSION BUDGET
  // The flag for the next cycle must include this cycle's push, which arrives
  // late from the ingress arbiter. Every outcome of the occupancy step (-1, 0, +1)
  // and the shared step is compared from registers, and the steps only select.
  logic [  Tenants-1:0][          2:0] limit_above;
  logic [  Tenants-1:0][          2:0] reserve_above;
  logic [          2:0]                shared_above;
  logic [  Tenants-1:0][StepWidth-1:0] occupancy_step;
  logic [StepWidth-1:0]                shared_step;
  logic [  Tenants-1:0]                budget_ok_next;

  always_comb begin
    for (int step = 0; step < 3; step++) begin
      shared_above[step] = shared_free > room_t'(step - 1);
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      for (int step = 0; step < 3; step++) begin
        limit_above[tenant][step]   = limit_room[tenant] > room_t'(step - 1);
        reserve_above[tenant][step] = reserve_room[tenant] > room_t'(step - 1);
      end
    end
  end

  always_comb begin
    case ({
      shared_take, shared_give
    })
      2'b10:   shared_step = 2'd2;
      2'b01:   shared_step = 2'd0;
      default: shared_step = 2'd1;
    endcase
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      case ({
        occupancy_up[tenant], occupancy_down[tenant]
      })
        2'b10:   occupancy_step[tenant] = 2'd2;
        2'b01:   occupancy_step[tenant] = 2'd0;
        default: occupancy_step[tenant] = 2'd1;
      endcase
      // A tenant below its reserve needs no shared entry, because the register
      // block keeps every reserve backed by free entries.
      budget_ok_next[tenant] = limit_above[tenant][occupancy_step[tenant]]
          && (reserve_above[tenant][occupancy_step[tenant]] || shared_above[shared_step]);
    end
  end

  // XOFF AND EMPTY FLAGS
  // xoff is taken from the registered occupancy and follows the budget one cycle
  // after the admission flag.
  room_t [Tenants-1:0] pooled_budget;
  logic  [Tenants-1:0] xoff_next;
  logic  [Tenants-1:0] empty_next;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      pooled_budget[tenant] = (reserve_room[tenant] > room_t'(0) ? reserve_room[tenant] : room_t'(0))
          + shared_free;
      xoff_next[tenant] = limit_room[tenant] <= room_t'(xoff_level_q[tenant])
          || pooled_budget[tenant] <= room_t'(xoff_level_q[tenant]);
      empty_next[tenant] = !occupancy_up[tenant] && (occupancy_q[tenant] == '0
          || (occupancy_q[tenant] == CountWidth'(1) && occupancy_down[tenant]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_ig_budget_ok <= '0;
      key_xoff        <= '0;
      kb_regs_empty   <= '1;
    end else begin
      kb_ig_budget_ok <= budget_ok_next;
      key_xoff        <= xoff_next;
      kb_regs_empty   <= empty_next;
    end
  end

  // FREE SHARED ENTRIES
  // The register block checks a raised reserve against this count. It lags the
  // admissions by a cycle, which the register block allows for.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_regs_shared_free <= BudgetWidth'(Entries - Tenants * DefaultReserve);
    end else if (shared_free > room_t'(0)) begin
      kb_regs_shared_free <= BudgetWidth'(shared_free);
    end else begin
      kb_regs_shared_free <= '0;
    end
  end

  // SC1 KEY READ
  pac_pass_kind_e                   kind_sc1;
  logic           [TenantWidth-1:0] tenant_sc1;
  logic           [ EntryWidth-1:0] entry_sc1;
  logic                             generation_sc1;
  logic                             pass_sc1;
  logic                             first_sc1;
  logic                             next_sc1;
  logic           [    Entries-1:0] generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_sc1 <= PassNone;
    end else begin
      kind_sc1 <= sched_grant_kind_sc0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_sc0) begin
      tenant_sc1     <= sched_grant_tenant_sc0;
      entry_sc1      <= pop_entry_sc0;
      generation_sc1 <= sched_grant_generation_sc0;
    end
  end

  assign first_sc1 = kind_sc1 == PassFirst;
  assign next_sc1  = kind_sc1 == PassNext;
  assign pass_sc1  = first_sc1 || next_sc1;

  always_ff @(posedge clk) begin
    if (first_sc1) begin
      generation_q[entry_sc1] <= generation_sc1;
    end
  end

  // KEY AND CONTEXT STORAGE
  logic [StoredKeyWidth-1:0] key_read_ks0;
  logic [  ContextWidth-1:0] context_read_ks0;

  pac_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(StoredKeyWidth)
  ) u_key_ram (
      .clk          (clk),
      .write_enable (push_ig1),
      .write_address(alloc_entry_ig1),
      .write_data   (ig_kb_key_ig1),
      .read_enable  (pass_sc1),
      .read_address (entry_sc1),
      .read_data    (key_read_ks0)
  );

  pac_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(ContextWidth)
  ) u_context_ram (
      .clk          (clk),
      .write_enable (recirculate_rb0),
      .write_address(entry_rb0),
      .write_data   (bm_complete_rb0.chain),
      .read_enable  (next_sc1),
      .read_address (entry_sc1),
      .read_data    (context_read_ks0)
  );

  // KS0 PASS
  pac_pass_kind_e                    kind_ks0;
  logic            [TenantWidth-1:0] tenant_ks0;
  logic            [ EntryWidth-1:0] entry_ks0;
  logic                              generation_ks0;
  logic                              pass_ks0;
  pac_stored_key_t                   stored_ks0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_ks0       <= PassNone;
      tenant_ks0     <= '0;
      entry_ks0      <= '0;
      generation_ks0 <= 1'b0;
    end else begin
      kind_ks0       <= kind_sc1;
      tenant_ks0     <= pass_sc1 ? tenant_sc1 : '0;
      entry_ks0      <= pass_sc1 ? entry_sc1 : '0;
      generation_ks0 <= pass_sc1 && (first_sc1 ? generation_sc1 : generation_q[entry_sc1]);
    end
  end

  assign pass_ks0   = kind_ks0 == PassFirst || kind_ks0 == PassNext;
  assign stored_ks0 = pac_stored_key_t'(key_read_ks0);

  always_comb begin
    kb_ks_pass_ks0            = '0;
    kb_ks_pass_ks0.kind       = kind_ks0;
    kb_ks_pass_ks0.entry      = entry_ks0;
    kb_ks_pass_ks0.tenant     = tenant_ks0;
    kb_ks_pass_ks0.generation = generation_ks0;
    if (pass_ks0) begin
      kb_ks_pass_ks0.source   = stored_ks0.source;
      kb_ks_pass_ks0.rob_slot = stored_ks0.rob_slot;
      kb_ks_pass_ks0.key      = stored_ks0.key;
    end
    if (kind_ks0 == PassNext) begin
      kb_ks_pass_ks0.chain = pac_context_t'(context_read_ks0);
    end
  end

endmodule
