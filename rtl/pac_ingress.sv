// Key ingress: per-source register slices and round robin admission into the key buffer.
module pac_ingress
  import pac_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic            [    Sources-1:0]                    key_tvalid,
    output logic            [    Sources-1:0]                    key_tready,
    input  logic            [    Sources-1:0][KeyTdataWidth-1:0] key_tdata,
    input  logic            [    Tenants-1:0]                    kb_ig_budget_ok,
    input  logic            [    Sources-1:0]                    rob_ig_full,
    input  logic            [    Sources-1:0][ RobSlotWidth-1:0] rob_ig_tail,
    output logic                                                 ig_kb_push_ig1,
    output pac_stored_key_t                                      ig_kb_key_ig1,
    output logic                                                 ig_rob_alloc_ig1,
    output logic            [SourceWidth-1:0]                    ig_rob_source_ig1,
    output logic            [    Tenants-1:0]                    ig_regs_stall
);

  // PORT SLICES
  logic     [Sources-1:0] head_valid_ig1;
  pac_key_t [Sources-1:0] head_key_ig1;
  logic     [Sources-1:0] head_pop_ig1;

  for (genvar source = 0; source < Sources; source++) begin : g_source
    pac_skid_buffer #(
        .WIDTH(KeyWidth)
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (key_tvalid[source]),
        .in_ready (key_tready[source]),
        .in_data  (key_tdata[source][KeyWidth-1:0]),
        .out_valid(head_valid_ig1[source]),
        .out_ready(head_pop_ig1[source]),
        .out_data (head_key_ig1[source])
    );
  end

  // The bits above the key are ignored.
  logic [Sources-1:0][KeyTdataWidth-KeyWidth-1:0] unused_tdata_bits;

  for (genvar source = 0; source < Sources; source++) begin : g_unused
    assign unused_tdata_bits[source] = key_tdata[source][KeyTdataWidth-1:KeyWidth];
  end

  // ADMISSION
  logic [Sources-1:0] head_budget_ok_ig1;
  logic [Sources-1:0] admissible_ig1;
  logic [Sources-1:0] grant_ig1;
  logic               grant_valid_ig1;

  for (genvar source = 0; source < Sources; source++) begin : g_admit
    assign head_budget_ok_ig1[source] = kb_ig_budget_ok[head_key_ig1[source].tenant];
    assign admissible_ig1[source] = head_valid_ig1[source] && head_budget_ok_ig1[source]
        && !rob_ig_full[source];
  end

  pac_rr_arbiter #(
      .N(Sources)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (admissible_ig1),
      .advance    (1'b1),
      .grant      (grant_ig1),
      .grant_valid(grant_valid_ig1)
  );

  assign head_pop_ig1 = grant_ig1;

  // WINNER
  logic     [ SourceWidth-1:0] winner_source_ig1;
  logic     [RobSlotWidth-1:0] winner_slot_ig1;
  pac_key_t                    winner_key_ig1;

  always_comb begin
    winner_source_ig1 = '0;
    winner_slot_ig1   = '0;
    winner_key_ig1    = '0;
    for (int source = 0; source < Sources; source++) begin
      winner_source_ig1 |= {SourceWidth{grant_ig1[source]}} & SourceWidth'(source);
      winner_slot_ig1 |= {RobSlotWidth{grant_ig1[source]}} & rob_ig_tail[source];
      winner_key_ig1 |= {KeyWidth{grant_ig1[source]}} & head_key_ig1[source];
    end
  end

  assign ig_kb_push_ig1         = grant_valid_ig1;
  assign ig_kb_key_ig1.source   = winner_source_ig1;
  assign ig_kb_key_ig1.rob_slot = winner_slot_ig1;
  assign ig_kb_key_ig1.key      = winner_key_ig1;
  assign ig_rob_alloc_ig1       = grant_valid_ig1;
  assign ig_rob_source_ig1      = winner_source_ig1;

  // BUDGET STALLS
  always_comb begin
    ig_regs_stall = '0;
    for (int source = 0; source < Sources; source++) begin
      if (head_valid_ig1[source] && !head_budget_ok_ig1[source]) begin
        ig_regs_stall[head_key_ig1[source].tenant] = 1'b1;
      end
    end
  end

endmodule
