// Spill rules searched in parallel on every first pass, best hit by the total order.
module pac_spill_table
  import pac_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  pac_pass_t                      ks_pass_ix0,
    input  pac_update_t                    upd_command,
    input  logic        [RowDataWidth-1:0] upd_row_data,
    output pac_match_t                     spill_bm_match_rs0,
    output logic                           spill_bm_valid_rs0,
    output logic        [  EntryWidth-1:0] spill_bm_entry_rs0
);

  localparam int KeyCopies = 8;
  localparam int EntriesPerCopy = SpillEntries / KeyCopies;
  localparam int Level1 = SpillEntries / 2;  // candidates left after each 2:1 level
  localparam int Level2 = Level1 / 2;
  localparam int Level3 = Level2 / 2;
  localparam int Level4 = Level3 / 2;
  localparam int MatchWidth = $bits(pac_match_t);

  if (Level4 != 4) begin : g_tree_check
    $error("pac_spill_table: the select tree is laid out for 64 entries");
  end

  // Keeps the lower-numbered candidate unless the other one outranks it
  function automatic pac_match_t best_of(pac_match_t lower, pac_match_t upper);
    return pac_outranks(upper, lower) ? upper : lower;
  endfunction

  // IX0 DECODE
  logic      sample_ix0;
  logic      write_ix0;
  pac_rule_t write_rule_ix0;

  assign sample_ix0 = (ks_pass_ix0.kind == PassFirst) && !ks_pass_ix0.disabled && !ks_pass_ix0.error;
  assign write_ix0 = (ks_pass_ix0.kind == PassUpdate) && (upd_command.opcode == OpSpillWrite);
  assign write_rule_ix0 = upd_row_data[RuleWidth-1:0];

  // ENTRIES
  logic      [SpillEntries-1:0]                  entry_valid;
  logic      [SpillEntries-1:0][TenantWidth-1:0] entry_owner;
  pac_rule_t [SpillEntries-1:0]                  entry_rule;
  logic      [SpillEntries-1:0]                  entry_write_ix0;

  always_comb begin
    for (int e = 0; e < SpillEntries; e++) begin
      entry_write_ix0[e] = write_ix0 && (upd_command.spill_entry == SpillEntryWidth'(e));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      for (int e = 0; e < SpillEntries; e++) begin
        if (entry_write_ix0[e]) begin
          entry_valid[e] <= write_rule_ix0.valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < SpillEntries; e++) begin
      if (entry_write_ix0[e]) begin
        entry_owner[e] <= upd_command.tenant;
        entry_rule[e]  <= write_rule_ix0;
      end
    end
  end

  // IX1 STAGE
  // The key is registered once per group of entries to split its fan-out
  // over the 64 comparators. Synthesis must keep the copies apart.
  logic                      sample_ix1;
  logic     [EntryWidth-1:0] entry_ix1;
  pac_key_t [ KeyCopies-1:0] key_copy_ix1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_ix1 <= 1'b0;
    end else begin
      sample_ix1 <= sample_ix0;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_ix0) begin
      entry_ix1 <= ks_pass_ix0.entry;
      for (int c = 0; c < KeyCopies; c++) begin
        key_copy_ix1[c] <= ks_pass_ix0.key;
      end
    end
  end

  // COMPARATORS
  // Entries are compared during IX1, so a spill write from any later slot
  // lands after the compare. The ranks are captured for the same reason.
  logic       [SpillEntries-1:0] match_bk0;
  pac_match_t [SpillEntries-1:0] rank_ix1;
  pac_match_t [SpillEntries-1:0] rank_bk0;

  for (genvar e = 0; e < SpillEntries; e++) begin : g_entry
    pac_rule_t owned_rule_ix1;

    always_comb begin
      owned_rule_ix1 = entry_rule[e];
      owned_rule_ix1.valid = entry_valid[e]
          && (entry_owner[e] == key_copy_ix1[e/EntriesPerCopy].tenant);
    end

    pac_rule_match u_rule_match (
        .clk         (clk),
        .terms_enable(sample_ix1),
        .rule        (owned_rule_ix1),
        .key         (key_copy_ix1[e/EntriesPerCopy]),
        .rule_match  (match_bk0[e])
    );

    assign rank_ix1[e].hit = 1'b1;
    assign rank_ix1[e].rule_priority = entry_rule[e].rule_priority;
    assign rank_ix1[e].rule_index = entry_rule[e].rule_index;
    assign rank_ix1[e].action = entry_rule[e].action;
  end

  // BK0 STAGE, HIT VECTOR AND FIRST LEVEL
  logic                          sample_bk0;
  logic       [  EntryWidth-1:0] entry_bk0;
  pac_match_t [SpillEntries-1:0] candidate_bk0;
  pac_match_t [      Level1-1:0] level1_bk0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_bk0 <= 1'b0;
    end else begin
      sample_bk0 <= sample_ix1;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_ix1) begin
      entry_bk0 <= entry_ix1;
      rank_bk0  <= rank_ix1;
    end
  end

  always_comb begin
    for (int e = 0; e < SpillEntries; e++) begin
      candidate_bk0[e] = rank_bk0[e];
      candidate_bk0[e].hit = match_bk0[e];
    end
    for (int i = 0; i < Level1; i++) begin
      level1_bk0[i] = best_of(candidate_bk0[2*i], candidate_bk0[2*i+1]);
    end
  end

  // BK1 STAGE, LEVEL TWO
  logic                        sample_bk1;
  logic       [EntryWidth-1:0] entry_bk1;
  pac_match_t [    Level1-1:0] level1_bk1;
  pac_match_t [    Level2-1:0] level2_bk1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_bk1 <= 1'b0;
    end else begin
      sample_bk1 <= sample_bk0;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_bk0) begin
      entry_bk1  <= entry_bk0;
      level1_bk1 <= level1_bk0;
    end
  end

  always_comb begin
    for (int i = 0; i < Level2; i++) begin
      level2_bk1[i] = best_of(level1_bk1[2*i], level1_bk1[2*i+1]);
    end
  end

  // CM0 STAGE, LEVEL THREE
  logic                        sample_cm0;
  logic       [EntryWidth-1:0] entry_cm0;
  pac_match_t [    Level2-1:0] level2_cm0;
  pac_match_t [    Level3-1:0] level3_cm0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_cm0 <= 1'b0;
    end else begin
      sample_cm0 <= sample_bk1;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_bk1) begin
      entry_cm0  <= entry_bk1;
      level2_cm0 <= level2_bk1;
    end
  end

  always_comb begin
    for (int i = 0; i < Level3; i++) begin
      level3_cm0[i] = best_of(level2_cm0[2*i], level2_cm0[2*i+1]);
    end
  end

  // CM1 STAGE, LEVEL FOUR
  logic                        sample_cm1;
  logic       [EntryWidth-1:0] entry_cm1;
  pac_match_t [    Level3-1:0] level3_cm1;
  pac_match_t [    Level4-1:0] level4_cm1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_cm1 <= 1'b0;
    end else begin
      sample_cm1 <= sample_cm0;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_cm0) begin
      entry_cm1  <= entry_cm0;
      level3_cm1 <= level3_cm0;
    end
  end

  always_comb begin
    for (int i = 0; i < Level4; i++) begin
      level4_cm1[i] = best_of(level3_cm1[2*i], level3_cm1[2*i+1]);
    end
  end

  // CM2 STAGE, LAST FOUR CANDIDATES
  // The last two levels are merged. All six pairs are compared at once and the
  // winner drives a one-hot select, which has the depth of one level. Ties go to
  // the lower candidate as in the 2:1 levels. Without a hit nobody wins and the
  // result is all zeros, so that a miss can travel in a context.
  logic                        sample_cm2;
  logic       [EntryWidth-1:0] entry_cm2;
  pac_match_t [    Level4-1:0] level4_cm2;
  logic       [    Level4-1:0] winner_cm2;
  pac_match_t                  best_cm2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_cm2 <= 1'b0;
    end else begin
      sample_cm2 <= sample_cm1;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_cm1) begin
      entry_cm2  <= entry_cm1;
      level4_cm2 <= level4_cm1;
    end
  end

  always_comb begin
    for (int i = 0; i < Level4; i++) begin
      winner_cm2[i] = level4_cm2[i].hit;
      for (int j = 0; j < Level4; j++) begin
        if (j < i) begin
          winner_cm2[i] = winner_cm2[i] && pac_outranks(level4_cm2[i], level4_cm2[j]);
        end else if (j > i) begin
          winner_cm2[i] = winner_cm2[i] && !pac_outranks(level4_cm2[j], level4_cm2[i]);
        end
      end
    end
  end

  always_comb begin
    best_cm2 = '0;
    for (int i = 0; i < Level4; i++) begin
      best_cm2 = best_cm2 | (level4_cm2[i] & {MatchWidth{winner_cm2[i]}});
    end
  end

  // RS0 OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_bm_valid_rs0 <= 1'b0;
    end else begin
      spill_bm_valid_rs0 <= sample_cm2;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_cm2) begin
      spill_bm_entry_rs0 <= entry_cm2;
      spill_bm_match_rs0 <= best_cm2;
    end
  end

  // Fields this unit never reads
  logic unused_fields;
  assign unused_fields = ^{ks_pass_ix0.tenant,
                           ks_pass_ix0.generation,
                           ks_pass_ix0.source,
                           ks_pass_ix0.rob_slot,
                           ks_pass_ix0.skip,
                           ks_pass_ix0.index_address,
                           ks_pass_ix0.chain,
                           upd_command.row,
                           upd_command.bank_mask,
                           upd_command.index_address,
                           upd_command.index_entry,
                           upd_row_data[RowDataWidth-1:RuleWidth]};

endmodule
