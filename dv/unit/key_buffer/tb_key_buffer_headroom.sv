// Unit testbench of admission with headroom, conversion, flow-off and delayed budget cuts.
package tb_key_buffer_headroom_pkg;
  import pac_pkg::*;

  // HYPOTHESES
  // The specification leaves free which headroom key of a tenant converts,
  // and whether a conversion in the three cycles after a BUFFER change is
  // judged with the delayed or the current settings. Headroom keys of one
  // tenant and source form a group, and a hypothesis counts the conversions
  // in each group that no release has used up yet. The model follows every
  // hypothesis that the outputs seen so far allow, and fails when none is left.
  class hypothesis;
    int converted[Tenants][Sources];
    bit current_conversion;
    logic [Tenants-1:0] xoff_next;

    function hypothesis copy();
      hypothesis twin;
      twin = new();
      twin.converted = converted;
      twin.current_conversion = current_conversion;
      twin.xoff_next = xoff_next;
      return twin;
    endfunction

    function bit same(hypothesis other);
      if (current_conversion != other.current_conversion) return 1'b0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        for (int source = 0; source < Sources; source++) begin
          if (converted[tenant][source] != other.converted[tenant][source]) return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

  // Reference arithmetic, kept in class methods with the model state passed in. Verilator copies a
  // module function into every unrolled tenant and source loop that calls it. The class sits in a
  // package because one declared inside the module keeps Verilator from flattening the module.
  class headroom_reference;
    // Headroom and ordinary key counts of one hypothesis
    static function void tally(input hypothesis h, const ref int group_live[Tenants][Sources],
                               const ref int live_count[Tenants], ref int tally_head[Tenants],
                               ref int tally_occ[Tenants], ref int tally_source[Sources]);
      int held;
      for (int tenant = 0; tenant < Tenants; tenant++) tally_head[tenant] = 0;
      for (int source = 0; source < Sources; source++) tally_source[source] = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        for (int source = 0; source < Sources; source++) begin
          held = group_live[tenant][source] - h.converted[tenant][source];
          tally_head[tenant] += held;
          tally_source[source] += held;
        end
      end
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        tally_occ[tenant] = live_count[tenant] - tally_head[tenant];
      end
    endfunction

    // Straight from the rules: shared_free and the budget of a tenant for the ordinary key counts
    static function int shared_free_of(input pac_tenant_cfg_t [Tenants-1:0] cfg,
                                       input int ordinary_entries,
                                       const ref int tally_occ[Tenants]);
      int reserves;
      int used;
      reserves = 0;
      used = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        reserves += int'(cfg[tenant].reserve);
        if (tally_occ[tenant] > int'(cfg[tenant].reserve)) begin
          used += tally_occ[tenant] - int'(cfg[tenant].reserve);
        end
      end
      return ordinary_entries - reserves - used;
    endfunction

    static function int budget_of(input pac_tenant_cfg_t setting, input int occupancy,
                                  input int shared_free);
      int limit_room;
      int reserve_left;
      int result;
      limit_room   = int'(setting.limit) - occupancy;
      reserve_left = int'(setting.reserve) - occupancy;
      if (reserve_left < 0) reserve_left = 0;
      result = reserve_left + shared_free;
      if (limit_room < result) result = limit_room;
      return result < 0 ? 0 : result;
    endfunction

    // Conversions go first, in tenant order. A tenant at or above its reserve takes one free shared
    // entry, so a later tenant sees the pool less the entries taken before it, and admission sees
    // the counts after all of them.
    static function void fill_budgets(input pac_tenant_cfg_t [Tenants-1:0] convert_cfg,
                                      input pac_tenant_cfg_t [Tenants-1:0] admit_cfg,
                                      input int ordinary_entries, const ref int tally_head[Tenants],
                                      ref int tally_occ[Tenants], ref int budget_convert[Tenants],
                                      ref int budget_admit[Tenants],
                                      output logic [Tenants-1:0] convert, output bit order_denied);
      int free_admit;
      int pool;
      int pool_start;
      int occ_start  [Tenants];

      // Conversions
      pool_start = shared_free_of(convert_cfg, ordinary_entries, tally_occ);
      pool = pool_start;
      convert = '0;
      order_denied = 1'b0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        budget_convert[tenant] = budget_of(convert_cfg[tenant], tally_occ[tenant], pool);
        if (tally_head[tenant] == 0) continue;
        if (budget_convert[tenant] > 0) begin
          convert[tenant] = 1'b1;
          if (tally_occ[tenant] >= int'(convert_cfg[tenant].reserve)) pool--;
        end else if (pool_start > 0 && tally_occ[tenant] < int'(convert_cfg[tenant].limit)) begin
          order_denied = 1'b1;
        end
      end

      // Admission after the conversions
      occ_start = tally_occ;
      for (int tenant = 0; tenant < Tenants; tenant++) tally_occ[tenant] += int'(convert[tenant]);
      free_admit = shared_free_of(admit_cfg, ordinary_entries, tally_occ);
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        budget_admit[tenant] = budget_of(admit_cfg[tenant], tally_occ[tenant], free_admit);
      end
      tally_occ = occ_start;
    endfunction

    // Flow-off after the events of a cycle, with the settings of that cycle
    static function logic [Tenants-1:0] xoff_after(
        input pac_tenant_cfg_t [Tenants-1:0] cfg, input int ordinary_entries,
        const ref int tally_head[Tenants], const ref int tally_occ[Tenants]);
      logic [Tenants-1:0] xoff;
      int free_now;
      free_now = shared_free_of(cfg, ordinary_entries, tally_occ);
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        xoff[tenant] = budget_of(cfg[tenant], tally_occ[tenant], free_now) - tally_head[tenant] <=
            int'(cfg[tenant].xoff_level);
      end
      return xoff;
    endfunction
  endclass
endpackage

module tb_key_buffer_headroom;
  import pac_pkg::*;
  import tb_key_buffer_headroom_pkg::*;

  // Model arithmetic is done in int, and the checkers sample the reset both ways.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off SYNCASYNCNET */

  localparam int ClockHalf = 5;
  localparam int DriveDelay = 1;
  localparam int SampleDelay = 6;
  localparam int WatchdogCycles = 150000;
  localparam int ErrorLimit = 20;
  localparam int PipeLatency = Ks0ToIx0 + Ix0ToBk0 + Bk0ToRb0;  // KS0 to RB0
  localparam int TdataChunks = (KeyTdataWidth + 31) / 32;
  localparam int ContextChunks = ($bits(pac_context_t) + 31) / 32;
  localparam int ResultChunks = ($bits(pac_result_t) + 31) / 32;
  localparam int HypothesisLimit = 128;
  localparam int WriteSpacing = 4;

  // ADMISSION RULES
  localparam int BufferEntries = 128;
  localparam int HeadroomPerSourceRule = 3;
  localparam int HeadroomPerTenantRule = 3;  // over all sources
  localparam int OrdinaryEntries = BufferEntries - Sources * HeadroomPerSourceRule;
  localparam int CutDelay = 3;  // cycles from a BUFFER change to admission
  localparam int RaiseMargin = 4;
  localparam int LimitLow = 4;
  localparam int LimitHigh = 28;
  localparam int ReserveLow = 4;
  localparam int SliceKeys = 2;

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
      .clk(clk),
      .rst_n(rst_n),
      .regs_tenant_cfg(regs_tenant_cfg),
      .regs_kb_reserve_sum       (BudgetWidth'(
          regs_tenant_cfg[0].reserve + regs_tenant_cfg[1].reserve + regs_tenant_cfg[2].reserve
          + regs_tenant_cfg[3].reserve + regs_tenant_cfg[4].reserve + regs_tenant_cfg[5].reserve
          + regs_tenant_cfg[6].reserve + regs_tenant_cfg[7].reserve + regs_tenant_cfg[8].reserve
          + regs_tenant_cfg[9].reserve + regs_tenant_cfg[10].reserve + regs_tenant_cfg[11].reserve
          + regs_tenant_cfg[12].reserve + regs_tenant_cfg[13].reserve + regs_tenant_cfg[14].reserve
          + regs_tenant_cfg[15].reserve
      )),
      .ig_kb_push_ig1(ig_kb_push_ig1),
      .ig_kb_key_ig1(ig_kb_key_ig1),
      .ig_kb_tenant_push_ig1(ig_kb_tenant_push_ig1),
      .ig_kb_headroom_ig1(ig_kb_headroom_ig1),
      .kb_ig_ordinary_ok(kb_ig_ordinary_ok),
      .kb_ig_headroom_free(kb_ig_headroom_free),
      .kb_ig_headroom_ok(kb_ig_headroom_ok),
      .key_xoff(key_xoff),
      .kb_sched_ready_nonempty(kb_sched_ready_nonempty),
      .kb_sched_wait_nonempty(kb_sched_wait_nonempty),
      .sched_grant_kind_sc0(sched_grant_kind_sc0),
      .sched_grant_tenant_sc0(sched_grant_tenant_sc0),
      .sched_grant_generation_sc0(sched_grant_generation_sc0),
      .kb_ks_pass_ks0(kb_ks_pass_ks0),
      .bm_complete_rb0(bm_complete_rb0),
      .kb_regs_empty(kb_regs_empty),
      .kb_regs_shared_free(kb_regs_shared_free),
      .kb_regs_headroom_held()
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #ClockHalf clk = ~clk;
  end

  // HYPOTHESES STILL OPEN
  hypothesis hypotheses[$];

  // KEY STATES
  typedef enum int {
    KeyWaiting,
    KeyGranted,
    KeyInFlight,
    KeyReady
  } key_state_e;

  typedef struct {
    int        tag;
    pac_pass_t pass;
    int        ready_cycle;
  } flight_t;

  typedef struct {
    pac_pass_kind_e         kind;
    logic [TenantWidth-1:0] tenant;
    logic                   generation;
  } grant_t;

  // REFERENCE STATE
  pac_key_t accepted[Sources][$];  // in the register slice, oldest first
  pac_key_t key_value[int];
  pac_stored_key_t key_stored[int];
  bit key_headroom[int];  // admitted as a headroom key
  int group_live[Tenants][Sources];  // live keys admitted as headroom keys
  key_state_e key_state[int];
  int key_passes_left[int];
  pac_context_t key_chain[int];
  int entry_owner[Entries];
  int live_count[Tenants];
  int wait_count[Tenants];
  int ready_count[Tenants];
  grant_t grants[$];
  flight_t flight[$];
  int rob_outstanding[Sources];
  logic [RobSlotWidth-1:0] rob_tail[Sources];
  bit handshake_last[Sources];
  logic [Tenants-1:0] xoff_seen;
  int shared_free_seen;
  pac_tenant_cfg_t [Tenants-1:0] cfg_history[CutDelay+2];  // index 0 is the current cycle
  pac_tenant_cfg_t [Tenants-1:0] cfg_target;
  int cycles_since_write;
  int next_tag;

  // Scratch of the hypothesis being judged
  int tally_head[Tenants];
  int tally_occ[Tenants];
  int tally_source[Sources];
  int budget_admit[Tenants];
  int budget_convert[Tenants];
  bit order_denied;  // a conversion held back by lower tenants taking the free shared entries

  // Per-cycle judgement, merged over the surviving hypotheses
  logic [Sources-1:0] admissible_seen;
  int others_admitted[Sources];
  bit complete_now;
  bit complete_recirculate;
  flight_t complete_item;

  // SETTINGS OF THE CURRENT PHASE
  int source_rate[Sources];
  logic [Tenants-1:0] source_tenants[Sources];
  bit source_honours[Sources];
  int rob_capacity[Sources];
  int sched_idle_percent;
  int sched_update_percent;
  int sched_next_percent;
  logic [Tenants-1:0] sched_tenants;
  int max_passes;
  int config_write_percent;
  logic [Tenants-1:0] config_tenants;  // BUFFER writes go to these tenants
  int claimer;  // the one tenant allowed a reserve below its limit, -1 for none
  int claimer_limit_max;
  int reserve_raise_percent;

  // BOOKKEEPING
  int cycle;
  int error_count;
  int keys_accepted;
  int keys_admitted;
  int keys_done;
  int cycles_since_reset;
  int hypothesis_peak;
  int hypotheses_dropped;
  int stall_loose_cycles;
  int stall_strict_cycles;
  int interpretation_seen[2];

  // CASES REACHED
  int cover_headroom_admit;
  int cover_ordinary_admit;
  int cover_conversion;
  int cover_conversion_with_new_key;
  int cover_headroom_release;
  int cover_source_headroom_full;
  int cover_stall;
  int cover_xoff;
  int cover_xoff_from_headroom;
  int cover_rob_full;
  int cover_minimum_pool_empty;
  int cover_limit_cut_delay;
  int cover_reserve_cut_delay;
  int cover_limit_cut_xoff;
  int cover_reserve_raise_xoff;
  int cover_reset_with_keys;
  int cover_several_sources_headroom;
  int cover_conversions_together;
  int cover_conversion_order;

  // CHECK REPORTING
  task automatic fail(input string message);
    error_count++;
    $error("cycle %0d: %s", cycle, message);
    if (error_count >= ErrorLimit) begin
      $fatal(1, "TEST FAILED tb_key_buffer_headroom: %0d errors", error_count);
    end
  endtask

  // RANDOM DATA
  function automatic pac_context_t random_context();
    logic [ContextChunks*32-1:0] bits;
    /*verilator unroll_disable*/
    for (int chunk = 0; chunk < ContextChunks; chunk++) bits[chunk*32+:32] = $urandom();
    return pac_context_t'(bits[$bits(pac_context_t)-1:0]);
  endfunction

  function automatic pac_result_t random_result();
    logic [ResultChunks*32-1:0] bits;
    /*verilator unroll_disable*/
    for (int chunk = 0; chunk < ResultChunks; chunk++) bits[chunk*32+:32] = $urandom();
    return pac_result_t'(bits[$bits(pac_result_t)-1:0]);
  endfunction

  function automatic int pick_tenant(input logic [Tenants-1:0] mask);
    int choice;
    int seen;
    choice = $urandom_range($countones(mask) - 1, 0);
    seen   = 0;
    /*verilator unroll_disable*/
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (mask[tenant]) begin
        if (seen == choice) return tenant;
        seen++;
      end
    end
    return 0;
  endfunction

  // ADMISSION FORMULAS
  function automatic void tally(input hypothesis h);
    headroom_reference::tally(h, group_live, live_count, tally_head, tally_occ, tally_source);
  endfunction

  function automatic int shared_free_of(input pac_tenant_cfg_t [Tenants-1:0] cfg);
    return headroom_reference::shared_free_of(cfg, OrdinaryEntries, tally_occ);
  endfunction

  function automatic int budget_of(input int tenant, input pac_tenant_cfg_t [Tenants-1:0] cfg,
                                   input int shared_free);
    return headroom_reference::budget_of(cfg[tenant], tally_occ[tenant], shared_free);
  endfunction

  task automatic fill_budgets(input hypothesis h, output logic [Tenants-1:0] convert);
    tally(h);
    headroom_reference::fill_budgets(h.current_conversion ? cfg_history[0] : cfg_history[CutDelay],
                                     cfg_history[CutDelay], OrdinaryEntries, tally_head, tally_occ,
                                     budget_convert, budget_admit, convert, order_denied);
  endtask

  function automatic logic [Tenants-1:0] xoff_after(input hypothesis h);
    tally(h);
    return headroom_reference::xoff_after(cfg_history[0], OrdinaryEntries, tally_head, tally_occ);
  endfunction

  // MODEL RESET
  function automatic pac_tenant_cfg_t [Tenants-1:0] default_cfg();
    pac_tenant_cfg_t [Tenants-1:0] cfg;
    /*verilator unroll_disable*/
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      cfg[tenant].enable     = 1'b0;
      cfg[tenant].weight     = 8'd1;
      cfg[tenant].limit      = 8'd24;
      cfg[tenant].reserve    = 8'd4;
      cfg[tenant].xoff_level = 8'd3;
    end
    return cfg;
  endfunction

  task automatic reset_model();
    hypothesis h;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      accepted[source].delete();
      rob_outstanding[source] = 0;
      rob_tail[source] = '0;
      handshake_last[source] = 1'b0;
      others_admitted[source] = 0;
    end
    /*verilator unroll_disable*/
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      live_count[tenant]  = 0;
      wait_count[tenant]  = 0;
      ready_count[tenant] = 0;
      /*verilator unroll_disable*/
      for (int source = 0; source < Sources; source++) group_live[tenant][source] = 0;
    end
    key_headroom.delete();
    /*verilator unroll_disable*/
    for (int entry = 0; entry < Entries; entry++) entry_owner[entry] = -1;
    key_value.delete();
    key_stored.delete();
    key_state.delete();
    key_passes_left.delete();
    key_chain.delete();
    grants.delete();
    /*verilator unroll_disable*/
    for (int slot = 0; slot < GrantToKs0; slot++) begin
      grants.push_back('{kind: PassNone, tenant: '0, generation: 1'b0});
    end
    flight.delete();
    hypotheses.delete();
    /*verilator unroll_disable*/
    for (int choice = 0; choice < 2; choice++) begin
      h = new();
      /*verilator unroll_disable*/
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        /*verilator unroll_disable*/
        for (int source = 0; source < Sources; source++) h.converted[tenant][source] = 0;
      end
      h.current_conversion = choice[0];
      h.xoff_next = '0;
      hypotheses.push_back(h);
    end
    /*verilator unroll_disable*/
    for (int age = 0; age < CutDelay + 2; age++) cfg_history[age] = default_cfg();
    cfg_target = default_cfg();
    xoff_seen = '0;
    shared_free_seen = OrdinaryEntries - Tenants * 4;
    cycles_since_write = WriteSpacing;
    cycles_since_reset = 0;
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
    complete_now               = 1'b0;
  endtask

  // The register block takes a whole BUFFER write or refuses it, by the write rules.
  function automatic bit buffer_write_legal(input int tenant, input int limit, input int reserve,
                                            input int level);
    int reserves;
    int raise;
    if (limit < LimitLow || limit > LimitHigh) return 1'b0;
    if (reserve < ReserveLow || reserve > limit) return 1'b0;
    if (level >= limit || level >= reserve) return 1'b0;
    reserves = 0;
    /*verilator unroll_disable*/
    for (int other = 0; other < Tenants; other++) begin
      reserves += (other == tenant) ? reserve : int'(cfg_target[other].reserve);
    end
    if (reserves > OrdinaryEntries) return 1'b0;
    raise = reserve - int'(cfg_target[tenant].reserve);
    if (raise != 0 && !kb_regs_empty[tenant]) return 1'b0;
    if (raise > 0 && raise > shared_free_seen - RaiseMargin) return 1'b0;
    return 1'b1;
  endfunction

  task automatic write_buffer(input int tenant, input int limit, input int reserve,
                              input int level);
    cfg_target[tenant].limit = BudgetWidth'(limit);
    cfg_target[tenant].reserve = BudgetWidth'(reserve);
    cfg_target[tenant].xoff_level = BudgetWidth'(level);
    cycles_since_write = 0;
  endtask

  task automatic drive_config();
    int tenant;
    int limit;
    int reserve;
    int level;
    cycles_since_write++;
    if (cycles_since_write >= WriteSpacing && config_tenants != '0 && $urandom_range(
            99
        ) < config_write_percent) begin
      tenant = pick_tenant(config_tenants);
      if (tenant == claimer) begin
        limit = $urandom_range(claimer_limit_max, LimitLow);
        reserve = kb_regs_empty[tenant] ? $urandom_range(limit, ReserveLow) :
            int'(cfg_target[tenant].reserve);
      end else if ($urandom_range(99) < reserve_raise_percent || kb_regs_empty[tenant]) begin
        // Others keep their reserve at their limit, so only the claimer uses the shared pool.
        limit   = $urandom_range(12, LimitLow);
        reserve = limit;
      end else begin
        limit   = int'(cfg_target[tenant].limit);
        reserve = int'(cfg_target[tenant].reserve);
      end
      level = $urandom_range((limit < reserve ? limit : reserve) - 1, 0);
      if (buffer_write_legal(tenant, limit, reserve, level)) begin
        write_buffer(tenant, limit, reserve, level);
      end
    end
    regs_tenant_cfg = cfg_target;
  endtask

  task automatic drive_sources();
    logic [TdataChunks*32-1:0] bits;
    logic [Tenants-1:0] allowed;
    pac_key_t key;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      if (key_tvalid[source] && !handshake_last[source]) continue;
      key_tvalid[source] = 1'b0;
      allowed = source_tenants[source];
      if (source_honours[source]) allowed &= ~xoff_seen;
      if (allowed == '0 || $urandom_range(99) >= source_rate[source]) continue;
      if (key_value.exists(next_tag)) continue;
      /*verilator unroll_disable*/
      for (int chunk = 0; chunk < TdataChunks; chunk++) bits[chunk*32+:32] = $urandom();
      key_tdata[source] = bits[KeyTdataWidth-1:0];
      key = pac_key_t'(bits[KeyWidth-1:0]);
      key.tenant = TenantWidth'(pick_tenant(allowed));
      key.tag = TagWidth'(next_tag);
      next_tag = (next_tag + 1) % (1 << TagWidth);
      key_tdata[source][KeyWidth-1:0] = key;
      key_tvalid[source] = 1'b1;
    end
  endtask

  task automatic drive_reorder();
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      rob_ig_full[source] = rob_outstanding[source] >= rob_capacity[source];
      rob_ig_tail[source] = rob_tail[source];
    end
  endtask

  task automatic drive_scheduler();
    logic [Tenants-1:0] candidates;
    int tenant;
    sched_grant_kind_sc0 = PassNone;
    sched_grant_tenant_sc0 = TenantWidth'($urandom());
    sched_grant_generation_sc0 = 1'($urandom());
    if ($urandom_range(99) < sched_update_percent) begin
      sched_grant_kind_sc0 = PassUpdate;
      return;
    end
    if ($urandom_range(99) < sched_idle_percent) return;
    candidates = (kb_sched_ready_nonempty | kb_sched_wait_nonempty) & sched_tenants;
    if (candidates == '0) return;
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

  // The pipeline from KS0 to RB0 never stalls, so every pass completes in
  // order, PipeLatency cycles after it left.
  task automatic drive_pipeline();
    complete_now = 1'b0;
    bm_complete_rb0 = '0;
    if (flight.size() == 0 || flight[0].ready_cycle > cycle) return;
    complete_item = flight.pop_front();
    complete_now  = 1'b1;
    key_passes_left[complete_item.tag]--;
    complete_recirculate = key_passes_left[complete_item.tag] > 0;
    bm_complete_rb0.valid = 1'b1;
    bm_complete_rb0.recirculate = complete_recirculate;
    bm_complete_rb0.entry = complete_item.pass.entry;
    bm_complete_rb0.tenant = complete_item.pass.tenant;
    bm_complete_rb0.generation = complete_item.pass.generation;
    bm_complete_rb0.source = complete_item.pass.source;
    bm_complete_rb0.rob_slot = complete_item.pass.rob_slot;
    if (complete_recirculate) key_chain[complete_item.tag] = random_context();
    bm_complete_rb0.chain  = key_chain[complete_item.tag];
    bm_complete_rb0.result = random_result();
  endtask

  // SAMPLE: PASSES AT KS0
  task automatic check_pass();
    grant_t    grant;
    pac_pass_t pass;
    int        tag;
    grant = grants.pop_front();
    pass  = kb_ks_pass_ks0;
    if (pass.kind != grant.kind) begin
      fail($sformatf("pass kind %s at KS0, granted %s", pass.kind.name(), grant.kind.name()));
      return;
    end
    if (grant.kind == PassFirst) begin
      tag = int'(pass.key.tag);
      if (!key_state.exists(
              tag
          ) || key_state[tag] != KeyWaiting || key_value[tag].tenant != grant.tenant) begin
        fail($sformatf(
             "first pass of tenant %0d carries tag %h, not a waiting key of the tenant",
             grant.tenant,
             pass.key.tag
             ));
        return;
      end
      if (pass.key != key_value[tag] || pass.source != key_stored[tag].source
          || pass.rob_slot != key_stored[tag].rob_slot || pass.tenant != grant.tenant
          || pass.generation != grant.generation) begin
        fail($sformatf(
             "first pass of tag %h\n  got      %p\n  expected key %p", tag, pass, key_stored[tag]));
      end
      if (entry_owner[pass.entry] >= 0) begin
        fail($sformatf(
             "first pass of tag %h in entry %0d, held by tag %h",
             tag,
             pass.entry,
             entry_owner[pass.entry]
             ));
      end
      entry_owner[pass.entry] = tag;
      key_state[tag] = KeyInFlight;
      key_passes_left[tag] = $urandom_range(max_passes, 1);
      key_chain[tag] = '0;
    end else if (grant.kind == PassNext) begin
      tag = entry_owner[pass.entry];
      if (tag < 0 || !key_state.exists(
              tag
          ) || key_state[tag] != KeyReady || key_value[tag].tenant != grant.tenant) begin
        fail($sformatf(
             "next pass of tenant %0d from entry %0d, which holds no ready key",
             grant.tenant,
             pass.entry
             ));
        return;
      end
      if (pass.key != key_value[tag] || pass.chain != key_chain[tag]) begin
        fail($sformatf("next pass of tag %h carries key %p chain %p", tag, pass.key, pass.chain));
      end
      key_state[tag] = KeyInFlight;
    end else begin
      return;
    end
    flight.push_back('{tag: tag, pass: pass, ready_cycle: cycle + PipeLatency});
  endtask

  // SAMPLE: OUTPUTS THAT FOLLOW THE KEY COUNTS
  task automatic check_counts();
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      if (key_tready[source] != (accepted[source].size() < SliceKeys)) begin
        fail($sformatf(
             "source %0d tready %b with %0d keys in its slice",
             source,
             key_tready[source],
             accepted[source].size()
             ));
      end
    end
    /*verilator unroll_disable*/
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (kb_regs_empty[tenant] != (live_count[tenant] == 0)) begin
        fail($sformatf(
             "tenant %0d empty %b with %0d keys held",
             tenant,
             kb_regs_empty[tenant],
             live_count[tenant]
             ));
      end
      if (kb_sched_wait_nonempty[tenant] != (wait_count[tenant] > 0)) begin
        fail($sformatf(
             "tenant %0d wait flag %b with %0d keys waiting",
             tenant,
             kb_sched_wait_nonempty[tenant],
             wait_count[tenant]
             ));
      end
      if (kb_sched_ready_nonempty[tenant] != (ready_count[tenant] > 0)) begin
        fail($sformatf(
             "tenant %0d ready flag %b with %0d keys ready",
             tenant,
             kb_sched_ready_nonempty[tenant],
             ready_count[tenant]
             ));
      end
    end
  endtask

  // SAMPLE: ADMISSION, HEADROOM, STALL AND FLOW-OFF AGAINST EVERY HYPOTHESIS
  logic [Tenants-1:0] convert_now[$];  // per surviving hypothesis
  logic [Tenants-1:0] last_stall_strict;
  logic [Tenants-1:0] last_stall_loose;
  bit last_order_denied;

  function automatic string judge(input hypothesis h, output logic [Sources-1:0] admissible,
                                  output logic [Tenants-1:0] stall_strict,
                                  output logic [Tenants-1:0] stall_loose, output bit soft_match);
    string reason;
    int tenant;
    int winner;
    bit ordinary;
    bit room;
    logic [Sources-1:0] headroom_free;

    reason = "";
    admissible = '0;
    stall_strict = '0;
    stall_loose = '0;
    headroom_free = '0;
    if (key_xoff != h.xoff_next) begin
      reason = $sformatf("%sxoff %h, expected %h; ", reason, key_xoff, h.xoff_next);
    end
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      headroom_free[source] = tally_source[source] < HeadroomPerSourceRule;
      if (accepted[source].size() == 0) continue;
      tenant = int'(accepted[source][0].tenant);
      ordinary = tally_head[tenant] == 0 && budget_admit[tenant] > 0;
      room = tally_source[source] < HeadroomPerSourceRule
          && tally_head[tenant] < HeadroomPerTenantRule;
      admissible[source] = !rob_ig_full[source] && (ordinary || room);
      if (budget_admit[tenant] == 0 && !room) stall_strict[tenant] = 1'b1;
      if (!ordinary && !room) stall_loose[tenant] = 1'b1;
    end
    soft_match = kb_ig_headroom_free == headroom_free;
    if (ig_kb_push_ig1) begin
      winner = int'(ig_kb_key_ig1.source);
      if (!admissible[winner]) begin
        tenant = accepted[winner].size() != 0 ? int'(accepted[winner][0].tenant) : 0;
        reason = $sformatf(
            "%ssource %0d admitted tag %h of tenant %0d as %s, not admissible (budget %0d, tenant headroom keys %0d, source headroom keys %0d, occupancy %0d); ",
            reason,
            winner,
            ig_kb_key_ig1.key.tag,
            tenant,
            ig_kb_headroom_ig1 ? "headroom" : "ordinary",
            budget_admit[tenant],
            tally_head[tenant],
            tally_source[winner],
            tally_occ[tenant]
        );
      end else begin
        tenant   = int'(accepted[winner][0].tenant);
        ordinary = tally_head[tenant] == 0 && budget_admit[tenant] > 0;
        if (ig_kb_headroom_ig1 == ordinary) begin
          reason = $sformatf(
              "%ssource %0d tenant %0d admitted as %s, expected %s (budget %0d, headroom keys %0d); ",
              reason,
              winner,
              tenant,
              ig_kb_headroom_ig1 ? "headroom" : "ordinary",
              ordinary ? "ordinary" : "headroom",
              budget_admit[tenant],
              tally_head[tenant]
          );
        end
      end
    end else if (admissible != '0) begin
      reason = $sformatf("%sno key admitted, admissible sources %b; ", reason, admissible);
    end
    if ((stall_strict & ~ig_regs_stall) != '0 || (ig_regs_stall & ~stall_loose) != '0) begin
      reason = $sformatf(
          "%sstall %h, expected %h (or %h counting keys held back by headroom); ",
          reason,
          ig_regs_stall,
          stall_strict,
          stall_loose
      );
    end
    return reason;
  endfunction

  task automatic check_admission();
    hypothesis survivors[$];
    hypothesis soft_survivors[$];
    logic [Tenants-1:0] converts[$];
    logic [Tenants-1:0] soft_converts[$];
    logic [Tenants-1:0] convert;
    logic [Sources-1:0] admissible;
    logic [Tenants-1:0] stall_strict;
    logic [Tenants-1:0] stall_loose;
    bit flags_agree;
    string reason;
    string first_reason;
    bit first;

    first = 1'b1;
    first_reason = "";
    foreach (hypotheses[index]) begin
      fill_budgets(hypotheses[index], convert);
      reason = judge(hypotheses[index], admissible, stall_strict, stall_loose, flags_agree);
      if (first) begin
        first_reason = reason;
        admissible_seen = admissible;
        last_stall_strict = stall_strict;
        last_stall_loose = stall_loose;
        last_order_denied = order_denied;
        first = 1'b0;
      end
      if (reason.len() != 0) continue;
      if (survivors.size() == 0) begin
        admissible_seen   = admissible;
        last_stall_strict = stall_strict;
        last_stall_loose  = stall_loose;
        last_order_denied = order_denied;
      end
      survivors.push_back(hypotheses[index]);
      converts.push_back(convert);
      if (flags_agree) begin
        soft_survivors.push_back(hypotheses[index]);
        soft_converts.push_back(convert);
      end
    end

    if (survivors.size() == 0) begin
      fail($sformatf("admission differs from the rules: %s", first_reason));
      convert_now.delete();
      foreach (hypotheses[index]) begin
        fill_budgets(hypotheses[index], convert);
        convert_now.push_back(convert);
      end
      return;
    end
    // The headroom flags towards the ingress narrow down which key converted.
    if (soft_survivors.size() != 0) begin
      survivors = soft_survivors;
      converts  = soft_converts;
    end
    hypotheses  = survivors;
    convert_now = converts;
  endtask

  // Round robin: a source admissible in consecutive cycles waits for at most
  // one admission of every other source.
  task automatic check_round_robin();
    int winner;
    winner = ig_kb_push_ig1 ? int'(ig_kb_key_ig1.source) : -1;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      if (!admissible_seen[source] || source == winner) begin
        others_admitted[source] = 0;
      end else if (winner >= 0) begin
        others_admitted[source]++;
        if (others_admitted[source] > Sources - 1) begin
          fail($sformatf(
               "source %0d passed over by %0d admissions of other sources",
               source,
               others_admitted[source]
               ));
          others_admitted[source] = 0;
        end
      end
    end
  endtask

  task automatic check_ingress();
    int winner;
    if (ig_rob_alloc_ig1 != ig_kb_push_ig1) begin
      fail($sformatf("push %b with reorder allocation %b", ig_kb_push_ig1, ig_rob_alloc_ig1));
    end
    if (!ig_kb_push_ig1) return;
    winner = int'(ig_kb_key_ig1.source);
    if (int'(ig_rob_source_ig1) != winner) begin
      fail($sformatf("key of source %0d allocated on source %0d", winner, ig_rob_source_ig1));
    end
    if (accepted[winner].size() == 0) begin
      fail($sformatf("source %0d admitted tag %h with an empty slice", winner, ig_kb_key_ig1.key.tag
           ));
      return;
    end
    if (ig_kb_key_ig1.key != accepted[winner][0] || ig_kb_key_ig1.rob_slot != rob_tail[winner]) begin
      fail($sformatf(
           "source %0d admitted tag %h slot %0d, expected tag %h slot %0d",
           winner,
           ig_kb_key_ig1.key.tag,
           ig_kb_key_ig1.rob_slot,
           accepted[winner][0].tag,
           rob_tail[winner]
           ));
    end
  endtask

  // APPLY THE EVENTS OF THE CYCLE
  task automatic keep(input hypothesis candidate, ref hypothesis kept[$]);
    foreach (kept[index]) begin
      if (kept[index].same(candidate)) return;
    end
    if (kept.size() >= HypothesisLimit) begin
      hypotheses_dropped++;
      return;
    end
    kept.push_back(candidate);
  endtask

  task automatic branch_conversions();
    hypothesis next[$];
    hypothesis grown[$];
    hypothesis expanded[$];
    hypothesis child;

    foreach (hypotheses[index]) begin
      grown.delete();
      grown.push_back(hypotheses[index]);
      /*verilator unroll_disable*/
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (!convert_now[index][tenant]) continue;
        expanded.delete();
        foreach (grown[member]) begin
          /*verilator unroll_disable*/
          for (int source = 0; source < Sources; source++) begin
            if (group_live[tenant][source] > grown[member].converted[tenant][source]) begin
              child = grown[member].copy();
              child.converted[tenant][source]++;
              expanded.push_back(child);
            end
          end
        end
        grown = expanded;
      end
      foreach (grown[member]) keep(grown[member], next);
    end
    hypotheses = next;
    if (hypotheses.size() > hypothesis_peak) hypothesis_peak = hypotheses.size();
  endtask

  // A released key of a group was either still a headroom key or one of the
  // group's converted keys.
  task automatic branch_release(input int tenant, input int source);
    hypothesis next  [$];
    hypothesis child;
    foreach (hypotheses[index]) begin
      if (group_live[tenant][source] > hypotheses[index].converted[tenant][source]) begin
        keep(hypotheses[index], next);
        cover_headroom_release++;
      end
      if (hypotheses[index].converted[tenant][source] > 0) begin
        child = hypotheses[index].copy();
        child.converted[tenant][source]--;
        keep(child, next);
      end
    end
    hypotheses = next;
    group_live[tenant][source]--;
    if (hypotheses.size() > hypothesis_peak) hypothesis_peak = hypotheses.size();
  endtask

  int trace_from = -1;
  int trace_to = -1;

  task automatic trace_cycle();
    string text;
    if (cycle < trace_from || cycle > trace_to || hypotheses.size() == 0) return;
    tally(hypotheses[0]);
    text = $sformatf("trace %0d: hyps %0d push %b", cycle, hypotheses.size(), ig_kb_push_ig1);
    /*verilator unroll_disable*/
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (cfg_history[0][tenant] != cfg_history[1][tenant]) begin
        text = $sformatf(
            "%s [write t%0d %0d/%0d/%0d]",
            text,
            tenant,
            cfg_history[0][tenant].limit,
            cfg_history[0][tenant].reserve,
            cfg_history[0][tenant].xoff_level
        );
      end
    end
    text = $sformatf(
        "%s free %0d/%0d dut %0d",
        text,
        shared_free_of(
            cfg_history[CutDelay]
        ),
        shared_free_of(
            cfg_history[0]
        ),
        kb_regs_shared_free
    );
    if (ig_kb_push_ig1) begin
      text = $sformatf(
          "%s src %0d tag %h t %0d %s",
          text,
          ig_kb_key_ig1.source,
          ig_kb_key_ig1.key.tag,
          ig_kb_key_ig1.key.tenant,
          ig_kb_headroom_ig1 ? "H" : "O"
      );
    end
    if (complete_now) begin
      text = $sformatf(
          "%s | done tag %h t %0d %s",
          text,
          complete_item.tag,
          key_value[complete_item.tag].tenant,
          complete_recirculate ? "again" : "last"
      );
    end
    text = $sformatf(
        "%s | conv %h | src hr %0d %0d %0d %0d | hr_free %b ord_ok %h | xoff %h",
        text,
        convert_now.size() != 0 ? convert_now[0] : 16'h0,
        tally_source[0],
        tally_source[1],
        tally_source[2],
        tally_source[3],
        kb_ig_headroom_free,
        kb_ig_ordinary_ok,
        key_xoff
    );
    /*verilator unroll_disable*/
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (live_count[tenant] != 0) begin
        text = $sformatf("%s | t%0d occ %0d head %0d", text, tenant, tally_occ[tenant],
                         tally_head[tenant]);
      end
    end
    text = {text, " | groups"};
    /*verilator unroll_disable*/
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      /*verilator unroll_disable*/
      for (int source = 0; source < Sources; source++) begin
        if (group_live[tenant][source] != 0) begin
          text = $sformatf(
              "%s t%0d/s%0d %0d-%0d",
              text,
              tenant,
              source,
              group_live[tenant][source],
              hypotheses[0].converted[tenant][source]
          );
        end
      end
    end
    $display("%s", text);
  endtask

  task automatic apply_events();
    int tag;
    int tenant;
    int source;
    bit any_convert;

    trace_cycle();

    // Grant at SC0
    grants.push_back('{kind: sched_grant_kind_sc0, tenant: sched_grant_tenant_sc0,
                     generation: sched_grant_generation_sc0});
    tenant = int'(sched_grant_tenant_sc0);
    if (sched_grant_kind_sc0 == PassFirst) begin
      if (wait_count[tenant] == 0)
        fail($sformatf("first pass granted to empty tenant %0d", tenant));
      else wait_count[tenant]--;
    end else if (sched_grant_kind_sc0 == PassNext) begin
      if (ready_count[tenant] == 0)
        fail($sformatf("next pass granted to empty tenant %0d", tenant));
      else ready_count[tenant]--;
    end

    // Conversions, judged on the counts at the start of the cycle
    any_convert = 1'b0;
    foreach (convert_now[index]) if (convert_now[index] != '0) any_convert = 1'b1;
    if (any_convert) begin
      cover_conversion++;
      if (ig_kb_push_ig1) begin
        foreach (convert_now[index]) begin
          if (convert_now[index][int'(ig_kb_key_ig1.key.tenant)]) begin
            cover_conversion_with_new_key++;
            break;
          end
        end
      end
      branch_conversions();
    end

    // Completion at RB0
    if (complete_now) begin
      tag = complete_item.tag;
      tenant = int'(key_value[tag].tenant);
      if (complete_recirculate) begin
        key_state[tag] = KeyReady;
        ready_count[tenant]++;
      end else begin
        source = int'(key_stored[tag].source);
        if (key_headroom[tag]) branch_release(tenant, source);
        live_count[tenant]--;
        rob_outstanding[source]--;
        entry_owner[complete_item.pass.entry] = -1;
        key_value.delete(tag);
        key_stored.delete(tag);
        key_state.delete(tag);
        key_passes_left.delete(tag);
        key_chain.delete(tag);
        key_headroom.delete(tag);
        keys_done++;
      end
    end

    // Admission at IG1
    if (ig_kb_push_ig1 && accepted[int'(ig_kb_key_ig1.source)].size() != 0) begin
      source = int'(ig_kb_key_ig1.source);
      tag = int'(accepted[source][0].tag);
      tenant = int'(accepted[source][0].tenant);
      key_value[tag] = accepted[source][0];
      key_stored[tag].key = accepted[source][0];
      key_stored[tag].source = SourceWidth'(source);
      key_stored[tag].rob_slot = rob_tail[source];
      key_state[tag] = KeyWaiting;
      void'(accepted[source].pop_front());
      live_count[tenant]++;
      wait_count[tenant]++;
      rob_outstanding[source]++;
      rob_tail[source] = rob_tail[source] + 1'b1;
      keys_admitted++;
      key_headroom[tag] = ig_kb_headroom_ig1;
      if (ig_kb_headroom_ig1) begin
        cover_headroom_admit++;
        group_live[tenant][source]++;
      end else begin
        cover_ordinary_admit++;
      end
    end

    // Flow-off of the next cycle
    foreach (hypotheses[index]) hypotheses[index].xoff_next = xoff_after(hypotheses[index]);

    // Handshakes at the ports
    /*verilator unroll_disable*/
    for (int port = 0; port < Sources; port++) begin
      handshake_last[port] = key_tvalid[port] && key_tready[port];
      if (handshake_last[port]) begin
        accepted[port].push_back(pac_key_t'(key_tdata[port][KeyWidth-1:0]));
        keys_accepted++;
      end
    end
  endtask

  // CASES REACHED, ON THE FIRST SURVIVING HYPOTHESIS
  task automatic record_cases();
    int delayed;
    int current;
    int free_delayed;
    int free_current;
    int tenant;
    int sources_with_headroom;
    if (hypotheses.size() == 0) return;
    tally(hypotheses[0]);
    if (ig_regs_stall != '0) cover_stall++;
    if (convert_now.size() != 0 && $countones(convert_now[0]) > 1) cover_conversions_together++;
    if (last_order_denied) cover_conversion_order++;
    if (last_stall_strict != last_stall_loose) begin
      if (ig_regs_stall == last_stall_loose) stall_loose_cycles++;
      if (ig_regs_stall == last_stall_strict) stall_strict_cycles++;
    end
    if (key_xoff != '0) cover_xoff++;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      if (tally_source[source] == HeadroomPerSourceRule && accepted[source].size() != 0) begin
        cover_source_headroom_full++;
      end
      if (rob_ig_full[source] && accepted[source].size() != 0) cover_rob_full++;
    end
    /*verilator unroll_disable*/
    for (int tenant_index = 0; tenant_index < Tenants; tenant_index++) begin
      sources_with_headroom = 0;
      /*verilator unroll_disable*/
      for (int source = 0; source < Sources; source++) begin
        if (group_live[tenant_index][source] > hypotheses[0].converted[tenant_index][source]) begin
          sources_with_headroom++;
        end
      end
      if (sources_with_headroom > 1) cover_several_sources_headroom++;
      if (key_xoff[tenant_index] && tally_head[tenant_index] > 0) cover_xoff_from_headroom++;
    end
    // A cut mattered when admission judged with the settings of three cycles
    // ago differs from a judgement with the current ones.
    free_delayed = shared_free_of(cfg_history[CutDelay]);
    free_current = shared_free_of(cfg_history[0]);
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      if (accepted[source].size() == 0) continue;
      tenant  = int'(accepted[source][0].tenant);
      delayed = budget_of(tenant, cfg_history[CutDelay], free_delayed);
      current = budget_of(tenant, cfg_history[0], free_current);
      if (delayed > 0 && current == 0 && tally_head[tenant] == 0
          && cfg_history[0][tenant].limit < cfg_history[CutDelay][tenant].limit) begin
        cover_limit_cut_delay++;
      end
      // A shared entry taken while admission still sees the smaller reserves
      if (ig_kb_push_ig1 && int'(ig_kb_key_ig1.source) == source && !ig_kb_headroom_ig1
          && tally_occ[tenant] >= int'(cfg_history[CutDelay][tenant].reserve)
          && free_delayed > free_current) begin
        cover_reserve_cut_delay++;
      end
      if (ig_kb_push_ig1 && int'(ig_kb_key_ig1.source) == source && !ig_kb_headroom_ig1
          && int'(cfg_history[CutDelay][tenant].limit) == LimitLow
          && int'(cfg_history[CutDelay][tenant].reserve) == ReserveLow && free_delayed <= 0) begin
        cover_minimum_pool_empty++;
      end
    end
    /*verilator unroll_disable*/
    for (int changed = 0; changed < Tenants; changed++) begin
      if (cfg_history[1][changed].limit < cfg_history[2][changed].limit
          && key_xoff[changed] && !xoff_seen[changed]) begin
        cover_limit_cut_xoff++;
      end
      if (cfg_history[1][changed].reserve > cfg_history[2][changed].reserve) begin
        /*verilator unroll_disable*/
        for (int tenant_index = 0; tenant_index < Tenants; tenant_index++) begin
          if (tenant_index != changed && key_xoff[tenant_index] && !xoff_seen[tenant_index]) begin
            cover_reserve_raise_xoff++;
          end
        end
      end
    end
    interpretation_seen[0] = 0;
    interpretation_seen[1] = 0;
    foreach (hypotheses[index]) interpretation_seen[hypotheses[index].current_conversion] = 1;
  endtask

  // ONE CYCLE
  bit reset_request;
  int reset_hold;

  task automatic step();
    @(posedge clk);
    #DriveDelay;
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "TEST FAILED tb_key_buffer_headroom: watchdog after %0d cycles", cycle);
    end

    if (reset_request) begin
      reset_request = 1'b0;
      reset_hold = 3;
      /*verilator unroll_disable*/
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (live_count[tenant] > 0) begin
          cover_reset_with_keys++;
          break;
        end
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
    cfg_history[0] = regs_tenant_cfg;

    #SampleDelay;
    if (!rst_n) begin
      if (key_tready != '0 || key_xoff != '0 || ig_kb_push_ig1) begin
        fail("ports active in reset");
      end
      reset_model();
    end else begin
      check_counts();
      check_pass();
      check_ingress();
      check_admission();
      check_round_robin();
      record_cases();
      apply_events();
      cycles_since_reset++;
    end
    /*verilator unroll_disable*/
    for (int age = CutDelay + 1; age > 0; age--) cfg_history[age] = cfg_history[age-1];
    xoff_seen = key_xoff;
    shared_free_seen = int'(kb_regs_shared_free);
  endtask

  // HANDSHAKE ASSERTIONS
  for (genvar port = 0; port < Sources; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n) key_tvalid[port] && !key_tready[port]
        |=> key_tvalid[port] && $stable(
        key_tdata[port]
    ))
    else fail($sformatf("source %0d withdrew or changed a key before it was taken", port));
  end

  property push_allocates;
    @(posedge clk) disable iff (!rst_n) ig_kb_push_ig1 == ig_rob_alloc_ig1;
  endproperty

  property push_has_room;
    @(posedge clk) disable iff (!rst_n) ig_kb_push_ig1 |-> !rob_ig_full[ig_rob_source_ig1];
  endproperty

  property xoff_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        key_xoff
    ) && !$isunknown(
        key_tready
    ) && !$isunknown(
        ig_kb_push_ig1
    ) && !$isunknown(
        ig_regs_stall
    );
  endproperty

  assert property (push_allocates)
  else fail("push without a reorder allocation");
  assert property (push_has_room)
  else fail("key admitted on a source with no free reorder slot");
  assert property (xoff_known)
  else fail("ingress or flow-off outputs unknown");

  // PHASES
  task automatic set_defaults();
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      source_rate[source] = 50;
      source_tenants[source] = 16'h000f;
      source_honours[source] = 1'b1;
      rob_capacity[source] = 1 << 30;
    end
    sched_idle_percent = 10;
    sched_update_percent = 5;
    sched_next_percent = 70;
    sched_tenants = '1;
    max_passes = MaxChain;
    config_write_percent = 0;
    config_tenants = '0;
    claimer = -1;
    claimer_limit_max = LimitHigh;
    reserve_raise_percent = 0;
  endtask

  task automatic run(input string name, input int cycles);
    int start_accepted;
    int start_done;
    start_accepted = keys_accepted;
    start_done = keys_done;
    for (int count = 0; count < cycles; count++) step();
    $display("phase %s: %0d cycles, %0d keys accepted, %0d done, %0d hypotheses", name, cycles,
             keys_accepted - start_accepted, keys_done - start_done, hypotheses.size());
  endtask

  task automatic drain();
    int idle;
    bit busy;
    idle = 0;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) source_rate[source] = 0;
    sched_idle_percent = 0;
    sched_update_percent = 0;
    sched_tenants = '1;
    config_write_percent = 0;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) rob_capacity[source] = 1 << 30;
    for (int count = 0; count < 20000 && idle < 8; count++) begin
      step();
      busy = key_tvalid != '0 || flight.size() != 0;
      /*verilator unroll_disable*/
      for (int tenant = 0; tenant < Tenants; tenant++) if (live_count[tenant] != 0) busy = 1'b1;
      /*verilator unroll_disable*/
      for (int source = 0; source < Sources; source++) begin
        if (accepted[source].size() != 0) busy = 1'b1;
      end
      idle = busy ? 0 : idle + 1;
    end
    if (idle < 8) fail("keys still held after the drain");
    if (kb_sched_wait_nonempty != '0 || kb_sched_ready_nonempty != '0 || kb_regs_empty != '1) begin
      fail("buffer not empty after the drain");
    end
    $display("phase drain: done at cycle %0d", cycle);
  endtask

  // Settings are written one tenant at a time through the write rules, with the buffer empty.
  task automatic configure(input int tenant, input int limit, input int reserve, input int level);
    int tries;
    for (tries = 0; tries < 50; tries++) begin
      if (cycles_since_write >= WriteSpacing && buffer_write_legal(
              tenant, limit, reserve, level
          )) begin
        write_buffer(tenant, limit, reserve, level);
        step();
        return;
      end
      step();
    end
    fail($sformatf("setting tenant %0d to %0d/%0d/%0d refused", tenant, limit, reserve, level));
  endtask

  task automatic quiet();
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) source_rate[source] = 0;
    config_write_percent = 0;
  endtask

  task automatic configure_all_reset();
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (cfg_target[tenant].reserve > 8'd4) configure(tenant, 24, 4, 3);
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (cfg_target[tenant] != default_cfg() [tenant]) configure(tenant, 24, 4, 3);
    end
  endtask

  // The flooding tenant's limit is cut to its occupancy, then an idle
  // tenant's reserve is raised by one, each while keys of the flooding tenant
  // wait on its sources. Admission must go on with the old settings for
  // three cycles.
  task automatic cut_test(input int flooder, input int idle, input int rounds);
    int limit;
    int reserve;
    int waited;
    for (int round = 0; round < rounds; round++) begin
      waited = 0;
      while (waited < 400) begin
        tally(hypotheses[0]);
        if (tally_occ[flooder] >= 8 && tally_head[flooder] == 0
            && cycles_since_write >= WriteSpacing && accepted[0].size() != 0) begin
          break;
        end
        step();
        waited++;
      end
      limit   = tally_occ[flooder];
      reserve = int'(cfg_target[flooder].reserve);
      if (limit > LimitHigh) limit = LimitHigh;
      if (buffer_write_legal(flooder, limit, reserve, 1)) write_buffer(flooder, limit, reserve, 1);
      for (int count = 0; count < 40; count++) step();
      if (buffer_write_legal(flooder, LimitHigh, reserve, 3)) begin
        write_buffer(flooder, LimitHigh, reserve, 3);
      end
      for (int count = 0; count < 40; count++) step();

      waited = 0;
      while (waited < 400) begin
        tally(hypotheses[0]);
        if (tally_occ[flooder] > int'(cfg_target[flooder].reserve)
            && shared_free_seen >= RaiseMargin + 1 && kb_regs_empty[idle]
            && cycles_since_write >= WriteSpacing && accepted[0].size() != 0) begin
          break;
        end
        step();
        waited++;
      end
      reserve = int'(cfg_target[idle].reserve);
      if (buffer_write_legal(idle, reserve + 1, reserve + 1, 3)) begin
        write_buffer(idle, reserve + 1, reserve + 1, 3);
      end
      for (int count = 0; count < 40; count++) step();
      if (kb_regs_empty[idle] && buffer_write_legal(idle, reserve, reserve, 3)) begin
        write_buffer(idle, reserve, reserve, 3);
      end
      for (int count = 0; count < 40; count++) step();
    end
  endtask

  // Tenants 2, 3 and 5 flood every source without honouring xoff while the
  // scheduler holds them back, so each fills its reserve, part of a shared
  // pool of 6 and the headroom. A reserve cut of idle tenant 9 then frees a
  // few shared entries at once, and the conversions share them in tenant
  // order. Completions afterwards free one entry at a time.
  localparam logic [Tenants-1:0] CompeteTenants = 16'h002c;
  localparam int CompeteIdle = 9;
  localparam int CompeteIdleReserve = 20;

  task automatic compete_test(input int rounds);
    int reserve;
    int count;
    set_defaults();
    quiet();
    configure_all_reset();
    configure(CompeteIdle, CompeteIdleReserve, CompeteIdleReserve, 3);
    count = 0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (CompeteTenants[tenant] || tenant == CompeteIdle) continue;
      reserve = count < 6 ? 7 : 6;
      configure(tenant, reserve, reserve, 3);
      count++;
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (CompeteTenants[tenant]) configure(tenant, 12, 4, 3);
    end

    for (int round = 0; round < rounds; round++) begin
      set_defaults();
      /*verilator unroll_disable*/
      for (int source = 0; source < Sources; source++) begin
        source_tenants[source] = CompeteTenants;
        source_rate[source] = 90;
        source_honours[source] = 1'b0;
      end
      sched_tenants = ~CompeteTenants;
      sched_update_percent = 0;
      run("compete fill", 300);
      reserve = CompeteIdleReserve - $urandom_range(7, 2);
      if (buffer_write_legal(CompeteIdle, CompeteIdleReserve, reserve, 3)) begin
        write_buffer(CompeteIdle, CompeteIdleReserve, reserve, 3);
      end else begin
        fail($sformatf("reserve cut of tenant %0d to %0d refused", CompeteIdle, reserve));
      end
      run("compete cut", 40);
      sched_tenants = '1;
      sched_idle_percent = 70;
      run("compete release", 200);
      drain();
      configure(CompeteIdle, CompeteIdleReserve, CompeteIdleReserve, 3);
    end
  endtask

  task automatic require(input string name, input int count);
    $display("  %s: %0d", name, count);
    if (count == 0) fail($sformatf("case never reached: %s", name));
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($urandom(seed));
    $display("tb_key_buffer_headroom seed %0d, %s", seed, IsV6 ? "V6" : "V4");

    cycle = 0;
    error_count = 0;
    next_tag = 0;
    keys_accepted = 0;
    keys_admitted = 0;
    keys_done = 0;
    hypothesis_peak = 0;
    hypotheses_dropped = 0;
    stall_loose_cycles = 0;
    stall_strict_cycles = 0;
    reset_request = 1'b0;
    reset_hold = 0;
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

    // Two tenants at the reset settings on every source, senders honour xoff
    source_tenants[0] = 16'h0003;
    source_tenants[1] = 16'h0003;
    source_tenants[2] = 16'h0003;
    source_tenants[3] = 16'h0003;
    sched_idle_percent = 40;
    run("warm", 2000);
    drain();

    // Small limits on several tenants and a slow scheduler, senders ignore xoff
    set_defaults();
    quiet();
    configure(2, 5, 4, 2);
    configure(3, 6, 4, 3);
    configure(4, 4, 4, 3);
    configure(5, 8, 4, 3);
    configure(6, 10, 4, 3);
    set_defaults();
    source_tenants[0] = 16'h000c;
    source_tenants[1] = 16'h0014;
    source_tenants[2] = 16'h0070;
    source_tenants[3] = 16'h0048;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      source_rate[source] = 85;
      source_honours[source] = 1'b0;
    end
    sched_idle_percent = 55;
    run("limit", 5000);

    // The same tenants, each on a source of its own, senders honour xoff
    source_tenants[0] = 16'h0004;
    source_tenants[1] = 16'h0008;
    source_tenants[2] = 16'h0010;
    source_tenants[3] = 16'h0060;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) source_honours[source] = 1'b1;
    run("honour", 4000);

    // A scheduler that favours a few tenants lets the others' headroom keys wait long
    sched_tenants = 16'h0034;
    sched_idle_percent = 30;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) source_honours[source] = 1'b0;
    run("starve", 1500);
    sched_tenants = '1;
    run("starve", 1500);
    drain();

    // A small shared pool: one flooding tenant uses it up, a tenant at the
    // minimum limit and reserve keeps being admitted from its reserve
    set_defaults();
    quiet();
    configure_all_reset();
    configure(2, 4, 4, 3);
    configure(3, 28, 4, 3);
    for (int tenant = 4; tenant < Tenants; tenant++) configure(tenant, 7, 7, 3);
    set_defaults();
    source_tenants[0] = 16'h0008;
    source_tenants[1] = 16'h0008;
    source_tenants[2] = 16'h0004;
    source_tenants[3] = 16'h00f0;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) source_rate[source] = 80;
    source_honours[1]  = 1'b0;
    sched_idle_percent = 50;
    run("minimum", 4000);

    // Budget cuts on the flooding tenant and reserve raises of idle tenants
    claimer = 3;
    claimer_limit_max = LimitHigh;
    config_tenants = 16'hff08;
    config_write_percent = 25;
    reserve_raise_percent = 50;
    for (int round = 0; round < 8; round++) begin
      source_rate[0] = (round % 2 == 0) ? 95 : 40;
      source_rate[1] = source_rate[0];
      sched_idle_percent = (round % 3 == 0) ? 70 : 40;
      run("cuts", 800);
    end
    drain();

    // Directed cuts with a large shared pool, so that only the cut decides
    set_defaults();
    quiet();
    configure_all_reset();
    configure(3, 28, 4, 3);
    set_defaults();
    source_tenants[0] = 16'h0008;
    source_tenants[1] = 16'h0008;
    source_rate[0] = 100;
    source_rate[1] = 100;
    source_rate[2] = 0;
    source_rate[3] = 0;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) source_honours[source] = 1'b0;
    source_rate[0] = 60;
    source_rate[1] = 60;
    sched_idle_percent = 0;
    sched_update_percent = 0;
    max_passes = 1;
    cut_test(3, 9, 12);
    drain();

    // Several tenants on a small shared pool
    compete_test(6);

    // Mixed traffic with one shared-pool tenant, small reorder buffers and
    // random settings
    set_defaults();
    quiet();
    configure_all_reset();
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (tenant != 1) configure(tenant, 4 + tenant % 6, 4 + tenant % 6, 3);
    end
    set_defaults();
    claimer = 1;
    claimer_limit_max = LimitHigh;
    config_tenants = '1;
    config_write_percent = 10;
    reserve_raise_percent = 30;
    source_tenants[0] = 16'h0003;
    source_tenants[1] = 16'h0036;
    source_tenants[2] = 16'h00c2;
    source_tenants[3] = 16'h0f00;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      source_rate[source] = 70;
      source_honours[source] = source[0];
      rob_capacity[source] = (source < 2) ? $urandom_range(8, 1) : 1 << 30;
    end
    sched_idle_percent = 45;
    run("mixed", 3000);
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) rob_capacity[source] = 1 << 30;
    run("mixed", 2000);

    // Reset in mid traffic, then carry on at the reset settings with two
    // tenants, whose limits leave the shared pool room for both
    reset_request = 1'b1;
    run("reset", 6);
    set_defaults();
    source_tenants[0] = 16'h0003;
    source_tenants[1] = 16'h0001;
    source_tenants[2] = 16'h0002;
    source_tenants[3] = 16'h0003;
    /*verilator unroll_disable*/
    for (int source = 0; source < Sources; source++) begin
      source_rate[source] = 80;
      source_honours[source] = source != 3;
    end
    sched_idle_percent = 60;
    run("reset", 1500);
    drain();

    $display("cases reached:");
    require("ordinary admission", cover_ordinary_admit);
    require("headroom admission", cover_headroom_admit);
    require("conversion", cover_conversion);
    require("conversion with a new key of the tenant", cover_conversion_with_new_key);
    require("headroom key done before conversion", cover_headroom_release);
    require("headroom of a source used up", cover_source_headroom_full);
    require("headroom keys of a tenant on several sources", cover_several_sources_headroom);
    require("stall", cover_stall);
    require("xoff", cover_xoff);
    require("xoff with headroom keys held", cover_xoff_from_headroom);
    require("reorder buffer full", cover_rob_full);
    require("minimum tenant admitted with the shared pool empty", cover_minimum_pool_empty);
    require("limit cut reaching admission late", cover_limit_cut_delay);
    require("shared entry taken before a reserve raise reached admission", cover_reserve_cut_delay);
    require("xoff right after a limit cut", cover_limit_cut_xoff);
    require("xoff of another tenant right after a reserve raise", cover_reserve_raise_xoff);
    require("reset with keys held", cover_reset_with_keys);
    require("several conversions in one cycle", cover_conversions_together);
    require("conversion held back by lower tenants", cover_conversion_order);
    $display("stall cycles open to both readings: %0d counted, %0d not counted",
             stall_loose_cycles, stall_strict_cycles);
    $display("conversion settings still possible: delayed %0d, current %0d",
             interpretation_seen[0], interpretation_seen[1]);
    $display("hypotheses: peak %0d, %0d dropped at the limit", hypothesis_peak, hypotheses_dropped);
    $display("%0d keys accepted, %0d admitted, %0d done, %0d cycles", keys_accepted, keys_admitted,
             keys_done, cycle);
    if (error_count != 0) begin
      $fatal(1, "TEST FAILED tb_key_buffer_headroom: %0d errors", error_count);
    end
    $display("TEST PASSED tb_key_buffer_headroom");
    $finish;
  end

endmodule
