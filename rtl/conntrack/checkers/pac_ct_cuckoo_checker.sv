// Assertions on the cuckoo engine.
module pac_ct_cuckoo_checker
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input logic clk,
    input logic rst_n,
    input logic [Ways-1:0][HashKeyWidth-1:0] regs_hash_key,
    input logic [MaxWalkWidth-1:0] regs_max_walk,
    input logic [StashEntries-1:0] stash_cuckoo_occupied,
    input logic [StashEntries-1:0][TenantWidth-1:0] stash_cuckoo_charge,
    input pac_ct_ckey_t [StashEntries-1:0] stash_cuckoo_ckey,
    input logic cuckoo_sched_move_valid,
    input pac_ct_op_t cuckoo_sched_move_op,
    input logic sched_cuckoo_move_ready,
    input logic track_cuckoo_move_valid_cc0,
    input pac_ct_move_result_t track_cuckoo_move_cc0,
    input logic cuckoo_regs_move_done,
    input logic cuckoo_regs_walk_limit,
    input logic hash_launch,
    input logic move_start,
    input logic [StashEntries-1:0] pick_entry,
    input logic [Tenants-1:0] tenant_grant
);

  localparam int AgeWidth = 8;
  localparam int OfferAfterStash = HashLatency + 1;  // last cycle with an entry to a MOVE offer
  localparam int Launches = 8;  // launch cycles kept, beyond the MOVEs prepared at once
  localparam int LaunchWidth = $clog2(Launches);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Toeplitz hash of the specification, bit by bit. The register block places
  // word 0 of the secret in the top bits, so k[0] is the most significant bit.
  function automatic logic [HashWidth-1:0] toeplitz(input pac_ct_ckey_t ckey,
                                                    input logic [HashKeyWidth-1:0] secret);
    logic [HashWidth-1:0] window;
    logic [HashWidth-1:0] hash;
    hash = '0;
    for (int i = 0; i < CkeyWidth; i++) begin
      if (ckey[CkeyWidth-1-i]) begin
        for (int b = 0; b < HashWidth; b++) begin
          window[HashWidth-1-b] = secret[HashKeyWidth-1-i-b];
        end
        hash = hash ^ window;
      end
    end
    return hash;
  endfunction

  function automatic logic [RowFieldWidth-1:0] expected_row(input pac_ct_ckey_t ckey,
                                                            input logic [HashKeyWidth-1:0] secret);
    return RowFieldWidth'(toeplitz(ckey, secret) % HashWidth'(ROWS_PER_WAY));
  endfunction

  function automatic int entry_of(input logic [StashEntries-1:0] onehot);
    int index;
    index = 0;
    for (int e = 0; e < StashEntries; e++) begin
      if (onehot[e]) begin
        index = e;
      end
    end
    return index;
  endfunction

  logic                       move_fire;
  logic                       outcome;
  logic                       outcome_swapped;
  logic [StashIndexWidth-1:0] outcome_entry;
  logic [StashIndexWidth-1:0] fire_entry;

  assign move_fire = cuckoo_sched_move_valid && sched_cuckoo_move_ready;
  assign outcome = track_cuckoo_move_valid_cc0;
  assign outcome_swapped = outcome && track_cuckoo_move_cc0.outcome == MoveSwapped;
  assign outcome_entry = track_cuckoo_move_cc0.stash_index;
  assign fire_entry = cuckoo_sched_move_op.stash_index;

  // HANDSHAKE
  a_move_held :
  assert property (cuckoo_sched_move_valid && !sched_cuckoo_move_ready |=> cuckoo_sched_move_valid)
  else $error("MOVE withdrawn before ready");

  a_move_stable :
  assert property (cuckoo_sched_move_valid && !sched_cuckoo_move_ready |=> $stable(
      cuckoo_sched_move_op
  ))
  else $error("MOVE changed while waiting");

  // STASH COPY
  // The engine picks from a registered copy of the occupancy and the charges.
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

  // ONE MOVE PER WALK
  // Each entry has at most one MOVE between its pick and its outcome, and the
  // outcome comes exactly IssueToCommit cycles after the MOVE issued.
  logic [ StashEntries-1:0]                      prepared_q;  // picked, not yet issued
  logic [ StashEntries-1:0]                      in_flight_q;  // issued, outcome not yet back
  logic [IssueToCommit-1:0]                      fired_q;
  logic [IssueToCommit-1:0][StashIndexWidth-1:0] fired_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared_q    <= '0;
      in_flight_q   <= '0;
      fired_q       <= '0;
      fired_entry_q <= '0;
    end else begin
      for (int e = 0; e < StashEntries; e++) begin
        if (move_start && pick_entry[e]) begin
          prepared_q[e] <= 1'b1;
        end
        if (move_fire && fire_entry == StashIndexWidth'(e)) begin
          prepared_q[e]  <= 1'b0;
          in_flight_q[e] <= 1'b1;
        end
        if (outcome && outcome_entry == StashIndexWidth'(e)) begin
          in_flight_q[e] <= 1'b0;
        end
      end
      fired_q       <= {fired_q[IssueToCommit-2:0], move_fire};
      fired_entry_q <= {fired_entry_q[IssueToCommit-2:0], fire_entry};
    end
  end

  a_pick_idle_entry :
  assert property (move_start |-> $onehot(
      pick_entry
  ) && (pick_entry & (prepared_q | in_flight_q)) == '0)
  else $error("entry %0d picked with a MOVE of its own under way", entry_of(pick_entry));

  a_fire_prepared :
  assert property (move_fire |-> prepared_q[fire_entry] && !in_flight_q[fire_entry])
  else $error("MOVE of entry %0d issued without its pick, or beside another", fire_entry);

  a_outcome_timing :
  assert property (outcome == fired_q[IssueToCommit-1])
  else
    $error(
        "MOVE outcome %b, MOVE issued %0d cycles before %b",
        outcome,
        IssueToCommit,
        fired_q[IssueToCommit-1]
    );

  a_outcome_entry :
  assert property (outcome |-> outcome_entry == fired_entry_q[IssueToCommit-1])
  else
    $error(
        "outcome for stash entry %0d, MOVE of entry %0d",
        outcome_entry,
        fired_entry_q[IssueToCommit-1]
    );

  a_outcome_kind :
  assert property (outcome |->
                   track_cuckoo_move_cc0.outcome inside {MoveStale, MovePlaced, MoveSwapped});

  // OP FIELDS
  a_op_fields :
  assert property (cuckoo_sched_move_valid |->
                   cuckoo_sched_move_op.kind == OpMove && !cuckoo_sched_move_op.from_hi &&
                   cuckoo_sched_move_op.tcp_class == ClassNone && !cuckoo_sched_move_op.create &&
                   cuckoo_sched_move_op.tag == '0 && cuckoo_sched_move_op.insert_state == '0 &&
                   cuckoo_sched_move_op.tick == '0 && cuckoo_sched_move_op.epochs == '0)
  else $error("MOVE op with fields other than its own set");

  // ROWS
  // Rows are checked against the secret only where it has not changed since the
  // hash of the offered MOVE was launched. Software may write it once the stash
  // is empty, which can leave a stale MOVE of the old secret waiting. MOVEs are
  // offered in the order of their launches.
  logic [Ways-1:0][HashKeyWidth-1:0] secret_q;
  logic [AgeWidth-1:0] secret_age_q;
  int cycle_q;
  int launch_cycle_q[Launches];
  logic [LaunchWidth-1:0] launch_count_q;
  logic [LaunchWidth-1:0] fire_count_q;
  logic secret_steady;

  always_ff @(posedge clk) begin
    secret_q <= regs_hash_key;
  end

  assign secret_steady = regs_hash_key == secret_q &&
      int'(secret_age_q) > cycle_q - launch_cycle_q[fire_count_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      secret_age_q   <= '0;
      cycle_q        <= 0;
      launch_count_q <= '0;
      fire_count_q   <= '0;
      for (int i = 0; i < Launches; i++) begin
        launch_cycle_q[i] <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      if (regs_hash_key != secret_q) begin
        secret_age_q <= '0;
      end else if (secret_age_q != '1) begin
        secret_age_q <= secret_age_q + 1'b1;
      end
      if (hash_launch) begin
        launch_cycle_q[launch_count_q] <= cycle_q;
        launch_count_q <= launch_count_q + 1'b1;
      end
      if (move_fire) begin
        fire_count_q <= fire_count_q + 1'b1;
      end
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : g_rows
    a_row_range :
    assert property (cuckoo_sched_move_valid |-> int'(cuckoo_sched_move_op.row[w]) < ROWS_PER_WAY)
    else $error("MOVE row %0d of way %0d out of range", cuckoo_sched_move_op.row[w], w);

    a_row_hashed :
    assert property (cuckoo_sched_move_valid && secret_steady |->
                     cuckoo_sched_move_op.row[w] ==
                     expected_row(
        cuckoo_sched_move_op.ckey, regs_hash_key[w]
    ))
    else
      $error("MOVE row %0d of way %0d is not the hash of its key", cuckoo_sched_move_op.row[w], w);
  end

  // WALKS
  // Each entry counts the swaps of its walk. A walk ends at a placement, a
  // stale MOVE, its MAX_WALK-th swap or when its entry is seen empty.
  logic [StashEntries-1:0][MaxWalkWidth:0] walk_swaps_q;
  logic                                    walk_ends;

  assign walk_ends = int'(walk_swaps_q[outcome_entry]) + 1 >= int'(regs_max_walk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_swaps_q <= '0;
    end else begin
      for (int e = 0; e < StashEntries; e++) begin
        if (outcome && outcome_entry == StashIndexWidth'(e)) begin
          walk_swaps_q[e] <= (outcome_swapped && !walk_ends) ? walk_swaps_q[e] + 1'b1 : '0;
        end
        if (!occupied_q[e]) begin
          walk_swaps_q[e] <= '0;
        end
      end
    end
  end

  a_walk_limit :
  assert property (cuckoo_regs_walk_limit == (outcome_swapped && walk_ends))
  else
    $error(
        "walk limit pulse %b after %0d swaps of entry %0d with MAX_WALK %0d",
        cuckoo_regs_walk_limit,
        walk_swaps_q[outcome_entry],
        outcome_entry,
        regs_max_walk
    );

  a_move_done :
  assert property (cuckoo_regs_move_done == (outcome && track_cuckoo_move_cc0.outcome != MoveStale))
  else $error("move done pulse %b for outcome %b", cuckoo_regs_move_done, outcome);

  // A swap below MAX_WALK must be followed by a MOVE of the victim from the
  // same entry, toward the way it did not leave, unless the entry has held
  // something else since the swap committed.
  logic         [StashEntries-1:0] follow_q;
  logic         [StashEntries-1:0] follow_changed_q;
  logic         [StashEntries-1:0] follow_left_q;  // way the victim left
  pac_ct_ckey_t [StashEntries-1:0] follow_ckey_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q         <= '0;
      follow_changed_q <= '0;
      follow_left_q    <= '0;
    end else begin
      for (int e = 0; e < StashEntries; e++) begin
        if (follow_q[e] && (!stash_cuckoo_occupied[e] || stash_cuckoo_ckey[e] != follow_ckey_q[e]))
        begin
          follow_changed_q[e] <= 1'b1;
        end
        if (move_fire && fire_entry == StashIndexWidth'(e)) begin
          follow_q[e] <= 1'b0;
        end
        if (outcome && outcome_entry == StashIndexWidth'(e)) begin
          follow_q[e]         <= outcome_swapped && !walk_ends;
          follow_changed_q[e] <= 1'b0;
          follow_left_q[e]    <= track_cuckoo_move_cc0.victim_way;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (outcome) begin
      follow_ckey_q[outcome_entry] <= track_cuckoo_move_cc0.victim_ckey;
    end
  end

  a_walk_follows :
  assert property (move_fire && follow_q[fire_entry] && !follow_changed_q[fire_entry] |->
                   cuckoo_sched_move_op.ckey == follow_ckey_q[fire_entry] &&
                   cuckoo_sched_move_op.victim_way == !follow_left_q[fire_entry])
  else $error("MOVE after a swap does not take the victim from entry %0d", fire_entry);

  // WALKS ENDED AT MAX_WALK
  // An entry whose last walk ended at MAX_WALK is picked only while every
  // occupied entry is in the same case and no other MOVE is prepared.
  logic [StashEntries-1:0] stuck_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stuck_q <= '0;
    end else begin
      for (int e = 0; e < StashEntries; e++) begin
        if (outcome && outcome_entry == StashIndexWidth'(e)) begin
          if (cuckoo_regs_walk_limit) begin
            stuck_q[e] <= 1'b1;
          end else if (track_cuckoo_move_cc0.outcome == MovePlaced) begin
            stuck_q[e] <= 1'b0;
          end
        end
        if (!occupied_q[e]) begin
          stuck_q[e] <= 1'b0;
        end
      end
    end
  end

  a_stuck_last :
  assert property (move_start && (pick_entry & stuck_q) != '0 |->
                   (occupied_q & ~stuck_q) == '0 && prepared_q == '0)
  else
    $error(
        "entry %0d after a walk at MAX_WALK picked beside other entries or MOVEs",
        entry_of(
            pick_entry
        )
    );

  // TENANT ROUND ROBIN
  // Every pick goes to a tenant charged with the picked entry, and a tenant
  // with an entry that may be picked throughout is passed over by at most
  // Tenants - 1 picks of others.
  logic [StashEntries-1:0] may_pick;
  logic [     Tenants-1:0] waiting;

  assign may_pick = ((occupied_q & ~stuck_q) != '0 ? occupied_q & ~stuck_q :
                     occupied_q & {StashEntries{prepared_q == '0}}) & ~prepared_q & ~in_flight_q;

  always_comb begin
    waiting = '0;
    for (int e = 0; e < StashEntries; e++) begin
      if (may_pick[e]) begin
        waiting[charge_q[e]] = 1'b1;
      end
    end
  end

  a_pick_charged :
  assert property (move_start |-> $onehot(
      tenant_grant
  ) && may_pick[entry_of(
      pick_entry
  )] && tenant_grant[charge_q[entry_of(
      pick_entry
  )]] && stash_cuckoo_occupied[entry_of(
      pick_entry
  )])
  else $error("entry %0d picked for tenants %b", entry_of(pick_entry), tenant_grant);

  logic [Tenants-1:0][TenantWidth:0] passed_over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int t = 0; t < Tenants; t++) begin
        if (!waiting[t] || (move_start && tenant_grant[t])) begin
          passed_over_q[t] <= '0;
        end else if (move_start) begin
          passed_over_q[t] <= passed_over_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < Tenants; t++) begin : g_fair
    a_tenant_turn :
    assert property (int'(passed_over_q[t]) < Tenants)
    else $error("tenant %0d with an entry to walk passed over %0d times", t, passed_over_q[t]);
  end

  // IDLE WITH AN EMPTY STASH
  logic [AgeWidth-1:0] empty_age_q;  // cycles since the stash last held an entry

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_age_q <= '1;
    end else if (|stash_cuckoo_occupied) begin
      empty_age_q <= '0;
    end else if (empty_age_q != '1) begin
      empty_age_q <= empty_age_q + 1'b1;
    end
  end

  a_idle_when_empty :
  assert property ($rose(cuckoo_sched_move_valid) |-> int'(empty_age_q) <= OfferAfterStash)
  else $error("MOVE offered %0d cycles after the stash emptied", empty_age_q);

endmodule

bind pac_ct_cuckoo pac_ct_cuckoo_checker #(.ROWS_PER_WAY(ROWS_PER_WAY)) u_checker (.*);
