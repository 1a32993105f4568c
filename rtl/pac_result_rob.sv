// Per-source reorder buffers that return results in acceptance order.
module pac_result_rob
  import pac_pkg::*;
#(
    parameter int ROB_SLOTS = RobSlots
) (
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

  // SIZES
  localparam int RobSlotsMin = RobSlots < 128 ? RobSlots : 128;
  localparam int SlotIndexWidth = $clog2(ROB_SLOTS);
  localparam int CountWidth = SlotIndexWidth + 1;
  localparam int StorageLatency = 2;  // registered row select
  localparam int QueueDepth = 2;  // output stage
  localparam int QueuePointerWidth = 1;
  localparam int QueueCountWidth = 2;
  localparam int HeldMax = QueueDepth + 1;  // output stage plus the storage read register
  localparam int HeldWidth = 3;

  if (ROB_SLOTS < RobSlotsMin || ROB_SLOTS > RobSlots || (ROB_SLOTS & (ROB_SLOTS - 1)) != 0)
  begin : g_bad_slots
    $error(
        "pac_result_rob: ROB_SLOTS %0d is not a power of two from %0d to %0d",
        ROB_SLOTS,
        RobSlotsMin,
        RobSlots
    );
  end

  // STORED RESULT
  // The source comes from the RAM that held the result and the reserved bits
  // are 0, so neither is stored.
  typedef struct packed {
    pac_status_e                 status;
    logic [TenantWidth-1:0]      tenant;
    logic [PriorityWidth-1:0]    rule_priority;
    logic [ResultIndexWidth-1:0] rule_index;
    logic [ActionWidth-1:0]      action;
    logic [TagWidth-1:0]         tag;
  } slot_entry_t;

  localparam int SlotEntryWidth = $bits(slot_entry_t);

  // ALLOCATION DECODE
  logic [Sources-1:0] alloc_ig1;

  always_comb begin
    alloc_ig1 = '0;
    if (ig_rob_alloc_ig1) begin
      alloc_ig1[ig_rob_source_ig1] = 1'b1;
    end
  end

  // FILL DECODE
  logic                      fill_any_rb0;
  logic [SlotIndexWidth-1:0] fill_slot_rb0;
  logic [       Sources-1:0] fill_rb0;

  assign fill_any_rb0  = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign fill_slot_rb0 = bm_complete_rb0.rob_slot[SlotIndexWidth-1:0];

  always_comb begin
    fill_rb0 = '0;
    if (fill_any_rb0) begin
      fill_rb0[bm_complete_rb0.source] = 1'b1;
    end
  end

  // FILL REGISTER
  // Each source registers its own copy of the completion before the fill reaches
  // its slot RAMs, because a single copy of the result drives every macro of all
  // sources at full size. The ready bits take the fill from the same registers,
  // so a slot is never read in the cycle it is written.
  slot_entry_t                                   write_entry_rb0;
  logic        [Sources-1:0]                     fill_rf;
  logic        [Sources-1:0][SlotIndexWidth-1:0] fill_slot_rf;
  slot_entry_t [Sources-1:0]                     write_entry_rf;
  logic        [Sources-1:0][     ROB_SLOTS-1:0] slot_set_rf;

  always_comb begin
    write_entry_rb0.status        = bm_complete_rb0.result.status;
    write_entry_rb0.tenant        = bm_complete_rb0.result.tenant;
    write_entry_rb0.rule_priority = bm_complete_rb0.result.rule_priority;
    write_entry_rb0.rule_index    = bm_complete_rb0.result.rule_index;
    write_entry_rb0.action        = bm_complete_rb0.result.action;
    write_entry_rb0.tag           = bm_complete_rb0.result.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_rf <= '0;
    end else begin
      fill_rf <= fill_rb0;
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_fill
    always_ff @(posedge clk) begin
      if (fill_rb0[source]) begin
        fill_slot_rf[source]   <= fill_slot_rb0;
        write_entry_rf[source] <= write_entry_rb0;
      end
    end
  end

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      slot_set_rf[source] = '0;
      if (fill_rf[source]) begin
        slot_set_rf[source][fill_slot_rf[source]] = 1'b1;
      end
    end
  end

  // HEAD PICK
  // Each head has a registered ready bit, so the pick never waits for the
  // select over all slots of a source.
  logic [        Sources-1:0][     ROB_SLOTS-1:0] slot_ready;
  logic [        Sources-1:0][SlotIndexWidth-1:0] head_rb1;
  logic [        Sources-1:0][SlotIndexWidth-1:0] head_after_rb1;
  logic [        Sources-1:0]                     head_ready_rb1;
  logic [        Sources-1:0]                     read_request_rb1;
  logic [        Sources-1:0]                     read_rb1;
  logic                                           read_valid_rb1;
  logic [    SourceWidth-1:0]                     read_source_rb1;
  logic [      HeldWidth-1:0]                     held_count_rb1;
  logic                                           read_space_rb1;
  logic                                           read_valid_rb2;
  logic                                           output_valid_rb3;
  logic [QueueCountWidth-1:0]                     queue_count_rb3;

  // A read is issued only when its result will find room whatever the port
  // does, so result_tready never reaches the head pick.
  assign held_count_rb1 = HeldWidth'(queue_count_rb3) + HeldWidth'(output_valid_rb3)
                          + HeldWidth'(read_valid_rb2);
  assign read_space_rb1 = held_count_rb1 < HeldWidth'(HeldMax);
  assign read_request_rb1 = read_space_rb1 ? head_ready_rb1 : '0;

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
  logic [Sources-1:0][ROB_SLOTS-1:0] slot_clear_rb1;
  logic [Sources-1:0][ROB_SLOTS-1:0] slot_ready_next;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      slot_clear_rb1[source] = '0;
      if (read_rb1[source]) begin
        slot_clear_rb1[source][head_rb1[source]] = 1'b1;
      end
      slot_ready_next[source] = (slot_ready[source] & ~slot_clear_rb1[source])
                                | slot_set_rf[source];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ready <= '0;
    end else begin
      slot_ready <= slot_ready_next;
    end
  end

  // RELEASE
  logic                   output_leave_rb3;
  logic [SourceWidth-1:0] output_source_rb3;
  logic [    Sources-1:0] release_rb3;

  always_comb begin
    release_rb3 = '0;
    if (output_leave_rb3) begin
      release_rb3[output_source_rb3] = 1'b1;
    end
  end

  // HEAD, TAIL AND COUNT
  logic [Sources-1:0][SlotIndexWidth-1:0] tail_ig1;
  logic [Sources-1:0][CountWidth-1:0] slot_count;  // slots taken and not released

  for (genvar source = 0; source < Sources; source++) begin : g_pointers
    logic head_fill_rf;
    logic head_after_fill_rf;
    logic head_ready_next;
    logic full_next;

    // Next head ready bit
    // After a read the new head is the slot after the old one, which the read
    // does not clear. A fill in this cycle is not yet in the ready bits.
    assign head_fill_rf = fill_rf[source] && fill_slot_rf[source] == head_rb1[source];
    assign head_after_fill_rf = fill_rf[source]
        && fill_slot_rf[source] == head_after_rb1[source];

    always_comb begin
      if (read_rb1[source]) begin
        head_ready_next = slot_ready[source][head_after_rb1[source]] || head_after_fill_rf;
      end else begin
        head_ready_next = head_ready_rb1[source] || head_fill_rf;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_ready_rb1[source] <= 1'b0;
      end else begin
        head_ready_rb1[source] <= head_ready_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_rb1[source]       <= '0;
        head_after_rb1[source] <= SlotIndexWidth'(1);
      end else if (read_rb1[source]) begin
        head_rb1[source]       <= head_after_rb1[source];
        head_after_rb1[source] <= head_after_rb1[source] + SlotIndexWidth'(1);
      end
    end

    // Tail and full
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_ig1[source] <= '0;
      end else if (alloc_ig1[source]) begin
        tail_ig1[source] <= tail_ig1[source] + SlotIndexWidth'(1);
      end
    end

    assign rob_ig_tail[source] = RobSlotWidth'(tail_ig1[source]);

    // The increment and decrement come from the count alone, so the late
    // allocation only selects between them.
    logic [CountWidth-1:0] slot_count_up;
    logic [CountWidth-1:0] slot_count_down;

    assign slot_count_up   = slot_count[source] + CountWidth'(1);
    assign slot_count_down = slot_count[source] - CountWidth'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_count[source] <= '0;
      end else if (alloc_ig1[source] && !release_rb3[source]) begin
        slot_count[source] <= slot_count_up;
      end else if (!alloc_ig1[source] && release_rb3[source]) begin
        slot_count[source] <= slot_count_down;
      end
    end

    always_comb begin
      full_next = rob_ig_full[source];
      if (release_rb3[source]) begin
        full_next = 1'b0;
      end else if (alloc_ig1[source]) begin
        full_next = slot_count[source] == CountWidth'(ROB_SLOTS - 1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rob_ig_full[source] <= 1'b0;
      end else if (release_rb3[source] || alloc_ig1[source]) begin
        rob_ig_full[source] <= full_next;
      end
    end
  end

  // SLOT STORAGE
  // One RAM per source, read at the head. The read address comes straight
  // from the head register, and only the read enable waits for the pick.
  logic [Sources-1:0][SlotEntryWidth-1:0] read_entry_rb3;

  for (genvar source = 0; source < Sources; source++) begin : g_storage
    pac_ram_1r1w #(
        .DEPTH       (ROB_SLOTS),
        .WIDTH       (SlotEntryWidth),
        .READ_LATENCY(StorageLatency)
    ) u_slot_ram (
        .clk          (clk),
        .write_enable (fill_rf[source]),
        .write_address(fill_slot_rf[source]),
        .write_data   (write_entry_rf[source]),
        .read_enable  (read_rb1[source]),
        .read_address (head_rb1[source]),
        .read_data    (read_entry_rb3[source])
    );
  end

  // READ PIPELINE
  // The storage read register is the last stage before the output stage. Its
  // result keeps the slot until it moves on.
  logic [SourceWidth-1:0] read_source_rb2;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_rb3 <= 1'b0;
    end else if (read_valid_rb2 || output_leave_rb3) begin
      output_valid_rb3 <= read_valid_rb2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_source_rb3 <= '0;
    end else if (read_valid_rb2) begin
      output_source_rb3 <= read_source_rb2;
    end
  end

  slot_entry_t output_entry_rb3;
  pac_result_t output_result_rb3;

  assign output_entry_rb3 = read_entry_rb3[output_source_rb3];

  always_comb begin
    output_result_rb3               = '0;
    output_result_rb3.status        = output_entry_rb3.status;
    output_result_rb3.source        = output_source_rb3;
    output_result_rb3.tenant        = output_entry_rb3.tenant;
    output_result_rb3.rule_priority = output_entry_rb3.rule_priority;
    output_result_rb3.rule_index    = output_entry_rb3.rule_index;
    output_result_rb3.action        = output_entry_rb3.action;
    output_result_rb3.tag           = output_entry_rb3.tag;
  end

  // OUTPUT QUEUE
  logic [       QueueDepth-1:0][ResultWidth-1:0] queue_data_rb3;
  logic [QueuePointerWidth-1:0]                  queue_read_pointer_rb3;
  logic [QueuePointerWidth-1:0]                  queue_write_pointer_rb3;
  logic                                          queue_empty_rb3;
  logic                                          queue_full_rb3;
  logic                                          queue_push_rb3;
  logic                                          queue_pop_rb3;

  assign queue_empty_rb3  = queue_count_rb3 == '0;
  assign queue_full_rb3   = queue_count_rb3 == QueueCountWidth'(QueueDepth);
  assign queue_pop_rb3    = !queue_empty_rb3 && result_tready;
  assign output_leave_rb3 = output_valid_rb3 && (!queue_full_rb3 || result_tready);

  // The read result bypasses an empty queue so that an idle result leaves in
  // the cycle it arrives.
  assign queue_push_rb3   = output_leave_rb3 && !(queue_empty_rb3 && result_tready);

  always_ff @(posedge clk) begin
    if (queue_push_rb3) begin
      queue_data_rb3[queue_write_pointer_rb3] <= output_result_rb3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_pointer_rb3 <= '0;
    end else if (queue_push_rb3) begin
      queue_write_pointer_rb3 <= queue_write_pointer_rb3 + QueuePointerWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_pointer_rb3 <= '0;
    end else if (queue_pop_rb3) begin
      queue_read_pointer_rb3 <= queue_read_pointer_rb3 + QueuePointerWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_rb3 <= '0;
    end else if (queue_push_rb3 != queue_pop_rb3) begin
      queue_count_rb3 <= queue_push_rb3 ? queue_count_rb3 + QueueCountWidth'(1)
                                        : queue_count_rb3 - QueueCountWidth'(1);
    end
  end

  // RESULT PORT
  assign result_tvalid = !queue_empty_rb3 || output_valid_rb3;
  assign result_tdata  = queue_empty_rb3 ? output_result_rb3 : queue_data_rb3[queue_read_pointer_rb3];

endmodule
