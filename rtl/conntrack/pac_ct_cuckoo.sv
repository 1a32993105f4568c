// Cuckoo engine: walks that move stash connections into the table, one MOVE at a time.
module pac_ct_cuckoo
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                [        Ways-1:0][HashKeyWidth-1:0] regs_hash_key,
    input  logic                [MaxWalkWidth-1:0]                   regs_max_walk,
    input  logic                [StashEntries-1:0]                   stash_cuckoo_occupied,
    input  logic                [StashEntries-1:0][ TenantWidth-1:0] stash_cuckoo_charge,
    input  pac_ct_ckey_t        [StashEntries-1:0]                   stash_cuckoo_ckey,
    output logic                                                     cuckoo_sched_move_valid,
    output pac_ct_op_t                                               cuckoo_sched_move_op,
    input  logic                                                     sched_cuckoo_move_ready,
    input  logic                                                     track_cuckoo_move_valid_cc0,
    input  pac_ct_move_result_t                                      track_cuckoo_move_cc0,
    output logic                                                     cuckoo_regs_move_done,
    output logic                                                     cuckoo_regs_walk_limit
);

  localparam int WalkCountWidth = MaxWalkWidth + 1;

  typedef enum logic [2:0] {
    WalkPick    = 3'd0,  // next tenant by round robin
    WalkSelect  = 3'd1,  // lowest entry of that tenant
    WalkRestart = 3'd2,  // entry of a stale move, reread
    WalkHash    = 3'd3,  // launch both hashes
    WalkRows    = 3'd4,  // wait for the rows, offered as they come
    WalkOffer   = 3'd5,  // MOVE still offered to the scheduler
    WalkWait    = 3'd6   // MOVE in the pipeline
  } walk_state_e;

  function automatic logic [StashIndexWidth-1:0] onehot_entry(
      input logic [StashEntries-1:0] onehot);
    logic [StashIndexWidth-1:0] index;
    index = '0;
    for (int e = 0; e < StashEntries; e++) begin
      if (onehot[e]) begin
        index = index | StashIndexWidth'(e);
      end
    end
    return index;
  endfunction

  function automatic logic [TenantWidth-1:0] onehot_tenant(input logic [Tenants-1:0] onehot);
    logic [TenantWidth-1:0] index;
    index = '0;
    for (int t = 0; t < Tenants; t++) begin
      if (onehot[t]) begin
        index = index | TenantWidth'(t);
      end
    end
    return index;
  endfunction

  // STATE
  walk_state_e state_q;
  logic [TenantWidth-1:0] tenant_q;
  logic [StashIndexWidth-1:0] entry_q;
  pac_ct_ckey_t walk_ckey_q;
  logic [Ways-1:0][RowFieldWidth-1:0] rows_q;
  logic victim_way_q;
  logic [SlotWidth-1:0] victim_slot_q;
  logic first_way_q;  // victim way of the next walk's first move
  logic [WalkCountWidth-1:0] walk_moves_q;  // swaps so far in this walk

  // TENANT PICK
  logic [Tenants-1:0] tenant_present;
  logic [Tenants-1:0] tenant_grant;
  logic tenant_grant_valid;
  logic pick;

  always_comb begin
    tenant_present = '0;
    for (int e = 0; e < StashEntries; e++) begin
      if (stash_cuckoo_occupied[e]) begin
        tenant_present[stash_cuckoo_charge[e]] = 1'b1;
      end
    end
  end

  assign pick = state_q == WalkPick && tenant_grant_valid;

  pac_rr_arbiter #(
      .N(Tenants)
  ) u_tenant_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (tenant_present),
      .advance    (pick),
      .grant      (tenant_grant),
      .grant_valid(tenant_grant_valid)
  );

  // ENTRY SELECT
  logic         [StashEntries-1:0] entry_match;
  logic         [StashEntries-1:0] entry_lowest;
  logic                            entry_found;
  pac_ct_ckey_t                    entry_ckey;

  always_comb begin
    for (int e = 0; e < StashEntries; e++) begin
      entry_match[e] = stash_cuckoo_occupied[e] && stash_cuckoo_charge[e] == tenant_q;
    end
  end

  assign entry_lowest = entry_match & (~entry_match + StashEntries'(1));
  assign entry_found  = |entry_match;

  always_comb begin
    entry_ckey = '0;
    for (int e = 0; e < StashEntries; e++) begin
      entry_ckey = pac_ct_ckey_t
          '(entry_ckey | ({$bits(pac_ct_ckey_t) {entry_lowest[e]}} & stash_cuckoo_ckey[e]));
    end
  end

  // RESTART
  logic restart_found;

  assign restart_found = stash_cuckoo_occupied[entry_q];

  // HASHES
  // A victim's hash is launched in the cycle its outcome arrives, straight from
  // the outcome port, and the rows are offered in the cycle they come out.
  logic                                       follow_victim;
  logic                                       hash_launch;
  pac_ct_ckey_t                               hash_ckey;
  logic                                       rows_ready;
  logic         [Ways-1:0]                    hash_out_valid;
  logic         [Ways-1:0][    HashWidth-1:0] hash_out;
  logic         [Ways-1:0][RowFieldWidth-1:0] hash_rows;

  assign hash_launch = state_q == WalkHash || follow_victim;
  assign hash_ckey   = follow_victim ? track_cuckoo_move_cc0.victim_ckey : walk_ckey_q;
  assign rows_ready  = state_q == WalkRows && (&hash_out_valid);

  for (genvar w = 0; w < Ways; w++) begin : g_hash
    pac_ct_hash u_hash (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (hash_launch),
        .in_ckey  (hash_ckey),
        .in_secret(regs_hash_key[w]),
        .out_valid(hash_out_valid[w]),
        .out_hash (hash_out[w])
    );

    assign hash_rows[w] = RowFieldWidth'(hash_out[w] & HashWidth'(ROWS_PER_WAY - 1));
  end

  // OUTCOME
  logic outcome;
  logic outcome_stale;
  logic outcome_swapped;
  logic walk_at_limit;

  assign outcome         = track_cuckoo_move_valid_cc0;
  assign outcome_stale   = outcome && track_cuckoo_move_cc0.outcome == MoveStale;
  assign outcome_swapped = outcome && track_cuckoo_move_cc0.outcome == MoveSwapped;
  assign walk_at_limit   = walk_moves_q + 1'b1 >= WalkCountWidth'(regs_max_walk);

  // WALK CONTROL
  walk_state_e state_next;
  logic        start_walk;

  always_comb begin
    state_next    = state_q;
    start_walk    = 1'b0;
    follow_victim = 1'b0;
    case (state_q)
      WalkPick: begin
        if (tenant_grant_valid) begin
          state_next = WalkSelect;
        end
      end
      WalkSelect: begin
        start_walk = entry_found;
        state_next = entry_found ? WalkHash : WalkPick;
      end
      WalkRestart: begin
        start_walk = restart_found;
        state_next = restart_found ? WalkHash : WalkPick;
      end
      WalkHash: begin
        state_next = WalkRows;
      end
      WalkRows: begin
        if (rows_ready) begin
          state_next = sched_cuckoo_move_ready ? WalkWait : WalkOffer;
        end
      end
      WalkOffer: begin
        if (sched_cuckoo_move_ready) begin
          state_next = WalkWait;
        end
      end
      WalkWait: begin
        if (outcome_stale) begin
          state_next = WalkRestart;
        end else if (outcome_swapped && !walk_at_limit) begin
          follow_victim = 1'b1;
          state_next    = WalkRows;
        end else if (outcome) begin
          state_next = WalkPick;
        end
      end
      default: begin
        state_next = WalkPick;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WalkPick;
    end else begin
      state_q <= state_next;
    end
  end

  // WALK REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenant_q <= '0;
    end else if (pick) begin
      tenant_q <= onehot_tenant(tenant_grant);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (state_q == WalkSelect && entry_found) begin
      entry_q <= onehot_entry(entry_lowest);
    end else if (follow_victim) begin
      entry_q <= track_cuckoo_move_cc0.stash_index;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WalkSelect && entry_found) begin
      walk_ckey_q <= entry_ckey;
    end else if (state_q == WalkRestart && restart_found) begin
      walk_ckey_q <= stash_cuckoo_ckey[entry_q];
    end else if (follow_victim) begin
      walk_ckey_q <= track_cuckoo_move_cc0.victim_ckey;
    end
  end

  always_ff @(posedge clk) begin
    if (rows_ready) begin
      rows_q <= hash_rows;
    end
  end

  // The ways alternate along a walk, so a victim is next offered the way it did
  // not leave. The first move of each walk starts on the other way than the last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_way_q <= 1'b0;
      first_way_q  <= 1'b0;
      walk_moves_q <= '0;
    end else if (start_walk) begin
      victim_way_q <= first_way_q;
      first_way_q  <= !first_way_q;
      walk_moves_q <= '0;
    end else if (follow_victim) begin
      victim_way_q <= !track_cuckoo_move_cc0.victim_way;
      walk_moves_q <= walk_moves_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_slot_q <= '0;
    end else if (cuckoo_sched_move_valid && sched_cuckoo_move_ready) begin
      victim_slot_q <= victim_slot_q + 1'b1;
    end
  end

  // MOVE OP
  always_comb begin
    cuckoo_sched_move_op             = '0;
    cuckoo_sched_move_op.kind        = OpMove;
    cuckoo_sched_move_op.ckey        = walk_ckey_q;
    cuckoo_sched_move_op.row         = state_q == WalkOffer ? rows_q : hash_rows;
    cuckoo_sched_move_op.stash_index = entry_q;
    cuckoo_sched_move_op.victim_way  = victim_way_q;
    cuckoo_sched_move_op.victim_slot = victim_slot_q;
  end

  assign cuckoo_sched_move_valid = state_q == WalkOffer || rows_ready;

  // COUNTER PULSES
  assign cuckoo_regs_move_done   = outcome && !outcome_stale;
  assign cuckoo_regs_walk_limit  = outcome_swapped && walk_at_limit;

endmodule
