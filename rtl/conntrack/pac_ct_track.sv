// Connection tracking of every op: match, expiry, TCP state, limits, decision and commit.
module pac_ct_track
  import pac_ct_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [States-1:0][TimeoutWidth-1:0] regs_timeout,
    input logic [Tenants-1:0][LimitWidth-1:0] regs_limit,
    input logic table_track_op_valid_ct0,
    input pac_ct_op_t table_track_op_ct0,
    input pac_ct_row_t [Ways-1:0] table_track_rows_ct0,
    output pac_ct_row_write_t [Ways-1:0] track_table_write_cc0,
    output pac_ct_stash_write_t track_stash_write_cc0,
    input pac_ct_stash_entry_t [StashEntries-1:0] stash_track_entries_ct1,
    input logic [StashEntries-1:0] stash_track_match_ct1,
    input logic [StashEntries-1:0] stash_track_dead_ct1,
    input logic [StashEntries-1:0] stash_track_flushed_ct1,
    input logic [Tenants-1:0][ChargeWidth-1:0] stash_track_charge,
    output logic result_tvalid,
    input logic result_tready,
    output logic [ResultTdataWidth-1:0] result_tdata,
    output logic [ResultUsedWidth-1:0] track_sched_result_used,
    output logic [Tenants-1:0][CountWidth-1:0] track_regs_count,
    output logic track_regs_mailbox_done_cc0,
    output pac_ct_mailbox_reply_t track_regs_mailbox_reply_cc0,
    output logic track_regs_result_valid_cc0,
    output logic [TenantWidth-1:0] track_regs_result_tenant_cc0,
    output pac_ct_status_e track_regs_result_status_cc0,
    output logic track_cuckoo_move_valid_cc0,
    output pac_ct_move_result_t track_cuckoo_move_cc0,
    output logic [EventsPerOp-1:0] track_aging_event_valid_cc0,
    output pac_ct_event_t [EventsPerOp-1:0] track_aging_events_cc0,
    output logic track_aging_scan_done_cc0,
    output logic [RowFieldWidth-1:0] track_aging_scan_row_cc0
);

  // COMMIT REGISTERS OF THE OP AT CC0
  logic [Ways-1:0] write_valid_cc0;
  logic [Ways-1:0][RowFieldWidth-1:0] write_row_cc0;
  pac_ct_row_t [Ways-1:0] write_image_cc0;
  pac_ct_source_e [Ways-1:0][SlotsPerRow-1:0] slot_source_cc0;
  logic stash_write_valid_cc0;
  logic [StashIndexWidth-1:0] stash_write_index_cc0;
  pac_ct_stash_entry_t stash_write_value_cc0;
  pac_ct_source_e stash_source_cc0;
  logic [StashIndexWidth-1:0] stash_index_cc0;  // the op's own field
  logic charge_inc_cc0;
  logic [TenantWidth-1:0] charge_inc_tenant_cc0;
  logic charge_dec_cc0;
  logic [TenantWidth-1:0] charge_dec_tenant_cc0;
  logic result_push_cc0;
  pac_ct_result_t result_cc0;
  logic [Tenants-1:0][CountWidth-1:0] count;

  // CT0 ROW MERGE
  // The commit in this cycle is the op two ahead. Its whole-row images replace
  // the table's, as the table did for the commits before it.
  pac_ct_op_t op_ct0;
  pac_ct_row_t [Ways-1:0] rows_ct0;

  assign op_ct0 = table_track_op_ct0;

  for (genvar w = 0; w < Ways; w++) begin : g_merge
    assign rows_ct0[w] = (write_valid_cc0[w] && (write_row_cc0[w] == op_ct0.row[w]))
        ? write_image_cc0[w] : table_track_rows_ct0[w];
  end

  // CT0 SLOT TERMS
  logic [SlotsPerOp-1:0] slot_equal_ct0;
  logic [SlotsPerOp-1:0] slot_dead_ct0;
  logic [SlotsPerOp-1:0] slot_flushed_ct0;

  for (genvar s = 0; s < SlotsPerOp; s++) begin : g_slot
    localparam int W = s / SlotsPerRow;
    localparam int Slot = s % SlotsPerRow;

    assign slot_equal_ct0[s] = rows_ct0[W][Slot].ckey == op_ct0.ckey;

    pac_ct_age u_age (
        .entry_epoch (rows_ct0[W][Slot].epoch),
        .entry_tenant(rows_ct0[W][Slot].ckey.tenant),
        .entry_state (rows_ct0[W][Slot].state),
        .entry_stamp (rows_ct0[W][Slot].stamp),
        .op_tick     (op_ct0.tick),
        .op_epochs   (op_ct0.epochs),
        .regs_timeout(regs_timeout),
        .dead        (slot_dead_ct0[s]),
        .flushed     (slot_flushed_ct0[s])
    );
  end

  // CT1 REGISTERS, FIRST PART
  logic                         op_valid_ct1;
  pac_ct_op_t                   op_ct1;
  pac_ct_row_t [      Ways-1:0] rows_ct1;

  // CT0 TERMS OF THE OP AHEAD
  // The op at CT1 commits while this op decides. The keys it may write are its
  // own and, for a move, the victim's, so only those are compared here.
  logic                         ahead_equal_ct0;
  logic        [      Ways-1:0] ahead_same_row_ct0;
  logic        [StampWidth-1:0] tick_gap_ct0;
  logic        [StateCodes-1:0] fresh_expired_ct0;
  logic                         fresh_flushed_ct0;

  assign ahead_equal_ct0 = op_ct0.ckey == op_ct1.ckey;
  assign tick_gap_ct0 = op_ct0.tick - op_ct1.tick;
  assign fresh_flushed_ct0 = op_ct0.epochs[op_ct1.ckey.tenant] != op_ct1.epochs[op_ct1.ckey.tenant];

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      ahead_same_row_ct0[w] = op_ct0.row[w] == op_ct1.row[w];
    end
    for (int code = 0; code < StateCodes; code++) begin
      fresh_expired_ct0[code] = tick_gap_ct0 != '0;
      if (code < States) begin
        fresh_expired_ct0[code] = tick_gap_ct0 > StampWidth'(regs_timeout[code]);
      end
    end
  end

  // CT0 VICTIM OF THE MOVE AHEAD
  // The victim is taken from the row as the move at CT1 sees it, with the
  // commit of this cycle applied.
  pac_ct_row_t   victim_row_ct0;
  /* verilator lint_off UNUSEDSIGNAL */
  pac_ct_entry_t victim_ct0;  // valid and originator are read at CT1 from the commit
  /* verilator lint_on UNUSEDSIGNAL */
  logic          victim_equal_ct0;
  logic          victim_dead_ct0;
  logic          victim_flushed_ct0;

  assign victim_row_ct0 = (write_valid_cc0[op_ct1.victim_way]
      && (write_row_cc0[op_ct1.victim_way] == op_ct1.row[op_ct1.victim_way]))
      ? write_image_cc0[op_ct1.victim_way] : rows_ct1[op_ct1.victim_way];
  assign victim_ct0 = victim_row_ct0[op_ct1.victim_slot];
  assign victim_equal_ct0 = victim_ct0.ckey == op_ct0.ckey;

  pac_ct_age u_victim_age (
      .entry_epoch (victim_ct0.epoch),
      .entry_tenant(victim_ct0.ckey.tenant),
      .entry_state (victim_ct0.state),
      .entry_stamp (victim_ct0.stamp),
      .op_tick     (op_ct0.tick),
      .op_epochs   (op_ct0.epochs),
      .regs_timeout(regs_timeout),
      .dead        (victim_dead_ct0),
      .flushed     (victim_flushed_ct0)
  );

  // CT0 NEXT STATE AND LIMIT
  pac_ct_state_e [StateCodes-1:0][1:0] tcp_next_ct0;
  logic          [StateCodes-1:0][1:0] tcp_invalid_ct0;

  pac_ct_track_tcp u_tcp (
      .tcp       (op_ct0.ckey.protocol == ProtocolTcp),
      .tcp_class (op_ct0.tcp_class),
      .next_state(tcp_next_ct0),
      .invalid   (tcp_invalid_ct0)
  );

  // CT1 REGISTERS
  logic          [SlotsPerOp-1:0]      slot_equal_ct1;
  logic          [SlotsPerOp-1:0]      slot_dead_ct1;
  logic          [SlotsPerOp-1:0]      slot_flushed_ct1;
  logic                                ahead_equal_ct1;
  logic          [      Ways-1:0]      ahead_same_row_ct1;
  logic          [StateCodes-1:0]      fresh_expired_ct1;
  logic                                fresh_flushed_ct1;
  logic                                victim_equal_ct1;
  logic                                victim_dead_ct1;
  logic                                victim_flushed_ct1;
  pac_ct_state_e [StateCodes-1:0][1:0] tcp_next_ct1;
  logic          [StateCodes-1:0][1:0] tcp_invalid_ct1;
  logic          [LimitWidth-1:0]      limit_ct1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_ct1 <= 1'b0;
    end else begin
      op_valid_ct1 <= table_track_op_valid_ct0;
    end
  end

  always_ff @(posedge clk) begin
    if (table_track_op_valid_ct0) begin
      op_ct1             <= op_ct0;
      rows_ct1           <= rows_ct0;
      slot_equal_ct1     <= slot_equal_ct0;
      slot_dead_ct1      <= slot_dead_ct0;
      slot_flushed_ct1   <= slot_flushed_ct0;
      ahead_equal_ct1    <= ahead_equal_ct0;
      ahead_same_row_ct1 <= ahead_same_row_ct0;
      fresh_expired_ct1  <= fresh_expired_ct0;
      fresh_flushed_ct1  <= fresh_flushed_ct0;
      victim_equal_ct1   <= victim_equal_ct0;
      victim_dead_ct1    <= victim_dead_ct0;
      victim_flushed_ct1 <= victim_flushed_ct0;
      tcp_next_ct1       <= tcp_next_ct0;
      tcp_invalid_ct1    <= tcp_invalid_ct0;
      limit_ct1          <= regs_limit[op_ct0.ckey.tenant];
    end
  end

  // CT1 VIEW
  pac_ct_row_t [        Ways-1:0] view_rows_ct1;
  logic        [  SlotsPerOp-1:0] view_slot_match_ct1;
  logic        [  SlotsPerOp-1:0] view_slot_dead_ct1;
  logic        [  SlotsPerOp-1:0] view_slot_flushed_ct1;
  logic        [StashEntries-1:0] view_stash_valid_ct1;
  logic        [StashEntries-1:0] view_stash_match_ct1;
  logic        [StashEntries-1:0] view_stash_dead_ct1;
  logic        [StashEntries-1:0] view_stash_flushed_ct1;
  logic        [StashEntries-1:0] view_stash_ahead_ct1;

  pac_ct_track_view u_view (
      .rows_ct1               (rows_ct1),
      .slot_equal_ct1         (slot_equal_ct1),
      .slot_dead_ct1          (slot_dead_ct1),
      .slot_flushed_ct1       (slot_flushed_ct1),
      .ahead_equal_ct1        (ahead_equal_ct1),
      .ahead_same_row_ct1     (ahead_same_row_ct1),
      .fresh_expired_ct1      (fresh_expired_ct1),
      .fresh_flushed_ct1      (fresh_flushed_ct1),
      .victim_equal_ct1       (victim_equal_ct1),
      .victim_dead_ct1        (victim_dead_ct1),
      .victim_flushed_ct1     (victim_flushed_ct1),
      .stash_track_entries_ct1(stash_track_entries_ct1),
      .stash_track_match_ct1  (stash_track_match_ct1),
      .stash_track_dead_ct1   (stash_track_dead_ct1),
      .stash_track_flushed_ct1(stash_track_flushed_ct1),
      .track_table_write_cc0  (track_table_write_cc0),
      .slot_source_cc0        (slot_source_cc0),
      .track_stash_write_cc0  (track_stash_write_cc0),
      .stash_source_cc0       (stash_source_cc0),
      .stash_index_cc0        (stash_index_cc0),
      .view_rows_ct1          (view_rows_ct1),
      .view_slot_match_ct1    (view_slot_match_ct1),
      .view_slot_dead_ct1     (view_slot_dead_ct1),
      .view_slot_flushed_ct1  (view_slot_flushed_ct1),
      .view_stash_valid_ct1   (view_stash_valid_ct1),
      .view_stash_match_ct1   (view_stash_match_ct1),
      .view_stash_dead_ct1    (view_stash_dead_ct1),
      .view_stash_flushed_ct1 (view_stash_flushed_ct1),
      .view_stash_ahead_ct1   (view_stash_ahead_ct1)
  );

  // CT1 DECISION
  pac_ct_row_write_t     [       Ways-1:0]                  write_ct1;
  pac_ct_source_e        [       Ways-1:0][SlotsPerRow-1:0] slot_source_ct1;
  pac_ct_stash_write_t                                      stash_write_ct1;
  pac_ct_source_e                                           stash_source_ct1;
  logic                                                     charge_inc_ct1;
  logic                  [TenantWidth-1:0]                  charge_inc_tenant_ct1;
  logic                                                     charge_dec_ct1;
  logic                  [TenantWidth-1:0]                  charge_dec_tenant_ct1;
  logic                  [    Tenants-1:0][ CountWidth-1:0] count_next_ct1;
  logic                                                     result_valid_ct1;
  pac_ct_result_t                                           result_ct1;
  logic                                                     mailbox_done_ct1;
  pac_ct_mailbox_reply_t                                    mailbox_reply_ct1;
  logic                                                     move_valid_ct1;
  pac_ct_move_result_t                                      move_ct1;
  logic                  [EventsPerOp-1:0]                  event_valid_ct1;
  pac_ct_event_t         [EventsPerOp-1:0]                  events_ct1;
  logic                                                     scan_done_ct1;

  pac_ct_track_decide u_decide (
      .op_valid_ct1           (op_valid_ct1),
      .op_ct1                 (op_ct1),
      .view_rows_ct1          (view_rows_ct1),
      .view_slot_match_ct1    (view_slot_match_ct1),
      .view_slot_dead_ct1     (view_slot_dead_ct1),
      .view_slot_flushed_ct1  (view_slot_flushed_ct1),
      .view_stash_valid_ct1   (view_stash_valid_ct1),
      .view_stash_match_ct1   (view_stash_match_ct1),
      .view_stash_dead_ct1    (view_stash_dead_ct1),
      .view_stash_flushed_ct1 (view_stash_flushed_ct1),
      .view_stash_ahead_ct1   (view_stash_ahead_ct1),
      .stash_track_entries_ct1(stash_track_entries_ct1),
      .tcp_invalid_ct1        (tcp_invalid_ct1),
      .tcp_next_ct1           (tcp_next_ct1),
      .limit_ct1              (limit_ct1),
      .stash_write_value_cc0  (stash_write_value_cc0),
      .charge_inc_cc0         (charge_inc_cc0),
      .charge_inc_tenant_cc0  (charge_inc_tenant_cc0),
      .charge_dec_cc0         (charge_dec_cc0),
      .charge_dec_tenant_cc0  (charge_dec_tenant_cc0),
      .stash_track_charge     (stash_track_charge),
      .count                  (count),
      .write_ct1              (write_ct1),
      .slot_source_ct1        (slot_source_ct1),
      .stash_write_ct1        (stash_write_ct1),
      .stash_source_ct1       (stash_source_ct1),
      .charge_inc_ct1         (charge_inc_ct1),
      .charge_inc_tenant_ct1  (charge_inc_tenant_ct1),
      .charge_dec_ct1         (charge_dec_ct1),
      .charge_dec_tenant_ct1  (charge_dec_tenant_ct1),
      .count_next_ct1         (count_next_ct1),
      .result_valid_ct1       (result_valid_ct1),
      .result_ct1             (result_ct1),
      .mailbox_done_ct1       (mailbox_done_ct1),
      .mailbox_reply_ct1      (mailbox_reply_ct1),
      .move_valid_ct1         (move_valid_ct1),
      .move_ct1               (move_ct1),
      .event_valid_ct1        (event_valid_ct1),
      .events_ct1             (events_ct1),
      .scan_done_ct1          (scan_done_ct1)
  );

  // CC0 REGISTERS
  // Counts are reserved here, at the end of CT1, so the op one behind reads
  // them with this op's change already in.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_cc0             <= '0;
      stash_write_valid_cc0       <= 1'b0;
      charge_inc_cc0              <= 1'b0;
      charge_dec_cc0              <= 1'b0;
      result_push_cc0             <= 1'b0;
      track_regs_mailbox_done_cc0 <= 1'b0;
      track_cuckoo_move_valid_cc0 <= 1'b0;
      track_aging_event_valid_cc0 <= '0;
      track_aging_scan_done_cc0   <= 1'b0;
      count                       <= '0;
    end else begin
      for (int w = 0; w < Ways; w++) begin
        write_valid_cc0[w] <= write_ct1[w].valid;
      end
      stash_write_valid_cc0       <= stash_write_ct1.valid;
      charge_inc_cc0              <= charge_inc_ct1;
      charge_dec_cc0              <= charge_dec_ct1;
      result_push_cc0             <= result_valid_ct1;
      track_regs_mailbox_done_cc0 <= mailbox_done_ct1;
      track_cuckoo_move_valid_cc0 <= move_valid_ct1;
      track_aging_event_valid_cc0 <= event_valid_ct1;
      track_aging_scan_done_cc0   <= scan_done_ct1;
      if (op_valid_ct1) begin
        count <= count_next_ct1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_ct1) begin
      for (int w = 0; w < Ways; w++) begin
        write_row_cc0[w]   <= write_ct1[w].row;
        write_image_cc0[w] <= write_ct1[w].image;
      end
      slot_source_cc0              <= slot_source_ct1;
      stash_write_index_cc0        <= stash_write_ct1.index;
      stash_write_value_cc0        <= stash_write_ct1.value;
      stash_source_cc0             <= stash_source_ct1;
      stash_index_cc0              <= op_ct1.stash_index;
      charge_inc_tenant_cc0        <= charge_inc_tenant_ct1;
      charge_dec_tenant_cc0        <= charge_dec_tenant_ct1;
      result_cc0                   <= result_ct1;
      track_regs_mailbox_reply_cc0 <= mailbox_reply_ct1;
      track_cuckoo_move_cc0        <= move_ct1;
      track_aging_events_cc0       <= events_ct1;
      track_aging_scan_row_cc0     <= op_ct1.row[0];
    end
  end

  // COMMIT OUTPUTS
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      track_table_write_cc0[w].valid = write_valid_cc0[w];
      track_table_write_cc0[w].row   = write_row_cc0[w];
      track_table_write_cc0[w].image = write_image_cc0[w];
    end
    track_stash_write_cc0.valid = stash_write_valid_cc0;
    track_stash_write_cc0.index = stash_write_index_cc0;
    track_stash_write_cc0.value = stash_write_value_cc0;
  end

  assign track_regs_count             = count;
  assign track_regs_result_valid_cc0  = result_push_cc0;
  assign track_regs_result_tenant_cc0 = result_cc0.tenant;
  assign track_regs_result_status_cc0 = result_cc0.status;

  // RESULT QUEUE
  pac_ct_result_queue u_result_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (result_push_cc0),
      .push_result  (result_cc0),
      .result_tvalid(result_tvalid),
      .result_tready(result_tready),
      .result_tdata (result_tdata),
      .used         (track_sched_result_used)
  );

endmodule
