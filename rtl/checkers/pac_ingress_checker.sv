// Assertions on key admission.
module pac_ingress_checker
  import pac_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic            [    Sources-1:0]                    key_tvalid,
    input logic            [    Sources-1:0]                    key_tready,
    input logic            [    Sources-1:0][KeyTdataWidth-1:0] key_tdata,
    input logic            [    Tenants-1:0]                    kb_ig_ordinary_ok,
    input logic            [    Sources-1:0]                    kb_ig_headroom_free,
    input logic            [    Tenants-1:0]                    kb_ig_headroom_ok,
    input logic            [    Sources-1:0]                    rob_ig_full,
    input logic            [    Sources-1:0][ RobSlotWidth-1:0] rob_ig_tail,
    input logic                                                 ig_kb_push_ig1,
    input pac_stored_key_t                                      ig_kb_key_ig1,
    input logic            [    Tenants-1:0]                    ig_kb_tenant_push_ig1,
    input logic                                                 ig_kb_headroom_ig1,
    input logic                                                 ig_rob_alloc_ig1,
    input logic            [SourceWidth-1:0]                    ig_rob_source_ig1,
    input logic            [    Tenants-1:0]                    ig_regs_stall,
    input logic            [    Sources-1:0]                    head_valid_ig1,
    input pac_key_t        [    Sources-1:0]                    head_key_ig1,
    input logic            [    Sources-1:0]                    admissible_ig1,
    input logic            [    Sources-1:0]                    grant_ig1
);

  localparam int WaitWidth = SourceWidth + 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // READY IN RESET
  a_tready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> key_tready == '0)
  else $error("key_tready %b in reset", key_tready);

  // ADMITTED KEY
  pac_stored_key_t winner;
  logic [SourceWidth-1:0] winner_source;

  assign winner_source = ig_kb_key_ig1.source;

  always_comb begin
    winner.source   = winner_source;
    winner.rob_slot = rob_ig_tail[winner_source];
    winner.key      = head_key_ig1[winner_source];
  end

  a_push_one_source :
  assert property (ig_kb_push_ig1 |-> $onehot(grant_ig1) && grant_ig1[winner_source])
  else $error("push with grant %b for source %0d", grant_ig1, winner_source);

  // A head key is admitted as an ordinary key when its tenant may take one, and
  // otherwise into a free headroom entry of its source while its tenant has room
  // for another headroom key.
  logic [TenantWidth-1:0] winner_tenant;
  logic                   winner_ordinary;
  logic                   winner_headroom;

  assign winner_tenant   = ig_kb_key_ig1.key.tenant;
  assign winner_ordinary = kb_ig_ordinary_ok[winner_tenant];
  assign winner_headroom = kb_ig_headroom_free[winner_source] && kb_ig_headroom_ok[winner_tenant];

  a_push_admissible :
  assert property (ig_kb_push_ig1 |-> head_valid_ig1[winner_source] && !rob_ig_full[winner_source]
      && (winner_ordinary || winner_headroom))
  else
    $error(
        "key of tenant %0d from source %0d pushed without budget, headroom or slot",
        winner_tenant,
        winner_source
    );

  a_push_kind :
  assert property (ig_kb_push_ig1 |-> ig_kb_headroom_ig1 == !winner_ordinary)
  else $error("key of tenant %0d pushed as the wrong kind", winner_tenant);

  a_push_tenant_onehot :
  assert property (ig_kb_tenant_push_ig1 == (ig_kb_push_ig1 ? Tenants'(1) << winner_tenant
      : Tenants'(0)))
  else $error("one-hot push %h for tenant %0d", ig_kb_tenant_push_ig1, winner_tenant);

  a_push_fields :
  assert property (ig_kb_push_ig1 |-> ig_kb_key_ig1 == winner)
  else $error("pushed key differs from the head of source %0d", winner_source);

  a_reorder_alloc :
  assert property (ig_rob_alloc_ig1 == ig_kb_push_ig1
      && (ig_kb_push_ig1 -> ig_rob_source_ig1 == winner_source))
  else $error("reorder allocation out of step with the push");

  a_work_conserving :
  assert property (|admissible_ig1 |-> ig_kb_push_ig1)
  else $error("admissible heads %b left idle", admissible_ig1);

  // FAIRNESS
  logic [Sources-1:0][WaitWidth-1:0] passed_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (!admissible_ig1[source] || grant_ig1[source]) begin
          passed_over[source] <= '0;
        end else begin
          passed_over[source] <= passed_over[source] + 1'b1;
        end
      end
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_source
    a_bounded_wait :
    assert property (passed_over[source] < WaitWidth'(Sources))
    else $error("source %0d admissible and passed over %0d times", source, passed_over[source]);

    logic blocked;

    assign blocked = head_valid_ig1[source] && !kb_ig_ordinary_ok[head_key_ig1[source].tenant]
        && !(kb_ig_headroom_free[source] && kb_ig_headroom_ok[head_key_ig1[source].tenant]);

    a_stall_counted :
    assert property (blocked |-> ig_regs_stall[head_key_ig1[source].tenant])
    else $error("source %0d waits for budget without a stall", source);

    a_blocked_not_admissible :
    assert property (blocked |-> !admissible_ig1[source])
    else $error("source %0d admissible with neither budget nor headroom", source);

    // Upstream must hold a key it presents until it is taken.
    a_upstream_holds :
    assert property (key_tvalid[source] && !key_tready[source] |=> key_tvalid[source] && $stable(
        key_tdata[source]
    ))
    else $error("source %0d withdrew or changed a waiting key", source);
  end

  // A stall needs a blocked head key of the tenant on some source.
  logic [Tenants-1:0] stall_cause;

  always_comb begin
    stall_cause = '0;
    for (int source = 0; source < Sources; source++) begin
      if (head_valid_ig1[source] && !kb_ig_ordinary_ok[head_key_ig1[source].tenant]
          && !(kb_ig_headroom_free[source] && kb_ig_headroom_ok[head_key_ig1[source].tenant]))
      begin
        stall_cause[head_key_ig1[source].tenant] = 1'b1;
      end
    end
  end

  a_stall_needs_cause :
  assert property (ig_regs_stall == stall_cause)
  else $error("stall %h reported, blocked tenants %h", ig_regs_stall, stall_cause);

endmodule

bind pac_ingress pac_ingress_checker u_checker (.*);
