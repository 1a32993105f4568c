// Per-source reorder buffers that return results in acceptance order.
module pac_result_rob
  import pac_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input  logic                                     ig_rob_alloc_ig1,
    input  logic [SourceWidth-1:0]                   ig_rob_source_ig1,
    output logic [    Sources-1:0]                   rob_ig_full,
    output logic [    Sources-1:0][RobSlotWidth-1:0] rob_ig_tail,

    // COMPLETION
    input pac_complete_t bm_complete_rb0,

    // RESULT PORT
    output logic                   result_tvalid,
    input  logic                   result_tready,
    output logic [ResultWidth-1:0] result_tdata
);

  localparam int QueueDepth = 2;
  localparam int QueuePointerWidth = 1;
  localparam int QueueCountWidth = 2;

  // ALLOCATION DECODE
  logic [Sources-1:0] alloc_ig1;

  always_comb begin
    alloc_ig1 = '0;
    if (ig_rob_alloc_ig1) begin
      alloc_ig1[ig_rob_source_ig1] = 1'b1;
    end
  end

  // FILL DECODE
  logic [Sources-1:0]               fill_rb0;
  logic [Sources-1:0][RobSlots-1:0] slot_set_rb0;

  always_comb begin
    fill_rb0 = '0;
    if (bm_complete_rb0.valid && !bm_complete_rb0.recirculate) begin
      fill_rb0[bm_complete_rb0.source] = 1'b1;
    end
  end

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      slot_set_rb0[source] = '0;
      if (fill_rb0[source]) begin
        slot_set_rb0[source][bm_complete_rb0.rob_slot] = 1'b1;
      end
    end
  end

  // HEAD PICK
  logic [        Sources-1:0][    RobSlots-1:0] slot_ready;
  logic [        Sources-1:0][RobSlotWidth-1:0] head_rb1;
  logic [        Sources-1:0]                   head_ready_rb1;
  logic [        Sources-1:0]                   read_request_rb1;
  logic [        Sources-1:0]                   read_rb1;
  logic                                         read_valid_rb1;
  logic [    SourceWidth-1:0]                   read_source_rb1;
  logic                                         queue_space_rb1;
  logic [QueueCountWidth-1:0]                   queue_count_rb2;
  logic                                         read_valid_rb2;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      head_ready_rb1[source] = slot_ready[source][head_rb1[source]];
    end
  end

  // A read is issued only when the queue can take its data whatever the port
  // does, so result_tready never reaches the head pick.
  assign queue_space_rb1 = (queue_count_rb2 + QueueCountWidth'(read_valid_rb2))
                           < QueueCountWidth'(QueueDepth);
  assign read_request_rb1 = queue_space_rb1 ? head_ready_rb1 : '0;

  pac_rr_arbiter #(
      .N(Sources)
  ) u_source_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_request_rb1),
      .advance    (1'b1),
      .grant      (read_rb1),
      .grant_valid(read_valid_rb1)
  );

  always_comb begin
    read_source_rb1 = '0;
    for (int source = 0; source < Sources; source++) begin
      if (read_rb1[source]) begin
        read_source_rb1 = SourceWidth'(source);
      end
    end
  end

  // SLOT READY BITS
  logic [Sources-1:0][RobSlots-1:0] slot_clear_rb1;
  logic [Sources-1:0][RobSlots-1:0] slot_ready_next;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      slot_clear_rb1[source] = '0;
      if (read_rb1[source]) begin
        slot_clear_rb1[source][head_rb1[source]] = 1'b1;
      end
      slot_ready_next[source] = (slot_ready[source] & ~slot_clear_rb1[source]) | slot_set_rb0[source];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ready <= '0;
    end else begin
      slot_ready <= slot_ready_next;
    end
  end

  // HEAD, TAIL AND FULL
  for (genvar source = 0; source < Sources; source++) begin : g_pointers
    logic full_next;

    always_comb begin
      full_next = rob_ig_full[source];
      if (read_rb1[source]) begin
        full_next = 1'b0;
      end else if (alloc_ig1[source]) begin
        full_next = (rob_ig_tail[source] + RobSlotWidth'(1)) == head_rb1[source];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_rb1[source] <= '0;
      end else if (read_rb1[source]) begin
        head_rb1[source] <= head_rb1[source] + RobSlotWidth'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rob_ig_tail[source] <= '0;
      end else if (alloc_ig1[source]) begin
        rob_ig_tail[source] <= rob_ig_tail[source] + RobSlotWidth'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rob_ig_full[source] <= 1'b0;
      end else if (read_rb1[source] || alloc_ig1[source]) begin
        rob_ig_full[source] <= full_next;
      end
    end
  end

  // SLOT STORAGE
  logic [Sources-1:0][ResultWidth-1:0] slot_data_rb2;

  for (genvar source = 0; source < Sources; source++) begin : g_storage
    pac_ram_1r1w #(
        .DEPTH(RobSlots),
        .WIDTH(ResultWidth)
    ) u_slot_ram (
        .clk          (clk),
        .write_enable (fill_rb0[source]),
        .write_address(bm_complete_rb0.rob_slot),
        .write_data   (bm_complete_rb0.result),
        .read_enable  (read_rb1[source]),
        .read_address (head_rb1[source]),
        .read_data    (slot_data_rb2[source])
    );
  end

  // READ RETURN
  logic [SourceWidth-1:0] read_source_rb2;
  logic [ResultWidth-1:0] read_data_rb2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_rb2 <= 1'b0;
    end else begin
      read_valid_rb2 <= read_valid_rb1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_source_rb2 <= '0;
    end else if (read_valid_rb1) begin
      read_source_rb2 <= read_source_rb1;
    end
  end

  assign read_data_rb2 = slot_data_rb2[read_source_rb2];

  // OUTPUT QUEUE
  logic [       QueueDepth-1:0][ResultWidth-1:0] queue_data_rb2;
  logic [QueuePointerWidth-1:0]                  queue_read_pointer_rb2;
  logic [QueuePointerWidth-1:0]                  queue_write_pointer_rb2;
  logic                                          queue_empty_rb2;
  logic                                          queue_push_rb2;
  logic                                          queue_pop_rb2;

  assign queue_empty_rb2 = queue_count_rb2 == '0;
  assign queue_pop_rb2   = !queue_empty_rb2 && result_tready;

  // Returning data bypasses an empty queue so that an idle result leaves one
  // cycle after its read.
  assign queue_push_rb2  = read_valid_rb2 && !(queue_empty_rb2 && result_tready);

  always_ff @(posedge clk) begin
    if (queue_push_rb2) begin
      queue_data_rb2[queue_write_pointer_rb2] <= read_data_rb2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_pointer_rb2 <= '0;
    end else if (queue_push_rb2) begin
      queue_write_pointer_rb2 <= queue_write_pointer_rb2 + QueuePointerWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_pointer_rb2 <= '0;
    end else if (queue_pop_rb2) begin
      queue_read_pointer_rb2 <= queue_read_pointer_rb2 + QueuePointerWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_rb2 <= '0;
    end else if (queue_push_rb2 != queue_pop_rb2) begin
      queue_count_rb2 <= queue_push_rb2 ? queue_count_rb2 + QueueCountWidth'(1)
                                        : queue_count_rb2 - QueueCountWidth'(1);
    end
  end

  // RESULT PORT
  assign result_tvalid = !queue_empty_rb2 || read_valid_rb2;
  assign result_tdata  = queue_empty_rb2 ? read_data_rb2 : queue_data_rb2[queue_read_pointer_rb2];

endmodule
