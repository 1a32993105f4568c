// Unit testbench of the tracker's track and stash units against a serial model of the rows and the stash.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_ct_track;
  import pac_ct_pkg::*;

  localparam int TableRows = 32;  // emulated rows per way, one per stash entry for the scans
  localparam int KeyRowsDefault = 8;
  localparam int ErrorLimit = 20;
  localparam int CommitLag = 2;  // CT0 to CC0
  localparam int CountLag = 2;  // counts lead the table by one cycle
  localparam int StashLag = 3;  // stash flops take the commit at the end of CC0
  localparam int ChargeLag = 3;
  localparam int History = 8;
  localparam int PoolSize = 64;
  localparam int RandomPhases = 18;
  localparam int PhaseOps = 4000;
  localparam int TickBudget = 30000;  // total tick advance, so that no age wraps
  localparam int WatchdogCycles = 1000000;
  localparam logic [LimitWidth-1:0] NoLimit = LimitWidth'(1000);
  localparam logic [ProtocolWidth-1:0] ProtocolUdp = 8'd17;
  localparam logic [ProtocolWidth-1:0] ProtocolIcmp = 8'd1;

  // CLOCK AND RESET
  bit   clk;
  logic rst_n;

  initial begin
    forever #1 clk = ~clk;
  end

  // DEVICE UNDER TEST
  logic                 [      States-1:0][TimeoutWidth-1:0] regs_timeout;
  logic                 [     Tenants-1:0][  LimitWidth-1:0] regs_limit;
  logic                                                      table_track_op_valid_ct0;
  pac_ct_op_t                                                table_track_op_ct0;
  pac_ct_row_t          [        Ways-1:0]                   table_track_rows_ct0;
  pac_ct_row_write_t    [        Ways-1:0]                   track_table_write_cc0;
  pac_ct_stash_write_t                                       track_stash_write_cc0;
  pac_ct_stash_entry_t  [StashEntries-1:0]                   stash_track_entries_ct1;
  logic                 [StashEntries-1:0]                   stash_track_match_ct1;
  logic                 [StashEntries-1:0]                   stash_track_dead_ct1;
  logic                 [StashEntries-1:0]                   stash_track_flushed_ct1;
  logic                 [     Tenants-1:0][ ChargeWidth-1:0] stash_track_charge;
  logic                 [StashEntries-1:0]                   stash_cuckoo_occupied;
  logic                 [StashEntries-1:0][ TenantWidth-1:0] stash_cuckoo_charge;
  pac_ct_ckey_t         [StashEntries-1:0]                   stash_cuckoo_ckey;
  logic                 [     Tenants-1:0][ ChargeWidth-1:0] stash_regs_charge;
  logic                 [ StashIndexWidth:0]                 stash_regs_used;
  logic                                                      result_tvalid;
  logic                                                      result_tready;
  logic                 [ResultTdataWidth-1:0]               result_tdata;
  logic                 [ResultUsedWidth-1:0]                track_sched_result_used;
  logic                 [     Tenants-1:0][  CountWidth-1:0] track_regs_count;
  logic                                                      track_regs_mailbox_done_cc0;
  pac_ct_mailbox_reply_t                                     track_regs_mailbox_reply_cc0;
  logic                                                      track_regs_result_valid_cc0;
  logic                 [ TenantWidth-1:0]                   track_regs_result_tenant_cc0;
  pac_ct_status_e                                            track_regs_result_status_cc0;
  logic                                                      track_cuckoo_move_valid_cc0;
  pac_ct_move_result_t                                       track_cuckoo_move_cc0;
  logic                 [ EventsPerOp-1:0]                   track_aging_event_valid_cc0;
  pac_ct_event_t        [ EventsPerOp-1:0]                   track_aging_events_cc0;
  logic                                                      track_aging_scan_done_cc0;
  logic                 [RowFieldWidth-1:0]                  track_aging_scan_row_cc0;

  pac_ct_stash u_stash (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_timeout            (regs_timeout),
      .table_track_op_valid_ct0(table_track_op_valid_ct0),
      .table_track_op_ct0      (table_track_op_ct0),
      .track_stash_write_cc0   (track_stash_write_cc0),
      .stash_track_entries_ct1 (stash_track_entries_ct1),
      .stash_track_match_ct1   (stash_track_match_ct1),
      .stash_track_dead_ct1    (stash_track_dead_ct1),
      .stash_track_flushed_ct1 (stash_track_flushed_ct1),
      .stash_track_charge      (stash_track_charge),
      .stash_cuckoo_occupied   (stash_cuckoo_occupied),
      .stash_cuckoo_charge     (stash_cuckoo_charge),
      .stash_cuckoo_ckey       (stash_cuckoo_ckey),
      .stash_regs_charge       (stash_regs_charge),
      .stash_regs_used         (stash_regs_used)
  );

  pac_ct_track u_track (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_timeout                (regs_timeout),
      .regs_limit                  (regs_limit),
      .table_track_op_valid_ct0    (table_track_op_valid_ct0),
      .table_track_op_ct0          (table_track_op_ct0),
      .table_track_rows_ct0        (table_track_rows_ct0),
      .track_table_write_cc0       (track_table_write_cc0),
      .track_stash_write_cc0       (track_stash_write_cc0),
      .stash_track_entries_ct1     (stash_track_entries_ct1),
      .stash_track_match_ct1       (stash_track_match_ct1),
      .stash_track_dead_ct1        (stash_track_dead_ct1),
      .stash_track_flushed_ct1     (stash_track_flushed_ct1),
      .stash_track_charge          (stash_track_charge),
      .result_tvalid               (result_tvalid),
      .result_tready               (result_tready),
      .result_tdata                (result_tdata),
      .track_sched_result_used     (track_sched_result_used),
      .track_regs_count            (track_regs_count),
      .track_regs_mailbox_done_cc0 (track_regs_mailbox_done_cc0),
      .track_regs_mailbox_reply_cc0(track_regs_mailbox_reply_cc0),
      .track_regs_result_valid_cc0 (track_regs_result_valid_cc0),
      .track_regs_result_tenant_cc0(track_regs_result_tenant_cc0),
      .track_regs_result_status_cc0(track_regs_result_status_cc0),
      .track_cuckoo_move_valid_cc0 (track_cuckoo_move_valid_cc0),
      .track_cuckoo_move_cc0       (track_cuckoo_move_cc0),
      .track_aging_event_valid_cc0 (track_aging_event_valid_cc0),
      .track_aging_events_cc0      (track_aging_events_cc0),
      .track_aging_scan_done_cc0   (track_aging_scan_done_cc0),
      .track_aging_scan_row_cc0    (track_aging_scan_row_cc0)
  );

  // TYPES
  typedef struct packed {
    logic [TenantWidth-1:0]   tenant;
    logic [ProtocolWidth-1:0] protocol;
    logic [AddrWidth-1:0]     src_addr;  // the originator
    logic [AddrWidth-1:0]     dst_addr;
    logic [PortWidth-1:0]     src_port;
    logic [PortWidth-1:0]     dst_port;
  } conn_t;

  typedef struct packed {
    pac_ct_op_t  op;
    logic [31:0] gap;  // idle cycles ahead of the op
    logic [31:0] advance;  // tick advance ahead of the op
    logic [Tenants-1:0] toggle;  // epochs toggled ahead of the op
  } request_t;

  typedef struct packed {
    logic [31:0]                        cycle;
    logic [31:0]                        number;
    pac_ct_op_e                         kind;
    logic [Ways-1:0]                    row_write;
    logic [Ways-1:0][RowFieldWidth-1:0] row;
    pac_ct_row_t [Ways-1:0]             image;
    logic                               stash_write;
    logic [StashIndexWidth-1:0]         stash_index;
    pac_ct_stash_entry_t                stash_value;
    logic [EventsPerOp-1:0]             event_valid;
    pac_ct_event_t [EventsPerOp-1:0]    events;
    logic                               mailbox;
    pac_ct_mailbox_reply_t              reply;
    logic                               move;
    pac_ct_move_result_t                move_result;
    logic                               result;
    logic [TenantWidth-1:0]             result_tenant;
    pac_ct_status_e                     result_status;
    logic                               scan;
    logic [RowFieldWidth-1:0]           scan_row;
  } expect_t;

  typedef struct packed {
    logic [31:0]                 number;
    logic [ResultTdataWidth-1:0] data;
  } result_expect_t;

  // EMULATED TABLE AND MODEL
  pac_ct_row_t         table_rows [Ways][TableRows];  // as the table holds them
  pac_ct_row_t         model_rows [Ways][TableRows];
  pac_ct_stash_entry_t model_stash[StashEntries];

  // Lagged copies of the model, one per cycle
  logic [CountWidth-1:0] snap_count [History][Tenants];
  logic [ChargeWidth-1:0] snap_charge[History][Tenants];
  pac_ct_stash_entry_t snap_stash [History][StashEntries];
  int unsigned snap_used[History];

  expect_t expected[$];
  result_expect_t expected_results[$];
  request_t requests[$];

  // STIMULUS STATE
  logic [StampWidth-1:0] tick;
  logic [Tenants-1:0] epochs;
  int unsigned tick_spent = 0;
  logic [1:0] key_history;  // keys presented one and two cycles ago
  int unsigned occupancy = 0;  // results in the queue by the model
  bit random_mode;
  int unsigned conn_serial = 0;
  int model_count[Tenants];  // counts and charges of the model, from the last snapshot
  int model_charge[Tenants];
  bit table_check_due = 0;
  bit clear_due = 0;
  int unsigned key_rows;  // rows the keys hash into, so that ops collide constantly
  conn_t pool[PoolSize];
  logic [AddrWidth-1:0] addresses[6];
  logic [TenantWidth-1:0] tenant_set[4];

  // KNOBS
  int unsigned op_percent;
  int unsigned ready_percent;
  int unsigned stall_percent;
  int unsigned key_weight, mailbox_weight, move_weight, scan_weight;
  int unsigned create_percent;
  int unsigned advance_percent;
  int unsigned advance_max;
  int unsigned toggle_permille;
  int unsigned register_permille;
  int unsigned timeout_max;
  int unsigned stall_left = 0;

  // STATISTICS
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned ops_presented = 0;
  int unsigned checked_commits = 0;
  int unsigned results_popped = 0;
  int unsigned kind_seen[7] = '{default: 0};
  int unsigned key_status_seen[6] = '{default: 0};
  int unsigned mailbox_seen[4][6] = '{default: 0};
  int unsigned move_seen[3] = '{default: 0};
  int unsigned move_dead_entry = 0;
  int unsigned move_dead_victim = 0;
  int unsigned cause_seen[3] = '{default: 0};
  int unsigned scan_removals = 0;
  int unsigned scan_multi_tenant = 0;
  int unsigned stash_creates = 0;
  int unsigned stash_full_at_cap = 0;
  int unsigned reuse_in_stash = 0;
  int unsigned row_writes = 0;
  int unsigned stash_writes = 0;
  int unsigned no_write_hits = 0;
  int unsigned back_to_back = 0;
  int unsigned full_queue_cycles = 0;
  int unsigned stalled_results = 0;
  int unsigned resets = 0;
  int unsigned register_changes = 0;

  // HELPERS
  function automatic int unsigned chance(int unsigned percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  task automatic report_error(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) $fatal(1, "TEST FAILED tb_ct_track: %0d errors", errors);
  endtask

  function automatic logic [AddrWidth-1:0] random_address();
    /* verilator no_inline_task */
    return AddrWidth'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  function automatic pac_ct_ckey_t ckey_of(conn_t conn);
    /* verilator no_inline_task */
    pac_ct_ckey_t ckey;
    ckey.tenant   = conn.tenant;
    ckey.protocol = conn.protocol;
    if ({conn.src_addr, conn.src_port} <= {conn.dst_addr, conn.dst_port}) begin
      ckey.lo_addr = conn.src_addr;
      ckey.lo_port = conn.src_port;
      ckey.hi_addr = conn.dst_addr;
      ckey.hi_port = conn.dst_port;
    end else begin
      ckey.lo_addr = conn.dst_addr;
      ckey.lo_port = conn.dst_port;
      ckey.hi_addr = conn.src_addr;
      ckey.hi_port = conn.src_port;
    end
    return ckey;
  endfunction

  // The packet's source is the hi endpoint, for either direction of the connection
  function automatic logic source_hi(conn_t conn, bit reply);
    /* verilator no_inline_task */
    logic [EndpointWidth-1:0] source, destination;
    source = reply ? {conn.dst_addr, conn.dst_port} : {conn.src_addr, conn.src_port};
    destination = reply ? {conn.src_addr, conn.src_port} : {conn.dst_addr, conn.dst_port};
    return source > destination;
  endfunction

  // Rows of a key by a hash of our own, the unit never hashes
  function automatic logic [RowFieldWidth-1:0] row_of(pac_ct_ckey_t ckey, int way,
                                                       int unsigned rows);
    /* verilator no_inline_task */
    logic [CkeyWidth-1:0] bits;
    logic [31:0] hash;
    bits = ckey;
    hash = (way == 0) ? 32'h7f4a_7c15 : 32'h9e37_79b9;
    for (int position = 0; position < CkeyWidth; position += 32) begin
      hash = (hash ^ 32'(bits >> position)) * 32'h0100_0193;
      hash = hash ^ (hash >> 13);
    end
    hash = hash ^ (hash >> 16);
    return RowFieldWidth'(hash % rows);
  endfunction

  function automatic pac_ct_class_e class_of(logic [FlagsWidth-1:0] flags);
    /* verilator no_inline_task */
    if (flags[FlagRst]) return ClassRst;
    if (flags[FlagSyn] && flags[FlagAck]) return ClassSynAck;
    if (flags[FlagSyn]) return ClassSyn;
    if (flags[FlagFin]) return ClassFin;
    if (flags[FlagAck]) return ClassAck;
    return ClassNone;
  endfunction

  // Flags of a class, with some of the ignored bits set
  function automatic logic [FlagsWidth-1:0] flags_of(pac_ct_class_e tcp_class);
    /* verilator no_inline_task */
    logic [FlagsWidth-1:0] flags;
    flags = 8'($urandom()) & 8'b1110_1000;
    case (tcp_class)
      ClassRst: flags |= 8'h04 | (8'($urandom()) & 8'h13);
      ClassSynAck: flags |= 8'h12 | (8'($urandom()) & 8'h01);
      ClassSyn: flags |= 8'h02 | (8'($urandom()) & 8'h01);
      ClassFin: flags |= 8'h01 | (8'($urandom()) & 8'h10);
      ClassAck: flags |= 8'h10;
      default: ;
    endcase
    return flags;
  endfunction

  function automatic conn_t random_conn(logic [TenantWidth-1:0] tenant,
                                        logic [ProtocolWidth-1:0] protocol);
    conn_t conn;
    conn.tenant   = tenant;
    conn.protocol = protocol;
    conn.src_addr = addresses[$urandom_range(5, 0)];
    conn.dst_addr = addresses[$urandom_range(5, 0)];
    conn.src_port = PortWidth'($urandom_range(40, 0));
    conn.dst_port = PortWidth'($urandom_range(40, 0));
    if (protocol == ProtocolIcmp) begin
      conn.src_port = '0;
      conn.dst_port = '0;
    end
    return conn;
  endfunction

  // A connection whose rows are the given ones (negative for any). Its source port is
  // unique to the serial number and its destination port is above every other port in
  // use, so no other connection of the run has its key.
  function automatic conn_t conn_at(logic [TenantWidth-1:0] tenant,
                                    logic [ProtocolWidth-1:0] protocol, int row0, int row1,
                                    int unsigned rows, logic [AddrWidth-1:0] source,
                                    logic [AddrWidth-1:0] destination, int unsigned serial);
    /* verilator no_inline_task */
    conn_t conn;
    pac_ct_ckey_t ckey;
    conn.tenant   = tenant;
    conn.protocol = protocol;
    conn.src_addr = source;
    conn.dst_addr = destination;
    conn.src_port = PortWidth'(1000 + serial % 30000);
    for (int attempt = 0; attempt < 100000; attempt++) begin
      conn.dst_port = PortWidth'($urandom_range(65535, 40000));
      ckey = ckey_of(conn);
      if ((row0 < 0 || row_of(ckey, 0, rows) == row0) && (row1 < 0 || row_of(ckey, 1, rows) == row1))
        return conn;
    end
    $fatal(1, "TEST FAILED tb_ct_track: no key found for rows %0d %0d", row0, row1);
    return conn;
  endfunction

  function automatic conn_t new_conn(logic [TenantWidth-1:0] tenant,
                                     logic [ProtocolWidth-1:0] protocol, int row0, int row1);
    conn_serial++;
    return conn_at(tenant, protocol, row0, row1, key_rows, addresses[$urandom_range(5, 0)],
                  addresses[$urandom_range(5, 0)], conn_serial);
  endfunction

  function automatic logic [TenantWidth-1:0] random_tenant();
    return tenant_set[$urandom_range(3, 0)];
  endfunction

  function automatic logic [ProtocolWidth-1:0] random_protocol();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 65) return ProtocolTcp;
    if (pick < 90) return ProtocolUdp;
    return ProtocolIcmp;
  endfunction

  // OP BUILDERS
  // Rows are filled in as the op is presented, from its key.
  function automatic pac_ct_op_t key_op(conn_t conn, bit reply, logic [FlagsWidth-1:0] flags,
                                        bit create);
    /* verilator no_inline_task */
    pac_ct_op_t op;
    op = '0;
    op.kind = OpKey;
    op.ckey = ckey_of(conn);
    op.from_hi = source_hi(conn, reply);
    op.tcp_class = (conn.protocol == ProtocolTcp) ? class_of(flags) : ClassNone;
    op.create = create;
    op.tag = TagWidth'($urandom());
    return op;
  endfunction

  function automatic pac_ct_op_t mailbox_op(pac_ct_op_e kind, conn_t conn, bit reply,
                                            pac_ct_state_e state);
    /* verilator no_inline_task */
    pac_ct_op_t op;
    op = '0;
    op.kind = kind;
    op.ckey = ckey_of(conn);
    op.from_hi = source_hi(conn, reply);
    if (kind == OpInsert) op.insert_state = state;
    return op;
  endfunction

  function automatic pac_ct_op_t move_op(int index, pac_ct_ckey_t ckey, int way, int slot);
    /* verilator no_inline_task */
    pac_ct_op_t op;
    op = '0;
    op.kind = OpMove;
    op.ckey = ckey;
    op.stash_index = StashIndexWidth'(index);
    op.victim_way = way[0];
    op.victim_slot = SlotWidth'(slot);
    return op;
  endfunction

  function automatic pac_ct_op_t scan_op(int row);
    /* verilator no_inline_task */
    pac_ct_op_t op;
    op = '0;
    op.kind = OpScan;
    op.row[0] = RowFieldWidth'(row);
    op.row[1] = RowFieldWidth'(row);
    op.stash_index = StashIndexWidth'(row % StashEntries);
    return op;
  endfunction

  // MODEL QUERIES
  function automatic int stash_index_of(pac_ct_ckey_t ckey);
    for (int index = 0; index < StashEntries; index++) begin
      if (model_stash[index].entry.valid && model_stash[index].entry.ckey == ckey) return index;
    end
    return -1;
  endfunction

  function automatic int count_of(int tenant);
    int count;
    count = 0;
    for (int way = 0; way < Ways; way++) begin
      for (int row = 0; row < TableRows; row++) begin
        for (int slot = 0; slot < SlotsPerRow; slot++) begin
          if (model_rows[way][row][slot].valid && model_rows[way][row][slot].ckey.tenant == tenant)
            count++;
        end
      end
    end
    for (int index = 0; index < StashEntries; index++) begin
      if (model_stash[index].entry.valid && model_stash[index].entry.ckey.tenant == tenant) count++;
    end
    return count;
  endfunction

  function automatic int charge_of(int tenant);
    int charge;
    charge = 0;
    for (int index = 0; index < StashEntries; index++) begin
      if (model_stash[index].entry.valid && model_stash[index].charge == tenant) charge++;
    end
    return charge;
  endfunction

  function automatic int stash_used();
    int used;
    used = 0;
    for (int index = 0; index < StashEntries; index++) used += int'(model_stash[index].entry.valid);
    return used;
  endfunction

  function automatic bit flushed(pac_ct_entry_t entry, pac_ct_op_t op);
    /* verilator no_inline_task */
    return entry.epoch != op.epochs[entry.ckey.tenant];
  endfunction

  function automatic bit expired(pac_ct_entry_t entry, pac_ct_op_t op);
    logic [StampWidth-1:0] age;
    age = op.tick - entry.stamp;
    if (int'(entry.state) >= States) return 1;
    return age > {1'b0, regs_timeout[entry.state]};
  endfunction

  function automatic bit live(pac_ct_entry_t entry, pac_ct_op_t op);
    return entry.valid && !flushed(entry, op) && !expired(entry, op);
  endfunction

  function automatic pac_ct_event_t event_of(pac_ct_entry_t entry, pac_ct_cause_e cause);
    /* verilator no_inline_task */
    pac_ct_event_t event_word;
    event_word.cause = cause;
    event_word.state = entry.state;
    event_word.tenant = entry.ckey.tenant;
    event_word.protocol = entry.ckey.protocol;
    if (entry.originator_hi) begin
      event_word.src_addr = entry.ckey.hi_addr;
      event_word.src_port = entry.ckey.hi_port;
      event_word.dst_addr = entry.ckey.lo_addr;
      event_word.dst_port = entry.ckey.lo_port;
    end else begin
      event_word.src_addr = entry.ckey.lo_addr;
      event_word.src_port = entry.ckey.lo_port;
      event_word.dst_addr = entry.ckey.hi_addr;
      event_word.dst_port = entry.ckey.hi_port;
    end
    return event_word;
  endfunction

  // TCP STATE TABLE, -1 FOR INVALID
  function automatic int tcp_next(pac_ct_state_e state, pac_ct_class_e tcp_class, bit reply);
    /* verilator no_inline_task */
    case (tcp_class)
      ClassRst: return int'(StateClose);
      ClassSynAck:
      if (reply && (state == StateSynSent || state == StateSynRecv)) return int'(StateSynRecv);
      ClassSyn:
      if (!reply && (state == StateSynSent || state == StateTimeWait || state == StateClose))
        return int'(StateSynSent);
      ClassFin:
      case (state)
        StateSynRecv: if (!reply) return int'(StateFinWait);
        StateEstablished: return reply ? int'(StateCloseWait) : int'(StateFinWait);
        StateFinWait: return reply ? int'(StateLastAck) : int'(StateFinWait);
        StateCloseWait: return reply ? int'(StateCloseWait) : int'(StateLastAck);
        StateLastAck: return int'(StateLastAck);
        StateTimeWait: return int'(StateTimeWait);
        default: ;
      endcase
      ClassAck:
      case (state)
        StateSynRecv: if (!reply) return int'(StateEstablished);
        StateEstablished: return int'(StateEstablished);
        StateFinWait: return int'(StateFinWait);
        StateCloseWait: return int'(StateCloseWait);
        StateLastAck: return int'(StateTimeWait);
        StateTimeWait: return int'(StateTimeWait);
        default: ;
      endcase
      default: ;
    endcase
    return -1;
  endfunction

  // MODEL OF ONE OP
  // Places 0 to 7 are the slots of way 0 then way 1, place 8 the stash entry.
  expect_t work;

  function automatic pac_ct_entry_t entry_at(pac_ct_op_t op, int place, int index);
    if (place == 8) return model_stash[index].entry;
    return model_rows[place/4][op.row[place/4]][place%4];
  endfunction

  task automatic write_entry(pac_ct_op_t op, int place, int index, pac_ct_entry_t entry,
                             logic [TenantWidth-1:0] charge);
    int way;
    if (place == 8) begin
      model_stash[index].entry = entry;
      model_stash[index].charge = charge;
      work.stash_write = 1'b1;
      work.stash_index = StashIndexWidth'(index);
      work.stash_value = model_stash[index];
    end else begin
      way = place / 4;
      model_rows[way][op.row[way]][place%4] = entry;
      work.row_write[way] = 1'b1;
      work.row[way] = op.row[way];
      work.image[way] = model_rows[way][op.row[way]];
    end
  endtask

  task automatic clear_entry(pac_ct_op_t op, int place, int index);
    pac_ct_entry_t empty;
    empty = '0;
    write_entry(op, place, index, empty, '0);
  endtask

  task automatic add_event(int place, pac_ct_entry_t entry, pac_ct_cause_e cause);
    work.event_valid[place] = 1'b1;
    work.events[place] = event_of(entry, cause);
    cause_seen[cause]++;
  endtask

  function automatic pac_ct_cause_e death_cause(pac_ct_entry_t entry, pac_ct_op_t op);
    /* verilator no_inline_task */
    return flushed(entry, op) ? CauseFlushed : CauseAged;
  endfunction

  task automatic find_match(pac_ct_op_t op, output int place, output int index);
    place = -1;
    index = 0;
    for (int way = 0; way < Ways; way++) begin
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        if (model_rows[way][op.row[way]][slot].valid &&
            model_rows[way][op.row[way]][slot].ckey == op.ckey) begin
          if (place >= 0) report_error("model holds a key twice");
          place = way * 4 + slot;
        end
      end
    end
    for (int entry = 0; entry < StashEntries; entry++) begin
      if (model_stash[entry].entry.valid && model_stash[entry].entry.ckey == op.ckey) begin
        if (place >= 0) report_error("model holds a key twice");
        place = 8;
        index = entry;
      end
    end
  endtask

  // A create by the placement order, the dead match handled by the caller
  task automatic place_new(pac_ct_op_t op, pac_ct_entry_t fresh, output pac_ct_status_e status);
    int tenant;
    tenant = int'(op.ckey.tenant);
    if (count_of(tenant) >= int'(regs_limit[tenant])) begin
      status = StatusLimit;
      return;
    end
    for (int way = 0; way < Ways; way++) begin
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        if (!model_rows[way][op.row[way]][slot].valid) begin
          write_entry(op, way * 4 + slot, 0, fresh, '0);
          status = StatusNew;
          return;
        end
      end
    end
    if (charge_of(tenant) < StashCap) begin
      for (int index = 0; index < StashEntries; index++) begin
        if (!model_stash[index].entry.valid) begin
          write_entry(op, 8, index, fresh, op.ckey.tenant);
          stash_creates++;
          status = StatusNew;
          return;
        end
      end
      report_error("model stash full below the cap");
    end else begin
      stash_full_at_cap++;
    end
    status = StatusFull;
  endtask

  function automatic pac_ct_entry_t fresh_entry(pac_ct_op_t op, pac_ct_state_e state);
    /* verilator no_inline_task */
    pac_ct_entry_t entry;
    entry.valid = 1'b1;
    entry.epoch = op.epochs[op.ckey.tenant];
    entry.originator_hi = op.from_hi;
    entry.state = state;
    entry.stamp = op.tick;
    entry.ckey = op.ckey;
    return entry;
  endfunction

  // Create path shared by keys and INSERT when no live connection answers
  task automatic create(pac_ct_op_t op, int place, int index, pac_ct_state_e state,
                        output pac_ct_status_e status);
    pac_ct_entry_t old;
    if (place >= 0) begin
      old = entry_at(op, place, index);
      add_event(place, old, CauseReplaced);
      if (place == 8) reuse_in_stash++;
      write_entry(op, place, index, fresh_entry(op, state),
                  (place == 8) ? model_stash[index].charge : '0);
      status = StatusNew;
    end else begin
      place_new(op, fresh_entry(op, state), status);
    end
  endtask

  task automatic model_key(pac_ct_op_t op);
    int place, index, next;
    pac_ct_entry_t entry;
    pac_ct_status_e status;
    pac_ct_state_e state;
    logic reply;
    pac_ct_result_t result;
    result_expect_t queued;
    find_match(op, place, index);
    state = StateNone;
    reply = 1'b0;
    if (place >= 0 && live(entry_at(op, place, index), op)) begin
      entry = entry_at(op, place, index);
      reply = op.from_hi != entry.originator_hi;
      if (op.ckey.protocol == ProtocolTcp) begin
        next = tcp_next(entry.state, op.tcp_class, reply);
      end else begin
        next = (entry.state == StateUnreplied && reply) ? int'(StateReplied) : int'(entry.state);
      end
      if (next < 0) begin
        status = StatusInvalid;
        state  = entry.state;
      end else begin
        status = StatusHit;
        state  = pac_ct_state_e'(next);
        if (entry.state != state || entry.stamp != op.tick) begin
          entry.state = state;
          entry.stamp = op.tick;
          write_entry(op, place, index, entry, (place == 8) ? model_stash[index].charge : '0);
        end else begin
          no_write_hits++;
        end
      end
    end else if (!op.create) begin
      status = StatusMiss;
    end else if (op.ckey.protocol == ProtocolTcp && op.tcp_class != ClassSyn) begin
      status = StatusInvalid;
    end else begin
      state = (op.ckey.protocol == ProtocolTcp) ? StateSynSent : StateUnreplied;
      create(op, place, index, state, status);
      if (status != StatusNew) state = StateNone;
    end
    work.result = 1'b1;
    work.result_tenant = op.ckey.tenant;
    work.result_status = status;
    key_status_seen[status]++;
    result.tag = op.tag;
    result.tenant = op.ckey.tenant;
    result.status = status;
    result.reply = reply;
    result.state = state;
    queued.number = ops_presented;
    queued.data = ResultTdataWidth'(result);
    expected_results.push_back(queued);
  endtask

  task automatic model_mailbox(pac_ct_op_t op);
    int place, index;
    pac_ct_entry_t entry;
    pac_ct_status_e status;
    pac_ct_state_e state;
    logic reply;
    find_match(op, place, index);
    state = StateNone;
    reply = 1'b0;
    case (op.kind)
      OpLookup: begin
        status = StatusMiss;
        if (place >= 0 && live(entry_at(op, place, index), op)) begin
          entry  = entry_at(op, place, index);
          status = StatusHit;
          state  = entry.state;
          reply  = op.from_hi != entry.originator_hi;
        end
      end
      OpInsert: begin
        if (place >= 0 && live(entry_at(op, place, index), op)) begin
          entry  = entry_at(op, place, index);
          status = StatusHit;
          state  = op.insert_state;
          reply  = op.from_hi != entry.originator_hi;
          if (entry.state != state || entry.stamp != op.tick) begin
            entry.state = state;
            entry.stamp = op.tick;
            write_entry(op, place, index, entry, (place == 8) ? model_stash[index].charge : '0);
          end else begin
            no_write_hits++;
          end
        end else begin
          create(op, place, index, op.insert_state, status);
          if (status == StatusNew) state = op.insert_state;
        end
      end
      OpDelete: begin
        status = StatusMiss;
        if (place >= 0) begin
          entry = entry_at(op, place, index);
          if (live(entry, op)) begin
            status = StatusHit;
            state  = entry.state;
            reply  = op.from_hi != entry.originator_hi;
          end
          clear_entry(op, place, index);
        end
      end
      default: status = StatusHit;  // FLUSH
    endcase
    work.mailbox = 1'b1;
    work.reply.status = status;
    work.reply.state = state;
    work.reply.reply = reply;
    mailbox_seen[op.kind-OpLookup][status]++;
  endtask

  task automatic model_move(pac_ct_op_t op);
    int index, way, slot, free_place;
    pac_ct_stash_entry_t held;
    pac_ct_entry_t victim;
    index = int'(op.stash_index);
    held = model_stash[index];
    work.move = 1'b1;
    work.move_result = '0;
    work.move_result.stash_index = op.stash_index;
    if (!held.entry.valid || held.entry.ckey != op.ckey) begin
      work.move_result.outcome = MoveStale;
    end else if (!live(held.entry, op)) begin
      add_event(8, held.entry, death_cause(held.entry, op));
      clear_entry(op, 8, index);
      work.move_result.outcome = MovePlaced;
      move_dead_entry++;
    end else begin
      free_place = -1;
      for (int place = 0; place < SlotsPerOp && free_place < 0; place++) begin
        if (!model_rows[place/4][op.row[place/4]][place%4].valid) free_place = place;
      end
      work.move_result.outcome = MovePlaced;
      if (free_place >= 0) begin
        write_entry(op, free_place, 0, held.entry, '0);
        clear_entry(op, 8, index);
      end else begin
        way = int'(op.victim_way);
        slot = int'(op.victim_slot);
        victim = model_rows[way][op.row[way]][slot];
        if (!live(victim, op)) begin
          add_event(way * 4 + slot, victim, death_cause(victim, op));
          write_entry(op, way * 4 + slot, 0, held.entry, '0);
          clear_entry(op, 8, index);
          move_dead_victim++;
        end else begin
          write_entry(op, way * 4 + slot, 0, held.entry, '0);
          write_entry(op, 8, index, victim, held.charge);
          work.move_result.outcome = MoveSwapped;
          work.move_result.victim_ckey = victim.ckey;
          work.move_result.victim_way = op.victim_way;
        end
      end
    end
    move_seen[work.move_result.outcome]++;
  endtask

  task automatic model_scan(pac_ct_op_t op);
    int removed;
    logic [Tenants-1:0] tenants;
    pac_ct_entry_t entry;
    removed = 0;
    tenants = '0;
    for (int place = 0; place <= SlotsPerOp; place++) begin
      entry = entry_at(op, place, int'(op.stash_index));
      if (entry.valid && !live(entry, op)) begin
        add_event(place, entry, death_cause(entry, op));
        clear_entry(op, place, int'(op.stash_index));
        removed++;
        tenants[entry.ckey.tenant] = 1'b1;
      end
    end
    scan_removals += removed;
    if ($countones(tenants) > 1) scan_multi_tenant++;
    work.scan = 1'b1;
    work.scan_row = op.row[0];
  endtask

  task automatic model_op(pac_ct_op_t op);
    work = '0;
    work.cycle = cycle + CommitLag;
    work.number = ops_presented;
    work.kind = op.kind;
    case (op.kind)
      OpKey: model_key(op);
      OpLookup, OpInsert, OpDelete, OpFlush: model_mailbox(op);
      OpMove: model_move(op);
      default: model_scan(op);
    endcase
    kind_seen[op.kind]++;
    expected.push_back(work);
  endtask

  task automatic take_snapshot();
    int slot;
    slot = cycle % History;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      model_count[tenant]  = 0;
      model_charge[tenant] = 0;
    end
    for (int way = 0; way < Ways; way++) begin
      for (int row = 0; row < TableRows; row++) begin
        for (int slot_index = 0; slot_index < SlotsPerRow; slot_index++) begin
          if (model_rows[way][row][slot_index].valid)
            model_count[model_rows[way][row][slot_index].ckey.tenant]++;
        end
      end
    end
    for (int index = 0; index < StashEntries; index++) begin
      if (model_stash[index].entry.valid) begin
        model_count[model_stash[index].entry.ckey.tenant]++;
        model_charge[model_stash[index].charge]++;
      end
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      snap_count[slot][tenant]  = CountWidth'(model_count[tenant]);
      snap_charge[slot][tenant] = ChargeWidth'(model_charge[tenant]);
    end
    for (int index = 0; index < StashEntries; index++) snap_stash[slot][index] = model_stash[index];
    snap_used[slot] = stash_used();
  endtask

  // COMPARES
  function automatic bit entries_equal(pac_ct_entry_t seen, pac_ct_entry_t want);
    /* verilator no_inline_task */
    return seen.valid == want.valid && (!want.valid || seen == want);
  endfunction

  function automatic bit rows_equal(pac_ct_row_t seen, pac_ct_row_t want);
    /* verilator no_inline_task */
    for (int slot = 0; slot < SlotsPerRow; slot++) begin
      if (!entries_equal(seen[slot], want[slot])) return 0;
    end
    return 1;
  endfunction

  function automatic string entry_text(pac_ct_entry_t entry);
    /* verilator no_inline_task */
    if (!entry.valid) return "empty";
    return $sformatf("t%0d p%0d %h:%0d-%h:%0d st%0d stamp %0d ep%0d hi%0d", entry.ckey.tenant,
                     entry.ckey.protocol, entry.ckey.lo_addr, entry.ckey.lo_port,
                     entry.ckey.hi_addr, entry.ckey.hi_port, entry.state, entry.stamp,
                     entry.epoch, entry.originator_hi);
  endfunction

  function automatic string row_text(pac_ct_row_t row);
    /* verilator no_inline_task */
    string text;
    text = "";
    for (int slot = 0; slot < SlotsPerRow; slot++)
      text = {text, $sformatf(" [%0d] %s", slot, entry_text(row[slot]))};
    return text;
  endfunction

  task automatic check_commit();
    expect_t want;
    string label;
    while (expected.size() != 0 && expected[0].cycle < cycle) begin
      report_error($sformatf("op %0d commit missed", expected[0].number));
      void'(expected.pop_front());
    end
    want = '0;
    if (expected.size() != 0 && expected[0].cycle == cycle) begin
      want = expected.pop_front();
      checked_commits++;
    end
    label = $sformatf("op %0d (%s)", want.number, want.kind.name());

    for (int way = 0; way < Ways; way++) begin
      if (track_table_write_cc0[way].valid != want.row_write[way]) begin
        report_error($sformatf("%s way %0d row write %0d, expected %0d (row %0d)", label, way,
                               track_table_write_cc0[way].valid, want.row_write[way],
                               track_table_write_cc0[way].row));
      end else if (want.row_write[way]) begin
        row_writes++;
        if (track_table_write_cc0[way].row != want.row[way]) begin
          report_error($sformatf("%s way %0d writes row %0d, expected %0d", label, way,
                                 track_table_write_cc0[way].row, want.row[way]));
        end
        if (!rows_equal(track_table_write_cc0[way].image, want.image[way])) begin
          report_error($sformatf("%s way %0d row %0d image\n  seen    %s\n  expected%s", label,
                                 way, want.row[way], row_text(track_table_write_cc0[way].image),
                                 row_text(want.image[way])));
        end
      end
    end

    if (track_stash_write_cc0.valid != want.stash_write) begin
      report_error($sformatf("%s stash write %0d at %0d, expected %0d at %0d", label,
                             track_stash_write_cc0.valid, track_stash_write_cc0.index,
                             want.stash_write, want.stash_index));
    end else if (want.stash_write) begin
      stash_writes++;
      if (track_stash_write_cc0.index != want.stash_index ||
          !entries_equal(track_stash_write_cc0.value.entry, want.stash_value.entry) ||
          (want.stash_value.entry.valid &&
           track_stash_write_cc0.value.charge != want.stash_value.charge)) begin
        report_error($sformatf(
                     "%s stash write [%0d] %s charge %0d, expected [%0d] %s charge %0d", label,
                     track_stash_write_cc0.index, entry_text(track_stash_write_cc0.value.entry),
                     track_stash_write_cc0.value.charge, want.stash_index,
                     entry_text(want.stash_value.entry), want.stash_value.charge));
      end
    end

    for (int place = 0; place < EventsPerOp; place++) begin
      if (track_aging_event_valid_cc0[place] != want.event_valid[place]) begin
        report_error($sformatf("%s event %0d valid %0d, expected %0d", label, place,
                               track_aging_event_valid_cc0[place], want.event_valid[place]));
      end else if (want.event_valid[place] && track_aging_events_cc0[place] != want.events[place]) begin
        report_error($sformatf("%s event %0d %h, expected %h (cause %0d state %0d)", label, place,
                               track_aging_events_cc0[place], want.events[place],
                               want.events[place].cause, want.events[place].state));
      end
    end

    if (track_regs_mailbox_done_cc0 != want.mailbox) begin
      report_error($sformatf("%s mailbox done %0d, expected %0d", label,
                             track_regs_mailbox_done_cc0, want.mailbox));
    end else if (want.mailbox && track_regs_mailbox_reply_cc0 != want.reply) begin
      report_error($sformatf("%s mailbox reply status %0d state %0d reply %0d, expected %0d %0d %0d",
                             label, track_regs_mailbox_reply_cc0.status,
                             track_regs_mailbox_reply_cc0.state, track_regs_mailbox_reply_cc0.reply,
                             want.reply.status, want.reply.state, want.reply.reply));
    end

    if (track_cuckoo_move_valid_cc0 != want.move) begin
      report_error($sformatf("%s move valid %0d, expected %0d", label, track_cuckoo_move_valid_cc0,
                             want.move));
    end else if (want.move) begin
      if (track_cuckoo_move_cc0.outcome != want.move_result.outcome ||
          track_cuckoo_move_cc0.stash_index != want.move_result.stash_index ||
          (want.move_result.outcome == MoveSwapped &&
           (track_cuckoo_move_cc0.victim_ckey != want.move_result.victim_ckey ||
            track_cuckoo_move_cc0.victim_way != want.move_result.victim_way))) begin
        report_error($sformatf("%s move outcome %0d entry %0d victim way %0d, expected %0d %0d %0d",
                               label, track_cuckoo_move_cc0.outcome,
                               track_cuckoo_move_cc0.stash_index, track_cuckoo_move_cc0.victim_way,
                               want.move_result.outcome, want.move_result.stash_index,
                               want.move_result.victim_way));
      end
    end

    if (track_regs_result_valid_cc0 != want.result) begin
      report_error($sformatf("%s result pulse %0d, expected %0d", label,
                             track_regs_result_valid_cc0, want.result));
    end else if (want.result && (track_regs_result_tenant_cc0 != want.result_tenant ||
                                 track_regs_result_status_cc0 != want.result_status)) begin
      report_error($sformatf("%s result pulse tenant %0d status %0d, expected %0d %0d", label,
                             track_regs_result_tenant_cc0, track_regs_result_status_cc0,
                             want.result_tenant, want.result_status));
    end

    if (track_aging_scan_done_cc0 != want.scan) begin
      report_error($sformatf("%s scan done %0d, expected %0d", label, track_aging_scan_done_cc0,
                             want.scan));
    end else if (want.scan && track_aging_scan_row_cc0 != want.scan_row) begin
      report_error($sformatf("%s scan row %0d, expected %0d", label, track_aging_scan_row_cc0,
                             want.scan_row));
    end

    if (want.result) occupancy++;
  endtask

  task automatic check_state();
    int slot;
    if (cycle >= CountLag) begin
      slot = (cycle - CountLag) % History;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (track_regs_count[tenant] != snap_count[slot][tenant]) begin
          report_error($sformatf("tenant %0d count %0d, expected %0d", tenant,
                                 track_regs_count[tenant], snap_count[slot][tenant]));
        end
      end
    end
    if (cycle >= StashLag) begin
      slot = (cycle - StashLag) % History;
      for (int index = 0; index < StashEntries; index++) begin
        if (stash_cuckoo_occupied[index] != snap_stash[slot][index].entry.valid) begin
          report_error($sformatf("stash %0d occupied %0d, expected %s", index,
                                 stash_cuckoo_occupied[index],
                                 entry_text(snap_stash[slot][index].entry)));
        end else if (snap_stash[slot][index].entry.valid) begin
          if (stash_cuckoo_charge[index] != snap_stash[slot][index].charge ||
              stash_cuckoo_ckey[index] != snap_stash[slot][index].entry.ckey) begin
            report_error($sformatf("stash %0d charge %0d key %h, expected %0d %h", index,
                                   stash_cuckoo_charge[index], stash_cuckoo_ckey[index],
                                   snap_stash[slot][index].charge,
                                   snap_stash[slot][index].entry.ckey));
          end
          if (stash_track_entries_ct1[index] != snap_stash[slot][index]) begin
            report_error($sformatf("stash %0d holds %s, expected %s", index,
                                   entry_text(stash_track_entries_ct1[index].entry),
                                   entry_text(snap_stash[slot][index].entry)));
          end
        end
      end
      if (int'(stash_regs_used) != snap_used[slot]) begin
        report_error($sformatf("stash used %0d, expected %0d", stash_regs_used, snap_used[slot]));
      end
    end
    if (cycle >= ChargeLag) begin
      slot = (cycle - ChargeLag) % History;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (stash_regs_charge[tenant] != snap_charge[slot][tenant] ||
            stash_track_charge[tenant] != snap_charge[slot][tenant]) begin
          report_error($sformatf("tenant %0d charge %0d (track %0d), expected %0d", tenant,
                                 stash_regs_charge[tenant], stash_track_charge[tenant],
                                 snap_charge[slot][tenant]));
        end
      end
    end
  endtask

  // RESULT PORT
  task automatic drive_result_port();
    result_expect_t want;
    if (int'(track_sched_result_used) != occupancy) begin
      report_error($sformatf("result queue holds %0d, expected %0d", track_sched_result_used,
                             occupancy));
    end
    if (result_tvalid != (occupancy != 0)) begin
      report_error($sformatf("result_tvalid %0d with %0d results queued", result_tvalid, occupancy));
    end
    if (occupancy == ResultQueueDepth) full_queue_cycles++;

    if (stall_left != 0) begin
      stall_left--;
      result_tready = 1'b0;
    end else if (chance(stall_percent) != 0) begin
      stall_left = $urandom_range(30, 1);
      result_tready = 1'b0;
    end else begin
      result_tready = chance(ready_percent) != 0;
    end
    if (result_tvalid && !result_tready) stalled_results++;

    if (result_tvalid && result_tready) begin
      if (expected_results.size() == 0) begin
        report_error($sformatf("unexpected result %h", result_tdata));
      end else begin
        want = expected_results.pop_front();
        if (result_tdata != want.data) begin
          report_error($sformatf("op %0d result %h (%s), expected %h (%s)", want.number,
                                 result_tdata, result_text(result_tdata), want.data,
                                 result_text(want.data)));
        end
      end
      results_popped++;
      if (occupancy != 0) occupancy--;
    end
  endtask

  function automatic string result_text(logic [ResultTdataWidth-1:0] data);
    /* verilator no_inline_task */
    pac_ct_result_t result;
    result = pac_ct_result_t'(data[$bits(pac_ct_result_t)-1:0]);
    return $sformatf("status %0d state %0d reply %0d tenant %0d tag %h", result.status,
                     result.state, result.reply, result.tenant, result.tag);
  endfunction

  // OP PRESENTATION
  function automatic bit result_room();
    return int'(track_sched_result_used) + int'(key_history[0]) + int'(key_history[1]) + 1 <=
        ResultQueueDepth;
  endfunction

  task automatic advance_tick(int unsigned amount);
    tick += StampWidth'(amount);
    tick_spent += amount;
  endtask

  task automatic present(pac_ct_op_t op);
    if (op.kind != OpScan) begin
      op.row[0] = row_of(op.ckey, 0, key_rows);
      op.row[1] = row_of(op.ckey, 1, key_rows);
    end
    op.tick = tick;
    op.epochs = epochs;
    table_track_op_valid_ct0 = 1'b1;
    table_track_op_ct0 = op;
    for (int way = 0; way < Ways; way++) begin
      if (int'(op.row[way]) >= TableRows) begin
        report_error($sformatf("op row %0d outside the emulated table", op.row[way]));
      end
      table_track_rows_ct0[way] = table_rows[way][op.row[way]%TableRows];
    end
    model_op(op);
    if (op.kind == OpFlush) epochs[op.ckey.tenant] = ~epochs[op.ckey.tenant];
    ops_presented++;
  endtask

  function automatic pac_ct_op_t junk_op();
    /* verilator no_inline_task */
    logic [$bits(pac_ct_op_t)-1:0] bits;
    bits = '0;
    for (int word = 0; word < ($bits(pac_ct_op_t) + 31) / 32; word++) begin
      bits = (bits << 32) | $bits(pac_ct_op_t)'($urandom());
    end
    return pac_ct_op_t'(bits);
  endfunction

  function automatic pac_ct_row_t junk_row();
    /* verilator no_inline_task */
    logic [RowWidth-1:0] bits;
    bits = '0;
    for (int word = 0; word < (RowWidth + 31) / 32; word++) begin
      bits = (bits << 32) | RowWidth'($urandom());
    end
    return pac_ct_row_t'(bits);
  endfunction

  // Junk on the op port while it is idle
  task automatic present_idle();
    table_track_op_valid_ct0 = 1'b0;
    table_track_op_ct0 = junk_op();
    table_track_rows_ct0[0] = table_rows[0][$urandom_range(TableRows - 1, 0)];
    table_track_rows_ct0[1] = table_rows[1][$urandom_range(TableRows - 1, 0)];
  endtask

  function automatic pac_ct_op_t random_op();
    int unsigned pick, total;
    conn_t conn;
    pac_ct_class_e tcp_class;
    pac_ct_op_t op;
    int index, occupied[$];
    total = key_weight + mailbox_weight + move_weight + scan_weight;
    pick  = $urandom_range(total - 1, 0);
    conn  = pool[$urandom_range(PoolSize - 1, 0)];
    if (pick < key_weight) begin
      pick = $urandom_range(99, 0);
      if (pick < 25) tcp_class = ClassSyn;
      else if (pick < 37) tcp_class = ClassSynAck;
      else if (pick < 67) tcp_class = ClassAck;
      else if (pick < 80) tcp_class = ClassFin;
      else if (pick < 87) tcp_class = ClassRst;
      else tcp_class = ClassNone;
      return key_op(conn, $urandom_range(1, 0), flags_of(tcp_class), chance(create_percent) != 0);
    end
    pick -= key_weight;
    if (pick < mailbox_weight) begin
      pick = $urandom_range(99, 0);
      if (pick < 30) return mailbox_op(OpLookup, conn, $urandom_range(1, 0), StateNone);
      if (pick < 65) begin
        if (conn.protocol == ProtocolTcp)
          return mailbox_op(OpInsert, conn, $urandom_range(1, 0),
                            pac_ct_state_e'($urandom_range(7, 0)));
        return mailbox_op(OpInsert, conn, $urandom_range(1, 0),
                          pac_ct_state_e'($urandom_range(9, 8)));
      end
      if (pick < 92) return mailbox_op(OpDelete, conn, $urandom_range(1, 0), StateNone);
      op = mailbox_op(OpFlush, conn, 0, StateNone);
      op.from_hi = 1'b0;
      op.ckey = '0;
      op.ckey.tenant = conn.tenant;
      return op;
    end
    pick -= mailbox_weight;
    if (pick < move_weight) begin
      for (int entry = 0; entry < StashEntries; entry++) begin
        if (model_stash[entry].entry.valid) occupied.push_back(entry);
      end
      pick = $urandom_range(99, 0);
      if (occupied.size() != 0 && pick < 75) begin
        index = occupied[$urandom_range(occupied.size() - 1, 0)];
        return move_op(index, model_stash[index].entry.ckey, $urandom_range(1, 0),
                       $urandom_range(3, 0));
      end
      // A stale move: the key is no longer at the entry
      return move_op($urandom_range(StashEntries - 1, 0), ckey_of(conn), $urandom_range(1, 0),
                     $urandom_range(3, 0));
    end
    if (chance(70) != 0) return scan_op($urandom_range(key_rows - 1, 0));
    return scan_op($urandom_range(TableRows - 1, 0));
  endfunction

  // A timeout or limit change under traffic, judged with the value of the op's CT0 cycle
  task automatic change_register();
    if (chance(50) != 0) begin
      regs_timeout[$urandom_range(States - 1, 0)] = TimeoutWidth'($urandom_range(timeout_max, 0));
    end else begin
      regs_limit[random_tenant()] = LimitWidth'($urandom_range(16, 0));
    end
    register_changes++;
  endtask

  task automatic drive_op();
    pac_ct_op_t op;
    bit is_key, take;
    is_key = 1'b0;
    take = 1'b0;
    if (requests.size() != 0) begin
      if (requests[0].gap != 0) begin
        requests[0].gap = requests[0].gap - 1;
      end else if (requests[0].op.kind != OpKey || result_room()) begin
        advance_tick(requests[0].advance);
        epochs ^= requests[0].toggle;
        op = requests[0].op;
        void'(requests.pop_front());
        take = 1'b1;
      end
    end else if (random_mode && chance(op_percent) != 0) begin
      op = random_op();
      if (op.kind != OpKey || result_room()) begin
        // Random advances stay within a budget, so that no age of a random phase wraps
        if (chance(advance_percent) != 0 && tick_spent + advance_max <= TickBudget)
          advance_tick($urandom_range(advance_max, 1));
        if ($urandom_range(999, 0) < toggle_permille) epochs[random_tenant()] ^= 1'b1;
        if ($urandom_range(999, 0) < register_permille) change_register();
        take = 1'b1;
      end
    end
    if (take) begin
      present(op);
      is_key = op.kind == OpKey;
    end else begin
      present_idle();
    end
    if (table_track_op_valid_ct0 && key_history[0]) back_to_back++;
    key_history = {key_history[0], is_key};
  endtask

  task automatic apply_commit();
    for (int way = 0; way < Ways; way++) begin
      if (track_table_write_cc0[way].valid) begin
        if (int'(track_table_write_cc0[way].row) >= TableRows) begin
          report_error($sformatf("write of row %0d outside the table", track_table_write_cc0[way].row));
        end else begin
          table_rows[way][track_table_write_cc0[way].row] = track_table_write_cc0[way].image;
        end
      end
    end
  endtask

  // Every row the table holds must equal the model once its ops have committed
  task automatic check_table();
    for (int way = 0; way < Ways; way++) begin
      for (int row = 0; row < TableRows; row++) begin
        if (!rows_equal(table_rows[way][row], model_rows[way][row])) begin
          report_error($sformatf("way %0d row %0d\n  table %s\n  model %s", way, row,
                                 row_text(table_rows[way][row]), row_text(model_rows[way][row])));
        end
      end
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (result_tvalid) report_error("result_tvalid high in reset");
      result_tready = 1'b0;
      present_idle();
    end else begin
      check_state();
      drive_result_port();
      check_commit();
      if (table_check_due) check_table();
      table_check_due = 1'b0;
      if (clear_due) queue_deletes();
      clear_due = 1'b0;
      drive_op();
      take_snapshot();
      apply_commit();
    end
  end

  // The port stays quiet at every edge in reset, the first one included
  always @(posedge clk) begin
    if (!rst_n && result_tvalid) report_error("result_tvalid high at a clock edge in reset");
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "TEST FAILED tb_ct_track: watchdog after %0d cycles", cycle);
  end

  // SEQUENCE HELPERS
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send(pac_ct_op_t op, int unsigned gap = 0, int unsigned advance = 0,
                      logic [Tenants-1:0] toggle = '0);
    request_t request;
    request.op = op;
    request.gap = gap;
    request.advance = advance;
    request.toggle = toggle;
    requests.push_back(request);
  endtask

  // Waits until every op has committed and every result has left
  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((requests.size() != 0 || expected.size() != 0 || expected_results.size() != 0) &&
           waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (requests.size() != 0 || expected.size() != 0 || expected_results.size() != 0) begin
      report_error($sformatf("drain: %0d requests, %0d commits and %0d results left",
                             requests.size(), expected.size(), expected_results.size()));
    end
    wait_cycles(StashLag + 2);
    table_check_due = 1'b1;
    wait_cycles(1);
  endtask

  task automatic set_timeouts(int unsigned value);
    for (int state = 0; state < States; state++) regs_timeout[state] = TimeoutWidth'(value);
  endtask

  task automatic set_limits(logic [LimitWidth-1:0] value);
    for (int tenant = 0; tenant < Tenants; tenant++) regs_limit[tenant] = value;
  endtask

  // DELETE ops for every connection of the model
  task automatic queue_deletes();
    pac_ct_op_t op;
    for (int way = 0; way < Ways; way++) begin
      for (int row = 0; row < TableRows; row++) begin
        for (int slot = 0; slot < SlotsPerRow; slot++) begin
          if (model_rows[way][row][slot].valid) begin
            op = '0;
            op.kind = OpDelete;
            op.ckey = model_rows[way][row][slot].ckey;
            send(op);
          end
        end
      end
    end
    for (int index = 0; index < StashEntries; index++) begin
      if (model_stash[index].entry.valid) begin
        op = '0;
        op.kind = OpDelete;
        op.ckey = model_stash[index].entry.ckey;
        send(op);
      end
    end
  endtask

  // Removes every connection by DELETE
  task automatic clear_all();
    drain();
    clear_due = 1'b1;
    wait_cycles(1);
    drain();
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (model_count[tenant] != 0) report_error($sformatf("tenant %0d not cleared", tenant));
    end
    tick_spent = 0;
  endtask

  task automatic expect_status(string label, int unsigned prior[6], pac_ct_status_e status,
                               int unsigned more);
    if (key_status_seen[status] - prior[status] != more) begin
      report_error($sformatf("%s: %0d keys with status %0d, expected %0d", label,
                             key_status_seen[status] - prior[status], status, more));
    end
  endtask

  // DIRECTED PHASES
  task automatic directed_tcp();
    conn_t conn;
    pac_ct_class_e tcp_class;
    set_timeouts(1000);
    set_limits(NoLimit);
    for (int state = 0; state < 8; state++) begin
      for (int class_code = 0; class_code < 6; class_code++) begin
        for (int reply = 0; reply < 2; reply++) begin
          tcp_class = pac_ct_class_e'(class_code);
          conn = new_conn(tenant_set[(state + class_code) % 4], ProtocolTcp, -1, -1);
          send(mailbox_op(OpInsert, conn, 0, pac_ct_state_e'(state)));
          send(key_op(conn, reply, flags_of(tcp_class), $urandom_range(1, 0)), 0,
               $urandom_range(1, 0));
          send(mailbox_op(OpLookup, conn, reply, StateNone));
          send(mailbox_op(OpDelete, conn, $urandom_range(1, 0), StateNone));
        end
      end
    end
    drain();

    // Opening packets, other protocols and keys without a connection
    for (int round = 0; round < 8; round++) begin
      conn = new_conn(tenant_set[round % 4], ProtocolTcp, -1, -1);
      send(key_op(conn, round % 2, flags_of(ClassAck), 1'b0));
      send(key_op(conn, round % 2, flags_of(ClassSynAck), 1'b1));
      send(key_op(conn, round % 2, flags_of(ClassFin), 1'b1));
      send(key_op(conn, round % 2, flags_of(ClassSyn), 1'b0));
      send(key_op(conn, round % 2, flags_of(ClassSyn), 1'b1));
      send(key_op(conn, 1 - round % 2, flags_of(ClassSynAck), 1'b1));
      send(key_op(conn, round % 2, flags_of(ClassAck), 1'b1));
      send(mailbox_op(OpDelete, conn, 0, StateNone));
      conn = new_conn(tenant_set[round % 4], (round < 4) ? ProtocolUdp : ProtocolIcmp, -1, -1);
      send(key_op(conn, 0, 8'($urandom()), 1'b0));
      send(key_op(conn, round % 2, 8'($urandom()), 1'b1));
      send(key_op(conn, round % 2, 8'($urandom()), 1'b1), 0, 1);
      send(key_op(conn, 1 - round % 2, 8'($urandom()), 1'b0));
      send(key_op(conn, round % 2, 8'($urandom()), 1'b1));
      send(key_op(conn, 1 - round % 2, 8'($urandom()), 1'b0), 0, 1);
      send(mailbox_op(OpInsert, conn, round % 2, StateUnreplied));
      send(mailbox_op(OpInsert, conn, round % 2, StateUnreplied));
      send(mailbox_op(OpLookup, conn, 1 - round % 2, StateNone));
      send(mailbox_op(OpDelete, conn, 0, StateNone));
      send(mailbox_op(OpDelete, conn, 0, StateNone));
      send(mailbox_op(OpLookup, conn, 0, StateNone));
    end
    drain();
  endtask

  // One connection's life with 0, 1 or 2 idle cycles between its packets
  task automatic directed_back_to_back();
    conn_t conn;
    for (int gap = 0; gap < 3; gap++) begin
      for (int round = 0; round < 4; round++) begin
        conn = new_conn(tenant_set[round], ProtocolTcp, -1, -1);
        send(key_op(conn, 0, flags_of(ClassSyn), 1'b1), gap);
        send(key_op(conn, 0, flags_of(ClassSyn), 1'b1), gap, round % 2);
        send(key_op(conn, 1, flags_of(ClassSynAck), 1'b0), gap);
        send(key_op(conn, 0, flags_of(ClassAck), 1'b0), gap, 1);
        send(key_op(conn, 1, flags_of(ClassAck), 1'b0), gap);
        send(key_op(conn, 0, flags_of(ClassAck), 1'b0), gap);
        send(key_op(conn, round % 2, flags_of(ClassFin), 1'b0), gap, round % 2);
        send(key_op(conn, 1 - round % 2, flags_of(ClassFin), 1'b0), gap);
        send(key_op(conn, round % 2, flags_of(ClassAck), 1'b0), gap);
        send(key_op(conn, 0, flags_of(ClassSyn), 1'b1), gap, 1);
        send(key_op(conn, 1, flags_of(ClassSynAck), 1'b1), gap);
        send(key_op(conn, 1, flags_of(ClassRst), 1'b1), gap);
        send(key_op(conn, 1, flags_of(ClassSyn), 1'b1), gap);
        send(key_op(conn, 0, flags_of(ClassSyn), 1'b1), gap);
        send(mailbox_op(OpDelete, conn, 1, StateNone), gap);
        send(key_op(conn, 1, flags_of(ClassAck), 1'b1), gap);
        send(key_op(conn, 1, flags_of(ClassSyn), 1'b1), gap);
        send(mailbox_op(OpInsert, conn, 1, StateEstablished), gap);
        send(key_op(conn, 1, flags_of(ClassFin), 1'b0), gap);
        send(mailbox_op(OpLookup, conn, 0, StateNone), gap);
        send(mailbox_op(OpDelete, conn, 0, StateNone), gap);
      end
    end
    drain();
  endtask

  // Two SYNs one cycle apart, also with the tenant one below its limit
  task automatic directed_two_syns();
    conn_t conn, other;
    logic [TenantWidth-1:0] tenant;
    int unsigned prior[6];
    for (int round = 0; round < 4; round++) begin
      tenant = tenant_set[round];
      prior = key_status_seen;
      conn = new_conn(tenant, ProtocolTcp, -1, -1);
      send(key_op(conn, round % 2, flags_of(ClassSyn), 1'b1));
      send(key_op(conn, round % 2, flags_of(ClassSyn), 1'b1));
      drain();
      expect_status("two SYNs", prior, StatusNew, 1);
      expect_status("two SYNs", prior, StatusHit, 1);

      regs_limit[tenant] = LimitWidth'(model_count[tenant] + 1);
      wait_cycles(3);
      prior = key_status_seen;
      conn = new_conn(tenant, ProtocolTcp, -1, -1);
      other = new_conn(tenant, (round < 2) ? ProtocolTcp : ProtocolUdp, -1, -1);
      send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(other, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(conn, 1, flags_of(ClassSynAck), 1'b1));
      drain();
      expect_status("SYNs at the limit", prior, StatusNew, 1);
      expect_status("SYNs at the limit", prior, StatusHit, 2);
      expect_status("SYNs at the limit", prior, StatusLimit, 1);

      // Two new connections one cycle apart, one below the limit
      regs_limit[tenant] = LimitWidth'(model_count[tenant] + 1);
      wait_cycles(3);
      prior = key_status_seen;
      conn = new_conn(tenant, ProtocolTcp, -1, -1);
      other = new_conn(tenant, ProtocolUdp, -1, -1);
      send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(other, 0, flags_of(ClassNone), 1'b1));
      send(mailbox_op(OpInsert, other, 0, StateUnreplied));
      drain();
      expect_status("two creates at the limit", prior, StatusNew, 1);
      expect_status("two creates at the limit", prior, StatusLimit, 1);
      regs_limit[tenant] = NoLimit;
      wait_cycles(3);
    end
    clear_all();
  endtask

  // Fills both rows of a row pair with connections of the given tenant
  task automatic fill_rows(logic [TenantWidth-1:0] tenant, int row0, int row1,
                           logic [ProtocolWidth-1:0] protocol, output conn_t filled[8]);
    for (int count = 0; count < 8; count++) begin
      filled[count] = new_conn(tenant, protocol, row0, row1);
      send(key_op(filled[count], 0, flags_of(ClassSyn), 1'b1));
    end
    drain();
  endtask

  // Creates with full rows one cycle apart, a swap and a packet of the victim
  task automatic directed_full_rows();
    conn_t filled[8];
    conn_t first, second, third, victim_conn;
    int row0, row1, index, way, slot;
    logic [TenantWidth-1:0] tenant, other;
    int unsigned prior[6];
    pac_ct_entry_t victim;
    for (int round = 0; round < 4; round++) begin
      tenant = tenant_set[round];
      other = tenant_set[(round + 1) % 4];
      row0 = $urandom_range(key_rows - 1, 0);
      row1 = $urandom_range(key_rows - 1, 0);
      fill_rows(other, row0, row1, (round % 2) ? ProtocolUdp : ProtocolTcp, filled);

      prior = key_status_seen;
      first = new_conn(tenant, ProtocolTcp, row0, row1);
      second = new_conn(tenant, ProtocolUdp, row0, row1);
      third = new_conn(tenant, ProtocolTcp, row0, row1);
      send(key_op(first, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(second, 1, flags_of(ClassAck), 1'b1));
      send(key_op(third, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(first, 1, flags_of(ClassSynAck), 1'b1));
      send(key_op(second, 0, flags_of(ClassAck), 1'b1));
      drain();
      expect_status("creates with full rows", prior, StatusNew, 2);
      expect_status("creates with full rows", prior, StatusFull, 1);
      if (model_charge[tenant] != 2) report_error("two stash entries not charged");

      // Swap with a live victim, its packet and E's packet in the cycles after
      index = stash_index_of(ckey_of(first));
      way = round % 2;
      slot = $urandom_range(3, 0);
      victim = model_rows[way][way ? row1 : row0][slot];
      victim_conn.tenant = victim.ckey.tenant;
      victim_conn.protocol = victim.ckey.protocol;
      victim_conn.src_addr = victim.ckey.lo_addr;
      victim_conn.src_port = victim.ckey.lo_port;
      victim_conn.dst_addr = victim.ckey.hi_addr;
      victim_conn.dst_port = victim.ckey.hi_port;
      send(move_op(index, ckey_of(first), way, slot));
      send(key_op(victim_conn, 0, flags_of(ClassAck), 1'b1));
      send(key_op(first, 0, flags_of(ClassAck), 1'b0));
      send(key_op(victim_conn, 1, flags_of(ClassRst), 1'b0));
      send(move_op(index, ckey_of(first), way, slot));
      send(move_op(index, victim.ckey, 1 - way, slot));
      send(key_op(victim_conn, 1, flags_of(ClassSyn), 1'b1));
      drain();

      // Free a slot of way 1 and place the second entry there
      send(mailbox_op(OpDelete, filled[4 + round], 0, StateNone));
      index = stash_index_of(ckey_of(second));
      send(move_op(index, ckey_of(second), 0, 0));
      send(key_op(second, 0, flags_of(ClassAck), 1'b0));
      send(move_op(index, ckey_of(second), 0, 0));
      drain();
      clear_all();
    end
  endtask

  // Stale moves, a dead stash entry and a dead victim
  task automatic directed_move_dead();
    conn_t filled[8];
    conn_t entry_conn, udp;
    int row0, row1, index;
    logic [TenantWidth-1:0] tenant, filler;
    for (int round = 0; round < 4; round++) begin
      tenant = tenant_set[round];
      filler = tenant_set[(round + 2) % 4];
      set_timeouts(1000);
      regs_timeout[StateUnreplied] = TimeoutWidth'(5);
      wait_cycles(3);
      row0 = $urandom_range(key_rows - 1, 0);
      row1 = $urandom_range(key_rows - 1, 0);

      // Stale: an empty entry and an entry holding another key, then an aged entry
      fill_rows(filler, row0, row1, ProtocolTcp, filled);
      entry_conn = new_conn(tenant, ProtocolUdp, row0, row1);
      send(key_op(entry_conn, 0, 8'h00, 1'b1));
      drain();
      index = stash_index_of(ckey_of(entry_conn));
      send(move_op((index + 1) % StashEntries, ckey_of(entry_conn), 0, 1));
      send(move_op(index, ckey_of(filled[0]), 1, 2));
      send(move_op(index, ckey_of(entry_conn), 1, 3), 0, 6);
      send(key_op(entry_conn, 0, 8'h00, 1'b1));
      send(key_op(entry_conn, 1, 8'h00, 1'b0));
      drain();
      clear_all();

      // Dead victim: an aged UDP connection in a full row
      fill_rows(filler, row0, row1, ProtocolTcp, filled);
      udp = new_conn(filler, ProtocolUdp, row0, row1);
      send(mailbox_op(OpDelete, filled[round], 0, StateNone));
      send(mailbox_op(OpInsert, udp, 1, StateUnreplied));
      entry_conn = new_conn(tenant, ProtocolTcp, row0, row1);
      send(key_op(entry_conn, 1, flags_of(ClassSyn), 1'b1));
      drain();
      index = stash_index_of(ckey_of(entry_conn));
      send(move_op(index, ckey_of(entry_conn), 0, round), 0, 6);
      send(key_op(entry_conn, 0, flags_of(ClassSynAck), 1'b1));
      send(key_op(udp, 0, 8'h00, 1'b0));
      drain();
      clear_all();

      // Dead by flush, the epoch toggled as the move issues
      fill_rows(filler, row0, row1, ProtocolTcp, filled);
      entry_conn = new_conn(tenant, ProtocolTcp, row0, row1);
      send(key_op(entry_conn, 0, flags_of(ClassSyn), 1'b1));
      drain();
      index = stash_index_of(ckey_of(entry_conn));
      send(move_op(index, ckey_of(entry_conn), 1, 0), 0, 0, Tenants'(1) << tenant);
      send(key_op(entry_conn, 0, flags_of(ClassSyn), 1'b1));
      send(move_op(index, ckey_of(entry_conn), 1, 1), 0, 0, Tenants'(1) << filler);
      send(key_op(entry_conn, 0, flags_of(ClassAck), 1'b1));
      drain();
      clear_all();
    end
    set_timeouts(1000);
  endtask

  // A scan that removes entries of several tenants from both ways and the stash
  task automatic directed_scan();
    conn_t conn;
    int row;
    int unsigned removed;
    for (int round = 0; round < 4; round++) begin
      set_timeouts(1000);
      regs_timeout[StateUnreplied] = TimeoutWidth'(3);
      regs_timeout[StateSynSent] = TimeoutWidth'(3);
      wait_cycles(3);
      row = (round < 2) ? round : $urandom_range(key_rows - 1, 0);
      for (int count = 0; count < 11; count++) begin
        conn = new_conn(tenant_set[count % 4], (count % 3 == 0) ? ProtocolUdp : ProtocolTcp, row,
                       row);
        send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
        if (count % 4 == 1) send(key_op(conn, 1, flags_of(ClassSynAck), 1'b0));
      end
      drain();
      removed = scan_removals;
      send(scan_op(row), 0, 4, Tenants'(1) << tenant_set[round]);
      send(scan_op(row));
      send(scan_op(row + key_rows));
      drain();
      if (scan_removals - removed < 3) begin
        report_error($sformatf("scan of row %0d removed %0d", row, scan_removals - removed));
      end
      for (int other = 0; other < StashEntries; other++) send(scan_op(other));
      drain();
      clear_all();
    end
    set_timeouts(1000);
  endtask

  // A create over a dead entry, then a timeout raise
  task automatic directed_replace();
    conn_t conn, filled[8];
    int unsigned hits;
    int unsigned count_before;
    for (int round = 0; round < 4; round++) begin
      set_timeouts(1000);
      regs_timeout[StateUnreplied] = TimeoutWidth'(2);
      regs_timeout[StateSynSent] = TimeoutWidth'(2);
      wait_cycles(3);
      conn = new_conn(tenant_set[round], (round % 2) ? ProtocolUdp : ProtocolTcp, -1, -1);
      send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(conn, 0, flags_of(ClassSyn), 1'b0), 0, 3);
      send(key_op(conn, 1, flags_of(ClassSyn), 1'b1));
      send(key_op(conn, 0, flags_of(ClassAck), 1'b1));
      send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(conn, 1, flags_of(ClassSynAck), 1'b1));
      drain();
      count_before = model_count[conn.tenant];
      regs_timeout[StateUnreplied] = TimeoutWidth'(30000);
      regs_timeout[StateSynSent] = TimeoutWidth'(30000);
      regs_timeout[StateSynRecv] = TimeoutWidth'(30000);
      wait_cycles(3);
      hits = mailbox_seen[0][StatusHit];
      send(mailbox_op(OpLookup, conn, 0, StateNone));
      send(key_op(conn, 0, flags_of(ClassAck), 1'b1));
      send(mailbox_op(OpLookup, conn, 1, StateNone));
      drain();
      if (mailbox_seen[0][StatusHit] - hits != 2) report_error("lookups after the raise missed");
      if (model_count[conn.tenant] != count_before) report_error("count moved after the raise");
      clear_all();

      // The same in the stash, where the entry keeps its charge
      set_timeouts(2);
      wait_cycles(3);
      fill_rows(tenant_set[(round + 1) % 4], round, round + 1, ProtocolTcp, filled);
      conn = new_conn(tenant_set[round], ProtocolUdp, round, round + 1);
      send(key_op(conn, 0, 8'h00, 1'b1));
      send(key_op(conn, 1, 8'h00, 1'b1), 0, 3);
      send(key_op(conn, 0, 8'h00, 1'b1), 0, 3, Tenants'(1) << tenant_set[(round + 1) % 4]);
      send(mailbox_op(OpInsert, conn, 1, StateReplied), 0, 3);
      send(mailbox_op(OpLookup, conn, 0, StateNone));
      drain();
      set_timeouts(30000);
      wait_cycles(3);
      hits = mailbox_seen[0][StatusHit];
      send(mailbox_op(OpLookup, conn, 0, StateNone));
      send(key_op(conn, 0, 8'h00, 1'b1));
      drain();
      if (mailbox_seen[0][StatusHit] - hits != 1) report_error("stash lookup after the raise missed");
      clear_all();
    end
    set_timeouts(1000);
  endtask

  // Ages at and beyond each timeout, also above 32767 ticks
  task automatic directed_expiry();
    conn_t conn;
    int unsigned hits, misses;
    pac_ct_state_e state;
    for (int round = 0; round < 2 * States; round++) begin
      state = pac_ct_state_e'(round % States);
      set_timeouts(1000);
      regs_timeout[state] = (round < States) ? TimeoutWidth'($urandom_range(6, 0)) :
          TimeoutWidth'(32767 - $urandom_range(3, 0));
      wait_cycles(3);
      conn = new_conn(tenant_set[round % 4], (state >= StateUnreplied) ? ProtocolUdp : ProtocolTcp,
                     -1, -1);
      hits = mailbox_seen[0][StatusHit];
      misses = mailbox_seen[0][StatusMiss];
      send(mailbox_op(OpInsert, conn, round % 2, state));
      send(mailbox_op(OpLookup, conn, 0, StateNone), 0, regs_timeout[state]);
      send(mailbox_op(OpLookup, conn, 1, StateNone), 0, 1);
      send(mailbox_op(OpInsert, conn, 0, state));
      send(mailbox_op(OpLookup, conn, 1, StateNone), 0, regs_timeout[state] + 1);
      send(mailbox_op(OpInsert, conn, 0, state));
      send(mailbox_op(OpLookup, conn, 1, StateNone), 0, 40000);
      send(mailbox_op(OpLookup, conn, 1, StateNone), 0, 9000);
      send(scan_op(int'(row_of(ckey_of(conn), 0, key_rows))));
      send(scan_op(int'(row_of(ckey_of(conn), 1, key_rows))));
      send(mailbox_op(OpDelete, conn, 1, StateNone));
      drain();
      if (mailbox_seen[0][StatusHit] - hits != 1 || mailbox_seen[0][StatusMiss] - misses != 4) begin
        report_error($sformatf("state %0d timeout %0d: %0d lookups hit, %0d missed", state,
                               regs_timeout[state], mailbox_seen[0][StatusHit] - hits,
                               mailbox_seen[0][StatusMiss] - misses));
      end
      clear_all();
    end
    set_timeouts(1000);
  endtask

  // A key or INSERT one ahead of a MOVE of its entry, and a key of the victim one ahead of a swap
  task automatic directed_move_hazards();
    conn_t filled[8];
    conn_t entry_conn;
    int row0, row1, index;
    for (int round = 0; round < 6; round++) begin
      set_timeouts(1000);
      wait_cycles(3);
      row0 = $urandom_range(key_rows - 1, 0);
      row1 = $urandom_range(key_rows - 1, 0);
      fill_rows(tenant_set[round % 4], row0, row1, ProtocolTcp, filled);
      entry_conn = new_conn(tenant_set[(round + 1) % 4], ProtocolTcp, row0, row1);
      send(key_op(entry_conn, 0, flags_of(ClassSyn), 1'b1));
      drain();
      index = stash_index_of(ckey_of(entry_conn));
      send(key_op(entry_conn, 1, flags_of(ClassSynAck), 1'b0), 0, 1);
      send(move_op(index, ckey_of(entry_conn), round % 2, round % 4), round % 3);
      send(key_op(entry_conn, 0, flags_of(ClassAck), 1'b0));
      drain();
      // The victim now in the stash, refreshed one ahead of its own move
      index = stash_index_of(model_stash[index].entry.ckey);
      if (index >= 0) begin
        send(mailbox_op(OpInsert, filled[(round % 2) * 4 + round % 4], 1, StateEstablished), 0, 1);
        send(move_op(index, model_stash[index].entry.ckey, 1 - round % 2, (round + 1) % 4),
             round % 3);
        send(mailbox_op(OpLookup, filled[(round % 2) * 4 + round % 4], 0, StateNone));
      end
      // A key of a row entry one ahead of the swap that evicts it
      send(key_op(filled[(round + 1) % 4], 1, flags_of(ClassSynAck), 1'b0), 0, 1);
      send(move_op(index < 0 ? 0 : index, (index < 0) ? ckey_of(entry_conn) :
                   model_stash[index].entry.ckey, 0, (round + 1) % 4), round % 3);
      send(key_op(filled[(round + 1) % 4], 0, flags_of(ClassAck), 1'b0));
      drain();
      clear_all();
    end
  endtask

  // Scans beside keys that refresh, replace or recreate the same connection
  task automatic directed_scan_hazards();
    conn_t conn;
    int row;
    for (int gap = 0; gap < 3; gap++) begin
      for (int round = 0; round < 4; round++) begin
        set_timeouts(1000);
        regs_timeout[StateSynSent] = TimeoutWidth'(4);
        regs_timeout[StateUnreplied] = TimeoutWidth'(4);
        wait_cycles(3);
        conn = new_conn(tenant_set[round], (round % 2) ? ProtocolUdp : ProtocolTcp, -1, -1);
        row = int'(row_of(ckey_of(conn), 0, key_rows));
        send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
        send(key_op(conn, 0, flags_of(ClassSyn), 1'b1), gap, 4);
        send(scan_op(row), gap, 1);
        send(scan_op(row), gap, 4);
        send(key_op(conn, 0, flags_of(ClassSyn), 1'b1), gap);
        send(key_op(conn, 1, flags_of(ClassSyn), 1'b1), gap, 5);
        send(scan_op(row), gap);
        send(scan_op(int'(row_of(ckey_of(conn), 1, key_rows))), gap, 5);
        send(key_op(conn, 1, flags_of(ClassSyn), 1'b1), gap);
        send(mailbox_op(OpDelete, conn, 0, StateNone), gap);
        drain();
      end
    end
    set_timeouts(1000);
    clear_all();
  endtask

  // The stash cap and a freed stash entry with 0 to 3 idle cycles between the ops
  task automatic directed_stash_gaps();
    conn_t filled[8];
    conn_t first, second, third;
    int row0, row1;
    logic [TenantWidth-1:0] tenant;
    int unsigned full_before;
    for (int gap = 0; gap < 4; gap++) begin
      tenant = tenant_set[gap];
      row0 = $urandom_range(key_rows - 1, 0);
      row1 = $urandom_range(key_rows - 1, 0);
      fill_rows(tenant_set[(gap + 1) % 4], row0, row1, ProtocolUdp, filled);
      first = new_conn(tenant, ProtocolTcp, row0, row1);
      second = new_conn(tenant, ProtocolUdp, row0, row1);
      third = new_conn(tenant, ProtocolTcp, row0, row1);
      full_before = key_status_seen[StatusFull];
      send(key_op(first, 0, flags_of(ClassSyn), 1'b1));
      drain();
      send(key_op(second, 0, 8'h00, 1'b1));
      send(key_op(third, 0, flags_of(ClassSyn), 1'b1), gap);
      send(mailbox_op(OpDelete, first, 0, StateNone), gap);
      send(key_op(third, 0, flags_of(ClassSyn), 1'b1), gap);
      send(key_op(first, 0, flags_of(ClassSyn), 1'b1), gap);
      send(mailbox_op(OpDelete, second, 0, StateNone), gap);
      send(mailbox_op(OpInsert, first, 0, StateEstablished), gap);
      send(mailbox_op(OpInsert, second, 0, StateReplied), gap);
      drain();
      if (key_status_seen[StatusFull] - full_before != 2) begin
        report_error($sformatf("gap %0d: %0d creates FULL at the cap, expected 2", gap,
                               key_status_seen[StatusFull] - full_before));
      end
      clear_all();
    end
  endtask

  // DELETE of live, dead and absent connections
  task automatic directed_delete();
    conn_t conn;
    for (int round = 0; round < 8; round++) begin
      regs_timeout[StateSynSent] = TimeoutWidth'(2);
      wait_cycles(3);
      conn = new_conn(tenant_set[round % 4], ProtocolTcp, -1, -1);
      send(key_op(conn, round % 2, flags_of(ClassSyn), 1'b1));
      send(mailbox_op(OpDelete, conn, 1 - round % 2, StateNone));
      send(mailbox_op(OpDelete, conn, 0, StateNone));
      send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
      send(key_op(conn, 0, flags_of(ClassAck), 1'b0), 0, 3);
      send(mailbox_op(OpDelete, conn, 0, StateNone));
      send(key_op(conn, 0, flags_of(ClassSyn), 1'b1));
      send(mailbox_op(OpFlush, conn, 0, StateNone));
      send(mailbox_op(OpLookup, conn, 0, StateNone));
      send(mailbox_op(OpDelete, conn, 0, StateNone));
      send(mailbox_op(OpFlush, conn, 0, StateNone));
      drain();
    end
    set_timeouts(1000);
    clear_all();
  endtask

  // RESET
  // The table clears its rows after reset, and every op in flight is lost.
  task automatic clear_model();
    for (int way = 0; way < Ways; way++) begin
      for (int row = 0; row < TableRows; row++) begin
        // Empty slots hold junk, which only the valid bit may hide
        table_rows[way][row] = junk_row();
        for (int slot = 0; slot < SlotsPerRow; slot++) table_rows[way][row][slot].valid = 1'b0;
        model_rows[way][row] = table_rows[way][row];
      end
    end
    for (int index = 0; index < StashEntries; index++) model_stash[index] = '0;
    for (int slot = 0; slot < History; slot++) begin
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        snap_count[slot][tenant]  = '0;
        snap_charge[slot][tenant] = '0;
      end
      for (int index = 0; index < StashEntries; index++) snap_stash[slot][index] = '0;
      snap_used[slot] = 0;
    end
    expected.delete();
    expected_results.delete();
    requests.delete();
    key_history = '0;
    occupancy = 0;
    stall_left = 0;
    tick_spent = 0;
  endtask

  task automatic reset_in_traffic();
    bit was_random;
    was_random = random_mode;
    random_mode = 1'b0;
    @(negedge clk);
    #0.2;
    rst_n = 1'b0;
    resets++;
    clear_model();
    wait_cycles($urandom_range(4, 1));
    #0.2;
    rst_n = 1'b1;
    wait_cycles(2);
    random_mode = was_random;
  endtask

  // RANDOM PHASES
  task automatic new_pool();
    int start;
    for (int index = 0; index < 6; index++) addresses[index] = random_address();
    addresses[5] = addresses[0];
    start = $urandom_range(Tenants - 1, 0);
    for (int index = 0; index < 4; index++) tenant_set[index] = TenantWidth'(start + 5 * index);
    for (int index = 0; index < PoolSize; index++) begin
      pool[index] = random_conn(random_tenant(), random_protocol());
    end
  endtask

  task automatic random_phase(int unsigned phase);
    int unsigned started;
    int unsigned reset_at;
    bit reset_due;
    clear_all();
    key_rows = (phase % 3 == 0) ? 2 : (phase % 3 == 1) ? 4 : KeyRowsDefault;
    new_pool();
    // Row span by phase, timeout range by groups of three phases
    for (int state = 0; state < States; state++) begin
      case ((phase / 3) % 3)
        0: timeout_max = 8;
        1: timeout_max = 300;
        default: timeout_max = 3000;
      endcase
      regs_timeout[state] = TimeoutWidth'($urandom_range(timeout_max, timeout_max / 30));
    end
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      regs_limit[tenant] = (phase % 4 == 1) ? LimitWidth'($urandom_range(12, 0)) :
          (chance(20) != 0) ? LimitWidth'($urandom_range(20, 2)) : NoLimit;
    end
    if (phase % 5 == 4) regs_limit[tenant_set[0]] = LimitWidth'(0);
    wait_cycles(3);

    op_percent = (phase % 2 == 0) ? 100 : $urandom_range(95, 50);
    ready_percent = (phase % 3 == 1) ? 30 : $urandom_range(100, 60);
    stall_percent = (phase % 4 == 2) ? 5 : 0;
    key_weight = 50 + $urandom_range(20, 0);
    mailbox_weight = 10 + $urandom_range(10, 0);
    move_weight = 8 + $urandom_range(10, 0);
    scan_weight = 8 + $urandom_range(10, 0);
    create_percent = $urandom_range(95, 50);
    advance_percent = $urandom_range(40, 5);
    advance_max = (phase % 3 == 0) ? 1 : 3;
    toggle_permille = $urandom_range(8, 0);
    register_permille = (phase % 2 == 1) ? 20 : 0;

    started = ops_presented;
    reset_at = $urandom_range(PhaseOps - 100, 100);
    reset_due = phase % 9 == 7;
    random_mode = 1'b1;
    while (ops_presented - started < PhaseOps) begin
      @(negedge clk);
      if (reset_due && ops_presented - started >= reset_at) begin
        reset_in_traffic();
        reset_due = 1'b0;
      end
    end
    random_mode = 1'b0;
    register_permille = 0;
    ready_percent = 100;
    stall_percent = 0;
    drain();
  endtask

  // MAIN
  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset gets a falling edge so that a random start state is cleared at once.
    rst_n = 1'b1;
    result_tready = 1'b0;
    random_mode = 1'b0;
    set_timeouts(1000);
    set_limits(NoLimit);
    present_idle();
    #0.1;
    rst_n = 1'b0;

    clear_model();
    tick = StampWidth'($urandom());
    epochs = Tenants'($urandom());
    ready_percent = 100;
    stall_percent = 0;
    key_rows = KeyRowsDefault;
    new_pool();
    wait_cycles(4);
    #0.2;
    rst_n = 1'b1;
    wait_cycles(4);

    directed_tcp();
    directed_back_to_back();
    directed_two_syns();
    directed_full_rows();
    directed_move_dead();
    directed_scan();
    directed_replace();
    directed_delete();
    directed_expiry();
    directed_move_hazards();
    directed_scan_hazards();
    directed_stash_gaps();
    $display("tb_ct_track: directed phases done at cycle %0d, %0d ops, %0d errors", cycle,
             ops_presented, errors);

    for (int unsigned phase = 0; phase < RandomPhases; phase++) random_phase(phase);
    drain();

    $display("tb_ct_track: seed %0d, %0d ops, %0d commits, %0d results, %0d cycles", seed,
             ops_presented, checked_commits, results_popped, cycle);
    $display("tb_ct_track: ops key %0d lookup %0d insert %0d delete %0d flush %0d move %0d scan %0d",
             kind_seen[OpKey], kind_seen[OpLookup], kind_seen[OpInsert], kind_seen[OpDelete],
             kind_seen[OpFlush], kind_seen[OpMove], kind_seen[OpScan]);
    $display("tb_ct_track: keys hit %0d new %0d miss %0d invalid %0d full %0d limit %0d",
             key_status_seen[0], key_status_seen[1], key_status_seen[2], key_status_seen[3],
             key_status_seen[4], key_status_seen[5]);
    $display("tb_ct_track: insert new %0d hit %0d limit %0d full %0d, delete hit %0d miss %0d, lookup hit %0d miss %0d",
             mailbox_seen[1][StatusNew], mailbox_seen[1][StatusHit], mailbox_seen[1][StatusLimit],
             mailbox_seen[1][StatusFull], mailbox_seen[2][StatusHit], mailbox_seen[2][StatusMiss],
             mailbox_seen[0][StatusHit], mailbox_seen[0][StatusMiss]);
    $display("tb_ct_track: moves stale %0d placed %0d swapped %0d, dead entry %0d, dead victim %0d",
             move_seen[0], move_seen[1], move_seen[2], move_dead_entry, move_dead_victim);
    $display("tb_ct_track: events aged %0d flushed %0d replaced %0d, scan removals %0d, multi-tenant scans %0d",
             cause_seen[0], cause_seen[1], cause_seen[2], scan_removals, scan_multi_tenant);
    $display("tb_ct_track: stash creates %0d, full at cap %0d, stash reuses %0d, unwritten hits %0d",
             stash_creates, stash_full_at_cap, reuse_in_stash, no_write_hits);
    $display("tb_ct_track: row writes %0d, stash writes %0d, back-to-back %0d, full queue cycles %0d, stalled %0d, resets %0d, register changes %0d",
             row_writes, stash_writes, back_to_back, full_queue_cycles, stalled_results, resets,
             register_changes);

    // Coverage floor of the run
    for (int kind = 0; kind < 7; kind++) begin
      if (kind_seen[kind] < 50) report_error($sformatf("op kind %0d seen %0d times", kind, kind_seen[kind]));
    end
    for (int status = 0; status < 6; status++) begin
      if (key_status_seen[status] < 30) begin
        report_error($sformatf("key status %0d seen %0d times", status, key_status_seen[status]));
      end
    end
    if (mailbox_seen[0][StatusHit] < 20 || mailbox_seen[0][StatusMiss] < 20 ||
        mailbox_seen[1][StatusNew] < 20 || mailbox_seen[1][StatusHit] < 20 ||
        mailbox_seen[1][StatusLimit] < 5 || mailbox_seen[1][StatusFull] < 5 ||
        mailbox_seen[2][StatusHit] < 20 || mailbox_seen[2][StatusMiss] < 20 ||
        mailbox_seen[3][StatusHit] < 20)
      report_error("mailbox outcomes below their floor");
    for (int outcome = 0; outcome < 3; outcome++) begin
      if (move_seen[outcome] < 20) report_error($sformatf("move outcome %0d seen %0d times", outcome, move_seen[outcome]));
    end
    if (move_dead_entry < 5 || move_dead_victim < 5) report_error("dead moves below their floor");
    for (int cause = 0; cause < 3; cause++) begin
      if (cause_seen[cause] < 20) report_error($sformatf("event cause %0d seen %0d times", cause, cause_seen[cause]));
    end
    if (scan_removals < 50 || scan_multi_tenant < 5) report_error("scan removals below their floor");
    if (stash_creates < 30 || stash_full_at_cap < 10 || reuse_in_stash < 3)
      report_error("stash creates below their floor");
    if (no_write_hits < 10 || back_to_back < 1000 || full_queue_cycles < 10 || resets < 2)
      report_error("pipeline cases below their floor");

    if (errors == 0) begin
      $display("TEST PASSED tb_ct_track");
    end else begin
      $fatal(1, "TEST FAILED tb_ct_track: %0d errors", errors);
    end
    $finish;
  end

endmodule
