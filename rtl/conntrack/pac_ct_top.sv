// Potomac-ACL connection tracker top level.
module pac_ct_top
  import pac_ct_pkg::*;
#(
  parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
  input  logic                        clk,
  input  logic                        rst_n,

  // KEYS
  input  logic                        key_tvalid,
  output logic                        key_tready,
  input  logic [   KeyTdataWidth-1:0] key_tdata,

  // RESULTS
  output logic                        result_tvalid,
  input  logic                        result_tready,
  output logic [ResultTdataWidth-1:0] result_tdata,

  // EVENTS
  output logic                        event_tvalid,
  input  logic                        event_tready,
  output logic [ EventTdataWidth-1:0] event_tdata,

  // AXI4-LITE
  input  logic [   AxilAddrWidth-1:0] s_axil_awaddr,
  input  logic                        s_axil_awvalid,
  output logic                        s_axil_awready,
  input  logic [   AxilDataWidth-1:0] s_axil_wdata,
  input  logic [ AxilDataWidth/8-1:0] s_axil_wstrb,
  input  logic                        s_axil_wvalid,
  output logic                        s_axil_wready,
  output logic [                 1:0] s_axil_bresp,
  output logic                        s_axil_bvalid,
  input  logic                        s_axil_bready,
  input  logic [   AxilAddrWidth-1:0] s_axil_araddr,
  input  logic                        s_axil_arvalid,
  output logic                        s_axil_arready,
  output logic [   AxilDataWidth-1:0] s_axil_rdata,
  output logic [                 1:0] s_axil_rresp,
  output logic                        s_axil_rvalid,
  input  logic                        s_axil_rready
);

  // RESET
  logic rst_n_sync;

  pac_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_n_sync(rst_n_sync)
  );

  // CONFIGURATION
  logic                                           regs_enable;
  logic                  [Ways-1:0][HashKeyWidth-1:0] regs_hash_key;
  logic                  [TickCyclesWidth-1:0]    regs_tick_cycles;
  logic                                           regs_tick_restart;
  logic                  [ScanGapWidth-1:0]       regs_scan_gap;
  logic                  [MaintGapWidth-1:0]      regs_maint_gap;
  logic                  [MaxWalkWidth-1:0]       regs_max_walk;
  logic                  [States-1:0][TimeoutWidth-1:0] regs_timeout;
  logic                  [Tenants-1:0][LimitWidth-1:0]  regs_limit;

  // MAILBOX
  logic                                           regs_ingress_mailbox_valid;
  pac_ct_mailbox_t                                regs_ingress_mailbox;
  logic                                           ingress_regs_mailbox_ready;
  logic                                           track_regs_mailbox_done_cc0;
  pac_ct_mailbox_reply_t                          track_regs_mailbox_reply_cc0;

  // STATUS AND COUNTER SOURCES
  logic                                           table_clear_busy;
  logic                  [StampWidth-1:0]         aging_regs_tick;
  logic                  [Tenants-1:0]            aging_regs_flush_pending;
  logic                  [Tenants-1:0]            aging_regs_epochs;
  logic                  [Tenants-1:0][CountWidth-1:0] track_regs_count;
  logic                  [Tenants-1:0][ChargeWidth-1:0] stash_regs_charge;
  logic                  [StashIndexWidth:0]      stash_regs_used;
  logic                                           track_regs_result_valid_cc0;
  logic                  [TenantWidth-1:0]        track_regs_result_tenant_cc0;
  pac_ct_status_e                                 track_regs_result_status_cc0;
  logic                                           aging_regs_event_sent;
  logic                                           aging_regs_event_dropped;
  logic                                           aging_regs_pass_done;
  logic                                           cuckoo_regs_move_done;
  logic                                           cuckoo_regs_walk_limit;

  // OP SOURCES
  logic                                           ingress_sched_key_valid;
  pac_ct_op_t                                     ingress_sched_key_op;
  logic                                           sched_ingress_key_ready;
  logic                                           ingress_sched_mailbox_valid;
  pac_ct_op_t                                     ingress_sched_mailbox_op;
  logic                                           sched_ingress_mailbox_ready;
  logic                                           cuckoo_sched_move_valid;
  pac_ct_op_t                                     cuckoo_sched_move_op;
  logic                                           sched_cuckoo_move_ready;
  logic                                           aging_sched_scan_valid;
  pac_ct_op_t                                     aging_sched_scan_op;
  logic                                           sched_aging_scan_ready;

  // ISSUE
  logic                  [StampWidth-1:0]         aging_sched_tick;
  logic                  [Tenants-1:0]            aging_sched_epochs;
  logic                                           sched_aging_flush_valid_cs0;
  logic                  [TenantWidth-1:0]        sched_aging_flush_tenant_cs0;
  logic                  [Ways-1:0][QueueUsedWidth-1:0] table_sched_queue_used;
  logic                  [ResultUsedWidth-1:0]    track_sched_result_used;
  logic                  [StagingFreeWidth-1:0]   aging_sched_staging_free;
  logic                                           sched_table_op_valid_cr0;
  pac_ct_op_t                                     sched_table_op_cr0;

  // TABLE TO TRACK
  logic                                           table_track_op_valid_ct0;
  pac_ct_op_t                                     table_track_op_ct0;
  pac_ct_row_t           [Ways-1:0]               table_track_rows_ct0;
  pac_ct_row_write_t     [Ways-1:0]               track_table_write_cc0;

  // STASH
  pac_ct_stash_write_t                            track_stash_write_cc0;
  pac_ct_stash_entry_t   [StashEntries-1:0]       stash_track_entries_ct1;
  logic                  [StashEntries-1:0]       stash_track_match_ct1;
  logic                  [StashEntries-1:0]       stash_track_dead_ct1;
  logic                  [StashEntries-1:0]       stash_track_flushed_ct1;
  logic                  [Tenants-1:0][ChargeWidth-1:0] stash_track_charge;
  logic                  [StashEntries-1:0]       stash_cuckoo_occupied;
  logic                  [StashEntries-1:0][TenantWidth-1:0] stash_cuckoo_charge;
  pac_ct_ckey_t          [StashEntries-1:0]       stash_cuckoo_ckey;

  // COMMIT OUTCOMES
  logic                                           track_cuckoo_move_valid_cc0;
  pac_ct_move_result_t                            track_cuckoo_move_cc0;
  logic                  [EventsPerOp-1:0]        track_aging_event_valid_cc0;
  pac_ct_event_t         [EventsPerOp-1:0]        track_aging_events_cc0;
  logic                                           track_aging_scan_done_cc0;
  logic                  [RowFieldWidth-1:0]      track_aging_scan_row_cc0;

  // REGISTERS
  pac_ct_regs #(
    .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_regs (
    .clk                         (clk),
    .rst_n                       (rst_n_sync),
    .s_axil_awaddr               (s_axil_awaddr),
    .s_axil_awvalid              (s_axil_awvalid),
    .s_axil_awready              (s_axil_awready),
    .s_axil_wdata                (s_axil_wdata),
    .s_axil_wstrb                (s_axil_wstrb),
    .s_axil_wvalid               (s_axil_wvalid),
    .s_axil_wready               (s_axil_wready),
    .s_axil_bresp                (s_axil_bresp),
    .s_axil_bvalid               (s_axil_bvalid),
    .s_axil_bready               (s_axil_bready),
    .s_axil_araddr               (s_axil_araddr),
    .s_axil_arvalid              (s_axil_arvalid),
    .s_axil_arready              (s_axil_arready),
    .s_axil_rdata                (s_axil_rdata),
    .s_axil_rresp                (s_axil_rresp),
    .s_axil_rvalid               (s_axil_rvalid),
    .s_axil_rready               (s_axil_rready),
    .regs_enable                 (regs_enable),
    .regs_hash_key               (regs_hash_key),
    .regs_tick_cycles            (regs_tick_cycles),
    .regs_tick_restart           (regs_tick_restart),
    .regs_scan_gap               (regs_scan_gap),
    .regs_maint_gap              (regs_maint_gap),
    .regs_max_walk               (regs_max_walk),
    .regs_timeout                (regs_timeout),
    .regs_limit                  (regs_limit),
    .regs_ingress_mailbox_valid  (regs_ingress_mailbox_valid),
    .regs_ingress_mailbox        (regs_ingress_mailbox),
    .ingress_regs_mailbox_ready  (ingress_regs_mailbox_ready),
    .track_regs_mailbox_done_cc0 (track_regs_mailbox_done_cc0),
    .track_regs_mailbox_reply_cc0(track_regs_mailbox_reply_cc0),
    .table_clear_busy            (table_clear_busy),
    .aging_regs_tick             (aging_regs_tick),
    .aging_regs_flush_pending    (aging_regs_flush_pending),
    .aging_regs_epochs           (aging_regs_epochs),
    .track_regs_count            (track_regs_count),
    .stash_regs_charge           (stash_regs_charge),
    .stash_regs_used             (stash_regs_used),
    .track_regs_result_valid_cc0 (track_regs_result_valid_cc0),
    .track_regs_result_tenant_cc0(track_regs_result_tenant_cc0),
    .track_regs_result_status_cc0(track_regs_result_status_cc0),
    .aging_regs_event_sent       (aging_regs_event_sent),
    .aging_regs_event_dropped    (aging_regs_event_dropped),
    .aging_regs_pass_done        (aging_regs_pass_done),
    .cuckoo_regs_move_done       (cuckoo_regs_move_done),
    .cuckoo_regs_walk_limit      (cuckoo_regs_walk_limit)
  );

  // INGRESS
  pac_ct_ingress #(
    .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_ingress (
    .clk                        (clk),
    .rst_n                      (rst_n_sync),
    .key_tvalid                 (key_tvalid),
    .key_tready                 (key_tready),
    .key_tdata                  (key_tdata),
    .regs_enable                (regs_enable),
    .regs_hash_key              (regs_hash_key),
    .table_clear_busy           (table_clear_busy),
    .regs_ingress_mailbox_valid (regs_ingress_mailbox_valid),
    .regs_ingress_mailbox       (regs_ingress_mailbox),
    .ingress_regs_mailbox_ready (ingress_regs_mailbox_ready),
    .ingress_sched_key_valid    (ingress_sched_key_valid),
    .ingress_sched_key_op       (ingress_sched_key_op),
    .sched_ingress_key_ready    (sched_ingress_key_ready),
    .ingress_sched_mailbox_valid(ingress_sched_mailbox_valid),
    .ingress_sched_mailbox_op   (ingress_sched_mailbox_op),
    .sched_ingress_mailbox_ready(sched_ingress_mailbox_ready)
  );

  // SCHEDULER
  pac_ct_sched u_sched (
    .clk                         (clk),
    .rst_n                       (rst_n_sync),
    .regs_maint_gap              (regs_maint_gap),
    .table_clear_busy            (table_clear_busy),
    .ingress_sched_key_valid     (ingress_sched_key_valid),
    .ingress_sched_key_op        (ingress_sched_key_op),
    .sched_ingress_key_ready     (sched_ingress_key_ready),
    .ingress_sched_mailbox_valid (ingress_sched_mailbox_valid),
    .ingress_sched_mailbox_op    (ingress_sched_mailbox_op),
    .sched_ingress_mailbox_ready (sched_ingress_mailbox_ready),
    .cuckoo_sched_move_valid     (cuckoo_sched_move_valid),
    .cuckoo_sched_move_op        (cuckoo_sched_move_op),
    .sched_cuckoo_move_ready     (sched_cuckoo_move_ready),
    .aging_sched_scan_valid      (aging_sched_scan_valid),
    .aging_sched_scan_op         (aging_sched_scan_op),
    .sched_aging_scan_ready      (sched_aging_scan_ready),
    .aging_sched_tick            (aging_sched_tick),
    .aging_sched_epochs          (aging_sched_epochs),
    .sched_aging_flush_valid_cs0 (sched_aging_flush_valid_cs0),
    .sched_aging_flush_tenant_cs0(sched_aging_flush_tenant_cs0),
    .table_sched_queue_used      (table_sched_queue_used),
    .track_sched_result_used     (track_sched_result_used),
    .aging_sched_staging_free    (aging_sched_staging_free),
    .sched_table_op_valid_cr0    (sched_table_op_valid_cr0),
    .sched_table_op_cr0          (sched_table_op_cr0)
  );

  // TABLE
  pac_ct_table #(
    .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_table (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .table_clear_busy        (table_clear_busy),
    .sched_table_op_valid_cr0(sched_table_op_valid_cr0),
    .sched_table_op_cr0      (sched_table_op_cr0),
    .table_sched_queue_used  (table_sched_queue_used),
    .track_table_write_cc0   (track_table_write_cc0),
    .table_track_op_valid_ct0(table_track_op_valid_ct0),
    .table_track_op_ct0      (table_track_op_ct0),
    .table_track_rows_ct0    (table_track_rows_ct0)
  );

  // STASH
  pac_ct_stash u_stash (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .regs_timeout            (regs_timeout),
    .table_track_op_valid_ct0(table_track_op_valid_ct0),
    .table_track_op_ct0      (table_track_op_ct0),
    .track_stash_write_cc0   (track_stash_write_cc0),
    .stash_track_entries_ct1 (stash_track_entries_ct1),
    .stash_track_match_ct1   (stash_track_match_ct1),
    .stash_track_dead_ct1    (stash_track_dead_ct1),
    .stash_track_flushed_ct1 (stash_track_flushed_ct1),
    .stash_track_charge      (stash_track_charge),
    .stash_cuckoo_occupied   (stash_cuckoo_occupied),
    .stash_cuckoo_charge     (stash_cuckoo_charge),
    .stash_cuckoo_ckey       (stash_cuckoo_ckey),
    .stash_regs_charge       (stash_regs_charge),
    .stash_regs_used         (stash_regs_used)
  );

  // TRACK
  pac_ct_track u_track (
    .clk                         (clk),
    .rst_n                       (rst_n_sync),
    .regs_timeout                (regs_timeout),
    .regs_limit                  (regs_limit),
    .table_track_op_valid_ct0    (table_track_op_valid_ct0),
    .table_track_op_ct0          (table_track_op_ct0),
    .table_track_rows_ct0        (table_track_rows_ct0),
    .track_table_write_cc0       (track_table_write_cc0),
    .track_stash_write_cc0       (track_stash_write_cc0),
    .stash_track_entries_ct1     (stash_track_entries_ct1),
    .stash_track_match_ct1       (stash_track_match_ct1),
    .stash_track_dead_ct1        (stash_track_dead_ct1),
    .stash_track_flushed_ct1     (stash_track_flushed_ct1),
    .stash_track_charge          (stash_track_charge),
    .result_tvalid               (result_tvalid),
    .result_tready               (result_tready),
    .result_tdata                (result_tdata),
    .track_sched_result_used     (track_sched_result_used),
    .track_regs_count            (track_regs_count),
    .track_regs_mailbox_done_cc0 (track_regs_mailbox_done_cc0),
    .track_regs_mailbox_reply_cc0(track_regs_mailbox_reply_cc0),
    .track_regs_result_valid_cc0 (track_regs_result_valid_cc0),
    .track_regs_result_tenant_cc0(track_regs_result_tenant_cc0),
    .track_regs_result_status_cc0(track_regs_result_status_cc0),
    .track_cuckoo_move_valid_cc0 (track_cuckoo_move_valid_cc0),
    .track_cuckoo_move_cc0       (track_cuckoo_move_cc0),
    .track_aging_event_valid_cc0 (track_aging_event_valid_cc0),
    .track_aging_events_cc0      (track_aging_events_cc0),
    .track_aging_scan_done_cc0   (track_aging_scan_done_cc0),
    .track_aging_scan_row_cc0    (track_aging_scan_row_cc0)
  );

  // CUCKOO ENGINE
  pac_ct_cuckoo #(
    .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_cuckoo (
    .clk                        (clk),
    .rst_n                      (rst_n_sync),
    .regs_hash_key              (regs_hash_key),
    .regs_max_walk              (regs_max_walk),
    .stash_cuckoo_occupied      (stash_cuckoo_occupied),
    .stash_cuckoo_charge        (stash_cuckoo_charge),
    .stash_cuckoo_ckey          (stash_cuckoo_ckey),
    .cuckoo_sched_move_valid    (cuckoo_sched_move_valid),
    .cuckoo_sched_move_op       (cuckoo_sched_move_op),
    .sched_cuckoo_move_ready    (sched_cuckoo_move_ready),
    .track_cuckoo_move_valid_cc0(track_cuckoo_move_valid_cc0),
    .track_cuckoo_move_cc0      (track_cuckoo_move_cc0),
    .cuckoo_regs_move_done      (cuckoo_regs_move_done),
    .cuckoo_regs_walk_limit     (cuckoo_regs_walk_limit)
  );

  // AGING AND EVENTS
  pac_ct_aging #(
    .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_aging (
    .clk                         (clk),
    .rst_n                       (rst_n_sync),
    .regs_enable                 (regs_enable),
    .regs_tick_cycles            (regs_tick_cycles),
    .regs_tick_restart           (regs_tick_restart),
    .regs_scan_gap               (regs_scan_gap),
    .table_clear_busy            (table_clear_busy),
    .aging_sched_scan_valid      (aging_sched_scan_valid),
    .aging_sched_scan_op         (aging_sched_scan_op),
    .sched_aging_scan_ready      (sched_aging_scan_ready),
    .aging_sched_tick            (aging_sched_tick),
    .aging_sched_epochs          (aging_sched_epochs),
    .sched_aging_flush_valid_cs0 (sched_aging_flush_valid_cs0),
    .sched_aging_flush_tenant_cs0(sched_aging_flush_tenant_cs0),
    .aging_sched_staging_free    (aging_sched_staging_free),
    .track_aging_event_valid_cc0 (track_aging_event_valid_cc0),
    .track_aging_events_cc0      (track_aging_events_cc0),
    .track_aging_scan_done_cc0   (track_aging_scan_done_cc0),
    .track_aging_scan_row_cc0    (track_aging_scan_row_cc0),
    .event_tvalid                (event_tvalid),
    .event_tready                (event_tready),
    .event_tdata                 (event_tdata),
    .aging_regs_tick             (aging_regs_tick),
    .aging_regs_flush_pending    (aging_regs_flush_pending),
    .aging_regs_epochs           (aging_regs_epochs),
    .aging_regs_event_sent       (aging_regs_event_sent),
    .aging_regs_event_dropped    (aging_regs_event_dropped),
    .aging_regs_pass_done        (aging_regs_pass_done)
  );

endmodule
