// Assertions on the stash: charges and use against the entries, one entry per key, the CT1 view.

// Each assertion reads only some fields of its ports
/* verilator lint_off UNUSEDSIGNAL */
module pac_ct_stash_checker
  import pac_ct_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     table_track_op_valid_ct0,
    input pac_ct_op_t                                               table_track_op_ct0,
    input pac_ct_stash_write_t                                      track_stash_write_cc0,
    input logic                [ StashEntries-1:0]                  entry_valid,
    input pac_ct_stash_entry_t [ StashEntries-1:0]                  entry_value,
    input logic                [      Tenants-1:0][ChargeWidth-1:0] charge,
    input logic                [StashIndexWidth:0]                  used,
    input logic                [ StashEntries-1:0]                  stash_track_match_ct1,
    input logic                [      Tenants-1:0][ChargeWidth-1:0] stash_regs_charge,
    input logic                [StashIndexWidth:0]                  stash_regs_used
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CHARGES AND USE
  logic [StashIndexWidth:0]                    occupied;
  logic [StashIndexWidth:0]                    charge_sum;
  logic [      Tenants-1:0][StashIndexWidth:0] charged;
  logic [      Tenants-1:0]                    charge_exact;

  always_comb begin
    occupied   = '0;
    charge_sum = '0;
    for (int t = 0; t < Tenants; t++) begin
      charged[t] = '0;
    end
    for (int k = 0; k < StashEntries; k++) begin
      occupied = occupied + (StashIndexWidth + 1)'(entry_valid[k]);
      for (int t = 0; t < Tenants; t++) begin
        charged[t] = charged[t] + (StashIndexWidth + 1)'(entry_valid[k]
            && (entry_value[k].charge == TenantWidth'(t)));
      end
    end
    for (int t = 0; t < Tenants; t++) begin
      charge_sum      = charge_sum + (StashIndexWidth + 1)'(charge[t]);
      charge_exact[t] = charged[t] == (StashIndexWidth + 1)'(charge[t]);
    end
  end

  a_used_is_occupied :
  assert property (used == occupied);

  a_charges_sum_to_used :
  assert property (charge_sum == used);

  a_charge_counts_entries :
  assert property (&charge_exact);

  for (genvar t = 0; t < Tenants; t++) begin : g_tenant
    a_charge_below_cap :
    assert property (charge[t] <= ChargeWidth'(StashCap));
  end

  a_registers_follow :
  assert property ((stash_regs_used == used) && (stash_regs_charge == charge));

  // ONE ENTRY PER KEY
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int a = 0; a < StashEntries; a++) begin
      for (int b = a + 1; b < StashEntries; b++) begin
        if (entry_valid[a] && entry_valid[b]
            && (entry_value[a].entry.ckey == entry_value[b].entry.ckey)) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_one_entry_per_key :
  assert property (!duplicate);

  // CT1 VIEW
  // The flops at CT1 hold what the op searched at CT0, merged with the write
  // of that cycle, so the registered match must equal a compare on them.
  logic         [StashEntries-1:0] match_now;
  pac_ct_ckey_t                    op_ckey_ct1;

  always_ff @(posedge clk) begin
    if (table_track_op_valid_ct0) begin
      op_ckey_ct1 <= table_track_op_ct0.ckey;
    end
  end

  always_comb begin
    for (int k = 0; k < StashEntries; k++) begin
      match_now[k] = entry_valid[k] && (entry_value[k].entry.ckey == op_ckey_ct1);
    end
  end

  a_match_holds_at_ct1 :
  assert property (table_track_op_valid_ct0 |=> stash_track_match_ct1 == match_now);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pac_ct_stash pac_ct_stash_checker u_checker (.*);
