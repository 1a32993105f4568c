// Assertions on the bucket match, bound into every instance.

// Each assertion reads only some fields of its ports
/* verilator lint_off UNUSEDSIGNAL */
module pac_bucket_match_checker
  import pac_pkg::*;
#(
    parameter int BUCKET_ROWS = 4096
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input pac_pass_t                                               ix_bm_pass_bk0,
    input logic                                                    ix_update_select_bk0,
    input pac_update_t                                             upd_command,
    input pac_match_t                                              spill_bm_match_rs0,
    input logic                                                    spill_bm_valid_rs0,
    input logic          [EntryWidth-1:0]                          spill_bm_entry_rs0,
    input logic                                                    bm_upd_retire,
    input pac_complete_t                                           bm_complete_rb0,
    input logic          [     Slots-1:0]                          first_cm2,
    input logic          [     Banks-1:0]                          write_bk0,
    input logic          [     Banks-1:0]                          bank_enable_bk0,
    input logic          [     Banks-1:0][$clog2(BUCKET_ROWS)-1:0] bank_address_bk0
);

  localparam int RamAddrWidth = $clog2(BUCKET_ROWS);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // An edge has passed since reset
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // PASS DECODE
  logic         lookup_bk0;
  logic         first_bk0;
  logic         read_bk0;
  logic         row_update_bk0;
  pac_result_t  result_rb0;
  pac_context_t chain_rb0;

  assign lookup_bk0 = (ix_bm_pass_bk0.kind == PassFirst) || (ix_bm_pass_bk0.kind == PassNext);
  assign first_bk0 = ix_bm_pass_bk0.kind == PassFirst;
  assign read_bk0 = lookup_bk0
      && !ix_bm_pass_bk0.disabled
      && !ix_bm_pass_bk0.error
      && !ix_bm_pass_bk0.skip;
  assign row_update_bk0 = (ix_bm_pass_bk0.kind == PassUpdate)
      && ((upd_command.opcode == OpRowWrite) || (upd_command.opcode == OpSlotWrite));
  assign result_rb0 = bm_complete_rb0.result;
  assign chain_rb0 = bm_complete_rb0.chain;

  // INPUTS IN RANGE
  a_read_row_in_range :
  assert property (read_bk0 |->
      (32'(ix_bm_pass_bk0.chain.row) + 32'(ix_bm_pass_bk0.chain.rows_left) < BUCKET_ROWS));

  a_pass_tenant_is_key_tenant :
  assert property (lookup_bk0 |-> (ix_bm_pass_bk0.tenant == ix_bm_pass_bk0.key.tenant));

  a_write_row_in_range :
  assert property (row_update_bk0 |-> (32'(upd_command.row) < BUCKET_ROWS));

  // BANK PINS
  // The address select has no reset, so it can differ from the kind until the first edge
  a_update_select :
  assert property (started_q |-> ix_update_select_bk0 == (ix_bm_pass_bk0.kind == PassUpdate));

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    a_write_enabled :
    assert property (write_bk0[b] |-> bank_enable_bk0[b]);

    a_write_address :
    assert property (write_bk0[b] |-> bank_address_bk0[b] == upd_command.row[RamAddrWidth-1:0]);
  end

  // UPDATE RETIRE
  a_retire_on_marker :
  assert property (bm_upd_retire == (ix_bm_pass_bk0.kind == PassUpdate));

  // COMPLETE TIMING
  a_complete_after_lookup :
  assert property (lookup_bk0 |-> ##Bk0ToRb0 bm_complete_rb0.valid);

  a_no_complete_otherwise :
  assert property (!lookup_bk0 |-> ##Bk0ToRb0 !bm_complete_rb0.valid);

  a_complete_identity :
  assert property (lookup_bk0 |-> ##Bk0ToRb0((bm_complete_rb0.entry == $past(
      ix_bm_pass_bk0.entry, Bk0ToRb0
  )) && (bm_complete_rb0.tenant == $past(
      ix_bm_pass_bk0.tenant, Bk0ToRb0
  )) && (bm_complete_rb0.generation == $past(
      ix_bm_pass_bk0.generation, Bk0ToRb0
  )) && (bm_complete_rb0.source == $past(
      ix_bm_pass_bk0.source, Bk0ToRb0
  )) && (bm_complete_rb0.rob_slot == $past(
      ix_bm_pass_bk0.rob_slot, Bk0ToRb0
  )) && (result_rb0.tag == $past(
      ix_bm_pass_bk0.key.tag, Bk0ToRb0
  )) && (result_rb0.tenant == $past(
      ix_bm_pass_bk0.key.tenant, Bk0ToRb0
  ))));

  // SPILL ALIGNMENT
  // The index stage decides on error after the spill table has sampled the
  // pass. A first pass in error may therefore bring a spill result, which is
  // not used.
  a_spill_for_first_pass :
  assert property (first_bk0 && !ix_bm_pass_bk0.disabled && !ix_bm_pass_bk0.error
      |-> ##(Bk0ToRb0 - 1)
      (spill_bm_valid_rs0
      && (spill_bm_entry_rs0 == $past(
      ix_bm_pass_bk0.entry, Bk0ToRb0 - 1
  ))));

  a_no_spill_for_disabled :
  assert property (first_bk0 && ix_bm_pass_bk0.disabled |-> ##(Bk0ToRb0-1) !spill_bm_valid_rs0);

  a_no_spill_otherwise :
  assert property (!first_bk0 |-> ##(Bk0ToRb0-1) !spill_bm_valid_rs0);

  // OUTCOME
  a_one_first_match :
  assert property ($onehot0(first_cm2));

  a_disabled_outcome :
  assert property (lookup_bk0 && ix_bm_pass_bk0.disabled |-> ##Bk0ToRb0
      ((result_rb0.status == StatusDisabled) && !bm_complete_rb0.recirculate));

  a_error_outcome :
  assert property (lookup_bk0 && !ix_bm_pass_bk0.disabled && ix_bm_pass_bk0.error
      |-> ##Bk0ToRb0 ((result_rb0.status == StatusError) && !bm_complete_rb0.recirculate));

  a_last_bucket_ends_key :
  assert property (lookup_bk0 && (ix_bm_pass_bk0.chain.rows_left == '0)
      |-> ##Bk0ToRb0 !bm_complete_rb0.recirculate);

  a_empty_rule_fields :
  assert property (bm_complete_rb0.valid && (result_rb0.status != StatusHit) |->
      ((result_rb0.rule_priority == '0) && (result_rb0.rule_index == '0)
      && (result_rb0.action == '0) && (result_rb0.pad == '0)));

  a_recirculate_context :
  assert property (bm_complete_rb0.valid && bm_complete_rb0.recirculate |->
      ((result_rb0.status == StatusMiss)
      && (chain_rb0.row == $past(
      ix_bm_pass_bk0.chain.row, Bk0ToRb0
  ) + RowWidth'(1)) && (chain_rb0.rows_left == $past(
      ix_bm_pass_bk0.chain.rows_left, Bk0ToRb0
  ) - RowsLeftWidth'(1)) && (chain_rb0.epoch == $past(
      ix_bm_pass_bk0.chain.epoch, Bk0ToRb0
  ))));

  // A hit never loses to the spill best that was merged into it
  a_hit_not_below_first_spill :
  assert property (bm_complete_rb0.valid && (result_rb0.status == StatusHit) && $past(
      spill_bm_valid_rs0
  ) && $past(
      spill_bm_match_rs0.hit
  ) |-> ({result_rb0.rule_priority, ~result_rb0.rule_index} >= {$past(
      spill_bm_match_rs0.rule_priority
  ), ~ResultIndexWidth'($past(
      spill_bm_match_rs0.rule_index
  ))}));

  a_hit_not_below_carried_spill :
  assert property (bm_complete_rb0.valid && (result_rb0.status == StatusHit) && ($past(
      ix_bm_pass_bk0.kind, Bk0ToRb0
  ) == PassNext) && $past(
      ix_bm_pass_bk0.chain.spill.hit, Bk0ToRb0
  ) |-> ({result_rb0.rule_priority, ~result_rb0.rule_index} >= {$past(
      ix_bm_pass_bk0.chain.spill.rule_priority, Bk0ToRb0
  ), ~ResultIndexWidth'($past(
      ix_bm_pass_bk0.chain.spill.rule_index, Bk0ToRb0
  ))}));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pac_bucket_match pac_bucket_match_checker #(.BUCKET_ROWS(BUCKET_ROWS)) u_checker (.*);
