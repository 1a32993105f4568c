// Assertions on the track unit: result queue, the view against direct compares, commits and counts.

// Each assertion reads only some fields of its ports
/* verilator lint_off UNUSEDSIGNAL */
module pac_ct_track_checker
  import pac_ct_pkg::*;
(
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                [          States-1:0][TimeoutWidth-1:0] regs_timeout,
    input logic                                                         result_tvalid,
    input logic                                                         result_tready,
    input logic                [ResultTdataWidth-1:0]                   result_tdata,
    input logic                [ ResultUsedWidth-1:0]                   track_sched_result_used,
    input logic                                                         result_push_cc0,
    input logic                                                         op_valid_ct1,
    input pac_ct_op_t                                                   op_ct1,
    input pac_ct_row_t         [            Ways-1:0]                   rows_ct1,
    input logic                [            Ways-1:0]                   ahead_same_row_ct1,
    input logic                [      LimitWidth-1:0]                   limit_ct1,
    input pac_ct_row_t         [            Ways-1:0]                   view_rows_ct1,
    input logic                [      SlotsPerOp-1:0]                   view_slot_match_ct1,
    input logic                [      SlotsPerOp-1:0]                   view_slot_dead_ct1,
    input logic                [      SlotsPerOp-1:0]                   view_slot_flushed_ct1,
    input logic                [    StashEntries-1:0]                   view_stash_valid_ct1,
    input logic                [    StashEntries-1:0]                   view_stash_match_ct1,
    input logic                [    StashEntries-1:0]                   view_stash_dead_ct1,
    input logic                [    StashEntries-1:0]                   view_stash_flushed_ct1,
    input logic                [    StashEntries-1:0]                   view_stash_ahead_ct1,
    input pac_ct_stash_entry_t [    StashEntries-1:0]                   stash_track_entries_ct1,
    input logic                [         Tenants-1:0][ ChargeWidth-1:0] stash_track_charge,
    input pac_ct_row_write_t   [            Ways-1:0]                   track_table_write_cc0,
    input pac_ct_source_e      [            Ways-1:0][ SlotsPerRow-1:0] slot_source_cc0,
    input pac_ct_stash_write_t                                          track_stash_write_cc0,
    input pac_ct_source_e                                               stash_source_cc0,
    input logic                                                         charge_inc_cc0,
    input logic                [     TenantWidth-1:0]                   charge_inc_tenant_cc0,
    input logic                                                         charge_dec_cc0,
    input logic                [     TenantWidth-1:0]                   charge_dec_tenant_cc0,
    input pac_ct_row_write_t   [            Ways-1:0]                   write_ct1,
    input pac_ct_source_e      [            Ways-1:0][ SlotsPerRow-1:0] slot_source_ct1,
    input pac_ct_stash_write_t                                          stash_write_ct1,
    input pac_ct_source_e                                               stash_source_ct1,
    input logic                                                         charge_inc_ct1,
    input logic                [         Tenants-1:0][  CountWidth-1:0] count,
    input logic                [         Tenants-1:0][  CountWidth-1:0] count_next_ct1,
    input logic                [     EventsPerOp-1:0]                   event_valid_ct1,
    input logic                                                         track_cuckoo_move_valid_cc0,
    input pac_ct_move_result_t                                          track_cuckoo_move_cc0
);

  localparam int TallyWidth = $clog2(SlotsPerOp + 2);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // DIRECT AGING
  function automatic logic entry_dead(pac_ct_entry_t entry, pac_ct_op_t op,
                                      logic [States-1:0][TimeoutWidth-1:0] timeout);
    logic [StampWidth-1:0] idle;
    logic [StampWidth-1:0] limit;
    idle  = op.tick - entry.stamp;
    limit = (entry.state < pac_ct_state_e'(States)) ? StampWidth'(timeout[entry.state]) : '0;
    return (entry.epoch != op.epochs[entry.ckey.tenant]) || (idle > limit);
  endfunction

  // RESULT PORT AND QUEUE
  a_result_hold :
  assert property (result_tvalid && !result_tready |=> result_tvalid && $stable(result_tdata));

  a_result_queue_bound :
  assert property (track_sched_result_used <= ResultUsedWidth'(ResultQueueDepth));

  a_result_queue_no_overflow :
  assert property (result_push_cc0 && (track_sched_result_used == ResultUsedWidth'(ResultQueueDepth))
                   |-> result_tvalid && result_tready);

  a_result_reserved_zero :
  assert property (result_tdata[ResultTdataWidth-1:$bits(pac_ct_result_t)] == '0);

  // VIEW OF THE OP AT CT1
  // The view is recomputed here from the rows and stash it should hold, by
  // whole compares instead of the precomputed terms. Expiry uses the timeouts
  // of the op's CT0 cycle, as the terms do, so a register write in between
  // is no fault.
  logic [States-1:0][TimeoutWidth-1:0] timeout_ct1;

  always_ff @(posedge clk) begin
    timeout_ct1 <= regs_timeout;
  end

  logic                [        Ways-1:0] expected_ahead_row;
  pac_ct_row_t         [        Ways-1:0] expected_rows;
  pac_ct_entry_t       [  SlotsPerOp-1:0] slot_entry;
  logic                [  SlotsPerOp-1:0] expected_slot_match;
  logic                [  SlotsPerOp-1:0] slot_dead_ok;
  logic                [  SlotsPerOp-1:0] slot_flushed_ok;
  logic                [  SlotsPerOp-1:0] kept_slot_ok;
  pac_ct_stash_entry_t [StashEntries-1:0] stash_entry;
  logic                [StashEntries-1:0] expected_stash_valid;
  logic                [StashEntries-1:0] expected_stash_match;
  logic                [StashEntries-1:0] stash_dead_ok;
  logic                [StashEntries-1:0] stash_flushed_ok;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      expected_ahead_row[w] = track_table_write_cc0[w].valid
          && (track_table_write_cc0[w].row == op_ct1.row[w]);
      expected_rows[w] = expected_ahead_row[w] ? track_table_write_cc0[w].image : rows_ct1[w];
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        int s;
        s = w * SlotsPerRow + slot;
        slot_entry[s] = expected_rows[w][slot];
        expected_slot_match[s] = slot_entry[s].valid && (slot_entry[s].ckey == op_ct1.ckey);
        slot_dead_ok[s] = !slot_entry[s].valid ||
            (view_slot_dead_ct1[s] == entry_dead(slot_entry[s], op_ct1, timeout_ct1));
        slot_flushed_ok[s] = !slot_entry[s].valid || (view_slot_flushed_ct1[s]
            == (slot_entry[s].epoch != op_ct1.epochs[slot_entry[s].ckey.tenant]));
        kept_slot_ok[s] = !expected_ahead_row[w] || (slot_source_cc0[w][slot] != SourceKept)
            || (track_table_write_cc0[w].image[slot] == rows_ct1[w][slot]);
      end
    end
    for (int k = 0; k < StashEntries; k++) begin
      stash_entry[k] = (track_stash_write_cc0.valid
          && (track_stash_write_cc0.index == StashIndexWidth'(k)))
          ? track_stash_write_cc0.value : stash_track_entries_ct1[k];
      expected_stash_valid[k] = stash_entry[k].entry.valid;
      expected_stash_match[k] = stash_entry[k].entry.valid
          && (stash_entry[k].entry.ckey == op_ct1.ckey);
      stash_dead_ok[k] = !stash_entry[k].entry.valid ||
          (view_stash_dead_ct1[k] == entry_dead(stash_entry[k].entry, op_ct1, timeout_ct1));
      stash_flushed_ok[k] = !stash_entry[k].entry.valid || (view_stash_flushed_ct1[k]
          == (stash_entry[k].entry.epoch != op_ct1.epochs[stash_entry[k].entry.ckey.tenant]));
    end
  end

  a_same_row_precomputed :
  assert property (op_valid_ct1 |-> (expected_ahead_row
                   == ({track_table_write_cc0[1].valid, track_table_write_cc0[0].valid}
                       & ahead_same_row_ct1)));

  a_view_rows :
  assert property (op_valid_ct1 |-> view_rows_ct1 == expected_rows);

  a_kept_slots_agree :
  assert property (op_valid_ct1 |-> &kept_slot_ok);

  a_view_slot_match :
  assert property (op_valid_ct1 |-> view_slot_match_ct1 == expected_slot_match);

  a_view_slot_dead :
  assert property (op_valid_ct1 |-> &slot_dead_ok);

  a_view_stash_valid :
  assert property (op_valid_ct1 |-> view_stash_valid_ct1 == expected_stash_valid);

  a_view_stash_match :
  assert property (op_valid_ct1 |-> view_stash_match_ct1 == expected_stash_match);

  a_view_stash_dead :
  assert property (op_valid_ct1 |-> &stash_dead_ok);

  a_view_flushed :
  assert property (op_valid_ct1 |-> &slot_flushed_ok && &stash_flushed_ok);

  a_one_entry_per_key :
  assert property (op_valid_ct1 |-> $onehot0({view_slot_match_ct1, view_stash_match_ct1}));

  // COMMIT SHAPE
  logic [Ways-1:0] written_by_source;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      written_by_source[w] = 1'b0;
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        if (slot_source_ct1[w][slot] != SourceKept) begin
          written_by_source[w] = 1'b1;
        end
      end
    end
  end

  a_write_when_changed :
  assert property (op_valid_ct1 |-> ({write_ct1[1].valid, write_ct1[0].valid} == written_by_source));

  a_write_own_rows :
  assert property (op_valid_ct1 |-> (write_ct1[0].row == op_ct1.row[0])
                   && (write_ct1[1].row == op_ct1.row[1]));

  a_stash_write_source :
  assert property (stash_write_ct1.valid == (stash_source_ct1 != SourceKept));

  a_new_stash_entry_free :
  assert property (charge_inc_ct1 |-> !view_stash_valid_ct1[stash_write_ct1.index]);

  // MOVES
  // A move writes the stash connection only into the rows the op carries,
  // which are the rows of the key the cuckoo engine hashed.
  logic [Ways-1:0] moved_key_ok;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      moved_key_ok[w] = 1'b1;
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        if ((slot_source_ct1[w][slot] == SourceMoved)
            && (write_ct1[w].image[slot].ckey != op_ct1.ckey)) begin
          moved_key_ok[w] = 1'b0;
        end
      end
    end
  end

  function automatic logic [SlotsPerOp-1:0] moved_source(
      pac_ct_source_e [Ways-1:0][SlotsPerRow-1:0] source);
    logic [SlotsPerOp-1:0] moved;
    for (int w = 0; w < Ways; w++) begin
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        moved[w*SlotsPerRow+slot] = source[w][slot] == SourceMoved;
      end
    end
    return moved;
  endfunction

  a_move_places_own_key :
  assert property (op_valid_ct1 |-> &moved_key_ok);

  a_only_moves_move :
  assert property (op_valid_ct1 && (op_ct1.kind != OpMove)
                   |-> (stash_source_ct1 != SourceMoved) && !(|moved_source(
      slot_source_ct1
  )));


  a_move_swap_reports_victim :
  assert property (track_cuckoo_move_valid_cc0 && (track_cuckoo_move_cc0.outcome == MoveSwapped)
                   |-> track_stash_write_cc0.valid
                   && (track_stash_write_cc0.index == track_cuckoo_move_cc0.stash_index)
                   && (track_stash_write_cc0.value.entry.ckey == track_cuckoo_move_cc0.victim_ckey));

  // EVENTS
  a_one_event_unless_scan :
  assert property (op_valid_ct1 && (op_ct1.kind != OpScan) |-> $onehot0(event_valid_ct1));

  a_no_event_without_removal :
  assert property (op_valid_ct1 && ((op_ct1.kind == OpLookup) || (op_ct1.kind == OpDelete)
                   || (op_ct1.kind == OpFlush)) |-> (event_valid_ct1 == '0));

  // COUNTS
  // Each tenant's count changes by the entries of that tenant that the commit
  // adds minus those it takes away, counted over the written rows and stash
  // entry against the view.
  logic                [Tenants-1:0][TallyWidth-1:0] added;
  logic                [Tenants-1:0][TallyWidth-1:0] taken;
  logic                [Tenants-1:0]                 count_ok;
  logic                [Tenants-1:0]                 count_no_wrap;
  pac_ct_stash_entry_t                               stash_old;

  assign stash_old = stash_entry[stash_write_ct1.index];

  always_comb begin
    for (int t = 0; t < Tenants; t++) begin
      added[t] = '0;
      taken[t] = '0;
      for (int w = 0; w < Ways; w++) begin
        for (int slot = 0; slot < SlotsPerRow; slot++) begin
          if (write_ct1[w].valid) begin
            added[t] = added[t] + TallyWidth'(write_ct1[w].image[slot].valid
                && (write_ct1[w].image[slot].ckey.tenant == TenantWidth'(t)));
            taken[t] = taken[t] + TallyWidth'(view_rows_ct1[w][slot].valid
                && (view_rows_ct1[w][slot].ckey.tenant == TenantWidth'(t)));
          end
        end
      end
      if (stash_write_ct1.valid) begin
        added[t] = added[t] + TallyWidth'(stash_write_ct1.value.entry.valid
            && (stash_write_ct1.value.entry.ckey.tenant == TenantWidth'(t)));
        taken[t] = taken[t] + TallyWidth'(stash_old.entry.valid
            && (stash_old.entry.ckey.tenant == TenantWidth'(t)));
      end
      count_ok[t] = (count_next_ct1[t] + CountWidth'(taken[t])) == (count[t] + CountWidth'(added[t]));
      count_no_wrap[t] = (count[t] + CountWidth'(added[t])) >= CountWidth'(taken[t]);
    end
  end

  a_count_follows_entries :
  assert property (op_valid_ct1 |-> &count_ok);

  a_count_never_underflows :
  assert property (op_valid_ct1 |-> &count_no_wrap);

  a_count_rises_below_limit :
  assert property (op_valid_ct1 && (count_next_ct1[op_ct1.ckey.tenant] > count[op_ct1.ckey.tenant])
                   |-> count[op_ct1.ckey.tenant] < limit_ct1);

  // STASH CHARGES RESERVED AT CT1
  // The stash flops lag by the op at CC0, whose change is added to give the
  // charges this op sees. None may pass the cap.
  logic [Tenants-1:0][ChargeWidth:0] charge_seen;
  logic [Tenants-1:0]                charge_ok;

  always_comb begin
    for (int t = 0; t < Tenants; t++) begin
      charge_seen[t] = {1'b0, stash_track_charge[t]}
          + (ChargeWidth + 1)'(charge_inc_cc0 && (charge_inc_tenant_cc0 == TenantWidth'(t)))
          - (ChargeWidth + 1)'(charge_dec_cc0 && (charge_dec_tenant_cc0 == TenantWidth'(t)));
      charge_ok[t] = charge_seen[t] <= (ChargeWidth + 1)'(StashCap);
    end
  end

  a_charge_cap_reserved :
  assert property (op_valid_ct1 |-> &charge_ok);

  a_charge_taken_below_cap :
  assert property (charge_inc_ct1 |-> charge_seen[op_ct1.ckey.tenant] < (ChargeWidth + 1)'(StashCap));

  a_charge_source :
  assert property (charge_inc_cc0 || charge_dec_cc0 |-> track_stash_write_cc0.valid);

  a_stash_source_known :
  assert property (track_stash_write_cc0.valid |-> stash_source_cc0 != SourceKept);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pac_ct_track pac_ct_track_checker u_checker (.*);
