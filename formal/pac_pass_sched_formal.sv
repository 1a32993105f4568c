// Proof harness of the pass scheduler: grant rules, update spacing and the service bound.
module pac_pass_sched_formal
  import pac_pkg::*;
#(
    parameter int WeightMax = 255,     // largest weight taken by the proof
    parameter bit ControlIdle = 1'b0   // set to keep fences and flips out of the proof
) (
    input logic                              clk,
    input pac_tenant_cfg_t [    Tenants-1:0] regs_tenant_cfg,
    input logic            [   GapWidth-1:0] regs_update_gap,
    input logic            [    Tenants-1:0] kb_sched_ready_nonempty,
    input logic            [    Tenants-1:0] kb_sched_wait_nonempty,
    input logic                              upd_sched_slot_request,
    input logic                              upd_sched_control_valid,
    input pac_control_e                      upd_sched_control_kind,
    input logic            [TenantWidth-1:0] upd_sched_control_tenant,
    input pac_complete_t                     bm_complete_rb0,
    input logic            [TenantWidth-1:0] watched  // any tenant, held for the run
);

  localparam int ServiceSlack = Tenants - 1;  // turns a grant can wait beyond the weights
  localparam int CreditWidth = $clog2(WeightMax + 1);
  localparam int TotalWidth = CreditWidth + TenantWidth;  // sums of credits or weights
  localparam int WaitWidth = TotalWidth + 2 > 10 ? TotalWidth + 2 : 10;
  localparam int Nodes = 2 * Tenants;  // sum tree, node 1 the root, tenant t at leaf Tenants + t
  localparam int CountWidth = EntryWidth + 2;

  // RESET
  // Reset is applied in the first cycle only.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // DESIGN
  logic                   sched_upd_slot_grant_sc0;
  logic                   sched_upd_control_ready;
  pac_pass_kind_e         sched_grant_kind_sc0;
  logic [TenantWidth-1:0] sched_grant_tenant_sc0;
  logic                   sched_grant_generation_sc0;
  logic [    Tenants-1:0] sched_regs_fence_pending;
  logic [    Tenants-1:0] sched_regs_flip_pending;
  logic [    Tenants-1:0] sched_regs_fence_done;
  logic [    Tenants-1:0] sched_regs_flip_done;

  pac_pass_sched u_sched (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_tenant_cfg           (regs_tenant_cfg),
      .regs_update_gap           (regs_update_gap),
      .kb_sched_ready_nonempty   (kb_sched_ready_nonempty),
      .kb_sched_wait_nonempty    (kb_sched_wait_nonempty),
      .upd_sched_slot_request    (upd_sched_slot_request),
      .sched_upd_slot_grant_sc0  (sched_upd_slot_grant_sc0),
      .upd_sched_control_valid   (upd_sched_control_valid),
      .upd_sched_control_kind    (upd_sched_control_kind),
      .upd_sched_control_tenant  (upd_sched_control_tenant),
      .sched_upd_control_ready   (sched_upd_control_ready),
      .bm_complete_rb0           (bm_complete_rb0),
      .sched_grant_kind_sc0      (sched_grant_kind_sc0),
      .sched_grant_tenant_sc0    (sched_grant_tenant_sc0),
      .sched_grant_generation_sc0(sched_grant_generation_sc0),
      .sched_regs_fence_pending  (sched_regs_fence_pending),
      .sched_regs_flip_pending   (sched_regs_flip_pending),
      .sched_regs_fence_done     (sched_regs_fence_done),
      .sched_regs_flip_done      (sched_regs_flip_done)
  );

  // DECODE
  logic [    Tenants-1:0] eligible;
  logic                   pass_granted;
  logic [    Tenants-1:0] granted;
  logic [    Tenants-1:0] first_granted;
  logic                   update_granted;
  logic [    Tenants-1:0] weight_nonzero;
  logic [Tenants-1:0][WeightWidth-1:0] weight;

  assign eligible       = kb_sched_ready_nonempty | (kb_sched_wait_nonempty & ~sched_regs_flip_pending);
  assign pass_granted   = sched_grant_kind_sc0 == PassFirst || sched_grant_kind_sc0 == PassNext;
  assign granted        = pass_granted ? (Tenants'(1) << sched_grant_tenant_sc0) : '0;
  assign first_granted  = (sched_grant_kind_sc0 == PassFirst) ? granted : '0;
  assign update_granted = sched_upd_slot_grant_sc0;

  always_comb begin
    for (int t = 0; t < Tenants; t++) begin
      weight[t] = regs_tenant_cfg[t].weight;
    end
  end

  // ENVIRONMENT
  // Weights lie between 1 and WeightMax and UPDATE_GAP is held at one value
  // from 2 to 64. The update engine holds a slot request until it is granted
  // and a control request until it is taken.
  logic [GapWidth-1:0] gap_q;
  logic                request_q;
  logic                request_granted_q;
  logic                control_q;
  logic                control_ready_q;
  pac_control_e        control_kind_q;
  logic [TenantWidth-1:0] control_tenant_q;

  always_ff @(posedge clk) begin
    gap_q             <= regs_update_gap;
    request_q         <= rst_n && upd_sched_slot_request;
    request_granted_q <= update_granted;
    control_q         <= rst_n && upd_sched_control_valid;
    control_ready_q   <= sched_upd_control_ready;
    control_kind_q    <= upd_sched_control_kind;
    control_tenant_q  <= upd_sched_control_tenant;
  end

  for (genvar t = 0; t < Tenants; t++) begin : g_weight
    always_comb begin
      m_weight_range :
      assume (weight[t] != '0 && weight[t] <= WeightWidth'(WeightMax));
    end
  end

  always_comb begin
    m_gap_range :
    assume (regs_update_gap >= GapWidth'(UpdateGapMin) && regs_update_gap <= GapWidth'(UpdateGapMax));
    if (rst_n) begin
      m_gap_held :
      assume (regs_update_gap == gap_q);
      m_request_held :
      assume (!request_q || request_granted_q || upd_sched_slot_request);
      m_control_held :
      assume (!control_q || control_ready_q || (upd_sched_control_valid
          && upd_sched_control_kind == control_kind_q
          && upd_sched_control_tenant == control_tenant_q));
    end
    if (ControlIdle) begin
      m_control_idle :
      assume (!upd_sched_control_valid);
    end
  end

  // Without control requests no fence or flip is ever pending.
  always_comb begin
    if (rst_n && ControlIdle) begin
      i_control_idle :
      assert (sched_regs_flip_pending == '0 && sched_regs_fence_pending == '0);
    end
  end

  // First passes in the pipeline, counted per tenant and fence generation. A
  // key is completed once, after its first pass, with the generation it was
  // granted with.
  logic [Tenants-1:0][1:0][CountWidth-1:0] in_flight;
  logic                                    complete_done;

  assign complete_done = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int t = 0; t < Tenants; t++) begin
        for (int g = 0; g < 2; g++) begin
          in_flight[t][g] <= in_flight[t][g]
              + CountWidth'(first_granted[t] && sched_grant_generation_sc0 == 1'(g))
              - CountWidth'(complete_done && bm_complete_rb0.tenant == TenantWidth'(t)
                            && bm_complete_rb0.generation == 1'(g));
        end
      end
    end
  end

  always_comb begin
    if (rst_n && complete_done) begin
      m_complete_counted :
      assume (in_flight[bm_complete_rb0.tenant][bm_complete_rb0.generation] != '0);
    end
  end

  // GRANTS
  // A pass goes only to a tenant with a pass ready, a first pass only when the
  // tenant has no next pass and no flip pending, and the slot is never idle
  // while a pass is ready and no update slot is granted.
  always_comb begin
    if (rst_n) begin
      a_update_requested :
      assert (!update_granted || upd_sched_slot_request);
      a_update_kind :
      assert (update_granted == (sched_grant_kind_sc0 == PassUpdate));
      a_work_conserving :
      assert (update_granted || pass_granted == (eligible != '0));
    end
    if (rst_n && sched_grant_kind_sc0 == PassNext) begin
      a_next_ready :
      assert (kb_sched_ready_nonempty[sched_grant_tenant_sc0]);
    end
    if (rst_n && sched_grant_kind_sc0 == PassFirst) begin
      a_first_waiting :
      assert (kb_sched_wait_nonempty[sched_grant_tenant_sc0]
          && !kb_sched_ready_nonempty[sched_grant_tenant_sc0]
          && !sched_regs_flip_pending[sched_grant_tenant_sc0]);
    end
  end

  // UPDATE SPACING
  // Cycles since the last update slot, saturating, and cycles a request has
  // waited.
  logic [WaitWidth-1:0] update_since;
  logic [WaitWidth-1:0] update_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_since <= '1;
      update_wait  <= '0;
    end else begin
      if (update_granted) begin
        update_since <= WaitWidth'(1);
      end else if (update_since != '1) begin
        update_since <= update_since + 1'b1;
      end
      if (upd_sched_slot_request && !update_granted) begin
        update_wait <= update_wait + 1'b1;
      end else begin
        update_wait <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n && update_granted) begin
      a_update_gap :
      assert (update_since >= WaitWidth'(regs_update_gap));
    end
    if (rst_n && upd_sched_slot_request) begin
      a_update_within_gap :
      assert (update_wait < WaitWidth'(regs_update_gap));
    end
  end

  // The design counts the same cycles, saturating at its own width, and a
  // request has waited fewer cycles than have passed since the last slot.
  always_comb begin
    if (rst_n) begin
      i_update_since :
      assert (u_sched.update_since == ((update_since >= WaitWidth'({GapWidth{1'b1}}))
          ? '1 : GapWidth'(update_since)));
      i_update_wait :
      assert (update_wait == '0 || (update_wait < update_since
          && update_wait < WaitWidth'(UpdateGapMax)));
    end
  end

  // SERVICE BOUND
  // A window is a run of cycles in which the watched tenant has a pass ready
  // and is not granted. It is judged only while the weights have not changed
  // since the last refill before it, and then ends with a grant by cycle
  // S + ServiceSlack + U, with S the weights of the other tenants and U the
  // update slots granted in the window.
  logic [TenantWidth-1:0]              watched_q;
  logic [Tenants-1:0][WeightWidth-1:0] weight_q;
  logic                                settled_q;
  logic                                settled;
  logic                                refill;

  always_ff @(posedge clk) begin
    watched_q <= watched;
    weight_q  <= weight;
  end

  always_comb begin
    if (rst_n) begin
      m_watched_held :
      assume (watched == watched_q);
    end
  end

  assign refill  = u_sched.refill_sc0;
  assign settled = settled_q && weight == weight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_q <= 1'b1;
    end else begin
      settled_q <= settled || refill;
    end
  end

  logic [TotalWidth-1:0] others_weight;

  logic                 waiting;
  logic [WaitWidth-1:0] wait_cycles;  // waiting cycles before this one
  logic [WaitWidth-1:0] wait_updates;
  logic                 window_ok_q;
  logic                 window_ok;
  logic [WaitWidth-1:0] wait_bound;

  assign waiting    = eligible[watched] && !granted[watched];
  assign window_ok  = (wait_cycles == '0 || window_ok_q) && settled;
  assign wait_bound = WaitWidth'(others_weight) + WaitWidth'(ServiceSlack) + wait_updates
      + WaitWidth'(update_granted);

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) begin
      wait_cycles  <= '0;
      wait_updates <= '0;
      window_ok_q  <= 1'b1;
    end else if (wait_cycles != '1) begin
      wait_cycles  <= wait_cycles + 1'b1;
      wait_updates <= wait_updates + WaitWidth'(update_granted);
      window_ok_q  <= window_ok;
    end else begin
      window_ok_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n && waiting && window_ok) begin
      a_service_bound :
      assert (wait_cycles + 1'b1 < wait_bound);
    end
  end

  // COVERS
  // A refill that grants in its own cycle, a flip holding back first passes, a
  // fence completed, a slot request waiting out a long gap, and a window with
  // an update slot in it.
  always_comb begin
    if (rst_n) begin
      c_refill_grant :
      cover (refill && pass_granted);
      c_flip_pending :
      cover (sched_regs_flip_pending != '0 && sched_grant_kind_sc0 == PassNext);
      c_fence_done :
      cover (sched_regs_fence_done != '0 && !update_granted);
      c_gap_wait :
      cover (update_wait + 1'b1 == WaitWidth'(regs_update_gap) && regs_update_gap > GapWidth'(4));
      c_window :
      cover (waiting && window_ok && wait_cycles == WaitWidth'(4) && wait_updates != '0);
    end
  end

  // Induction invariants of the bound
  // Credits never exceed the weights loaded at the last refill, and the round
  // robin pointer marks the tenants after the last grant. In a window, every
  // cycle without an update slot grants another tenant, and the grants still
  // to come before the watched tenant are bounded by a potential: while it has
  // credit, the tenants between the pointer and it; while it has none, the
  // credit left to the others plus one refill grant and one more turn.
  logic [Tenants-1:0][WeightWidth-1:0] credit;
  logic [Tenants-1:0]                  pointer_mask;
  logic [Tenants-1:0]                  below_watched;
  logic [Tenants-1:0]                  between_mask;
  logic [TotalWidth-1:0]               between;
  logic [TotalWidth-1:0]               others_credit;
  logic [TotalWidth-1:0]               potential;
  logic [WaitWidth-1:0]                other_grants;

  assign credit       = u_sched.credit;
  assign pointer_mask = u_sched.pointer_mask;

  // Step lemmas
  // The sums of credits and weights over the other tenants are built as one
  // tree, and each node is shown to follow its children from one cycle to the
  // next. A flat sum of one credit less takes the solver minutes, a node of
  // two children a fraction of a second. The step task also shows that no
  // node holds more credit than weight. The bound task needs that sum when a
  // window opens, and at 8-bit weights it does not derive it in time from the
  // credits of single tenants. The bound task assumes these lemmas once the
  // step task has proved them.
  logic               history_q;
  logic               refill_q;
  logic [Tenants-1:0] granted_q;

  always_ff @(posedge clk) begin
    history_q <= rst_n;
    refill_q  <= refill;
    granted_q <= granted;
  end

  logic [Nodes-1:0][TotalWidth-1:0] credit_node;
  logic [Nodes-1:0][TotalWidth-1:0] credit_node_q;
  logic [Nodes-1:0]                 grant_node;
  logic [Nodes-1:0]                 grant_node_q;
  logic [Nodes-1:0][TotalWidth-1:0] weight_node;
  logic [Nodes-1:0][TotalWidth-1:0] weight_node_q;

  // Credits and weights never exceed WeightMax, so their low bits are taken.
  always_comb begin
    credit_node = '0;
    grant_node  = '0;
    weight_node = '0;
    for (int t = 0; t < Tenants; t++) begin
      if (TenantWidth'(t) != watched) begin
        credit_node[Tenants+t] = TotalWidth'(credit[t][CreditWidth-1:0]);
        grant_node[Tenants+t]  = granted[t];
        weight_node[Tenants+t] = TotalWidth'(weight[t][CreditWidth-1:0]);
      end
    end
    for (int node = Tenants - 1; node >= 1; node--) begin
      credit_node[node] = credit_node[2*node] + credit_node[2*node+1];
      grant_node[node]  = grant_node[2*node] | grant_node[2*node+1];
      weight_node[node] = weight_node[2*node] + weight_node[2*node+1];
    end
  end

  assign others_credit = credit_node[1];
  assign others_weight = weight_node[1];

  always_ff @(posedge clk) begin
    credit_node_q <= credit_node;
    grant_node_q  <= grant_node;
    weight_node_q <= weight_node;
  end

  for (genvar node = 1; node < Nodes; node++) begin : g_node
    always_comb begin
      if (rst_n && history_q && !refill_q) begin
        step_credit :
        assert (credit_node[node] + TotalWidth'(grant_node_q[node]) == credit_node_q[node]);
      end
      if (rst_n && settled) begin
        step_sum_bound :
        assert (credit_node[node] <= weight_node[node]);
      end
      if (rst_n && history_q && weight == weight_q) begin
        step_weight :
        assert (weight_node[node] == weight_node_q[node]);
      end
    end
  end

  always_comb begin
    below_watched = (Tenants'(1) << watched) - 1'b1;
    between_mask  = pointer_mask[watched] ? (pointer_mask & below_watched)
                                          : (pointer_mask | below_watched);
    between       = '0;
    for (int t = 0; t < Tenants; t++) begin
      between += TotalWidth'(between_mask[t]);
    end
    if (credit[watched] != '0 || others_credit == '0) begin
      potential = between;
    end else begin
      potential = others_credit + TotalWidth'(Tenants - 2);
    end
    other_grants = wait_cycles - wait_updates;
  end

  logic [Tenants-1:0] pointer_low;

  assign pointer_low = ~pointer_mask;

  for (genvar t = 0; t < Tenants; t++) begin : g_credit
    always_comb begin
      if (rst_n) begin
        i_credit_flag :
        assert (u_sched.credit_nonzero[t] == (credit[t] != '0));
        i_credit_max :
        assert (credit[t] <= WeightWidth'(WeightMax));
        i_weight_held :
        assert (weight_q[t] != '0 && weight_q[t] <= WeightWidth'(WeightMax));
      end
      if (rst_n && settled_q) begin
        i_credit_weight :
        assert (credit[t] <= weight_q[t]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      i_pointer_form :
      assert ((pointer_low & (pointer_low + 1'b1)) == '0 && pointer_low[0]);
      i_window_start :
      assert (wait_cycles != '0 || wait_updates == '0);
    end
    if (rst_n && wait_cycles != '0 && window_ok_q) begin
      i_window_settled :
      assert (settled_q);
      i_wait_updates :
      assert (wait_updates <= wait_cycles);
      // Update slots are at least two cycles apart, and the cycles between
      // them grant other tenants.
      i_update_share :
      assert (wait_updates <= other_grants + WaitWidth'(u_sched.update_since == GapWidth'(1)));
    end
    if (rst_n && wait_cycles != '0 && window_ok_q && settled) begin
      i_window_potential :
      assert (WaitWidth'(other_grants) + WaitWidth'(potential)
          <= WaitWidth'(others_weight) + WaitWidth'(Tenants - 2));
    end
  end

endmodule
