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
  // t0 + 8. We keep it in the in-flight sums through t0 + 8 as well, one cycle
  // longer than needed, so a count that lags by one more register cannot overflow.
  localparam int ReserveCycles = IssueToCommit + 1;
  localparam int ReserveWidth = $clog2(ReserveCycles + 1);
  localparam int EventCountWidth = $clog2(EventsPerOp + 1);
  localparam int EventSumWidth = $clog2(ReserveCycles * EventsPerOp + 1);
  localparam int RoomWidth = EventSumWidth + 2;
  localparam int Maintenance = 3;
  localparam int MaintMailbox = 0;
  localparam int MaintMove = 1;
  localparam int MaintScan = 2;

  function automatic logic [EventCountWidth-1:0] op_events(input pac_ct_op_e kind,
                                                           input logic create);
    case (kind)
      OpScan:           return EventCountWidth'(EventsPerOp);
      OpKey:            return EventCountWidth'(create);
      OpInsert, OpMove: return EventCountWidth'(1);
      default:          return '0;
    endcase
  endfunction

  // OPS IN FLIGHT
  typedef struct packed {
    logic                       op;
    logic                       key;
    logic [EventCountWidth-1:0] events;
  } pac_ct_flight_t;

  pac_ct_flight_t [ReserveCycles-1:0] flight_q;  // [0] issued one cycle ago
  logic           [ ReserveWidth-1:0] flight_ops_q;
  logic           [ ReserveWidth-1:0] flight_keys_q;
  logic           [EventSumWidth-1:0] flight_events_q;

  // ROOM
  logic                               result_room;
  logic                               write_room;

  assign result_room = RoomWidth'(track_sched_result_used) + RoomWidth'(flight_keys_q) <
      RoomWidth'(ResultQueueDepth);

  always_comb begin
    write_room = 1'b1;
    for (int w = 0; w < Ways; w++) begin
      if (RoomWidth'(table_sched_queue_used[w]) + RoomWidth'(flight_ops_q) >=
          RoomWidth'(WriteQueueDepth)) begin
        write_room = 1'b0;
      end
    end
  end

  // EVENT STAGING ROOM
  // While a scan waits, every other op that reserves events leaves room for the
  // scan's nine as well. Without it a stream of creates that replace dead
  // connections takes each staging entry as it frees and the scan never fits.
  logic [EventCountWidth-1:0] key_events;
  logic [EventCountWidth-1:0] mailbox_events;
  logic [EventCountWidth-1:0] move_events;
  logic [EventCountWidth-1:0] scan_events;

  assign key_events = op_events(ingress_sched_key_op.kind, ingress_sched_key_op.create);
  assign mailbox_events = op_events(ingress_sched_mailbox_op.kind, ingress_sched_mailbox_op.create);
  assign move_events = op_events(cuckoo_sched_move_op.kind, cuckoo_sched_move_op.create);
  assign scan_events = op_events(aging_sched_scan_op.kind, aging_sched_scan_op.create);

  function automatic logic staging_fits(
      input logic [EventCountWidth-1:0] events, input logic scan_waits,
      input logic [EventSumWidth-1:0] reserved, input logic [StagingFreeWidth-1:0] free);
    logic [RoomWidth-1:0] need;
    need = RoomWidth'(reserved) + RoomWidth'(events);
    if (scan_waits && events != '0) begin
      need = need + RoomWidth'(EventsPerOp);
    end
    return need <= RoomWidth'(free);
  endfunction

  logic key_staging_room;
  logic mailbox_staging_room;
  logic move_staging_room;
  logic scan_staging_room;

  assign key_staging_room = staging_fits(
      key_events, aging_sched_scan_valid, flight_events_q, aging_sched_staging_free
  );
  assign mailbox_staging_room = staging_fits(
      mailbox_events, aging_sched_scan_valid, flight_events_q, aging_sched_staging_free
  );
  assign move_staging_room = staging_fits(
      move_events, aging_sched_scan_valid, flight_events_q, aging_sched_staging_free
  );
  assign scan_staging_room = staging_fits(
      scan_events, 1'b0, flight_events_q, aging_sched_staging_free
  );

  // REQUESTS
  logic                   key_request;
  logic [Maintenance-1:0] maint_request;

  assign key_request = ingress_sched_key_valid && !table_clear_busy && result_room && write_room &&
      key_staging_room;

  assign maint_request[MaintMailbox] = ingress_sched_mailbox_valid && !table_clear_busy &&
      write_room && mailbox_staging_room;
  assign maint_request[MaintMove] = cuckoo_sched_move_valid && !table_clear_busy && write_room &&
      move_staging_room;
  assign maint_request[MaintScan] = aging_sched_scan_valid && !table_clear_busy && write_room &&
      scan_staging_room;

  // MAINTENANCE SHARE
  logic [MaintGapWidth-1:0] maint_idle_q;  // cycles since the last maintenance issue, saturating
  logic                     share_open;

  assign share_open = maint_idle_q >= regs_maint_gap;

  // ARBITRATION
  logic [Maintenance-1:0] maint_grant;
  logic                   maint_grant_valid;
  logic                   maint_issue;
  logic                   key_issue;
  logic                   issue;

  pac_rr_arbiter #(
      .N(Maintenance)
  ) u_maint_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (maint_request),
      .advance    (maint_issue),
      .grant      (maint_grant),
      .grant_valid(maint_grant_valid)
  );

  assign maint_issue = maint_grant_valid && (share_open || !key_request);
  assign key_issue   = key_request && !maint_issue;
  assign issue       = maint_issue || key_issue;

  logic mailbox_issue;
  logic move_issue;
  logic scan_issue;

  assign mailbox_issue                = maint_issue && maint_grant[MaintMailbox];
  assign move_issue                   = maint_issue && maint_grant[MaintMove];
  assign scan_issue                   = maint_issue && maint_grant[MaintScan];

  assign sched_ingress_key_ready      = key_issue;
  assign sched_ingress_mailbox_ready  = mailbox_issue;
  assign sched_cuckoo_move_ready      = move_issue;
  assign sched_aging_scan_ready       = scan_issue;

  // FLUSH
  assign sched_aging_flush_valid_cs0  = mailbox_issue && ingress_sched_mailbox_op.kind == OpFlush;
  assign sched_aging_flush_tenant_cs0 = ingress_sched_mailbox_op.ckey.tenant;

  // OP SELECT
  localparam int OpWidth = $bits(pac_ct_op_t);

  pac_ct_op_t                       op_cs0;
  logic       [EventCountWidth-1:0] events_cs0;

  always_comb begin
    op_cs0 = pac_ct_op_t'(({OpWidth{key_issue}} & ingress_sched_key_op) |
                          ({OpWidth{mailbox_issue}} & ingress_sched_mailbox_op) |
                          ({OpWidth{move_issue}} & cuckoo_sched_move_op) |
                          ({OpWidth{scan_issue}} & aging_sched_scan_op));
    op_cs0.tick = aging_sched_tick;
    op_cs0.epochs = aging_sched_epochs;
  end

  assign events_cs0 = ({EventCountWidth{key_issue}} & key_events) |
      ({EventCountWidth{mailbox_issue}} & mailbox_events) |
      ({EventCountWidth{move_issue}} & move_events) |
      ({EventCountWidth{scan_issue}} & scan_events);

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
  assign flight_new.key    = key_issue;
  assign flight_new.events = events_cs0;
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
