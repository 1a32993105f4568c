// Assertions on the row table, checked against shadow queues and a row model.
module pac_ct_table_checker
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input logic clk,
    input logic rst_n,
    input logic table_clear_busy,
    input logic sched_table_op_valid_cr0,
    input pac_ct_op_t sched_table_op_cr0,
    input logic [Ways-1:0][QueueUsedWidth-1:0] table_sched_queue_used,
    input pac_ct_row_write_t [Ways-1:0] track_table_write_cc0,
    input logic table_track_op_valid_ct0,
    input pac_ct_op_t table_track_op_ct0,
    input pac_ct_row_t [Ways-1:0] table_track_rows_ct0,
    input logic [Ways-1:0] push_cc0,
    input logic [Ways-1:0] drain_cr0,
    input logic [Ways-1:0][BanksPerWay-1:0] bank_read_cr0,
    input logic [Ways-1:0][BanksPerWay-1:0] bank_write_cr0,
    input logic [Ways-1:0][BanksPerWay-1:0][$clog2(ROWS_PER_WAY)-BankWidth-1:0] bank_address_cr0,
    input pac_ct_row_t [Ways-1:0] bank_write_data_cr0,
    input logic valid_cr1,
    input logic [Ways-1:0] forward_hit_cr1,
    input pac_ct_row_t [Ways-1:0] forward_image_cr1
);

  localparam int RowBits = $clog2(ROWS_PER_WAY);
  localparam int BankDepth = ROWS_PER_WAY / BanksPerWay;
  localparam int ClearBound = BankDepth + 16;  // the specification's clear time
  localparam int ClearCountWidth = RowBits;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CLEAR
  // The clear starts in the first cycle after reset and must be done within
  // the bound. It runs once per reset, and no op or commit meets it.
  logic [ClearCountWidth-1:0] clear_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_cycles <= '0;
    end else if (table_clear_busy && clear_cycles != '1) begin
      clear_cycles <= clear_cycles + 1'b1;
    end
  end

  a_clear_bound :
  assert property (table_clear_busy |-> int'(clear_cycles) < ClearBound)
  else $error("table clear still busy %0d cycles after reset", clear_cycles);

  a_clear_once :
  assert property (!table_clear_busy |=> !table_clear_busy)
  else $error("table clear restarted without a reset");

  a_no_op_in_clear :
  assert property (!(table_clear_busy && sched_table_op_valid_cr0))
  else $error("op at CR0 while the table clears");

  a_no_commit_in_clear :
  assert property (!(table_clear_busy && push_cc0 != '0))
  else $error("row write committed while the table clears");

  // LATENCY
  // Each op leaves TableDepth cycles after it entered, unchanged, in its own
  // slot of the pipeline.
  logic       [TableDepth-1:0] history_valid;  // op entered i + 1 cycles ago
  pac_ct_op_t [TableDepth-1:0] history_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid <= '0;
    end else begin
      history_valid <= {history_valid[TableDepth-2:0], sched_table_op_valid_cr0};
    end
  end

  always_ff @(posedge clk) begin
    history_op <= {history_op[TableDepth-2:0], sched_table_op_cr0};
  end

  a_op_latency :
  assert property (table_track_op_valid_ct0 == history_valid[TableDepth-1])
  else
    $error(
        "op valid at CT0 is %0b, entered %0d cycles ago as %0b",
        table_track_op_valid_ct0,
        TableDepth,
        history_valid[TableDepth-1]
    );

  a_op_unchanged :
  assert property (table_track_op_valid_ct0 |-> table_track_op_ct0 == history_op[TableDepth-1])
  else $error("op at CT0 differs from the op that entered %0d cycles ago", TableDepth);

  for (genvar w = 0; w < Ways; w++) begin : g_way

    // BANK ACCESS
    a_one_read :
    assert property (sched_table_op_valid_cr0 |-> $onehot(bank_read_cr0[w]))
    else $error("way %0d: op at CR0 reads banks %b", w, bank_read_cr0[w]);

    a_no_idle_read :
    assert property (!sched_table_op_valid_cr0 |-> bank_read_cr0[w] == '0)
    else $error("way %0d: banks %b read without an op", w, bank_read_cr0[w]);

    a_read_write :
    assert property ((bank_read_cr0[w] & bank_write_cr0[w]) == '0)
    else
      $error(
          "way %0d: banks %b read and written in one cycle", w, bank_read_cr0[w] & bank_write_cr0[w]
      );

    a_drain_writes :
    assert property (!table_clear_busy |-> (bank_write_cr0[w] != '0) == drain_cr0[w])
    else $error("way %0d: banks %b written, drain %0b", w, bank_write_cr0[w], drain_cr0[w]);

    a_drain_one_bank :
    assert property (!table_clear_busy |-> $onehot0(bank_write_cr0[w]))
    else $error("way %0d: queue drains into banks %b", w, bank_write_cr0[w]);

    // SHADOW QUEUE
    // Row writes in push order. The registered copies give the queue as it
    // stands in the current cycle.
    pac_ct_row_write_t shadow[$];
    int unsigned shadow_seq[$];  // push number of each entry
    int unsigned push_count;
    int shadow_size;
    logic [RowBits-1:0] shadow_head_row;
    pac_ct_row_t shadow_head_image;
    int unsigned shadow_head_seq;
    logic expected_hit_cr1;
    pac_ct_row_t expected_image_cr1;
    int unsigned forward_seq_cr1;  // push number of the picked entry
    logic [RowBits-1:0] op_row_cr0;
    logic [BankWidth-1:0] head_bank;
    logic [RowBits-BankWidth-1:0] head_address;

    assign op_row_cr0   = sched_table_op_cr0.row[w][RowBits-1:0];
    assign head_bank    = shadow_head_row[BankWidth-1:0];
    assign head_address = shadow_head_row[RowBits-1:BankWidth];

    // The newest write of the op's row, among the queued ones and the one
    // pushed in this cycle, is what the op must carry into CR1.
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow.delete();
        shadow_seq.delete();
        push_count <= 0;
        shadow_size <= 0;
        shadow_head_row <= '0;
        shadow_head_seq <= 0;
        expected_hit_cr1 <= 1'b0;
        forward_seq_cr1 <= 0;
      end else begin
        logic        hit;
        int unsigned seq;
        pac_ct_row_t image;
        hit   = 1'b0;
        seq   = 0;
        image = '0;
        foreach (shadow[e]) begin
          if (shadow[e].row[RowBits-1:0] == op_row_cr0) begin
            hit   = 1'b1;
            seq   = shadow_seq[e];
            image = shadow[e].image;
          end
        end
        if (track_table_write_cc0[w].valid
            && track_table_write_cc0[w].row[RowBits-1:0] == op_row_cr0) begin
          hit   = 1'b1;
          seq   = push_count;
          image = track_table_write_cc0[w].image;
        end
        if (sched_table_op_valid_cr0) begin
          expected_hit_cr1    <= hit;
          expected_image_cr1  <= image;
          forward_seq_cr1 <= seq;
        end

        if (drain_cr0[w] && shadow.size() != 0) begin
          void'(shadow.pop_front());
          void'(shadow_seq.pop_front());
        end
        if (push_cc0[w]) begin
          shadow.push_back(track_table_write_cc0[w]);
          shadow_seq.push_back(push_count);
          push_count <= push_count + 1;
        end
        shadow_size <= shadow.size();
        if (shadow.size() != 0) begin
          shadow_head_row   <= shadow[0].row[RowBits-1:0];
          shadow_head_image <= shadow[0].image;
          shadow_head_seq   <= shadow_seq[0];
        end
      end
    end

    a_push_full :
    assert property (push_cc0[w] |-> int'(table_sched_queue_used[w]) < WriteQueueDepth)
    else $error("way %0d: row write pushed into a full queue", w);

    a_drain_empty :
    assert property (drain_cr0[w] |-> table_sched_queue_used[w] != '0)
    else $error("way %0d: drain from an empty queue", w);

    a_queue_used :
    assert property (int'(table_sched_queue_used[w]) == shadow_size)
    else
      $error(
          "way %0d: queue used %0d, shadow holds %0d", w, table_sched_queue_used[w], shadow_size
      );

    a_drain_order :
    assert property (drain_cr0[w] |-> bank_write_cr0[w][head_bank]
        && bank_address_cr0[w][head_bank] == head_address
        && bank_write_data_cr0[w] == shadow_head_image)
    else $error("way %0d: drain does not write the oldest queued row %0d", w, shadow_head_row);

    a_drain_progress :
    assert property (!table_clear_busy && shadow_size != 0
        && !(sched_table_op_valid_cr0 && sched_table_op_cr0.row[w][BankWidth-1:0] == head_bank)
        |-> drain_cr0[w])
    else $error("way %0d: queue head held although its bank is free", w);

    // QUEUE FORWARDING
    a_forward_hit :
    assert property (valid_cr1 |-> forward_hit_cr1[w] == expected_hit_cr1)
    else
      $error(
          "way %0d: queue forward hit %0b, expected %0b", w, forward_hit_cr1[w], expected_hit_cr1
      );

    a_forward_image :
    assert property (valid_cr1 && expected_hit_cr1 |-> forward_image_cr1[w] == expected_image_cr1)
    else $error("way %0d: forwarded image is not the newest queued write of the row", w);

    // COVERAGE
    // A forwarded entry that drains in CR1, before the op merges, a full
    // queue, and a commit of the op's row in each stage.
    c_forward_drained :
    cover property (valid_cr1 && expected_hit_cr1 && drain_cr0[w] && shadow_size != 0
        && shadow_head_seq == forward_seq_cr1);

    c_queue_full :
    cover property (int'(table_sched_queue_used[w]) == WriteQueueDepth);

    c_commit_cr0 :
    cover property (sched_table_op_valid_cr0 && push_cc0[w]
        && track_table_write_cc0[w].row[RowBits-1:0] == op_row_cr0);

    for (genvar stage = 0; stage < TableDepth - 1; stage++) begin : g_stage
      c_commit :
      cover property (history_valid[stage] && push_cc0[w]
          && track_table_write_cc0[w].row[RowBits-1:0] == history_op[stage].row[w][RowBits-1:0]);
    end

    // ROW MODEL
    // Every row holds its last committed image, or the empty row after the
    // clear. The op at CT0 must carry the image after every commit up to the
    // cycle before, whichever way it got there.
    pac_ct_row_t                    committed         [ROWS_PER_WAY];
    logic        [ROWS_PER_WAY-1:0] committed_valid;
    logic        [     RowBits-1:0] write_row;
    logic        [     RowBits-1:0] model_row_cm0;
    pac_ct_row_t                    expected_rows_ct0;

    assign write_row     = track_table_write_cc0[w].row[RowBits-1:0];
    assign model_row_cm0 = history_op[TableDepth-2].row[w][RowBits-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committed_valid <= '0;
      end else if (push_cc0[w]) begin
        committed_valid[write_row] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push_cc0[w]) begin
        committed[write_row] <= track_table_write_cc0[w].image;
      end
      if (history_valid[TableDepth-2]) begin
        if (push_cc0[w] && write_row == model_row_cm0) begin
          expected_rows_ct0 <= track_table_write_cc0[w].image;
        end else if (committed_valid[model_row_cm0]) begin
          expected_rows_ct0 <= committed[model_row_cm0];
        end else begin
          expected_rows_ct0 <= '0;
        end
      end
    end

    a_row_image :
    assert property (table_track_op_valid_ct0 |-> table_track_rows_ct0[w] == expected_rows_ct0)
    else
      $error(
          "way %0d: row %0d at CT0 is not its last committed image", w, table_track_op_ct0.row[w]
      );

  end

endmodule

bind pac_ct_table pac_ct_table_checker #(.ROWS_PER_WAY(ROWS_PER_WAY)) u_checker (.*);
