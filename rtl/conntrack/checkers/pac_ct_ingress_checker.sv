// Assertions on the tracker ingress, checked against shadow queues of the keys taken.
module pac_ct_ingress_checker
  import pac_ct_pkg::*;
#(
    parameter int ROWS_PER_WAY = RowsPerWayDefault,
    parameter int KEY_QUEUE_DEPTH = 8,
    parameter int QUEUE_COUNT_WIDTH = 4
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      key_tvalid,
    input logic                                                      key_tready,
    input logic            [    KeyTdataWidth-1:0]                   key_tdata,
    input logic                                                      regs_enable,
    input logic            [             Ways-1:0][HashKeyWidth-1:0] regs_hash_key,
    input logic                                                      table_clear_busy,
    input logic                                                      regs_ingress_mailbox_valid,
    input pac_ct_mailbox_t                                           regs_ingress_mailbox,
    input logic                                                      ingress_regs_mailbox_ready,
    input logic                                                      ingress_sched_key_valid,
    input pac_ct_op_t                                                ingress_sched_key_op,
    input logic                                                      sched_ingress_key_ready,
    input logic                                                      ingress_sched_mailbox_valid,
    input pac_ct_op_t                                                ingress_sched_mailbox_op,
    input logic                                                      sched_ingress_mailbox_ready,
    input logic                                                      head_valid_ci0,
    input logic                                                      head_take_ci0,
    input logic                                                      mailbox_take_ci0,
    input logic                                                      valid_ci1,
    input logic                                                      valid_ci2,
    input logic                                                      valid_ci3,
    input logic            [             Ways-1:0]                   hash_valid_ci3,
    input pac_ct_op_t                                                op_full_ci3,
    input logic                                                      key_arrive_ci3,
    input logic                                                      mailbox_arrive_ci3,
    input logic            [QUEUE_COUNT_WIDTH-1:0]                   queue_count_q,
    input logic                                                      queue_push,
    input logic                                                      queue_pop,
    input logic                                                      mailbox_busy_q,
    input logic                                                      mailbox_valid_q,
    input logic            [  QUEUE_COUNT_WIDTH:0]                   queue_claimed_q
);

  localparam int QueueCountWidth = QUEUE_COUNT_WIDTH;
  localparam int ClaimWidth = QueueCountWidth + 2;
  localparam int KeyToScheduler = 4;  // handshake to the op at the scheduler, idle
  localparam int ShadowDepth = 16;
  localparam int ShadowPointerWidth = $clog2(ShadowDepth);
  localparam int ShadowCountWidth = ShadowPointerWidth + 1;
  localparam int KeysHeldMax = 2 + 3 + KEY_QUEUE_DEPTH;  // slice, CI1 to CI3, queue

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // REFERENCE
  function automatic logic [HashWidth-1:0] reference_hash(logic [CkeyWidth-1:0] data,
                                                          logic [HashKeyWidth-1:0] secret);
    logic [HashWidth-1:0] hash;
    logic [HashWidth-1:0] window;
    hash = '0;
    for (int index = 0; index < CkeyWidth; index++) begin
      for (int bit_index = 0; bit_index < HashWidth; bit_index++) begin
        window[HashWidth-1-bit_index] = secret[HashKeyWidth-1-index-bit_index];
      end
      if (data[CkeyWidth-1-index]) begin
        hash = hash ^ window;
      end
    end
    return hash;
  endfunction

  // The source is the low endpoint when it is less than or equal to the
  // destination. The class follows the flags for TCP alone.
  function automatic pac_ct_op_t reference_key_op(pac_ct_packet_t packet);
    pac_ct_op_t                     op;
    logic       [EndpointWidth-1:0] source;
    logic       [EndpointWidth-1:0] destination;
    logic                           fin;
    logic                           syn;
    logic                           rst;
    logic                           ack;
    source = {packet.src_addr, packet.src_port};
    destination = {packet.dst_addr, packet.dst_port};
    op = '0;
    op.kind = OpKey;
    op.ckey.tenant = packet.tenant;
    op.ckey.protocol = packet.protocol;
    op.from_hi = !(source <= destination);
    {op.ckey.lo_addr, op.ckey.lo_port} = op.from_hi ? destination : source;
    {op.ckey.hi_addr, op.ckey.hi_port} = op.from_hi ? source : destination;
    op.create = packet.create;
    op.tag = packet.tag;
    fin = packet.tcp_flags[0];
    syn = packet.tcp_flags[1];
    rst = packet.tcp_flags[2];
    ack = packet.tcp_flags[4];
    if (packet.protocol != 8'd6) op.tcp_class = ClassNone;
    else if (rst) op.tcp_class = ClassRst;
    else if (syn && ack) op.tcp_class = ClassSynAck;
    else if (syn) op.tcp_class = ClassSyn;
    else if (fin) op.tcp_class = ClassFin;
    else if (ack) op.tcp_class = ClassAck;
    else op.tcp_class = ClassNone;
    return op;
  endfunction

  function automatic logic [Ways-1:0][RowFieldWidth-1:0] reference_rows(
      pac_ct_ckey_t ckey, logic [Ways-1:0][HashKeyWidth-1:0] secret);
    logic [     Ways-1:0][RowFieldWidth-1:0] rows;
    logic [HashWidth-1:0]                    hash;
    for (int way = 0; way < Ways; way++) begin
      hash = reference_hash(ckey, secret[way]);
      rows[way] = RowFieldWidth'(hash % HashWidth'(ROWS_PER_WAY));
    end
    return rows;
  endfunction

  // EVENTS
  logic           key_fire;
  logic           key_issue;
  logic           mailbox_fire;
  logic           mailbox_issue;
  pac_ct_packet_t key_packet;
  pac_ct_op_t     key_expected;

  assign key_fire = key_tvalid && key_tready;
  assign key_issue = ingress_sched_key_valid && sched_ingress_key_ready;
  assign mailbox_fire = regs_ingress_mailbox_valid && ingress_regs_mailbox_ready;
  assign mailbox_issue = ingress_sched_mailbox_valid && sched_ingress_mailbox_ready;
  assign key_packet = pac_ct_packet_t'(key_tdata[$bits(pac_ct_packet_t)-1:0]);

  assign key_expected = reference_key_op(key_packet);

  // RESET
  a_tready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !key_tready)
  else $error("key_tready high in reset");

  a_outputs_idle_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !ingress_sched_key_valid
      && !ingress_sched_mailbox_valid)
  else $error("ingress op valid in reset");

  // KEY PORT
  a_key_only_when_open :
  assert property (key_fire |-> regs_enable && !table_clear_busy)
  else $error("key taken while disabled or clearing");

  // Upstream must hold a key it presents until it is taken.
  a_upstream_holds_key :
  assert property (key_tvalid && !key_tready |=> key_tvalid && $stable(key_tdata))
  else $error("key withdrawn or changed while waiting");

  a_registers_hold_mailbox :
  assert property (regs_ingress_mailbox_valid && !ingress_regs_mailbox_ready
      |=> regs_ingress_mailbox_valid && $stable(
      regs_ingress_mailbox
  ))
  else $error("mailbox command withdrawn or changed while waiting");

  // HANDSHAKES TO THE SCHEDULER
  a_key_op_held :
  assert property (ingress_sched_key_valid && !sched_ingress_key_ready
      |=> ingress_sched_key_valid && $stable(
      ingress_sched_key_op
  ))
  else $error("key op withdrawn or changed while waiting");

  a_mailbox_op_held :
  assert property (ingress_sched_mailbox_valid && !sched_ingress_mailbox_ready
      |=> ingress_sched_mailbox_valid && $stable(
      ingress_sched_mailbox_op
  ))
  else $error("mailbox op withdrawn or changed while waiting");

  // PIPELINE
  a_one_op_per_cycle :
  assert property (!(head_take_ci0 && mailbox_take_ci0))
  else $error("key and mailbox command entered CI1 together");

  a_take_needs_head :
  assert property (head_take_ci0 |-> head_valid_ci0)
  else $error("key taken from an empty slice");

  a_hash_ways_in_step :
  assert property (hash_valid_ci3[0] == hash_valid_ci3[Ways-1] && valid_ci3 == $past(
      valid_ci2
  ) && valid_ci2 == $past(
      valid_ci1
  ))
  else $error("CI stages out of step");

  a_ci1_from_take :
  assert property (valid_ci1 == $past(head_take_ci0 || mailbox_take_ci0))
  else $error("CI1 valid without a take");

  a_rows_match_hash :
  assert property (valid_ci3 |-> op_full_ci3.row == reference_rows(
      op_full_ci3.ckey, $past(regs_hash_key, HashLatency)
  ))
  else
    $error(
        "rows %h, expected %h",
        op_full_ci3.row,
        reference_rows(
            op_full_ci3.ckey, $past(regs_hash_key, HashLatency)
        )
    );

  // KEY OP QUEUE
  logic [ClaimWidth-1:0] claimed;

  assign claimed = ClaimWidth'(queue_count_q) + ClaimWidth'(valid_ci1) + ClaimWidth'(valid_ci2)
      + ClaimWidth'(valid_ci3);

  a_queue_never_overflows :
  assert property (queue_count_q <= QueueCountWidth'(KEY_QUEUE_DEPTH)
      && (queue_push && !queue_pop -> queue_count_q < QueueCountWidth'(KEY_QUEUE_DEPTH)))
  else $error("key op queue overflow at %0d entries", queue_count_q);

  a_queue_never_underflows :
  assert property (queue_pop |-> queue_count_q != '0)
  else $error("key op queue popped while empty");

  a_claimed_register :
  assert property (ClaimWidth'(queue_claimed_q) == claimed)
  else $error("claim register %0d, %0d ops claimed", queue_claimed_q, claimed);

  a_admission_leaves_room :
  assert property (head_take_ci0 |-> claimed < ClaimWidth'(KEY_QUEUE_DEPTH))
  else $error("key admitted with %0d queue entries claimed", claimed);

  // Mailbox ops share CI1 to CI3 but never enter the queue, so only keys count
  // against its depth.
  logic                  key_ci2;
  logic                  key_ci3;
  logic [ClaimWidth-1:0] claimed_by_keys;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_ci2 <= 1'b0;
      key_ci3 <= 1'b0;
    end else begin
      key_ci2 <= valid_ci1 && $past(head_take_ci0);
      key_ci3 <= key_ci2;
    end
  end

  assign claimed_by_keys = ClaimWidth'(queue_count_q) + ClaimWidth'($past(
      head_take_ci0
  )) + ClaimWidth'(key_ci2) + ClaimWidth'(key_ci3);

  a_key_reaches_ci3 :
  assert property (key_arrive_ci3 == key_ci3)
  else $error("key at CI3 out of step with its take");

  a_claims_fit :
  assert property (claimed_by_keys <= ClaimWidth'(KEY_QUEUE_DEPTH))
  else $error("%0d keys claim the queue", claimed_by_keys);

  a_arrival_offered_or_queued :
  assert property (key_arrive_ci3 |-> queue_push || key_issue)
  else $error("key lost at CI3");

  // KEY ORDER AND FIELDS
  // Keys are held from the port handshake to their issue. Their rows are added
  // at CI3 from the hash reference of the key under the secret of its hash input.
  pac_ct_op_t [       ShadowDepth-1:0]                                       shadow_op;
  logic       [       ShadowDepth-1:0][         Ways-1:0][RowFieldWidth-1:0] shadow_rows;
  logic       [ShadowPointerWidth-1:0]                                       shadow_op_write;
  logic       [ShadowPointerWidth-1:0]                                       shadow_rows_write;
  logic       [ShadowPointerWidth-1:0]                                       shadow_read;
  logic       [  ShadowCountWidth-1:0]                                       shadow_op_count;
  logic       [  ShadowCountWidth-1:0]                                       shadow_rows_count;
  pac_ct_op_t                                                                issue_expected;
  logic       [              Ways-1:0][RowFieldWidth-1:0]                    arrive_rows;

  assign arrive_rows = reference_rows(op_full_ci3.ckey, $past(regs_hash_key, HashLatency));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_op_write   <= '0;
      shadow_rows_write <= '0;
      shadow_read       <= '0;
      shadow_op_count   <= '0;
      shadow_rows_count <= '0;
    end else begin
      if (key_fire) begin
        shadow_op_write <= shadow_op_write + 1'b1;
      end
      if (key_arrive_ci3) begin
        shadow_rows_write <= shadow_rows_write + 1'b1;
      end
      if (key_issue) begin
        shadow_read <= shadow_read + 1'b1;
      end
      shadow_op_count <= shadow_op_count + ShadowCountWidth'(key_fire)
          - ShadowCountWidth'(key_issue);
      shadow_rows_count <= shadow_rows_count + ShadowCountWidth'(key_arrive_ci3)
          - ShadowCountWidth'(key_issue);
    end
  end

  always_ff @(posedge clk) begin
    if (key_fire) begin
      shadow_op[shadow_op_write] <= key_expected;
    end
    if (key_arrive_ci3) begin
      shadow_rows[shadow_rows_write] <=
          reference_rows(op_full_ci3.ckey, $past(regs_hash_key, HashLatency));
    end
  end

  always_comb begin
    issue_expected     = shadow_op[shadow_read];
    issue_expected.row = shadow_rows_count == '0 ? arrive_rows : shadow_rows[shadow_read];
  end

  pac_ct_op_t arrive_expected;
  pac_ct_op_t arrive_seen;

  always_comb begin
    arrive_expected = shadow_op[shadow_rows_write];
    arrive_seen     = op_full_ci3;
    arrive_seen.row = '0;
  end

  a_arrival_in_order :
  assert property (key_arrive_ci3 |-> shadow_op_count > shadow_rows_count
      && arrive_seen == arrive_expected)
  else
    $error(
        "key at CI3 tag %h ckey %h, expected tag %h ckey %h",
        arrive_seen.tag,
        arrive_seen.ckey,
        arrive_expected.tag,
        arrive_expected.ckey
    );

  a_keys_held_bounded :
  assert property (shadow_op_count <= ShadowCountWidth'(KeysHeldMax))
  else $error("%0d keys held in the ingress", shadow_op_count);

  a_issue_has_key :
  assert property (key_issue |-> shadow_op_count != '0 && (shadow_rows_count != '0 || key_arrive_ci3))
  else $error("key op issued that the port never took");

  a_issue_in_order :
  assert property (key_issue |-> ingress_sched_key_op == issue_expected)
  else
    $error(
        "key op tag %h ckey %h, expected tag %h ckey %h",
        ingress_sched_key_op.tag,
        ingress_sched_key_op.ckey,
        issue_expected.tag,
        issue_expected.ckey
    );

  // IDLE LATENCY
  logic ingress_idle;

  assign ingress_idle = !head_valid_ci0 && !valid_ci1 && !valid_ci2 && !valid_ci3
      && queue_count_q == '0;

  a_idle_latency :
  assert property (key_fire && ingress_idle ##1 !mailbox_take_ci0 |-> ##(KeyToScheduler - 1)
      ingress_sched_key_valid && ingress_sched_key_op.tag == $past(
      key_packet.tag, KeyToScheduler
  ) && ingress_sched_key_op.ckey == $past(
      key_expected.ckey, KeyToScheduler
  ))
  else $error("idle key not at the scheduler %0d cycles after its handshake", KeyToScheduler);

  // MAILBOX
  pac_ct_op_t mailbox_expected;
  pac_ct_op_t mailbox_expected_q;
  logic       mailbox_held_q;

  always_comb begin
    mailbox_expected           = reference_key_op(regs_ingress_mailbox.packet);
    mailbox_expected.tcp_class = ClassNone;
    mailbox_expected.create    = 1'b0;
    mailbox_expected.tag       = '0;
    case (regs_ingress_mailbox.command)
      CommandLookup: mailbox_expected.kind = OpLookup;
      CommandInsert: mailbox_expected.kind = OpInsert;
      CommandDelete: mailbox_expected.kind = OpDelete;
      default:       mailbox_expected.kind = OpFlush;
    endcase
    if (regs_ingress_mailbox.command == CommandInsert) begin
      mailbox_expected.insert_state = regs_ingress_mailbox.insert_state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mailbox_held_q <= 1'b0;
    end else if (mailbox_fire) begin
      mailbox_held_q <= 1'b1;
    end else if (mailbox_issue) begin
      mailbox_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mailbox_fire) begin
      mailbox_expected_q <= mailbox_expected;
    end
  end

  a_one_mailbox_command :
  assert property (mailbox_fire |-> !mailbox_held_q && !mailbox_busy_q)
  else $error("second mailbox command taken while one is held");

  a_mailbox_take_is_fire :
  assert property (mailbox_take_ci0 == $past(mailbox_fire))
  else $error("mailbox take out of step with its handshake");

  a_mailbox_register_free :
  assert property (mailbox_arrive_ci3 |-> !mailbox_valid_q)
  else $error("mailbox op arrived at a full register");

  a_mailbox_issue_held :
  assert property (mailbox_issue |-> mailbox_held_q)
  else $error("mailbox op issued without a command");

  pac_ct_op_t mailbox_seen;
  pac_ct_op_t mailbox_arrive_seen;

  always_comb begin
    mailbox_seen            = ingress_sched_mailbox_op;
    mailbox_seen.row        = '0;
    mailbox_arrive_seen     = op_full_ci3;
    mailbox_arrive_seen.row = '0;
  end

  a_mailbox_arrival :
  assert property (mailbox_arrive_ci3 |-> mailbox_held_q
      && mailbox_arrive_seen == mailbox_expected_q)
  else $error("mailbox op at CI3 differs from its command");

  a_mailbox_fields :
  assert property (mailbox_issue |-> mailbox_seen == mailbox_expected_q)
  else $error("mailbox op of kind %0d differs from its command", ingress_sched_mailbox_op.kind);

  logic [Ways-1:0][RowFieldWidth-1:0] mailbox_rows_q;

  always_ff @(posedge clk) begin
    if (mailbox_arrive_ci3) begin
      mailbox_rows_q <= arrive_rows;
    end
  end

  a_mailbox_rows :
  assert property (mailbox_issue |-> ingress_sched_mailbox_op.row == mailbox_rows_q)
  else $error("mailbox op rows %h, expected %h", ingress_sched_mailbox_op.row, mailbox_rows_q);

endmodule

bind pac_ct_ingress pac_ct_ingress_checker #(
    .ROWS_PER_WAY     (ROWS_PER_WAY),
    .KEY_QUEUE_DEPTH  (KeyQueueDepth),
    .QUEUE_COUNT_WIDTH(KeyQueueCountWidth)
) u_checker (.*);
