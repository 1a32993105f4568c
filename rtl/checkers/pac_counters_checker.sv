// Assertions on the per-tenant counters and the high-word shadow.
module pac_counters_checker
  import pac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input pac_pass_kind_e sched_grant_kind_sc0,
    input logic [TenantWidth-1:0] sched_grant_tenant_sc0,
    input logic sched_upd_slot_grant_sc0,
    input logic [TenantWidth-1:0] upd_sched_slot_tenant,
    input logic [Tenants-1:0] ig_regs_stall,
    input pac_complete_t bm_complete_rb0,
    input logic [TenantWidth-1:0] regs_counters_tenant_rd1,
    input logic [$clog2(CountKinds)-1:0] regs_counters_kind_rd1,
    input logic regs_counters_high_rd1,
    input logic regs_counters_capture_rd1,
    input logic [AxilDataWidth-1:0] counters_regs_data_rd1,
    input logic [Tenants-1:0][CountKinds-1:0][CounterWidth-1:0] count_q,
    input logic [Tenants-1:0][CountKinds-1:0] count_carry_q,
    input logic [CounterWidth-32-1:0] count_shadow_q,
    input logic count_shadow_carry_q
);

  localparam int CountLowWidth = 32;
  localparam int CountHighWidth = CounterWidth - CountLowWidth;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // EVENTS AS SEEN AT THE PORTS
  logic [Tenants-1:0][CountKinds-1:0] event_now;
  logic                               result_done;

  assign result_done = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      event_now[tenant][CountPass] = sched_grant_kind_sc0 inside {PassFirst, PassNext}
          && int'(sched_grant_tenant_sc0) == tenant;
      event_now[tenant][CountHit] = result_done && bm_complete_rb0.result.status == StatusHit
          && int'(bm_complete_rb0.tenant) == tenant;
      event_now[tenant][CountMiss] = result_done && bm_complete_rb0.result.status == StatusMiss
          && int'(bm_complete_rb0.tenant) == tenant;
      event_now[tenant][CountBackpressure] = ig_regs_stall[tenant];
      event_now[tenant][CountUpdateSlot] = sched_upd_slot_grant_sc0
          && int'(upd_sched_slot_tenant) == tenant;
    end
  end

  // TRUE COUNTER VALUES
  // A pending carry belongs to the high word.
  logic [Tenants-1:0][CountKinds-1:0][CounterWidth-1:0] count_value;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      for (int kind = 0; kind < CountKinds; kind++) begin
        count_value[tenant][kind] = count_q[tenant][kind]
            + (CounterWidth'(count_carry_q[tenant][kind]) << CountLowWidth);
      end
    end
  end

  // HISTORY
  logic [       Tenants-1:0][CountKinds-1:0]                   event_before;
  logic [       Tenants-1:0][CountKinds-1:0]                   event_two_before;
  logic [       Tenants-1:0][CountKinds-1:0][CounterWidth-1:0] value_before;
  logic                                                        running_before;
  logic                                                        running_two_before;
  logic                                                        capture_before;
  logic [CountHighWidth-1:0]                                   capture_high_before;
  logic [  CounterWidth-1:0]                                   selected_value;

  assign selected_value = int'(regs_counters_kind_rd1) < CountKinds
      ? count_value[regs_counters_tenant_rd1][regs_counters_kind_rd1] : '0;

  always_ff @(posedge clk) begin
    event_before <= event_now;
    event_two_before <= event_before;
    value_before <= count_value;
    running_before <= rst_n;
    running_two_before <= running_before;
    capture_before <= regs_counters_capture_rd1;
    capture_high_before <= selected_value[CounterWidth-1:CountLowWidth];
  end

  // COUNTING
  // An event moves its counter two cycles later, by exactly one, wrapping at 2^48.
  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant
    for (genvar kind = 0; kind < CountKinds; kind++) begin : g_kind
      a_carry_after_wrap :
      assert property (count_carry_q[tenant][kind] |-> count_q[tenant][kind][CountLowWidth-1:0] == '0)
      else $error("counter %0d of tenant %0d: carry pending with a nonzero low word", kind, tenant);

      a_count_step :
      assert property (running_before && running_two_before |-> count_value[tenant][kind]
                       == value_before[tenant][kind] + CounterWidth'(event_two_before[tenant][kind]))
      else $error("counter %0d of tenant %0d does not follow its events", kind, tenant);
    end
  end

  // READS
  a_capture_on_low :
  assert property (regs_counters_capture_rd1 |-> !regs_counters_high_rd1
                   && int'(regs_counters_kind_rd1) < CountKinds)
  else $error("shadow capture on a read that is no LO read of a counter");

  a_low_word :
  assert property (regs_counters_capture_rd1 |-> counters_regs_data_rd1
                   == selected_value[CountLowWidth-1:0])
  else $error("LO read returns a value other than the counter");

  a_shadow_same_sample :
  assert property (capture_before |-> count_shadow_q + CountHighWidth'(count_shadow_carry_q)
                   == capture_high_before)
  else $error("shadow holds a high word other than the one of the LO sample");

  a_high_word :
  assert property (regs_counters_high_rd1 |-> counters_regs_data_rd1
                   == AxilDataWidth'(count_shadow_q + CountHighWidth'(count_shadow_carry_q)))
  else $error("HI read returns a value other than the shadow");

  a_read_known :
  assert property (regs_counters_capture_rd1 || regs_counters_high_rd1 |-> !$isunknown(
      counters_regs_data_rd1
  ))
  else $error("counter read data unknown");

endmodule

bind pac_counters pac_counters_checker u_checker (.*);
