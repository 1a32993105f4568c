// Tracker aging: tick, scanner, flush epochs, event staging and the event port.
module pac_ct_aging
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 regs_enable,
    input  logic          [ TickCyclesWidth-1:0] regs_tick_cycles,
    input  logic                                 regs_tick_restart,
    input  logic          [    ScanGapWidth-1:0] regs_scan_gap,
    input  logic                                 table_clear_busy,
    output logic                                 aging_sched_scan_valid,
    output pac_ct_op_t                           aging_sched_scan_op,
    input  logic                                 sched_aging_scan_ready,
    output logic          [      StampWidth-1:0] aging_sched_tick,
    output logic          [         Tenants-1:0] aging_sched_epochs,
    input  logic                                 sched_aging_flush_valid_cs0,
    input  logic          [     TenantWidth-1:0] sched_aging_flush_tenant_cs0,
    output logic          [StagingFreeWidth-1:0] aging_sched_staging_free,
    input  logic          [     EventsPerOp-1:0] track_aging_event_valid_cc0,
    input  pac_ct_event_t [     EventsPerOp-1:0] track_aging_events_cc0,
    input  logic                                 track_aging_scan_done_cc0,
    input  logic          [   RowFieldWidth-1:0] track_aging_scan_row_cc0,
    output logic                                 event_tvalid,
    input  logic                                 event_tready,
    output logic          [ EventTdataWidth-1:0] event_tdata,
    output logic          [      StampWidth-1:0] aging_regs_tick,
    output logic          [         Tenants-1:0] aging_regs_flush_pending,
    output logic          [         Tenants-1:0] aging_regs_epochs,
    output logic                                 aging_regs_event_sent,
    output logic                                 aging_regs_event_dropped,
    output logic                                 aging_regs_pass_done
);

  localparam int RowBits = $clog2(ROWS_PER_WAY);
  localparam int EventWidth = $bits(pac_ct_event_t);
  localparam int StagingPointerWidth = $clog2(EventStagingDepth);
  localparam int StagingLanes = 16;  // a power of two no smaller than EventsPerOp
  localparam int LaneWidth = $clog2(StagingLanes);
  localparam int PushCountWidth = $clog2(EventsPerOp + 1);
  localparam int EventQueuePointerWidth = $clog2(EventQueueDepth);
  localparam int EventQueueCountWidth = $clog2(EventQueueDepth + 1);
  localparam logic [RowFieldWidth-1:0] LastRow = RowFieldWidth'(ROWS_PER_WAY - 1);

  // TICK
  // The prescaler restarts in the first cycle of a new TICK_CYCLES, also when
  // the write kept the value.
  logic [TickCyclesWidth-1:0] tick_last_q;  // TICK_CYCLES - 1
  logic [TickCyclesWidth-1:0] prescaler_q;
  logic [     StampWidth-1:0] tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_last_q   <= TickCyclesWidth'(TickCyclesDefault - 1);
      prescaler_q   <= '0;
      tick_q        <= '0;
    end else begin
      tick_last_q   <= regs_tick_cycles - 1'b1;
      if (regs_tick_restart) begin
        prescaler_q <= '0;
      end else if (regs_enable && prescaler_q == tick_last_q) begin
        prescaler_q <= '0;
        tick_q      <= tick_q + 1'b1;
      end else if (regs_enable) begin
        prescaler_q <= prescaler_q + 1'b1;
      end
    end
  end

  assign aging_sched_tick = tick_q;
  assign aging_regs_tick  = tick_q;

  // SCANNER
  // The request drops if the tracker is disabled or SCAN_GAP is raised while it
  // waits, so no scan issues closer than the gap in force.
  logic                    scan_run;
  logic [ScanGapWidth-1:0] scan_since_q;  // cycles since the last scan, saturating
  logic [     RowBits-1:0] scan_row_q;
  logic                    scan_issue;

  assign scan_run = rst_n && regs_enable && !table_clear_busy;
  assign aging_sched_scan_valid = scan_run && scan_since_q >= regs_scan_gap;
  assign scan_issue = aging_sched_scan_valid && sched_aging_scan_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_since_q <= '1;
      scan_row_q   <= '0;
    end else begin
      if (scan_issue) begin
        scan_since_q <= ScanGapWidth'(1);
      end else if (scan_since_q != '1) begin
        scan_since_q <= scan_since_q + 1'b1;
      end
      if (scan_issue) begin
        scan_row_q <= scan_row_q + 1'b1;
      end
    end
  end

  always_comb begin
    aging_sched_scan_op             = '0;
    aging_sched_scan_op.kind        = OpScan;
    aging_sched_scan_op.row[0]      = RowFieldWidth'(scan_row_q);
    aging_sched_scan_op.row[1]      = RowFieldWidth'(scan_row_q);
    aging_sched_scan_op.stash_index = scan_row_q[StashIndexWidth-1:0];
  end

  // PASSES
  // Scans commit in issue order seven cycles after issue, so the last row of
  // one pass can still be in flight when row 0 of the next issues. A flush
  // armed then waits for that commit before it counts the pass.
  logic pass_start;
  logic pass_end;
  logic last_row_flight_q;
  logic older_pass_open;

  assign pass_start = scan_issue && scan_row_q == '0;
  assign pass_end = track_aging_scan_done_cc0 && track_aging_scan_row_cc0 == LastRow;
  assign older_pass_open = last_row_flight_q && !pass_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_row_flight_q    <= 1'b0;
      aging_regs_pass_done <= 1'b0;
    end else begin
      if (scan_issue && RowFieldWidth'(scan_row_q) == LastRow) begin
        last_row_flight_q <= 1'b1;
      end else if (pass_end) begin
        last_row_flight_q <= 1'b0;
      end
      aging_regs_pass_done <= pass_end;
    end
  end

  // FLUSH EPOCHS AND PENDING FLUSHES
  typedef enum logic [1:0] {
    FlushIdle   = 2'd0,
    FlushWait   = 2'd1,  // epoch toggled, no pass begun since
    FlushBehind = 2'd2,  // pass begun, an older pass still to commit its last row
    FlushArmed  = 2'd3   // pass begun, its last row ends the flush
  } pac_ct_flush_e;

  logic          [Tenants-1:0] epochs_q;
  pac_ct_flush_e [Tenants-1:0] flush_q;
  logic          [Tenants-1:0] flush_tenant;

  assign flush_tenant = sched_aging_flush_valid_cs0 ? Tenants'(1) << sched_aging_flush_tenant_cs0
      : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epochs_q <= '0;
      flush_q  <= {Tenants{FlushIdle}};
    end else begin
      epochs_q <= epochs_q ^ flush_tenant;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (flush_tenant[tenant]) begin
          flush_q[tenant] <= FlushWait;
        end else begin
          case (flush_q[tenant])
            FlushWait: begin
              if (pass_start) begin
                flush_q[tenant] <= older_pass_open ? FlushBehind : FlushArmed;
              end
            end
            FlushBehind: begin
              if (pass_end) begin
                flush_q[tenant] <= FlushArmed;
              end
            end
            FlushArmed: begin
              if (pass_end) begin
                flush_q[tenant] <= FlushIdle;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      aging_regs_flush_pending[tenant] = flush_q[tenant] != FlushIdle;
    end
  end

  assign aging_sched_epochs = epochs_q;
  assign aging_regs_epochs  = epochs_q;

  // EVENT STAGING
  // Up to nine events of one commit enter in a cycle. Event j of the commit
  // goes to position write + j, and position p sits in lane p mod 16, so every
  // lane takes at most one event per cycle and picks it with one 9-way select.
  logic [StagingPointerWidth-1:0]                          staging_write_q;
  logic [StagingPointerWidth-1:0]                          staging_read_q;
  logic [   StagingFreeWidth-1:0]                          staging_count_q;
  logic [   StagingFreeWidth-1:0]                          staging_free_q;
  logic [  EventStagingDepth-1:0][         EventWidth-1:0] staging_entry_q;
  logic [        EventsPerOp-1:0][     PushCountWidth-1:0] push_offset;
  logic [     PushCountWidth-1:0]                          push_count;
  logic [       StagingLanes-1:0]                          lane_write;
  logic [       StagingLanes-1:0][         EventWidth-1:0] lane_event;
  logic [       StagingLanes-1:0][StagingPointerWidth-1:0] lane_position;
  logic [       StagingLanes-1:0][          LaneWidth-1:0] lane_offset;
  logic                                                    staging_pop;
  logic [         EventWidth-1:0]                          staging_head;

  always_comb begin
    push_count = '0;
    for (int index = 0; index < EventsPerOp; index++) begin
      push_offset[index] = push_count;
      push_count = push_count + PushCountWidth'(track_aging_event_valid_cc0[index]);
    end
  end

  always_comb begin
    lane_write = '0;
    lane_event = '0;
    for (int lane = 0; lane < StagingLanes; lane++) begin
      for (int index = 0; index < EventsPerOp; index++) begin
        if (track_aging_event_valid_cc0[index] && LaneWidth'(staging_write_q)
            + LaneWidth'(push_offset[index]) == LaneWidth'(lane)) begin
          lane_write[lane] = 1'b1;
          lane_event[lane] = lane_event[lane] | track_aging_events_cc0[index];
        end
      end
      lane_offset[lane]   = LaneWidth'(lane) - staging_write_q[LaneWidth-1:0];
      lane_position[lane] = staging_write_q + StagingPointerWidth'(lane_offset[lane]);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < EventStagingDepth; entry++) begin
      if (lane_write[entry%StagingLanes]
          && lane_position[entry%StagingLanes] == StagingPointerWidth'(entry)) begin
        staging_entry_q[entry] <= lane_event[entry%StagingLanes];
      end
    end
  end

  assign staging_pop  = staging_count_q != '0;
  assign staging_head = staging_entry_q[staging_read_q];

  logic [StagingFreeWidth-1:0] staging_count_next;

  assign staging_count_next = staging_count_q + StagingFreeWidth'(push_count)
      - StagingFreeWidth'(staging_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_write_q <= '0;
      staging_read_q  <= '0;
      staging_count_q <= '0;
      staging_free_q  <= StagingFreeWidth'(EventStagingDepth);
    end else begin
      staging_write_q <= staging_write_q + StagingPointerWidth'(push_count);
      if (staging_pop) begin
        staging_read_q <= staging_read_q + 1'b1;
      end
      staging_count_q <= staging_count_next;
      staging_free_q  <= StagingFreeWidth'(EventStagingDepth) - staging_count_next;
    end
  end

  assign aging_sched_staging_free = staging_free_q;

  // EVENT QUEUE AND PORT
  // A staged event that finds the queue full is dropped, unless an event leaves
  // on the port in the same cycle.
  logic [  EventQueueCountWidth-1:0]                 queue_count_q;
  logic [EventQueuePointerWidth-1:0]                 queue_write_q;
  logic [EventQueuePointerWidth-1:0]                 queue_read_q;
  logic [       EventQueueDepth-1:0][EventWidth-1:0] queue_entry_q;
  logic                                              event_fire;
  logic                                              queue_push;
  logic                                              event_drop;

  assign event_fire = event_tvalid && event_tready;
  assign queue_push = staging_pop
      && (queue_count_q != EventQueueCountWidth'(EventQueueDepth) || event_fire);
  assign event_drop = staging_pop && !queue_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q            <= '0;
      queue_write_q            <= '0;
      queue_read_q             <= '0;
      aging_regs_event_sent    <= 1'b0;
      aging_regs_event_dropped <= 1'b0;
    end else begin
      queue_count_q <= queue_count_q + EventQueueCountWidth'(queue_push)
          - EventQueueCountWidth'(event_fire);
      if (queue_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (event_fire) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      aging_regs_event_sent    <= event_fire;
      aging_regs_event_dropped <= event_drop;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < EventQueueDepth; entry++) begin
      if (queue_push && queue_write_q == EventQueuePointerWidth'(entry)) begin
        queue_entry_q[entry] <= staging_head;
      end
    end
  end

  // The valid is gated by the reset as well, so that it is low from the first
  // edge in reset even when the count starts at a random value.
  assign event_tvalid = rst_n && queue_count_q != '0;
  assign event_tdata  = EventTdataWidth'(queue_entry_q[queue_read_q]);

endmodule
