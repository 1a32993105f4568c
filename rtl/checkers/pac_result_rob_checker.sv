// Assertions on the result reorder buffers, checked against a shadow model.
module pac_result_rob_checker
  import pac_pkg::*;
#(
    parameter int ROB_SLOTS = RobSlots
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     ig_rob_alloc_ig1,
    input logic          [SourceWidth-1:0]                          ig_rob_source_ig1,
    input logic          [    Sources-1:0]                          rob_ig_full,
    input logic          [    Sources-1:0][       RobSlotWidth-1:0] rob_ig_tail,
    input pac_complete_t                                            bm_complete_rb0,
    input logic                                                     result_tvalid,
    input logic                                                     result_tready,
    input logic          [ResultWidth-1:0]                          result_tdata,
    input logic          [    Sources-1:0]                          read_rb1,
    input logic          [    Sources-1:0][  $clog2(ROB_SLOTS)-1:0] head_rb1,
    input logic          [    Sources-1:0]                          head_ready_rb1,
    input logic          [    Sources-1:0][          ROB_SLOTS-1:0] slot_ready,
    input logic          [    Sources-1:0][$clog2(ROB_SLOTS+1)-1:0] slot_count,
    input logic          [    Sources-1:0]                          release_rb3,
    input logic          [            1:0]                          queue_count_rb3
);

  localparam int SlotIndexWidth = $clog2(ROB_SLOTS);
  localparam int CountWidth = SlotIndexWidth + 1;
  localparam int StageDepth = 2;  // output stage, released and not sent
  localparam int HeldMax = StageDepth + 1;  // read and not sent
  localparam int HeldWidth = 3;
  localparam int HeldDepth = 4;
  localparam int HeldPointerWidth = 2;
  localparam int WaitWidth = SourceWidth + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // EXPECTED RESULT
  // The port carries the stored fields, the source of the slot and 0 in the
  // reserved bits.
  function automatic logic [ResultWidth-1:0] expected_result(pac_result_t result,
                                                             logic [SourceWidth-1:0] source);
    pac_result_t expected;
    expected        = result;
    expected.pad    = '0;
    expected.source = source;
    return expected;
  endfunction

  // EVENTS
  logic                             fill_rb0;
  logic        [   SourceWidth-1:0] fill_source_rb0;
  logic        [SlotIndexWidth-1:0] fill_slot_rb0;
  logic        [   ResultWidth-1:0] fill_result_rb0;
  logic                             fill_rf;
  logic        [   SourceWidth-1:0] fill_source_rf;
  logic        [SlotIndexWidth-1:0] fill_slot_rf;
  logic                             read_any_rb1;
  logic        [   SourceWidth-1:0] read_source_rb1;
  logic                             release_any_rb3;
  logic                             output_fire;
  pac_result_t                      output_result;
  logic        [   SourceWidth-1:0] output_source;

  assign fill_rb0 = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign fill_source_rb0 = bm_complete_rb0.source;
  assign fill_slot_rb0 = bm_complete_rb0.rob_slot[SlotIndexWidth-1:0];
  assign fill_result_rb0 = expected_result(bm_complete_rb0.result, fill_source_rb0);
  assign read_any_rb1 = |read_rb1;
  assign release_any_rb3 = |release_rb3;
  assign output_fire = result_tvalid && result_tready;
  assign output_result = pac_result_t'(result_tdata);
  assign output_source = output_result.source;

  // The slot RAMs and the ready bits take a fill one cycle after the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_rf        <= 1'b0;
      fill_source_rf <= '0;
      fill_slot_rf   <= '0;
    end else begin
      fill_rf        <= fill_rb0;
      fill_source_rf <= fill_source_rb0;
      fill_slot_rf   <= fill_slot_rb0;
    end
  end

  always_comb begin
    read_source_rb1 = '0;
    for (int source = 0; source < Sources; source++) begin
      if (read_rb1[source]) begin
        read_source_rb1 = SourceWidth'(source);
      end
    end
  end

  // SHADOW SLOTS
  // A slot is allocated from allocation to release, filled from its fill at the
  // port to release, and ready from its write a cycle later to its read.
  logic [Sources-1:0][     ROB_SLOTS-1:0] model_allocated;
  logic [Sources-1:0][     ROB_SLOTS-1:0] model_filled;
  logic [Sources-1:0][     ROB_SLOTS-1:0] model_ready;
  logic [Sources-1:0][SlotIndexWidth-1:0] model_head;
  logic [Sources-1:0][SlotIndexWidth-1:0] model_tail;
  logic [Sources-1:0][SlotIndexWidth-1:0] model_free;  // oldest slot not released
  logic [Sources-1:0][    CountWidth-1:0] model_count;  // allocated
  logic [Sources-1:0]                     model_alloc;
  logic [Sources-1:0]                     model_head_filled;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      model_alloc[source] = ig_rob_alloc_ig1 && ig_rob_source_ig1 == SourceWidth'(source);
      model_head_filled[source] = model_ready[source][model_head[source]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_allocated <= '0;
      model_filled <= '0;
      model_ready <= '0;
      model_head <= '0;
      model_tail <= '0;
      model_free <= '0;
      model_count <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (model_alloc[source]) begin
          model_allocated[source][model_tail[source]] <= 1'b1;
          model_tail[source] <= model_tail[source] + SlotIndexWidth'(1);
        end
        if (fill_rb0 && fill_source_rb0 == SourceWidth'(source)) begin
          model_filled[source][fill_slot_rb0] <= 1'b1;
        end
        if (fill_rf && fill_source_rf == SourceWidth'(source)) begin
          model_ready[source][fill_slot_rf] <= 1'b1;
        end
        if (read_rb1[source]) begin
          model_ready[source][model_head[source]] <= 1'b0;
          model_head[source] <= model_head[source] + SlotIndexWidth'(1);
        end
        if (release_rb3[source]) begin
          model_allocated[source][model_free[source]] <= 1'b0;
          model_filled[source][model_free[source]] <= 1'b0;
          model_free[source] <= model_free[source] + SlotIndexWidth'(1);
        end
        if (model_alloc[source] && !release_rb3[source]) begin
          model_count[source] <= model_count[source] + CountWidth'(1);
        end else if (!model_alloc[source] && release_rb3[source]) begin
          model_count[source] <= model_count[source] - CountWidth'(1);
        end
      end
    end
  end

  // SEQUENCE NUMBERS
  // Results are numbered per source in allocation order. The numbers wrap at
  // twice the slot count, more than a source can span with its slots and the
  // output stage.
  localparam int SeqWidth = SlotIndexWidth + 1;
  localparam int SeqDepth = 2 * ROB_SLOTS;

  logic [    Sources-1:0][SeqWidth-1:0] alloc_seq;
  logic [    Sources-1:0][SeqWidth-1:0] read_seq;
  logic [    Sources-1:0][SeqWidth-1:0] release_seq;
  logic [    Sources-1:0][SeqWidth-1:0] leave_seq;
  logic [ResultWidth-1:0]               seq_data    [Sources][SeqDepth];
  logic [   SeqWidth-1:0]               fill_offset;
  logic [   SeqWidth-1:0]               fill_seq;

  assign fill_offset = SeqWidth'(SlotIndexWidth'(fill_slot_rb0 - read_seq[fill_source_rb0][SlotIndexWidth-1:0]));
  assign fill_seq = read_seq[fill_source_rb0] + fill_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_seq   <= '0;
      read_seq    <= '0;
      release_seq <= '0;
      leave_seq   <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (model_alloc[source]) begin
          alloc_seq[source] <= alloc_seq[source] + 1'b1;
        end
        if (read_rb1[source]) begin
          read_seq[source] <= read_seq[source] + 1'b1;
        end
        if (release_rb3[source]) begin
          release_seq[source] <= release_seq[source] + 1'b1;
        end
        if (output_fire && output_source == SourceWidth'(source)) begin
          leave_seq[source] <= leave_seq[source] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_rb0) begin
      seq_data[fill_source_rb0][fill_seq] <= fill_result_rb0;
    end
  end

  // EXPECTED OUTPUT ORDER
  // Results read and not yet sent, in read order. A result read in one cycle
  // reaches the port two cycles later.
  logic [     ResultWidth-1:0] held_data                             [HeldDepth];
  logic [HeldPointerWidth-1:0] held_read_pointer;
  logic [HeldPointerWidth-1:0] held_write_pointer;
  logic [       HeldWidth-1:0] held_count;
  logic                        read_any_rb2;
  logic [       HeldWidth-1:0] stage_count;  // released and not sent

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_read_pointer <= '0;
      held_write_pointer <= '0;
      held_count <= '0;
      read_any_rb2 <= 1'b0;
      stage_count <= '0;
    end else begin
      if (read_any_rb1) begin
        held_data[held_write_pointer] <= seq_data[read_source_rb1][read_seq[read_source_rb1]];
        held_write_pointer <= held_write_pointer + 1'b1;
      end
      if (output_fire) begin
        held_read_pointer <= held_read_pointer + 1'b1;
      end
      held_count   <= held_count + HeldWidth'(read_any_rb1) - HeldWidth'(output_fire);
      read_any_rb2 <= read_any_rb1;
      stage_count  <= stage_count + HeldWidth'(release_any_rb3) - HeldWidth'(output_fire);
    end
  end

  // ALLOCATION
  a_alloc_not_full :
  assert property (ig_rob_alloc_ig1 |-> !rob_ig_full[ig_rob_source_ig1])
  else $error("allocation on full source %0d", ig_rob_source_ig1);

  for (genvar source = 0; source < Sources; source++) begin : g_source
    a_full_exact :
    assert property (rob_ig_full[source] == (model_count[source] == CountWidth'(ROB_SLOTS)))
    else
      $error(
          "source %0d full %0b with %0d slots held",
          source,
          rob_ig_full[source],
          model_count[source]
      );

    a_tail_exact :
    assert property (rob_ig_tail[source] == RobSlotWidth'(model_tail[source]))
    else
      $error("source %0d tail %0d, expected %0d", source, rob_ig_tail[source], model_tail[source]);

    // OCCUPANCY
    a_count_exact :
    assert property (slot_count[source] == model_count[source])
    else
      $error(
          "source %0d holds %0d slots, expected %0d",
          source,
          slot_count[source],
          model_count[source]
      );

    a_count_bound :
    assert property (slot_count[source] <= CountWidth'(ROB_SLOTS))
    else $error("source %0d holds %0d slots of %0d", source, slot_count[source], ROB_SLOTS);

    a_unsent_bound :
    assert property (SeqWidth'(alloc_seq[source] - leave_seq[source])
        <= SeqWidth'(ROB_SLOTS + StageDepth))
    else
      $error(
          "source %0d has %0d results not sent",
          source,
          SeqWidth'(alloc_seq[source] - leave_seq[source])
      );

    // READ ORDER
    a_read_oldest :
    assert property (read_rb1[source] |-> head_rb1[source] == model_head[source])
    else
      $error(
          "source %0d read slot %0d, oldest is %0d", source, head_rb1[source], model_head[source]
      );

    a_read_allocated :
    assert property (read_rb1[source] |-> model_allocated[source][model_head[source]])
    else $error("source %0d read slot %0d, which is not allocated", source, model_head[source]);

    a_read_filled :
    assert property (read_rb1[source] |-> model_head_filled[source])
    else $error("source %0d read slot %0d before it was filled", source, model_head[source]);

    a_head_ready_exact :
    assert property (head_ready_rb1[source] == model_head_filled[source])
    else
      $error(
          "source %0d head ready %0b, slot %0d filled %0b",
          source,
          head_ready_rb1[source],
          model_head[source],
          model_head_filled[source]
      );

    // RELEASE ORDER
    // A slot is released after its read, oldest first.
    a_release_read :
    assert property (release_rb3[source] |-> release_seq[source] != read_seq[source])
    else $error("source %0d released slot %0d before its read", source, model_free[source]);

    a_read_released :
    assert property (SeqWidth'(read_seq[source] - release_seq[source]) <= SeqWidth'(HeldMax))
    else
      $error(
          "source %0d has %0d slots read and not released",
          source,
          SeqWidth'(read_seq[source] - release_seq[source])
      );

    // ROUND ROBIN
    logic [WaitWidth-1:0] passed_over;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over <= '0;
      end else if (read_rb1[source] || !model_head_filled[source]) begin
        passed_over <= '0;
      end else if (read_any_rb1) begin
        passed_over <= passed_over + WaitWidth'(1);
      end
    end

    a_round_robin :
    assert property (passed_over < WaitWidth'(Sources))
    else $error("source %0d passed over %0d times", source, passed_over);
  end

  // READY BITS
  a_ready_exact :
  assert property (slot_ready == model_ready)
  else $error("slot ready bits differ from the filled and unread slots");

  // FILL
  // A slot is filled once while it is allocated and before its read.
  a_fill_allocated :
  assert property (fill_rb0 |-> model_allocated[fill_source_rb0][fill_slot_rb0])
  else $error("fill of unallocated slot %0d of source %0d", fill_slot_rb0, fill_source_rb0);

  a_fill_once :
  assert property (fill_rb0 |-> !model_filled[fill_source_rb0][fill_slot_rb0])
  else $error("second fill of slot %0d of source %0d", fill_slot_rb0, fill_source_rb0);

  a_fill_unread :
  assert property (fill_rb0 |-> fill_offset
      < SeqWidth'(alloc_seq[fill_source_rb0] - read_seq[fill_source_rb0]))
  else $error("fill of slot %0d of source %0d after its read", fill_slot_rb0, fill_source_rb0);

  // READ ISSUE
  a_read_onehot :
  assert property ($onehot0(read_rb1))
  else $error("reads on several sources %b", read_rb1);

  a_read_progress :
  assert property (((|model_head_filled) && held_count < HeldWidth'(HeldMax)) |-> read_any_rb1)
  else $error("ready head %b not read with %0d results held", model_head_filled, held_count);

  a_held_bound :
  assert property (held_count <= HeldWidth'(HeldMax))
  else $error("%0d results held", held_count);

  // OUTPUT STAGE
  a_release_onehot :
  assert property ($onehot0(release_rb3))
  else $error("releases on several sources %b", release_rb3);

  a_stage_bound :
  assert property (stage_count <= HeldWidth'(StageDepth))
  else $error("%0d released results not sent", stage_count);

  a_stage_count :
  assert property (HeldWidth'(queue_count_rb3) == stage_count)
  else $error("output stage holds %0d results, expected %0d", queue_count_rb3, stage_count);

  // RESULT PORT
  a_valid_known :
  assert property (!$isunknown(result_tvalid))
  else $error("result_tvalid unknown");

  a_valid_exact :
  assert property (result_tvalid == (held_count != HeldWidth'(read_any_rb2)))
  else
    $error(
        "result_tvalid %0b with %0d results held, %0b in the read",
        result_tvalid,
        held_count,
        read_any_rb2
    );

  a_data_exact :
  assert property (result_tvalid |-> result_tdata == held_data[held_read_pointer])
  else $error("result_tdata %h, expected %h", result_tdata, held_data[held_read_pointer]);

  a_valid_held :
  assert property (result_tvalid && !result_tready |=> result_tvalid)
  else $error("result_tvalid dropped while stalled");

  a_data_stable :
  assert property (result_tvalid && !result_tready |=> $stable(result_tdata))
  else $error("result_tdata changed while stalled");

  // PORT ORDER
  // A transfer carries the oldest result of its source not yet sent, read
  // from its slot before.
  a_leave_oldest :
  assert property (output_fire |-> leave_seq[output_source] != read_seq[output_source]
      && result_tdata == seq_data[output_source][leave_seq[output_source]])
  else
    $error(
        "source %0d sent %h, oldest unsent is %h",
        output_source,
        result_tdata,
        seq_data[output_source][leave_seq[output_source]]
    );

  a_leave_released :
  assert property (output_fire |-> leave_seq[output_source] != release_seq[output_source]
      || release_rb3[output_source])
  else $error("source %0d sent a result that still holds its slot", output_source);

  // SERVICE BOUND
  // With the port ready in every cycle, the oldest unsent result of a source
  // leaves within Sources + 3 cycles once it is filled: up to three results
  // ahead of it are held behind the slots and every other source is read once.
  localparam int ServiceBound = Sources + HeldMax;
  localparam int ServiceWidth = 4;

  for (genvar source = 0; source < Sources; source++) begin : g_service
    logic                    head_ready;
    logic [ServiceWidth-1:0] service_wait;

    assign head_ready = leave_seq[source] != read_seq[source] || model_head_filled[source];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        service_wait <= '0;
      end else if (!head_ready || !result_tready
                   || (output_fire && output_source == SourceWidth'(source))) begin
        service_wait <= '0;
      end else if (service_wait != '1) begin
        service_wait <= service_wait + 1'b1;
      end
    end

    a_service_bound :
    assert property (service_wait < ServiceWidth'(ServiceBound))
    else $error("source %0d oldest result waited %0d ready cycles", source, service_wait);
  end

endmodule

bind pac_result_rob pac_result_rob_checker #(.ROB_SLOTS(ROB_SLOTS)) u_checker (.*);
