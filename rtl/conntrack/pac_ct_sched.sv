// Op scheduler: one op per cycle from four sources, with the room it needs at commit reserved.
module pac_ct_sched
  import pac_ct_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic       [   MaintGapWidth-1:0]                     regs_maint_gap,
    input  logic                                                  table_clear_busy,
    input  logic                                                  ingress_sched_key_valid,
    input  pac_ct_op_t                                            ingress_sched_key_op,
    output logic                                                  sched_ingress_key_ready,
    input  logic                                                  ingress_sched_mailbox_valid,
    input  pac_ct_op_t                                            ingress_sched_mailbox_op,
    output logic                                                  sched_ingress_mailbox_ready,
    input  logic                                                  cuckoo_sched_move_valid,
    input  pac_ct_op_t                                            cuckoo_sched_move_op,
    output logic                                                  sched_cuckoo_move_ready,
    input  logic                                                  aging_sched_scan_valid,
    input  pac_ct_op_t                                            aging_sched_scan_op,
    output logic                                                  sched_aging_scan_ready,
    input  logic       [      StampWidth-1:0]                     aging_sched_tick,
    input  logic       [         Tenants-1:0]                     aging_sched_epochs,
    output logic                                                  sched_aging_flush_valid_cs0,
    output logic       [     TenantWidth-1:0]                     sched_aging_flush_tenant_cs0,
    input  logic       [            Ways-1:0][QueueUsedWidth-1:0] table_sched_queue_used,
    input  logic       [ ResultUsedWidth-1:0]                     track_sched_result_used,
    input  logic       [StagingFreeWidth-1:0]                     aging_sched_staging_free,
    output logic                                                  sched_table_op_valid_cr0,
    output pac_ct_op_t                                            sched_table_op_cr0
);

  // An op issued in t0 commits in t0 + 7 and the occupancy counts hold it from
  // t0 + 8. We register the counts once more to keep their adders out of the
  // issue path, so the copies hold the commit from t0 + 9. Each op stays in the
  // in-flight sums through t0 + 9, one cycle longer than the copies need, so a
  // count that lags by one more register still cannot overflow.
  localparam int ReserveCycles = IssueToCommit + 2;
  localparam int ReserveWidth = $clog2(ReserveCycles + 1);
  localparam int EventCountWidth = $clog2(EventsPerOp + 1);
  localparam int EventSumWidth = $clog2(ReserveCycles * EventsPerOp + 1);
  localparam int RoomWidth = EventSumWidth + 2;
  localparam int Sources = 4;
  localparam int SourceKey = 0;
  localparam int SourceMailbox = 1;
  localparam int SourceMove = 2;
  localparam int SourceScan = 3;
  localparam int Maintenance = 3;  // sources 1 to 3
  localparam int OpWidth = $bits(pac_ct_op_t);
  localparam logic signed [RoomWidth-1:0] SpareOne = RoomWidth'(1);
  localparam logic signed [RoomWidth-1:0] SpareScan = RoomWidth'(EventsPerOp);
  localparam int ScanHoldAfter = 8;  // cycles a scan waits before it holds creates
  localparam int ScanWaitWidth = $clog2(ScanHoldAfter + 1);

  // Only 0, 1 and EventsPerOp occur.
  function automatic logic [EventCountWidth-1:0] op_events(input pac_ct_op_e kind,
                                                           input logic create);
    case (kind)
      OpScan:           return EventCountWidth'(EventsPerOp);
      OpKey:            return EventCountWidth'(create);
      OpInsert, OpMove: return EventCountWidth'(1);
      default:          return '0;
    endcase
  endfunction

  // SOURCES
  logic       [Sources-1:0]                      source_valid;
  pac_ct_op_t [Sources-1:0]                      source_op;
  logic       [Sources-1:0][EventCountWidth-1:0] source_events;

  assign source_valid = {
    aging_sched_scan_valid,
    cuckoo_sched_move_valid,
    ingress_sched_mailbox_valid,
    ingress_sched_key_valid
  };
  assign source_op = {
    aging_sched_scan_op, cuckoo_sched_move_op, ingress_sched_mailbox_op, ingress_sched_key_op
  };

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      source_events[s] = op_events(source_op[s].kind, source_op[s].create);
    end
  end

  // OPS IN FLIGHT
  typedef struct packed {
    logic                       op;
    logic                       key;
    logic [EventCountWidth-1:0] events;
  } pac_ct_flight_t;

  pac_ct_flight_t [ReserveCycles-1:0] flight_q;  // [0] issued one cycle ago
  logic [ReserveWidth-1:0] flight_ops_q;
  logic [ReserveWidth-1:0] flight_keys_q;
  logic [EventSumWidth-1:0] flight_events_q;

  // COUNT COPIES
  logic [Ways-1:0][QueueUsedWidth-1:0] queue_used_q;
  logic [ResultUsedWidth-1:0] result_used_q;
  logic [StagingFreeWidth-1:0] staging_free_q;  // 0 after reset, so nothing reserves events at once

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_used_q   <= '0;
      result_used_q  <= '0;
      staging_free_q <= '0;
    end else begin
      queue_used_q   <= table_sched_queue_used;
      result_used_q  <= track_sched_result_used;
      staging_free_q <= aging_sched_staging_free;
    end
  end

  // ROOM
  logic result_room;
  logic write_room;

  assign result_room = RoomWidth'(result_used_q) + RoomWidth'(flight_keys_q) <
      RoomWidth'(ResultQueueDepth);

  always_comb begin
    write_room = 1'b1;
    for (int w = 0; w < Ways; w++) begin
      if (RoomWidth'(queue_used_q[w]) + RoomWidth'(flight_ops_q) >= RoomWidth'(WriteQueueDepth))
      begin
        write_room = 1'b0;
      end
    end
  end

  // SCAN HOLD
  // Once a scan has waited ScanHoldAfter cycles, no other op that reserves
  // events issues until the scan has. The hold waits so long because at the
  // fastest scan pace the scans' own reservations can leave too little room for
  // a create beside a scan, and an immediate hold then keeps every create out.
  logic [ScanWaitWidth-1:0] scan_wait_q;  // cycles the scan has waited, saturating
  logic                     scan_hold;

  assign scan_hold = aging_sched_scan_valid && scan_wait_q == ScanWaitWidth'(ScanHoldAfter);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_wait_q <= '0;
    end else if (!aging_sched_scan_valid || sched_aging_scan_ready) begin
      scan_wait_q <= '0;
    end else if (!scan_hold) begin
      scan_wait_q <= scan_wait_q + 1'b1;
    end
  end

  // EVENT STAGING ROOM
  logic signed [RoomWidth-1:0] staging_spare;  // free beyond the reservations
  logic                        spare_one;
  logic                        spare_scan;
  logic        [  Sources-1:0] staging_room;

  assign staging_spare = signed'(RoomWidth'(staging_free_q)) - signed'(RoomWidth'(flight_events_q));
  assign spare_one = staging_spare >= SpareOne;
  assign spare_scan = staging_spare >= SpareScan;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      if (source_events[s] == '0) begin
        staging_room[s] = 1'b1;
      end else if (source_events[s] == EventCountWidth'(1)) begin
        staging_room[s] = spare_one && !(scan_hold && s != SourceScan);
      end else begin
        staging_room[s] = spare_scan;
      end
    end
  end

  // REQUESTS
  logic [Sources-1:0] request;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      request[s] = source_valid[s] && !table_clear_busy && write_room && staging_room[s];
    end
    request[SourceKey] = request[SourceKey] && result_room;
  end

  // MAINTENANCE SHARE
  logic [MaintGapWidth-1:0] maint_idle_q;  // cycles since the last maintenance issue, saturating
  logic                     share_open;

  assign share_open = maint_idle_q >= regs_maint_gap;

  // ARBITRATION
  // Some op issues whenever any source may, and only the choice between the key
  // and the maintenance winner waits for the share.
  logic [Maintenance-1:0] maint_grant;
  logic                   maint_grant_valid;
  logic                   maint_issue;
  logic                   issue;
  logic [    Sources-1:0] issue_onehot;

  pac_rr_arbiter #(
      .N(Maintenance)
  ) u_maint_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request[Sources-1:SourceMailbox]),
      .advance    (maint_issue),
      .grant      (maint_grant),
      .grant_valid(maint_grant_valid)
  );

  assign maint_issue = maint_grant_valid && (share_open || !request[SourceKey]);
  assign issue = maint_grant_valid || request[SourceKey];
  assign issue_onehot = maint_issue ? {maint_grant, 1'b0} : {{Maintenance{1'b0}}, request[SourceKey]};

  assign sched_ingress_key_ready = issue_onehot[SourceKey];
  assign sched_ingress_mailbox_ready = issue_onehot[SourceMailbox];
  assign sched_cuckoo_move_ready = issue_onehot[SourceMove];
  assign sched_aging_scan_ready = issue_onehot[SourceScan];

  // FLUSH
  assign sched_aging_flush_valid_cs0 = issue_onehot[SourceMailbox] &&
      ingress_sched_mailbox_op.kind == OpFlush;
  assign sched_aging_flush_tenant_cs0 = ingress_sched_mailbox_op.ckey.tenant;

  // OP SELECT
  // The maintenance op is muxed by the arbiter's grant, ahead of the share.
  pac_ct_op_t                       maint_op;
  logic       [EventCountWidth-1:0] maint_events;
  pac_ct_op_t                       op_cs0;
  logic       [EventCountWidth-1:0] events_cs0;

  always_comb begin
    maint_op = '0;
    maint_events = '0;
    for (int m = 0; m < Maintenance; m++) begin
      maint_op = pac_ct_op_t'(maint_op | ({OpWidth{maint_grant[m]}} & source_op[m+1]));
      maint_events = maint_events | ({EventCountWidth{maint_grant[m]}} & source_events[m+1]);
    end
  end

  always_comb begin
    op_cs0 = maint_issue ? maint_op : source_op[SourceKey];
    op_cs0.tick = aging_sched_tick;
    op_cs0.epochs = aging_sched_epochs;
  end

  assign events_cs0 = maint_issue ? maint_events : source_events[SourceKey];

  // CR0 REGISTER
  logic       op_valid_q;
  pac_ct_op_t op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_q <= op_cs0;
    end
  end

  assign sched_table_op_valid_cr0 = op_valid_q;
  assign sched_table_op_cr0       = op_q;

  // SHARE COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_idle_q <= MaintGapWidth'(MaintGapMax);
    end else if (maint_issue) begin
      maint_idle_q <= MaintGapWidth'(1);
    end else if (maint_idle_q < MaintGapWidth'(MaintGapMax)) begin
      maint_idle_q <= maint_idle_q + 1'b1;
    end
  end

  // IN-FLIGHT SUMS
  pac_ct_flight_t flight_new;
  pac_ct_flight_t flight_old;

  assign flight_new.op     = issue;
  assign flight_new.key    = issue_onehot[SourceKey];
  assign flight_new.events = issue ? events_cs0 : '0;
  assign flight_old        = flight_q[ReserveCycles-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q        <= '0;
      flight_ops_q    <= '0;
      flight_keys_q   <= '0;
      flight_events_q <= '0;
    end else begin
      flight_q <= {flight_q[ReserveCycles-2:0], flight_new};
      flight_ops_q <= flight_ops_q + ReserveWidth'(flight_new.op) - ReserveWidth'(flight_old.op);
      flight_keys_q   <= flight_keys_q + ReserveWidth'(flight_new.key) -
          ReserveWidth'(flight_old.key);
      flight_events_q <= flight_events_q + EventSumWidth'(flight_new.events) -
          EventSumWidth'(flight_old.events);
    end
  end

endmodule
