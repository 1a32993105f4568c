// Key ingress: per-source register slices and round robin admission into the key buffer.
module pac_ingress
  import pac_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic            [    Sources-1:0]                    key_tvalid,
    output logic            [    Sources-1:0]                    key_tready,
    input  logic            [    Sources-1:0][KeyTdataWidth-1:0] key_tdata,
    input  logic            [    Tenants-1:0]                    kb_ig_ordinary_ok,
    input  logic            [    Sources-1:0]                    kb_ig_headroom_free,
    input  logic            [    Tenants-1:0]                    kb_ig_headroom_ok,
    input  logic            [    Sources-1:0]                    rob_ig_full,
    input  logic            [    Sources-1:0][ RobSlotWidth-1:0] rob_ig_tail,
    output logic                                                 ig_kb_push_ig1,
    output pac_stored_key_t                                      ig_kb_key_ig1,
    output logic            [    Tenants-1:0]                    ig_kb_tenant_push_ig1,
    output logic                                                 ig_kb_headroom_ig1,
    output logic                                                 ig_rob_alloc_ig1,
    output logic            [SourceWidth-1:0]                    ig_rob_source_ig1,
    output logic            [    Tenants-1:0]                    ig_regs_stall
);

  // PORT SLICES
  // Each slice also holds the tenant of its keys decoded to one bit per tenant,
  // so the admission lookup and the one-hot push start from registers.
  localparam int SliceWidth = Tenants + KeyWidth;

  logic     [Sources-1:0]                 head_valid_ig1;
  pac_key_t [Sources-1:0]                 head_key_ig1;
  logic     [Sources-1:0][   Tenants-1:0] head_tenant_ig1;
  logic     [Sources-1:0]                 head_pop_ig1;
  logic     [Sources-1:0][SliceWidth-1:0] slice_in;
  logic     [Sources-1:0][SliceWidth-1:0] slice_out;

  for (genvar source = 0; source < Sources; source++) begin : g_source
    pac_key_t port_key;

    assign port_key = pac_key_t'(key_tdata[source][KeyWidth-1:0]);
    assign slice_in[source] = {Tenants'(1) << port_key.tenant, port_key};

    pac_skid_buffer #(
        .WIDTH(SliceWidth)
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (key_tvalid[source]),
        .in_ready (key_tready[source]),
        .in_data  (slice_in[source]),
        .out_valid(head_valid_ig1[source]),
        .out_ready(head_pop_ig1[source]),
        .out_data (slice_out[source])
    );

    assign head_key_ig1[source]    = pac_key_t'(slice_out[source][KeyWidth-1:0]);
    assign head_tenant_ig1[source] = slice_out[source][SliceWidth-1:KeyWidth];
  end

  // The bits above the key are ignored.
  logic [Sources-1:0][KeyTdataWidth-KeyWidth-1:0] unused_tdata_bits;

  for (genvar source = 0; source < Sources; source++) begin : g_unused
    assign unused_tdata_bits[source] = key_tdata[source][KeyTdataWidth-1:KeyWidth];
  end

  // ADMISSION
  // A head key is admissible when its tenant can take an ordinary entry, or its
  // source has a free headroom entry and its tenant room for another headroom key.
  // The one-hot push to the key buffer is a single select after the grant.
  logic [Sources-1:0] head_ordinary_ig1;
  logic [Sources-1:0] head_headroom_ig1;
  logic [Sources-1:0] head_blocked_ig1;
  logic [Sources-1:0] admissible_ig1;
  logic [Sources-1:0] grant_ig1;
  logic               grant_valid_ig1;

  for (genvar source = 0; source < Sources; source++) begin : g_admit
    assign head_ordinary_ig1[source] = (head_tenant_ig1[source] & kb_ig_ordinary_ok) != '0;
    assign head_headroom_ig1[source] = kb_ig_headroom_free[source]
        && (head_tenant_ig1[source] & kb_ig_headroom_ok) != '0;
    assign head_blocked_ig1[source] = head_valid_ig1[source] && !head_ordinary_ig1[source]
        && !head_headroom_ig1[source];
    assign admissible_ig1[source] = head_valid_ig1[source] && !rob_ig_full[source]
        && (head_ordinary_ig1[source] || head_headroom_ig1[source]);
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
  logic     [     Tenants-1:0] winner_tenant_ig1;
  logic                        winner_headroom_ig1;

  always_comb begin
    winner_source_ig1   = '0;
    winner_slot_ig1     = '0;
    winner_key_ig1      = '0;
    winner_tenant_ig1   = '0;
    winner_headroom_ig1 = 1'b0;
    for (int source = 0; source < Sources; source++) begin
      winner_source_ig1 |= {SourceWidth{grant_ig1[source]}} & SourceWidth'(source);
      winner_slot_ig1 |= {RobSlotWidth{grant_ig1[source]}} & rob_ig_tail[source];
      winner_key_ig1 |= {KeyWidth{grant_ig1[source]}} & head_key_ig1[source];
      winner_tenant_ig1 |= {Tenants{grant_ig1[source]}} & head_tenant_ig1[source];
      winner_headroom_ig1 |= grant_ig1[source] && !head_ordinary_ig1[source];
    end
  end

  assign ig_kb_push_ig1         = grant_valid_ig1;
  assign ig_kb_key_ig1.source   = winner_source_ig1;
  assign ig_kb_key_ig1.rob_slot = winner_slot_ig1;
  assign ig_kb_key_ig1.key      = winner_key_ig1;
  assign ig_kb_tenant_push_ig1  = winner_tenant_ig1;
  assign ig_kb_headroom_ig1     = winner_headroom_ig1;
  assign ig_rob_alloc_ig1       = grant_valid_ig1;
  assign ig_rob_source_ig1      = winner_source_ig1;

  // STALLS
  // A head key that can take neither an ordinary nor a headroom entry counts
  // against its tenant. A key held only by the reorder buffer does not.
  always_comb begin
    ig_regs_stall = '0;
    for (int source = 0; source < Sources; source++) begin
      ig_regs_stall |= {Tenants{head_blocked_ig1[source]}} & head_tenant_ig1[source];
    end
  end

endmodule
