// Stash of 32 connections in flops, its search for the op at CT0 and its charge counts.
module pac_ct_stash
  import pac_ct_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [States-1:0][TimeoutWidth-1:0] regs_timeout,
    input logic table_track_op_valid_ct0,
    /* verilator lint_off UNUSEDSIGNAL */
    input pac_ct_op_t table_track_op_ct0,  // key, tick and epochs
    /* verilator lint_on UNUSEDSIGNAL */
    input pac_ct_stash_write_t track_stash_write_cc0,
    output pac_ct_stash_entry_t [StashEntries-1:0] stash_track_entries_ct1,
    output logic [StashEntries-1:0] stash_track_match_ct1,
    output logic [StashEntries-1:0] stash_track_dead_ct1,
    output logic [StashEntries-1:0] stash_track_flushed_ct1,
    output logic [Tenants-1:0][ChargeWidth-1:0] stash_track_charge,
    output logic [StashEntries-1:0] stash_cuckoo_occupied,
    output logic [StashEntries-1:0][TenantWidth-1:0] stash_cuckoo_charge,
    output pac_ct_ckey_t [StashEntries-1:0] stash_cuckoo_ckey,
    output logic [Tenants-1:0][ChargeWidth-1:0] stash_regs_charge,
    output logic [StashIndexWidth:0] stash_regs_used
);

  // OP FIELDS
  pac_ct_ckey_t                  op_ckey_ct0;
  logic         [StampWidth-1:0] op_tick_ct0;
  logic         [   Tenants-1:0] op_epochs_ct0;

  assign op_ckey_ct0   = table_track_op_ct0.ckey;
  assign op_tick_ct0   = table_track_op_ct0.tick;
  assign op_epochs_ct0 = table_track_op_ct0.epochs;

  // WRITE DECODE
  pac_ct_stash_entry_t                    write_value;
  logic                [StashEntries-1:0] write_hit;

  assign write_value = track_stash_write_cc0.value;

  always_comb begin
    for (int k = 0; k < StashEntries; k++) begin
      write_hit[k] = track_stash_write_cc0.valid && (track_stash_write_cc0.index == StashIndexWidth'(k));
    end
  end

  // ENTRIES
  logic                [StashEntries-1:0] entry_valid;
  pac_ct_stash_entry_t [StashEntries-1:0] entry_value;  // valid bit unused, kept in entry_valid

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      for (int k = 0; k < StashEntries; k++) begin
        if (write_hit[k]) begin
          entry_valid[k] <= write_value.entry.valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < StashEntries; k++) begin
      if (write_hit[k]) begin
        entry_value[k] <= write_value;
      end
    end
  end

  pac_ct_stash_entry_t [StashEntries-1:0] entry;

  always_comb begin
    for (int k = 0; k < StashEntries; k++) begin
      entry[k]             = entry_value[k];
      entry[k].entry.valid = entry_valid[k];
    end
  end

  // CHARGES AND USE
  // Counts follow the writes, so a tenant's charge is the number of occupied
  // entries charged to it.
  pac_ct_stash_entry_t                                      old_value;
  logic                [      Tenants-1:0][ChargeWidth-1:0] charge;
  logic                [StashIndexWidth:0]                  used;
  logic                                                     fill;
  logic                                                     drain;

  assign old_value = entry[track_stash_write_cc0.index];
  assign fill      = track_stash_write_cc0.valid && write_value.entry.valid;
  assign drain     = track_stash_write_cc0.valid && old_value.entry.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge <= '0;
      used   <= '0;
    end else begin
      for (int t = 0; t < Tenants; t++) begin
        charge[t] <= charge[t] + ChargeWidth'(fill && write_value.charge == TenantWidth'(t))
            - ChargeWidth'(drain && old_value.charge == TenantWidth'(t));
      end
      used <= used + (StashIndexWidth + 1)'(fill) - (StashIndexWidth + 1)'(drain);
    end
  end

  // CT0 SEARCH
  // Every stored entry and the entry being written are compared, and the
  // write then picks its own result, so the search does not wait for the
  // write's merge into the 32 entries.
  logic [StashEntries-1:0] stored_match_ct0;
  logic [StashEntries-1:0] stored_dead_ct0;
  logic [StashEntries-1:0] stored_flushed_ct0;
  logic                    write_match_ct0;
  logic                    write_dead_ct0;
  logic                    write_flushed_ct0;

  for (genvar k = 0; k < StashEntries; k++) begin : g_entry
    assign stored_match_ct0[k] = entry_valid[k] && (entry_value[k].entry.ckey == op_ckey_ct0);

    pac_ct_age u_age (
        .entry_epoch (entry_value[k].entry.epoch),
        .entry_tenant(entry_value[k].entry.ckey.tenant),
        .entry_state (entry_value[k].entry.state),
        .entry_stamp (entry_value[k].entry.stamp),
        .op_tick     (op_tick_ct0),
        .op_epochs   (op_epochs_ct0),
        .regs_timeout(regs_timeout),
        .dead        (stored_dead_ct0[k]),
        .flushed     (stored_flushed_ct0[k])
    );
  end

  assign write_match_ct0 = write_value.entry.valid && (write_value.entry.ckey == op_ckey_ct0);

  pac_ct_age u_write_age (
      .entry_epoch (write_value.entry.epoch),
      .entry_tenant(write_value.entry.ckey.tenant),
      .entry_state (write_value.entry.state),
      .entry_stamp (write_value.entry.stamp),
      .op_tick     (op_tick_ct0),
      .op_epochs   (op_epochs_ct0),
      .regs_timeout(regs_timeout),
      .dead        (write_dead_ct0),
      .flushed     (write_flushed_ct0)
  );

  // CT1 REGISTERS
  // The entries themselves need no copy, because at CT1 the flops hold the
  // view the op searched at CT0.
  always_ff @(posedge clk) begin
    if (table_track_op_valid_ct0) begin
      for (int k = 0; k < StashEntries; k++) begin
        stash_track_match_ct1[k]   <= write_hit[k] ? write_match_ct0 : stored_match_ct0[k];
        stash_track_dead_ct1[k]    <= write_hit[k] ? write_dead_ct0 : stored_dead_ct0[k];
        stash_track_flushed_ct1[k] <= write_hit[k] ? write_flushed_ct0 : stored_flushed_ct0[k];
      end
    end
  end

  // OUTPUTS
  assign stash_track_entries_ct1 = entry;
  assign stash_track_charge      = charge;
  assign stash_regs_charge       = charge;
  assign stash_regs_used         = used;
  assign stash_cuckoo_occupied   = entry_valid;

  always_comb begin
    for (int k = 0; k < StashEntries; k++) begin
      stash_cuckoo_charge[k] = entry_value[k].charge;
      stash_cuckoo_ckey[k]   = entry_value[k].entry.ckey;
    end
  end

endmodule
