// Index address of a first pass from the tenant's active epoch set.
module pac_key_select
  import pac_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  pac_tenant_cfg_t [Tenants-1:0]      regs_tenant_cfg,
    input  pac_epoch_cfg_t  [Tenants-1:0][1:0] regs_epoch_cfg,
    input  logic            [Tenants-1:0]      regs_active_epoch,
    input  pac_pass_t                          kb_ks_pass_ks0,
    output pac_pass_t                          ks_pass_ix0,
    output logic                               ks_update_select_ix0
);

  // KS0 TENANT CONFIGURATION
  logic                                first_ks0;
  logic                                occupied_ks0;
  logic                                epoch_ks0;
  pac_epoch_cfg_t                      epoch_cfg_ks0;
  logic                                enable_ks0;
  logic           [IndexAddrWidth-1:0] mask_ks0;

  assign first_ks0 = kb_ks_pass_ks0.kind == PassFirst;
  assign occupied_ks0 = kb_ks_pass_ks0.kind != PassNone;
  assign epoch_ks0 = regs_active_epoch[kb_ks_pass_ks0.tenant];
  assign epoch_cfg_ks0 = regs_epoch_cfg[kb_ks_pass_ks0.tenant][epoch_ks0];
  assign enable_ks0 = regs_tenant_cfg[kb_ks_pass_ks0.tenant].enable;

  assign mask_ks0 = ~({IndexAddrWidth{1'b1}} << epoch_cfg_ks0.width);

  // KS1 REGISTERS
  pac_pass_kind_e                                               kind_ks1;
  pac_pass_t                                                    pass_ks1;
  logic                                                         epoch_ks1;
  logic                                                         disabled_ks1;
  logic                                                         error_ks1;
  logic           [IndexAddrWidth-1:0]                          base_ks1;
  logic           [IndexAddrWidth-1:0]                          mask_ks1;
  logic           [    SelectBits-1:0][SelectPositionWidth-1:0] position_ks1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_ks1 <= PassNone;
    end else begin
      kind_ks1 <= kb_ks_pass_ks0.kind;
    end
  end

  always_ff @(posedge clk) begin
    if (occupied_ks0) begin
      pass_ks1 <= kb_ks_pass_ks0;
    end
  end

  always_ff @(posedge clk) begin
    if (first_ks0) begin
      epoch_ks1 <= epoch_ks0;
      disabled_ks1 <= !enable_ks0;
      error_ks1 <= enable_ks0 && !epoch_cfg_ks0.valid;
      base_ks1 <= epoch_cfg_ks0.base;
      mask_ks1 <= mask_ks0;
      position_ks1 <= epoch_cfg_ks0.position;
    end
  end

  // KS1 BIT SELECTION
  logic                           first_ks1;
  logic                           occupied_ks1;
  logic      [   SelectSpace-1:0] vector_ks1;
  logic      [    SelectBits-1:0] selected_ks1;
  logic      [IndexAddrWidth-1:0] index_address_ks1;
  pac_pass_t                      pass_next_ks1;

  assign first_ks1 = kind_ks1 == PassFirst;
  assign occupied_ks1 = kind_ks1 != PassNone;
  assign vector_ks1 = {pass_ks1.key.src_addr, pass_ks1.key.dst_addr};

  always_comb begin
    for (int select = 0; select < SelectBits; select++) begin
      selected_ks1[select] = vector_ks1[position_ks1[select]];
    end
  end

  assign index_address_ks1 = base_ks1 | (selected_ks1 & mask_ks1);

  always_comb begin
    pass_next_ks1 = pass_ks1;
    if (first_ks1) begin
      pass_next_ks1.disabled = disabled_ks1;
      pass_next_ks1.error = error_ks1;
      pass_next_ks1.skip = 1'b0;
      pass_next_ks1.index_address = index_address_ks1;
      pass_next_ks1.chain.epoch = epoch_ks1;
    end
  end

  // IX0 OUTPUT REGISTERS
  pac_pass_kind_e kind_ix0;
  pac_pass_t      pass_ix0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_ix0 <= PassNone;
    end else begin
      kind_ix0 <= kind_ks1;
    end
  end

  always_ff @(posedge clk) begin
    if (occupied_ks1) begin
      pass_ix0 <= pass_next_ks1;
    end
  end

  // The index address select has no reset, because a reset in mid-cycle must not move the
  // address of an index write. It is loaded every cycle and is known one edge into reset.
  always_ff @(posedge clk) begin
    ks_update_select_ix0 <= kind_ks1 == PassUpdate;
  end

  always_comb begin
    ks_pass_ix0 = pass_ix0;
    ks_pass_ix0.kind = kind_ix0;
  end

endmodule
