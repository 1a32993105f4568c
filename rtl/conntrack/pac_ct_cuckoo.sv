// Cuckoo engine: one walk per stash entry, picked move by move over the charged tenants.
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
  localparam int Prepared = 2;  // MOVEs picked and not yet issued, a power of two
  localparam int PreparedWidth = $clog2(Prepared + 1);
  localparam int PreparedIndexWidth = $clog2(Prepared);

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

  // STASH COPY
  // The pick works from registered copies of the occupancy and the charges.
  // An entry that emptied since is caught by the live occupancy at the pick.
  logic [StashEntries-1:0]                  occupied_q;
  logic [StashEntries-1:0][TenantWidth-1:0] charge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
      charge_q   <= '0;
    end else begin
      occupied_q <= stash_cuckoo_occupied;
      charge_q   <= stash_cuckoo_charge;
    end
  end

  // WALK STATE PER ENTRY
  logic [ StashEntries-1:0]                     busy_q;  // MOVE picked, outcome not yet back
  logic [ StashEntries-1:0]                     follow_q;  // next MOVE continues the walk
  logic [ StashEntries-1:0]                     stuck_q;  // last walk ended at MAX_WALK
  logic [ StashEntries-1:0]                     way_q;  // victim way of the next MOVE
  logic [ StashEntries-1:0][WalkCountWidth-1:0] moves_q;  // swaps so far in the walk
  logic                                         first_way_q;  // first victim way of a repeated walk

  // PICK CONTROL
  logic                                         move_start;  // an entry picked and its MOVE begun
  logic [PreparedWidth-1:0]                     prepared_q;

  // CANDIDATES
  // Entries whose last walk ended at MAX_WALK are picked only while no other
  // entry is occupied and no MOVE is prepared, so a tenant whose connections
  // cannot be placed takes no moves from the others and delays a new walk by
  // one MOVE at most.
  logic [ StashEntries-1:0]                     fresh;
  logic [ StashEntries-1:0]                     candidate;

  assign fresh = occupied_q & ~stuck_q;
  assign candidate = (|fresh ? fresh : occupied_q & {StashEntries{prepared_q == '0}}) & ~busy_q;

  // TENANT PICK
  logic [Tenants-1:0][StashEntries-1:0] charged_to;
  logic [Tenants-1:0]                   tenant_request;
  logic [Tenants-1:0]                   tenant_grant;
  logic                                 tenant_grant_valid;

  always_comb begin
    for (int t = 0; t < Tenants; t++) begin
      for (int e = 0; e < StashEntries; e++) begin
        charged_to[t][e] = charge_q[e] == TenantWidth'(t);
      end
      tenant_request[t] = |(candidate & charged_to[t]);
    end
  end

  pac_rr_arbiter #(
      .N(Tenants)
  ) u_tenant_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (tenant_request),
      .advance    (move_start),
      .grant      (tenant_grant),
      .grant_valid(tenant_grant_valid)
  );

  // ENTRY PICK
  logic [StashEntries-1:0] entry_request;
  logic [StashEntries-1:0] pick_entry;
  logic                    pick_valid;
  logic                    pick_occupied;

  always_comb begin
    for (int e = 0; e < StashEntries; e++) begin
      entry_request[e] = 1'b0;
      for (int t = 0; t < Tenants; t++) begin
        entry_request[e] = entry_request[e] | (tenant_grant[t] & charged_to[t][e]);
      end
      entry_request[e] = entry_request[e] & candidate[e];
    end
  end

  pac_rr_arbiter #(
      .N(StashEntries)
  ) u_entry_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_request),
      .advance    (move_start),
      .grant      (pick_entry),
      .grant_valid(pick_valid)
  );

  assign pick_occupied = |(pick_entry & stash_cuckoo_occupied);
  assign move_start = tenant_grant_valid && pick_valid && pick_occupied &&
      prepared_q != PreparedWidth'(Prepared);

  // PICKED ENTRY
  // A new walk evicts from way 0 first. Creates fill way 0 first, so the
  // victim goes on to its way-1 row, the emptier one. Repeated walks of an
  // entry whose walk ended at MAX_WALK start on alternate ways.
  logic                               pick_follow;
  logic                               pick_stuck;
  logic                               pick_way;
  logic         [StashIndexWidth-1:0] pick_index;
  pac_ct_ckey_t                       pick_ckey;

  assign pick_follow = |(pick_entry & follow_q);
  assign pick_stuck  = |(pick_entry & stuck_q);
  assign pick_way    = pick_follow ? |(pick_entry & way_q) : pick_stuck && first_way_q;
  assign pick_index  = onehot_entry(pick_entry);

  always_comb begin
    pick_ckey = '0;
    for (int e = 0; e < StashEntries; e++) begin
      pick_ckey = pac_ct_ckey_t
          '(pick_ckey | ({$bits(pac_ct_ckey_t) {pick_entry[e]}} & stash_cuckoo_ckey[e]));
    end
  end

  // PREPARED MOVES
  // A MOVE takes a queue place at its pick, its hash one cycle later and its
  // rows two cycles after that. Places are filled and offered in pick order.
  pac_ct_ckey_t [          Prepared-1:0]                                         queue_ckey_q;
  logic         [          Prepared-1:0][StashIndexWidth-1:0]                    queue_entry_q;
  logic         [          Prepared-1:0]                                         queue_way_q;
  logic         [          Prepared-1:0][           Ways-1:0][RowFieldWidth-1:0] queue_rows_q;
  logic         [          Prepared-1:0]                                         queue_hashed_q;
  logic         [PreparedIndexWidth-1:0]                                         queue_write_q;
  logic         [PreparedIndexWidth-1:0]                                         queue_fill_q;
  logic         [PreparedIndexWidth-1:0]                                         queue_read_q;
  logic                                                                          move_issue;

  always_ff @(posedge clk) begin
    if (move_start) begin
      queue_ckey_q[queue_write_q]  <= pick_ckey;
      queue_entry_q[queue_write_q] <= pick_index;
      queue_way_q[queue_write_q]   <= pick_way;
    end
  end

  // HASHES
  logic                                                     launch_q;
  logic         [PreparedIndexWidth-1:0]                    launch_index_q;
  logic         [              Ways-1:0]                    hash_out_valid;
  logic         [              Ways-1:0][    HashWidth-1:0] hash_out;
  logic         [              Ways-1:0][RowFieldWidth-1:0] hash_rows;
  logic                                                     hash_launch;
  pac_ct_ckey_t                                             hash_ckey;
  logic                                                     rows_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q       <= 1'b0;
      launch_index_q <= '0;
    end else begin
      launch_q       <= move_start;
      launch_index_q <= queue_write_q;
    end
  end

  assign hash_launch = launch_q;
  assign hash_ckey   = queue_ckey_q[launch_index_q];
  assign rows_ready  = &hash_out_valid;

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

  always_ff @(posedge clk) begin
    if (rows_ready) begin
      queue_rows_q[queue_fill_q] <= hash_rows;
    end
  end

  // OFFER
  // The head is offered in the cycle its rows come out, then from the queue.
  logic head_filling;

  assign head_filling = rows_ready && queue_fill_q == queue_read_q;
  assign cuckoo_sched_move_valid = queue_hashed_q[queue_read_q] || head_filling;
  assign move_issue = cuckoo_sched_move_valid && sched_cuckoo_move_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q  <= '0;
      queue_fill_q   <= '0;
      queue_read_q   <= '0;
      queue_hashed_q <= '0;
      prepared_q     <= '0;
    end else begin
      if (move_start) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (rows_ready) begin
        queue_fill_q <= queue_fill_q + 1'b1;
        queue_hashed_q[queue_fill_q] <= 1'b1;
      end
      if (move_issue) begin
        queue_read_q <= queue_read_q + 1'b1;
        queue_hashed_q[queue_read_q] <= 1'b0;
      end
      prepared_q <= prepared_q + PreparedWidth'(move_start) - PreparedWidth'(move_issue);
    end
  end

  // MOVE OP
  logic [SlotWidth-1:0] victim_slot_q;  // advances with every issued MOVE

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_slot_q <= '0;
    end else if (cuckoo_sched_move_valid && sched_cuckoo_move_ready) begin
      victim_slot_q <= victim_slot_q + 1'b1;
    end
  end

  always_comb begin
    cuckoo_sched_move_op             = '0;
    cuckoo_sched_move_op.kind        = OpMove;
    cuckoo_sched_move_op.ckey        = queue_ckey_q[queue_read_q];
    cuckoo_sched_move_op.row         = head_filling ? hash_rows : queue_rows_q[queue_read_q];
    cuckoo_sched_move_op.stash_index = queue_entry_q[queue_read_q];
    cuckoo_sched_move_op.victim_way  = queue_way_q[queue_read_q];
    cuckoo_sched_move_op.victim_slot = victim_slot_q;
  end

  // OUTCOME
  logic                       outcome;
  logic                       outcome_stale;
  logic                       outcome_placed;
  logic                       outcome_swapped;
  logic [StashIndexWidth-1:0] outcome_entry;
  logic [ WalkCountWidth-1:0] outcome_moves;
  logic                       walk_at_limit;
  logic [   StashEntries-1:0] entry_at_limit;

  assign outcome         = track_cuckoo_move_valid_cc0;
  assign outcome_stale   = outcome && track_cuckoo_move_cc0.outcome == MoveStale;
  assign outcome_placed  = outcome && track_cuckoo_move_cc0.outcome == MovePlaced;
  assign outcome_swapped = outcome && track_cuckoo_move_cc0.outcome == MoveSwapped;
  assign outcome_entry   = track_cuckoo_move_cc0.stash_index;
  assign outcome_moves   = moves_q[outcome_entry];
  assign walk_at_limit   = entry_at_limit[outcome_entry];

  // Each entry compares its own count, so that the outcome port only selects.
  always_comb begin
    for (int e = 0; e < StashEntries; e++) begin
      entry_at_limit[e] = moves_q[e] + 1'b1 >= WalkCountWidth'(regs_max_walk);
    end
  end

  // WALK UPDATES
  // An entry seen empty ends its walk and loses its MAX_WALK mark, since a
  // connection placed there later is a new one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= '0;
      follow_q    <= '0;
      stuck_q     <= '0;
      way_q       <= '0;
      moves_q     <= '0;
      first_way_q <= 1'b0;
    end else begin
      if (move_start && !pick_follow && pick_stuck) begin
        first_way_q <= !first_way_q;
      end
      for (int e = 0; e < StashEntries; e++) begin
        if (move_start && pick_entry[e]) begin
          busy_q[e] <= 1'b1;
          if (!follow_q[e]) begin
            moves_q[e] <= '0;
          end
        end
        if (outcome && outcome_entry == StashIndexWidth'(e)) begin
          busy_q[e] <= 1'b0;
          if (outcome_swapped && !walk_at_limit) begin
            follow_q[e] <= 1'b1;
            way_q[e]    <= !track_cuckoo_move_cc0.victim_way;
            moves_q[e]  <= outcome_moves + 1'b1;
          end else begin
            follow_q[e] <= 1'b0;
          end
          if (outcome_swapped && walk_at_limit) begin
            stuck_q[e] <= 1'b1;
          end else if (outcome_placed) begin
            stuck_q[e] <= 1'b0;
          end
        end
        if (!occupied_q[e]) begin
          follow_q[e] <= 1'b0;
          stuck_q[e]  <= 1'b0;
          moves_q[e]  <= '0;
        end
      end
    end
  end

  // The victim's key is read again from its stash entry at its pick.
  pac_ct_ckey_t unused_victim_ckey;

  assign unused_victim_ckey = track_cuckoo_move_cc0.victim_ckey;

  // COUNTER PULSES
  assign cuckoo_regs_move_done = outcome && !outcome_stale;
  assign cuckoo_regs_walk_limit = outcome_swapped && walk_at_limit;

endmodule
