// Assertions on the result reorder buffers, checked against a shadow model.
module pac_result_rob_checker
  import pac_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              ig_rob_alloc_ig1,
    input logic          [SourceWidth-1:0]                   ig_rob_source_ig1,
    input logic          [    Sources-1:0]                   rob_ig_full,
    input logic          [    Sources-1:0][RobSlotWidth-1:0] rob_ig_tail,
    input pac_complete_t                                     bm_complete_rb0,
    input logic                                              result_tvalid,
    input logic                                              result_tready,
    input logic          [ResultWidth-1:0]                   result_tdata,
    input logic          [    Sources-1:0]                   read_rb1,
    input logic          [    Sources-1:0][RobSlotWidth-1:0] head_rb1
);

  localparam int HeldMax = 2;  // output queue plus the read in flight
  localparam int HeldWidth = 3;
  localparam int CountWidth = RobSlotWidth + 1;
  localparam int WaitWidth = SourceWidth + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // EVENTS
  logic                    fill_rb0;
  logic [ SourceWidth-1:0] fill_source_rb0;
  logic [RobSlotWidth-1:0] fill_slot_rb0;
  logic                    read_any_rb1;
  logic [ SourceWidth-1:0] read_source_rb1;
  logic                    output_fire;

  assign fill_rb0 = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign fill_source_rb0 = bm_complete_rb0.source;
  assign fill_slot_rb0 = bm_complete_rb0.rob_slot;
  assign read_any_rb1 = |read_rb1;
  assign output_fire = result_tvalid && result_tready;

  always_comb begin
    read_source_rb1 = '0;
    for (int source = 0; source < Sources; source++) begin
      if (read_rb1[source]) begin
        read_source_rb1 = SourceWidth'(source);
      end
    end
  end

  // SHADOW SLOTS
  logic [    Sources-1:0][    RobSlots-1:0] model_allocated;
  logic [    Sources-1:0][    RobSlots-1:0] model_filled;
  logic [    Sources-1:0][RobSlotWidth-1:0] model_head;
  logic [    Sources-1:0][RobSlotWidth-1:0] model_tail;
  logic [    Sources-1:0][  CountWidth-1:0] model_count;
  logic [ResultWidth-1:0]                   model_data        [Sources][RobSlots];
  logic [    Sources-1:0]                   model_head_filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_allocated <= '0;
      model_filled <= '0;
      model_head <= '0;
      model_tail <= '0;
      model_count <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (ig_rob_alloc_ig1 && ig_rob_source_ig1 == SourceWidth'(source)) begin
          model_allocated[source][model_tail[source]] <= 1'b1;
          model_tail[source] <= model_tail[source] + RobSlotWidth'(1);
        end
        if (fill_rb0 && fill_source_rb0 == SourceWidth'(source)) begin
          model_filled[source][fill_slot_rb0] <= 1'b1;
        end
        if (read_rb1[source]) begin
          model_allocated[source][model_head[source]] <= 1'b0;
          model_filled[source][model_head[source]] <= 1'b0;
          model_head[source] <= model_head[source] + RobSlotWidth'(1);
        end
        if ((ig_rob_alloc_ig1 && ig_rob_source_ig1 == SourceWidth'(source)) && !read_rb1[source]) begin
          model_count[source] <= model_count[source] + CountWidth'(1);
        end else if (!(ig_rob_alloc_ig1 && ig_rob_source_ig1 == SourceWidth'(source))
                     && read_rb1[source]) begin
          model_count[source] <= model_count[source] - CountWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_rb0) begin
      model_data[fill_source_rb0][fill_slot_rb0] <= bm_complete_rb0.result;
    end
  end

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      model_head_filled[source] = model_filled[source][model_head[source]];
    end
  end

  // EXPECTED OUTPUT ORDER
  logic [ResultWidth-1:0] held_data          [HeldMax];
  logic                   held_read_pointer;
  logic                   held_write_pointer;
  logic [  HeldWidth-1:0] held_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_read_pointer <= 1'b0;
      held_write_pointer <= 1'b0;
      held_count <= '0;
    end else begin
      if (read_any_rb1) begin
        held_data[held_write_pointer] <= model_data[read_source_rb1][model_head[read_source_rb1]];
        held_write_pointer <= !held_write_pointer;
      end
      if (output_fire) begin
        held_read_pointer <= !held_read_pointer;
      end
      held_count <= held_count + HeldWidth'(read_any_rb1) - HeldWidth'(output_fire);
    end
  end

  // ALLOCATION
  a_alloc_not_full :
  assert property (ig_rob_alloc_ig1 |-> !rob_ig_full[ig_rob_source_ig1])
  else $error("allocation on full source %0d", ig_rob_source_ig1);

  a_alloc_tail :
  assert property (ig_rob_alloc_ig1 |-> rob_ig_tail[ig_rob_source_ig1] == model_tail[ig_rob_source_ig1])
  else
    $error(
        "source %0d tail %0d, expected %0d",
        ig_rob_source_ig1,
        rob_ig_tail[ig_rob_source_ig1],
        model_tail[ig_rob_source_ig1]
    );

  for (genvar source = 0; source < Sources; source++) begin : g_source
    a_full_exact :
    assert property (rob_ig_full[source] == (model_count[source] == CountWidth'(RobSlots)))
    else
      $error(
          "source %0d full %0b with %0d slots held",
          source,
          rob_ig_full[source],
          model_count[source]
      );

    a_tail_exact :
    assert property (rob_ig_tail[source] == model_tail[source])
    else
      $error("source %0d tail %0d, expected %0d", source, rob_ig_tail[source], model_tail[source]);

    // READ ORDER
    a_read_oldest :
    assert property (read_rb1[source] |-> head_rb1[source] == model_head[source])
    else
      $error(
          "source %0d read slot %0d, oldest is %0d", source, head_rb1[source], model_head[source]
      );

    a_read_filled :
    assert property (read_rb1[source] |-> model_head_filled[source])
    else $error("source %0d read slot %0d before it was filled", source, model_head[source]);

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

  // FILL
  a_fill_allocated :
  assert property (fill_rb0 |-> model_allocated[fill_source_rb0][fill_slot_rb0])
  else $error("fill of unallocated slot %0d of source %0d", fill_slot_rb0, fill_source_rb0);

  a_fill_once :
  assert property (fill_rb0 |-> !model_filled[fill_source_rb0][fill_slot_rb0])
  else $error("second fill of slot %0d of source %0d", fill_slot_rb0, fill_source_rb0);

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

  // RESULT PORT
  a_valid_known :
  assert property (!$isunknown(result_tvalid))
  else $error("result_tvalid unknown");

  a_valid_exact :
  assert property (result_tvalid == (held_count != '0))
  else $error("result_tvalid %0b with %0d results held", result_tvalid, held_count);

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
  // Results are numbered per source in allocation order, and a transfer is
  // told apart by its source field. It must carry the oldest result of that
  // source not yet sent, read from its slot before.
  localparam int SeqWidth = RobSlotWidth + 1;
  localparam int SeqDepth = 2 * RobSlots;

  logic        [    Sources-1:0][SeqWidth-1:0] read_seq;
  logic        [    Sources-1:0][SeqWidth-1:0] leave_seq;
  logic        [ResultWidth-1:0]               seq_data      [Sources][SeqDepth];
  logic        [   SeqWidth-1:0]               fill_seq;
  logic                                        source_tagged;
  pac_result_t                                 output_result;
  logic        [SourceWidth-1:0]               output_source;

  assign fill_seq = read_seq[fill_source_rb0] + SeqWidth'(RobSlotWidth'(
      fill_slot_rb0 - read_seq[fill_source_rb0][RobSlotWidth-1:0]));
  assign output_result = pac_result_t'(result_tdata);
  assign output_source = output_result.source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seq      <= '0;
      leave_seq     <= '0;
      source_tagged <= 1'b1;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (read_rb1[source]) begin
          read_seq[source] <= read_seq[source] + 1'b1;
        end
        if (output_fire && output_source == SourceWidth'(source)) begin
          leave_seq[source] <= leave_seq[source] + 1'b1;
        end
      end
      if (fill_rb0 && bm_complete_rb0.result.source != fill_source_rb0) begin
        source_tagged <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_rb0) begin
      seq_data[fill_source_rb0][fill_seq] <= bm_complete_rb0.result;
    end
  end

  a_leave_oldest :
  assert property (output_fire && source_tagged |-> leave_seq[output_source] != read_seq[output_source]
      && result_tdata == seq_data[output_source][leave_seq[output_source]])
  else
    $error(
        "source %0d sent %h, oldest unsent is %h",
        output_source,
        result_tdata,
        seq_data[output_source][leave_seq[output_source]]
    );

  // SERVICE BOUND
  // With the port ready in every cycle, the oldest unsent result of a source
  // leaves within Sources + 1 cycles once it is filled.
  localparam int ServiceBound = Sources + 1;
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
    assert property (source_tagged |-> service_wait < ServiceWidth'(ServiceBound))
    else $error("source %0d oldest result waited %0d ready cycles", source, service_wait);
  end

endmodule

bind pac_result_rob pac_result_rob_checker u_checker (.*);
