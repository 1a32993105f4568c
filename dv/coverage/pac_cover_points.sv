// Test plan cover points inside the engine, bound to its units from outside.

// CHAINS
// One point per tenant and chain length, taken when a first pass leaves the index stage
// with a valid, well-formed entry.
`define PAC_CHAIN_COVER(T, L) \
  chain_t``T``_len``L``: cover property (@(posedge clk) \
      chain_start && pass.tenant == 4'd``T && 3'(pass.chain.rows_left) + 3'd1 == 3'd``L);

`define PAC_CHAIN_COVERS(T) \
  `PAC_CHAIN_COVER(T, 1) \
  `PAC_CHAIN_COVER(T, 2) \
  `PAC_CHAIN_COVER(T, 3) \
  `PAC_CHAIN_COVER(T, 4)

module pac_index_stage_cover
  import pac_pkg::*;
(
    input logic      clk,
    input pac_pass_t pass
);

  logic chain_start;

  assign chain_start = pass.kind == PassFirst && !pass.disabled && !pass.error && !pass.skip;

  `PAC_CHAIN_COVERS(0)
  `PAC_CHAIN_COVERS(1)
  `PAC_CHAIN_COVERS(2)
  `PAC_CHAIN_COVERS(3)
  `PAC_CHAIN_COVERS(4)
  `PAC_CHAIN_COVERS(5)
  `PAC_CHAIN_COVERS(6)
  `PAC_CHAIN_COVERS(7)
  `PAC_CHAIN_COVERS(8)
  `PAC_CHAIN_COVERS(9)
  `PAC_CHAIN_COVERS(10)
  `PAC_CHAIN_COVERS(11)
  `PAC_CHAIN_COVERS(12)
  `PAC_CHAIN_COVERS(13)
  `PAC_CHAIN_COVERS(14)
  `PAC_CHAIN_COVERS(15)

endmodule

`undef PAC_CHAIN_COVERS
`undef PAC_CHAIN_COVER

// SPILL AND BUCKET TIES
module pac_bucket_match_cover
  import pac_pkg::*;
(
    input logic       clk,
    input logic       lookup,
    input logic       read,
    input pac_match_t bucket,
    input pac_match_t spill
);

  logic tie;

  assign tie = lookup && read && bucket.hit && spill.hit && bucket.rule_priority == spill.rule_priority;

  tie_spill_wins: cover property (@(posedge clk) tie && spill.rule_index < bucket.rule_index);
  tie_bucket_wins: cover property (@(posedge clk) tie && bucket.rule_index < spill.rule_index);

endmodule

// Two spill hits of equal priority meet at some level of the select tree.
module pac_spill_table_cover
  import pac_pkg::*;
(
    input logic                       clk,
    input logic       [          4:0] sample,
    input pac_match_t [SpillEntries-1:0] level0,
    input pac_match_t [SpillEntries/2-1:0] level1,
    input pac_match_t [SpillEntries/4-1:0] level2,
    input pac_match_t [SpillEntries/8-1:0] level3,
    input pac_match_t [          3:0] level4
);

  function automatic logic tied(pac_match_t a, pac_match_t b);
    return a.hit && b.hit && a.rule_priority == b.rule_priority;
  endfunction

  logic tie;

  always_comb begin
    tie = 1'b0;
    for (int i = 0; i < SpillEntries / 2; i++) tie |= sample[0] && tied(level0[2*i], level0[2*i+1]);
    for (int i = 0; i < SpillEntries / 4; i++) tie |= sample[1] && tied(level1[2*i], level1[2*i+1]);
    for (int i = 0; i < SpillEntries / 8; i++) tie |= sample[2] && tied(level2[2*i], level2[2*i+1]);
    for (int i = 0; i < SpillEntries / 16; i++) tie |= sample[3] && tied(level3[2*i], level3[2*i+1]);
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) tie |= sample[4] && tied(level4[i], level4[j]);
    end
  end

  tie_spill_entries: cover property (@(posedge clk) tie);

endmodule

// UPDATE COMMANDS AND ERROR BITS
module pac_update_engine_cover
  import pac_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     retire,
    input pac_update_t              command,
    input logic                     control_valid,
    input logic                     control_ready,
    input pac_control_e             control_kind,
    input logic       [ErrBits-1:0] error
);

  logic control_taken;

  assign control_taken = control_valid && control_ready;

  command_row_write: cover property (@(posedge clk) retire && command.opcode == OpRowWrite);
  command_slot_write: cover property (@(posedge clk) retire && command.opcode == OpSlotWrite);
  command_index_write: cover property (@(posedge clk) retire && command.opcode == OpIndexWrite);
  command_spill_write: cover property (@(posedge clk) retire && command.opcode == OpSpillWrite);
  command_epoch_flip: cover property (@(posedge clk) control_taken && control_kind == ControlFlip);
  command_fence: cover property (@(posedge clk) control_taken && control_kind == ControlFence);

  error_opcode: cover property (@(posedge clk) rst_n && error[ErrOpcode]);
  error_length: cover property (@(posedge clk) rst_n && error[ErrLength]);
  error_tenant: cover property (@(posedge clk) rst_n && error[ErrTenant]);
  error_region: cover property (@(posedge clk) rst_n && error[ErrRegion]);
  error_range: cover property (@(posedge clk) rst_n && error[ErrRange]);
  error_framing: cover property (@(posedge clk) rst_n && error[ErrFraming]);

