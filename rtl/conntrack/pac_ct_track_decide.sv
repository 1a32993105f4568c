// Decision of the op at CT1 from its view: outcome, commit images, counts and events.
module pac_ct_track_decide
  import pac_ct_pkg::*;
(
    // OP AND ITS VIEW
    input  logic                                                      op_valid_ct1,
    input  pac_ct_op_t                                                op_ct1,
    input  pac_ct_row_t           [        Ways-1:0]                  view_rows_ct1,
    input  logic                  [  SlotsPerOp-1:0]                  view_slot_match_ct1,
    input  logic                  [  SlotsPerOp-1:0]                  view_slot_dead_ct1,
    input  logic                  [  SlotsPerOp-1:0]                  view_slot_flushed_ct1,
    input  logic                  [StashEntries-1:0]                  view_stash_valid_ct1,
    input  logic                  [StashEntries-1:0]                  view_stash_match_ct1,
    input  logic                  [StashEntries-1:0]                  view_stash_dead_ct1,
    input  logic                  [StashEntries-1:0]                  view_stash_flushed_ct1,
    input  logic                  [StashEntries-1:0]                  view_stash_ahead_ct1,
    input  pac_ct_stash_entry_t   [StashEntries-1:0]                  stash_track_entries_ct1,
    input  logic                  [  StateCodes-1:0][            1:0] tcp_invalid_ct1,
    input  pac_ct_state_e         [  StateCodes-1:0][            1:0] tcp_next_ct1,
    input  logic                  [  LimitWidth-1:0]                  limit_ct1,
    // COMMIT OF THE OP AHEAD AND RESERVED COUNTS
    input  pac_ct_stash_entry_t                                       stash_write_value_cc0,
    input  logic                                                      charge_inc_cc0,
    input  logic                  [ TenantWidth-1:0]                  charge_inc_tenant_cc0,
    input  logic                                                      charge_dec_cc0,
    input  logic                  [ TenantWidth-1:0]                  charge_dec_tenant_cc0,
    input  logic                  [     Tenants-1:0][ChargeWidth-1:0] stash_track_charge,
    input  logic                  [     Tenants-1:0][ CountWidth-1:0] count,
    // DECISION
    output pac_ct_row_write_t     [        Ways-1:0]                  write_ct1,
    output pac_ct_source_e        [        Ways-1:0][SlotsPerRow-1:0] slot_source_ct1,
    output pac_ct_stash_write_t                                       stash_write_ct1,
    output pac_ct_source_e                                            stash_source_ct1,
    output logic                                                      charge_inc_ct1,
    output logic                  [ TenantWidth-1:0]                  charge_inc_tenant_ct1,
    output logic                                                      charge_dec_ct1,
    output logic                  [ TenantWidth-1:0]                  charge_dec_tenant_ct1,
    output logic                  [     Tenants-1:0][ CountWidth-1:0] count_next_ct1,
    output logic                                                      result_valid_ct1,
    output pac_ct_result_t                                            result_ct1,
    output logic                                                      mailbox_done_ct1,
    output pac_ct_mailbox_reply_t                                     mailbox_reply_ct1,
    output logic                                                      move_valid_ct1,
    output pac_ct_move_result_t                                       move_ct1,
    output logic                  [ EventsPerOp-1:0]                  event_valid_ct1,
    output pac_ct_event_t         [ EventsPerOp-1:0]                  events_ct1,
    output logic                                                      scan_done_ct1
);

  localparam int StashEventIndex = SlotsPerOp;
  localparam int StashEntryWidth = $bits(pac_ct_stash_entry_t);
  localparam int EntryBits = $bits(pac_ct_entry_t);
  localparam int RemovalWidth = $clog2(EventsPerOp + 1);

  // EVENT WORD
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pac_ct_event_t removal(pac_ct_entry_t entry, pac_ct_cause_e cause);
    pac_ct_event_t word;
    word.src_addr = entry.originator_hi ? entry.ckey.hi_addr : entry.ckey.lo_addr;
    word.dst_addr = entry.originator_hi ? entry.ckey.lo_addr : entry.ckey.hi_addr;
    word.src_port = entry.originator_hi ? entry.ckey.hi_port : entry.ckey.lo_port;
    word.dst_port = entry.originator_hi ? entry.ckey.lo_port : entry.ckey.hi_port;
    word.protocol = entry.ckey.protocol;
    word.tenant   = entry.ckey.tenant;
    word.state    = entry.state;
    word.cause    = cause;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // OP DECODE
  logic                   is_key;
  logic                   is_lookup;
  logic                   is_insert;
  logic                   is_delete;
  logic                   is_flush;
  logic                   is_move;
  logic                   is_scan;
  logic [TenantWidth-1:0] tenant;
  logic                   tcp;
  logic                   op_epoch;

  assign is_key    = op_valid_ct1 && (op_ct1.kind == OpKey);
  assign is_lookup = op_valid_ct1 && (op_ct1.kind == OpLookup);
  assign is_insert = op_valid_ct1 && (op_ct1.kind == OpInsert);
  assign is_delete = op_valid_ct1 && (op_ct1.kind == OpDelete);
  assign is_flush  = op_valid_ct1 && (op_ct1.kind == OpFlush);
  assign is_move   = op_valid_ct1 && (op_ct1.kind == OpMove);
  assign is_scan   = op_valid_ct1 && (op_ct1.kind == OpScan);
  assign tenant    = op_ct1.ckey.tenant;
  assign tcp       = op_ct1.ckey.protocol == ProtocolTcp;
  assign op_epoch  = op_ct1.epochs[tenant];

  // SLOTS
  pac_ct_entry_t [SlotsPerOp-1:0] slot_entry;
  logic          [SlotsPerOp-1:0] slot_valid;

  always_comb begin
    for (int s = 0; s < SlotsPerOp; s++) begin
      slot_entry[s] = view_rows_ct1[s/SlotsPerRow][s%SlotsPerRow];
      slot_valid[s] = slot_entry[s].valid;
    end
  end

  // MATCH
  logic match_in_row;
  logic match_in_stash;
  logic match_any;
  logic match_dead;
  logic live;

  assign match_in_row = |view_slot_match_ct1;
  assign match_in_stash = |view_stash_match_ct1;
  assign match_any = match_in_row || match_in_stash;
  assign match_dead     = |(view_slot_match_ct1 & view_slot_dead_ct1)
      || |(view_stash_match_ct1 & view_stash_dead_ct1);
  assign live = match_any && !match_dead;

  // STASH FOCUS
  // Moves and scans work on the stash entry they carry, other ops on the one
  // that matches. The op ahead may have written it since the stash flops.
  logic                                      own_index;
  logic                [   StashEntries-1:0] focus;
  logic                [StashIndexWidth-1:0] focus_index;
  logic                [StashEntryWidth-1:0] focus_stored;
  pac_ct_stash_entry_t                       focus_value;
  logic                                      focus_valid;
  logic                                      focus_match;
  logic                                      focus_dead;
  logic                                      focus_flushed;

  assign own_index = (op_ct1.kind == OpMove) || (op_ct1.kind == OpScan);

  always_comb begin
    focus_index  = own_index ? op_ct1.stash_index : '0;
    focus_stored = '0;
    for (int k = 0; k < StashEntries; k++) begin
      focus[k] = own_index ? (op_ct1.stash_index == StashIndexWidth'(k)) : view_stash_match_ct1[k];
      if (!own_index && view_stash_match_ct1[k]) begin
        focus_index = focus_index | StashIndexWidth'(k);
      end
      if (focus[k]) begin
        focus_stored = focus_stored | stash_track_entries_ct1[k];
      end
    end
  end

  assign focus_value   = |(focus & view_stash_ahead_ct1) ? stash_write_value_cc0 : focus_stored;
  assign focus_valid   = |(focus & view_stash_valid_ct1);
  assign focus_match   = |(focus & view_stash_match_ct1);
  assign focus_dead    = |(focus & view_stash_dead_ct1);
  assign focus_flushed = |(focus & view_stash_flushed_ct1);

  // MATCHED ENTRY
  logic          [EntryBits-1:0] matched_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  pac_ct_entry_t                 matched;  // key and epoch are the op's own
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          reply;

  always_comb begin
    matched_slot = '0;
    for (int s = 0; s < SlotsPerOp; s++) begin
      if (view_slot_match_ct1[s]) begin
        matched_slot = matched_slot | slot_entry[s];
      end
    end
  end

  assign matched = match_in_row ? matched_slot : focus_value.entry;
  assign reply   = op_ct1.from_hi ^ matched.originator_hi;

  // FREE PLACES
  // Slots are ordered way 0 first, so the lowest free bit is the placement
  // order's choice.
  logic [     SlotsPerOp-1:0] slot_free;
  logic [     SlotsPerOp-1:0] first_free_slot;
  logic                       any_free_slot;
  logic [   StashEntries-1:0] stash_free;
  logic [   StashEntries-1:0] first_free_stash_onehot;
  logic [StashIndexWidth-1:0] first_free_stash;

  assign slot_free               = ~slot_valid;
  assign first_free_slot         = slot_free & (~slot_free + 1'b1);
  assign any_free_slot           = |slot_free;
  assign stash_free              = ~view_stash_valid_ct1;
  assign first_free_stash_onehot = stash_free & (~stash_free + 1'b1);

  always_comb begin
    first_free_stash = '0;
    for (int k = 0; k < StashEntries; k++) begin
      if (first_free_stash_onehot[k]) begin
        first_free_stash = first_free_stash | StashIndexWidth'(k);
      end
    end
  end

  // VICTIM OF A MOVE
  logic          [   SlotWidth:0] victim_at;
  logic          [SlotsPerOp-1:0] victim_onehot;
  pac_ct_entry_t                  victim;
  logic                           victim_dead;

  assign victim_at   = {op_ct1.victim_way, op_ct1.victim_slot};
  assign victim      = slot_entry[victim_at];
  assign victim_dead = view_slot_dead_ct1[victim_at];

  always_comb begin
    for (int s = 0; s < SlotsPerOp; s++) begin
      victim_onehot[s] = victim_at == (SlotWidth + 1)'(s);
    end
  end

  // LIMIT AND STASH CAP
  // The count already holds the op ahead. The stash charges lag it by one op,
  // so its charge change is added here.
  logic [ChargeWidth:0] charge_now;
  logic                 below_limit;
  logic                 below_cap;

  assign below_limit = count[tenant] < limit_ct1;
  assign charge_now  = {1'b0, stash_track_charge[tenant]}
      + (ChargeWidth + 1)'(charge_inc_cc0 && (charge_inc_tenant_cc0 == tenant))
      - (ChargeWidth + 1)'(charge_dec_cc0 && (charge_dec_tenant_cc0 == tenant));
  assign below_cap = charge_now < (ChargeWidth + 1)'(StashCap);

  // TCP STEP
  pac_ct_state_e step_state;
  logic          step_invalid;
  logic          may_open;
  pac_ct_state_e open_state;

  assign step_state   = tcp_next_ct1[matched.state][reply];
  assign step_invalid = tcp_invalid_ct1[matched.state][reply];
  assign may_open     = !tcp || (op_ct1.tcp_class == ClassSyn);
  assign open_state   = tcp ? StateSynSent : StateUnreplied;

  // CREATE OUTCOME
  logic           create_new_slot;
  logic           create_new_stash;
  logic           create_done;
  pac_ct_status_e create_status;

  assign create_new_slot  = !match_any && below_limit && any_free_slot;
  assign create_new_stash = !match_any && below_limit && !any_free_slot && below_cap;
  assign create_done      = match_any || create_new_slot || create_new_stash;

  always_comb begin
    if (create_done) begin
      create_status = StatusNew;
    end else if (!below_limit) begin
      create_status = StatusLimit;
    end else begin
      create_status = StatusFull;
    end
  end

  // KEY AND MAILBOX DECISION
  pac_ct_status_e status;
  pac_ct_state_e  out_state;
  logic           out_reply;
  pac_ct_state_e  fresh_state;
  logic           fresh_originator;
  logic           update;  // fresh entry over the live match
  logic           create;
  logic           remove;  // mailbox DELETE of the match

  always_comb begin
    status           = StatusMiss;
    out_state        = StateNone;
    out_reply        = 1'b0;
    fresh_state      = step_state;
    fresh_originator = matched.originator_hi;
    update           = 1'b0;
    create           = 1'b0;
    remove           = 1'b0;
    if (is_key) begin
      if (live) begin
        status = step_invalid ? StatusInvalid : StatusHit;
        out_state = step_invalid ? matched.state : step_state;
        out_reply = reply;
        update = !step_invalid && ((step_state != matched.state) || (matched.stamp != op_ct1.tick));
      end else if (op_ct1.create && may_open) begin
        create           = 1'b1;
        fresh_state      = open_state;
        fresh_originator = op_ct1.from_hi;
        status           = create_status;
        out_state        = create_done ? open_state : StateNone;
      end else if (op_ct1.create) begin
        status = StatusInvalid;
      end
    end
    if (is_lookup && live) begin
      status    = StatusHit;
      out_state = matched.state;
      out_reply = reply;
    end
    if (is_insert) begin
      fresh_state = op_ct1.insert_state;
      if (live) begin
        status    = StatusHit;
        out_state = op_ct1.insert_state;
        out_reply = reply;
        update    = (op_ct1.insert_state != matched.state) || (matched.stamp != op_ct1.tick);
      end else begin
        create           = 1'b1;
        fresh_originator = op_ct1.from_hi;
        status           = create_status;
        out_state        = create_done ? op_ct1.insert_state : StateNone;
      end
    end
    if (is_delete) begin
      remove = match_any;
      if (live) begin
        status    = StatusHit;
        out_state = matched.state;
        out_reply = reply;
      end
    end
    if (is_flush) begin
      status = StatusHit;
    end
  end

  pac_ct_entry_t fresh;
  logic          fresh_at_match;
  logic          replace;

  assign fresh_at_match = update || (create && match_any);
  assign replace        = create && match_any;

  always_comb begin
    fresh               = '0;
    fresh.valid         = 1'b1;
    fresh.epoch         = op_epoch;
    fresh.originator_hi = fresh_originator;
    fresh.state         = fresh_state;
    fresh.stamp         = op_ct1.tick;
    fresh.ckey          = op_ct1.ckey;
  end

  // MOVE DECISION
  logic         move_e_dead;
  logic         move_e_live;
  logic         move_to_free;
  logic         move_over_dead;
  logic         move_swap;
  pac_ct_move_e move_outcome;

  assign move_e_dead    = is_move && focus_match && focus_dead;
  assign move_e_live    = is_move && focus_match && !focus_dead;
  assign move_to_free   = move_e_live && any_free_slot;
  assign move_over_dead = move_e_live && !any_free_slot && victim_dead;
  assign move_swap      = move_e_live && !any_free_slot && !victim_dead;

  always_comb begin
    if (move_swap) begin
      move_outcome = MoveSwapped;
    end else if (focus_match) begin
      move_outcome = MovePlaced;
    end else begin
      move_outcome = MoveStale;
    end
  end

  // SLOT ACTIONS
  // A gone entry leaves its tenant's count. Events sit at the index of the
  // place they came from, the stash entry at index 8.
  pac_ct_source_e [SlotsPerOp-1:0] slot_source;
  logic           [SlotsPerOp-1:0] slot_gone;
  logic           [SlotsPerOp-1:0] slot_event;
  pac_ct_cause_e  [SlotsPerOp-1:0] slot_cause;

  always_comb begin
    for (int s = 0; s < SlotsPerOp; s++) begin
      slot_source[s] = SourceKept;
      slot_gone[s]   = 1'b0;
      slot_event[s]  = 1'b0;
      slot_cause[s]  = view_slot_flushed_ct1[s] ? CauseFlushed : CauseAged;
      if ((fresh_at_match && view_slot_match_ct1[s])
          || (create && create_new_slot && first_free_slot[s])) begin
        slot_source[s] = SourceFresh;
      end
      if (replace && view_slot_match_ct1[s]) begin
        slot_event[s] = 1'b1;
        slot_cause[s] = CauseReplaced;
      end
      if (remove && view_slot_match_ct1[s]) begin
        slot_source[s] = SourceEmpty;
        slot_gone[s]   = 1'b1;
      end
      if ((move_to_free && first_free_slot[s]) || ((move_over_dead || move_swap) && victim_onehot[s])) begin
        slot_source[s] = SourceMoved;
      end
      if (move_over_dead && victim_onehot[s]) begin
        slot_gone[s]  = 1'b1;
        slot_event[s] = 1'b1;
      end
      if (is_scan && slot_valid[s] && view_slot_dead_ct1[s]) begin
        slot_source[s] = SourceEmpty;
        slot_gone[s]   = 1'b1;
        slot_event[s]  = 1'b1;
      end
    end
  end

  // STASH ACTION
  pac_ct_source_e                       stash_source;
  logic           [StashIndexWidth-1:0] stash_index;
  logic           [    TenantWidth-1:0] stash_charge;
  logic                                 stash_gone;
  logic                                 stash_event;
  pac_ct_cause_e                        stash_cause;

  always_comb begin
    stash_source = SourceKept;
    stash_index  = focus_index;
    stash_charge = focus_value.charge;
    stash_gone   = 1'b0;
    stash_event  = 1'b0;
    stash_cause  = focus_flushed ? CauseFlushed : CauseAged;
    if (fresh_at_match && match_in_stash) begin
      stash_source = SourceFresh;
    end
    if (replace && match_in_stash) begin
      stash_event = 1'b1;
      stash_cause = CauseReplaced;
    end
    if (create && create_new_stash) begin
      stash_source = SourceFresh;
      stash_index  = first_free_stash;
      stash_charge = tenant;
    end
    if (remove && match_in_stash) begin
      stash_source = SourceEmpty;
      stash_gone   = 1'b1;
    end
    if (move_e_dead || move_to_free || move_over_dead) begin
      stash_source = SourceEmpty;
    end
    if (move_e_dead) begin
      stash_gone  = 1'b1;
      stash_event = 1'b1;
    end
    if (move_swap) begin
      stash_source = SourceMoved;
    end
    if (is_scan && focus_valid && focus_dead) begin
      stash_source = SourceEmpty;
      stash_gone   = 1'b1;
      stash_event  = 1'b1;
    end
  end

  // ROW WRITES
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      write_ct1[w].valid = 1'b0;
      write_ct1[w].row   = op_ct1.row[w];
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        int s;
        s = w * SlotsPerRow + slot;
        write_ct1[w].image[slot] = slot_entry[s];
        case (slot_source[s])
          SourceFresh: write_ct1[w].image[slot] = fresh;
          SourceMoved: write_ct1[w].image[slot] = focus_value.entry;
          SourceEmpty: write_ct1[w].image[slot].valid = 1'b0;
          default: ;
        endcase
        if (slot_source[s] != SourceKept) begin
          write_ct1[w].valid = 1'b1;
        end
        slot_source_ct1[w][slot] = slot_source[s];
      end
    end
  end

  // STASH WRITE
  always_comb begin
    stash_write_ct1.valid        = stash_source != SourceKept;
    stash_write_ct1.index        = stash_index;
    stash_write_ct1.value.charge = stash_charge;
    stash_write_ct1.value.entry  = focus_value.entry;
    case (stash_source)
      SourceFresh: stash_write_ct1.value.entry = fresh;
      SourceMoved: stash_write_ct1.value.entry = victim;
      SourceEmpty: stash_write_ct1.value.entry.valid = 1'b0;
      default: ;
    endcase
  end

  assign stash_source_ct1      = stash_source;
  assign charge_inc_ct1        = create && create_new_stash;
  assign charge_inc_tenant_ct1 = tenant;
  assign charge_dec_ct1        = stash_source == SourceEmpty;
  assign charge_dec_tenant_ct1 = focus_value.charge;

  // COUNTS
  logic count_inc;

  assign count_inc = create && (create_new_slot || create_new_stash);

  always_comb begin
    for (int t = 0; t < Tenants; t++) begin
      logic [RemovalWidth-1:0] removed;
      removed = RemovalWidth'(stash_gone && (focus_value.entry.ckey.tenant == TenantWidth'(t)));
      for (int s = 0; s < SlotsPerOp; s++) begin
        removed = removed + RemovalWidth'(slot_gone[s] && (slot_entry[s].ckey.tenant == TenantWidth'(t)));
      end
      count_next_ct1[t] = count[t] + CountWidth'(count_inc && (tenant == TenantWidth'(t)))
          - CountWidth'(removed);
    end
  end

  // EVENTS
  always_comb begin
    for (int s = 0; s < SlotsPerOp; s++) begin
      event_valid_ct1[s] = slot_event[s];
      events_ct1[s]      = removal(slot_entry[s], slot_cause[s]);
    end
    event_valid_ct1[StashEventIndex] = stash_event;
    events_ct1[StashEventIndex]      = removal(focus_value.entry, stash_cause);
  end

  // REPLIES
  always_comb begin
    result_valid_ct1         = is_key;
    result_ct1.tag           = op_ct1.tag;
    result_ct1.tenant        = tenant;
    result_ct1.status        = status;
    result_ct1.reply         = out_reply;
    result_ct1.state         = out_state;
    mailbox_done_ct1         = is_lookup || is_insert || is_delete || is_flush;
    mailbox_reply_ct1.status = status;
    mailbox_reply_ct1.reply  = out_reply;
    mailbox_reply_ct1.state  = out_state;
    move_valid_ct1           = is_move;
    move_ct1.outcome         = move_outcome;
    move_ct1.stash_index     = op_ct1.stash_index;
    move_ct1.victim_ckey     = victim.ckey;
    move_ct1.victim_way      = op_ct1.victim_way;
    scan_done_ct1            = is_scan;
  end

endmodule
