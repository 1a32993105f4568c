// Testbench of the RAM wrappers, key selection and the index stage.
module tb_front;
  import pac_pkg::*;

  localparam int RamOperations = 3000;
  localparam int PipelineOperations = 20000;
  localparam int ReducedRows = 512;
  localparam int ReducedIndexDepth = 8192;
  localparam int FullRows = 4096;
  localparam int FullIndexDepth = 65536;
  localparam int CycleLimit = 4 * FullIndexDepth + 2 * PipelineOperations;
  localparam int SpCases = 8;
  localparam int TwoPortCases = 10;
  localparam int ReorderEntryWidth = 57;  // result without source and reserved bits
  localparam int Cases = SpCases + TwoPortCases + 3;

  logic             clk;
  logic [Cases-1:0] done;
  int               failures[Cases];

  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  // SINGLE-PORT WRAPPERS
  front_ram_sp_case #(
      .DEPTH     (64),
      .WIDTH     (48),
      .OPERATIONS(RamOperations),
      .STREAM    (1)
  ) u_sp_flops (
      .clk     (clk),
      .done    (done[0]),
      .failures(failures[0])
  );

  front_ram_sp_case #(
      .DEPTH     (24),
      .WIDTH     (40),
      .OPERATIONS(RamOperations),
      .STREAM    (2)
  ) u_sp_flops_odd (
      .clk     (clk),
      .done    (done[1]),
      .failures(failures[1])
  );

  front_ram_sp_case #(
      .DEPTH     (4096),
      .WIDTH     (BankWidth),
      .OPERATIONS(RamOperations),
      .STREAM    (3)
  ) u_sp_bank_full (
      .clk     (clk),
      .done    (done[2]),
      .failures(failures[2])
  );

  front_ram_sp_case #(
      .DEPTH     (512),
      .WIDTH     (BankWidth),
      .OPERATIONS(RamOperations),
      .STREAM    (4)
  ) u_sp_bank_reduced (
      .clk     (clk),
      .done    (done[3]),
      .failures(failures[3])
  );

  front_ram_sp_case #(
      .DEPTH     (65536),
      .WIDTH     (IndexEntryWidth),
      .OPERATIONS(RamOperations),
      .STREAM    (5)
  ) u_sp_index_full (
      .clk     (clk),
      .done    (done[4]),
      .failures(failures[4])
  );

  front_ram_sp_case #(
      .DEPTH     (8192),
      .WIDTH     (IndexEntryWidth),
      .OPERATIONS(RamOperations),
      .STREAM    (6)
  ) u_sp_index_reduced (
      .clk     (clk),
      .done    (done[5]),
      .failures(failures[5])
  );

  front_ram_sp_case #(
      .DEPTH     (256),
      .WIDTH     (300),
      .OPERATIONS(RamOperations),
      .STREAM    (7)
  ) u_sp_wide_columns (
      .clk     (clk),
      .done    (done[6]),
      .failures(failures[6])
  );

  front_ram_sp_case #(
      .DEPTH     (2048),
      .WIDTH     (80),
      .OPERATIONS(RamOperations),
      .STREAM    (8)
  ) u_sp_deep_columns (
      .clk     (clk),
      .done    (done[7]),
      .failures(failures[7])
  );

  // TWO-PORT WRAPPERS
  front_ram_1r1w_case #(
      .DEPTH     (128),
      .WIDTH     (32),
      .OPERATIONS(RamOperations),
      .STREAM    (11)
  ) u_1r1w_flops (
      .clk     (clk),
      .done    (done[SpCases+0]),
      .failures(failures[SpCases+0])
  );

  front_ram_1r1w_case #(
      .DEPTH     (16),
      .WIDTH     (8),
      .OPERATIONS(RamOperations),
      .STREAM    (12)
  ) u_1r1w_flops_small (
      .clk     (clk),
      .done    (done[SpCases+1]),
      .failures(failures[SpCases+1])
  );

  front_ram_1r1w_case #(
      .DEPTH     (RobSlots),
      .WIDTH     (ResultWidth),
      .OPERATIONS(RamOperations),
      .STREAM    (13)
  ) u_1r1w_reorder (
      .clk     (clk),
      .done    (done[SpCases+2]),
      .failures(failures[SpCases+2])
  );

  front_ram_1r1w_case #(
      .DEPTH     (Entries),
      .WIDTH     ($bits(pac_stored_key_t)),
      .OPERATIONS(RamOperations),
      .STREAM    (14)
  ) u_1r1w_key (
      .clk     (clk),
      .done    (done[SpCases+3]),
      .failures(failures[SpCases+3])
  );

  front_ram_1r1w_case #(
      .DEPTH     (Entries),
      .WIDTH     ($bits(pac_context_t)),
      .OPERATIONS(RamOperations),
      .STREAM    (15)
  ) u_1r1w_context (
      .clk     (clk),
      .done    (done[SpCases+4]),
      .failures(failures[SpCases+4])
  );

  front_ram_1r1w_case #(
      .DEPTH     (128),
      .WIDTH     (133),
      .OPERATIONS(RamOperations),
      .STREAM    (16)
  ) u_1r1w_v4_key (
      .clk     (clk),
      .done    (done[SpCases+5]),
      .failures(failures[SpCases+5])
  );

  front_ram_1r1w_case #(
      .DEPTH     (128),
      .WIDTH     (325),
      .OPERATIONS(RamOperations),
      .STREAM    (17)
  ) u_1r1w_v6_key (
      .clk     (clk),
      .done    (done[SpCases+6]),
      .failures(failures[SpCases+6])
  );

  front_ram_1r1w_case #(
      .DEPTH       (RobSlots),
      .WIDTH       (ReorderEntryWidth),
      .OPERATIONS  (RamOperations),
      .STREAM      (18),
      .READ_LATENCY(2)
  ) u_1r1w_reorder_rows (
      .clk     (clk),
      .done    (done[SpCases+7]),
      .failures(failures[SpCases+7])
  );

  front_ram_1r1w_case #(
      .DEPTH       (128),
      .WIDTH       (ResultWidth),
      .OPERATIONS  (RamOperations),
      .STREAM      (19),
      .READ_LATENCY(2)
  ) u_1r1w_registered_row (
      .clk     (clk),
      .done    (done[SpCases+8]),
      .failures(failures[SpCases+8])
  );

  front_ram_1r1w_case #(
      .DEPTH       (16),
      .WIDTH       (ReorderEntryWidth),
      .OPERATIONS  (RamOperations),
      .STREAM      (20),
      .READ_LATENCY(2)
  ) u_1r1w_registered_flops (
      .clk     (clk),
      .done    (done[SpCases+9]),
      .failures(failures[SpCases+9])
  );

  // KEY SELECTION AND INDEX STAGE
  front_pipeline_case #(
      .BUCKET_ROWS(ReducedRows),
      .INDEX_DEPTH(ReducedIndexDepth),
      .OPERATIONS (PipelineOperations),
      .STREAM     (21)
  ) u_pipeline_reduced (
      .clk     (clk),
      .done    (done[Cases-2]),
      .failures(failures[Cases-2])
  );

  front_pipeline_case #(
      .BUCKET_ROWS(FullRows),
      .INDEX_DEPTH(FullIndexDepth),
      .OPERATIONS (PipelineOperations),
      .STREAM     (22)
  ) u_pipeline_full (
      .clk     (clk),
      .done    (done[Cases-1]),
      .failures(failures[Cases-1])
  );

  // RESET SYNCHRONIZER
  front_reset_sync_case #(
      .STREAM(31)
  ) u_reset_sync (
      .clk     (clk),
      .done    (done[Cases-3]),
      .failures(failures[Cases-3])
  );

  // END OF TEST
  initial begin
    int total;
    wait (&done);
    total = 0;
    for (int index = 0; index < Cases; index++) begin
      total += failures[index];
    end
    if (total != 0) begin
      $fatal(1, "TEST FAILED front: %0d mismatches", total);
    end
    $display("TEST PASSED tb_front");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "TEST FAILED front: watchdog after %0d cycles, done %b", CycleLimit, done);
  end

endmodule
