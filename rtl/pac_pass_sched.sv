// Pass scheduler: one pipeline slot per cycle to a tenant pass or an update slot.
module pac_pass_sched
  import pac_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  pac_tenant_cfg_t [    Tenants-1:0] regs_tenant_cfg,
    input  logic            [   GapWidth-1:0] regs_update_gap,
    input  logic            [    Tenants-1:0] kb_sched_ready_nonempty,
    input  logic            [    Tenants-1:0] kb_sched_wait_nonempty,
    input  logic                              upd_sched_slot_request,
    output logic                              sched_upd_slot_grant_sc0,
    input  logic                              upd_sched_control_valid,
    input  pac_control_e                      upd_sched_control_kind,
    input  logic            [TenantWidth-1:0] upd_sched_control_tenant,
    output logic                              sched_upd_control_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pac_complete_t                     bm_complete_rb0,
    /* verilator lint_on UNUSEDSIGNAL */
    output pac_pass_kind_e                    sched_grant_kind_sc0,
    output logic            [TenantWidth-1:0] sched_grant_tenant_sc0,
    output logic                              sched_grant_generation_sc0,
    output logic            [    Tenants-1:0] sched_regs_fence_pending,
    output logic            [    Tenants-1:0] sched_regs_flip_pending,
    output logic            [    Tenants-1:0] sched_regs_fence_done,
    output logic            [    Tenants-1:0] sched_regs_flip_done
);

  localparam int InflightWidth = EntryWidth + 1;  // 0 to Entries
  localparam int Generations = 2;

  // Bits strictly above the lowest set bit, as a log-depth prefix OR
  function automatic logic [Tenants-1:0] bits_above_lowest(input logic [Tenants-1:0] request);
    logic [Tenants-1:0] above;
    above = request << 1;
    for (int shift = 1; shift < Tenants; shift = shift * 2) begin
      above = above | (above << shift);
    end
    return above;
  endfunction

  function automatic logic [Tenants-1:0] lowest_set(input logic [Tenants-1:0] request);
    return request & ~bits_above_lowest(request);
  endfunction

  function automatic logic [Tenants-1:0] round_robin_pick(input logic [Tenants-1:0] request,
                                                          input logic [Tenants-1:0] upper);
    logic [Tenants-1:0] upper_request;
    upper_request = request & upper;
    return (|upper_request) ? lowest_set(upper_request) : lowest_set(request);
  endfunction

  function automatic logic [TenantWidth-1:0] onehot_index(input logic [Tenants-1:0] onehot);
    logic [TenantWidth-1:0] index;
    index = '0;
    for (int t = 0; t < Tenants; t++) begin
      if (onehot[t]) begin
        index = index | TenantWidth'(t);
      end
    end
    return index;
  endfunction

  // STATE
  logic [Tenants-1:0][WeightWidth-1:0] credit;
  logic [Tenants-1:0] credit_nonzero;  // credit != 0
  logic [Tenants-1:0] pointer_mask;  // tenants after the last grant
  logic [GapWidth-1:0] update_since;  // saturating
  logic [Tenants-1:0] generation;
  logic [Tenants-1:0][Generations-1:0][InflightWidth-1:0] inflight_count;
  logic [Tenants-1:0] first_grant_sc1;  // not yet in the counts
  logic first_generation_sc1;
  logic [Tenants-1:0] fence_pending;
  logic [Tenants-1:0] flip_pending;

  // ELIGIBILITY
  logic [Tenants-1:0] eligible_sc0;
  logic [Tenants-1:0] candidate_sc0;
  logic any_eligible_sc0;
  logic any_candidate_sc0;

  assign eligible_sc0 = kb_sched_ready_nonempty | (kb_sched_wait_nonempty & ~flip_pending);
  assign candidate_sc0 = eligible_sc0 & credit_nonzero;
  assign any_eligible_sc0 = |eligible_sc0;
  assign any_candidate_sc0 = |candidate_sc0;

  // UPDATE SLOT
  logic update_gap_met;
  logic update_grant_sc0;

  assign update_gap_met   = update_since >= regs_update_gap;
  assign update_grant_sc0 = upd_sched_slot_request && update_gap_met;

  // TENANT PICK
  // Both picks run in parallel and the refill decision only selects between them.
  logic [Tenants-1:0] candidate_pick_sc0;
  logic [Tenants-1:0] eligible_pick_sc0;
  logic [Tenants-1:0] tenant_grant_sc0;
  logic [Tenants-1:0] first_grant_sc0;
  logic               refill_sc0;
  logic               pass_grant_sc0;
  logic               next_pass_sc0;

  assign candidate_pick_sc0 = round_robin_pick(candidate_sc0, pointer_mask);
  assign eligible_pick_sc0 = round_robin_pick(eligible_sc0, pointer_mask);

  assign refill_sc0 = !update_grant_sc0 && !any_candidate_sc0 && any_eligible_sc0;
  assign pass_grant_sc0 = !update_grant_sc0 && any_eligible_sc0;

  always_comb begin
    tenant_grant_sc0 = '0;
    if (!update_grant_sc0) begin
      tenant_grant_sc0 = any_candidate_sc0 ? candidate_pick_sc0 : eligible_pick_sc0;
    end
  end

  assign next_pass_sc0   = |(tenant_grant_sc0 & kb_sched_ready_nonempty);
  assign first_grant_sc0 = tenant_grant_sc0 & ~kb_sched_ready_nonempty;

  // GRANT OUTPUTS
  always_comb begin
    if (update_grant_sc0) begin
      sched_grant_kind_sc0 = PassUpdate;
    end else if (!pass_grant_sc0) begin
      sched_grant_kind_sc0 = PassNone;
    end else if (next_pass_sc0) begin
      sched_grant_kind_sc0 = PassNext;
    end else begin
      sched_grant_kind_sc0 = PassFirst;
    end
  end

  assign sched_grant_tenant_sc0 = onehot_index(tenant_grant_sc0);
  assign sched_grant_generation_sc0 = |(tenant_grant_sc0 & generation);
  assign sched_upd_slot_grant_sc0 = update_grant_sc0;

  // CREDITS
  for (genvar t = 0; t < Tenants; t++) begin : g_credit
    logic [WeightWidth-1:0] weight;
    logic                   credit_load;
    logic [WeightWidth-1:0] credit_next;
    logic                   credit_nonzero_next;

    assign weight = regs_tenant_cfg[t].weight;
    assign credit_load = refill_sc0 || tenant_grant_sc0[t];

    always_comb begin
      if (refill_sc0) begin
        credit_next = tenant_grant_sc0[t] ? weight - 1'b1 : weight;
        credit_nonzero_next = tenant_grant_sc0[t] ? (weight > WeightWidth'(1)) : (|weight);
      end else begin
        credit_next = credit[t] - 1'b1;
        credit_nonzero_next = credit[t] > WeightWidth'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit[t] <= '0;
        credit_nonzero[t] <= 1'b0;
      end else if (credit_load) begin
        credit[t] <= credit_next;
        credit_nonzero[t] <= credit_nonzero_next;
      end
    end
  end

  // ROUND ROBIN POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_mask <= '0;
    end else if (pass_grant_sc0) begin
      pointer_mask <= bits_above_lowest(tenant_grant_sc0);
    end
  end

  // UPDATE GAP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_since <= '1;
    end else if (update_grant_sc0) begin
      update_since <= GapWidth'(1);
    end else if (update_since != '1) begin
      update_since <= update_since + 1'b1;
    end
  end

  // CONTROL REQUESTS
  logic [Tenants-1:0] control_tenant_onehot;
  logic [Tenants-1:0] fence_accept;
  logic [Tenants-1:0] flip_accept;

  assign control_tenant_onehot = Tenants'(1) << upd_sched_control_tenant;

  assign sched_upd_control_ready = (upd_sched_control_kind == ControlFence) ?
      !fence_pending[upd_sched_control_tenant] : !flip_pending[upd_sched_control_tenant];

  assign fence_accept = (upd_sched_control_valid && upd_sched_control_kind == ControlFence) ?
      control_tenant_onehot & ~fence_pending : '0;
  assign flip_accept = (upd_sched_control_valid && upd_sched_control_kind == ControlFlip) ?
      control_tenant_onehot & ~flip_pending : '0;

  // IN-FLIGHT KEYS PER GENERATION
  // A first pass is added to the counts one cycle after its grant, which keeps
  // the counter adders off the grant path. The drain checks below look at the
  // registered grant as well.
  logic               complete_done_rb0;
  logic [Tenants-1:0] complete_tenant_rb0;

  assign complete_done_rb0   = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign complete_tenant_rb0 = complete_done_rb0 ? (Tenants'(1) << bm_complete_rb0.tenant) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_grant_sc1 <= '0;
      first_generation_sc1 <= 1'b0;
    end else begin
      first_grant_sc1 <= first_grant_sc0;
      first_generation_sc1 <= sched_grant_generation_sc0;
    end
  end

  for (genvar t = 0; t < Tenants; t++) begin : g_inflight
    for (genvar g = 0; g < Generations; g++) begin : g_generation
      logic increment;
      logic decrement;

      assign increment = first_grant_sc1[t] && (first_generation_sc1 == 1'(g));
      assign decrement = complete_tenant_rb0[t] && (bm_complete_rb0.generation == 1'(g));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inflight_count[t][g] <= '0;
        end else if (increment && !decrement) begin
          inflight_count[t][g] <= inflight_count[t][g] + 1'b1;
        end else if (decrement && !increment) begin
          inflight_count[t][g] <= inflight_count[t][g] - 1'b1;
        end
      end
    end
  end

  // FENCE AND FLIP
  logic [Tenants-1:0] current_drained;
  logic [Tenants-1:0] previous_drained;
  logic [Tenants-1:0] fence_done;
  logic [Tenants-1:0] flip_done;

  for (genvar t = 0; t < Tenants; t++) begin : g_drained
    assign current_drained[t] = inflight_count[t][generation[t]] == '0 &&
        !(first_grant_sc1[t] && first_generation_sc1 == generation[t]);
    assign previous_drained[t] = inflight_count[t][!generation[t]] == '0 &&
        !(first_grant_sc1[t] && first_generation_sc1 != generation[t]);
  end

  // A first pass granted in the cycle a fence or flip is taken belongs before
  // it, so the command can only finish in that cycle when there is none.
  assign fence_done = (fence_pending & previous_drained) |
      (fence_accept & current_drained & ~first_grant_sc0);
  assign flip_done = (flip_pending | (flip_accept & ~first_grant_sc0)) &
      current_drained & previous_drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation <= '0;
      fence_pending <= '0;
      flip_pending <= '0;
    end else begin
      generation <= generation ^ fence_accept;
      fence_pending <= (fence_pending | fence_accept) & ~fence_done;
      flip_pending <= (flip_pending | flip_accept) & ~flip_done;
    end
  end

  assign sched_regs_fence_pending = fence_pending;
  assign sched_regs_flip_pending = flip_pending;
  assign sched_regs_fence_done = fence_done;
  assign sched_regs_flip_done = flip_done;

endmodule
