// Two-way row table with its bank RAMs, write queues and row forwarding.
module pac_ct_table
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input logic clk,
    input logic rst_n,

    // CLEAR
    output logic table_clear_busy,

    // OPS IN
    input logic       sched_table_op_valid_cr0,
    input pac_ct_op_t sched_table_op_cr0,

    // WRITE QUEUES
    output logic              [Ways-1:0][QueueUsedWidth-1:0] table_sched_queue_used,
    input  pac_ct_row_write_t [Ways-1:0]                     track_table_write_cc0,

    // OPS OUT
    output logic                   table_track_op_valid_ct0,
    output pac_ct_op_t             table_track_op_ct0,
    output pac_ct_row_t [Ways-1:0] table_track_rows_ct0
);

  // SIZES
  localparam int RowBits = $clog2(ROWS_PER_WAY);
  localparam int BankDepth = ROWS_PER_WAY / BanksPerWay;
  localparam int BankAddressWidth = RowBits - BankWidth;
  localparam int QueueIndexWidth = $clog2(WriteQueueDepth);

  if (ROWS_PER_WAY < RowsPerWayMin || ROWS_PER_WAY > 2 ** RowFieldWidth
      || (ROWS_PER_WAY & (ROWS_PER_WAY - 1)) != 0)
  begin : g_bad_rows
    $error(
        "pac_ct_table: ROWS_PER_WAY %0d is not a power of two from %0d to %0d",
        ROWS_PER_WAY,
        RowsPerWayMin,
        2 ** RowFieldWidth
    );
  end

  // The op passes the registers of CR1, CR2, CM0 and CT0.
  localparam int StageRegisters = 4;

  if (StageRegisters != TableDepth) begin : g_bad_depth
    $error("pac_ct_table: %0d stage registers, TableDepth is %0d", StageRegisters, TableDepth);
  end

  // Highest set bit, one-hot
  function automatic logic [WriteQueueDepth-1:0] highest(logic [WriteQueueDepth-1:0] request);
    logic [WriteQueueDepth-1:0] grant;
    logic                       above;
    grant = '0;
    above = 1'b0;
    for (int e = WriteQueueDepth - 1; e >= 0; e--) begin
      grant[e] = request[e] && !above;
      above = above || request[e];
    end
    return grant;
  endfunction

  // COMMIT WRITES
  // Row bits above the way size are 0 by the hash rule and never compared.
  logic [Ways-1:0]              write_valid_cc0;
  logic [Ways-1:0][RowBits-1:0] write_row_cc0;
  logic                         unused_write_rows;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      write_valid_cc0[w] = track_table_write_cc0[w].valid;
      write_row_cc0[w]   = track_table_write_cc0[w].row[RowBits-1:0];
    end
  end

  assign unused_write_rows = ^{track_table_write_cc0[0].row, track_table_write_cc0[1].row};

  // CLEAR
  logic [BankAddressWidth-1:0] clear_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_address    <= '0;
      table_clear_busy <= 1'b1;
    end else if (table_clear_busy) begin
      clear_address <= clear_address + BankAddressWidth'(1);
      if (clear_address == BankAddressWidth'(BankDepth - 1)) begin
        table_clear_busy <= 1'b0;
      end
    end
  end

  // CR0 ROWS
  logic [Ways-1:0][         RowBits-1:0] op_row_cr0;
  logic [Ways-1:0][       BankWidth-1:0] op_bank_cr0;
  logic [Ways-1:0][BankAddressWidth-1:0] op_address_cr0;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      op_row_cr0[w]     = sched_table_op_cr0.row[w][RowBits-1:0];
      op_bank_cr0[w]    = op_row_cr0[w][BankWidth-1:0];
      op_address_cr0[w] = op_row_cr0[w][RowBits-1:BankWidth];
    end
  end

  // WRITE QUEUES
  // Entries keep their place from push to drain, so a forwarded entry can be
  // read by its index one cycle after the compare.
  logic        [Ways-1:0][ WriteQueueDepth-1:0]              queue_valid;
  logic        [Ways-1:0][ WriteQueueDepth-1:0][RowBits-1:0] queue_row;
  pac_ct_row_t [Ways-1:0][ WriteQueueDepth-1:0]              queue_image;
  logic        [Ways-1:0][ QueueIndexWidth-1:0]              queue_head;
  logic        [Ways-1:0][ QueueIndexWidth-1:0]              queue_tail;
  logic        [Ways-1:0][  QueueUsedWidth-1:0]              queue_used;
  logic        [Ways-1:0]                                    push_cc0;
  logic        [Ways-1:0]                                    drain_cr0;
  logic        [Ways-1:0][         RowBits-1:0]              head_row;
  logic        [Ways-1:0][       BankWidth-1:0]              head_bank;
  logic        [Ways-1:0][BankAddressWidth-1:0]              head_address;
  pac_ct_row_t [Ways-1:0]                                    head_image;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      push_cc0[w] = write_valid_cc0[w];
      head_row[w] = queue_row[w][queue_head[w]];
      head_bank[w] = head_row[w][BankWidth-1:0];
      head_address[w] = head_row[w][RowBits-1:BankWidth];
      head_image[w] = queue_image[w][queue_head[w]];
      drain_cr0[w]    = !table_clear_busy && queue_used[w] != '0
          && !(sched_table_op_valid_cr0 && op_bank_cr0[w] == head_bank[w]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_used  <= '0;
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (push_cc0[w]) begin
          queue_valid[w][queue_tail[w]] <= 1'b1;
          queue_tail[w] <= queue_tail[w] + QueueIndexWidth'(1);
        end
        if (drain_cr0[w]) begin
          queue_valid[w][queue_head[w]] <= 1'b0;
          queue_head[w] <= queue_head[w] + QueueIndexWidth'(1);
        end
        if (push_cc0[w] && !drain_cr0[w]) begin
          queue_used[w] <= queue_used[w] + QueueUsedWidth'(1);
        end else if (!push_cc0[w] && drain_cr0[w]) begin
          queue_used[w] <= queue_used[w] - QueueUsedWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < Ways; w++) begin
      if (push_cc0[w]) begin
        queue_row[w][queue_tail[w]]   <= write_row_cc0[w];
        queue_image[w][queue_tail[w]] <= track_table_write_cc0[w].image;
      end
    end
  end

  assign table_sched_queue_used = queue_used;

  // BANK ACCESS
  // The clear writes every bank. Otherwise the op reads its bank and the
  // queue head drains into another one.
  logic        [Ways-1:0][BanksPerWay-1:0]                       bank_read_cr0;
  logic        [Ways-1:0][BanksPerWay-1:0]                       bank_write_cr0;
  logic        [Ways-1:0][BanksPerWay-1:0][BankAddressWidth-1:0] bank_address_cr0;
  pac_ct_row_t [Ways-1:0]                                        bank_write_data_cr0;
  pac_ct_row_t [Ways-1:0][BanksPerWay-1:0]                       bank_read_data_cr1;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      bank_write_data_cr0[w] = table_clear_busy ? '0 : head_image[w];
      for (int b = 0; b < BanksPerWay; b++) begin
        bank_read_cr0[w][b]  = sched_table_op_valid_cr0 && op_bank_cr0[w] == BankWidth'(b);
        bank_write_cr0[w][b] = table_clear_busy || (drain_cr0[w] && head_bank[w] == BankWidth'(b));
        if (table_clear_busy) begin
          bank_address_cr0[w][b] = clear_address;
        end else if (bank_read_cr0[w][b]) begin
          bank_address_cr0[w][b] = op_address_cr0[w];
        end else begin
          bank_address_cr0[w][b] = head_address[w];
        end
      end
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : g_way
    for (genvar b = 0; b < BanksPerWay; b++) begin : g_bank
      pac_ram_sp #(
          .DEPTH(BankDepth),
          .WIDTH(RowWidth)
      ) u_ram (
          .clk       (clk),
          .enable    (bank_read_cr0[w][b] || bank_write_cr0[w][b]),
          .write     (bank_write_cr0[w][b]),
          .address   (bank_address_cr0[w][b]),
          .write_data(bank_write_data_cr0[w]),
          .read_data (bank_read_data_cr1[w][b])
      );
    end
  end

  // CR0 QUEUE COMPARE
  // The newest matching entry is the highest one below the tail, or the
  // highest one at all when the entries wrap. A commit in this cycle is pushed
  // at the tail, so it is taken from there in CR1.
  logic [Ways-1:0][WriteQueueDepth-1:0] queue_match_cr0;
  logic [Ways-1:0][WriteQueueDepth-1:0] queue_newer_cr0;  // entries below the tail
  logic [Ways-1:0][WriteQueueDepth-1:0] forward_select_cr0;
  logic [Ways-1:0]                      forward_hit_cr0;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      for (int e = 0; e < WriteQueueDepth; e++) begin
        queue_match_cr0[w][e] = queue_valid[w][e] && queue_row[w][e] == op_row_cr0[w];
        queue_newer_cr0[w][e] = QueueIndexWidth'(e) < queue_tail[w];
      end
      if (write_valid_cc0[w] && write_row_cc0[w] == op_row_cr0[w]) begin
        forward_select_cr0[w] = WriteQueueDepth'(1) << queue_tail[w];
      end else if ((queue_match_cr0[w] & queue_newer_cr0[w]) != '0) begin
        forward_select_cr0[w] = highest(queue_match_cr0[w] & queue_newer_cr0[w]);
      end else begin
        forward_select_cr0[w] = highest(queue_match_cr0[w]);
      end
      forward_hit_cr0[w] = forward_select_cr0[w] != '0;
    end
  end

  // CR1 STAGE
  logic                                       valid_cr1;
  pac_ct_op_t                                 op_cr1;
  logic       [Ways-1:0][WriteQueueDepth-1:0] forward_select_cr1;
  logic       [Ways-1:0]                      forward_hit_cr1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_cr1 <= 1'b0;
    end else begin
      valid_cr1 <= sched_table_op_valid_cr0;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_table_op_valid_cr0) begin
      op_cr1             <= sched_table_op_cr0;
      forward_select_cr1 <= forward_select_cr0;
      forward_hit_cr1    <= forward_hit_cr0;
    end
  end

  // CR1 FORWARD MUX
  // Bank read data is taken here, since a drain into the same bank in this
  // cycle spoils the RAM output register.
  pac_ct_row_t [Ways-1:0] forward_image_cr1;
  pac_ct_row_t [Ways-1:0] carried_image_cr1;
  logic        [Ways-1:0] carried_hit_cr1;
  pac_ct_row_t [Ways-1:0] ram_image_cr1;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      forward_image_cr1[w] = '0;
      for (int e = 0; e < WriteQueueDepth; e++) begin
        forward_image_cr1[w] |= queue_image[w][e] & {RowWidth{forward_select_cr1[w][e]}};
      end
      if (write_valid_cc0[w] && write_row_cc0[w] == op_cr1.row[w][RowBits-1:0]) begin
        carried_image_cr1[w] = track_table_write_cc0[w].image;
        carried_hit_cr1[w]   = 1'b1;
      end else begin
        carried_image_cr1[w] = forward_image_cr1[w];
        carried_hit_cr1[w]   = forward_hit_cr1[w];
      end
      ram_image_cr1[w] = bank_read_data_cr1[w][op_cr1.row[w][BankWidth-1:0]];
    end
  end

  // CR2 STAGE
  logic                   valid_cr2;
  pac_ct_op_t             op_cr2;
  pac_ct_row_t [Ways-1:0] carried_image_cr2;
  logic        [Ways-1:0] carried_hit_cr2;
  pac_ct_row_t [Ways-1:0] ram_image_cr2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_cr2 <= 1'b0;
    end else begin
      valid_cr2 <= valid_cr1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_cr1) begin
      op_cr2            <= op_cr1;
      carried_image_cr2 <= carried_image_cr1;
      carried_hit_cr2   <= carried_hit_cr1;
      ram_image_cr2     <= ram_image_cr1;
    end
  end

  // CR2 MERGE
  pac_ct_row_t [Ways-1:0] image_cr2;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      if (write_valid_cc0[w] && write_row_cc0[w] == op_cr2.row[w][RowBits-1:0]) begin
        image_cr2[w] = track_table_write_cc0[w].image;
      end else if (carried_hit_cr2[w]) begin
        image_cr2[w] = carried_image_cr2[w];
      end else begin
        image_cr2[w] = ram_image_cr2[w];
      end
    end
  end

  // CM0 STAGE
  logic                   valid_cm0;
  pac_ct_op_t             op_cm0;
  pac_ct_row_t [Ways-1:0] image_cm0;
  pac_ct_row_t [Ways-1:0] image_cm0_merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_cm0 <= 1'b0;
    end else begin
      valid_cm0 <= valid_cr2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_cr2) begin
      op_cm0    <= op_cr2;
      image_cm0 <= image_cr2;
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      if (write_valid_cc0[w] && write_row_cc0[w] == op_cm0.row[w][RowBits-1:0]) begin
        image_cm0_merged[w] = track_table_write_cc0[w].image;
      end else begin
        image_cm0_merged[w] = image_cm0[w];
      end
    end
  end

  // CT0 OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_track_op_valid_ct0 <= 1'b0;
    end else begin
      table_track_op_valid_ct0 <= valid_cm0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_cm0) begin
      table_track_op_ct0   <= op_cm0;
      table_track_rows_ct0 <= image_cm0_merged;
    end
  end

endmodule
