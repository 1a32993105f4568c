// Admission budget of the key buffer, with conversions, xoff and the free shared count.
module pac_key_budget
  import pac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input pac_tenant_cfg_t [Tenants-1:0] regs_tenant_cfg,
    input logic [BudgetWidth-1:0] regs_kb_reserve_sum,
    input logic push_ig1,
    input logic [SourceWidth-1:0] push_source_ig1,
    input logic push_headroom_ig1,
    input logic [Tenants-1:0] ig_kb_tenant_push_ig1,
    input logic release_rb0,
    input logic [TenantWidth-1:0] tenant_rb0,
    input logic [SourceWidth-1:0] source_rb0,
    input logic release_headroom_rb0,  // the released key came in as a headroom key
    output logic [Tenants-1:0] kb_ig_ordinary_ok,
    output logic [Sources-1:0] kb_ig_headroom_free,
    output logic [Tenants-1:0] kb_ig_headroom_ok,
    output logic [Tenants-1:0] key_xoff,
    output logic [Tenants-1:0] kb_regs_empty,
    output logic [BudgetWidth-1:0] kb_regs_shared_free,
    output logic [BudgetWidth-1:0] kb_regs_headroom_held
);

  localparam int CountWidth = EntryWidth + 1;
  localparam int RoomWidth = 10;  // signed budget terms, for reserve sums up to ReserveSumMax
  localparam int HeadroomWidth = $clog2(HeadroomPerSource + 1);
  localparam int HeadroomTotalWidth = $clog2(HeadroomEntries + 1);
  localparam int RankWidth = TenantWidth + 1;
  localparam int ViewStages = BudgetCutDelay - 1;  // the flags add the last cycle

  typedef logic signed [RoomWidth-1:0] room_t;

  // SETTINGS
  // xoff and the free shared count follow the register block at once. Admission
  // follows it BudgetCutDelay cycles later, and its flags are registered, so the
  // admission copy is one stage short of that.
  logic  [ViewStages-1:0][    Tenants-1:0][BudgetWidth-1:0] reserve_view_q;
  room_t [ViewStages-1:0]                                   pool_view_q;
  room_t                                                    pool_now;
  logic  [   Tenants-1:0][BudgetWidth-1:0]                  reserve_view;
  room_t                                                    pool_view;

  // The register block keeps the reserve sum, which spares an adder tree in the
  // path from a BUFFER write to xoff.
  assign pool_now = room_t'(ReserveSumMax) - room_t'(regs_kb_reserve_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_view_q <= {(ViewStages * Tenants) {DefaultReserve}};
      pool_view_q    <= {ViewStages{room_t'(ReserveSumMax - Tenants * DefaultReserve)}};
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        reserve_view_q[0][tenant] <= regs_tenant_cfg[tenant].reserve;
      end
      pool_view_q[0] <= pool_now;
      for (int stage = 1; stage < ViewStages; stage++) begin
        reserve_view_q[stage] <= reserve_view_q[stage-1];
        pool_view_q[stage]    <= pool_view_q[stage-1];
      end
    end
  end

  assign reserve_view = reserve_view_q[ViewStages-1];
  assign pool_view    = pool_view_q[ViewStages-1];

  logic unused_settings;

  always_comb begin
    unused_settings = 1'b0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      unused_settings ^= ^{regs_tenant_cfg[tenant].enable, regs_tenant_cfg[tenant].weight};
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
  logic [Tenants-1:0][HeadroomTotalWidth-1:0] headroom_total_q;
  logic [Tenants-1:0] headroom_held_early;
  logic [Sources-1:0][HeadroomWidth-1:0] source_headroom_early;
  logic [Sources-1:0][Tenants-1:0] source_converts;
  logic [Sources-1:0][Tenants-1:0] source_releases;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      release_here[tenant] = release_rb0 && tenant_rb0 == TenantWidth'(tenant);
      for (int source = 0; source < Sources; source++) begin
        convert_here[tenant][source] = convert_q[tenant]
            && convert_source_q[tenant] == SourceWidth'(source);
        headroom_converted[tenant][source] = headroom_q[tenant][source]
            - HeadroomWidth'(convert_here[tenant][source]);
        release_headroom_here[tenant][source] = release_here[tenant]
            && source_rb0 == SourceWidth'(source) && release_headroom_rb0
            && headroom_converted[tenant][source] != '0;
        headroom_early[tenant][source] = headroom_converted[tenant][source]
            - HeadroomWidth'(release_headroom_here[tenant][source]);
      end
      release_ordinary[tenant] = release_here[tenant] && release_headroom_here[tenant] == '0;
    end
  end

  // Headroom keys of a tenant before and after the events of the cycle. The sum is
  // taken from the registers, and the conversion and the release only select.
  logic [Tenants-1:0] release_headroom;
  logic [Tenants-1:0][1:0] headroom_leaving;  // converted or released

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      headroom_total_q[tenant] = '0;
      for (int source = 0; source < Sources; source++) begin
        headroom_total_q[tenant] += HeadroomTotalWidth'(headroom_q[tenant][source]);
      end
      release_headroom[tenant] = release_headroom_here[tenant] != '0;
      headroom_leaving[tenant] = 2'(convert_q[tenant]) + 2'(release_headroom[tenant]);
      case (headroom_leaving[tenant])
        2'd0:    headroom_held_early[tenant] = headroom_total_q[tenant] > HeadroomTotalWidth'(0);
        2'd1:    headroom_held_early[tenant] = headroom_total_q[tenant] > HeadroomTotalWidth'(1);
        default: headroom_held_early[tenant] = headroom_total_q[tenant] > HeadroomTotalWidth'(2);
      endcase
    end
  end

  always_comb begin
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

  // OFFSET TABLES
  // The wide sums below take registers and settings only. The events of the cycle
  // (conversion, release, shared give, push) move them by a few units, so every
  // comparison is made for each such offset in advance and the events only select.
  localparam int OffsetLow = -4;
  localparam int Offsets = 8;

  typedef logic [Offsets-1:0] above_t;  // bit k: above k + OffsetLow
  typedef logic signed [3:0] offset_t;

  function automatic above_t above(room_t value);
    above_t result;
    for (int k = 0; k < Offsets; k++) begin
      result[k] = value > room_t'(k + OffsetLow);
    end
    return result;
  endfunction

  function automatic logic above_by(above_t thresholds, offset_t offset);
    return thresholds[3'($unsigned(offset-offset_t'(OffsetLow)))];
  endfunction

  // Free shared entries, clamped to the range that the conversion counts can reach
  localparam int FreeWidth = RankWidth + 1;

  function automatic logic [FreeWidth-1:0] free_clamp(room_t value);
    if (value <= room_t'(0)) begin
      return '0;
    end else if (value >= room_t'(2 ** FreeWidth - 1)) begin
      return '1;
    end
    return FreeWidth'(value);
  endfunction

  // EVENT OFFSETS
  // occupancy_offset is the conversion less the ordinary release of a tenant.
  offset_t [Tenants-1:0] occupancy_offset;
  offset_t [Tenants-1:0] release_offset;  // any release of the tenant
  offset_t [Tenants-1:0] leaving_offset;  // headroom keys converted or released
  offset_t               give_offset;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      occupancy_offset[tenant] = offset_t'(convert_q[tenant]) - offset_t'(release_ordinary[tenant]);
      release_offset[tenant] = offset_t'(release_here[tenant]);
      leaving_offset[tenant] = offset_t'(headroom_leaving[tenant]);
    end
    give_offset = offset_t'(shared_give);
  end

  // ROOM TABLES
  // The limit and reserve room of each tenant are registered as offset tables. The
  // next table is built from the ordinary count before this cycle's events and the
  // settings that admission sees in the next cycle, and the change of the count only
  // selects among three shifts of it. This keeps the count sums out of the admission
  // path, which runs through the conversion order.
  logic   [Tenants-1:0][BudgetWidth-1:0] limit_ahead;
  logic   [Tenants-1:0][BudgetWidth-1:0] reserve_ahead;
  above_t [Tenants-1:0]                  limit_table_q;
  above_t [Tenants-1:0]                  reserve_table_q;
  (* keep *)above_t [Tenants-1:0]                  limit_table_fall;  // the count falls by one
  (* keep *)above_t [Tenants-1:0]                  limit_table_stay;
  (* keep *)above_t [Tenants-1:0]                  limit_table_rise;
  (* keep *)above_t [Tenants-1:0]                  reserve_table_fall;
  (* keep *)above_t [Tenants-1:0]                  reserve_table_stay;
  (* keep *)above_t [Tenants-1:0]                  reserve_table_rise;

  // Only the table reads the limit, one stage ahead of admission, so its copy of
  // the settings is one stage shorter than the reserve's.
  if (ViewStages > 1) begin : g_ahead_view
    logic [ViewStages-2:0][Tenants-1:0][BudgetWidth-1:0] limit_view_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit_view_q <= {((ViewStages - 1) * Tenants) {DefaultLimit}};
      end else begin
        for (int tenant = 0; tenant < Tenants; tenant++) begin
          limit_view_q[0][tenant] <= regs_tenant_cfg[tenant].limit;
        end
        for (int stage = 1; stage < ViewStages - 1; stage++) begin
          limit_view_q[stage] <= limit_view_q[stage-1];
        end
      end
    end

    assign limit_ahead   = limit_view_q[ViewStages-2];
    assign reserve_ahead = reserve_view_q[ViewStages-2];
  end else begin : g_ahead_regs
    always_comb begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        limit_ahead[tenant]   = regs_tenant_cfg[tenant].limit;
        reserve_ahead[tenant] = regs_tenant_cfg[tenant].reserve;
      end
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      room_t limit_left;
      room_t reserve_left;
      limit_left = room_t'(limit_ahead[tenant]) - room_t'(occupancy_q[tenant]);
      reserve_left = room_t'(reserve_ahead[tenant]) - room_t'(occupancy_q[tenant]);
      limit_table_fall[tenant] = above(limit_left + room_t'(1));
      limit_table_stay[tenant] = above(limit_left);
      limit_table_rise[tenant] = above(limit_left - room_t'(1));
      reserve_table_fall[tenant] = above(reserve_left + room_t'(1));
      reserve_table_stay[tenant] = above(reserve_left);
      reserve_table_rise[tenant] = above(reserve_left - room_t'(1));
    end
  end

  // ADMISSION TERMS FOR THE NEXT CYCLE
  // Conversions of a cycle come before its admission. A tenant below its reserve
  // converts on its own reserve. Tenants at or above their reserve share the free
  // entries in tenant order, so shared_free never goes below zero through them.
  // The terms for each outcome of the push are kept whole, so that the push only
  // selects among them and synthesis does not move it into the sums.
  room_t                                 base_view;  // free shared entries before the give
  (* keep *)above_t [  Tenants-1:0]                reserve_pool_table;
  (* keep *)logic   [FreeWidth-1:0]                free_less;  // one entry fewer than free
  (* keep *)logic   [FreeWidth-1:0]                free_stay;
  (* keep *)logic   [FreeWidth-1:0]                free_more;
  logic   [FreeWidth-1:0]                free_view;
  logic   [FreeWidth-1:0]                free_view_taken;
  logic   [  Tenants-1:0]                limit_fit;
  logic   [  Tenants-1:0]                limit_fit_short;
  logic   [  Tenants-1:0]                below_reserve;
  logic   [  Tenants-1:0]                below_reserve_short;
  logic   [  Tenants-1:0]                shared_candidate;
  logic   [  Tenants-1:0]                new_candidate;  // becomes one with a headroom push
  logic   [  Tenants-1:0][RankWidth-1:0] rank;
  logic   [RankWidth-1:0]                candidates;
  logic   [  Tenants-1:0]                reserve_fit;
  logic   [  Tenants-1:0]                reserve_fit_short;
  logic   [  Tenants-1:0]                rank_fit;
  logic   [  Tenants-1:0]                rank_fit_short;
  logic                                  pool_fit;
  logic                                  pool_fit_short;
  logic   [  Tenants-1:0]                own_fit;

  always_comb begin
    base_view = pool_view - room_t'(shared_used_q) - room_t'(convert_shared_q);
    free_less = free_clamp(base_view - room_t'(1));
    free_stay = free_clamp(base_view);
    free_more = free_clamp(base_view + room_t'(1));
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_pool_table[tenant] =
          above(room_t'(reserve_view[tenant]) - room_t'(occupancy_q[tenant]) + base_view);
    end
  end

  always_comb begin
    free_view       = shared_give ? free_more : free_stay;
    free_view_taken = shared_give ? free_stay : free_less;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      limit_fit[tenant] = above_by(limit_table_q[tenant], occupancy_offset[tenant]);
      limit_fit_short[tenant] =
          above_by(limit_table_q[tenant], occupancy_offset[tenant] + offset_t'(1));
      below_reserve[tenant] = above_by(reserve_table_q[tenant], occupancy_offset[tenant]);
      below_reserve_short[tenant] =
          above_by(reserve_table_q[tenant], occupancy_offset[tenant] + offset_t'(1));
      shared_candidate[tenant] = headroom_held_early[tenant] && limit_fit[tenant]
          && !below_reserve[tenant];
      new_candidate[tenant] = !headroom_held_early[tenant] && limit_fit[tenant]
          && !below_reserve[tenant];
      reserve_fit[tenant] =
          above_by(reserve_pool_table[tenant], occupancy_offset[tenant] - give_offset);
      reserve_fit_short[tenant] = above_by(reserve_pool_table[tenant],
                                           occupancy_offset[tenant] - give_offset + offset_t'(1));
    end
    candidates = RankWidth'($countones(shared_candidate));
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      rank[tenant] = RankWidth'($countones(shared_candidate & ahead_mask(tenant)));
      rank_fit[tenant] = FreeWidth'(rank[tenant]) < free_view;
      rank_fit_short[tenant] = FreeWidth'(rank[tenant]) + FreeWidth'(1) < free_view;
    end
    pool_fit = FreeWidth'(candidates) < free_view;
    pool_fit_short = FreeWidth'(candidates) + FreeWidth'(1) < free_view;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      own_fit[tenant] = limit_fit_short[tenant] && (below_reserve_short[tenant]
          ? reserve_fit_short[tenant]
          : FreeWidth'(candidates) + FreeWidth'(take_if_push[tenant]) < free_view);
    end
  end

  // Shared entries taken by the conversions, for each outcome of the push
  function automatic logic [RankWidth-1:0] taken_by(logic [FreeWidth-1:0] count,
                                                    logic [FreeWidth-1:0] free_shared);
    return RankWidth'(count < free_shared ? count : free_shared);
  endfunction

  (* keep *)logic [RankWidth-1:0] convert_shared_stay;
  (* keep *)logic [RankWidth-1:0] convert_shared_taken;
  (* keep *)logic [RankWidth-1:0] convert_shared_joined;

  assign convert_shared_stay   = taken_by(FreeWidth'(candidates), free_view);
  assign convert_shared_taken  = taken_by(FreeWidth'(candidates), free_view_taken);
  assign convert_shared_joined = taken_by(FreeWidth'(candidates) + FreeWidth'(1), free_view);

  // XOFF TERMS
  // xoff uses the settings of the register block as they are now. With level =
  // XOFF_LEVEL + headroom keys, xoff is high when the limit room is at most the
  // level, or when both the free shared entries and the free shared entries plus
  // the reserve room are, which is the pooled room without its floor at zero. Each
  // of the three comparisons is kept as a table over the offsets of the cycle's
  // events (release, conversion, give, push).
  room_t                base_now;  // free shared entries before the give
  (* keep *)above_t [Tenants-1:0] limit_level_table;
  (* keep *)above_t [Tenants-1:0] free_level_table;
  (* keep *)above_t [Tenants-1:0] pooled_level_table;
  logic   [Tenants-1:0] xoff_stay;
  logic   [Tenants-1:0] xoff_shared;
  logic   [Tenants-1:0] xoff_headroom;
  logic   [Tenants-1:0] xoff_pushed;

  always_comb begin
    base_now = pool_now - room_t'(shared_used_q) - room_t'(convert_shared_q);
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      room_t level_base;
      level_base = room_t'(regs_tenant_cfg[tenant].xoff_level)
          + room_t'(headroom_total_q[tenant]) + room_t'(occupancy_q[tenant]);
      limit_level_table[tenant] = above(room_t'(regs_tenant_cfg[tenant].limit) - level_base);
      free_level_table[tenant] = above(base_now - room_t'(regs_tenant_cfg[tenant].xoff_level) -
                                       room_t'(headroom_total_q[tenant]));
      pooled_level_table[tenant] =
          above(base_now + room_t'(regs_tenant_cfg[tenant].reserve) - level_base);
    end
  end

  // One outcome: pushed adds an ordinary key of the tenant, taken the shared entries
  // it or another push takes, raised the headroom key it adds to the level.
  function automatic logic xoff_of(above_t limit_level, above_t free_level, above_t pooled_level,
                                   offset_t released, offset_t leaving, offset_t give,
                                   offset_t pushed, offset_t taken, offset_t raised);
    return !above_by(limit_level, pushed + raised - released) ||
        (!above_by(free_level, taken + raised - give - leaving) &&
         !above_by(pooled_level, taken + pushed + raised - give - released));
  endfunction

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      xoff_stay[tenant] = xoff_of(
        limit_level_table[tenant],
        free_level_table[tenant],
        pooled_level_table[tenant],
        release_offset[tenant],
        leaving_offset[tenant],
        give_offset,
        4'sd0,
        4'sd0,
        4'sd0
      );
      xoff_shared[tenant] = xoff_of(
        limit_level_table[tenant],
        free_level_table[tenant],
        pooled_level_table[tenant],
        release_offset[tenant],
        leaving_offset[tenant],
        give_offset,
        4'sd0,
        4'sd1,
        4'sd0
      );
      xoff_headroom[tenant] = xoff_of(
        limit_level_table[tenant],
        free_level_table[tenant],
        pooled_level_table[tenant],
        release_offset[tenant],
        leaving_offset[tenant],
        give_offset,
        4'sd0,
        4'sd0,
        4'sd1
      );
      xoff_pushed[tenant] = xoff_of(
        limit_level_table[tenant],
        free_level_table[tenant],
        pooled_level_table[tenant],
        release_offset[tenant],
        leaving_offset[tenant],
        give_offset,
        4'sd1,
        offset_t'(take_if_push[tenant]),
        4'sd0
      );
    end
  end

  // Free shared entries for the register block
  function automatic logic [BudgetWidth-1:0] clamp_count(room_t value);
    return value > room_t'(0) ? BudgetWidth'(value) : '0;
  endfunction

  room_t                   shared_free_now;
  logic  [BudgetWidth-1:0] shared_free_stay;
  logic  [BudgetWidth-1:0] shared_free_taken;

  assign shared_free_now   = base_now + room_t'(shared_give);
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

  // A tenant takes a headroom key only while it holds fewer than HeadroomPerTenant
  // over all sources. The count comes from the registers, and the keys leaving and
  // the push move the threshold.
  logic [Tenants-1:0] headroom_ok_next;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      logic [HeadroomTotalWidth-1:0] headroom_room;
      headroom_room = HeadroomTotalWidth'(HeadroomPerTenant)
          + HeadroomTotalWidth'(headroom_leaving[tenant]);
      headroom_ok_next[tenant] = push_headroom[tenant]
          ? headroom_total_q[tenant] + HeadroomTotalWidth'(1) < headroom_room
          : headroom_total_q[tenant] < headroom_room;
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

  // Headroom keys of all tenants for the register block
  logic [BudgetWidth-1:0] headroom_held_next;

  always_comb begin
    headroom_held_next = '0;
    for (int source = 0; source < Sources; source++) begin
      headroom_held_next += BudgetWidth'(source_headroom_early[source])
          + BudgetWidth'(push_source_headroom[source]);
    end
  end

  // ROOM TABLE REGISTERS
  logic [Tenants-1:0] occupancy_rise;
  logic [Tenants-1:0] occupancy_fall;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      occupancy_rise[tenant] = (convert_q[tenant] || push_ordinary[tenant])
          && !release_ordinary[tenant];
      occupancy_fall[tenant] = release_ordinary[tenant] && !convert_q[tenant]
          && !push_ordinary[tenant];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_table_q   <= {Tenants{above(room_t'(DefaultLimit))}};
      reserve_table_q <= {Tenants{above(room_t'(DefaultReserve))}};
    end else begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (occupancy_rise[tenant]) begin
          limit_table_q[tenant]   <= limit_table_rise[tenant];
          reserve_table_q[tenant] <= reserve_table_rise[tenant];
        end else if (occupancy_fall[tenant]) begin
          limit_table_q[tenant]   <= limit_table_fall[tenant];
          reserve_table_q[tenant] <= reserve_table_fall[tenant];
        end else begin
          limit_table_q[tenant]   <= limit_table_stay[tenant];
          reserve_table_q[tenant] <= reserve_table_stay[tenant];
        end
      end
    end
  end

  // FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_ig_ordinary_ok     <= '0;
      kb_ig_headroom_free   <= '0;
      kb_ig_headroom_ok     <= '0;
      key_xoff              <= '0;
      kb_regs_empty         <= '1;
      kb_regs_shared_free   <= BudgetWidth'(ReserveSumMax - Tenants * DefaultReserve);
      kb_regs_headroom_held <= '0;
    end else begin
      kb_ig_ordinary_ok     <= ordinary_ok_next;
      kb_ig_headroom_free   <= headroom_free_next;
      kb_ig_headroom_ok     <= headroom_ok_next;
      key_xoff              <= xoff_next;
      kb_regs_empty         <= empty_next;
      kb_regs_shared_free   <= shared_take ? shared_free_taken : shared_free_stay;
      kb_regs_headroom_held <= headroom_held_next;
    end
  end

endmodule
