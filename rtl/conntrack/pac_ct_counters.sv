// Result and maintenance counters of the connection tracker, read through one registered port.
module pac_ct_counters
  import pac_ct_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    track_regs_result_valid_cc0,
    input  logic           [       TenantWidth-1:0] track_regs_result_tenant_cc0,
    input  pac_ct_status_e                          track_regs_result_status_cc0,
    input  logic                                    aging_regs_event_sent,
    input  logic                                    aging_regs_event_dropped,
    input  logic                                    aging_regs_pass_done,
    input  logic                                    cuckoo_regs_move_done,
    input  logic                                    cuckoo_regs_walk_limit,
    input  logic                                    regs_counters_read_rd1,
    input  logic                                    regs_counters_results_rd1,
    input  logic           [$clog2(CountKinds)-1:0] regs_counters_kind_rd1,
    input  logic           [       TenantWidth-1:0] regs_counters_tenant_rd1,
    output logic           [     AxilDataWidth-1:0] counters_regs_data_rd2
);

  // Global counters are numbered in register order from EVENTS_SENT.
  localparam int GlobalCounters = 5;
  localparam int GlobalEventsSent = 0;
  localparam int GlobalEventsDropped = 1;
  localparam int GlobalMoves = 2;
  localparam int GlobalWalkLimits = 3;
  localparam int GlobalScanPasses = 4;

  // STATE
  logic           [       Tenants-1:0][   CountKinds-1:0][AxilDataWidth-1:0] result_count_q;
  logic           [GlobalCounters-1:0][AxilDataWidth-1:0]                    global_count_q;

  // EVENT SAMPLING
  logic                                                                      result_valid_q;
  logic           [   TenantWidth-1:0]                                       result_tenant_q;
  pac_ct_status_e                                                            result_status_q;
  logic           [GlobalCounters-1:0]                                       global_event;
  logic           [GlobalCounters-1:0]                                       global_event_q;

  always_comb begin
    global_event = '0;
    global_event[GlobalEventsSent] = aging_regs_event_sent;
    global_event[GlobalEventsDropped] = aging_regs_event_dropped;
    global_event[GlobalMoves] = cuckoo_regs_move_done;
    global_event[GlobalWalkLimits] = cuckoo_regs_walk_limit;
    global_event[GlobalScanPasses] = aging_regs_pass_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q  <= 1'b0;
      result_tenant_q <= '0;
      result_status_q <= StatusHit;
      global_event_q  <= '0;
    end else begin
      result_valid_q  <= track_regs_result_valid_cc0;
      result_tenant_q <= track_regs_result_tenant_cc0;
      result_status_q <= track_regs_result_status_cc0;
      global_event_q  <= global_event;
    end
  end

  // RESULT COUNTERS
  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant
    for (genvar kind = 0; kind < CountKinds; kind++) begin : g_kind
      logic increment;

      assign increment = result_valid_q && int'(result_tenant_q) == tenant
          && int'(result_status_q) == kind;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          result_count_q[tenant][kind] <= '0;
        end else if (increment) begin
          result_count_q[tenant][kind] <= result_count_q[tenant][kind] + 1'b1;
        end
      end
    end
  end

  // GLOBAL COUNTERS
  for (genvar counter = 0; counter < GlobalCounters; counter++) begin : g_global
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        global_count_q[counter] <= '0;
      end else if (global_event_q[counter]) begin
        global_count_q[counter] <= global_count_q[counter] + 1'b1;
      end
    end
  end

  // READ PORT
  logic [   CountKinds-1:0][AxilDataWidth-1:0] tenant_counts_rd1;
  logic [AxilDataWidth-1:0]                    read_count_rd1;

  assign tenant_counts_rd1 = result_count_q[regs_counters_tenant_rd1];

  always_comb begin
    read_count_rd1 = '0;
    if (regs_counters_results_rd1) begin
      for (int kind = 0; kind < CountKinds; kind++) begin
        if (int'(regs_counters_kind_rd1) == kind) begin
          read_count_rd1 = tenant_counts_rd1[kind];
        end
      end
    end else begin
      for (int counter = 0; counter < GlobalCounters; counter++) begin
        if (int'(regs_counters_kind_rd1) == counter) begin
          read_count_rd1 = global_count_q[counter];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_regs_data_rd2 <= '0;
    end else if (regs_counters_read_rd1) begin
      counters_regs_data_rd2 <= read_count_rd1;
    end
  end

endmodule
