// Assertions on the op scheduler.
module pac_ct_sched_checker
  import pac_ct_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [MaintGapWidth-1:0] regs_maint_gap,
    input logic table_clear_busy,
    input logic ingress_sched_key_valid,
    input pac_ct_op_t ingress_sched_key_op,
    input logic sched_ingress_key_ready,
    input logic ingress_sched_mailbox_valid,
    input pac_ct_op_t ingress_sched_mailbox_op,
    input logic sched_ingress_mailbox_ready,
    input logic cuckoo_sched_move_valid,
    input pac_ct_op_t cuckoo_sched_move_op,
    input logic sched_cuckoo_move_ready,
    input logic aging_sched_scan_valid,
    input pac_ct_op_t aging_sched_scan_op,
    input logic sched_aging_scan_ready,
    input logic [StampWidth-1:0] aging_sched_tick,
    input logic [Tenants-1:0] aging_sched_epochs,
    input logic sched_aging_flush_valid_cs0,
    input logic [TenantWidth-1:0] sched_aging_flush_tenant_cs0,
    input logic [Ways-1:0][QueueUsedWidth-1:0] table_sched_queue_used,
    input logic [ResultUsedWidth-1:0] track_sched_result_used,
    input logic [StagingFreeWidth-1:0] aging_sched_staging_free,
    input logic sched_table_op_valid_cr0,
    input pac_ct_op_t sched_table_op_cr0
);

  localparam int Sources = 4;
  localparam int SourceKey = 0;
  localparam int SourceMailbox = 1;
  localparam int SourceMove = 2;
  localparam int SourceScan = 3;
  localparam int WaitWidth = 8;
  localparam int ScanSlack = 32;  // the specification's scan bound beyond 4 * MAINT_GAP
  localparam int ScanHoldAfter = 8;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic int op_events(input pac_ct_op_e kind, input logic create);
    case (kind)
      OpScan:           return EventsPerOp;
      OpKey:            return int'(create);
      OpInsert, OpMove: return 1;
      default:          return 0;
    endcase
  endfunction

  // HANDSHAKES
  logic       [Sources-1:0] valid;
  logic       [Sources-1:0] ready;
  logic       [Sources-1:0] fire;
  pac_ct_op_t [Sources-1:0] source_op;
  logic                     maint_fire;
  logic                     any_fire;

  assign valid = {
    aging_sched_scan_valid,
    cuckoo_sched_move_valid,
    ingress_sched_mailbox_valid,
    ingress_sched_key_valid
  };
  assign ready = {
    sched_aging_scan_ready,
    sched_cuckoo_move_ready,
    sched_ingress_mailbox_ready,
    sched_ingress_key_ready
  };
  assign source_op = {
    aging_sched_scan_op, cuckoo_sched_move_op, ingress_sched_mailbox_op, ingress_sched_key_op
  };
  assign fire = valid & ready;
  assign maint_fire = |fire[SourceScan:SourceMailbox];
  assign any_fire = |fire;

  a_one_op :
  assert property ($onehot0(ready))
  else $error("scheduler ready %b to more than one source", ready);

  a_ready_valid :
  assert property ((ready & ~valid) == '0)
  else $error("scheduler ready %b without valid %b", ready, valid);

  a_clear_quiet :
  assert property (table_clear_busy |-> !any_fire)
  else $error("op issued while the clear runs");

  // The scanner withdraws its request when the tracker is disabled or SCAN_GAP
  // is raised, which is allowed, because a scan carries nothing that is lost.
  // It comes back with the same row.
  for (genvar s = 0; s < Sources; s++) begin : g_source
    if (s != SourceScan) begin : g_held
      a_valid_held :
      assert property (valid[s] && !ready[s] |=> valid[s])
      else $error("source %0d dropped valid before ready", s);
    end

    a_op_stable :
    assert property (valid[s] && !ready[s] ##1 valid[s] |-> $stable(source_op[s]))
    else $error("source %0d changed its op while waiting", s);
  end

  a_key_kind :
  assert property (ingress_sched_key_valid |-> ingress_sched_key_op.kind == OpKey);

  a_mailbox_kind :
  assert property (ingress_sched_mailbox_valid |->
                   ingress_sched_mailbox_op.kind inside {OpLookup, OpInsert, OpDelete, OpFlush});

  a_move_kind :
  assert property (valid[SourceMove] |-> source_op[SourceMove].kind == OpMove);

  a_scan_kind :
  assert property (valid[SourceScan] |-> source_op[SourceScan].kind == OpScan);

  a_maint_gap_range :
  assert property (regs_maint_gap >= MaintGapWidth'(MaintGapMin) &&
                   regs_maint_gap <= MaintGapWidth'(MaintGapMax));

  // ISSUED OP
  pac_ct_op_t issued_op;

  always_comb begin
    issued_op = '0;
    for (int s = 0; s < Sources; s++) begin
      if (fire[s]) begin
        issued_op = source_op[s];
      end
    end
    issued_op.tick   = aging_sched_tick;
    issued_op.epochs = aging_sched_epochs;
  end

  a_cr0_valid :
  assert property (sched_table_op_valid_cr0 == $past(any_fire))
  else $error("CR0 valid %b one cycle after issue %b", sched_table_op_valid_cr0, $past(any_fire));

  a_cr0_op :
  assert property (any_fire |=> sched_table_op_cr0 == $past(issued_op))
  else $error("CR0 op differs from the op issued with its tick and epochs");

  a_flush_pulse :
  assert property (sched_aging_flush_valid_cs0 ==
                   (fire[SourceMailbox] && ingress_sched_mailbox_op.kind == OpFlush))
  else
    $error("flush pulse %b for mailbox issue %b", sched_aging_flush_valid_cs0, fire[SourceMailbox]);

  a_flush_tenant :
  assert property (sched_aging_flush_valid_cs0 |->
                   sched_aging_flush_tenant_cs0 == ingress_sched_mailbox_op.ckey.tenant);

  // OPS NOT YET IN THE COUNTS
  // The CR0 register now and in the cycles before holds the ops issued from
  // t - 1 back to t - IssueToCommit, whose commits no count holds yet.
  localparam int Window = IssueToCommit;

  logic [Window-2:0] past_op_q;
  logic [Window-2:0] past_key_q;
  int                past_events_q[Window-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_op_q  <= '0;
      past_key_q <= '0;
      for (int i = 0; i < Window - 1; i++) begin
        past_events_q[i] <= 0;
      end
    end else begin
      past_op_q <= {past_op_q[Window-3:0], sched_table_op_valid_cr0};
      past_key_q <= {
        past_key_q[Window-3:0], sched_table_op_valid_cr0 && sched_table_op_cr0.kind == OpKey
      };
      past_events_q[0] <= sched_table_op_valid_cr0 ? op_events(
          sched_table_op_cr0.kind, sched_table_op_cr0.create
      ) : 0;
      for (int i = 1; i < Window - 1; i++) begin
        past_events_q[i] <= past_events_q[i-1];
      end
    end
  end

  int window_ops;
  int window_keys;
  int window_events;

  always_comb begin
    window_ops = int'(sched_table_op_valid_cr0);
    window_keys = int'(sched_table_op_valid_cr0 && sched_table_op_cr0.kind == OpKey);
    window_events = sched_table_op_valid_cr0 ?
        op_events(sched_table_op_cr0.kind, sched_table_op_cr0.create) : 0;
    for (int i = 0; i < Window - 1; i++) begin
      window_ops += int'(past_op_q[i]);
      window_keys += int'(past_key_q[i]);
      window_events += past_events_q[i];
    end
  end

  a_result_room :
  assert property (fire[SourceKey] |->
                   int'(track_sched_result_used) + window_keys + 1 <= ResultQueueDepth)
  else
    $error(
        "key issued with %0d results queued and %0d keys in flight",
        track_sched_result_used,
        window_keys
    );

  for (genvar w = 0; w < Ways; w++) begin : g_write_room
    a_write_room :
    assert property (any_fire |->
                     int'(table_sched_queue_used[w]) + window_ops + 1 <= WriteQueueDepth)
    else
      $error(
          "op issued with %0d writes queued in way %0d and %0d ops in flight",
          table_sched_queue_used[w],
          w,
          window_ops
      );
  end

  a_staging_room :
  assert property (any_fire |-> window_events + op_events(
      issued_op.kind, issued_op.create
  ) <= int'(aging_sched_staging_free))
  else
    $error(
        "op issued with %0d staging entries free and %0d events reserved",
        aging_sched_staging_free,
        window_events
    );

  // SCAN HOLD
  // A scan that has waited ScanHoldAfter cycles stops every other op that
  // reserves events until it issues.
  logic [WaitWidth-1:0] scan_waited_q;  // cycles the scan has waited, saturating
  logic                 scan_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_waited_q <= '0;
    end else if (!aging_sched_scan_valid || sched_aging_scan_ready) begin
      scan_waited_q <= '0;
    end else if (scan_waited_q != '1) begin
      scan_waited_q <= scan_waited_q + 1'b1;
    end
  end

  assign scan_hold = aging_sched_scan_valid && int'(scan_waited_q) >= ScanHoldAfter;

  for (genvar s = SourceKey; s < SourceScan; s++) begin : g_hold
    a_scan_hold :
    assert property (scan_hold && fire[s] |-> op_events(
        source_op[s].kind, source_op[s].create
    ) == 0)
    else $error("source %0d reserved events while the scan waited %0d cycles", s, scan_waited_q);
  end

  // COULD ISSUE
  // The scheduler judges room from a registered copy of each count and keeps
  // every op reserved for two cycles more than the window above. "Could issue"
  // follows the same rules and the scan hold.
  logic [1:0] late_op_q;  // issued one and two cycles before the window
  logic [1:0] late_key_q;
  int late_events_q[2];
  logic [Ways-1:0][QueueUsedWidth-1:0] queue_used_q;
  logic [ResultUsedWidth-1:0] result_used_q;
  logic [StagingFreeWidth-1:0] staging_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_op_q        <= '0;
      late_key_q       <= '0;
      late_events_q[0] <= 0;
      late_events_q[1] <= 0;
      queue_used_q     <= '0;
      result_used_q    <= '0;
      staging_free_q   <= '0;
    end else begin
      late_op_q        <= {late_op_q[0], past_op_q[Window-2]};
      late_key_q       <= {late_key_q[0], past_key_q[Window-2]};
      late_events_q[0] <= past_events_q[Window-2];
      late_events_q[1] <= late_events_q[0];
      queue_used_q     <= table_sched_queue_used;
      result_used_q    <= track_sched_result_used;
      staging_free_q   <= aging_sched_staging_free;
    end
  end

  logic [Sources-1:0] could;

  always_comb begin
    int held_ops;
    int held_keys;
    int held_events;
    held_ops = window_ops + int'(late_op_q[0]) + int'(late_op_q[1]);
    held_keys = window_keys + int'(late_key_q[0]) + int'(late_key_q[1]);
    held_events = window_events + late_events_q[0] + late_events_q[1];
    for (int s = 0; s < Sources; s++) begin
      int need;
      need = op_events(source_op[s].kind, source_op[s].create);
      could[s] = valid[s] && !table_clear_busy &&
          (need == 0 || held_events + need <= int'(staging_free_q)) &&
          !(s != SourceScan && need != 0 && scan_hold);
      for (int w = 0; w < Ways; w++) begin
        if (int'(queue_used_q[w]) + held_ops + 1 > WriteQueueDepth) begin
          could[s] = 1'b0;
        end
      end
    end
    if (int'(result_used_q) + held_keys + 1 > ResultQueueDepth) begin
      could[SourceKey] = 1'b0;
    end
  end

  // MAINTENANCE SHARE
  logic [WaitWidth-1:0] since_maint_q;  // cycles since the last maintenance issue
  logic                 share_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_maint_q <= '1;
    end else if (maint_fire) begin
      since_maint_q <= WaitWidth'(1);
    end else if (since_maint_q != '1) begin
      since_maint_q <= since_maint_q + 1'b1;
    end
  end

  assign share_open = since_maint_q >= WaitWidth'(regs_maint_gap);

  a_share :
  assert property (maint_fire && could[SourceKey] |-> share_open)
  else
    $error(
        "maintenance issued %0d cycles after the last one while a key could issue", since_maint_q
    );

  a_share_first :
  assert property (|could[SourceScan:SourceMailbox] && (share_open || !could[SourceKey]) |->
                   maint_fire)
  else $error("a key took a slot that the maintenance share gave");

  a_work_conserving :
  assert property (|could |-> any_fire)
  else $error("no op issued while sources %b could", could);

  a_could_fire :
  assert property ((fire & ~could) == '0)
  else $error("issue %b from a source without room %b", fire, could);

  // MAINTENANCE ROUND ROBIN
  // A maintenance source that could issue throughout is passed over by at most
  // two maintenance issues of the others.
  logic [Sources-1:0][1:0] passed_over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int s = SourceMailbox; s <= SourceScan; s++) begin
        if (!could[s] || fire[s]) begin
          passed_over_q[s] <= '0;
        end else if (maint_fire && passed_over_q[s] != 2'd3) begin
          passed_over_q[s] <= passed_over_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = SourceMailbox; s <= SourceScan; s++) begin : g_fair
    a_round_robin :
    assert property (passed_over_q[s] < 2'd3)
    else $error("maintenance source %0d passed over three times", s);
  end

  // SCAN BOUND
  // A waiting scan is judged against the largest MAINT_GAP seen while it waits.
  logic [    WaitWidth-1:0] scan_wait_q;
  logic [MaintGapWidth-1:0] scan_gap_q;
  logic [MaintGapWidth-1:0] scan_gap;

  assign scan_gap = (scan_wait_q != '0 && scan_gap_q > regs_maint_gap) ? scan_gap_q :
      regs_maint_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_wait_q <= '0;
      scan_gap_q  <= '0;
    end else if (aging_sched_scan_valid && !sched_aging_scan_ready) begin
      scan_wait_q <= scan_wait_q + 1'b1;
      scan_gap_q  <= scan_gap;
    end else begin
      scan_wait_q <= '0;
      scan_gap_q  <= '0;
    end
  end

  a_scan_bound :
  assert property (aging_sched_scan_valid |-> int'(scan_wait_q) <= 4 * int'(scan_gap) + ScanSlack)
  else $error("scan waited %0d cycles with MAINT_GAP %0d", scan_wait_q, scan_gap);

endmodule

bind pac_ct_sched pac_ct_sched_checker u_checker (.*);
