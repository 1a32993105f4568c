// Assertions on the tracker's counters and their read port.
module pac_ct_counters_checker
  import pac_ct_pkg::*;
#(
    parameter int GlobalCounters = 5
) (
    input logic clk,
    input logic rst_n,
    input logic track_regs_result_valid_cc0,
    input logic [TenantWidth-1:0] track_regs_result_tenant_cc0,
    input pac_ct_status_e track_regs_result_status_cc0,
    input logic aging_regs_event_sent,
    input logic aging_regs_event_dropped,
    input logic aging_regs_pass_done,
    input logic cuckoo_regs_move_done,
    input logic cuckoo_regs_walk_limit,
    input logic regs_counters_read_rd1,
    input logic regs_counters_results_rd1,
    input logic [$clog2(CountKinds)-1:0] regs_counters_kind_rd1,
    input logic [TenantWidth-1:0] regs_counters_tenant_rd1,
    input logic [AxilDataWidth-1:0] counters_regs_data_rd2,
    input logic [Tenants-1:0][CountKinds-1:0][AxilDataWidth-1:0] result_count_q,
    input logic [GlobalCounters-1:0][AxilDataWidth-1:0] global_count_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // EVENTS AS SEEN AT THE PORTS
  // Global counters in register order: EVENTS_SENT, EVENTS_DROPPED, MOVES, WALK_LIMITS,
  // SCAN_PASSES.
  logic [       Tenants-1:0][CountKinds-1:0] result_now;
  logic [GlobalCounters-1:0]                 global_now;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      for (int kind = 0; kind < CountKinds; kind++) begin
        result_now[tenant][kind] = track_regs_result_valid_cc0
            && int'(track_regs_result_tenant_cc0) == tenant
            && int'(track_regs_result_status_cc0) == kind;
      end
    end
  end

  assign global_now = {
    aging_regs_pass_done,
    cuckoo_regs_walk_limit,
    cuckoo_regs_move_done,
    aging_regs_event_dropped,
    aging_regs_event_sent
  };

  // HISTORY
  logic [       Tenants-1:0][   CountKinds-1:0]                    result_before;
  logic [       Tenants-1:0][   CountKinds-1:0]                    result_two_before;
  logic [GlobalCounters-1:0]                                       global_before;
  logic [GlobalCounters-1:0]                                       global_two_before;
  logic [       Tenants-1:0][   CountKinds-1:0][AxilDataWidth-1:0] result_value_before;
  logic [GlobalCounters-1:0][AxilDataWidth-1:0]                    global_value_before;
  logic                                                            running_before;
  logic                                                            running_two_before;

  always_ff @(posedge clk) begin
    result_before <= result_now;
    result_two_before <= result_before;
    global_before <= global_now;
    global_two_before <= global_before;
    result_value_before <= result_count_q;
    global_value_before <= global_count_q;
    running_before <= rst_n;
    running_two_before <= running_before;
  end

  // COUNTING
  // A pulse moves its counter two cycles later, by exactly one, wrapping at 2^32.
  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant
    for (genvar kind = 0; kind < CountKinds; kind++) begin : g_kind
      a_result_step :
      assert property (running_before && running_two_before |-> result_count_q[tenant][kind]
                       == result_value_before[tenant][kind]
                       + AxilDataWidth'(result_two_before[tenant][kind]))
      else $error("RESULTS[%0d][%0d] does not follow its results", kind, tenant);
    end
  end

  for (genvar counter = 0; counter < GlobalCounters; counter++) begin : g_global
    a_global_step :
    assert property (running_before && running_two_before |-> global_count_q[counter]
                     == global_value_before[counter] + AxilDataWidth'(global_two_before[counter]))
    else $error("global counter %0d does not follow its pulses", counter);
  end

  // READ PORT
  logic [AxilDataWidth-1:0] selected_count;

  always_comb begin
    selected_count = '0;
    if (regs_counters_results_rd1) begin
      if (int'(regs_counters_kind_rd1) < CountKinds) begin
        selected_count = result_count_q[regs_counters_tenant_rd1][regs_counters_kind_rd1];
      end
    end else if (int'(regs_counters_kind_rd1) < GlobalCounters) begin
      selected_count = global_count_q[regs_counters_kind_rd1];
    end
  end

  a_read_kind :
  assert property (regs_counters_read_rd1 |-> int'(regs_counters_kind_rd1)
                   < (regs_counters_results_rd1 ? CountKinds : GlobalCounters))
  else $error("counter read of kind %0d, no such counter", regs_counters_kind_rd1);

  a_read_data :
  assert property (regs_counters_read_rd1 |=> counters_regs_data_rd2 == $past(selected_count))
  else $error("counter read returns a value other than the selected counter");

  a_read_held :
  assert property (!regs_counters_read_rd1 |=> $stable(counters_regs_data_rd2))
  else $error("counter read data changed without a read");

  a_read_known :
  assert property (!$isunknown({regs_counters_read_rd1, counters_regs_data_rd2}))
  else $error("counter read port unknown");

endmodule

bind pac_ct_counters pac_ct_counters_checker u_checker (.*);
