// Assertions on the register block.
module pac_regs_checker
  import pac_pkg::*;
#(
    parameter int INDEX_DEPTH = 65536
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic            [  AxilAddrWidth-1:0]      s_axil_awaddr,
    input logic                                       s_axil_awvalid,
    input logic                                       s_axil_awready,
    input logic            [  AxilDataWidth-1:0]      s_axil_wdata,
    input logic            [AxilDataWidth/8-1:0]      s_axil_wstrb,
    input logic                                       s_axil_wvalid,
    input logic                                       s_axil_wready,
    input logic            [                1:0]      s_axil_bresp,
    input logic                                       s_axil_bvalid,
    input logic                                       s_axil_bready,
    input logic            [  AxilAddrWidth-1:0]      s_axil_araddr,
    input logic                                       s_axil_arvalid,
    input logic                                       s_axil_arready,
    input logic            [  AxilDataWidth-1:0]      s_axil_rdata,
    input logic            [                1:0]      s_axil_rresp,
    input logic                                       s_axil_rvalid,
    input logic                                       s_axil_rready,
    input logic                                       irq,
    input pac_tenant_cfg_t [        Tenants-1:0]      regs_tenant_cfg,
    input pac_epoch_cfg_t  [        Tenants-1:0][1:0] regs_epoch_cfg,
    input logic            [       GapWidth-1:0]      regs_update_gap,
    input logic            [        ErrBits-1:0]      err_status_q,
    input logic            [        ErrBits-1:0]      irq_enable_q,
    input logic            [        ErrBits-1:0]      err_set,
    input logic            [               10:0]      reserve_sum_q,
    input logic            [        Tenants-1:0]      kb_regs_empty,
    input logic            [    BudgetWidth-1:0]      kb_regs_shared_free,
    input logic            [    BudgetWidth-1:0]      kb_regs_headroom_held,
    input logic                                       aw_held_q,
    input logic                                       w_held_q,
    input logic                                       commit_wr1
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic [IndexAddrWidth-1:0] region_mask(
      input logic [IndexWidthFieldWidth-1:0] width);
    logic [IndexAddrWidth-1:0] mask;
    for (int bit_index = 0; bit_index < IndexAddrWidth; bit_index++) begin
      mask[bit_index] = bit_index >= int'(width);
    end
    return mask;
  endfunction

  // CONFIGURATION INVARIANTS
  logic [       10:0]      reserve_total;
  logic                    budget_ok;
  logic                    weights_ok;
  logic [Tenants-1:0][1:0] set_ok;
  logic                    sets_disjoint;

  always_comb begin
    reserve_total = '0;
    budget_ok = 1'b1;
    weights_ok = 1'b1;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      reserve_total = reserve_total + 11'(regs_tenant_cfg[tenant].reserve);
      budget_ok = budget_ok && int'(regs_tenant_cfg[tenant].limit) >= LimitMin
          && int'(regs_tenant_cfg[tenant].limit) <= LimitMax
          && int'(regs_tenant_cfg[tenant].reserve) >= ReserveMin
          && regs_tenant_cfg[tenant].reserve <= regs_tenant_cfg[tenant].limit
          && regs_tenant_cfg[tenant].xoff_level < regs_tenant_cfg[tenant].limit
          && regs_tenant_cfg[tenant].xoff_level < regs_tenant_cfg[tenant].reserve;
      weights_ok = weights_ok && regs_tenant_cfg[tenant].weight != '0;
    end
  end

  logic [2*Tenants-1:0]                     set_valid;
  logic [2*Tenants-1:0][IndexAddrWidth-1:0] set_base;
  logic [2*Tenants-1:0][IndexAddrWidth-1:0] set_mask;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        set_valid[2*tenant+epoch] = regs_epoch_cfg[tenant][epoch].valid;
        set_base[2*tenant+epoch] = regs_epoch_cfg[tenant][epoch].base;
        set_mask[2*tenant+epoch] = region_mask(regs_epoch_cfg[tenant][epoch].width);
        set_ok[tenant][epoch] = !regs_epoch_cfg[tenant][epoch].valid
            || (int'(regs_epoch_cfg[tenant][epoch].width) >= IndexWidthMin
                && int'(regs_epoch_cfg[tenant][epoch].width) <= IndexWidthMax
                && (regs_epoch_cfg[tenant][epoch].base & ~set_mask[2*tenant+epoch]) == '0
                && int'(regs_epoch_cfg[tenant][epoch].base)
                   + (1 << regs_epoch_cfg[tenant][epoch].width) <= INDEX_DEPTH);
      end
    end
  end

  always_comb begin
    sets_disjoint = 1'b1;
    for (int first = 0; first < 2 * Tenants; first++) begin
      for (int second = first + 1; second < 2 * Tenants; second++) begin
        if (set_valid[first] && set_valid[second]
            && ((set_base[first] ^ set_base[second]) & set_mask[first] & set_mask[second]) == '0)
            begin
          sets_disjoint = 1'b0;
        end
      end
    end
  end

  a_update_gap_range :
  assert property (int'(regs_update_gap) >= UpdateGapMin && int'(regs_update_gap) <= UpdateGapMax)
  else $error("UPDATE_GAP %0d out of range", regs_update_gap);

  a_budget_fields :
  assert property (budget_ok)
  else $error("tenant LIMIT, RESERVE or XOFF_LEVEL out of range");

  a_reserve_sum :
  assert property (reserve_sum_q == reserve_total && int'(reserve_total) <= ReserveSumMax)
  else $error("reserve sum %0d, tracked %0d", reserve_total, reserve_sum_q);

  a_weights :
  assert property (weights_ok)
  else $error("tenant weight zero");

  a_sets_valid :
  assert property (&set_ok)
  else $error("valid epoch set with bad width, alignment or extent");

  a_sets_disjoint :
  assert property (sets_disjoint)
  else $error("two valid epoch sets overlap");

  // RESERVE CHANGES
  // A reserve changes only while its tenant holds no entries. A raise leaves the
  // margin in the free shared entries of the commit cycle after every headroom key
  // held then is counted against them.
  pac_tenant_cfg_t [    Tenants-1:0] tenant_cfg_before;
  logic            [    Tenants-1:0] empty_before;
  logic            [BudgetWidth-1:0] shared_free_before;
  logic            [BudgetWidth-1:0] headroom_held_before;

  always_ff @(posedge clk) begin
    tenant_cfg_before    <= regs_tenant_cfg;
    empty_before         <= kb_regs_empty;
    shared_free_before   <= kb_regs_shared_free;
    headroom_held_before <= kb_regs_headroom_held;
  end

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_reserve
    logic [BudgetWidth-1:0] reserve_now;
    logic [BudgetWidth-1:0] reserve_before;

    assign reserve_now = regs_tenant_cfg[tenant].reserve;
    assign reserve_before = tenant_cfg_before[tenant].reserve;

    a_reserve_change_empty :
    assert property (reserve_now != reserve_before |-> empty_before[tenant])
    else $error("RESERVE of tenant %0d changed while it holds entries", tenant);

    a_reserve_raise_backed :
    assert property (reserve_now > reserve_before |-> int'(reserve_now) - int'(reserve_before)
                     + int'(headroom_held_before) + ReserveRaiseMargin
                     <= int'(shared_free_before))
    else $error("RESERVE of tenant %0d raised past shared_free less the headroom keys", tenant);
  end

  // The free shared count seen by a RESERVE check must already include the pool of
  // the write before.
  a_commits_apart :
  assert property (commit_wr1 |=> !commit_wr1 ##1 !commit_wr1)
  else $error("two writes committed within three cycles");

  // ERRORS
  a_error_kept :
  assert property (##1 ($past(err_set) & ~err_status_q) == '0)
  else $error("error bit lost in the cycle it was set");

  // INTERRUPT
  a_irq :
  assert property (##1 irq == $past(|(err_status_q & irq_enable_q)))
  else $error("irq does not follow ERR_STATUS and IRQ_ENABLE");

  // RESET
  // Checked from the second cycle of reset, because a reset that is low from
  // time zero reaches the flops only at the first clock edge in simulation.
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready
                   && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("AXI4-Lite port or irq active in reset");

  // AXI4-LITE, SLAVE RULES
  a_bvalid_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("write response dropped or changed before bready");

  a_rvalid_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("read response dropped or changed before rready");

  a_bvalid_after_both :
  assert property (s_axil_bvalid |-> aw_held_q && w_held_q)
  else $error("write response before address and data");

  a_response_known :
  assert property (!$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq}
  ))
  else $error("AXI4-Lite control output unknown");

  a_response_codes :
  assert property ((s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10})
                   and (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10}))
  else $error("response code other than OKAY or SLVERR");

  // AXI4-LITE, MASTER RULES
  a_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("write address dropped or changed before awready");

  a_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else $error("write data dropped or changed before wready");

  a_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else $error("read address dropped or changed before arready");

endmodule

bind pac_regs pac_regs_checker #(.INDEX_DEPTH(INDEX_DEPTH)) u_checker (.*);
