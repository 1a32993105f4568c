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
    input logic cuckoo_sched_move_valid,
    input pac_ct_op_t cuckoo_sched_move_op,
    input logic sched_cuckoo_move_ready,
    input logic track_cuckoo_move_valid_cc0,
    input pac_ct_move_result_t track_cuckoo_move_cc0,
    input logic cuckoo_regs_move_done,
    input logic cuckoo_regs_walk_limit,
    input logic hash_launch,
    input logic pick,
    input logic [Tenants-1:0] tenant_grant
);

  localparam int AgeWidth = 8;
  localparam int OfferAfterStash = HashLatency + 1;  // last cycle with an entry to a MOVE offer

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

  logic move_fire;
  logic outcome;
  logic outcome_swapped;

  assign move_fire = cuckoo_sched_move_valid && sched_cuckoo_move_ready;
  assign outcome = track_cuckoo_move_valid_cc0;
  assign outcome_swapped = outcome && track_cuckoo_move_cc0.outcome == MoveSwapped;

  // HANDSHAKE
  a_move_held :
  assert property (cuckoo_sched_move_valid && !sched_cuckoo_move_ready |=> cuckoo_sched_move_valid)
  else $error("MOVE withdrawn before ready");

  a_move_stable :
  assert property (cuckoo_sched_move_valid && !sched_cuckoo_move_ready |=> $stable(
      cuckoo_sched_move_op
  ))
  else $error("MOVE changed while waiting");

  // ONE MOVE IN FLIGHT
  logic                       in_flight_q;
  logic [StashIndexWidth-1:0] flight_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
    end else if (move_fire) begin
      in_flight_q <= 1'b1;
    end else if (outcome) begin
      in_flight_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move_fire) begin
      flight_entry_q <= cuckoo_sched_move_op.stash_index;
    end
  end

  a_offer_alone :
  assert property (cuckoo_sched_move_valid |-> !in_flight_q)
  else $error("MOVE offered while another is in flight");

  a_outcome_awaited :
  assert property (outcome |-> in_flight_q && !move_fire)
  else $error("MOVE outcome without a MOVE in flight");

  a_outcome_entry :
  assert property (outcome |-> track_cuckoo_move_cc0.stash_index == flight_entry_q)
  else
    $error(
        "outcome for stash entry %0d, MOVE of entry %0d",
        track_cuckoo_move_cc0.stash_index,
        flight_entry_q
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
  // hash was launched. Software may write it once the stash is empty, which can
  // leave a stale MOVE of the old secret waiting.
  logic [Ways-1:0][HashKeyWidth-1:0] secret_q;
  logic [AgeWidth-1:0] secret_age_q;
  logic [AgeWidth-1:0] launch_age_q;
  logic secret_steady;

  always_ff @(posedge clk) begin
    secret_q <= regs_hash_key;
  end

  assign secret_steady = regs_hash_key == secret_q && secret_age_q > launch_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      secret_age_q <= '0;
      launch_age_q <= '1;
    end else begin
      if (regs_hash_key != secret_q) begin
        secret_age_q <= '0;
      end else if (secret_age_q != '1) begin
        secret_age_q <= secret_age_q + 1'b1;
      end
      if (hash_launch) begin
        launch_age_q <= '0;
      end else if (launch_age_q != '1) begin
        launch_age_q <= launch_age_q + 1'b1;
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
  // A swap that leaves the walk below MAX_WALK must be followed by a MOVE of the
  // victim from the same entry, toward the way it did not leave.
  logic         [     MaxWalkWidth:0] walk_swaps_q;
  logic                               walk_ends;
  logic                               follow_q;
  pac_ct_ckey_t                       follow_ckey_q;
  logic         [StashIndexWidth-1:0] follow_entry_q;
  logic                               follow_left_q;  // way the victim left

  assign walk_ends = int'(walk_swaps_q) + 1 >= int'(regs_max_walk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_swaps_q <= '0;
      follow_q     <= 1'b0;
    end else if (outcome) begin
      walk_swaps_q <= (outcome_swapped && !walk_ends) ? walk_swaps_q + 1'b1 : '0;
      follow_q     <= outcome_swapped && !walk_ends;
    end else if (move_fire) begin
      follow_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (outcome) begin
      follow_ckey_q  <= track_cuckoo_move_cc0.victim_ckey;
      follow_entry_q <= track_cuckoo_move_cc0.stash_index;
      follow_left_q  <= track_cuckoo_move_cc0.victim_way;
    end
  end

  a_walk_limit :
  assert property (cuckoo_regs_walk_limit == (outcome_swapped && walk_ends))
  else
    $error(
        "walk limit pulse %b after %0d swaps with MAX_WALK %0d",
        cuckoo_regs_walk_limit,
        walk_swaps_q,
        regs_max_walk
    );

  a_walk_follows :
  assert property (cuckoo_sched_move_valid && follow_q |->
                   cuckoo_sched_move_op.ckey == follow_ckey_q &&
                   cuckoo_sched_move_op.stash_index == follow_entry_q &&
                   cuckoo_sched_move_op.victim_way == !follow_left_q)
  else $error("MOVE after a swap does not take the victim from entry %0d", follow_entry_q);

  a_move_done :
  assert property (cuckoo_regs_move_done == (outcome && track_cuckoo_move_cc0.outcome != MoveStale))
  else $error("move done pulse %b for outcome %b", cuckoo_regs_move_done, outcome);

  // TENANT ROUND ROBIN
  // A walk starts for a tenant that holds a charged entry, and a tenant that
  // holds one throughout is passed over by at most Tenants - 1 walks of others.
  logic [Tenants-1:0] charged;

  always_comb begin
    charged = '0;
    for (int e = 0; e < StashEntries; e++) begin
      if (stash_cuckoo_occupied[e]) begin
        charged[stash_cuckoo_charge[e]] = 1'b1;
      end
    end
  end

  a_pick_charged :
  assert property (pick |-> $onehot(tenant_grant) && (tenant_grant & ~charged) == '0)
  else $error("walk picked tenants %b with charged entries %b", tenant_grant, charged);

  logic [Tenants-1:0][TenantWidth:0] passed_over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int t = 0; t < Tenants; t++) begin
        if (!charged[t] || (pick && tenant_grant[t])) begin
          passed_over_q[t] <= '0;
        end else if (pick) begin
          passed_over_q[t] <= passed_over_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < Tenants; t++) begin : g_fair
    a_tenant_turn :
    assert property (int'(passed_over_q[t]) < Tenants)
    else $error("tenant %0d with a charged entry passed over %0d times", t, passed_over_q[t]);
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
