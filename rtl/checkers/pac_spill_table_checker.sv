// Assertions on the spill table, bound into every instance.

// Each assertion reads only some fields of its ports
/* verilator lint_off UNUSEDSIGNAL */
module pac_spill_table_checker
  import pac_pkg::*;
#(
    parameter int Finalists = SpillEntries / 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input pac_pass_t                      ks_pass_ix0,
    input pac_update_t                    upd_command,
    input logic        [RowDataWidth-1:0] upd_row_data,
    input pac_match_t                     spill_bm_match_rs0,
    input logic                           spill_bm_valid_rs0,
    input logic        [  EntryWidth-1:0] spill_bm_entry_rs0,
    input logic                           sample_bk0,
    input logic        [SpillEntries-1:0] match_bk0,
    input logic        [SpillEntries-1:0] entry_valid,
    input logic                           write_ix0,
    input logic                           sample_cm2,
    input logic        [   Finalists-1:0] winner_cm2
);

  localparam int BestOfDepth = SpillLatency - Ix0ToBk0;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic      sample_ix0;
  pac_rule_t write_rule_ix0;

  assign sample_ix0 = (ks_pass_ix0.kind == PassFirst) && !ks_pass_ix0.disabled && !ks_pass_ix0.error;
  assign write_rule_ix0 = upd_row_data[RuleWidth-1:0];

  // SPILL WRITES
  a_write_owner_is_rule_tenant :
  assert property (write_ix0 |-> (write_rule_ix0.tenant == upd_command.tenant));

  a_valid_bits_change_on_write :
  assert property (!write_ix0 |=> $stable(entry_valid));

  // OUTPUT TIMING
  a_valid_after_sample :
  assert property (sample_ix0 |-> ##SpillLatency(spill_bm_valid_rs0 && (spill_bm_entry_rs0 == $past(
      ks_pass_ix0.entry, SpillLatency
  ))));

  a_no_valid_otherwise :
  assert property (!sample_ix0 |-> ##SpillLatency !spill_bm_valid_rs0);

  // SELECT TREE
  a_hit_from_some_entry :
  assert property (sample_bk0 |-> ##BestOfDepth(spill_bm_match_rs0.hit == $past(
      |match_bk0, BestOfDepth
  )));

  a_one_winner :
  assert property (sample_cm2 |-> $onehot0(winner_cm2));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pac_spill_table pac_spill_table_checker u_checker (.*);
