// Unit testbench of the ingress and key buffer, with scheduler, pipeline, reorder and register models.
package tb_key_buffer_pkg;
  import pac_pkg::*;

  // Reference arithmetic, kept in class methods with the model state passed in. Verilator copies a
  // module function into every unrolled tenant and source loop that calls it. The class sits in a
  // package because one declared inside the module keeps Verilator from flattening the module.
  class kb_reference;
    static function int nth_tenant(input logic [Tenants-1:0] mask, input int choice);
      int seen;
      seen = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (mask[tenant]) begin
          if (seen == choice) begin
            return tenant;
          end
          seen++;
        end
      end
      return 0;
    endfunction

    static function int reserve_total(input pac_tenant_cfg_t [Tenants-1:0] cfg);
      int total = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        total += int'(cfg[tenant].reserve);
      end
      return total;
    endfunction

    static function int shared_used(input pac_tenant_cfg_t [Tenants-1:0] cfg,
                                    const ref int ordinary[Tenants]);
      int total = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (ordinary[tenant] > int'(cfg[tenant].reserve)) begin
          total += ordinary[tenant] - int'(cfg[tenant].reserve);
        end
      end
      return total;
    endfunction

    static function int budget_of(input pac_tenant_cfg_t setting, input int held,
                                  input int shared_free);
      int limit_room;
      int pooled;
      int result;
      limit_room = int'(setting.limit) - held;
      pooled     = (int'(setting.reserve) > held ? int'(setting.reserve) - held : 0) + shared_free;
      result     = limit_room < pooled ? limit_room : pooled;
      return result < 0 ? 0 : result;
    endfunction

    static function int headroom_of(const ref int headroom[Tenants][Sources], input int tenant);
      int total = 0;
      for (int source = 0; source < Sources; source++) begin
        total += headroom[tenant][source];
      end
      return total;
    endfunction

    static function int total_headroom(const ref int headroom[Tenants][Sources]);
      int total = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        total += headroom_of(headroom, tenant);
      end
      return total;
    endfunction

    static function int source_headroom(const ref int headroom[Tenants][Sources], input int source);
      int total = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        total += headroom[tenant][source];
      end
      return total;
    endfunction

    static function int total_held(const ref int headroom[Tenants][Sources],
                                   const ref int ordinary[Tenants]);
      int total = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        total += ordinary[tenant] + headroom_of(headroom, tenant);
      end
      return total;
    endfunction
  endclass
endpackage

module tb_key_buffer;
  import pac_pkg::*;
  import tb_key_buffer_pkg::*;

  // Model arithmetic is done in int, and the checkers sample the reset both ways.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off SYNCASYNCNET */

  localparam int ClockHalf = 5;
  localparam int DriveDelay = 1;
  localparam int SampleDelay = 6;
  localparam int WatchdogCycles = 60000;
  localparam int ErrorLimit = 20;
  localparam int PipeLatency = Ks0ToIx0 + Ix0ToBk0 + Bk0ToRb0;  // KS0 to RB0
  localparam int KeyChunks = (KeyWidth + 31) / 32;
  localparam int TdataChunks = (KeyTdataWidth + 31) / 32;
  localparam int ContextChunks = ($bits(pac_context_t) + 31) / 32;
  localparam int ResultChunks = ($bits(pac_result_t) + 31) / 32;
  localparam int WriteSpacing = 4;  // cycles between two register writes at the least
  localparam int SettingAges = BudgetCutDelay + 1;

  // DUT SIGNALS
  logic                                                 clk;
  logic                                                 rst_n;
  logic            [    Sources-1:0]                    key_tvalid;
  logic            [    Sources-1:0]                    key_tready;
  logic            [    Sources-1:0][KeyTdataWidth-1:0] key_tdata;
  logic            [    Tenants-1:0]                    key_xoff;
  pac_tenant_cfg_t [    Tenants-1:0]                    regs_tenant_cfg;
  logic                                                 ig_kb_push_ig1;
  pac_stored_key_t                                      ig_kb_key_ig1;
  logic            [    Tenants-1:0]                    ig_kb_tenant_push_ig1;
  logic                                                 ig_kb_headroom_ig1;
  logic            [    Tenants-1:0]                    kb_ig_ordinary_ok;
  logic            [    Sources-1:0]                    kb_ig_headroom_free;
  logic            [    Tenants-1:0]                    kb_ig_headroom_ok;
  logic                                                 ig_rob_alloc_ig1;
  logic            [SourceWidth-1:0]                    ig_rob_source_ig1;
  logic            [    Sources-1:0]                    rob_ig_full;
  logic            [    Sources-1:0][ RobSlotWidth-1:0] rob_ig_tail;
  logic            [    Tenants-1:0]                    ig_regs_stall;
  logic            [    Tenants-1:0]                    kb_regs_empty;
  logic            [BudgetWidth-1:0]                    kb_regs_shared_free;
  logic            [BudgetWidth-1:0]                    kb_regs_headroom_held;
  logic            [BudgetWidth-1:0]                    regs_kb_reserve_sum;
  logic            [    Tenants-1:0]                    kb_sched_ready_nonempty;
  logic            [    Tenants-1:0]                    kb_sched_wait_nonempty;
  pac_pass_kind_e                                       sched_grant_kind_sc0;
  logic            [TenantWidth-1:0]                    sched_grant_tenant_sc0;
  logic                                                 sched_grant_generation_sc0;
  pac_pass_t                                            kb_ks_pass_ks0;
  pac_complete_t                                        bm_complete_rb0;

  pac_ingress u_ingress (
      .clk                  (clk),
      .rst_n                (rst_n),
      .key_tvalid           (key_tvalid),
      .key_tready           (key_tready),
      .key_tdata            (key_tdata),
      .kb_ig_ordinary_ok    (kb_ig_ordinary_ok),
      .kb_ig_headroom_free  (kb_ig_headroom_free),
      .kb_ig_headroom_ok    (kb_ig_headroom_ok),
      .rob_ig_full          (rob_ig_full),
      .rob_ig_tail          (rob_ig_tail),
      .ig_kb_push_ig1       (ig_kb_push_ig1),
      .ig_kb_key_ig1        (ig_kb_key_ig1),
      .ig_kb_tenant_push_ig1(ig_kb_tenant_push_ig1),
      .ig_kb_headroom_ig1   (ig_kb_headroom_ig1),
      .ig_rob_alloc_ig1     (ig_rob_alloc_ig1),
      .ig_rob_source_ig1    (ig_rob_source_ig1),
      .ig_regs_stall        (ig_regs_stall)
  );

  pac_key_buffer u_key_buffer (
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

  // The register block keeps the sum of the reserves it holds.
  always_comb begin
    regs_kb_reserve_sum = '0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      regs_kb_reserve_sum += regs_tenant_cfg[tenant].reserve;
    end
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #ClockHalf clk = ~clk;
  end

  // MODEL TYPES
  typedef struct {
    pac_stored_key_t stored;
    bit              headroom;      // admitted into a headroom entry
    int              entry;
    logic            generation;
    int              passes_total;
    int              passes_done;
    pac_context_t    chain;
  } key_record_t;

  typedef struct {
    pac_stored_key_t stored;
    bit              headroom;
  } waiting_t;

  typedef struct {
    pac_pass_kind_e         kind;
    logic [TenantWidth-1:0] tenant;
    key_record_t            record;
  } expected_pass_t;

  typedef struct {
    key_record_t record;
    int          ready_cycle;
  } flight_t;

  // SETTINGS OF THE CURRENT PHASE
  int source_rate[Sources];
  logic [Tenants-1:0] source_tenants[Sources];
  int rob_capacity[Sources];
  bit honour_xoff;
  int sched_idle_percent;
  int sched_update_percent;
  int sched_next_percent;
  logic [Tenants-1:0] sched_tenants;
  int max_passes;
  int config_write_percent;
  logic [Tenants-1:0] config_tenants;
  int reserve_change_percent;
  int edge_raise_percent;

  // REFERENCE STATE
  // ordinary[t] counts the ordinary keys of tenant t, headroom[t][s] its headroom
  // keys that came in on source s.
  pac_key_t accepted[Sources][$];
  waiting_t wait_ref[Tenants][$];
  key_record_t ready_ref[Tenants][$];
  expected_pass_t expected_ks0[$];
  flight_t flight[$];
  int ordinary[Tenants];
  int headroom[Tenants][Sources];
  int rob_outstanding[Sources];
  logic [RobSlotWidth-1:0] rob_tail[Sources];
  bit entry_owned[Entries];
  bit handshake_last[Sources];
  logic [Tenants-1:0] xoff_last;
  int last_winner;
  int allocations;
  int cycles_since_reset;
  pac_tenant_cfg_t [Tenants-1:0] cfg_target;  // written by the phases, driven at the next cycle
  pac_tenant_cfg_t [Tenants-1:0] setting_age[SettingAges];  // settings of k cycles ago, from 1
  int shared_free_seen;  // as the register block sees it in the commit cycle
  int headroom_held_seen;
  int cycles_since_write;
  logic [TagWidth-1:0] next_tag;

  // Decisions of this cycle, from the state at its start
  bit convert_ref[Tenants];
  int convert_source_ref[Tenants];
  bit ordinary_ref[Tenants];
  bit headroom_free_ref[Sources];
  bit headroom_ok_ref[Tenants];
  int shared_free_admit;

  // Events driven in this cycle
  bit complete_now;
  key_record_t complete_record;
  bit complete_recirculate;

  // BOOKKEEPING
  int cycle;
  int error_count;
  longint keys_accepted;
  longint keys_done;
  longint passes_seen;

  // Coverage of the cases the lists and the budget must handle in one cycle
  longint cover_wait_append_pop;
  longint cover_wait_append_pop_single;
  longint cover_ready_append_pop;
  longint cover_ready_append_pop_single;
  longint cover_push_release_same_tenant;
  longint cover_free_pop_append;
  longint cover_free_pop_append_single;
  longint cover_all_operations_one_tenant;
  longint cover_budget_stall;
  longint cover_headroom_stall;
  longint cover_xoff;
  longint cover_rob_full;
  longint cover_reserve_admit_pool_full;
  longint cover_limit_below_occupancy;
  longint cover_buffer_full;
  longint cover_reset_with_keys;
  longint cover_raise_refused;
  longint cover_raise_pool_in_use;
  longint cover_update_marker;
  longint cover_headroom_push;
  longint cover_headroom_push_with_budget;
  longint cover_conversion;
  longint cover_conversions_together;
  longint cover_conversion_contended;
  longint cover_conversion_release;
  longint cover_headroom_release;
  longint cover_source_headroom_full;
  longint cover_tenant_headroom_full;

  // CHECK REPORTING
  task automatic fail(input string message);
    error_count++;
    $error("cycle %0d: %s", cycle, message);
    if (error_count >= ErrorLimit) begin
      $fatal(1, "TEST FAILED tb_key_buffer: %0d errors", error_count);
    end
  endtask

  // RANDOM DATA
  function automatic pac_key_t random_key(input int tenant);
    logic [KeyChunks*32-1:0] bits;
    pac_key_t key;
    for (int chunk = 0; chunk < KeyChunks; chunk++) begin
      bits[chunk*32+:32] = $urandom();
    end
    key        = pac_key_t'(bits[KeyWidth-1:0]);
    key.tenant = TenantWidth'(tenant);
    key.tag    = next_tag;
    next_tag   = next_tag + 1'b1;
    return key;
  endfunction

  function automatic pac_context_t random_context();
    logic [ContextChunks*32-1:0] bits;
    for (int chunk = 0; chunk < ContextChunks; chunk++) begin
      bits[chunk*32+:32] = $urandom();
    end
    return pac_context_t'(bits[$bits(pac_context_t)-1:0]);
  endfunction

  function automatic pac_result_t random_result();
    logic [ResultChunks*32-1:0] bits;
    for (int chunk = 0; chunk < ResultChunks; chunk++) begin
      bits[chunk*32+:32] = $urandom();
    end
    return pac_result_t'(bits[$bits(pac_result_t)-1:0]);
  endfunction

  // The draw is made here, in the module, with the testbench's other draws.
  function automatic int pick_tenant(input logic [Tenants-1:0] mask);
    int choice;
    choice = $urandom_range($countones(mask) - 1, 0);
    return kb_reference::nth_tenant(mask, choice);
  endfunction

  // BUDGET REFERENCE
  // Straight from the budget rule: the smaller of the limit room and the unused
  // reserve plus the free shared entries, never below zero.
  function automatic int reserve_total(input pac_tenant_cfg_t [Tenants-1:0] cfg);
    return kb_reference::reserve_total(cfg);
  endfunction

  function automatic int shared_free_of(input pac_tenant_cfg_t [Tenants-1:0] cfg);
    return ReserveSumMax - kb_reference::reserve_total(cfg) -
        kb_reference::shared_used(cfg, ordinary);
  endfunction

  function automatic int budget_of(input pac_tenant_cfg_t setting, input int held,
                                   input int shared_free);
    return kb_reference::budget_of(setting, held, shared_free);
  endfunction

  function automatic int total_headroom();
    return kb_reference::total_headroom(headroom);
  endfunction

  function automatic int headroom_of(input int tenant);
    return kb_reference::headroom_of(headroom, tenant);
  endfunction

  function automatic int source_headroom(input int source);
    return kb_reference::source_headroom(headroom, source);
  endfunction

  function automatic int held_of(input int tenant);
    return ordinary[tenant] + kb_reference::headroom_of(headroom, tenant);
  endfunction

  function automatic int total_held();
    return kb_reference::total_held(headroom, ordinary);
  endfunction

  // Conversions go first, in tenant order, each from the lowest source with a
  // headroom key of the tenant. A tenant at or above its reserve takes a shared
  // entry for its conversion. Admission then sees the shared entries left.
  function automatic void decide();
    pac_tenant_cfg_t [Tenants-1:0] cfg;
    int shared_free;
    int waiting;
    cfg = setting_age[BudgetCutDelay];
    shared_free = shared_free_of(cfg);
    shared_free_admit = shared_free;
    waiting = 0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      convert_ref[tenant] = 1'b0;
      convert_source_ref[tenant] = 0;
      if (headroom_of(
              tenant
          ) > 0 && budget_of(
              cfg[tenant], ordinary[tenant], shared_free
          ) > 0) begin
        convert_ref[tenant] = 1'b1;
        for (int source = Sources - 1; source >= 0; source--) begin
          if (headroom[tenant][source] > 0) begin
            convert_source_ref[tenant] = source;
          end
        end
        if (ordinary[tenant] >= int'(cfg[tenant].reserve)) begin
          shared_free--;
        end
      end else if (headroom_of(
              tenant
          ) > 0 && ordinary[tenant] < int'(cfg[tenant].limit) &&
              ordinary[tenant] >= int'(cfg[tenant].reserve)) begin
        waiting++;
      end
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      ordinary_ref[tenant] = headroom_of(tenant) == 0 &&
          budget_of(cfg[tenant], ordinary[tenant], shared_free) > 0;
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      headroom_ok_ref[tenant] = headroom_of(tenant) < HeadroomPerTenant;
      if (!headroom_ok_ref[tenant]) begin
        cover_tenant_headroom_full++;
      end
    end
    for (int source = 0; source < Sources; source++) begin
      headroom_free_ref[source] = source_headroom(source) < HeadroomPerSource;
      if (!headroom_free_ref[source]) begin
        cover_source_headroom_full++;
      end
    end
    if (waiting > 0 && shared_free_admit > 0) begin
      cover_conversion_contended++;
    end
  endfunction

  // MODEL RESET
  function automatic pac_tenant_cfg_t [Tenants-1:0] default_cfg();
    pac_tenant_cfg_t [Tenants-1:0] cfg;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      cfg[tenant].enable     = 1'b0;
      cfg[tenant].weight     = DefaultWeight;
      cfg[tenant].limit      = DefaultLimit;
      cfg[tenant].reserve    = DefaultReserve;
      cfg[tenant].xoff_level = DefaultXoffLevel;
    end
    return cfg;
  endfunction

  task automatic reset_model();
    for (int source = 0; source < Sources; source++) begin
      accepted[source].delete();
      rob_outstanding[source] = 0;
      rob_tail[source]        = '0;
      handshake_last[source]  = 1'b0;
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      wait_ref[tenant].delete();
      ready_ref[tenant].delete();
      ordinary[tenant] = 0;
      for (int source = 0; source < Sources; source++) begin
        headroom[tenant][source] = 0;
      end
    end
    for (int entry = 0; entry < Entries; entry++) begin
      entry_owned[entry] = 1'b0;
    end
    expected_ks0.delete();
    for (int slot = 0; slot < GrantToKs0; slot++) begin
      expected_ks0.push_back('{kind: PassNone, tenant: '0, record: '{default: 0}});
    end
    flight.delete();
    last_winner        = Sources - 1;
    allocations        = 0;
    cycles_since_reset = 0;
    shared_free_seen   = ReserveSumMax - Tenants * int'(DefaultReserve);
    headroom_held_seen = 0;
    cycles_since_write = WriteSpacing;
    xoff_last          = '0;
  endtask

  // DRIVE: INPUTS OF ONE CYCLE
  task automatic drive_idle();
    key_tvalid                 = '0;
    rob_ig_full                = '0;
    rob_ig_tail                = '0;
    sched_grant_kind_sc0       = PassNone;
    sched_grant_tenant_sc0     = '0;
    sched_grant_generation_sc0 = 1'b0;
    bm_complete_rb0            = '0;
    regs_tenant_cfg            = default_cfg();
    cfg_target                 = default_cfg();
    complete_now               = 1'b0;
  endtask

  // The BUFFER rules of the register block, with its view of the free shared
  // entries in the cycle of the write.
  task automatic drive_config();
    int tenant;
    int limit;
    int reserve;
    int level;
    int reserves;
    int raise;
    int current;
    int room;
    regs_tenant_cfg = cfg_target;
    cycles_since_write++;
    if (cycles_since_write < WriteSpacing || $urandom_range(99) >= config_write_percent) begin
      return;
    end
    // The register block applies a whole BUFFER write or nothing.
    tenant = pick_tenant(config_tenants);
    current = int'(regs_tenant_cfg[tenant].reserve);
    limit = $urandom_range(LimitMax, LimitMin);
    reserve = ($urandom_range(99) < reserve_change_percent) ? $urandom_range(limit, ReserveMin) :
        current;
    room = shared_free_seen - headroom_held_seen - ReserveRaiseMargin;
    if (room >= 0 && $urandom_range(99) < edge_raise_percent) begin
      // a raise that takes all the room left, or one entry more
      limit   = LimitMax;
      reserve = current + room + $urandom_range(1, 0);
    end
    level = $urandom_range((limit < reserve ? limit : reserve) - 1, 0);
    reserves = reserve_total(regs_tenant_cfg) - current + reserve;
    raise = reserve - current;
    cycles_since_write = 0;
    if (reserve > limit || reserves > ReserveSumMax) begin
      return;
    end
    if (reserve != current && !kb_regs_empty[tenant]) begin
      return;
    end
    if (raise > 0 && raise > room) begin
      cover_raise_refused++;
      return;
    end
    if (raise > 0 && shared_free_seen < ReserveSumMax - reserve_total(regs_tenant_cfg)) begin
      cover_raise_pool_in_use++;
    end
    cfg_target[tenant].limit      = BudgetWidth'(limit);
    cfg_target[tenant].reserve    = BudgetWidth'(reserve);
    cfg_target[tenant].xoff_level = BudgetWidth'(level);
    regs_tenant_cfg               = cfg_target;
  endtask

  // A source that honours xoff starts no key of a tenant whose xoff bit was high
  // in the cycle before.
  task automatic drive_sources();
    logic [TdataChunks*32-1:0] bits;
    logic [       Tenants-1:0] allowed;
    for (int source = 0; source < Sources; source++) begin
      if (key_tvalid[source] && !handshake_last[source]) begin
        continue;
      end
      key_tvalid[source] = 1'b0;
      allowed = source_tenants[source] & (honour_xoff ? ~xoff_last : '1);
      if (allowed != '0 && $urandom_range(99) < source_rate[source]) begin
        for (int chunk = 0; chunk < TdataChunks; chunk++) begin
          bits[chunk*32+:32] = $urandom();
        end
        key_tdata[source] = bits[KeyTdataWidth-1:0];
        key_tdata[source][KeyWidth-1:0] = random_key(pick_tenant(allowed));
        key_tvalid[source] = 1'b1;
      end
    end
  endtask

  task automatic drive_reorder();
    for (int source = 0; source < Sources; source++) begin
      rob_ig_full[source] = rob_outstanding[source] >= rob_capacity[source];
      rob_ig_tail[source] = rob_tail[source];
    end
  endtask

  task automatic drive_scheduler();
    logic [Tenants-1:0] candidates;
    int                 tenant;
    sched_grant_kind_sc0       = PassNone;
    sched_grant_tenant_sc0     = TenantWidth'($urandom());
    sched_grant_generation_sc0 = 1'($urandom());
    if ($urandom_range(99) < sched_update_percent) begin
      sched_grant_kind_sc0 = PassUpdate;
      return;
    end
    if ($urandom_range(99) < sched_idle_percent) begin
      return;
    end
    candidates = (kb_sched_ready_nonempty | kb_sched_wait_nonempty) & sched_tenants;
    if (candidates == '0) begin
      return;
    end
    tenant = pick_tenant(candidates);
    sched_grant_tenant_sc0 = TenantWidth'(tenant);
    if (kb_sched_ready_nonempty[tenant] && (!kb_sched_wait_nonempty[tenant] || $urandom_range(
            99
        ) < sched_next_percent)) begin
      sched_grant_kind_sc0 = PassNext;
    end else begin
      sched_grant_kind_sc0 = PassFirst;
    end
  endtask

  task automatic drive_pipeline();
    int ready_count;
    int pick;
    int index;
    complete_now    = 1'b0;
    bm_complete_rb0 = '0;
    if (flight.size() > 0 && flight[0].ready_cycle <= cycle) begin
      complete_record = flight[0].record;
      void'(flight.pop_front());
      complete_now = 1'b1;
    end
    if (!complete_now) begin
      return;
    end
    complete_record.passes_done++;
    complete_recirculate = complete_record.passes_done < complete_record.passes_total;
    if (complete_recirculate) begin
      complete_record.chain = random_context();
    end
    bm_complete_rb0.valid       = 1'b1;
    bm_complete_rb0.recirculate = complete_recirculate;
    bm_complete_rb0.entry       = EntryWidth'(complete_record.entry);
    bm_complete_rb0.tenant      = complete_record.stored.key.tenant;
    bm_complete_rb0.generation  = complete_record.generation;
    bm_complete_rb0.source      = complete_record.stored.source;
    bm_complete_rb0.rob_slot    = complete_record.stored.rob_slot;
    bm_complete_rb0.chain       = complete_record.chain;
    bm_complete_rb0.result      = random_result();
  endtask

  // SAMPLE: REGISTERED OUTPUTS AGAINST THE REFERENCE
  // Admission flags follow the settings of BudgetCutDelay cycles ago, xoff and
  // the free shared count those of the cycle before.
  task automatic check_state();
    pac_tenant_cfg_t [Tenants-1:0] now;
    bit                            active;
    bit                            expect_xoff;
    int                            shared_free_now;
    int                            report;
    now    = setting_age[1];
    active = cycles_since_reset > 0;
    decide();
    shared_free_now = shared_free_of(now);
    report = shared_free_now < 0 ? 0 : shared_free_now;
    if (active && int'(kb_regs_shared_free) != report) begin
      fail($sformatf("%0d free shared entries reported, expected %0d", kb_regs_shared_free, report
           ));
    end
    if (active && int'(kb_regs_headroom_held) != total_headroom()) begin
      fail($sformatf(
           "%0d headroom keys reported, expected %0d", kb_regs_headroom_held, total_headroom()));
    end
    for (int source = 0; source < Sources; source++) begin
      if (kb_ig_headroom_free[source] != (active && headroom_free_ref[source])) begin
        fail($sformatf(
             "source %0d headroom flag %b with %0d headroom keys",
             source,
             kb_ig_headroom_free[source],
             source_headroom(
                 source
             )
             ));
      end
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      expect_xoff = active && budget_of(now[tenant], ordinary[tenant], shared_free_now) -
          headroom_of(tenant) <= int'(now[tenant].xoff_level);
      if (kb_ig_headroom_ok[tenant] != (active && headroom_ok_ref[tenant])) begin
        fail($sformatf("tenant %0d headroom flag %b with %0d headroom keys", tenant,
                       kb_ig_headroom_ok[tenant], headroom_of(tenant)));
      end
      if (kb_ig_ordinary_ok[tenant] != (active && ordinary_ref[tenant])) begin
        fail($sformatf(
             "tenant %0d ordinary flag %b (ordinary %0d, headroom %0d, limit %0d, reserve %0d, free shared %0d)",
             tenant,
             kb_ig_ordinary_ok[tenant],
             ordinary[tenant],
             headroom_of(
                 tenant
             ),
             setting_age[BudgetCutDelay][tenant].limit,
             setting_age[BudgetCutDelay][tenant].reserve,
             shared_free_admit
             ));
      end
      if (key_xoff[tenant] != expect_xoff) begin
        fail($sformatf(
             "tenant %0d xoff %b, expected %b (ordinary %0d, headroom %0d)",
             tenant,
             key_xoff[tenant],
             expect_xoff,
             ordinary[tenant],
             headroom_of(
                 tenant
             )
             ));
      end
      if (kb_regs_empty[tenant] != (held_of(tenant) == 0)) begin
        fail($sformatf(
             "tenant %0d empty %b with %0d held", tenant, kb_regs_empty[tenant], held_of(tenant)));
      end
      if (kb_sched_wait_nonempty[tenant] != (wait_ref[tenant].size() > 0)) begin
        fail($sformatf(
             "tenant %0d wait flag %b with %0d waiting",
             tenant,
             kb_sched_wait_nonempty[tenant],
             wait_ref[tenant].size()
             ));
      end
      if (kb_sched_ready_nonempty[tenant] != (ready_ref[tenant].size() > 0)) begin
        fail($sformatf(
             "tenant %0d ready flag %b with %0d ready",
             tenant,
             kb_sched_ready_nonempty[tenant],
             ready_ref[tenant].size()
             ));
      end
      // Guaranteed entries, stated on their own
      if (active && headroom_of(
              tenant
          ) == 0 && shared_free_admit >= 0 && ordinary[tenant] <
              int'(setting_age[BudgetCutDelay][tenant].reserve) && ordinary[tenant] <
              int'(setting_age[BudgetCutDelay][tenant].limit) && !kb_ig_ordinary_ok[tenant]) begin
        fail($sformatf(
             "tenant %0d below its reserve (%0d of %0d) without budget",
             tenant,
             ordinary[tenant],
             setting_age[BudgetCutDelay][tenant].reserve
             ));
      end
      if (ordinary[tenant] > int'(now[tenant].limit)) begin
        cover_limit_below_occupancy++;
      end
    end
    if (total_held() > Entries) begin
      fail($sformatf("%0d keys held in %0d entries", total_held(), Entries));
    end
    if (total_held() == Entries) begin
      cover_buffer_full++;
    end
    if (key_xoff != '0) begin
      cover_xoff++;
    end
  endtask

  task automatic check_pass();
    expected_pass_t expected;
    pac_pass_t      pass;
    expected  = expected_ks0.pop_front();
    pass      = '0;
    pass.kind = expected.kind;
    if (expected.kind == PassFirst || expected.kind == PassNext) begin
      pass.tenant     = expected.tenant;
      pass.generation = expected.record.generation;
      pass.source     = expected.record.stored.source;
      pass.rob_slot   = expected.record.stored.rob_slot;
      pass.key        = expected.record.stored.key;
    end
    if (expected.kind == PassFirst) begin
      pass.entry = kb_ks_pass_ks0.entry;
      expected.record.entry = int'(kb_ks_pass_ks0.entry);
      if (entry_owned[expected.record.entry]) begin
        fail($sformatf("first pass in entry %0d, which another key holds", expected.record.entry));
      end
      entry_owned[expected.record.entry] = 1'b1;
    end
    if (expected.kind == PassNext) begin
      pass.entry = EntryWidth'(expected.record.entry);
      pass.chain = expected.record.chain;
    end
    if (kb_ks_pass_ks0 != pass) begin
      fail($sformatf("pass at KS0\n  got      %p\n  expected %p", kb_ks_pass_ks0, pass));
    end
    if (expected.kind == PassUpdate) begin
      cover_update_marker++;
    end
    if (expected.kind == PassFirst || expected.kind == PassNext) begin
      passes_seen++;
      flight.push_back('{record: expected.record, ready_cycle: cycle + PipeLatency});
    end
  endtask

  // SAMPLE: ADMISSION
  task automatic check_ingress();
    logic [Sources-1:0] admissible;
    logic [Tenants-1:0] stall;
    logic [Tenants-1:0] onehot;
    int                 winner;
    int                 tenant;
    bit                 ordinary_head;
    admissible = '0;
    stall      = '0;
    for (int source = 0; source < Sources; source++) begin
      if (accepted[source].size() > 0) begin
        tenant = int'(accepted[source][0].tenant);
        ordinary_head = cycles_since_reset > 0 && ordinary_ref[tenant];
        if (!ordinary_head && !(cycles_since_reset > 0 && headroom_free_ref[source]
            && headroom_ok_ref[tenant])) begin
          stall[tenant] = 1'b1;
          if (!headroom_free_ref[source] || !headroom_ok_ref[tenant]) begin
            cover_headroom_stall++;
          end
        end else if (!rob_ig_full[source]) begin
          admissible[source] = 1'b1;
        end
        if (rob_ig_full[source]) begin
          cover_rob_full++;
        end
      end
    end
    if (stall != '0) begin
      cover_budget_stall++;
    end
    if (ig_regs_stall != stall) begin
      fail($sformatf("stall %h, expected %h", ig_regs_stall, stall));
    end
    if (ig_kb_push_ig1 != (admissible != '0) || ig_rob_alloc_ig1 != ig_kb_push_ig1) begin
      fail($sformatf(
           "push %b alloc %b with admissible heads %b", ig_kb_push_ig1, ig_rob_alloc_ig1, admissible
           ));
      return;
    end
    onehot = ig_kb_push_ig1 ? Tenants'(1) << ig_kb_key_ig1.key.tenant : '0;
    if (ig_kb_tenant_push_ig1 != onehot) begin
      fail($sformatf("one-hot push %h, expected %h", ig_kb_tenant_push_ig1, onehot));
    end
    if (!ig_kb_push_ig1) begin
      return;
    end
    winner = -1;
    for (int offset = 1; offset <= Sources; offset++) begin
      if (winner < 0 && admissible[(last_winner+offset)%Sources]) begin
        winner = (last_winner + offset) % Sources;
      end
    end
    if (int'(ig_kb_key_ig1.source) != winner || int'(ig_rob_source_ig1) != winner) begin
      fail($sformatf("source %0d admitted, round robin expects %0d", ig_kb_key_ig1.source, winner));
      return;
    end
    if (ig_kb_key_ig1.key != accepted[winner][0] || ig_kb_key_ig1.rob_slot != rob_tail[winner]) begin
      fail($sformatf(
           "source %0d pushed tag %h slot %0d, expected tag %h slot %0d",
           winner,
           ig_kb_key_ig1.key.tag,
           ig_kb_key_ig1.rob_slot,
           accepted[winner][0].tag,
           rob_tail[winner]
           ));
    end
    if (ig_kb_headroom_ig1 != !ordinary_ref[int'(accepted[winner][0].tenant)]) begin
      fail($sformatf(
           "source %0d pushed a key of tenant %0d as %s",
           winner,
           accepted[winner][0].tenant,
           ig_kb_headroom_ig1 ? "headroom" : "ordinary"
           ));
    end
    last_winner = winner;
  endtask

  // SAMPLE: APPLY THE EVENTS OF THE CYCLE
  // Conversions come first, then the completion and the push.
  task automatic apply_events();
    int                            tenant;
    int                            source;
    int                            free_list;
    int                            converted;
    bit                            push_now;
    bit                            release_now;
    bit                            recirculate_now;
    int                            push_tenant;
    int                            grant_tenant;
    expected_pass_t                expected;
    pac_tenant_cfg_t [Tenants-1:0] cfg;

    cfg = setting_age[BudgetCutDelay];
    push_now = ig_kb_push_ig1;
    push_tenant = int'(ig_kb_key_ig1.key.tenant);
    release_now = complete_now && !complete_recirculate;
    recirculate_now = complete_now && complete_recirculate;
    grant_tenant = int'(sched_grant_tenant_sc0);
    free_list = Entries - total_held() - ((allocations < Entries) ? Entries - allocations : 0);

    // Coverage, on the state before the cycle
    if (push_now && sched_grant_kind_sc0 == PassFirst && grant_tenant == push_tenant) begin
      cover_wait_append_pop++;
      if (wait_ref[push_tenant].size() == 1) begin
        cover_wait_append_pop_single++;
      end
    end
    if (recirculate_now && sched_grant_kind_sc0 == PassNext
        && grant_tenant == int'(complete_record.stored.key.tenant)) begin
      cover_ready_append_pop++;
      if (ready_ref[grant_tenant].size() == 1) begin
        cover_ready_append_pop_single++;
      end
    end
    if (push_now && release_now && push_tenant == int'(complete_record.stored.key.tenant)) begin
      cover_push_release_same_tenant++;
    end
    if (push_now && release_now && allocations >= Entries) begin
      cover_free_pop_append++;
      if (free_list == 1) begin
        cover_free_pop_append_single++;
      end
    end
    if (push_now && complete_now && (sched_grant_kind_sc0 == PassFirst
        || sched_grant_kind_sc0 == PassNext) && grant_tenant == push_tenant
        && push_tenant == int'(complete_record.stored.key.tenant)) begin
      cover_all_operations_one_tenant++;
    end
    if (push_now && !ig_kb_headroom_ig1 && ordinary[push_tenant] < int'(cfg[push_tenant].reserve)
        && shared_free_admit <= 0) begin
      cover_reserve_admit_pool_full++;
    end
    if (push_now && ig_kb_headroom_ig1) begin
      cover_headroom_push++;
      if (budget_of(cfg[push_tenant], ordinary[push_tenant], shared_free_admit) > 0) begin
        cover_headroom_push_with_budget++;
      end
    end

    // Grant at SC0, taken before this cycle's appends
    expected.kind   = sched_grant_kind_sc0;
    expected.tenant = sched_grant_tenant_sc0;
    expected.record = '{default: 0};
    if (sched_grant_kind_sc0 == PassFirst) begin
      if (wait_ref[grant_tenant].size() == 0) begin
        fail($sformatf("first pass granted to tenant %0d with no waiting key", grant_tenant));
        expected.kind = PassNone;
      end else begin
        waiting_t waiting;
        waiting                      = wait_ref[grant_tenant].pop_front();
        expected.record.stored       = waiting.stored;
        expected.record.headroom     = waiting.headroom;
        expected.record.generation   = sched_grant_generation_sc0;
        expected.record.passes_total = $urandom_range(max_passes, 1);
        expected.record.passes_done  = 0;
      end
    end else if (sched_grant_kind_sc0 == PassNext) begin
      if (ready_ref[grant_tenant].size() == 0) begin
        fail($sformatf("next pass granted to tenant %0d with no ready key", grant_tenant));
        expected.kind = PassNone;
      end else begin
        expected.record = ready_ref[grant_tenant].pop_front();
      end
    end
    expected_ks0.push_back(expected);

    // Conversions
    converted = 0;
    for (int index = 0; index < Tenants; index++) begin
      if (convert_ref[index]) begin
        headroom[index][convert_source_ref[index]]--;
        ordinary[index]++;
        converted++;
        if (release_now && int'(complete_record.stored.key.tenant) == index) begin
          cover_conversion_release++;
        end
      end
    end
    if (converted > 0) begin
      cover_conversion++;
    end
    if (converted > 1) begin
      cover_conversions_together++;
    end

    // Completion at RB0
    if (recirculate_now) begin
      ready_ref[int'(complete_record.stored.key.tenant)].push_back(complete_record);
    end
    if (release_now) begin
      tenant = int'(complete_record.stored.key.tenant);
      source = int'(complete_record.stored.source);
      if (complete_record.headroom && headroom[tenant][source] > 0) begin
        headroom[tenant][source]--;
        cover_headroom_release++;
      end else begin
        ordinary[tenant]--;
      end
      rob_outstanding[source]--;
      entry_owned[complete_record.entry] = 1'b0;
      keys_done++;
    end

    // Push at IG1
    if (push_now) begin
      source = int'(ig_kb_key_ig1.source);
      wait_ref[push_tenant].push_back('{stored: ig_kb_key_ig1, headroom: ig_kb_headroom_ig1});
      if (ig_kb_headroom_ig1) begin
        headroom[push_tenant][source]++;
      end else begin
        ordinary[push_tenant]++;
      end
      rob_outstanding[source]++;
      rob_tail[source] = rob_tail[source] + 1'b1;
      void'(accepted[source].pop_front());
      allocations++;
    end

    // Admission and conversion never take shared entries that are not free, so
    // in the settings of this cycle shared_free ends no lower than zero or than
    // it began.
    if (shared_free_of(cfg) < (shared_free_admit < 0 ? shared_free_admit : 0)) begin
      fail($sformatf(
           "free shared entries fell from %0d to %0d", shared_free_admit, shared_free_of(cfg)));
    end

    // Handshakes at the ports
    for (int port = 0; port < Sources; port++) begin
      handshake_last[port] = key_tvalid[port] && key_tready[port];
      if (handshake_last[port]) begin
        accepted[port].push_back(pac_key_t'(key_tdata[port][KeyWidth-1:0]));
        keys_accepted++;
      end
    end
  endtask

  // ONE CYCLE
  bit reset_request;
  int reset_hold;

  task automatic step();
    @(posedge clk);
    #DriveDelay;
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "TEST FAILED tb_key_buffer: watchdog after %0d cycles", cycle);
    end

    if (reset_request) begin
      reset_request = 1'b0;
      reset_hold    = 3;
      if (total_held() > 0) begin
        cover_reset_with_keys++;
      end
    end
    if (reset_hold > 0) begin
      reset_hold--;
      rst_n = 1'b0;
      drive_idle();
    end else begin
      rst_n = 1'b1;
      drive_config();
      drive_sources();
      drive_reorder();
      drive_scheduler();
      drive_pipeline();
    end

    #SampleDelay;
    if (!rst_n) begin
      if (key_tready != '0 || key_xoff != '0 || kb_ig_ordinary_ok != '0
          || kb_ig_headroom_free != '0 || kb_ig_headroom_ok != '0 || ig_kb_push_ig1) begin
        fail("ports active in reset");
      end
      reset_model();
    end else begin
      check_state();
      check_pass();
      check_ingress();
      apply_events();
      cycles_since_reset++;
      xoff_last = key_xoff;
    end
    for (int age = SettingAges - 1; age > 1; age--) begin
      setting_age[age] = setting_age[age-1];
    end
    setting_age[1] = regs_tenant_cfg;
    shared_free_seen = int'(kb_regs_shared_free);
    headroom_held_seen = int'(kb_regs_headroom_held);
  endtask

  // PHASES
  task automatic set_defaults();
    for (int source = 0; source < Sources; source++) begin
      source_rate[source]    = 50;
      source_tenants[source] = '1;
      rob_capacity[source]   = RobSlots;
    end
    honour_xoff            = 1'b0;
    sched_idle_percent     = 10;
    sched_update_percent   = 5;
    sched_next_percent     = 80;
    sched_tenants          = '1;
    max_passes             = MaxChain;
    config_write_percent   = 0;
    config_tenants         = '1;
    reserve_change_percent = 25;
    edge_raise_percent     = 0;
  endtask

  task automatic run(input string name, input int cycles);
    longint start_accepted = keys_accepted;
    longint start_done = keys_done;
    for (int count = 0; count < cycles; count++) begin
      step();
    end
    $display("phase %s: %0d cycles, %0d keys accepted, %0d done", name, cycles,
             keys_accepted - start_accepted, keys_done - start_done);
  endtask

  task automatic drain();
    int idle = 0;
    for (int source = 0; source < Sources; source++) begin
      source_rate[source] = 0;
    end
    sched_idle_percent   = 0;
    sched_update_percent = 0;
    sched_tenants        = '1;
    config_write_percent = 0;
    for (int source = 0; source < Sources; source++) begin
      rob_capacity[source] = RobSlots;
    end
    while (idle < 8) begin
      step();
      idle = (total_held() == 0 && key_tvalid == '0) ? idle + 1 : 0;
      for (int source = 0; source < Sources; source++) begin
        if (accepted[source].size() > 0) begin
          idle = 0;
        end
      end
    end
    if (kb_sched_wait_nonempty != '0 || kb_sched_ready_nonempty != '0 || kb_regs_empty != '1
        || flight.size() != 0) begin
      fail("buffer not empty after the drain");
    end
    $display("phase %s: done at cycle %0d", "drain", cycle);
  endtask

  task automatic require(input string name, input longint count);
    $display("  %s: %0d", name, count);
    if (count == 0) begin
      fail($sformatf("case never reached: %s", name));
    end
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_key_buffer seed %0d, %s", seed, IsV6 ? "V6" : "V4");

    cycle         = 0;
    error_count   = 0;
    next_tag      = '0;
    keys_accepted = 0;
    keys_done     = 0;
    passes_seen   = 0;
    reset_request = 1'b0;
    reset_hold    = 0;
    for (int age = 0; age < SettingAges; age++) begin
      setting_age[age] = default_cfg();
    end
    key_tdata = '0;
    drive_idle();

    // Give the asynchronous reset an edge before the first clock, whatever
    // the flops start from.
    rst_n = 1'b1;
    #DriveDelay;
    rst_n = 1'b0;
    set_defaults();
    reset_model();
    reset_hold = 3;

    // Mixed traffic at the reset configuration
    run("random", 3000);

    // Small reorder buffers and register writes
    for (int source = 0; source < Sources; source++) begin
      rob_capacity[source] = (source < 2) ? $urandom_range(8, 1) : RobSlots;
    end
    config_write_percent = 5;
    for (int round = 0; round < 8; round++) begin
      sched_tenants = 16'($urandom()) | 16'h1;
      run("config", 500);
    end
    set_defaults();
    drain();
    cfg_target = default_cfg();

    // Two flooding tenants fill the shared pool while the others keep their reserve
    set_defaults();
    cfg_target[0].limit = BudgetWidth'(LimitMax);
    cfg_target[1].limit = BudgetWidth'(LimitMax);
    source_tenants[0]   = 16'h0001;
    source_tenants[1]   = 16'h0002;
    source_tenants[2]   = 16'hfffc;
    source_tenants[3]   = 16'hfffc;
    source_rate[0]      = 90;
    source_rate[1]      = 90;
    sched_tenants       = 16'hfffc;
    sched_idle_percent  = 40;
    run("guarantee", 3000);
    sched_tenants = '1;
    run("guarantee", 1000);
    drain();

    // Idle tenants raise and cut their reserves while the flooding tenants use the pool
    cfg_target = default_cfg();
    set_defaults();
    cfg_target[0].limit    = BudgetWidth'(LimitMax);
    cfg_target[1].limit    = BudgetWidth'(LimitMax);
    source_tenants[0]      = 16'h0001;
    source_tenants[1]      = 16'h0002;
    source_tenants[2]      = 16'h00fc;
    source_tenants[3]      = 16'h00fc;
    config_tenants         = 16'hff00;
    config_write_percent   = 30;
    reserve_change_percent = 80;
    edge_raise_percent     = 40;
    for (int round = 0; round < 12; round++) begin
      source_rate[0] = (round % 3 == 0) ? 90 : 30 * (round % 3);
      source_rate[1] = source_rate[0];
      sched_tenants  = (round % 2 == 0) ? 16'hfffc : '1;
      run("raise", 600);
    end
    drain();
    cfg_target = default_cfg();

    // Every tenant at the top limit and a slow scheduler keep the buffer full
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      cfg_target[tenant].limit = BudgetWidth'(LimitMax);
    end
    set_defaults();
    source_rate[0]       = 100;
    source_rate[1]       = 100;
    source_rate[2]       = 100;
    source_rate[3]       = 100;
    sched_idle_percent   = 55;
    sched_update_percent = 0;
    run("full", 4000);
    sched_idle_percent = 45;
    run("full", 3000);
    drain();

    // Senders that honour xoff, with limits cut and raised under them
    cfg_target = default_cfg();
    set_defaults();
    honour_xoff            = 1'b1;
    source_rate[0]         = 100;
    source_rate[1]         = 100;
    source_rate[2]         = 100;
    source_rate[3]         = 100;
    source_tenants[0]      = 16'h000f;
    source_tenants[1]      = 16'h00f3;
    source_tenants[2]      = 16'h0f03;
    source_tenants[3]      = 16'hf003;
    sched_idle_percent     = 30;
    config_write_percent   = 20;
    reserve_change_percent = 10;
    run("honoured", 4000);
    drain();

    // One tenant on every source, so list operations meet
    cfg_target = default_cfg();
    cfg_target[5].limit = BudgetWidth'(LimitMax);
    set_defaults();
    for (int source = 0; source < Sources; source++) begin
      source_tenants[source] = 16'h0020;
      source_rate[source]    = 70;
    end
    sched_idle_percent = 15;
    sched_next_percent = 50;
    run("collision", 4000);

    // Reset in mid traffic, twice, then carry on
    set_defaults();
    config_write_percent = 2;
    run("reset", 700);
    reset_request = 1'b1;
    run("reset", 900);
    reset_request = 1'b1;
    run("reset", 1500);
    drain();

    $display("cases reached:");
    require("wait append and pop", cover_wait_append_pop);
    require("wait append and pop, one entry", cover_wait_append_pop_single);
    require("ready append and pop", cover_ready_append_pop);
    require("ready append and pop, one entry", cover_ready_append_pop_single);
    require("push and release, one tenant", cover_push_release_same_tenant);
    require("free list pop and append", cover_free_pop_append);
    require("free list pop and append, one entry", cover_free_pop_append_single);
    require("all operations, one tenant", cover_all_operations_one_tenant);
    require("budget stall", cover_budget_stall);
    require("stall with headroom taken", cover_headroom_stall);
    require("xoff", cover_xoff);
    require("reorder buffer full", cover_rob_full);
    require("reserve admitted, pool used up", cover_reserve_admit_pool_full);
    require("limit below occupancy", cover_limit_below_occupancy);
    require("buffer full", cover_buffer_full);
    require("reset with keys held", cover_reset_with_keys);
    require("update marker", cover_update_marker);
    require("reserve raise refused for shared room", cover_raise_refused);
    require("reserve raised with the pool in use", cover_raise_pool_in_use);
    require("headroom admission", cover_headroom_push);
    require("headroom admission behind a headroom key", cover_headroom_push_with_budget);
    require("source headroom taken", cover_source_headroom_full);
    require("tenant headroom keys taken", cover_tenant_headroom_full);
    require("conversion", cover_conversion);
    require("conversions of several tenants", cover_conversions_together);
    require("conversion short of shared entries", cover_conversion_contended);
    require("conversion and release, one tenant", cover_conversion_release);
    require("headroom key released", cover_headroom_release);
    $display("%0d keys accepted, %0d done, %0d passes, %0d cycles", keys_accepted, keys_done,
             passes_seen, cycle);

    if (error_count != 0) begin
      $fatal(1, "TEST FAILED tb_key_buffer: %0d errors", error_count);
    end
    $display("TEST PASSED tb_key_buffer");
    $finish;
  end

endmodule
