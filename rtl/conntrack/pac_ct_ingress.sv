// Tracker ingress: key port slice, canonical key, TCP class, hashes and the key op queue.
module pac_ct_ingress
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  key_tvalid,
    output logic                                                  key_tready,
    input  logic            [KeyTdataWidth-1:0]                   key_tdata,
    input  logic                                                  regs_enable,
    input  logic            [         Ways-1:0][HashKeyWidth-1:0] regs_hash_key,
    input  logic                                                  table_clear_busy,
    input  logic                                                  regs_ingress_mailbox_valid,
    input  pac_ct_mailbox_t                                       regs_ingress_mailbox,
    output logic                                                  ingress_regs_mailbox_ready,
    output logic                                                  ingress_sched_key_valid,
    output pac_ct_op_t                                            ingress_sched_key_op,
    input  logic                                                  sched_ingress_key_ready,
    output logic                                                  ingress_sched_mailbox_valid,
    output pac_ct_op_t                                            ingress_sched_mailbox_op,
    input  logic                                                  sched_ingress_mailbox_ready
);

  localparam int PacketWidth = $bits(pac_ct_packet_t);
  localparam int RowBits = $clog2(ROWS_PER_WAY);
  localparam int KeyQueueDepth = 8;
  localparam int KeyQueuePointerWidth = $clog2(KeyQueueDepth);
  localparam int KeyQueueCountWidth = $clog2(KeyQueueDepth + 1);
  localparam int RoomWidth = KeyQueueCountWidth + 1;

  // OP BETWEEN CI1 AND CI3, WITHOUT ITS ROWS
  typedef struct packed {
    pac_ct_op_e          kind;
    pac_ct_ckey_t        ckey;
    logic                from_hi;
    pac_ct_class_e       tcp_class;
    logic                create;
    logic [TagWidth-1:0] tag;
    pac_ct_state_e       insert_state;
  } pac_ct_ingress_op_t;

  // KEY OP QUEUE ENTRY
  typedef struct packed {
    pac_ct_ckey_t                       ckey;
    logic                               from_hi;
    pac_ct_class_e                      tcp_class;
    logic                               create;
    logic [TagWidth-1:0]                tag;
    logic [Ways-1:0][RowFieldWidth-1:0] row;
  } pac_ct_key_entry_t;

  // KEY PORT SLICE
  logic                             key_open;
  logic                             slice_in_valid;
  logic                             slice_in_ready;
  logic                             head_valid_ci0;
  logic                             head_take_ci0;
  logic           [PacketWidth-1:0] head_data_ci0;
  pac_ct_packet_t                   head_packet_ci0;

  // Keys are refused while the tracker is disabled or clearing. The gate sits
  // outside the slice, so a key already in the slice still drains.
  assign key_open = regs_enable && !table_clear_busy;
  assign slice_in_valid = key_tvalid && key_open;
  assign key_tready = slice_in_ready && key_open;

  pac_skid_buffer #(
      .WIDTH(PacketWidth)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid),
      .in_ready (slice_in_ready),
      .in_data  (key_tdata[PacketWidth-1:0]),
      .out_valid(head_valid_ci0),
      .out_ready(head_take_ci0),
      .out_data (head_data_ci0)
  );

  assign head_packet_ci0 = pac_ct_packet_t'(head_data_ci0);

  logic [KeyTdataWidth-PacketWidth-1:0] unused_tdata_bits;

  assign unused_tdata_bits = key_tdata[KeyTdataWidth-1:PacketWidth];

  // ADMISSION
  // A key enters CI1 only when the queue can take it behind every op already
  // in CI1 to CI3, counted in one register. Mailbox ops are counted too,
  // which costs at most a cycle per command. A mailbox command is turned into
  // its op at its handshake and enters CI1 in the next cycle ahead of the slice
  // head, so a steady key stream cannot hold it off.
  logic [KeyQueueCountWidth-1:0] queue_count_q;
  logic                          valid_ci1;
  logic                          valid_ci2;
  logic                          valid_ci3;
  logic                          mailbox_busy_q;
  logic                          mailbox_fire;
  logic                          mailbox_take_ci0;
  logic [         RoomWidth-1:0] queue_claimed_q;  // ops in CI1 to CI3 and the queue
  logic                          queue_room;

  assign queue_room = queue_claimed_q < RoomWidth'(KeyQueueDepth);

  assign ingress_regs_mailbox_ready = !mailbox_busy_q && !table_clear_busy;
  assign mailbox_fire = regs_ingress_mailbox_valid && ingress_regs_mailbox_ready;
  assign head_take_ci0 = head_valid_ci0 && queue_room && !mailbox_take_ci0;

  // CANONICAL KEY AND CLASS
  // Keys and mailbox commands have a comparator each, so that the select
  // between them comes last in CI0.
  function automatic pac_ct_ingress_op_t canonical_op(
      logic [TenantWidth-1:0] tenant, logic [ProtocolWidth-1:0] protocol,
      logic [EndpointWidth-1:0] source, logic [EndpointWidth-1:0] destination);
    pac_ct_ingress_op_t op;
    logic               from_hi;
    from_hi                            = source > destination;
    op                                 = '0;
    op.ckey.tenant                     = tenant;
    op.ckey.protocol                   = protocol;
    {op.ckey.lo_addr, op.ckey.lo_port} = from_hi ? destination : source;
    {op.ckey.hi_addr, op.ckey.hi_port} = from_hi ? source : destination;
    op.from_hi                         = from_hi;
    return op;
  endfunction

  function automatic pac_ct_class_e packet_class(logic [ProtocolWidth-1:0] protocol,
                                                 logic [FlagsWidth-1:0] flags);
    if (protocol != ProtocolTcp) begin
      return ClassNone;
    end else if (flags[FlagRst]) begin
      return ClassRst;
    end else if (flags[FlagSyn] && flags[FlagAck]) begin
      return ClassSynAck;
    end else if (flags[FlagSyn]) begin
      return ClassSyn;
    end else if (flags[FlagFin]) begin
      return ClassFin;
    end else if (flags[FlagAck]) begin
      return ClassAck;
    end
    return ClassNone;
  endfunction

  function automatic pac_ct_op_e command_kind(pac_ct_command_e command);
    case (command)
      CommandInsert: return OpInsert;
      CommandDelete: return OpDelete;
      CommandFlush:  return OpFlush;
      default:       return OpLookup;
    endcase
  endfunction

  // MAILBOX OP, AT THE HANDSHAKE
  pac_ct_packet_t                         mailbox_packet;
  pac_ct_ingress_op_t                     mailbox_op;
  pac_ct_ingress_op_t                     mailbox_op_ci0;
  logic               [EndpointWidth-1:0] mailbox_source;
  logic               [EndpointWidth-1:0] mailbox_destination;

  assign mailbox_packet = regs_ingress_mailbox.packet;
  assign mailbox_source = {mailbox_packet.src_addr, mailbox_packet.src_port};
  assign mailbox_destination = {mailbox_packet.dst_addr, mailbox_packet.dst_port};

  always_comb begin
    mailbox_op = canonical_op(mailbox_packet.tenant, mailbox_packet.protocol, mailbox_source,
                              mailbox_destination);
    mailbox_op.kind = command_kind(regs_ingress_mailbox.command);
    if (regs_ingress_mailbox.command == CommandInsert) begin
      mailbox_op.insert_state = regs_ingress_mailbox.insert_state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mailbox_take_ci0 <= 1'b0;
    end else begin
      mailbox_take_ci0 <= mailbox_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (mailbox_fire) begin
      mailbox_op_ci0 <= mailbox_op;
    end
  end

  // The mailbox packet's flags, create bit and tag are zero and unused.
  logic unused_mailbox_bits;

  assign unused_mailbox_bits = ^{mailbox_packet.tcp_flags, mailbox_packet.create, mailbox_packet.tag};

  // KEY OP, CI0
  logic               [EndpointWidth-1:0] head_source_ci0;
  logic               [EndpointWidth-1:0] head_destination_ci0;
  pac_ct_ingress_op_t                     key_op_ci0;
  pac_ct_ingress_op_t                     op_ci0;

  assign head_source_ci0 = {head_packet_ci0.src_addr, head_packet_ci0.src_port};
  assign head_destination_ci0 = {head_packet_ci0.dst_addr, head_packet_ci0.dst_port};

  always_comb begin
    key_op_ci0 = canonical_op(head_packet_ci0.tenant, head_packet_ci0.protocol, head_source_ci0,
                              head_destination_ci0);
    key_op_ci0.kind = OpKey;
    key_op_ci0.tcp_class = packet_class(head_packet_ci0.protocol, head_packet_ci0.tcp_flags);
    key_op_ci0.create = head_packet_ci0.create;
    key_op_ci0.tag = head_packet_ci0.tag;
  end

  assign op_ci0 = mailbox_take_ci0 ? mailbox_op_ci0 : key_op_ci0;

  // CI1, HASH INPUT
  pac_ct_ingress_op_t op_ci1;
  pac_ct_ingress_op_t op_ci2;
  pac_ct_ingress_op_t op_ci3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_ci1 <= 1'b0;
      valid_ci2 <= 1'b0;
    end else begin
      valid_ci1 <= head_take_ci0 || mailbox_take_ci0;
      valid_ci2 <= valid_ci1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_take_ci0 || mailbox_take_ci0) begin
      op_ci1 <= op_ci0;
    end
  end

  // HASHES, CI1 TO CI3
  logic [Ways-1:0]                hash_valid_ci3;
  logic [Ways-1:0][HashWidth-1:0] hash_ci3;

  for (genvar way = 0; way < Ways; way++) begin : g_hash
    pac_ct_hash u_hash (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_ci1),
        .in_ckey  (op_ci1.ckey),
        .in_secret(regs_hash_key[way]),
        .out_valid(hash_valid_ci3[way]),
        .out_hash (hash_ci3[way])
    );
  end

  always_ff @(posedge clk) begin
    if (valid_ci1) begin
      op_ci2 <= op_ci1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_ci2) begin
      op_ci3 <= op_ci2;
    end
  end

  // Both hash instances carry the same valid bit.
  assign valid_ci3 = &hash_valid_ci3;

  // OP, CI3
  pac_ct_op_t op_full_ci3;
  logic       key_arrive_ci3;
  logic       mailbox_arrive_ci3;

  always_comb begin
    op_full_ci3              = '0;
    op_full_ci3.kind         = op_ci3.kind;
    op_full_ci3.ckey         = op_ci3.ckey;
    op_full_ci3.from_hi      = op_ci3.from_hi;
    op_full_ci3.tcp_class    = op_ci3.tcp_class;
    op_full_ci3.create       = op_ci3.create;
    op_full_ci3.tag          = op_ci3.tag;
    op_full_ci3.insert_state = op_ci3.insert_state;
    for (int way = 0; way < Ways; way++) begin
      op_full_ci3.row[way] = RowFieldWidth'(hash_ci3[way][RowBits-1:0]);
    end
  end

  assign key_arrive_ci3     = valid_ci3 && op_ci3.kind == OpKey;
  assign mailbox_arrive_ci3 = valid_ci3 && op_ci3.kind != OpKey;

  logic [Ways-1:0][HashWidth-RowBits-1:0] unused_hash_bits;

  for (genvar way = 0; way < Ways; way++) begin : g_unused
    assign unused_hash_bits[way] = hash_ci3[way][HashWidth-1:RowBits];
  end

  // KEY OP QUEUE
  // The queue falls through when empty, so a key reaches the scheduler in the
  // cycle its hashes leave CI3.
  // Both valids to the scheduler are gated by the reset, so that they are low
  // from the first edge in reset even when the registers start at random values.
  pac_ct_key_entry_t [       KeyQueueDepth-1:0] queue_entry_q;
  logic              [KeyQueuePointerWidth-1:0] queue_read_q;
  logic              [KeyQueuePointerWidth-1:0] queue_write_q;
  pac_ct_key_entry_t                            arrive_entry_ci3;
  pac_ct_key_entry_t                            head_entry;
  logic                                         queue_empty;
  logic                                         key_issue;
  logic                                         queue_push;
  logic                                         queue_pop;

  assign arrive_entry_ci3.ckey      = op_full_ci3.ckey;
  assign arrive_entry_ci3.from_hi   = op_full_ci3.from_hi;
  assign arrive_entry_ci3.tcp_class = op_full_ci3.tcp_class;
  assign arrive_entry_ci3.create    = op_full_ci3.create;
  assign arrive_entry_ci3.tag       = op_full_ci3.tag;
  assign arrive_entry_ci3.row       = op_full_ci3.row;

  assign queue_empty                = queue_count_q == '0;
  assign head_entry                 = queue_empty ? arrive_entry_ci3 : queue_entry_q[queue_read_q];
  assign ingress_sched_key_valid    = rst_n && (!queue_empty || key_arrive_ci3);
  assign key_issue                  = ingress_sched_key_valid && sched_ingress_key_ready;
  assign queue_push                 = key_arrive_ci3 && !(queue_empty && key_issue);
  assign queue_pop                  = key_issue && !queue_empty;

  always_comb begin
    ingress_sched_key_op           = '0;
    ingress_sched_key_op.kind      = OpKey;
    ingress_sched_key_op.ckey      = head_entry.ckey;
    ingress_sched_key_op.from_hi   = head_entry.from_hi;
    ingress_sched_key_op.tcp_class = head_entry.tcp_class;
    ingress_sched_key_op.create    = head_entry.create;
    ingress_sched_key_op.tag       = head_entry.tag;
    ingress_sched_key_op.row       = head_entry.row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_claimed_q <= '0;
    end else begin
      queue_claimed_q <= queue_claimed_q + RoomWidth'(head_take_ci0 || mailbox_take_ci0)
          - RoomWidth'(key_issue) - RoomWidth'(mailbox_arrive_ci3);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_read_q  <= '0;
      queue_write_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + KeyQueueCountWidth'(queue_push)
          - KeyQueueCountWidth'(queue_pop);
      if (queue_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < KeyQueueDepth; entry++) begin
      if (queue_push && queue_write_q == KeyQueuePointerWidth'(entry)) begin
        queue_entry_q[entry] <= arrive_entry_ci3;
      end
    end
  end

  // MAILBOX OP
  // One command is pending at a time, so the register is free whenever a
  // command arrives. The busy flag covers the command from its handshake to its
  // issue.
  logic       mailbox_valid_q;
  pac_ct_op_t mailbox_op_q;
  logic       mailbox_issue;

  assign mailbox_issue = mailbox_valid_q && sched_ingress_mailbox_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mailbox_busy_q  <= 1'b0;
      mailbox_valid_q <= 1'b0;
    end else begin
      if (mailbox_fire) begin
        mailbox_busy_q <= 1'b1;
      end else if (mailbox_issue) begin
        mailbox_busy_q <= 1'b0;
      end
      if (mailbox_arrive_ci3) begin
        mailbox_valid_q <= 1'b1;
      end else if (mailbox_issue) begin
        mailbox_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mailbox_arrive_ci3) begin
      mailbox_op_q <= op_full_ci3;
    end
  end

  assign ingress_sched_mailbox_valid = rst_n && mailbox_valid_q;
  assign ingress_sched_mailbox_op    = mailbox_op_q;

endmodule
