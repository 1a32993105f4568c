// Proof harness of the result reorder buffers against a per-source sequence model.
module pac_result_rob_formal
  import pac_pkg::*;
#(
    parameter bit FullData = 1'b1  // clear to fill results with their source field only
) (
    input logic                   clk,
    input logic                   ig_rob_alloc_ig1,
    input logic [SourceWidth-1:0] ig_rob_source_ig1,
    input pac_complete_t          bm_complete_rb0,
    input logic                   result_tready
);

  // Every result of a source is numbered in allocation order. The numbers wrap
  // at twice the slot count, which is more than the slots plus the three results
  // held behind the slots can ever span.
  localparam int SeqWidth = RobSlotWidth + 1;
  localparam int SeqDepth = 2 * RobSlots;
  localparam int QueueDepth = 2;
  localparam int HeldMax = QueueDepth + 1;  // read behind the slots and not yet sent
  localparam int WaitWidth = 4;
  localparam int ServiceBound = Sources + HeldMax;  // cycles from a ready oldest result to its transfer

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [ResultWidth-1:0] result_tdata_t;

  // A slot stores a result without its source and reserved bits.
  localparam int SlotEntryBits = $bits(pac_status_e) + TenantWidth + PriorityWidth
      + ResultIndexWidth + ActionWidth + TagWidth;

  function automatic logic [SlotEntryBits-1:0] slot_bits(input result_tdata_t data);
    pac_result_t result;
    result = pac_result_t'(data);
    return {result.status, result.tenant, result.rule_priority, result.rule_index,
            result.action, result.tag};
  endfunction

  // RESET
  // Reset is applied in the first cycle only.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // DESIGN
  logic [    Sources-1:0]                   rob_ig_full;
  logic [    Sources-1:0][RobSlotWidth-1:0] rob_ig_tail;
  logic                                     result_tvalid;
  logic [ResultWidth-1:0]                   result_tdata;

  pac_result_rob u_rob (
      .clk              (clk),
      .rst_n            (rst_n),
      .ig_rob_alloc_ig1 (ig_rob_alloc_ig1),
      .ig_rob_source_ig1(ig_rob_source_ig1),
      .rob_ig_full      (rob_ig_full),
      .rob_ig_tail      (rob_ig_tail),
      .bm_complete_rb0  (bm_complete_rb0),
      .result_tvalid    (result_tvalid),
      .result_tready    (result_tready),
      .result_tdata     (result_tdata)
  );

  // EVENTS
  logic                    fill;
  logic [ SourceWidth-1:0] fill_source;
  logic [RobSlotWidth-1:0] fill_slot;
  pac_result_t             fill_result;
  logic                    output_fire;
  pac_result_t             output_result;
  logic [ SourceWidth-1:0] output_source;
  logic [     Sources-1:0] read;

  assign fill          = bm_complete_rb0.valid && !bm_complete_rb0.recirculate;
  assign fill_source   = bm_complete_rb0.source;
  assign fill_slot     = bm_complete_rb0.rob_slot;
  assign fill_result   = bm_complete_rb0.result;

  pac_result_t source_only;

  always_comb begin
    source_only        = '0;
    source_only.source = fill_source;
  end
  assign output_fire   = result_tvalid && result_tready;
  assign output_result = pac_result_t'(result_tdata);
  assign output_source = output_result.source;
  assign read          = u_rob.read_rb1;

  // SEQUENCE MODEL
  // Per source: next number to allocate, to read from the slots and to leave.
  seq_t [Sources-1:0]              alloc_seq;
  seq_t [Sources-1:0]              read_seq;
  seq_t [Sources-1:0]              release_seq;  // left the output stage, slot free
  seq_t [Sources-1:0]              taken;
  seq_t [Sources-1:0]              leave_seq;
  seq_t [Sources-1:0]              unread;
  seq_t [Sources-1:0]              held;
  logic [Sources-1:0][SeqDepth-1:0] filled;
  logic [ResultWidth-1:0]          result_data  [Sources][SeqDepth];
  seq_t                            fill_seq;
  seq_t                            fill_offset;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      unread[source] = alloc_seq[source] - read_seq[source];
      taken[source]  = alloc_seq[source] - release_seq[source];
      held[source]   = read_seq[source] - leave_seq[source];
    end
    fill_offset = seq_t'(RobSlotWidth'(fill_slot - read_seq[fill_source][RobSlotWidth-1:0]));
    fill_seq    = read_seq[fill_source] + fill_offset;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_seq <= '0;
      read_seq    <= '0;
      release_seq <= '0;
      leave_seq   <= '0;
      filled    <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (ig_rob_alloc_ig1 && ig_rob_source_ig1 == SourceWidth'(source)) begin
          filled[source][alloc_seq[source]] <= 1'b0;
          alloc_seq[source] <= alloc_seq[source] + 1'b1;
        end
        if (read[source]) begin
          read_seq[source] <= read_seq[source] + 1'b1;
        end
        if (u_rob.output_leave_rb3 && u_rob.output_source_rb3 == SourceWidth'(source)) begin
          release_seq[source] <= release_seq[source] + 1'b1;
        end
        if (output_fire && output_source == SourceWidth'(source)) begin
          leave_seq[source] <= leave_seq[source] + 1'b1;
        end
      end
      if (fill) begin
        filled[fill_source][fill_seq] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill) begin
      result_data[fill_source][fill_seq] <= fill_result;
    end
  end

  // ENVIRONMENT
  // The ingress allocates only on a source with a free slot. The pipeline fills
  // each allocated slot once, in a later cycle than its allocation, and puts
  // the key's source and zero reserved bits in the result. Without FullData the other result fields
  // are held at 0, which only the progress proof uses: the unit never looks at
  // them.
  always_comb begin
    if (rst_n) begin
      m_alloc_not_full :
      assume (!ig_rob_alloc_ig1 || !rob_ig_full[ig_rob_source_ig1]);
      m_fill_allocated :
      assume (!fill || fill_offset < unread[fill_source]);
      m_fill_once :
      assume (!fill || !filled[fill_source][fill_seq]);
      m_fill_source :
      assume (!fill || (fill_result.source == fill_source && fill_result.pad == '0));
      m_fill_data :
      assume (!fill || FullData || result_tdata_t'(fill_result) == result_tdata_t'(source_only));
    end
  end

  // ORDER AND INTEGRITY
  // A transfer carries the oldest result of its source that has not left, and
  // only once that result was filled and read from its slot.
  always_comb begin
    if (rst_n && output_fire) begin
      a_leave_read :
      assert (held[output_source] != '0);
      a_leave_filled :
      assert (filled[output_source][leave_seq[output_source]]);
      a_leave_oldest :
      assert (result_tdata == result_data[output_source][leave_seq[output_source]]);
    end
  end

  // SLOTS
  // The slot handed out never holds an unread result, and full is exact: a slot
  // is taken from allocation until its result leaves the output stage.
  for (genvar source = 0; source < Sources; source++) begin : g_source
    always_comb begin
      if (rst_n) begin
        a_tail :
        assert (rob_ig_tail[source] == alloc_seq[source][RobSlotWidth-1:0]);
        a_full :
        assert (rob_ig_full[source] == (taken[source] == seq_t'(RobSlots)));
        a_taken_bound :
        assert (taken[source] <= seq_t'(RobSlots) && unread[source] <= taken[source]);
        a_held_bound :
        assert (held[source] <= seq_t'(HeldMax));
      end
      if (rst_n && read[source]) begin
        a_read_oldest :
        assert (u_rob.head_rb1[source] == read_seq[source][RobSlotWidth-1:0]);
        a_read_allocated :
        assert (unread[source] != '0);
        a_read_filled :
        assert (filled[source][read_seq[source]]);
      end
    end
  end

  // RESULT PORT
  logic                   stalled_q;
  logic [ResultWidth-1:0] stalled_data_q;

  always_ff @(posedge clk) begin
    stalled_q      <= rst_n && result_tvalid && !result_tready;
    stalled_data_q <= result_tdata;
  end

  always_comb begin
    if (rst_n && stalled_q) begin
      a_stall_valid :
      assert (result_tvalid);
      a_stall_data :
      assert (result_tdata == stalled_data_q);
    end
  end

  // PROGRESS
  // Cycles in which the oldest result of a source is filled and the port is
  // ready, but the result has not left.
  for (genvar source = 0; source < Sources; source++) begin : g_progress
    logic                 head_ready;
    logic [WaitWidth-1:0] wait_q;

    assign head_ready = leave_seq[source] != alloc_seq[source]
        && filled[source][leave_seq[source]];

    always_ff @(posedge clk) begin
      if (!rst_n || !head_ready || !result_tready
          || (output_fire && output_source == SourceWidth'(source))) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        a_service :
        assert (wait_q < WaitWidth'(ServiceBound));
      end
    end
  end

  // COVERS
  // Every slot of a source taken, a slot taken a second time, the output stage
  // full while the port stalls, and a ready result waiting while other sources are served.
  always_comb begin
    if (rst_n) begin
      c_slots_taken :
      cover (rob_ig_full[0] && rob_ig_full[Sources-1]);
      c_slot_reused :
      cover (fill && fill_seq == seq_t'(RobSlots));
      c_stage_full :
      cover (u_rob.queue_count_rb3 == 2'(QueueDepth) && u_rob.output_valid_rb3 && !result_tready);
      c_service_wait :
      cover (g_progress[Sources-1].wait_q == WaitWidth'(Sources - 1));
    end
  end

  // INDUCTION INVARIANTS
  // Design state as a function of the model, so that the proof closes. A read
  // result passes the read register of the slots, then the output stage, then
  // the two-entry queue, and every stage holds results in order.
  logic [SeqWidth:0] held_total;

  always_comb begin
    held_total = '0;
    for (int source = 0; source < Sources; source++) begin
      held_total += (SeqWidth + 1)'(held[source]);
    end
  end

  always_comb begin
    if (rst_n) begin
      i_held_total :
      assert (held_total == (SeqWidth + 1)'(u_rob.queue_count_rb3)
          + (SeqWidth + 1)'(u_rob.output_valid_rb3) + (SeqWidth + 1)'(u_rob.read_valid_rb2));
      i_held_max :
      assert (held_total <= (SeqWidth + 1)'(HeldMax));
      i_queue_pointers :
      assert ((u_rob.queue_count_rb3 == 2'd1)
          == (u_rob.queue_write_pointer_rb3 != u_rob.queue_read_pointer_rb3));
    end
  end

  // Queue entries, oldest first
  pac_result_t queue_first;
  pac_result_t queue_second;
  logic        first_valid;
  logic        second_valid;

  assign queue_first  = pac_result_t'(u_rob.queue_data_rb3[u_rob.queue_read_pointer_rb3]);
  assign queue_second = pac_result_t'(u_rob.queue_data_rb3[!u_rob.queue_read_pointer_rb3]);
  assign first_valid  = u_rob.queue_count_rb3 != '0;
  assign second_valid = u_rob.queue_count_rb3 == 2'd2;

  for (genvar source = 0; source < Sources; source++) begin : g_invariant
    logic [SlotEntryBits-1:0] read_register;
    logic [SlotEntryBits-1:0] output_register;
    seq_t                     queued;  // results of this source in the queue
    seq_t                     staged;  // and in the output stage

    assign read_register   = u_rob.g_storage[source].u_slot_ram.g_flops.read_data_q;
    assign output_register = u_rob.g_storage[source].u_slot_ram.g_output.output_q;
    assign queued = seq_t'(first_valid && queue_first.source == SourceWidth'(source))
        + seq_t'(second_valid && queue_second.source == SourceWidth'(source));
    assign staged = queued
        + seq_t'(u_rob.output_valid_rb3 && u_rob.output_source_rb3 == SourceWidth'(source));

    for (genvar slot = 0; slot < RobSlots; slot++) begin : g_slot
      seq_t slot_seq;
      logic slot_unread;

      assign slot_seq = read_seq[source]
          + seq_t'(RobSlotWidth'(RobSlotWidth'(slot) - read_seq[source][RobSlotWidth-1:0]));
      assign slot_unread = seq_t'(RobSlotWidth'(RobSlotWidth'(slot)
          - read_seq[source][RobSlotWidth-1:0])) < unread[source];

      always_comb begin
        if (rst_n) begin
          i_slot_ready :
          assert (u_rob.slot_ready[source][slot] == (slot_unread && filled[source][slot_seq]));
          if (slot_unread && filled[source][slot_seq]) begin
            i_slot_data :
            assert (u_rob.g_storage[source].u_slot_ram.g_flops.memory[slot]
                == slot_bits(result_data[source][slot_seq]));
          end
        end
      end
    end

    // Results between leaving and reading were filled and carry their source.
    for (genvar offset = 0; offset < HeldMax; offset++) begin : g_held
      always_comb begin
        if (rst_n && seq_t'(offset) < held[source]) begin
          i_held_filled :
          assert (filled[source][leave_seq[source] + seq_t'(offset)]);
          i_held_source :
          assert (pac_result_t'(result_data[source][leave_seq[source] + seq_t'(offset)]).source
              == SourceWidth'(source));
        end
      end
    end

    // Filled results still in the model carry their own source and no reserved bits.
    for (genvar seq = 0; seq < SeqDepth; seq++) begin : g_seq
      always_comb begin
        if (rst_n && seq_t'(seq_t'(seq) - leave_seq[source]) < alloc_seq[source] - leave_seq[source]
            && filled[source][seq]) begin
          i_filled_source :
          assert (pac_result_t'(result_data[source][seq]).source == SourceWidth'(source)
              && pac_result_t'(result_data[source][seq]).pad == '0);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        i_slot_count :
        assert (u_rob.slot_count[source] == taken[source]);
        i_released :
        assert (release_seq[source] == leave_seq[source] + queued);
        i_head :
        assert (u_rob.head_rb1[source] == read_seq[source][RobSlotWidth-1:0]);
        i_head_after :
        assert (u_rob.head_after_rb1[source] == read_seq[source][RobSlotWidth-1:0] + 1'b1);
        i_head_ready :
        assert (u_rob.head_ready_rb1[source] == (unread[source] != '0
            && filled[source][read_seq[source]]));
        i_held_split :
        assert (held[source] == staged
            + seq_t'(u_rob.read_valid_rb2 && u_rob.read_source_rb2 == SourceWidth'(source)));
      end
      // The read register holds the newest result read, and the output
      // register follows it one cycle later.
      if (rst_n && held[source] != '0) begin
        i_read_register :
        assert (read_register == slot_bits(result_data[source][read_seq[source] - 1'b1]));
      end
      if (rst_n && u_rob.output_valid_rb3 && u_rob.output_source_rb3 == SourceWidth'(source)) begin
        i_output_register :
        assert (output_register
            == slot_bits(result_data[source][leave_seq[source] + queued]));
      end
      if (rst_n && u_rob.output_valid_rb3 && u_rob.output_source_rb3 == SourceWidth'(source)
          && !(u_rob.read_valid_rb2 && u_rob.read_source_rb2 == SourceWidth'(source))) begin
        i_output_follows :
        assert (read_register == output_register);
      end
    end
  end

  always_comb begin
    if (rst_n && first_valid) begin
      i_queue_first :
      assert (result_tdata_t'(queue_first)
          == result_data[queue_first.source][leave_seq[queue_first.source]]);
    end
    if (rst_n && second_valid) begin
      i_queue_second :
      assert (result_tdata_t'(queue_second) == result_data[queue_second.source][
          leave_seq[queue_second.source]
          + seq_t'(queue_first.source == queue_second.source)]);
    end
  end

  // The arbiter last granted the source of the newest held result.
  logic [SourceWidth-1:0] newest_source;

  always_comb begin
    if (u_rob.read_valid_rb2) begin
      newest_source = u_rob.read_source_rb2;
    end else if (u_rob.output_valid_rb3) begin
      newest_source = u_rob.output_source_rb3;
    end else if (second_valid) begin
      newest_source = queue_second.source;
    end else begin
      newest_source = queue_first.source;
    end
  end

  always_comb begin
    if (rst_n && held_total != '0) begin
      i_arbiter_last :
      assert (u_rob.u_source_arbiter.after_last_q
          == ~(((Sources'(1) << newest_source) << 1) - Sources'(1)));
    end
  end

endmodule
