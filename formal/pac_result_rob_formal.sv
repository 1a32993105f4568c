// Proof harness of the result reorder buffers against a per-source sequence model.
module pac_result_rob_formal
  import pac_pkg::*;
(
    input logic                     clk,
    input logic                     ig_rob_alloc_ig1,
    input logic [  SourceWidth-1:0] ig_rob_source_ig1,
    input pac_complete_t            bm_complete_rb0,
    input logic                     result_tready,
    input logic [  SourceWidth-1:0] watched_source,  // any source, held for the run
    input logic [RobSlotWidth:0]    watched_seq      // any sequence number, held for the run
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
  assign output_fire   = result_tvalid && result_tready;
  assign output_result = pac_result_t'(result_tdata);
  assign output_source = output_result.source;
  assign read          = u_rob.read_rb1;

  // SEQUENCE MODEL
  // Per source: next number to allocate, to read from the slots, to release
  // from the output stage and to leave.
  seq_t [Sources-1:0]               alloc_seq;
  seq_t [Sources-1:0]               read_seq;
  seq_t [Sources-1:0]               release_seq;
  seq_t [Sources-1:0]               leave_seq;
  seq_t [Sources-1:0]               taken;
  seq_t [Sources-1:0]               unread;
  seq_t [Sources-1:0]               held;
  logic [Sources-1:0][SeqDepth-1:0] filled;
  seq_t                             fill_seq;
  seq_t                             fill_offset;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      unread[source] = alloc_seq[source] - read_seq[source];
      taken[source]  = alloc_seq[source] - release_seq[source];
      held[source]   = read_seq[source] - leave_seq[source];
    end
    fill_offset = seq_t'(RobSlotWidth'(fill_slot - read_seq[fill_source][RobSlotWidth-1:0]));
    fill_seq    = read_seq[fill_source] + fill_offset;
  end

  // The slots take a fill one cycle after the port, from the unit's fill
  // registers.
  logic                   fill_q;
  logic [SourceWidth-1:0] fill_source_q;
  seq_t                   fill_seq_q;

  always_ff @(posedge clk) begin
    fill_q        <= rst_n && fill;
    fill_source_q <= fill_source;
    fill_seq_q    <= fill_seq;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_seq   <= '0;
      read_seq    <= '0;
      release_seq <= '0;
      leave_seq   <= '0;
      filled      <= '0;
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
      if (fill_q) begin
        filled[fill_source_q][fill_seq_q] <= 1'b1;
      end
    end
  end

  // WATCHED RESULT
  // The order proof follows one result, the one with the watched number of the
  // watched source, and keeps the value it was filled with. Both are free, so
  // the proof covers every result of every source. Numbers come round again
  // after SeqDepth allocations, and every fill of the watched number replaces
  // the kept value.
  logic [SourceWidth-1:0] watched_source_q;
  seq_t                   watched_seq_q;
  result_tdata_t          watched_data;
  seq_t                   watched_offset;  // results of the source that leave before it
  logic                   watched_live;  // allocated and not yet left
  logic                   watched_filled;
  logic                   watched_read;

  always_ff @(posedge clk) begin
    watched_source_q <= watched_source;
    watched_seq_q    <= watched_seq;
  end

  always_ff @(posedge clk) begin
    if (fill && fill_source == watched_source && fill_seq == watched_seq) begin
      watched_data <= fill_result;
    end
  end

  assign watched_offset = watched_seq - leave_seq[watched_source];
  assign watched_live   = watched_offset < alloc_seq[watched_source] - leave_seq[watched_source];
  assign watched_filled = watched_live && filled[watched_source][watched_seq];
  assign watched_read   = watched_offset < held[watched_source];

  // ENVIRONMENT
  // The ingress allocates only on a source with a free slot. The pipeline fills
  // each allocated slot once, in a later cycle than its allocation, and puts
  // the key's source and zero reserved bits in the result.
  always_comb begin
    if (rst_n) begin
      m_alloc_not_full :
      assume (!ig_rob_alloc_ig1 || !rob_ig_full[ig_rob_source_ig1]);
      m_fill_allocated :
      assume (!fill || fill_offset < unread[fill_source]);
      m_fill_once :
      assume (!fill || (!filled[fill_source][fill_seq]
          && !(fill_q && fill_source_q == fill_source && fill_seq_q == fill_seq)));
      m_fill_source :
      assume (!fill || (fill_result.source == fill_source && fill_result.pad == '0));
      m_watched_held :
      assume (watched_source == watched_source_q && watched_seq == watched_seq_q);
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
    end
    if (rst_n && output_fire && output_source == watched_source
        && leave_seq[watched_source] == watched_seq) begin
      a_order_oldest :
      assert (result_tdata == watched_data);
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
  // full while the port stalls, a ready result waiting while other sources are
  // served, and the watched result leaving after the slots have wrapped.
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
      c_watched_leaves :
      cover (output_fire && output_source == watched_source
          && leave_seq[watched_source] == watched_seq && watched_seq >= seq_t'(RobSlots));
    end
  end

  // CONTROL INVARIANTS
  // Design state as a function of the model, so that the proof closes. A read
  // result passes the read register of the slots, then the output stage, then
  // the two-entry queue, and every stage holds results in order.
  //
  // The order and progress tasks assume every other a_ and i_ property after
  // the control task has proved it, so a property of the order task is named
  // a_order_ or i_data_, and the service bound a_service.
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

  seq_t [Sources-1:0] queued;  // results of each source in the queue

  for (genvar source = 0; source < Sources; source++) begin : g_invariant
    seq_t staged;  // and in the output stage

    assign queued[source] = seq_t'(first_valid && queue_first.source == SourceWidth'(source))
        + seq_t'(second_valid && queue_second.source == SourceWidth'(source));
    assign staged = queued[source]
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
        end
      end
    end

    // Results between leaving and reading were filled.
    for (genvar offset = 0; offset < HeldMax; offset++) begin : g_held
      always_comb begin
        if (rst_n && seq_t'(offset) < held[source]) begin
          i_held_filled :
          assert (filled[source][leave_seq[source] + seq_t'(offset)]);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        i_slot_count :
        assert (u_rob.slot_count[source] == taken[source]);
        i_released :
        assert (release_seq[source] == leave_seq[source] + queued[source]);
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
    end
  end

  // A fill in the fill registers is of an unread slot not yet filled.
  always_comb begin
    if (rst_n) begin
      i_fill_register :
      assert (u_rob.fill_rf == (fill_q ? Sources'(1) << fill_source_q : Sources'(0)));
    end
    if (rst_n && fill_q) begin
      i_fill_pending :
      assert (seq_t'(fill_seq_q - read_seq[fill_source_q]) < unread[fill_source_q]
          && !filled[fill_source_q][fill_seq_q]);
      i_fill_slot :
      assert (u_rob.fill_slot_rf[fill_source_q] == fill_seq_q[RobSlotWidth-1:0]);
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

  // DATA INVARIANTS
  // Where the watched result is held, the stored bits equal its value. The
  // output register of the slots follows the read register one cycle later,
  // and holds while no newer result of its source is read.
  logic [Sources-1:0][SlotEntryBits-1:0] read_register;
  logic [Sources-1:0][SlotEntryBits-1:0] output_register;
  logic [Sources-1:0][SlotEntryBits-1:0] watched_slot;

  for (genvar source = 0; source < Sources; source++) begin : g_storage
    assign read_register[source]   = u_rob.g_storage[source].u_slot_ram.g_flops.read_data_q;
    assign output_register[source] = u_rob.g_storage[source].u_slot_ram.g_output.output_q;
    assign watched_slot[source]    =
        u_rob.g_storage[source].u_slot_ram.g_flops.memory[watched_seq[RobSlotWidth-1:0]];

    always_comb begin
      if (rst_n && u_rob.output_valid_rb3 && u_rob.output_source_rb3 == SourceWidth'(source)
          && !(u_rob.read_valid_rb2 && u_rob.read_source_rb2 == SourceWidth'(source))) begin
        i_data_follows :
        assert (read_register[source] == output_register[source]);
      end
    end
  end

  logic watched_newest;  // the last result of its source read
  logic watched_staged;  // in the output stage

  assign watched_newest = watched_seq == read_seq[watched_source] - 1'b1;
  assign watched_staged = u_rob.output_valid_rb3 && u_rob.output_source_rb3 == watched_source
      && watched_offset == queued[watched_source];

  always_comb begin
    if (rst_n && watched_filled) begin
      i_data_source :
      assert (pac_result_t'(watched_data).source == watched_source
          && pac_result_t'(watched_data).pad == '0);
    end
    if (rst_n && fill_q && fill_source_q == watched_source && fill_seq_q == watched_seq) begin
      i_data_fill_register :
      assert (u_rob.write_entry_rf[watched_source] == slot_bits(watched_data));
    end
    if (rst_n && watched_filled && !watched_read) begin
      i_data_slot :
      assert (watched_slot[watched_source] == slot_bits(watched_data));
    end
    if (rst_n && watched_read && watched_newest) begin
      i_data_read_register :
      assert (read_register[watched_source] == slot_bits(watched_data));
    end
    if (rst_n && watched_read && watched_staged) begin
      i_data_output_register :
      assert (output_register[watched_source] == slot_bits(watched_data));
    end
    if (rst_n && watched_read && first_valid && queue_first.source == watched_source
        && watched_offset == '0) begin
      i_data_queue_first :
      assert (result_tdata_t'(queue_first) == watched_data);
    end
    if (rst_n && watched_read && second_valid && queue_second.source == watched_source
        && watched_offset == seq_t'(queue_first.source == watched_source)) begin
      i_data_queue_second :
      assert (result_tdata_t'(queue_second) == watched_data);
    end
  end

endmodule
