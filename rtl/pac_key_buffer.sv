// Shared key buffer: entry lists, key and context storage, and the per-tenant admission budget.
module pac_key_buffer
  import pac_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  pac_tenant_cfg_t [    Tenants-1:0] regs_tenant_cfg,
    input  logic                              ig_kb_push_ig1,
    input  pac_stored_key_t                   ig_kb_key_ig1,
    input  logic            [    Tenants-1:0] ig_kb_tenant_push_ig1,
    input  logic                              ig_kb_headroom_ig1,
    output logic            [    Tenants-1:0] kb_ig_ordinary_ok,
    output logic            [    Sources-1:0] kb_ig_headroom_free,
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
  localparam int RoomWidth = 10;  // signed budget terms, for reserve sums up to ReserveSumMax
  localparam int HeadroomWidth = $clog2(HeadroomPerSource + 1);
  localparam int HeadroomTotalWidth = $clog2(HeadroomEntries + 1);
  localparam int RankWidth = TenantWidth + 1;
  localparam int ViewStages = BudgetCutDelay - 1;  // the flags add the last cycle
  localparam int StoredKeyWidth = $bits(pac_stored_key_t);
  localparam int ContextWidth = $bits(pac_context_t);

  typedef logic signed [RoomWidth-1:0] room_t;

  // SETTINGS
  // xoff and the free shared count follow the register block at once. Admission
  // follows it BudgetCutDelay cycles later, and its flags are registered, so the
  // admission copy is one stage short of that.
  logic  [ViewStages-1:0][    Tenants-1:0][BudgetWidth-1:0] limit_view_q;
  logic  [ViewStages-1:0][    Tenants-1:0][BudgetWidth-1:0] reserve_view_q;
  room_t [ViewStages-1:0]                                   pool_view_q;
  room_t                                                    reserve_sum_now;
  room_t                                                    pool_now;
  logic  [   Tenants-1:0][BudgetWidth-1:0]                  limit_view;
  logic  [   Tenants-1:0][BudgetWidth-1:0]                  reserve_view;
  room_t                                                    pool_view;

  always_comb begin
    reserve_sum_now = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_sum_now += room_t'(regs_tenant_cfg[tenant].reserve);
    end
    pool_now = room_t'(ReserveSumMax) - reserve_sum_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_view_q   <= {(ViewStages * Tenants) {DefaultLimit}};
      reserve_view_q <= {(ViewStages * Tenants) {DefaultReserve}};
      pool_view_q    <= {ViewStages{room_t'(ReserveSumMax - Tenants * DefaultReserve)}};
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        limit_view_q[0][tenant]   <= regs_tenant_cfg[tenant].limit;
        reserve_view_q[0][tenant] <= regs_tenant_cfg[tenant].reserve;
      end
      pool_view_q[0] <= pool_now;
      for (int stage = 1; stage < ViewStages; stage++) begin
        limit_view_q[stage]   <= limit_view_q[stage-1];
        reserve_view_q[stage] <= reserve_view_q[stage-1];
        pool_view_q[stage]    <= pool_view_q[stage-1];
      end
    end
  end

  assign limit_view   = limit_view_q[ViewStages-1];
  assign reserve_view = reserve_view_q[ViewStages-1];
  assign pool_view    = pool_view_q[ViewStages-1];

  // EVENTS
  logic                   push_ig1;
  logic [SourceWidth-1:0] push_source_ig1;
  logic                   push_headroom_ig1;
  logic                   recirculate_rb0;
  logic                   release_rb0;
  logic [ EntryWidth-1:0] entry_rb0;
  logic [TenantWidth-1:0] tenant_rb0;
  logic [SourceWidth-1:0] source_rb0;
  logic                   pop_sc0;
  logic [  ListWidth-1:0] pop_list_sc0;

  assign push_ig1          = ig_kb_push_ig1;
  assign push_source_ig1   = ig_kb_key_ig1.source;
  assign push_headroom_ig1 = ig_kb_headroom_ig1;
  assign recirculate_rb0   = bm_complete_rb0.valid && bm_complete_rb0.recirculate;
  assign release_rb0       = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign entry_rb0         = bm_complete_rb0.entry;
  assign tenant_rb0        = bm_complete_rb0.tenant;
  assign source_rb0        = bm_complete_rb0.source;
  assign pop_sc0           = sched_grant_kind_sc0 == PassFirst || sched_grant_kind_sc0 == PassNext;
  assign pop_list_sc0      = {sched_grant_kind_sc0 == PassNext, sched_grant_tenant_sc0};

  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{bm_complete_rb0.generation, bm_complete_rb0.rob_slot, bm_complete_rb0.result};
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
      list_append[tenant]               = ig_kb_tenant_push_ig1[tenant];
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
  // on a list, so the two write ports never meet. The tail of the pushing tenant
  // is selected by the one-hot push, which arrives ahead of the encoded tenant.
  always_comb begin
    next_ig1_enable  = |(ig_kb_tenant_push_ig1 & list_nonempty_q[Tenants-1:0]);
    next_ig1_address = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      next_ig1_address |= {EntryWidth{ig_kb_tenant_push_ig1[tenant]}} & list_tail_q[tenant];
    end
    next_ig1_data = alloc_entry_ig1;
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

  // ENTRY KINDS
  // Whether a key came in as a headroom key is kept per entry and read when it is
  // released. It is written at admission, before any read, so it needs no reset.
  logic [Entries-1:0] headroom_key_q;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (push_ig1 && alloc_entry_ig1 == EntryWidth'(entry)) begin
        headroom_key_q[entry] <= push_headroom_ig1;
      end
    end
  end

  // BUDGET STATE
  // occupancy_q counts ordinary keys and headroom_q the headroom keys of each
  // tenant by source. A conversion decided for this cycle is held in convert_q.
  logic [Tenants-1:0][CountWidth-1:0] occupancy_q;
  logic [Tenants-1:0][Sources-1:0][HeadroomWidth-1:0] headroom_q;
  logic [Sources-1:0][HeadroomWidth-1:0] source_headroom_q;
  logic [CountWidth-1:0] shared_used_q;
  logic [Tenants-1:0] convert_q;
  logic [Tenants-1:0][SourceWidth-1:0] convert_source_q;
  logic [RankWidth-1:0] convert_shared_q;  // taking shared entries

  // CONVERSIONS AND RELEASE OF THIS CYCLE
  // A conversion comes first, so a key released in its cycle by the same tenant
  // and source leaves as an ordinary key if no headroom key is left there.
  logic [Tenants-1:0][Sources-1:0] convert_here;
  logic [Tenants-1:0][Sources-1:0][HeadroomWidth-1:0] headroom_converted;
  logic [Tenants-1:0][Sources-1:0] release_headroom_here;
  logic [Tenants-1:0] release_here;
  logic [Tenants-1:0] release_ordinary;
  logic [Tenants-1:0][Sources-1:0][HeadroomWidth-1:0] headroom_early;
  logic [Tenants-1:0][HeadroomTotalWidth-1:0] headroom_total_early;
  logic [Tenants-1:0] headroom_held_early;
  logic [Sources-1:0][HeadroomWidth-1:0] source_headroom_early;
  logic release_key_headroom;
  logic [Sources-1:0][Tenants-1:0] source_converts;
  logic [Sources-1:0][Tenants-1:0] source_releases;

  assign release_key_headroom = headroom_key_q[entry_rb0];

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      release_here[tenant] = release_rb0 && tenant_rb0 == TenantWidth'(tenant);
      for (int source = 0; source < Sources; source++) begin
        convert_here[tenant][source] = convert_q[tenant]
            && convert_source_q[tenant] == SourceWidth'(source);
        headroom_converted[tenant][source] = headroom_q[tenant][source]
            - HeadroomWidth'(convert_here[tenant][source]);
        release_headroom_here[tenant][source] = release_here[tenant]
            && source_rb0 == SourceWidth'(source) && release_key_headroom
            && headroom_converted[tenant][source] != '0;
        headroom_early[tenant][source] = headroom_converted[tenant][source]
            - HeadroomWidth'(release_headroom_here[tenant][source]);
      end
      release_ordinary[tenant] = release_here[tenant] && release_headroom_here[tenant] == '0;
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      headroom_total_early[tenant] = '0;
      for (int source = 0; source < Sources; source++) begin
        headroom_total_early[tenant] += HeadroomTotalWidth'(headroom_early[tenant][source]);
      end
      headroom_held_early[tenant] = headroom_total_early[tenant] != '0;
    end
    for (int source = 0; source < Sources; source++) begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        source_converts[source][tenant] = convert_here[tenant][source];
        source_releases[source][tenant] = release_headroom_here[tenant][source];
      end
      source_headroom_early[source] = source_headroom_q[source] - HeadroomWidth
          '($countones(source_converts[source])) - HeadroomWidth'(source_releases[source] != '0);
    end
  end

  // Ordinary keys after the conversion and the release. The push, late from the
  // ingress, only selects the sum that includes it.
  logic [Tenants-1:0][CountWidth-1:0] occupancy_less;
  logic [Tenants-1:0][CountWidth-1:0] occupancy_more;
  (* keep *)logic [Tenants-1:0][CountWidth-1:0] occupancy_early;
  (* keep *)logic [Tenants-1:0][CountWidth-1:0] occupancy_pushed;
  logic [Tenants-1:0]                 occupancy_zero_early;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      occupancy_less[tenant] = occupancy_q[tenant] - 1'b1;
      occupancy_more[tenant] = occupancy_q[tenant] + 1'b1;
      case ({
        convert_q[tenant], release_ordinary[tenant]
      })
        2'b10:   occupancy_early[tenant] = occupancy_more[tenant];
        2'b01:   occupancy_early[tenant] = occupancy_less[tenant];
        default: occupancy_early[tenant] = occupancy_q[tenant];
      endcase
      occupancy_pushed[tenant] = release_ordinary[tenant] ? occupancy_q[tenant]
          : occupancy_more[tenant];
      occupancy_zero_early[tenant] = occupancy_early[tenant] == '0;
    end
  end

  // Shared usage after the conversions and the release. A release and a
  // conversion of one tenant in one cycle leave its shared usage as it was.
  logic [   Tenants-1:0] give_if_release;
  logic [   Tenants-1:0] take_if_push;
  logic                  shared_give;
  logic [CountWidth-1:0] shared_used_early;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      give_if_release[tenant] = convert_q[tenant]
          ? occupancy_q[tenant] >= CountWidth'(reserve_view[tenant])
          : occupancy_q[tenant] > CountWidth'(reserve_view[tenant]);
      take_if_push[tenant] = release_ordinary[tenant]
          ? occupancy_q[tenant] > CountWidth'(reserve_view[tenant])
          : occupancy_q[tenant] >= CountWidth'(reserve_view[tenant]);
    end
    shared_give = |(release_ordinary & give_if_release);
    shared_used_early = shared_used_q + CountWidth'(convert_shared_q) - CountWidth'(shared_give);
  end

  // Tenants ahead of one in conversion order
  function automatic logic [Tenants-1:0] ahead_mask(int tenant);
    return Tenants'((Tenants + 1)'(1) << tenant) - Tenants'(1);
  endfunction

  // ADMISSION TERMS FOR THE NEXT CYCLE
  // Conversions of a cycle come before its admission. A tenant below its reserve
  // converts on its own reserve. Tenants at or above their reserve share the free
  // entries in tenant order, so shared_free never goes below zero through them.
  // The terms for each outcome of the push are kept whole, so that the push only
  // selects among them and synthesis does not move it into the sums.
  room_t [  Tenants-1:0]                limit_room;
  room_t [  Tenants-1:0]                reserve_room;
  room_t                                shared_free_view;
  logic  [  Tenants-1:0]                limit_fit;
  logic  [  Tenants-1:0]                below_reserve;
  logic  [  Tenants-1:0]                shared_candidate;
  logic  [  Tenants-1:0]                new_candidate;  // becomes one with a headroom push
  logic  [  Tenants-1:0][RankWidth-1:0] rank;
  logic  [RankWidth-1:0]                candidates;
  (* keep *)logic  [  Tenants-1:0]                reserve_fit;
  (* keep *)logic  [  Tenants-1:0]                reserve_fit_short;
  (* keep *)logic  [  Tenants-1:0]                rank_fit;
  (* keep *)logic  [  Tenants-1:0]                rank_fit_short;
  room_t                                pool_after;
  (* keep *)logic                                 pool_fit;
  (* keep *)logic                                 pool_fit_short;
  (* keep *)logic  [  Tenants-1:0]                own_fit;

  always_comb begin
    shared_free_view = pool_view - room_t'(shared_used_early);
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      limit_room[tenant] = room_t'(limit_view[tenant]) - room_t'(occupancy_early[tenant]);
      reserve_room[tenant] = room_t'(reserve_view[tenant]) - room_t'(occupancy_early[tenant]);
      limit_fit[tenant] = limit_room[tenant] > room_t'(0);
      below_reserve[tenant] = reserve_room[tenant] > room_t'(0);
      shared_candidate[tenant] = headroom_held_early[tenant] && limit_fit[tenant]
          && !below_reserve[tenant];
      new_candidate[tenant] = !headroom_held_early[tenant] && limit_fit[tenant]
          && !below_reserve[tenant];
    end
    candidates = RankWidth'($countones(shared_candidate));
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      rank[tenant] = RankWidth'($countones(shared_candidate & ahead_mask(tenant)));
      reserve_fit[tenant] = reserve_room[tenant] + shared_free_view > room_t'(0);
      reserve_fit_short[tenant] = reserve_room[tenant] + shared_free_view > room_t'(1);
      rank_fit[tenant] = room_t'(rank[tenant]) < shared_free_view;
      rank_fit_short[tenant] = room_t'(rank[tenant]) + room_t'(1) < shared_free_view;
    end
    pool_after = shared_free_view - room_t'(candidates);
    pool_fit = pool_after > room_t'(0);
    pool_fit_short = pool_after > room_t'(1);
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      own_fit[tenant] = limit_room[tenant] > room_t'(1) && (reserve_room[tenant] > room_t'(1)
          ? reserve_fit_short[tenant] : pool_after > room_t'(take_if_push[tenant]));
    end
  end

  // Shared entries taken by the conversions, for each outcome of the push
  function automatic logic [RankWidth-1:0] taken_by(room_t count, room_t free_shared);
    room_t available;
    available = free_shared > room_t'(0) ? free_shared : room_t'(0);
    return RankWidth'(count < available ? count : available);
  endfunction

  (* keep *)logic [RankWidth-1:0] convert_shared_stay;
  (* keep *)logic [RankWidth-1:0] convert_shared_taken;
  (* keep *)logic [RankWidth-1:0] convert_shared_joined;

  assign convert_shared_stay   = taken_by(room_t'(candidates), shared_free_view);
  assign convert_shared_taken  = taken_by(room_t'(candidates), shared_free_view - room_t'(1));
  assign convert_shared_joined = taken_by(room_t'(candidates) + room_t'(1), shared_free_view);

  // XOFF TERMS
  // xoff uses the settings of the register block as they are now.
  room_t [Tenants-1:0] limit_room_now;
  room_t [Tenants-1:0] reserve_room_now;
  room_t               shared_free_now;
  (* keep *)logic  [Tenants-1:0] xoff_stay;
  (* keep *)logic  [Tenants-1:0] xoff_shared;
  (* keep *)logic  [Tenants-1:0] xoff_headroom;
  (* keep *)logic  [Tenants-1:0] xoff_pushed;

  // With level = XOFF_LEVEL + headroom keys, xoff is high when the limit room
  // is at most the level, or when both the free shared entries and the free
  // shared entries plus the reserve room are, which is the pooled room without
  // its floor at zero.
  function automatic logic xoff_of(room_t limit_left, room_t reserve_left, room_t free_shared,
                                   room_t level);
    return limit_left <= level || (free_shared <= level && free_shared + reserve_left <= level);
  endfunction

  always_comb begin
    shared_free_now = pool_now - room_t'(shared_used_early);
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      room_t level;
      level = room_t'(regs_tenant_cfg[tenant].xoff_level) + room_t'(headroom_total_early[tenant]);
      limit_room_now[tenant] = room_t'(regs_tenant_cfg[tenant].limit)
          - room_t'(occupancy_early[tenant]);
      reserve_room_now[tenant] = room_t'(regs_tenant_cfg[tenant].reserve)
          - room_t'(occupancy_early[tenant]);
      xoff_stay[tenant] =
          xoff_of(limit_room_now[tenant], reserve_room_now[tenant], shared_free_now, level);
      xoff_shared[tenant] = xoff_of(limit_room_now[tenant], reserve_room_now[tenant],
                                    shared_free_now - room_t'(1), level);
      xoff_headroom[tenant] = xoff_of(limit_room_now[tenant], reserve_room_now[tenant],
                                      shared_free_now, level + room_t'(1));
      xoff_pushed[tenant] = xoff_of(
        limit_room_now[tenant] - room_t'(1),
        reserve_room_now[tenant] - room_t'(1),
        shared_free_now - room_t'(take_if_push[tenant]),
        level
      );
    end
  end

  // Free shared entries for the register block
  function automatic logic [BudgetWidth-1:0] clamp_count(room_t value);
    return value > room_t'(0) ? BudgetWidth'(value) : '0;
  endfunction

  (* keep *)logic [BudgetWidth-1:0] shared_free_stay;
  (* keep *)logic [BudgetWidth-1:0] shared_free_taken;

  assign shared_free_stay  = clamp_count(shared_free_now);
  assign shared_free_taken = clamp_count(shared_free_now - room_t'(1));

  // PUSH OUTCOMES
  // The push selects among the terms above. A headroom push of a tenant at or
  // above its reserve adds a shared candidate, which moves every later tenant
  // one place back.
  logic [Tenants-1:0] push_ordinary;
  logic [Tenants-1:0] push_headroom;
  logic [Sources-1:0] push_source_headroom;
  logic               shared_take;
  logic               candidate_join;
  logic               pool_short;
  logic [Tenants-1:0] rank_short;

  always_comb begin
    push_ordinary = ig_kb_tenant_push_ig1 & {Tenants{!push_headroom_ig1}};
    push_headroom = ig_kb_tenant_push_ig1 & {Tenants{push_headroom_ig1}};
    for (int source = 0; source < Sources; source++) begin
      push_source_headroom[source] = push_ig1 && push_headroom_ig1
          && push_source_ig1 == SourceWidth'(source);
    end
    shared_take    = |(push_ordinary & take_if_push);
    candidate_join = |(push_headroom & new_candidate);
    pool_short     = shared_take || candidate_join;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      rank_short[tenant] = shared_take ||
          (push_headroom & new_candidate & ahead_mask(tenant)) != '0;
    end
  end

  // NEXT FLAGS
  logic [  Tenants-1:0]                  convert_next;
  logic [  Tenants-1:0][SourceWidth-1:0] convert_source_next;
  logic [RankWidth-1:0]                  convert_shared_next;
  logic [  Tenants-1:0]                  ordinary_ok_next;
  logic [  Sources-1:0]                  headroom_free_next;
  logic [  Tenants-1:0]                  xoff_next;
  logic [  Tenants-1:0]                  empty_next;
  logic [  Tenants-1:0]                  reserve_ok_next;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_ok_next[tenant] = shared_take ? reserve_fit_short[tenant] : reserve_fit[tenant];
      convert_next[tenant] = limit_fit[tenant]
          && (headroom_held_early[tenant] || push_headroom[tenant])
          && (below_reserve[tenant] ? reserve_ok_next[tenant]
          : (rank_short[tenant] ? rank_fit_short[tenant] : rank_fit[tenant]));
      // The lowest source with a headroom key, counting this cycle's push
      convert_source_next[tenant] = '0;
      for (int source = Sources - 1; source >= 0; source--) begin
        if (headroom_early[tenant][source] != '0
            || (push_headroom[tenant] && push_source_headroom[source])) begin
          convert_source_next[tenant] = SourceWidth'(source);
        end
      end
      if (ig_kb_tenant_push_ig1[tenant]) begin
        ordinary_ok_next[tenant] = !push_headroom_ig1 && own_fit[tenant];
        xoff_next[tenant] = push_headroom_ig1 ? xoff_headroom[tenant] : xoff_pushed[tenant];
      end else begin
        ordinary_ok_next[tenant] = !headroom_held_early[tenant] && limit_fit[tenant]
            && (below_reserve[tenant] ? reserve_ok_next[tenant]
            : (pool_short ? pool_fit_short : pool_fit));
        xoff_next[tenant] = shared_take ? xoff_shared[tenant] : xoff_stay[tenant];
      end
      empty_next[tenant] = !ig_kb_tenant_push_ig1[tenant] && occupancy_zero_early[tenant]
          && !headroom_held_early[tenant];
    end
    if (shared_take) begin
      convert_shared_next = convert_shared_taken;
    end else if (candidate_join) begin
      convert_shared_next = convert_shared_joined;
    end else begin
      convert_shared_next = convert_shared_stay;
    end
    for (int source = 0; source < Sources; source++) begin
      headroom_free_next[source] = push_source_headroom[source]
          ? source_headroom_early[source] < HeadroomWidth'(HeadroomPerSource - 1)
          : source_headroom_early[source] < HeadroomWidth'(HeadroomPerSource);
    end
  end

  // BUDGET REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q       <= '0;
      headroom_q        <= '0;
      source_headroom_q <= '0;
      shared_used_q     <= '0;
      convert_q         <= '0;
      convert_source_q  <= '0;
      convert_shared_q  <= '0;
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        occupancy_q[tenant] <= push_ordinary[tenant] ? occupancy_pushed[tenant]
            : occupancy_early[tenant];
        for (int source = 0; source < Sources; source++) begin
          headroom_q[tenant][source] <= headroom_early[tenant][source]
              + HeadroomWidth'(push_headroom[tenant] && push_source_headroom[source]);
        end
      end
      for (int source = 0; source < Sources; source++) begin
        source_headroom_q[source] <= source_headroom_early[source]
            + HeadroomWidth'(push_source_headroom[source]);
      end
      shared_used_q    <= shared_used_early + CountWidth'(shared_take);
      convert_q        <= convert_next;
      convert_source_q <= convert_source_next;
      convert_shared_q <= convert_shared_next;
    end
  end

  // FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_ig_ordinary_ok   <= '0;
      kb_ig_headroom_free <= '0;
      key_xoff            <= '0;
      kb_regs_empty       <= '1;
      kb_regs_shared_free <= BudgetWidth'(ReserveSumMax - Tenants * DefaultReserve);
    end else begin
      kb_ig_ordinary_ok   <= ordinary_ok_next;
      kb_ig_headroom_free <= headroom_free_next;
      key_xoff            <= xoff_next;
      kb_regs_empty       <= empty_next;
      kb_regs_shared_free <= shared_take ? shared_free_taken : shared_free_stay;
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