endmodule

// The lookup error bit is set by every ERROR result as it leaves the pipeline.
module pac_lookup_error_cover
  import pac_pkg::*;
(
    input logic          clk,
    input pac_complete_t complete
);

  error_lookup: cover property (@(posedge clk)
      complete.valid && !complete.recirculate && complete.result.status == StatusError);

endmodule

// FENCES AND FLIPS IN TRAFFIC
// A fence or flip taken by the scheduler while its tenant still has keys in the buffer.
module pac_pass_sched_cover
  import pac_pkg::*;
(
    input logic                     clk,
    input logic                     control_valid,
    input logic                     control_ready,
    input pac_control_e             control_kind,
    input logic     [TenantWidth-1:0] control_tenant,
    input logic     [    Tenants-1:0] ready_nonempty,
    input logic     [    Tenants-1:0] wait_nonempty
);

  logic busy;

  assign busy = control_valid && control_ready
             && (ready_nonempty[control_tenant] || wait_nonempty[control_tenant]);

  fence_in_traffic: cover property (@(posedge clk) busy && control_kind == ControlFence);
  flip_in_traffic: cover property (@(posedge clk) busy && control_kind == ControlFlip);

endmodule

// HEADROOM
module pac_key_buffer_cover
  import pac_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               headroom,
    input logic [Sources-1:0] headroom_free
);

  // The flags leave reset low, so only a fall counts as a source using up its headroom.
  logic [Sources-1:0] free_q;

  always_ff @(posedge clk) free_q <= headroom_free;

  headroom_key_admitted: cover property (@(posedge clk) rst_n && push && headroom);
  headroom_source_used_up: cover property (@(posedge clk) rst_n && (free_q & ~headroom_free) != '0);

endmodule

// FULL REORDER BUFFER
module pac_result_rob_cover
  import pac_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [Sources-1:0] full
);

  rob_full_source0: cover property (@(posedge clk) rst_n && full[0]);
  rob_full_source1: cover property (@(posedge clk) rst_n && full[1]);
  rob_full_source2: cover property (@(posedge clk) rst_n && full[2]);
  rob_full_source3: cover property (@(posedge clk) rst_n && full[3]);

endmodule

// BINDS
bind pac_index_stage pac_index_stage_cover u_cover (
    .clk (clk),
    .pass(ix_bm_pass_bk0)
);

bind pac_bucket_match pac_bucket_match_cover u_cover (
    .clk   (clk),
    .lookup(lookup_rs0),
    .read  (read_rs0),
    .bucket(bucket_rs0),
    .spill (spill_rs0)
);

bind pac_bucket_match pac_lookup_error_cover u_lookup_cover (
    .clk     (clk),
    .complete(bm_complete_rb0)
);

bind pac_spill_table pac_spill_table_cover u_cover (
    .clk   (clk),
    .sample({sample_cm2, sample_cm1, sample_cm0, sample_bk1, sample_bk0}),
    .level0(candidate_bk0),
    .level1(level1_bk1),
    .level2(level2_cm0),
    .level3(level3_cm1),
    .level4(level4_cm2)
);

bind pac_update_engine pac_update_engine_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .retire       (bm_upd_retire),
    .command      (upd_command),
    .control_valid(upd_sched_control_valid),
    .control_ready(sched_upd_control_ready),
    .control_kind (upd_sched_control_kind),
    .error        (upd_regs_error)
);

bind pac_pass_sched pac_pass_sched_cover u_cover (
    .clk           (clk),
    .control_valid (upd_sched_control_valid),
    .control_ready (sched_upd_control_ready),
    .control_kind  (upd_sched_control_kind),
    .control_tenant(upd_sched_control_tenant),
    .ready_nonempty(kb_sched_ready_nonempty),
    .wait_nonempty (kb_sched_wait_nonempty)
);

bind pac_key_buffer pac_key_buffer_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (ig_kb_push_ig1),
    .headroom     (ig_kb_headroom_ig1),
    .headroom_free(kb_ig_headroom_free)
);

bind pac_result_rob pac_result_rob_cover u_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .full (rob_ig_full)
);
