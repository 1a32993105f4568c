// Proof harness of the key buffer lists against a shadow state per entry.
module pac_key_buffer_formal
  import pac_pkg::*;
(
    input logic                              clk,
    input logic                              ig_kb_push_ig1,
    input pac_stored_key_t                   ig_kb_key_ig1,
    input logic                              ig_kb_headroom_ig1,
    input pac_tenant_cfg_t [    Tenants-1:0] regs_tenant_cfg,
    input pac_pass_kind_e                    sched_grant_kind_sc0,
    input logic            [TenantWidth-1:0] sched_grant_tenant_sc0,
    input logic                              sched_grant_generation_sc0,
    input pac_complete_t                     bm_complete_rb0,
    input logic            [TenantWidth-1:0] watched  // any tenant, held for the run
);

  localparam int Lists = 2 * Tenants;  // wait lists, then ready lists
  localparam int ListWidth = TenantWidth + 1;
  localparam int CountWidth = EntryWidth + 1;
  localparam int Nodes = 2 * Entries;  // count tree, node 1 the root, entry e at leaf Entries + e

  typedef enum logic [1:0] {
    EntryFree,
    EntryWaiting,
    EntryReady,
    EntryFlight
  } entry_state_e;

  // RESET
  // Reset is applied in the first cycle only.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // DESIGN
  logic            [    Tenants-1:0] ig_kb_tenant_push_ig1;
  logic            [    Tenants-1:0] kb_ig_ordinary_ok;
  logic            [    Sources-1:0] kb_ig_headroom_free;
  logic            [    Tenants-1:0] kb_ig_headroom_ok;
  logic            [    Tenants-1:0] key_xoff;
  logic            [    Tenants-1:0] kb_sched_ready_nonempty;
  logic            [    Tenants-1:0] kb_sched_wait_nonempty;
  pac_pass_t                         kb_ks_pass_ks0;
  logic            [    Tenants-1:0] kb_regs_empty;
  logic            [BudgetWidth-1:0] kb_regs_shared_free;
  logic            [BudgetWidth-1:0] kb_regs_headroom_held;
  logic            [BudgetWidth-1:0] regs_kb_reserve_sum;

  always_comb begin
    regs_kb_reserve_sum = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      regs_kb_reserve_sum += regs_tenant_cfg[tenant].reserve;
    end
  end

  pac_key_buffer u_kb (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_tenant_cfg           (regs_tenant_cfg),
      .regs_kb_reserve_sum       (regs_kb_reserve_sum),
      .ig_kb_push_ig1            (ig_kb_push_ig1),
      .ig_kb_key_ig1             (ig_kb_key_ig1),
      .ig_kb_tenant_push_ig1     (ig_kb_tenant_push_ig1),
      .ig_kb_headroom_ig1        (ig_kb_headroom_ig1),
      .kb_ig_ordinary_ok         (kb_ig_ordinary_ok),
      .kb_ig_headroom_free       (kb_ig_headroom_free),
      .kb_ig_headroom_ok         (kb_ig_headroom_ok),
      .key_xoff                  (key_xoff),
      .kb_sched_ready_nonempty   (kb_sched_ready_nonempty),
      .kb_sched_wait_nonempty    (kb_sched_wait_nonempty),
      .sched_grant_kind_sc0      (sched_grant_kind_sc0),
      .sched_grant_tenant_sc0    (sched_grant_tenant_sc0),
      .sched_grant_generation_sc0(sched_grant_generation_sc0),
      .kb_ks_pass_ks0            (kb_ks_pass_ks0),
      .bm_complete_rb0           (bm_complete_rb0),
      .kb_regs_empty             (kb_regs_empty),
      .kb_regs_shared_free       (kb_regs_shared_free),
      .kb_regs_headroom_held     (kb_regs_headroom_held)
  );

  // EVENTS
  logic                   push;
  logic [TenantWidth-1:0] push_tenant;
  logic [ EntryWidth-1:0] push_entry;
  logic                   pop;
  logic                   pop_next;
  logic [  ListWidth-1:0] pop_list;
  logic [ EntryWidth-1:0] pop_entry;
  logic                   recirculate;
  logic                   release_entry;
  logic [ EntryWidth-1:0] complete_entry;
  logic [TenantWidth-1:0] complete_tenant;
  logic                   fresh_available;
  logic                   free_pop;

  assign push            = ig_kb_push_ig1;
  assign push_tenant     = ig_kb_key_ig1.key.tenant;
  assign push_entry      = u_kb.alloc_entry_ig1;
  assign pop_next        = sched_grant_kind_sc0 == PassNext;
  assign pop             = sched_grant_kind_sc0 == PassFirst || pop_next;
  assign pop_list        = {pop_next, sched_grant_tenant_sc0};
  assign pop_entry       = u_kb.pop_entry_sc0;
  assign recirculate     = bm_complete_rb0.valid && bm_complete_rb0.recirculate;
  assign release_entry   = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign complete_entry  = bm_complete_rb0.entry;
  assign complete_tenant = bm_complete_rb0.tenant;
  assign fresh_available = u_kb.fresh_q < CountWidth'(Entries);
  assign free_pop        = push && !fresh_available;

  // The ingress sends the push once more as a one-hot tenant.
  assign ig_kb_tenant_push_ig1 = push ? Tenants'(1) << push_tenant : '0;

  // SHADOW ENTRIES
  // State, tenant and rank of every entry. The rank is the position from the
  // head of the list that holds the entry, the free list included, and is
  // taken from the list length the design keeps. The rank invariants below
  // tie that length to the entries on the list.
  entry_state_e [Entries-1:0]                  state;
  logic         [Entries-1:0][TenantWidth-1:0] tenant;
  logic         [Entries-1:0][ EntryWidth-1:0] rank;
  logic         [Entries-1:0][  ListWidth-1:0] list_of;
  logic         [Entries-1:0]                  listed;
  logic         [Entries-1:0]                  free_listed;
  logic         [Entries-1:0]                  free;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      list_of[entry]     = {state[entry] == EntryReady, tenant[entry]};
      listed[entry]      = state[entry] == EntryWaiting || state[entry] == EntryReady;
      free[entry]        = state[entry] == EntryFree;
      free_listed[entry] = free[entry] && CountWidth'(entry) < u_kb.fresh_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < Entries; entry++) begin
        state[entry] <= EntryFree;
      end
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (listed[entry] && pop && list_of[entry] == pop_list) begin
          rank[entry] <= rank[entry] - 1'b1;
        end
        if (free_listed[entry] && free_pop) begin
          rank[entry] <= rank[entry] - 1'b1;
        end
      end
      if (push) begin
        state[push_entry]  <= EntryWaiting;
        tenant[push_entry] <= push_tenant;
        rank[push_entry]   <= EntryWidth'(u_kb.list_count_q[{1'b0, push_tenant}]
            - CountWidth'(pop && pop_list == {1'b0, push_tenant}));
      end
      if (pop) begin
        state[pop_entry] <= EntryFlight;
      end
      if (recirculate) begin
        state[complete_entry] <= EntryReady;
        rank[complete_entry]  <= EntryWidth'(u_kb.list_count_q[{1'b1, complete_tenant}]
            - CountWidth'(pop && pop_list == {1'b1, complete_tenant}));
      end
      if (release_entry) begin
        state[complete_entry] <= EntryFree;
        rank[complete_entry]  <= EntryWidth'(u_kb.free_count_q - CountWidth'(free_pop));
      end
    end
  end

  // LIST ENVIRONMENT
  // The scheduler grants a pass only from a nonempty list, the pipeline
  // completes only entries in flight, each with its own tenant, and a key is
  // admitted only while some entry is free, as the admission budget provides,
  // and only as the kind of key the admission flags allow.
  always_comb begin
    if (rst_n) begin
      m_first_waiting :
      assume (sched_grant_kind_sc0 != PassFirst
          || kb_sched_wait_nonempty[sched_grant_tenant_sc0]);
      m_next_ready :
      assume (sched_grant_kind_sc0 != PassNext
          || kb_sched_ready_nonempty[sched_grant_tenant_sc0]);
      m_complete_in_flight :
      assume (!bm_complete_rb0.valid || (state[complete_entry] == EntryFlight
          && tenant[complete_entry] == complete_tenant));
      m_push_room :
      assume (!push || free != '0);
      m_push_ordinary :
      assume (!push || ig_kb_headroom_ig1 || kb_ig_ordinary_ok[push_tenant]);
      m_push_headroom :
      assume (!push || !ig_kb_headroom_ig1 || (kb_ig_headroom_free[ig_kb_key_ig1.source]
          && kb_ig_headroom_ok[push_tenant]));
    end
  end

  // OWNERSHIP
  // A key takes a free entry, a pass takes the oldest entry of its list, and
  // the flags seen by the scheduler are exact.
  always_comb begin
    if (rst_n && push) begin
      a_alloc_available :
      assert (fresh_available || u_kb.free_nonempty_q);
      a_alloc_free :
      assert (state[push_entry] == EntryFree);
    end
    if (rst_n && pop) begin
      a_pop_listed :
      assert (listed[pop_entry] && list_of[pop_entry] == pop_list);
      a_pop_oldest :
      assert (rank[pop_entry] == '0);
    end
  end

  for (genvar t = 0; t < Tenants; t++) begin : g_flags
    logic [Entries-1:0] waiting;
    logic [Entries-1:0] ready;

    always_comb begin
      for (int entry = 0; entry < Entries; entry++) begin
        waiting[entry] = state[entry] == EntryWaiting && tenant[entry] == TenantWidth'(t);
        ready[entry]   = state[entry] == EntryReady && tenant[entry] == TenantWidth'(t);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_wait_nonempty :
        assert (kb_sched_wait_nonempty[t] == (waiting != '0));
        a_ready_nonempty :
        assert (kb_sched_ready_nonempty[t] == (ready != '0));
      end
    end
  end

  // List invariants
  // Heads, second entries and tails of every list, the next pointers between
  // the entries of one list, and distinct ranks within a list.
  always_comb begin
    if (rst_n) begin
      i_fresh_bound :
      assert (u_kb.fresh_q <= CountWidth'(Entries));
      i_free_nonempty :
      assert (u_kb.free_nonempty_q == (u_kb.free_count_q != '0));
      i_refill_list :
      assert (!u_kb.refill_valid_q || u_kb.list_count_q[u_kb.refill_list_q] < 2
          || u_kb.refill_address_q == u_kb.list_head_q[u_kb.refill_list_q]);
    end
    if (rst_n && u_kb.free_count_q != '0) begin
      i_free_head :
      assert (free_listed[u_kb.free_head_q] && rank[u_kb.free_head_q] == '0);
      i_free_tail :
      assert (free_listed[u_kb.free_tail_q]
          && CountWidth'(rank[u_kb.free_tail_q]) == u_kb.free_count_q - 1'b1);
    end
  end

  for (genvar list = 0; list < Lists; list++) begin : g_list
    logic [EntryWidth-1:0] head;
    logic [EntryWidth-1:0] second;
    logic [EntryWidth-1:0] tail;
    logic [CountWidth-1:0] count;

    assign head   = u_kb.list_head_q[list];
    assign second = u_kb.list_second[list];
    assign tail   = u_kb.list_tail_q[list];
    assign count  = u_kb.list_count_q[list];

    always_comb begin
      if (rst_n) begin
        i_nonempty :
        assert (u_kb.list_nonempty_q[list] == (count != '0));
      end
      if (rst_n && count != '0) begin
        i_head :
        assert (listed[head] && list_of[head] == ListWidth'(list) && rank[head] == '0);
        i_tail :
        assert (listed[tail] && list_of[tail] == ListWidth'(list)
            && CountWidth'(rank[tail]) == count - 1'b1);
      end
      if (rst_n && count > CountWidth'(1)) begin
        i_second :
        assert (listed[second] && list_of[second] == ListWidth'(list) && rank[second] == 1);
      end
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic [EntryWidth-1:0] next;
    logic [CountWidth-1:0] count;

    assign next  = u_kb.next_q[entry];
    assign count = u_kb.list_count_q[list_of[entry]];

    always_comb begin
      if (rst_n) begin
        i_fresh_free :
        assert (CountWidth'(entry) < u_kb.fresh_q || free[entry]);
      end
      if (rst_n && listed[entry]) begin
        i_rank_bound :
        assert (CountWidth'(rank[entry]) < count);
      end
      if (rst_n && free_listed[entry]) begin
        i_free_rank_bound :
        assert (CountWidth'(rank[entry]) < u_kb.free_count_q);
      end
      if (rst_n && listed[entry] && CountWidth'(rank[entry]) + 1'b1 < count) begin
        i_next :
        assert (listed[next] && list_of[next] == list_of[entry]
            && rank[next] == rank[entry] + 1'b1);
      end
      if (rst_n && free_listed[entry]
          && CountWidth'(rank[entry]) + 1'b1 < u_kb.free_count_q) begin
        i_free_next :
        assert (free_listed[next] && rank[next] == rank[entry] + 1'b1);
      end
    end

    for (genvar other = entry + 1; other < Entries; other++) begin : g_other
      always_comb begin
        if (rst_n && listed[entry] && listed[other] && list_of[entry] == list_of[other]) begin
          i_rank_distinct :
          assert (rank[entry] != rank[other]);
        end
        if (rst_n && free_listed[entry] && free_listed[other]) begin
          i_free_rank_distinct :
          assert (rank[entry] != rank[other]);
        end
      end
    end
  end

  // COUNTS
  // Entries held by one tenant, any tenant fixed for the run, and free
  // entries, counted as trees over the entries.
  logic [TenantWidth-1:0]           watched_q;
  logic                             history_q;
  logic [Nodes-1:0][CountWidth-1:0] held_node;
  logic [Nodes-1:0][CountWidth-1:0] free_node;

  always_comb begin
    held_node = '0;
    free_node = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      held_node[Entries+entry] = CountWidth'(!free[entry] && tenant[entry] == watched);
      free_node[Entries+entry] = CountWidth'(free[entry]);
    end
    for (int node = Entries - 1; node >= 1; node--) begin
      held_node[node] = held_node[2*node] + held_node[2*node+1];
      free_node[node] = free_node[2*node] + free_node[2*node+1];
    end
  end

  always_ff @(posedge clk) begin
    watched_q <= watched;
    history_q <= rst_n;
  end

  always_comb begin
    if (rst_n && history_q) begin
      m_watched_held :
      assume (watched == watched_q);
    end
  end

  // The free entries of the design and the empty flags equal the counts of
  // the shadow.
  logic [CountWidth-1:0] design_free;

  assign design_free = CountWidth'(Entries) - u_kb.fresh_q + u_kb.free_count_q;

  always_comb begin
    if (rst_n) begin
      a_free_count :
      assert (design_free == free_node[1]);
      a_empty :
      assert (kb_regs_empty[watched] == (held_node[1] == '0));
    end
  end

  // COVERS
  // An entry released to the free list, a pop with the second entry still
  // coming from the refill read, and a key sent round again while its tenant's
  // ready list is popped.
  always_comb begin
    if (rst_n) begin
      c_free_listed :
      cover (u_kb.free_count_q > CountWidth'(1));
      c_refill_pop :
      cover (pop && u_kb.refill_valid_q && u_kb.refill_list_q == pop_list
          && u_kb.list_count_q[pop_list] > CountWidth'(2));
      c_recirculate_pop :
      cover (recirculate && pop_next && sched_grant_tenant_sc0 == complete_tenant);
    end
  end

endmodule
