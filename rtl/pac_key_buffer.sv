// Shared key buffer: entry lists, key and context storage, and the per-tenant admission budget.
module pac_key_buffer
  import pac_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  pac_tenant_cfg_t [    Tenants-1:0] regs_tenant_cfg,
    input  logic            [BudgetWidth-1:0] regs_kb_reserve_sum,
    input  logic                              ig_kb_push_ig1,
    input  pac_stored_key_t                   ig_kb_key_ig1,
    input  logic            [    Tenants-1:0] ig_kb_tenant_push_ig1,
    input  logic                              ig_kb_headroom_ig1,
    output logic            [    Tenants-1:0] kb_ig_ordinary_ok,
    output logic            [    Sources-1:0] kb_ig_headroom_free,
    output logic            [    Tenants-1:0] kb_ig_headroom_ok,
    output logic            [    Tenants-1:0] key_xoff,
    output logic            [    Tenants-1:0] kb_sched_ready_nonempty,
    output logic            [    Tenants-1:0] kb_sched_wait_nonempty,
    input  pac_pass_kind_e                    sched_grant_kind_sc0,
    input  logic            [TenantWidth-1:0] sched_grant_tenant_sc0,
    input  logic                              sched_grant_generation_sc0,
    output pac_pass_t                         kb_ks_pass_ks0,
    input  pac_complete_t                     bm_complete_rb0,
    output logic            [    Tenants-1:0] kb_regs_empty,
    output logic            [BudgetWidth-1:0] kb_regs_shared_free,
    output logic            [BudgetWidth-1:0] kb_regs_headroom_held
);

  localparam int Lists = 2 * Tenants;  // wait lists, then ready lists
  localparam int ListWidth = TenantWidth + 1;
  localparam int CountWidth = EntryWidth + 1;
  localparam int PipeLatency = Ks0ToIx0 + Ix0ToBk0 + Bk0ToRb0;  // KS0 to RB0
  localparam int StoredKeyWidth = $bits(pac_stored_key_t);
  localparam int ContextWidth = $bits(pac_context_t);

  // EVENTS
  logic                   push_ig1;
  logic [SourceWidth-1:0] push_source_ig1;
  logic                   push_headroom_ig1;
  logic                   recirculate_rb0;
  logic                   release_rb0;
  logic [ EntryWidth-1:0] entry_rb0;
  logic [TenantWidth-1:0] tenant_rb0;
  logic                   release_headroom_rb0;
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

  assign unused_inputs = ^{bm_complete_rb0.generation, bm_complete_rb0.rob_slot,
                           bm_complete_rb0.result};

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
  // Whether a key came in as a headroom key is kept per entry. It is written at
  // admission, before any read, so it needs no reset.
  logic [Entries-1:0] headroom_key_q;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (push_ig1 && alloc_entry_ig1 == EntryWidth'(entry)) begin
        headroom_key_q[entry] <= push_headroom_ig1;
      end
    end
  end

  // BUDGET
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

  // PASS HEADROOM BITS
  // Headroom bit of each pass, read at SC1 and delayed to its completion. A read of
  // the entry at RB0 would sit in front of the whole budget update of the release,
  // which misses the clock. The pipeline from KS0 to RB0 never stalls, so the bit
  // arrives with the completion of its own pass. The checker holds the latency.
  logic [PipeLatency:0] pass_headroom_q;  // index 0 at KS0, PipeLatency at RB0

  always_ff @(posedge clk) begin
    if (pass_sc1) begin
      pass_headroom_q[0] <= headroom_key_q[entry_sc1];
    end
    for (int stage = 1; stage <= PipeLatency; stage++) begin
      pass_headroom_q[stage] <= pass_headroom_q[stage-1];
    end
  end

  assign release_headroom_rb0 = pass_headroom_q[PipeLatency];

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
