// Assertions on the tick, the scanner, flushes and the event path, checked against shadow models.
module pac_ct_aging_checker
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          regs_enable,
    input logic          [          TickCyclesWidth-1:0] regs_tick_cycles,
    input logic                                               regs_tick_restart,
    input logic          [             ScanGapWidth-1:0] regs_scan_gap,
    input logic                                          table_clear_busy,
    input logic                                          aging_sched_scan_valid,
    input pac_ct_op_t                                    aging_sched_scan_op,
    input logic                                          sched_aging_scan_ready,
    input logic          [               StampWidth-1:0] aging_sched_tick,
    input logic          [                  Tenants-1:0] aging_sched_epochs,
    input logic                                          sched_aging_flush_valid_cs0,
    input logic          [              TenantWidth-1:0] sched_aging_flush_tenant_cs0,
    input logic          [         StagingFreeWidth-1:0] aging_sched_staging_free,
    input logic          [              EventsPerOp-1:0] track_aging_event_valid_cc0,
    input pac_ct_event_t [              EventsPerOp-1:0] track_aging_events_cc0,
    input logic                                          track_aging_scan_done_cc0,
    input logic          [            RowFieldWidth-1:0] track_aging_scan_row_cc0,
    input logic                                          event_tvalid,
    input logic                                          event_tready,
    input logic          [          EventTdataWidth-1:0] event_tdata,
    input logic          [               StampWidth-1:0] aging_regs_tick,
    input logic          [                  Tenants-1:0] aging_regs_flush_pending,
    input logic          [                  Tenants-1:0] aging_regs_epochs,
    input logic                                          aging_regs_event_sent,
    input logic                                          aging_regs_event_dropped,
    input logic                                          aging_regs_pass_done,
    input logic          [         StagingFreeWidth-1:0] staging_count_q,
    input logic                                          staging_pop,
    input logic          [    $bits(pac_ct_event_t)-1:0] staging_head,
    input logic          [$clog2(EventQueueDepth+1)-1:0] queue_count_q,
    input logic                                          event_drop
);

  localparam int EventWidth = $bits(pac_ct_event_t);
  localparam int RowBits = $clog2(ROWS_PER_WAY);
  localparam int TotalWidth = 32;
  localparam int SinceWidth = ScanGapWidth + 1;
  localparam int StagingPointerWidth = $clog2(EventStagingDepth);
  localparam int QueuePointerWidth = $clog2(EventQueueDepth);
  localparam int QueueCountWidth = $clog2(EventQueueDepth + 1);
  localparam int PushCountWidth = $clog2(EventsPerOp + 1);
  localparam logic [RowFieldWidth-1:0] LastRow = RowFieldWidth'(ROWS_PER_WAY - 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET
  a_event_tvalid_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !event_tvalid)
  else $error("event_tvalid high in reset");

  // TICK
  // Counts the enabled cycles since the last tick or the last change of
  // TICK_CYCLES. A tick must come exactly when the count reaches TICK_CYCLES.
  // A write of TICK_CYCLES pulses regs_tick_restart in the cycle its value lands.
  logic                     tick_step;
  logic [TickCyclesWidth:0] enabled_count_q;

  assign tick_step = aging_sched_tick != $past(aging_sched_tick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_count_q <= '0;
    end else if (regs_tick_restart) begin
      enabled_count_q <= '0;
    end else if (tick_step) begin
      enabled_count_q <= (TickCyclesWidth + 1)'(regs_enable);
    end else begin
      enabled_count_q <= enabled_count_q + (TickCyclesWidth + 1)'(regs_enable);
    end
  end

  a_tick_outputs_agree :
  assert property (aging_regs_tick == aging_sched_tick)
  else $error("tick %0d to the scheduler, %0d to the registers", aging_sched_tick, aging_regs_tick);

  a_tick_steps_by_one :
  assert property (tick_step |-> aging_sched_tick == $past(aging_sched_tick) + 1'b1)
  else $error("tick moved from %0d to %0d", $past(aging_sched_tick), aging_sched_tick);

  a_tick_holds_disabled :
  assert property (!$past(regs_enable) |-> !tick_step)
  else $error("tick advanced after a disabled cycle");

  a_tick_period :
  assert property (tick_step |-> enabled_count_q == (TickCyclesWidth + 1)'($past(regs_tick_cycles)))
  else
    $error(
        "tick after %0d enabled cycles, TICK_CYCLES %0d", enabled_count_q, $past(regs_tick_cycles)
    );

  a_tick_not_late :
  assert property (enabled_count_q <= (TickCyclesWidth + 1)'($past(regs_tick_cycles)))
  else $error("no tick after %0d enabled cycles", enabled_count_q);

  // SCANNER
  logic                        scan_fire;
  logic       [SinceWidth-1:0] scan_since_q;
  logic       [   RowBits-1:0] scan_row_q;
  pac_ct_op_t                  scan_expected;

  assign scan_fire = aging_sched_scan_valid && sched_aging_scan_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_since_q <= '1;
      scan_row_q   <= '0;
    end else begin
      if (scan_fire) begin
        scan_since_q <= SinceWidth'(1);
        scan_row_q   <= scan_row_q + 1'b1;
      end else if (scan_since_q != '1) begin
        scan_since_q <= scan_since_q + 1'b1;
      end
    end
  end

  always_comb begin
    scan_expected             = '0;
    scan_expected.kind        = OpScan;
    scan_expected.row[0]      = RowFieldWidth'(scan_row_q);
    scan_expected.row[1]      = RowFieldWidth'(scan_row_q);
    scan_expected.stash_index = StashIndexWidth'(scan_row_q % StashEntries);
  end

  a_scan_only_while_running :
  assert property (aging_sched_scan_valid |-> regs_enable && !table_clear_busy)
  else $error("scan requested while disabled or clearing");

  a_scan_spacing :
  assert property (scan_fire |-> scan_since_q >= SinceWidth'(regs_scan_gap))
  else $error("scan %0d cycles after the last, SCAN_GAP %0d", scan_since_q, regs_scan_gap);

  a_scan_prompt :
  assert property (regs_enable && !table_clear_busy && scan_since_q >= SinceWidth'(regs_scan_gap)
      |-> aging_sched_scan_valid)
  else $error("scan not requested %0d cycles after the last", scan_since_q);

  a_scan_op :
  assert property (aging_sched_scan_valid |-> aging_sched_scan_op == scan_expected)
  else $error("scan of row %0d, expected row %0d", aging_sched_scan_op.row[0], scan_row_q);

  // A waiting scan is withdrawn only when the scanner stops or SCAN_GAP rises.
  a_scan_request_held :
  assert property (aging_sched_scan_valid && !sched_aging_scan_ready
      |=> (regs_enable && !table_clear_busy && regs_scan_gap <= $past(
      regs_scan_gap
  )) -> aging_sched_scan_valid && $stable(
      aging_sched_scan_op
  ))
  else $error("scan request withdrawn or changed while waiting");

  // PASSES
  logic pass_start;
  logic pass_end;

  assign pass_start = scan_fire && aging_sched_scan_op.row[0] == '0;
  assign pass_end   = track_aging_scan_done_cc0 && track_aging_scan_row_cc0 == LastRow;

  a_pass_done :
  assert property (aging_regs_pass_done == $past(pass_end))
  else $error("pass done pulse out of step with the last row's commit");

  // FLUSH
  // Passes are numbered as they begin. A flush needs the pass after the ones
  // begun so far, and that pass ends at the matching commit of the last row.
  logic [TotalWidth-1:0]                 passes_begun_q;
  logic [TotalWidth-1:0]                 passes_ended_q;
  logic [   Tenants-1:0]                 model_epochs_q;
  logic [   Tenants-1:0]                 model_pending_q;
  logic [   Tenants-1:0][TotalWidth-1:0] model_pass_needed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_begun_q      <= '0;
      passes_ended_q      <= '0;
      model_epochs_q      <= '0;
      model_pending_q     <= '0;
      model_pass_needed_q <= '0;
    end else begin
      passes_begun_q <= passes_begun_q + TotalWidth'(pass_start);
      passes_ended_q <= passes_ended_q + TotalWidth'(pass_end);
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (sched_aging_flush_valid_cs0 && sched_aging_flush_tenant_cs0 == TenantWidth'(tenant))
        begin
          model_epochs_q[tenant]      <= !model_epochs_q[tenant];
          model_pending_q[tenant]     <= 1'b1;
          model_pass_needed_q[tenant] <= passes_begun_q + TotalWidth'(pass_start) + 1'b1;
        end else if (pass_end && passes_ended_q + 1'b1 >= model_pass_needed_q[tenant]) begin
          model_pending_q[tenant] <= 1'b0;
        end
      end
    end
  end

  a_passes_nest :
  assert property (passes_ended_q <= passes_begun_q && passes_begun_q - passes_ended_q <= 2)
  else $error("%0d passes begun, %0d ended", passes_begun_q, passes_ended_q);

  a_epochs :
  assert property (aging_sched_epochs == model_epochs_q && aging_regs_epochs == model_epochs_q)
  else $error("epochs %h, expected %h", aging_sched_epochs, model_epochs_q);

  a_flush_pending :
  assert property (aging_regs_flush_pending == model_pending_q)
  else $error("flush pending %h, expected %h", aging_regs_flush_pending, model_pending_q);

  // The registers refuse a flush of a tenant with a flush pending.
  a_no_flush_while_pending :
  assert property (sched_aging_flush_valid_cs0
      |-> !aging_regs_flush_pending[sched_aging_flush_tenant_cs0])
  else $error("flush of tenant %0d with a flush pending", sched_aging_flush_tenant_cs0);

  // EVENT STAGING
  logic [     PushCountWidth-1:0]                     push_count;
  logic [        EventsPerOp-1:0][PushCountWidth-1:0] push_offset;
  logic [  EventStagingDepth-1:0][    EventWidth-1:0] model_staging_q;
  logic [StagingPointerWidth-1:0]                     model_staging_write_q;
  logic [StagingPointerWidth-1:0]                     model_staging_read_q;
  logic [   StagingFreeWidth-1:0]                     model_staging_count_q;

  always_comb begin
    push_count = '0;
    for (int index = 0; index < EventsPerOp; index++) begin
      push_offset[index] = push_count;
      if (track_aging_event_valid_cc0[index]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_staging_write_q <= '0;
      model_staging_read_q  <= '0;
      model_staging_count_q <= '0;
    end else begin
      model_staging_write_q <= model_staging_write_q + StagingPointerWidth'(push_count);
      model_staging_read_q <= model_staging_read_q + StagingPointerWidth'(staging_pop);
      model_staging_count_q <= model_staging_count_q + StagingFreeWidth'(push_count)
          - StagingFreeWidth'(staging_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < EventsPerOp; index++) begin
      if (track_aging_event_valid_cc0[index]) begin
        model_staging_q[model_staging_write_q+StagingPointerWidth'(push_offset[index])] <=
            track_aging_events_cc0[index];
      end
    end
  end

  a_staging_never_overflows :
  assert property (StagingFreeWidth'(push_count) + staging_count_q
      <= StagingFreeWidth'(EventStagingDepth))
  else $error("%0d events pushed onto %0d staged", push_count, staging_count_q);

  a_staging_free :
  assert property (aging_sched_staging_free
      == StagingFreeWidth'(EventStagingDepth) - model_staging_count_q)
  else
    $error("staging free %0d, %0d events staged", aging_sched_staging_free, model_staging_count_q);

  a_staging_count :
  assert property (staging_count_q == model_staging_count_q)
  else $error("staging holds %0d events, expected %0d", staging_count_q, model_staging_count_q);

  a_staging_drains :
  assert property (staging_pop == (model_staging_count_q != '0))
  else $error("staging did not move an event on");

  a_staging_in_order :
  assert property (staging_pop |-> staging_head == model_staging_q[model_staging_read_q])
  else $error("staging head %h, expected %h", staging_head, model_staging_q[model_staging_read_q]);

  // EVENT QUEUE AND PORT
  logic                                         event_fire;
  logic [  EventQueueDepth-1:0][EventWidth-1:0] model_queue_q;
  logic [QueuePointerWidth-1:0]                 model_queue_write_q;
  logic [QueuePointerWidth-1:0]                 model_queue_read_q;
  logic [  QueueCountWidth-1:0]                 model_queue_count_q;
  logic                                         model_queue_push;

  assign event_fire = event_tvalid && event_tready;
  assign model_queue_push = staging_pop && !event_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_queue_write_q <= '0;
      model_queue_read_q  <= '0;
      model_queue_count_q <= '0;
    end else begin
      model_queue_write_q <= model_queue_write_q + QueuePointerWidth'(model_queue_push);
      model_queue_read_q <= model_queue_read_q + QueuePointerWidth'(event_fire);
      model_queue_count_q <= model_queue_count_q + QueueCountWidth'(model_queue_push)
          - QueueCountWidth'(event_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (model_queue_push) begin
      model_queue_q[model_queue_write_q] <= staging_head;
    end
  end

  a_queue_count :
  assert property (queue_count_q == model_queue_count_q
      && model_queue_count_q <= QueueCountWidth'(EventQueueDepth))
  else $error("event queue holds %0d, expected %0d", queue_count_q, model_queue_count_q);

  a_drop_only_when_full :
  assert property (event_drop |-> staging_pop && !event_fire
      && model_queue_count_q == QueueCountWidth'(EventQueueDepth))
  else $error("event dropped with %0d events waiting", model_queue_count_q);

  a_tvalid_when_waiting :
  assert property (event_tvalid == (model_queue_count_q != '0))
  else $error("event_tvalid %b with %0d events waiting", event_tvalid, model_queue_count_q);

  a_event_in_order :
  assert property (event_fire |-> event_tdata == EventTdataWidth'(
      model_queue_q[model_queue_read_q]
  ))
  else $error("event %h sent, expected %h", event_tdata, model_queue_q[model_queue_read_q]);

  a_event_held :
  assert property (event_tvalid && !event_tready |=> event_tvalid && $stable(event_tdata))
  else $error("event withdrawn or changed while waiting");

  // ACCOUNTING
  // The sent and dropped pulses are registered, so the pulse of this cycle
  // belongs to the event counted in the previous one.
  logic [TotalWidth-1:0] staged_total_q;
  logic [TotalWidth-1:0] sent_total_q;
  logic [TotalWidth-1:0] dropped_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_total_q  <= '0;
      sent_total_q    <= '0;
      dropped_total_q <= '0;
    end else begin
      staged_total_q  <= staged_total_q + TotalWidth'(push_count);
      sent_total_q    <= sent_total_q + TotalWidth'(aging_regs_event_sent);
      dropped_total_q <= dropped_total_q + TotalWidth'(aging_regs_event_dropped);
    end
  end

  a_pulses :
  assert property (aging_regs_event_sent == $past(
      event_fire
  ) && aging_regs_event_dropped == $past(
      event_drop
  ))
  else $error("sent or dropped pulse out of step");

  a_every_event_counted :
  assert property (staged_total_q == sent_total_q + TotalWidth'(aging_regs_event_sent)
      + dropped_total_q + TotalWidth'(aging_regs_event_dropped)
      + TotalWidth'(model_staging_count_q) + TotalWidth'(model_queue_count_q))
  else
    $error(
        "%0d events staged, %0d sent, %0d dropped, %0d held",
        staged_total_q,
        sent_total_q,
        dropped_total_q,
        model_staging_count_q + model_queue_count_q
    );

endmodule

bind pac_ct_aging pac_ct_aging_checker #(.ROWS_PER_WAY(ROWS_PER_WAY)) u_checker (.*);
