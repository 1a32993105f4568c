// Assertions on the pass scheduler.
module pac_pass_sched_checker
  import pac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input pac_tenant_cfg_t [Tenants-1:0] regs_tenant_cfg,
    input logic [GapWidth-1:0] regs_update_gap,
    input logic [Tenants-1:0] kb_sched_ready_nonempty,
    input logic [Tenants-1:0] kb_sched_wait_nonempty,
    input logic upd_sched_slot_request,
    input logic sched_upd_slot_grant_sc0,
    input logic upd_sched_control_valid,
    input pac_control_e upd_sched_control_kind,
    input logic [TenantWidth-1:0] upd_sched_control_tenant,
    input logic sched_upd_control_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input pac_complete_t bm_complete_rb0,
    /* verilator lint_on UNUSEDSIGNAL */
    input pac_pass_kind_e sched_grant_kind_sc0,
    input logic [TenantWidth-1:0] sched_grant_tenant_sc0,
    input logic sched_grant_generation_sc0,
    input logic [Tenants-1:0] sched_regs_fence_pending,
    input logic [Tenants-1:0] sched_regs_flip_pending,
    input logic [Tenants-1:0] sched_regs_fence_done,
    input logic [Tenants-1:0] sched_regs_flip_done,
    input logic [Tenants-1:0][WeightWidth-1:0] credit,
    input logic [Tenants-1:0] credit_nonzero,
    input logic refill_sc0,
    input logic [Tenants-1:0] generation,
    input logic [Tenants-1:0][1:0][EntryWidth:0] inflight_count
);

  localparam int WaitWidth = 16;
  localparam int TotalWidth = WeightWidth + TenantWidth;
  localparam int SinceWidth = 8;
  localparam int CountWidth = EntryWidth + 2;
  localparam int TurnSlack = Tenants - 2;  // other tenants a grant can pass over after a refill

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // DECODE
  logic [Tenants-1:0] control_onehot;
  logic [Tenants-1:0] fence_accept;
  logic [Tenants-1:0] flip_accept;
  logic [Tenants-1:0] eligible;
  logic               pass_kind;
  logic [Tenants-1:0] pass_granted;
  logic [Tenants-1:0] first_granted;
  logic [Tenants-1:0] complete_done;

  assign control_onehot = Tenants'(1) << upd_sched_control_tenant;
  assign fence_accept = (upd_sched_control_valid && sched_upd_control_ready &&
                         upd_sched_control_kind == ControlFence) ? control_onehot : '0;
  assign flip_accept = (upd_sched_control_valid && sched_upd_control_ready &&
                        upd_sched_control_kind == ControlFlip) ? control_onehot : '0;

  assign eligible = kb_sched_ready_nonempty | (kb_sched_wait_nonempty & ~sched_regs_flip_pending);
  assign pass_kind = sched_grant_kind_sc0 == PassFirst || sched_grant_kind_sc0 == PassNext;
  assign pass_granted = pass_kind ? (Tenants'(1) << sched_grant_tenant_sc0) : '0;
  assign first_granted = (sched_grant_kind_sc0 == PassFirst) ? pass_granted : '0;
  assign complete_done = (bm_complete_rb0.valid && !bm_complete_rb0.recirculate) ?
      (Tenants'(1) << bm_complete_rb0.tenant) : '0;

  // KEYS COUNTED BY THE SCHEDULER
  // The design adds a first pass to its counts one cycle late, so the grant of
  // the previous cycle is added here before any count is judged.
  logic [Tenants-1:0]                      last_first_q;
  logic                                    last_generation_q;
  logic [Tenants-1:0][1:0][CountWidth-1:0] counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_first_q <= '0;
      last_generation_q <= 1'b0;
    end else begin
      last_first_q <= first_granted;
      last_generation_q <= sched_grant_generation_sc0;
    end
  end

  always_comb begin
    for (int t = 0; t < Tenants; t++) begin
      for (int g = 0; g < 2; g++) begin
        counted[t][g] = CountWidth'(inflight_count[t][g]) +
            CountWidth'(last_first_q[t] && last_generation_q == 1'(g));
      end
    end
  end

  // INPUT RULES
  a_gap_range :
  assert property (regs_update_gap >= GapWidth'(UpdateGapMin) &&
                   regs_update_gap <= GapWidth'(UpdateGapMax));

  a_control_hold :
  assert property (upd_sched_control_valid && !sched_upd_control_ready |=>
                   upd_sched_control_valid && $stable(
      upd_sched_control_kind
  ) && $stable(
      upd_sched_control_tenant
  ));

  a_slot_request_hold :
  assert property (upd_sched_slot_request && !sched_upd_slot_grant_sc0 |=> upd_sched_slot_request);

  a_complete_counted :
  assert property (bm_complete_rb0.valid && !bm_complete_rb0.recirculate |->
                   counted[bm_complete_rb0.tenant][bm_complete_rb0.generation] != '0);

  // GRANT RULES
  a_update_kind :
  assert property (sched_upd_slot_grant_sc0 == (sched_grant_kind_sc0 == PassUpdate));

  a_update_requested :
  assert property (sched_upd_slot_grant_sc0 |-> upd_sched_slot_request);

  a_next_ready :
  assert property (sched_grant_kind_sc0 == PassNext |->
                   kb_sched_ready_nonempty[sched_grant_tenant_sc0]);

  a_first_waiting :
  assert property (sched_grant_kind_sc0 == PassFirst |->
                   kb_sched_wait_nonempty[sched_grant_tenant_sc0] &&
                   !kb_sched_ready_nonempty[sched_grant_tenant_sc0] &&
                   !sched_regs_flip_pending[sched_grant_tenant_sc0]);

  a_work_conserving :
  assert property (!sched_upd_slot_grant_sc0 && |eligible |-> pass_kind);

  a_idle_when_empty :
  assert property (!sched_upd_slot_grant_sc0 && !(|eligible) |-> sched_grant_kind_sc0 == PassNone);

  a_first_generation :
  assert property (sched_grant_kind_sc0 == PassFirst |->
                   sched_grant_generation_sc0 == generation[sched_grant_tenant_sc0]);

  // UPDATE SLOT SPACING
  logic [SinceWidth-1:0] update_since_q;
  logic [SinceWidth-1:0] update_wait_q;
  logic                  update_gap_met;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_since_q <= '1;
      update_wait_q  <= '0;
    end else begin
      if (sched_upd_slot_grant_sc0) begin
        update_since_q <= SinceWidth'(1);
      end else if (update_since_q != '1) begin
        update_since_q <= update_since_q + 1'b1;
      end
      if (upd_sched_slot_request && !sched_upd_slot_grant_sc0) begin
        update_wait_q <= update_wait_q + 1'b1;
      end else begin
        update_wait_q <= '0;
      end
    end
  end

  assign update_gap_met = update_since_q >= SinceWidth'(regs_update_gap);

  a_update_gap :
  assert property (sched_upd_slot_grant_sc0 |-> update_gap_met);

  a_update_prompt :
  assert property (upd_sched_slot_request && update_gap_met |-> sched_upd_slot_grant_sc0);

  a_update_within_gap :
  assert property (upd_sched_slot_request && !sched_upd_slot_grant_sc0 |->
                   update_wait_q + SinceWidth'(2) <= SinceWidth'(regs_update_gap));

  // CONTROL HANDSHAKE
  a_control_ready :
  assert property (sched_upd_control_ready ==
                   ((upd_sched_control_kind == ControlFence) ?
                    !sched_regs_fence_pending[upd_sched_control_tenant] :
                    !sched_regs_flip_pending[upd_sched_control_tenant]));

  // REFILL
  a_refill_needed :
  assert property (refill_sc0 |->
                   !sched_upd_slot_grant_sc0 && |eligible && !(|(eligible & credit_nonzero)));

  a_refill_taken :
  assert property (!sched_upd_slot_grant_sc0 && |eligible && !(|(eligible & credit_nonzero)) |->
                   refill_sc0);

  // SERVICE BOUND
  // A window of waiting cycles is checked only when every credit is known to
  // be at most its weight, which a weight write breaks until the next refill.
  logic [   Tenants-1:0][WeightWidth-1:0] weight;
  logic [   Tenants-1:0][WeightWidth-1:0] weight_q;
  logic                                   history_q;
  logic                                   weight_changed;
  logic                                   settled_q;
  logic                                   settled;
  logic [TotalWidth-1:0]                  weight_total;

  always_comb begin
    weight_total = '0;
    for (int t = 0; t < Tenants; t++) begin
      weight[t] = regs_tenant_cfg[t].weight;
      weight_total = weight_total + TotalWidth'(weight[t]);
    end
  end

  assign weight_changed = history_q && (weight != weight_q);
  assign settled = settled_q && !weight_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= 1'b0;
      settled_q <= 1'b1;
    end else begin
      history_q <= 1'b1;
      settled_q <= refill_sc0 || settled;
    end
  end

  always_ff @(posedge clk) begin
    weight_q <= weight;
  end

  for (genvar t = 0; t < Tenants; t++) begin : g_tenant
    logic                  waiting;
    logic [ WaitWidth-1:0] wait_cycles_q;  // waiting cycles before this one
    logic [ WaitWidth-1:0] wait_slots_q;
    logic                  window_ok_q;
    logic                  window_ok;
    logic [ WaitWidth-1:0] wait_bound;
    logic [CountWidth-1:0] inflight_q;  // first passes not yet done, counted here
    logic                  both_drained;
    logic                  current_drained;
    logic                  previous_drained;

    assign waiting = eligible[t] && !pass_granted[t];
    assign window_ok = ((wait_cycles_q == '0) || window_ok_q) && settled;
    assign wait_bound = WaitWidth'(weight_total - TotalWidth'(weight[t])) +
        WaitWidth'(TurnSlack) + wait_slots_q + WaitWidth'(sched_upd_slot_grant_sc0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_cycles_q <= '0;
        wait_slots_q  <= '0;
        window_ok_q   <= 1'b1;
      end else if (waiting) begin
        if (wait_cycles_q != '1) begin
          wait_cycles_q <= wait_cycles_q + 1'b1;
        end
        wait_slots_q <= wait_slots_q + WaitWidth'(sched_upd_slot_grant_sc0);
        window_ok_q  <= window_ok;
      end else begin
        wait_cycles_q <= '0;
        wait_slots_q  <= '0;
        window_ok_q   <= 1'b1;
      end
    end

    a_service_bound :
    assert property (waiting && window_ok |-> wait_cycles_q + 1'b1 <= wait_bound);

    // Credits
    a_credit_flag :
    assert property (credit_nonzero[t] == (credit[t] != '0));

    a_credit_charged :
    assert property (pass_granted[t] && !refill_sc0 |-> credit_nonzero[t]);

    a_credit_decrement :
    assert property (pass_granted[t] && !refill_sc0 |=> credit[t] == $past(credit[t]) - 1'b1);

    a_credit_refill_grant :
    assert property (pass_granted[t] && refill_sc0 |=> credit[t] == $past(weight[t]) - 1'b1);

    a_credit_refill :
    assert property (!pass_granted[t] && refill_sc0 |=> credit[t] == $past(weight[t]));

    a_credit_hold :
    assert property (!pass_granted[t] && !refill_sc0 |=> $stable(credit[t]));

    a_weight_nonzero :
    assert property (weight[t] != '0);

    // In-flight keys
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q <= '0;
      end else if (first_granted[t] && !complete_done[t]) begin
        inflight_q <= inflight_q + 1'b1;
      end else if (complete_done[t] && !first_granted[t]) begin
        inflight_q <= inflight_q - 1'b1;
      end
    end

    assign both_drained = counted[t][0] == '0 && counted[t][1] == '0;
    assign current_drained = counted[t][generation[t]] == '0;
    assign previous_drained = counted[t][!generation[t]] == '0;

    a_inflight_total :
    assert property (inflight_q == counted[t][0] + counted[t][1]);

    // Fence
    a_fence_generation_toggle :
    assert property (fence_accept[t] |=> generation[t] != $past(generation[t]));

    a_fence_generation_hold :
    assert property (!fence_accept[t] |=> $stable(generation[t]));

    a_fence_done_pending :
    assert property (sched_regs_fence_done[t] |-> sched_regs_fence_pending[t] || fence_accept[t]);

    a_fence_done_drained :
    assert property (sched_regs_fence_pending[t] |-> sched_regs_fence_done[t] == previous_drained);

    a_fence_done_taken :
    assert property (fence_accept[t] |->
                     sched_regs_fence_done[t] == (current_drained && !first_granted[t]));

    a_fence_idle_drained :
    assert property (!sched_regs_fence_pending[t] |-> previous_drained);

    a_fence_set :
    assert property (fence_accept[t] && !sched_regs_fence_done[t] |=> sched_regs_fence_pending[t]);

    a_fence_clear :
    assert property (sched_regs_fence_done[t] |=> !sched_regs_fence_pending[t]);

    // Flip
    a_flip_no_first :
    assert property (sched_regs_flip_pending[t] || sched_regs_flip_done[t] |-> !first_granted[t]);

    a_flip_done_drained :
    assert property (sched_regs_flip_done[t] |->
                     (sched_regs_flip_pending[t] || flip_accept[t]) && both_drained);

    a_flip_prompt :
    assert property (sched_regs_flip_pending[t] && both_drained |-> sched_regs_flip_done[t]);

    a_flip_done_taken :
    assert property (flip_accept[t] |->
                     sched_regs_flip_done[t] == (both_drained && !first_granted[t]));

    a_flip_set :
    assert property (flip_accept[t] && !sched_regs_flip_done[t] |=> sched_regs_flip_pending[t]);

    a_flip_clear :
    assert property (sched_regs_flip_done[t] |=> !sched_regs_flip_pending[t]);
  end

endmodule

bind pac_pass_sched pac_pass_sched_checker u_checker (.*);
