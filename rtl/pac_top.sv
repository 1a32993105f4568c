// Potomac-ACL classification engine top level.
module pac_top
  import pac_pkg::*;
#(
  parameter int BUCKET_ROWS = 4096,
  parameter int INDEX_DEPTH = 65536,
  parameter int ROB_SLOTS = RobSlots
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // KEY SOURCES
  input  logic [Sources-1:0]                   key_tvalid,
  output logic [Sources-1:0]                   key_tready,
  input  logic [Sources-1:0][KeyTdataWidth-1:0] key_tdata,
  output logic [Tenants-1:0]                   key_xoff,

  // RESULTS
  output logic                                 result_tvalid,
  input  logic                                 result_tready,
  output logic [ResultWidth-1:0]               result_tdata,

  // UPDATE COMMANDS
  input  logic                                 update_tvalid,
  output logic                                 update_tready,
  input  logic [UpdateDataWidth-1:0]           update_tdata,
  input  logic                                 update_tlast,
  input  logic                                 update_tuser,

  // AXI4-LITE
  input  logic [AxilAddrWidth-1:0]             s_axil_awaddr,
  input  logic                                 s_axil_awvalid,
  output logic                                 s_axil_awready,
  input  logic [AxilDataWidth-1:0]             s_axil_wdata,
  input  logic [AxilDataWidth/8-1:0]           s_axil_wstrb,
  input  logic                                 s_axil_wvalid,
  output logic                                 s_axil_wready,
  output logic [1:0]                           s_axil_bresp,
  output logic                                 s_axil_bvalid,
  input  logic                                 s_axil_bready,
  input  logic [AxilAddrWidth-1:0]             s_axil_araddr,
  input  logic                                 s_axil_arvalid,
  output logic                                 s_axil_arready,
  output logic [AxilDataWidth-1:0]             s_axil_rdata,
  output logic [1:0]                           s_axil_rresp,
  output logic                                 s_axil_rvalid,
  input  logic                                 s_axil_rready,

  output logic                                 irq
);

  // RESET
  logic rst_n_sync;

  pac_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_n_sync(rst_n_sync)
  );

  // CONFIGURATION
  pac_tenant_cfg_t [Tenants-1:0]         regs_tenant_cfg;
  pac_epoch_cfg_t  [Tenants-1:0][1:0]    regs_epoch_cfg;
  logic            [Tenants-1:0]         regs_active_epoch;
  logic            [GapWidth-1:0]        regs_update_gap;

  // COUNTER READS
  logic            [TenantWidth-1:0]     regs_counters_tenant_rd1;
  logic            [$clog2(CountKinds)-1:0] regs_counters_kind_rd1;
  logic                                  regs_counters_high_rd1;
  logic                                  regs_counters_capture_rd1;
  logic            [AxilDataWidth-1:0]   counters_regs_data_rd1;

  // INGRESS TO KEY BUFFER AND REORDER
  logic                                  ig_kb_push_ig1;
  pac_stored_key_t                       ig_kb_key_ig1;
  logic            [Tenants-1:0]         ig_kb_tenant_push_ig1;
  logic                                  ig_kb_headroom_ig1;
  logic            [Tenants-1:0]         kb_ig_ordinary_ok;
  logic            [Sources-1:0]         kb_ig_headroom_free;
  logic            [Tenants-1:0]         kb_ig_headroom_ok;
  logic                                  ig_rob_alloc_ig1;
  logic            [SourceWidth-1:0]     ig_rob_source_ig1;
  logic            [Sources-1:0]         rob_ig_full;
  logic            [Sources-1:0][RobSlotWidth-1:0] rob_ig_tail;
  logic            [Tenants-1:0]         ig_regs_stall;
  logic            [Tenants-1:0]         kb_regs_empty;
  logic            [BudgetWidth-1:0]     kb_regs_shared_free;
  logic            [BudgetWidth-1:0]     kb_regs_headroom_held;
  logic            [BudgetWidth-1:0]     regs_kb_reserve_sum;

  // SCHEDULER
  logic            [Tenants-1:0]         kb_sched_ready_nonempty;
  logic            [Tenants-1:0]         kb_sched_wait_nonempty;
  pac_pass_kind_e                        sched_grant_kind_sc0;
  logic            [TenantWidth-1:0]     sched_grant_tenant_sc0;
  logic                                  sched_grant_generation_sc0;
  logic            [Tenants-1:0]         sched_regs_fence_pending;
  logic            [Tenants-1:0]         sched_regs_flip_pending;
  logic            [Tenants-1:0]         sched_regs_fence_done;
  logic            [Tenants-1:0]         sched_regs_flip_done;

  // UPDATE ENGINE
  logic                                  upd_sched_slot_request;
  logic            [TenantWidth-1:0]     upd_sched_slot_tenant;
  logic                                  sched_upd_slot_grant_sc0;
  logic                                  upd_sched_control_valid;
  pac_control_e                          upd_sched_control_kind;
  logic            [TenantWidth-1:0]     upd_sched_control_tenant;
  logic                                  sched_upd_control_ready;
  pac_update_t                           upd_command;
  logic            [RowDataWidth-1:0]    upd_row_data;
  logic                                  bm_upd_retire;
  logic            [ErrBits-1:0]         upd_regs_error;

  // PIPELINE
  pac_pass_t                             kb_ks_pass_ks0;
  pac_pass_t                             ks_pass_ix0;
  logic                                  ks_update_select_ix0;
  pac_pass_t                             ix_bm_pass_bk0;
  logic                                  ix_update_select_bk0;
  pac_match_t                            spill_bm_match_rs0;
  logic                                  spill_bm_valid_rs0;
  logic            [EntryWidth-1:0]      spill_bm_entry_rs0;
  pac_complete_t                         bm_complete_rb0;

  // INGRESS
  pac_ingress u_ingress (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .key_tvalid           (key_tvalid),
    .key_tready           (key_tready),
    .key_tdata            (key_tdata),
    .kb_ig_ordinary_ok    (kb_ig_ordinary_ok),
    .kb_ig_headroom_free  (kb_ig_headroom_free),
    .kb_ig_headroom_ok    (kb_ig_headroom_ok),
    .rob_ig_full          (rob_ig_full),
    .rob_ig_tail          (rob_ig_tail),
    .ig_kb_push_ig1       (ig_kb_push_ig1),
    .ig_kb_key_ig1        (ig_kb_key_ig1),
    .ig_kb_tenant_push_ig1(ig_kb_tenant_push_ig1),
    .ig_kb_headroom_ig1   (ig_kb_headroom_ig1),
    .ig_rob_alloc_ig1     (ig_rob_alloc_ig1),
    .ig_rob_source_ig1    (ig_rob_source_ig1),
    .ig_regs_stall        (ig_regs_stall)
  );

  // KEY BUFFER
  pac_key_buffer u_key_buffer (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .regs_tenant_cfg           (regs_tenant_cfg),
    .regs_kb_reserve_sum       (regs_kb_reserve_sum),
    .ig_kb_push_ig1            (ig_kb_push_ig1),
    .ig_kb_key_ig1             (ig_kb_key_ig1),
    .ig_kb_tenant_push_ig1     (ig_kb_tenant_push_ig1),
    .ig_kb_headroom_ig1        (ig_kb_headroom_ig1),
    .kb_ig_ordinary_ok         (kb_ig_ordinary_ok),
    .kb_ig_headroom_free       (kb_ig_headroom_free),
    .kb_ig_headroom_ok         (kb_ig_headroom_ok),
    .key_xoff                  (key_xoff),
    .kb_sched_ready_nonempty   (kb_sched_ready_nonempty),
    .kb_sched_wait_nonempty    (kb_sched_wait_nonempty),
    .sched_grant_kind_sc0      (sched_grant_kind_sc0),
    .sched_grant_tenant_sc0    (sched_grant_tenant_sc0),
    .sched_grant_generation_sc0(sched_grant_generation_sc0),
    .kb_ks_pass_ks0            (kb_ks_pass_ks0),
    .bm_complete_rb0           (bm_complete_rb0),
    .kb_regs_empty             (kb_regs_empty),
    .kb_regs_shared_free       (kb_regs_shared_free),
    .kb_regs_headroom_held     (kb_regs_headroom_held)
  );

  // PASS SCHEDULER
  pac_pass_sched u_pass_sched (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .regs_tenant_cfg           (regs_tenant_cfg),
    .regs_update_gap           (regs_update_gap),
    .kb_sched_ready_nonempty   (kb_sched_ready_nonempty),
    .kb_sched_wait_nonempty    (kb_sched_wait_nonempty),
    .upd_sched_slot_request    (upd_sched_slot_request),
    .sched_upd_slot_grant_sc0  (sched_upd_slot_grant_sc0),
    .upd_sched_control_valid   (upd_sched_control_valid),
    .upd_sched_control_kind    (upd_sched_control_kind),
    .upd_sched_control_tenant  (upd_sched_control_tenant),
    .sched_upd_control_ready   (sched_upd_control_ready),
    .bm_complete_rb0           (bm_complete_rb0),
    .sched_grant_kind_sc0      (sched_grant_kind_sc0),
    .sched_grant_tenant_sc0    (sched_grant_tenant_sc0),
    .sched_grant_generation_sc0(sched_grant_generation_sc0),
    .sched_regs_fence_pending  (sched_regs_fence_pending),
    .sched_regs_flip_pending   (sched_regs_flip_pending),
    .sched_regs_fence_done     (sched_regs_fence_done),
    .sched_regs_flip_done      (sched_regs_flip_done)
  );

  // KEY SELECT
  pac_key_select u_key_select (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .regs_tenant_cfg     (regs_tenant_cfg),
    .regs_epoch_cfg      (regs_epoch_cfg),
    .regs_active_epoch   (regs_active_epoch),
    .kb_ks_pass_ks0      (kb_ks_pass_ks0),
    .ks_pass_ix0         (ks_pass_ix0),
    .ks_update_select_ix0(ks_update_select_ix0)
  );

  // INDEX STAGE
  pac_index_stage #(
    .BUCKET_ROWS(BUCKET_ROWS),
    .INDEX_DEPTH(INDEX_DEPTH)
  ) u_index_stage (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .ks_pass_ix0         (ks_pass_ix0),
    .ks_update_select_ix0(ks_update_select_ix0),
    .upd_command         (upd_command),
    .ix_bm_pass_bk0      (ix_bm_pass_bk0),
    .ix_update_select_bk0(ix_update_select_bk0)
  );

  // SPILL TABLE
  pac_spill_table u_spill_table (
    .clk               (clk),
    .rst_n             (rst_n_sync),
    .ks_pass_ix0       (ks_pass_ix0),
    .upd_command       (upd_command),
    .upd_row_data      (upd_row_data),
    .spill_bm_match_rs0(spill_bm_match_rs0),
    .spill_bm_valid_rs0(spill_bm_valid_rs0),
    .spill_bm_entry_rs0(spill_bm_entry_rs0)
  );

  // BUCKET MATCH
  pac_bucket_match #(
    .BUCKET_ROWS(BUCKET_ROWS)
  ) u_bucket_match (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .ix_bm_pass_bk0      (ix_bm_pass_bk0),
    .ix_update_select_bk0(ix_update_select_bk0),
    .upd_command         (upd_command),
    .upd_row_data        (upd_row_data),
    .spill_bm_match_rs0  (spill_bm_match_rs0),
    .spill_bm_valid_rs0  (spill_bm_valid_rs0),
    .spill_bm_entry_rs0  (spill_bm_entry_rs0),
    .bm_upd_retire       (bm_upd_retire),
    .bm_complete_rb0     (bm_complete_rb0)
  );

  // RESULT REORDER
  pac_result_rob #(
    .ROB_SLOTS(ROB_SLOTS)
  ) u_result_rob (
    .clk              (clk),
    .rst_n            (rst_n_sync),
    .ig_rob_alloc_ig1 (ig_rob_alloc_ig1),
    .ig_rob_source_ig1(ig_rob_source_ig1),
    .rob_ig_full      (rob_ig_full),
    .rob_ig_tail      (rob_ig_tail),
    .bm_complete_rb0  (bm_complete_rb0),
    .result_tvalid    (result_tvalid),
    .result_tready    (result_tready),
    .result_tdata     (result_tdata)
  );

  // UPDATE ENGINE
  pac_update_engine #(
    .BUCKET_ROWS(BUCKET_ROWS),
    .INDEX_DEPTH(INDEX_DEPTH)
  ) u_update_engine (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .update_tvalid           (update_tvalid),
    .update_tready           (update_tready),
    .update_tdata            (update_tdata),
    .update_tlast            (update_tlast),
    .update_tuser            (update_tuser),
    .regs_epoch_cfg          (regs_epoch_cfg),
    .upd_sched_slot_request  (upd_sched_slot_request),
    .upd_sched_slot_tenant   (upd_sched_slot_tenant),
    .sched_upd_slot_grant_sc0(sched_upd_slot_grant_sc0),
    .upd_sched_control_valid (upd_sched_control_valid),
    .upd_sched_control_kind  (upd_sched_control_kind),
    .upd_sched_control_tenant(upd_sched_control_tenant),
    .sched_upd_control_ready (sched_upd_control_ready),
    .bm_upd_retire           (bm_upd_retire),
    .upd_command             (upd_command),
    .upd_row_data            (upd_row_data),
    .upd_regs_error          (upd_regs_error)
  );

  // REGISTERS
  pac_regs #(
    .BUCKET_ROWS(BUCKET_ROWS),
    .INDEX_DEPTH(INDEX_DEPTH)
  ) u_regs (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .s_axil_awaddr             (s_axil_awaddr),
    .s_axil_awvalid            (s_axil_awvalid),
    .s_axil_awready            (s_axil_awready),
    .s_axil_wdata              (s_axil_wdata),
    .s_axil_wstrb              (s_axil_wstrb),
    .s_axil_wvalid             (s_axil_wvalid),
    .s_axil_wready             (s_axil_wready),
    .s_axil_bresp              (s_axil_bresp),
    .s_axil_bvalid             (s_axil_bvalid),
    .s_axil_bready             (s_axil_bready),
    .s_axil_araddr             (s_axil_araddr),
    .s_axil_arvalid            (s_axil_arvalid),
    .s_axil_arready            (s_axil_arready),
    .s_axil_rdata              (s_axil_rdata),
    .s_axil_rresp              (s_axil_rresp),
    .s_axil_rvalid             (s_axil_rvalid),
    .s_axil_rready             (s_axil_rready),
    .irq                       (irq),
    .regs_tenant_cfg           (regs_tenant_cfg),
    .regs_kb_reserve_sum       (regs_kb_reserve_sum),
    .regs_epoch_cfg            (regs_epoch_cfg),
    .regs_active_epoch         (regs_active_epoch),
    .regs_update_gap           (regs_update_gap),
    .sched_regs_fence_pending  (sched_regs_fence_pending),
    .sched_regs_flip_pending   (sched_regs_flip_pending),
    .sched_regs_fence_done     (sched_regs_fence_done),
    .sched_regs_flip_done      (sched_regs_flip_done),
    .kb_regs_empty             (kb_regs_empty),
    .kb_regs_shared_free       (kb_regs_shared_free),
    .kb_regs_headroom_held     (kb_regs_headroom_held),
    .key_xoff                  (key_xoff),
    .bm_complete_rb0           (bm_complete_rb0),
    .upd_regs_error            (upd_regs_error),
    .regs_counters_tenant_rd1  (regs_counters_tenant_rd1),
    .regs_counters_kind_rd1    (regs_counters_kind_rd1),
    .regs_counters_high_rd1    (regs_counters_high_rd1),
    .regs_counters_capture_rd1 (regs_counters_capture_rd1),
    .counters_regs_data_rd1    (counters_regs_data_rd1)
  );

  // COUNTERS
  pac_counters u_counters (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .sched_grant_kind_sc0     (sched_grant_kind_sc0),
    .sched_grant_tenant_sc0   (sched_grant_tenant_sc0),
    .sched_upd_slot_grant_sc0 (sched_upd_slot_grant_sc0),
    .upd_sched_slot_tenant    (upd_sched_slot_tenant),
    .ig_regs_stall            (ig_regs_stall),
    .bm_complete_rb0          (bm_complete_rb0),
    .regs_counters_tenant_rd1 (regs_counters_tenant_rd1),
    .regs_counters_kind_rd1   (regs_counters_kind_rd1),
    .regs_counters_high_rd1   (regs_counters_high_rd1),
    .regs_counters_capture_rd1(regs_counters_capture_rd1),
    .counters_regs_data_rd1   (counters_regs_data_rd1)
  );

endmodule
