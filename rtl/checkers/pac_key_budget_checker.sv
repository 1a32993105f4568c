// Assertions on the admission budget counts, the shared pool and the raised reserves.
module pac_key_budget_checker
  import pac_pkg::*;
#(
    parameter int CountWidth    = EntryWidth + 1,
    parameter int HeadroomWidth = $clog2(HeadroomPerSource + 1),
    parameter int RoomWidth     = 10,
    parameter int RankWidth     = TenantWidth + 1
) (
    input logic clk,
    input logic rst_n,
    input pac_tenant_cfg_t [Tenants-1:0] regs_tenant_cfg,
    input logic [BudgetWidth-1:0] regs_kb_reserve_sum,
    input logic push_ig1,
    input logic [Tenants-1:0] ig_kb_tenant_push_ig1,
    input logic [Tenants-1:0][CountWidth-1:0] occupancy_q,
    input logic [Tenants-1:0][Sources-1:0][HeadroomWidth-1:0] headroom_q,
    input logic [Sources-1:0][HeadroomWidth-1:0] source_headroom_q,
    input logic [CountWidth-1:0] shared_used_q,
    input logic [Tenants-1:0] convert_q,
    input logic [Tenants-1:0][SourceWidth-1:0] convert_source_q,
    input logic [RankWidth-1:0] convert_shared_q,
    input logic signed [RoomWidth-1:0] pool_now,
    input logic signed [RoomWidth-1:0] pool_view,
    input logic [Tenants-1:0][BudgetWidth-1:0] limit_ahead,
    input logic [Tenants-1:0][BudgetWidth-1:0] reserve_view,
    input logic [Tenants-1:0][7:0] limit_table_q,
    input logic [Tenants-1:0][7:0] reserve_table_q,
    input logic [BudgetWidth-1:0] kb_regs_headroom_held,
    input logic [Tenants-1:0] kb_regs_empty,
    input logic [Tenants-1:0] kb_ig_ordinary_ok
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SUMS
  int headroom_by_source[Sources];
  int headroom_all;

  always_comb begin
    headroom_all = 0;
    for (int source = 0; source < Sources; source++) begin
      headroom_by_source[source] = 0;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        headroom_by_source[source] += int'(headroom_q[tenant][source]);
      end
      headroom_all += int'(source_headroom_q[source]);
    end
  end

  // SHARED POOL
  // Admission and conversions never take more shared entries than the pool of the
  // settings they see. The raise rule of the register block leaves room for every
  // entry taken before admission sees a raised reserve, so the pool of the current
  // settings never goes below zero either.
  a_shared_free_admission :
  assert property (int'(shared_used_q) <= int'(pool_view))
  else $error("%0d shared entries used with a pool of %0d", shared_used_q, pool_view);

  a_reserve_backed :
  assert property (int'(shared_used_q) <= int'(pool_now))
  else
    $error(
        "%0d shared entries used with a pool of %0d after the reserves", shared_used_q, pool_now
    );

  // Ordinary keys beyond the reserves, for the reserves that admission sees and for
  // the reserves as written. The count of the unit may be above the first only at
  // the proof size, after a raise from the reset reserve of zero.
  int shared_keys_seen;
  int shared_keys_now;

  always_comb begin
    shared_keys_seen = 0;
    shared_keys_now  = 0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (int'(occupancy_q[tenant]) > int'(reserve_view[tenant])) begin
        shared_keys_seen += int'(occupancy_q[tenant]) - int'(reserve_view[tenant]);
      end
      if (int'(occupancy_q[tenant]) > int'(regs_tenant_cfg[tenant].reserve)) begin
        shared_keys_now += int'(occupancy_q[tenant]) - int'(regs_tenant_cfg[tenant].reserve);
      end
    end
  end

  a_shared_counted :
  assert property (int'(shared_used_q) >= shared_keys_seen)
  else
    $error(
        "%0d shared entries counted, %0d keys beyond the reserves", shared_used_q, shared_keys_seen
    );

  a_shared_keys_backed :
  assert property (shared_keys_now <= int'(pool_now))
  else $error("%0d keys beyond the reserves with a pool of %0d", shared_keys_now, pool_now);

  // The register block keeps the sum of the reserves with the reserves themselves.
  int reserve_sum;

  always_comb begin
    reserve_sum = 0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_sum += int'(regs_tenant_cfg[tenant].reserve);
    end
  end

  a_reserve_sum :
  assert property (int'(regs_kb_reserve_sum) == reserve_sum)
  else $error("reserve sum %0d, reserves add up to %0d", regs_kb_reserve_sum, reserve_sum);

  // HEADROOM COUNTS
  for (genvar source = 0; source < Sources; source++) begin : g_source
    a_source_headroom_sum :
    assert property (headroom_by_source[source] == int'(source_headroom_q[source]))
    else
      $error(
          "source %0d holds %0d headroom keys, its tenants %0d",
          source,
          source_headroom_q[source],
          headroom_by_source[source]
      );

    a_source_headroom_bound :
    assert property (int'(source_headroom_q[source]) <= HeadroomPerSource)
    else $error("source %0d holds %0d headroom keys", source, source_headroom_q[source]);
  end

  int keys_held;

  always_comb begin
    keys_held = headroom_all;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      keys_held += int'(occupancy_q[tenant]);
    end
  end

  a_entries :
  assert property (keys_held <= Entries)
  else $error("%0d keys held in %0d entries", keys_held, Entries);

  a_headroom_held_reported :
  assert property (int'(kb_regs_headroom_held) == headroom_all)
  else $error("%0d headroom keys reported, %0d held", kb_regs_headroom_held, headroom_all);

  // ROOM TABLES
  // Bit k of a table holds whether the room is above k - 4, with the limit that
  // admission sees in this cycle, which was one cycle ahead in the last one.
  logic [Tenants-1:0][BudgetWidth-1:0] limit_view;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_view <= {Tenants{DefaultLimit}};
    end else begin
      limit_view <= limit_ahead;
    end
  end

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_table
    for (genvar offset = 0; offset < 8; offset++) begin : g_offset
      a_limit_table :
      assert property (limit_table_q[tenant][offset]
          == (int'(limit_view[tenant]) - int'(occupancy_q[tenant]) > offset - 4))
      else $error("limit table of tenant %0d wrong at offset %0d", tenant, offset - 4);

      a_reserve_table :
      assert property (reserve_table_q[tenant][offset]
          == (int'(reserve_view[tenant]) - int'(occupancy_q[tenant]) > offset - 4))
      else $error("reserve table of tenant %0d wrong at offset %0d", tenant, offset - 4);
    end
  end

  // TENANTS
  // Admission follows a BUFFER write BudgetCutDelay cycles after it takes effect.
  // A key admitted in cycle n shows in the count of cycle n + 1, so the limit is
  // taken one cycle further back. The flags leave reset low, so the budget check
  // waits a cycle.
  localparam int PastStages = BudgetCutDelay + 1;

  logic [PastStages-1:0][   Tenants-1:0][BudgetWidth-1:0] limit_past_q;
  logic [PastStages-1:0][   Tenants-1:0][BudgetWidth-1:0] reserve_past_q;
  logic [   Tenants-1:0][CountWidth-1:0]                  occupancy_past_q;
  logic                                                   flags_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_past_q     <= {(PastStages * Tenants) {DefaultLimit}};
      reserve_past_q   <= {(PastStages * Tenants) {DefaultReserve}};
      occupancy_past_q <= '0;
      flags_valid_q    <= 1'b0;
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        limit_past_q[0][tenant]   <= regs_tenant_cfg[tenant].limit;
        reserve_past_q[0][tenant] <= regs_tenant_cfg[tenant].reserve;
      end
      for (int stage = 1; stage < PastStages; stage++) begin
        limit_past_q[stage]   <= limit_past_q[stage-1];
        reserve_past_q[stage] <= reserve_past_q[stage-1];
      end
      occupancy_past_q <= occupancy_q;
      flags_valid_q    <= 1'b1;
    end
  end

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant
    a_limit_rise :
    assert property (occupancy_q[tenant] > occupancy_past_q[tenant]
        |-> occupancy_q[tenant] <= CountWidth'(limit_past_q[BudgetCutDelay][tenant]))
    else
      $error("tenant %0d rose to %0d ordinary keys above its limit", tenant, occupancy_q[tenant]);

    a_convert_first :
    assert property (headroom_q[tenant] != '0 |-> !kb_ig_ordinary_ok[tenant])
    else $error("tenant %0d admits ordinary keys with a headroom key held", tenant);

    a_reserve_budget :
    assert property (flags_valid_q && headroom_q[tenant] == '0
        && occupancy_q[tenant] < CountWidth'(reserve_past_q[BudgetCutDelay-1][tenant])
        |-> kb_ig_ordinary_ok[tenant])
    else $error("tenant %0d below its reserve has no budget", tenant);

    a_convert_has_headroom :
    assert property (convert_q[tenant] |-> headroom_q[tenant][convert_source_q[tenant]] != '0)
    else $error("tenant %0d converts without a headroom key", tenant);

    int headroom_of_tenant;

    always_comb begin
      headroom_of_tenant = 0;
      for (int source = 0; source < Sources; source++) begin
        headroom_of_tenant += int'(headroom_q[tenant][source]);
      end
    end

    a_tenant_headroom_bound :
    assert property (headroom_of_tenant <= HeadroomPerTenant)
    else $error("tenant %0d holds %0d headroom keys", tenant, headroom_of_tenant);

    a_occupancy_bound :
    assert property (int'(occupancy_q[tenant]) <= LimitMax)
    else $error("tenant %0d holds %0d ordinary keys", tenant, occupancy_q[tenant]);

    a_empty_flag :
    assert property (kb_regs_empty[tenant] == (occupancy_q[tenant] == '0
        && headroom_q[tenant] == '0))
    else $error("tenant %0d empty flag %b", tenant, kb_regs_empty[tenant]);
  end

  a_convert_shared_bound :
  assert property (int'(convert_shared_q) <= $countones(convert_q))
  else $error("%0d shared entries for %0d conversions", convert_shared_q, $countones(convert_q));

  a_push_kind :
  assert property (push_ig1 |-> $countones(ig_kb_tenant_push_ig1) == 1)
  else $error("push without exactly one tenant");

endmodule

bind pac_key_budget pac_key_budget_checker u_checker (.*);
