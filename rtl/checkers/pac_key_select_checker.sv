// Assertions on key selection.
module pac_key_select_checker
  import pac_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input pac_tenant_cfg_t [Tenants-1:0]      regs_tenant_cfg,
    input pac_epoch_cfg_t  [Tenants-1:0][1:0] regs_epoch_cfg,
    input logic            [Tenants-1:0]      regs_active_epoch,
    input pac_pass_t                          kb_ks_pass_ks0,
    input pac_pass_t                          ks_pass_ix0,
    input logic                               ks_update_select_ix0
);

  localparam int Last = Ks0ToIx0 - 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW PIPELINE
  // The slot and its tenant's configuration are captured at KS0 and moved
  // along to IX0, so the checks compare with what the pass saw at key select.
  logic                                epoch_ks0;
  logic           [      Ks0ToIx0-1:0] history_q;
  pac_pass_t      [      Ks0ToIx0-1:0] pass_q;
  logic           [      Ks0ToIx0-1:0] epoch_q;
  logic           [      Ks0ToIx0-1:0] enable_q;
  pac_epoch_cfg_t [      Ks0ToIx0-1:0] cfg_q;
  pac_pass_t                           sent_ix0;
  pac_epoch_cfg_t                      cfg_ix0;
  logic                                settled_ix0;
  logic                                first_ix0;
  logic                                addressed_ix0;
  logic           [   SelectSpace-1:0] vector_ix0;
  logic           [IndexAddrWidth-1:0] region_mask_ix0;
  logic           [IndexAddrWidth-1:0] selected_ix0;

  assign epoch_ks0 = regs_active_epoch[kb_ks_pass_ks0.tenant];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q[0] <= 1'b1;
      for (int stage = 1; stage < Ks0ToIx0; stage++) begin
        history_q[stage] <= history_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pass_q[0] <= kb_ks_pass_ks0;
    epoch_q[0] <= epoch_ks0;
    enable_q[0] <= regs_tenant_cfg[kb_ks_pass_ks0.tenant].enable;
    cfg_q[0] <= regs_epoch_cfg[kb_ks_pass_ks0.tenant][epoch_ks0];
    for (int stage = 1; stage < Ks0ToIx0; stage++) begin
      pass_q[stage] <= pass_q[stage-1];
      epoch_q[stage] <= epoch_q[stage-1];
      enable_q[stage] <= enable_q[stage-1];
      cfg_q[stage] <= cfg_q[stage-1];
    end
  end

  assign settled_ix0 = history_q[Last];
  assign sent_ix0 = pass_q[Last];
  assign cfg_ix0 = cfg_q[Last];
  assign first_ix0 = ks_pass_ix0.kind == PassFirst;
  assign addressed_ix0 = settled_ix0 && first_ix0 && !ks_pass_ix0.disabled && !ks_pass_ix0.error;
  assign vector_ix0 = {ks_pass_ix0.key.src_addr, ks_pass_ix0.key.dst_addr};

  always_comb begin
    for (int bit_index = 0; bit_index < IndexAddrWidth; bit_index++) begin
      region_mask_ix0[bit_index] = bit_index < int'(cfg_ix0.width);
      selected_ix0[bit_index] = vector_ix0[cfg_ix0.position[bit_index]];
    end
  end

  // SLOT FLOW
  a_kind_known :
  assert property (!$isunknown(ks_pass_ix0.kind))
  else $error("ks_pass_ix0.kind unknown");

  a_kind_latency :
  assert property (settled_ix0 |-> ks_pass_ix0.kind == sent_ix0.kind)
  else $error("ks_pass_ix0.kind does not follow kb_ks_pass_ks0 by %0d cycles", Ks0ToIx0);

  a_other_unchanged :
  assert property (settled_ix0 && (ks_pass_ix0.kind == PassNext || ks_pass_ix0.kind == PassUpdate)
                   |-> ks_pass_ix0 == sent_ix0)
  else $error("next pass or update marker changed in key selection");

  // The select has no reset, so it can differ from the kind until the first edge
  a_update_select :
  assert property (history_q[0] |-> ks_update_select_ix0 == (ks_pass_ix0.kind == PassUpdate))
  else $error("ks_update_select_ix0 %b with slot kind %0d", ks_update_select_ix0, ks_pass_ix0.kind);

  // FIRST PASSES
  a_first_fields :
  assert property (settled_ix0 && first_ix0 |-> ks_pass_ix0.key == sent_ix0.key
                   && ks_pass_ix0.entry == sent_ix0.entry && ks_pass_ix0.tenant == sent_ix0.tenant)
  else $error("first pass lost its key, entry or tenant in key selection");

  a_first_epoch :
  assert property (settled_ix0 && first_ix0 |-> ks_pass_ix0.chain.epoch == epoch_q[Last])
  else
    $error(
        "first pass epoch %0b, tenant active epoch was %0b", ks_pass_ix0.chain.epoch, epoch_q[Last]
    );

  a_first_disabled :
  assert property (settled_ix0 && first_ix0 |-> ks_pass_ix0.disabled == !enable_q[Last])
  else
    $error(
        "first pass disabled flag %0b, tenant enable was %0b", ks_pass_ix0.disabled, enable_q[Last]
    );

  a_first_error :
  assert property (settled_ix0 && first_ix0
                   |-> ks_pass_ix0.error == (enable_q[Last] && !cfg_ix0.valid))
  else
    $error("first pass error flag %0b with active set valid %0b", ks_pass_ix0.error, cfg_ix0.valid);

  a_first_flags_clear :
  assert property (first_ix0 |-> !ks_pass_ix0.skip && !(ks_pass_ix0.disabled && ks_pass_ix0.error))
  else $error("first pass leaves key selection with skip, or with both disabled and error");

  a_first_in_region :
  assert property (addressed_ix0 |-> (ks_pass_ix0.index_address & ~region_mask_ix0) == cfg_ix0.base)
  else
    $error(
        "index address %h outside region base %h width %0d",
        ks_pass_ix0.index_address,
        cfg_ix0.base,
        cfg_ix0.width
    );

  a_first_selected :
  assert property (addressed_ix0 |-> (ks_pass_ix0.index_address & region_mask_ix0)
                                     == (selected_ix0 & region_mask_ix0))
  else $error("index address %h does not hold the selected key bits", ks_pass_ix0.index_address);

endmodule

bind pac_key_select pac_key_select_checker u_checker (.*);
