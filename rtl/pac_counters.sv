// Per-tenant 48-bit event counters and the high-word shadow of the register map.
module pac_counters
  import pac_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  pac_pass_kind_e                          sched_grant_kind_sc0,
    input  logic           [       TenantWidth-1:0] sched_grant_tenant_sc0,
    input  logic                                    sched_upd_slot_grant_sc0,
    input  logic           [       TenantWidth-1:0] upd_sched_slot_tenant,
    input  logic           [           Tenants-1:0] ig_regs_stall,
    input  pac_complete_t                           bm_complete_rb0,
    input  logic           [       TenantWidth-1:0] regs_counters_tenant_rd1,
    input  logic           [$clog2(CountKinds)-1:0] regs_counters_kind_rd1,
    input  logic                                    regs_counters_high_rd1,
    input  logic                                    regs_counters_capture_rd1,
    output logic           [     AxilDataWidth-1:0] counters_regs_data_rd1
);

  localparam int CountLowWidth = 32;
  localparam int CountHighWidth = CounterWidth - CountLowWidth;

  // STATE
  logic [       Tenants-1:0][CountKinds-1:0][CounterWidth-1:0] count_q;
  logic [       Tenants-1:0][CountKinds-1:0]                   count_carry_q;
  logic [CountHighWidth-1:0]                                   count_shadow_q;
  logic                                                        count_shadow_carry_q;

  // EVENT SAMPLING
  logic                                                        pass_event_q;
  logic [   TenantWidth-1:0]                                   pass_tenant_q;
  logic                                                        hit_event_q;
  logic                                                        miss_event_q;
  logic [   TenantWidth-1:0]                                   result_tenant_q;
  logic [       Tenants-1:0]                                   stall_event_q;
  logic                                                        slot_event_q;
  logic [   TenantWidth-1:0]                                   slot_tenant_q;
  logic                                                        result_done;
  logic                                                        unused_complete_fields;

  assign result_done = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign unused_complete_fields = ^{bm_complete_rb0.entry, bm_complete_rb0.generation,
                                    bm_complete_rb0.source, bm_complete_rb0.rob_slot,
                                    bm_complete_rb0.chain, bm_complete_rb0.result.pad,
                                    bm_complete_rb0.result.source, bm_complete_rb0.result.tenant,
                                    bm_complete_rb0.result.rule_priority,
                                    bm_complete_rb0.result.rule_index,
                                    bm_complete_rb0.result.action, bm_complete_rb0.result.tag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_event_q <= 1'b0;
      pass_tenant_q <= '0;
      hit_event_q <= 1'b0;
      miss_event_q <= 1'b0;
      result_tenant_q <= '0;
      stall_event_q <= '0;
      slot_event_q <= 1'b0;
      slot_tenant_q <= '0;
    end else begin
      pass_event_q <= sched_grant_kind_sc0 inside {PassFirst, PassNext};
      pass_tenant_q <= sched_grant_tenant_sc0;
      hit_event_q <= result_done && bm_complete_rb0.result.status == StatusHit;
      miss_event_q <= result_done && bm_complete_rb0.result.status == StatusMiss;
      result_tenant_q <= bm_complete_rb0.tenant;
      stall_event_q <= ig_regs_stall;
      slot_event_q <= sched_upd_slot_grant_sc0;
      slot_tenant_q <= upd_sched_slot_tenant;
    end
  end

  // COUNTERS
  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_count
    logic [CountKinds-1:0] increment;

    always_comb begin
      increment = '0;
      increment[CountPass] = pass_event_q && int'(pass_tenant_q) == tenant;
      increment[CountHit] = hit_event_q && int'(result_tenant_q) == tenant;
      increment[CountMiss] = miss_event_q && int'(result_tenant_q) == tenant;
      increment[CountBackpressure] = stall_event_q[tenant];
      increment[CountUpdateSlot] = slot_event_q && int'(slot_tenant_q) == tenant;
    end

    // Only the low word is incremented in the event cycle, because a 48-bit add does not
    // close at 450 MHz. The high word steps one cycle after the low word wraps, and until
    // then the true high word is the register plus count_carry_q, which the read side adds.
    for (genvar kind = 0; kind < CountKinds; kind++) begin : g_kind
      logic [ CountLowWidth-1:0] count_low;
      logic [CountHighWidth-1:0] count_high;

      assign count_low  = count_q[tenant][kind][CountLowWidth-1:0];
      assign count_high = count_q[tenant][kind][CounterWidth-1:CountLowWidth];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[tenant][kind][CountLowWidth-1:0] <= '0;
          count_carry_q[tenant][kind] <= 1'b0;
        end else begin
          if (increment[kind]) begin
            count_q[tenant][kind][CountLowWidth-1:0] <= count_low + 1'b1;
          end
          count_carry_q[tenant][kind] <= increment[kind] && count_low == '1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[tenant][kind][CounterWidth-1:CountLowWidth] <= '0;
        end else if (count_carry_q[tenant][kind]) begin
          count_q[tenant][kind][CounterWidth-1:CountLowWidth] <= count_high + 1'b1;
        end
      end
    end
  end

  // READ SELECT
  logic [CounterWidth-1:0] read_count_rd1;
  logic                    read_carry_rd1;

  always_comb begin
    read_count_rd1 = '0;
    read_carry_rd1 = 1'b0;
    for (int kind = 0; kind < CountKinds; kind++) begin
      if (int'(regs_counters_kind_rd1) == kind) begin
        read_count_rd1 = count_q[regs_counters_tenant_rd1][kind];
        read_carry_rd1 = count_carry_q[regs_counters_tenant_rd1][kind];
      end
    end
  end

  assign counters_regs_data_rd1 = regs_counters_high_rd1
      ? AxilDataWidth'(count_shadow_q + CountHighWidth'(count_shadow_carry_q))
      : read_count_rd1[CountLowWidth-1:0];

  // HIGH-WORD SHADOW
  // A LO read takes HI into the shadow in the cycle its response is registered, so LO
  // then HI never tears. The pending carry is kept beside it and added when HI is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_shadow_q       <= '0;
      count_shadow_carry_q <= 1'b0;
    end else if (regs_counters_capture_rd1) begin
      count_shadow_q       <= read_count_rd1[CounterWidth-1:CountLowWidth];
      count_shadow_carry_q <= read_carry_rd1;
    end
  end

endmodule
