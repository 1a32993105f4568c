// Bucket read and compare, spill merge, and the done or next-pass decision.
module pac_bucket_match
  import pac_pkg::*;
#(
    parameter int BUCKET_ROWS = 4096
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  pac_pass_t                        ix_bm_pass_bk0,
    input  logic                             ix_update_select_bk0,
    input  pac_update_t                      upd_command,
    input  logic          [RowDataWidth-1:0] upd_row_data,
    input  pac_match_t                       spill_bm_match_rs0,
    input  logic                             spill_bm_valid_rs0,
    input  logic          [  EntryWidth-1:0] spill_bm_entry_rs0,
    output logic                             bm_upd_retire,
    output pac_complete_t                    bm_complete_rb0
);

  localparam int RamAddrWidth = $clog2(BUCKET_ROWS);

  if (BUCKET_ROWS > (1 << RowWidth)) begin : g_rows_check
    $error("pac_bucket_match: BUCKET_ROWS %0d does not fit the row field", BUCKET_ROWS);
  end

  // Pass fields that travel from BK0 to RS0
  typedef struct packed {
    logic                    first;
    logic                    disabled;
    logic                    error;
    logic                    skip;
    logic [EntryWidth-1:0]   entry;
    logic [TenantWidth-1:0]  tenant;
    logic                    generation;
    logic [SourceWidth-1:0]  source;
    logic [RobSlotWidth-1:0] rob_slot;
    logic [TenantWidth-1:0]  key_tenant;
    logic [TagWidth-1:0]     tag;
    pac_context_t            chain;
  } track_t;

  // BK0 DECODE
  logic               lookup_bk0;
  logic               read_bk0;
  logic               update_bk0;
  logic               row_update_bk0;
  logic   [Banks-1:0] write_bk0;
  track_t             track_bk0;

  assign lookup_bk0 = (ix_bm_pass_bk0.kind == PassFirst) || (ix_bm_pass_bk0.kind == PassNext);
  assign read_bk0 = lookup_bk0
      && !ix_bm_pass_bk0.disabled
      && !ix_bm_pass_bk0.error
      && !ix_bm_pass_bk0.skip;
  assign update_bk0 = ix_bm_pass_bk0.kind == PassUpdate;
  assign row_update_bk0 = ix_update_select_bk0
      && ((upd_command.opcode == OpRowWrite) || (upd_command.opcode == OpSlotWrite));
  assign write_bk0 = row_update_bk0 ? upd_command.bank_mask : '0;

  // Retire is asserted while the marker is at BK0. The row write lands on
  // the clock edge that ends that cycle, so the command may change after it.
  assign bm_upd_retire = update_bk0;

  always_comb begin
    track_bk0.first = ix_bm_pass_bk0.kind == PassFirst;
    track_bk0.disabled = ix_bm_pass_bk0.disabled;
    track_bk0.error = ix_bm_pass_bk0.error;
    track_bk0.skip = ix_bm_pass_bk0.skip;
    track_bk0.entry = ix_bm_pass_bk0.entry;
    track_bk0.tenant = ix_bm_pass_bk0.tenant;
    track_bk0.generation = ix_bm_pass_bk0.generation;
    track_bk0.source = ix_bm_pass_bk0.source;
    track_bk0.rob_slot = ix_bm_pass_bk0.rob_slot;
    track_bk0.key_tenant = ix_bm_pass_bk0.key.tenant;
    track_bk0.tag = ix_bm_pass_bk0.key.tag;
    track_bk0.chain = ix_bm_pass_bk0.chain;
  end

  // BUCKET BANKS
  logic [       Banks-1:0]                   bank_enable_bk0;
  logic [       Banks-1:0][RamAddrWidth-1:0] bank_address_bk0;
  logic [RowDataWidth-1:0]                   row_bk1;

  // The write pins and the address select come from the index stage's flop without reset
  // and the held command, never from the kind, so a row write under way when reset asserts
  // lands whole in every bank at its own row.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_enable_bk0[b] = read_bk0 || write_bk0[b];
      if (ix_update_select_bk0) begin
        bank_address_bk0[b] = upd_command.row[RamAddrWidth-1:0];
      end else begin
        bank_address_bk0[b] = ix_bm_pass_bk0.chain.row[RamAddrWidth-1:0];
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    pac_ram_sp #(
        .DEPTH(BUCKET_ROWS),
        .WIDTH(BankWidth)
    ) u_bank (
        .clk       (clk),
        .enable    (bank_enable_bk0[b]),
        .write     (write_bk0[b]),
        .address   (bank_address_bk0[b]),
        .write_data(upd_row_data[b*BankWidth+:BankWidth]),
        .read_data (row_bk1[b*BankWidth+:BankWidth])
    );
  end

  // BK1 STAGE
  logic     lookup_bk1;
  logic     read_bk1;
  track_t   track_bk1;
  pac_key_t key_bk1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_bk1 <= 1'b0;
      read_bk1   <= 1'b0;
    end else begin
      lookup_bk1 <= lookup_bk0;
      read_bk1   <= read_bk0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_bk0) begin
      track_bk1 <= track_bk0;
    end
    if (read_bk0) begin
      key_bk1 <= ix_bm_pass_bk0.key;
    end
  end

  // CM0 STAGE
  logic                  lookup_cm0;
  logic                  read_cm0;
  track_t                track_cm0;
  pac_key_t              key_cm0;
  pac_rule_t [Slots-1:0] rule_cm0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_cm0 <= 1'b0;
      read_cm0   <= 1'b0;
    end else begin
      lookup_cm0 <= lookup_bk1;
      read_cm0   <= read_bk1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_bk1) begin
      track_cm0 <= track_bk1;
    end
    if (read_bk1) begin
      key_cm0  <= key_bk1;
      rule_cm0 <= row_bk1;
    end
  end

  // COMPARATORS
  logic       [Slots-1:0] match_cm1;
  pac_match_t [Slots-1:0] rank_cm0;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    pac_rule_match u_rule_match (
        .clk         (clk),
        .terms_enable(read_cm0),
        .rule        (rule_cm0[s]),
        .key         (key_cm0),
        .rule_match  (match_cm1[s])
    );

    assign rank_cm0[s].hit = 1'b1;
    assign rank_cm0[s].rule_priority = rule_cm0[s].rule_priority;
    assign rank_cm0[s].rule_index = rule_cm0[s].rule_index;
    assign rank_cm0[s].action = rule_cm0[s].action;
  end

  // CM1 STAGE
  logic                   lookup_cm1;
  logic                   read_cm1;
  track_t                 track_cm1;
  pac_match_t [Slots-1:0] rank_cm1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_cm1 <= 1'b0;
      read_cm1   <= 1'b0;
    end else begin
      lookup_cm1 <= lookup_cm0;
      read_cm1   <= read_cm0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_cm0) begin
      track_cm1 <= track_cm0;
    end
    if (read_cm0) begin
      rank_cm1 <= rank_cm0;
    end
  end

  // CM2 STAGE
  logic                   lookup_cm2;
  logic                   read_cm2;
  track_t                 track_cm2;
  logic       [Slots-1:0] match_cm2;
  pac_match_t [Slots-1:0] rank_cm2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_cm2 <= 1'b0;
      read_cm2   <= 1'b0;
    end else begin
      lookup_cm2 <= lookup_cm1;
      read_cm2   <= read_cm1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_cm1) begin
      track_cm2 <= track_cm1;
    end
    if (read_cm1) begin
      match_cm2 <= match_cm1;
      rank_cm2  <= rank_cm1;
    end
  end

  // FIRST MATCH IN SLOT ORDER
  logic       [Slots-1:0] first_cm2;
  pac_match_t             bucket_cm2;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      first_cm2[s] = match_cm2[s];
      for (int lower = 0; lower < s; lower++) begin
        first_cm2[s] = first_cm2[s] && !match_cm2[lower];
      end
    end
    bucket_cm2 = '0;
    for (int s = 0; s < Slots; s++) begin
      bucket_cm2 = bucket_cm2 | (rank_cm2[s] & {$bits(pac_match_t) {first_cm2[s]}});
    end
  end

  // RS0 STAGE
  logic       lookup_rs0;
  logic       read_rs0;
  track_t     track_rs0;
  pac_match_t bucket_rs0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_rs0 <= 1'b0;
      read_rs0   <= 1'b0;
    end else begin
      lookup_rs0 <= lookup_cm2;
      read_rs0   <= read_cm2;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_cm2) begin
      track_rs0 <= track_cm2;
    end
    if (read_cm2) begin
      bucket_rs0 <= bucket_cm2;
    end
  end

  // SPILL MERGE
  // A first pass takes the spill best from the table, a next pass the one
  // it carries in its context.
  pac_match_t spill_rs0;
  pac_match_t merged_rs0;

  always_comb begin
    if (track_rs0.first) begin
      spill_rs0 = spill_bm_match_rs0;
    end else begin
      spill_rs0 = track_rs0.chain.spill;
    end
    merged_rs0 = pac_outranks(spill_rs0, bucket_rs0) ? spill_rs0 : bucket_rs0;
  end

  // OUTCOME
  logic          bucket_hit_rs0;
  logic          recirculate_rs0;
  pac_status_e   status_rs0;
  pac_match_t    winner_rs0;
  pac_context_t  chain_rs0;
  pac_result_t   result_rs0;
  pac_complete_t complete_rs0;

  assign bucket_hit_rs0 = read_rs0 && bucket_rs0.hit;

  always_comb begin
    recirculate_rs0 = 1'b0;
    winner_rs0 = '0;
    if (track_rs0.disabled) begin
      status_rs0 = StatusDisabled;
    end else if (track_rs0.error) begin
      status_rs0 = StatusError;
    end else if (bucket_hit_rs0) begin
      status_rs0 = StatusHit;
      winner_rs0 = merged_rs0;
    end else if (track_rs0.skip || (track_rs0.chain.rows_left == '0)) begin
      status_rs0 = spill_rs0.hit ? StatusHit : StatusMiss;
      winner_rs0 = spill_rs0.hit ? spill_rs0 : '0;
    end else begin
      status_rs0 = StatusMiss;
      recirculate_rs0 = 1'b1;
    end
  end

  always_comb begin
    chain_rs0 = track_rs0.chain;
    if (recirculate_rs0) begin
      chain_rs0.row = track_rs0.chain.row + RowWidth'(1);
      chain_rs0.rows_left = track_rs0.chain.rows_left - RowsLeftWidth'(1);
      chain_rs0.spill = spill_rs0;
    end
  end

  always_comb begin
    result_rs0.pad = '0;
    result_rs0.status = status_rs0;
    result_rs0.source = track_rs0.source;
    result_rs0.tenant = track_rs0.key_tenant;
    result_rs0.rule_priority = winner_rs0.rule_priority;
    result_rs0.rule_index = ResultIndexWidth'(winner_rs0.rule_index);
    result_rs0.action = winner_rs0.action;
    result_rs0.tag = track_rs0.tag;
  end

  always_comb begin
    complete_rs0.valid = lookup_rs0;
    complete_rs0.recirculate = recirculate_rs0;
    complete_rs0.entry = track_rs0.entry;
    complete_rs0.tenant = track_rs0.tenant;
    complete_rs0.generation = track_rs0.generation;
    complete_rs0.source = track_rs0.source;
    complete_rs0.rob_slot = track_rs0.rob_slot;
    complete_rs0.chain = chain_rs0;
    complete_rs0.result = result_rs0;
  end

  // RB0 OUTPUT
  logic          complete_valid_rb0;
  logic          complete_recirculate_rb0;
  pac_complete_t complete_data_rb0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_valid_rb0 <= 1'b0;
      complete_recirculate_rb0 <= 1'b0;
    end else begin
      complete_valid_rb0 <= lookup_rs0;
      complete_recirculate_rb0 <= lookup_rs0 && recirculate_rs0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_rs0) begin
      complete_data_rb0 <= complete_rs0;
    end
  end

  always_comb begin
    bm_complete_rb0 = complete_data_rb0;
    bm_complete_rb0.valid = complete_valid_rb0;
    bm_complete_rb0.recirculate = complete_recirculate_rb0;
  end

  // Fields this unit never reads
  logic unused_fields;
  assign unused_fields = ^{ix_bm_pass_bk0.index_address,
                           upd_command.tenant,
                           upd_command.index_address,
                           upd_command.index_entry,
                           upd_command.spill_entry,
                           spill_bm_valid_rs0,
                           spill_bm_entry_rs0,
                           complete_data_rb0.valid,
                           complete_data_rb0.recirculate,
                           winner_rs0.hit};

endmodule
