/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
package pac_ct_tb_pkg;

  // VARIANT
`ifdef PAC_V6
  localparam int AddrBits = 128;
  localparam int CanonBits = 300;
  localparam int KeyBits = 328;
  localparam int EventBits = 312;
  localparam int HashWords = 11;
  localparam int AddrWords = 4;
  localparam int VariantNumber = 6;
  localparam int RowsDefault = 4096;
`else
  localparam int AddrBits = 32;
  localparam int CanonBits = 108;
  localparam int KeyBits = 136;
  localparam int EventBits = 120;
  localparam int HashWords = 5;
  localparam int AddrWords = 1;
  localparam int VariantNumber = 4;
  localparam int RowsDefault = 8192;
`endif

  localparam int ResultBits = 32;
  localparam int TenantCount = 16;
  localparam int StateCount = 10;
  localparam int StashEntries = 32;
  localparam int StashCap = 2;
  localparam int SlotsPerRow = 4;
  localparam int ResetSyncEdges = 2;
  localparam int TickSlack = 2;  // cycles either side of a window, for the write-effect cycle

  // KEY FIELDS
  localparam int KeySrcLsb = 4;
  localparam int KeyDstLsb = 4 + AddrBits;
  localparam int KeySrcPortLsb = 4 + 2 * AddrBits;
  localparam int KeyDstPortLsb = KeySrcPortLsb + 16;
  localparam int KeyProtocolLsb = KeyDstPortLsb + 16;
  localparam int KeyFlagsLsb = KeyProtocolLsb + 8;
  localparam int KeyCreateBit = KeyFlagsLsb + 8;
  localparam int KeyTagLsb = KeyCreateBit + 1;
  localparam int KeyUsedBits = KeyTagLsb + 16;

  // EVENT FIELDS
  localparam int EventSrcPortLsb = 2 * AddrBits;
  localparam int EventDstPortLsb = EventSrcPortLsb + 16;
  localparam int EventProtocolLsb = EventDstPortLsb + 16;
  localparam int EventTenantLsb = EventProtocolLsb + 8;
  localparam int EventStateLsb = EventTenantLsb + 4;
  localparam int EventCauseLsb = EventStateLsb + 4;
  localparam int EventUsedBits = EventCauseLsb + 2;

  // STATES
  localparam int StSynSent = 0;
  localparam int StSynRecv = 1;
  localparam int StEstablished = 2;
  localparam int StFinWait = 3;
  localparam int StCloseWait = 4;
  localparam int StLastAck = 5;
  localparam int StTimeWait = 6;
  localparam int StClose = 7;
  localparam int StUnreplied = 8;
  localparam int StReplied = 9;
  localparam int StNone = 15;

  // STATUSES
  localparam int StatusHit = 0;
  localparam int StatusNew = 1;
  localparam int StatusMiss = 2;
  localparam int StatusInvalid = 3;
  localparam int StatusFull = 4;
  localparam int StatusLimit = 5;
  localparam int StatusKinds = 6;

  // EVENT CAUSES
  localparam int CauseAged = 0;
  localparam int CauseFlushed = 1;
  localparam int CauseReplaced = 2;

  // MAILBOX COMMANDS
  localparam int CmdLookup = 0;
  localparam int CmdInsert = 1;
  localparam int CmdDelete = 2;
  localparam int CmdFlush = 3;

  // TCP PACKET CLASSES
  localparam int ClsRst = 0;
  localparam int ClsSynAck = 1;
  localparam int ClsSyn = 2;
  localparam int ClsFin = 3;
  localparam int ClsAck = 4;
  localparam int ClsNone = 5;

  localparam int FlagFin = 'h01;
  localparam int FlagSyn = 'h02;
  localparam int FlagRst = 'h04;
  localparam int FlagAck = 'h10;

  // AXI RESPONSES
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // REGISTERS
  localparam int RegId = 'h000;
  localparam int RegConfig = 'h004;
  localparam int RegCtrl = 'h008;
  localparam int RegStatus = 'h00C;
  localparam int RegTickCycles = 'h010;
  localparam int RegTick = 'h014;
  localparam int RegScanGap = 'h018;
  localparam int RegMaintGap = 'h01C;
  localparam int RegMaxWalk = 'h020;
  localparam int RegFlushPending = 'h024;
  localparam int RegEpochs = 'h028;
  localparam int RegStashUsed = 'h02C;
  localparam int RegEventsSent = 'h030;
  localparam int RegEventsDropped = 'h034;
  localparam int RegMoves = 'h038;
  localparam int RegWalkLimits = 'h03C;
  localparam int RegScanPasses = 'h040;
  localparam int RegTimeout = 'h080;
  localparam int RegStashCharge = 'h0C0;
  localparam int RegHashKey0 = 'h100;
  localparam int RegHashKey1 = 'h140;
  localparam int RegLimit = 'h180;
  localparam int RegCount = 'h1C0;
  localparam int RegMboxTenant = 'h200;
  localparam int RegMboxPorts = 'h204;
  localparam int RegMboxSrcAddr = 'h210;
  localparam int RegMboxDstAddr = 'h220;
  localparam int RegMboxCommand = 'h230;
  localparam int RegMboxStatus = 'h234;
  localparam int RegResults = 'h400;

  localparam logic [31:0] IdValue = 32'h5043_5401;
  localparam int TickCyclesReset = 4_500_000;
  localparam int ScanGapReset = 16;
  localparam int MaintGapReset = 4;
  localparam int MaxWalkReset = 32;

  typedef logic [CanonBits-1:0] canon_t;

  typedef struct {
    int           tenant;
    int           protocol;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    int           src_port;
    int           dst_port;
    int           flags;
    bit           create;
    int           tag;
  } ct_key_t;

  typedef struct {
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    int           src_port;
    int           dst_port;
    int           protocol;
    int           tenant;
    int           state;
    int           cause;
    logic [7:0]   upper;  // bits above the cause, 0 expected
  } ct_event_t;

  typedef struct {
    canon_t       canon;
    int           tenant;
    int           protocol;
    logic [127:0] orig_addr;
    logic [127:0] peer_addr;
    int           orig_port;
    int           peer_port;
    bit           orig_is_lo;
    int           state;
    longint       stamp_lo;
    longint       stamp_hi;
    bit           epoch;
    int           row0;
    int           row1;
  } ct_entry_t;

  // A removed connection whose event is still to come.
  typedef struct {
    ct_entry_t entry;
    bit        optional;  // the event may never come
    bit        may_replace;
    longint    since;
  } ct_ghost_t;

  typedef struct {
    ct_event_t ev;
    longint    cycle;
  } ct_parked_t;

  // One way of answering a key or command.
  typedef struct {
    int status;
    int state;
    int reply;
    int action;
  } ct_outcome_t;

  localparam int ActNone = 0;
  localparam int ActUpdate = 1;  // state and stamp of the live entry
  localparam int ActCreate = 2;  // new entry, a dead one of the key leaves as a ghost
  localparam int ActGone = 3;  // the dead entry of the key was removed before, without effect
  localparam int ActOverwrite = 4;  // INSERT on a live entry
  localparam int ActDelete = 5;

  // CHECK STATE
  string ct_test_name = "";
  int ct_checks = 0;
  int ct_failures = 0;
  int ct_failure_limit = 30;

  function automatic void ct_fail(string message);
    ct_failures++;
    $error("%s", message);
    if (ct_failures > ct_failure_limit) $fatal(1, "TEST FAILED %s: too many failures", ct_test_name);
  endfunction

  function automatic void ct_check(bit condition, string message);
    ct_checks++;
    if (!condition) ct_fail(message);
  endfunction

  function automatic string status_name(int status);
    case (status)
      StatusHit: return "HIT";
      StatusNew: return "NEW";
      StatusMiss: return "MISS";
      StatusInvalid: return "INVALID";
      StatusFull: return "FULL";
      StatusLimit: return "LIMIT";
      default: return $sformatf("status%0d", status);
    endcase
  endfunction

  function automatic string state_name(int state);
    case (state)
      StSynSent: return "SYN_SENT";
      StSynRecv: return "SYN_RECV";
      StEstablished: return "ESTABLISHED";
      StFinWait: return "FIN_WAIT";
      StCloseWait: return "CLOSE_WAIT";
      StLastAck: return "LAST_ACK";
      StTimeWait: return "TIME_WAIT";
      StClose: return "CLOSE";
      StUnreplied: return "UNREPLIED";
      StReplied: return "REPLIED";
      StNone: return "NONE";
      default: return $sformatf("state%0d", state);
    endcase
  endfunction

  function automatic string cause_name(int cause);
    case (cause)
      CauseAged: return "AGED";
      CauseFlushed: return "FLUSHED";
      CauseReplaced: return "REPLACED";
      default: return $sformatf("cause%0d", cause);
    endcase
  endfunction

  function automatic string resp_name(logic [1:0] response);
    return response == RespOkay ? "OKAY" : response == RespSlverr ? "SLVERR" : $sformatf("%b", response);
  endfunction

  function automatic int reset_timeout(int state);
    case (state)
      StSynSent: return 12000;
      StSynRecv: return 6000;
      StEstablished: return 32767;
      StFinWait: return 12000;
      StCloseWait: return 6000;
      StLastAck: return 3000;
      StTimeWait: return 12000;
      StClose: return 1000;
      StUnreplied: return 3000;
      default: return 18000;
    endcase
  endfunction

  // TCP TABLE
  function automatic int tcp_class(int flags);
    if (flags[2]) return ClsRst;
    if (flags[1] && flags[4]) return ClsSynAck;
    if (flags[1]) return ClsSyn;
    if (flags[0]) return ClsFin;
    if (flags[4]) return ClsAck;
    return ClsNone;
  endfunction

  // Next state, or -1 for INVALID.
  function automatic int tcp_next(int state, int cls, bit reply);
    if (cls == ClsRst) return StClose;
    case (state)
      StSynSent: begin
        if (cls == ClsSynAck && reply) return StSynRecv;
        if (cls == ClsSyn && !reply) return StSynSent;
      end
      StSynRecv: begin
        if (cls == ClsSynAck && reply) return StSynRecv;
        if (cls == ClsFin && !reply) return StFinWait;
        if (cls == ClsAck && !reply) return StEstablished;
      end
      StEstablished: begin
        if (cls == ClsFin) return reply ? StCloseWait : StFinWait;
        if (cls == ClsAck) return StEstablished;
      end
      StFinWait: begin
        if (cls == ClsFin) return reply ? StLastAck : StFinWait;
        if (cls == ClsAck) return StFinWait;
      end
      StCloseWait: begin
        if (cls == ClsFin) return reply ? StCloseWait : StLastAck;
        if (cls == ClsAck) return StCloseWait;
      end
      StLastAck: begin
        if (cls == ClsFin) return StLastAck;
        if (cls == ClsAck) return StTimeWait;
      end
      StTimeWait: begin
        if (cls == ClsSyn && !reply) return StSynSent;
        if (cls == ClsFin || cls == ClsAck) return StTimeWait;
      end
      StClose: begin
        if (cls == ClsSyn && !reply) return StSynSent;
      end
      default: ;
    endcase
    return -1;
  endfunction

  function automatic int class_flags(int cls);
    case (cls)
      ClsRst: return FlagRst;
      ClsSynAck: return FlagSyn | FlagAck;
      ClsSyn: return FlagSyn;
      ClsFin: return FlagFin;
      ClsAck: return FlagAck;
      default: return 0;
    endcase
  endfunction

  // PACKING
  function automatic logic [KeyBits-1:0] key_pack(ct_key_t k, logic [31:0] junk);
    logic [KeyBits-1:0] v;
    v = '0;
    v[3:0] = k.tenant[3:0];
    v[KeySrcLsb+:AddrBits] = k.src_addr[AddrBits-1:0];
    v[KeyDstLsb+:AddrBits] = k.dst_addr[AddrBits-1:0];
    v[KeySrcPortLsb+:16] = k.src_port[15:0];
    v[KeyDstPortLsb+:16] = k.dst_port[15:0];
    v[KeyProtocolLsb+:8] = k.protocol[7:0];
    v[KeyFlagsLsb+:8] = k.flags[7:0];
    v[KeyCreateBit] = k.create;
    v[KeyTagLsb+:16] = k.tag[15:0];
    for (int b = KeyUsedBits; b < KeyBits; b++) v[b] = junk[b-KeyUsedBits];
    return v;
  endfunction

  function automatic ct_key_t key_unpack(logic [KeyBits-1:0] v);
    ct_key_t k;
    k.tenant = int'(v[3:0]);
    k.src_addr = '0;
    k.dst_addr = '0;
    k.src_addr[AddrBits-1:0] = v[KeySrcLsb+:AddrBits];
    k.dst_addr[AddrBits-1:0] = v[KeyDstLsb+:AddrBits];
    k.src_port = int'(v[KeySrcPortLsb+:16]);
    k.dst_port = int'(v[KeyDstPortLsb+:16]);
    k.protocol = int'(v[KeyProtocolLsb+:8]);
    k.flags = int'(v[KeyFlagsLsb+:8]);
    k.create = v[KeyCreateBit];
    k.tag = int'(v[KeyTagLsb+:16]);
    return k;
  endfunction

  function automatic ct_event_t event_unpack(logic [EventBits-1:0] v);
    ct_event_t e;
    e.src_addr = '0;
    e.dst_addr = '0;
    e.src_addr[AddrBits-1:0] = v[0+:AddrBits];
    e.dst_addr[AddrBits-1:0] = v[AddrBits+:AddrBits];
    e.src_port = int'(v[EventSrcPortLsb+:16]);
    e.dst_port = int'(v[EventDstPortLsb+:16]);
    e.protocol = int'(v[EventProtocolLsb+:8]);
    e.tenant = int'(v[EventTenantLsb+:4]);
    e.state = int'(v[EventStateLsb+:4]);
    e.cause = int'(v[EventCauseLsb+:2]);
    e.upper = '0;
    for (int b = EventUsedBits; b < EventBits; b++) e.upper[b-EventUsedBits] = v[b];
    return e;
  endfunction

  function automatic logic [31:0] result_word(int status, int state, int reply, int tenant, int tag);
    return {4'b0, tag[15:0], tenant[3:0], status[2:0], reply[0], state[3:0]};
  endfunction

  function automatic string key_text(ct_key_t k);
    return $sformatf("tenant %0d proto %0d %0h:%0d -> %0h:%0d flags 0x%02h create %0d tag %0d", k.tenant,
                     k.protocol, k.src_addr[AddrBits-1:0], k.src_port, k.dst_addr[AddrBits-1:0], k.dst_port,
                     k.flags, k.create, k.tag);
  endfunction

  function automatic string result_text(logic [31:0] r);
    return $sformatf("%s %s reply %0d tenant %0d tag %0d", status_name(int'(r[7:5])), state_name(int'(r[3:0])),
                     r[4], r[11:8], r[27:12]);
  endfunction

  function automatic string event_text(ct_event_t e);
    return $sformatf("%s tenant %0d proto %0d %0h:%0d -> %0h:%0d last %s", cause_name(e.cause), e.tenant,
                     e.protocol, e.src_addr[AddrBits-1:0], e.src_port, e.dst_addr[AddrBits-1:0], e.dst_port,
                     state_name(e.state));
  endfunction

  // CANONICAL KEY
  function automatic canon_t canon_of(int tenant, int protocol, logic [127:0] a_addr, int a_port,
                                      logic [127:0] b_addr, int b_port, output bit a_is_lo);
    logic [143:0] a;
    logic [143:0] b;
    logic [127:0] lo_addr;
    logic [127:0] hi_addr;
    logic [ 15:0] lo_port;
    logic [ 15:0] hi_port;
    a = '0;
    b = '0;
    a[16+:AddrBits] = a_addr[AddrBits-1:0];
    a[15:0] = a_port[15:0];
    b[16+:AddrBits] = b_addr[AddrBits-1:0];
    b[15:0] = b_port[15:0];
    a_is_lo = a <= b;
    lo_addr = a_is_lo ? a_addr : b_addr;
    hi_addr = a_is_lo ? b_addr : a_addr;
    lo_port = a_is_lo ? a_port[15:0] : b_port[15:0];
    hi_port = a_is_lo ? b_port[15:0] : a_port[15:0];
    return {tenant[3:0], protocol[7:0], lo_addr[AddrBits-1:0], lo_port, hi_addr[AddrBits-1:0], hi_port};
  endfunction

  function automatic canon_t key_canon(ct_key_t k, output bit src_is_lo);
    return canon_of(k.tenant, k.protocol, k.src_addr, k.src_port, k.dst_addr, k.dst_port, src_is_lo);
  endfunction

  // HASH
  // Data bit d[i] is data[n-1-i]; key bit k[j] is bit 31 - j % 32 of words[j / 32], 0 past the last word.
  function automatic logic [31:0] toeplitz(logic [31:0] words[11], int word_count, logic [351:0] data, int n);
    logic [31:0] window;
    logic [31:0] h;
    int j;
    h = '0;
    window = words[0];
    for (int i = 0; i < n; i++) begin
      if (data[n-1-i]) h ^= window;
      j = i + 32;
      window = {window[30:0], (j < word_count * 32) ? words[j/32][31-j%32] : 1'b0};
    end
    return h;
  endfunction

  // Second formulation, one output bit at a time, for the model's own check.
  function automatic logic [31:0] toeplitz_serial(logic [31:0] words[11], int word_count, logic [351:0] data,
                                                  int n);
    logic [31:0] h;
    for (int b = 0; b < 32; b++) begin
      bit acc;
      acc = 1'b0;
      for (int i = 0; i < n; i++) begin
        int j;
        j = i + b;
        if (data[n-1-i] && j < word_count * 32) acc ^= words[j/32][31-j%32];
      end
      h[31-b] = acc;
    end
    return h;
  endfunction

  // REFERENCE MODEL
  class ct_model;
    int            rows;
    int            capacity;

    // registers
    bit            enable;
    int            tick_cycles;
    int            tick_cycles_reg;  // as read back, ahead of the mirror
    int            scan_gap;
    int            maint_gap;
    int            max_walk;
    int            timeout       [StateCount];
    int            timeout_prev  [StateCount];
    longint        timeout_change[StateCount];
    int            timeout_min   [StateCount];  // least value since reset
    logic   [31:0] hash_key      [2][11];
    int            limit         [TenantCount];
    int            limit_prev    [TenantCount];
    longint        limit_change  [TenantCount];
    logic   [31:0] mbox_tenant;
    logic   [31:0] mbox_ports;
    logic   [31:0] mbox_src      [4];
    logic   [31:0] mbox_dst      [4];
    logic   [31:0] mbox_command;
    logic   [31:0] mbox_status;
    bit            mbox_pending;
    bit            clear_done;
    bit            epoch         [TenantCount];
    bit            flush_pending [TenantCount];  // set by a FLUSH, cleared by the test once seen clear

    // flush whose place among keys is still open
    bit            flush_open    [TenantCount];
    longint        flush_written [TenantCount];
    longint        flush_done_at [TenantCount];  // -1 until the command is seen complete

    // tick mirror
    bit            enable_effect;
    longint        tick;
    longint        prescaler;
    longint        tick_hist     [65536];
    longint        tick_reached  [65536];  // edge at which tick t % 65536 was reached
    longint        now;
    typedef struct {
      longint at;
      int     kind;  // 0 enable, 1 tick cycles
      int     value;
    } ct_change_t;
    ct_change_t changes[$];

    // table
    ct_entry_t  entries [canon_t];
    canon_t     rows0   [int][$];
    canon_t     rows1   [int][$];
    int         count   [TenantCount];
    ct_ghost_t  ghosts  [$];
    ct_parked_t parked  [$];
    canon_t     pending_insert[$];

    // figures
    longint     status_count[StatusKinds][TenantCount];
    longint     events_seen;
    longint     events_by_cause[3];
    longint     last_arrival_by_cause[3];
    longint     removals_seen;
    longint     deletes_done;
    longint     mismatches;
    longint     removal_latency_max;
    longint     removal_latency_count;
    longint     dead_before_removal_violations;
    longint     ambiguous_keys;
    bit         trace;

    function new(int rows_per_way);
      rows = rows_per_way;
      capacity = 8 * rows_per_way + StashEntries;
      trace = 1'b0;
      reset();
    endfunction

    function void reset();
      enable = 1'b0;
      tick_cycles = TickCyclesReset;
      tick_cycles_reg = TickCyclesReset;
      scan_gap = ScanGapReset;
      maint_gap = MaintGapReset;
      max_walk = MaxWalkReset;
      for (int s = 0; s < StateCount; s++) begin
        timeout[s] = reset_timeout(s);
        timeout_prev[s] = timeout[s];
        timeout_change[s] = -1000;
        timeout_min[s] = timeout[s];
      end
      for (int w = 0; w < 2; w++) for (int i = 0; i < 11; i++) hash_key[w][i] = '0;
      for (int t = 0; t < TenantCount; t++) begin
        limit[t] = capacity;
        limit_prev[t] = capacity;
        limit_change[t] = -1000;
        epoch[t] = 1'b0;
        flush_pending[t] = 1'b0;
        flush_open[t] = 1'b0;
        flush_done_at[t] = -1;
        count[t] = 0;
        for (int s = 0; s < StatusKinds; s++) status_count[s][t] = 0;
      end
      mbox_tenant = '0;
      mbox_ports = '0;
      for (int i = 0; i < 4; i++) begin
        mbox_src[i] = '0;
        mbox_dst[i] = '0;
      end
      mbox_command = '0;
      mbox_status = '0;
      mbox_pending = 1'b0;
      clear_done = 1'b0;
      enable_effect = 1'b0;
      tick = 0;
      prescaler = 0;
      changes.delete();
      entries.delete();
      rows0.delete();
      rows1.delete();
      ghosts.delete();
      parked.delete();
      pending_insert.delete();
      events_seen = 0;
      for (int c = 0; c < 3; c++) begin
        events_by_cause[c] = 0;
        last_arrival_by_cause[c] = -1;
      end
      removals_seen = 0;
      deletes_done = 0;
      removal_latency_max = 0;
      removal_latency_count = 0;
    endfunction

    // TICK MIRROR
    // Called once per rising edge. A setting written with its response at edge H acts from edge H + 1.
    function void clock(longint edge_number);
      bit restart;
      restart = 1'b0;
      now = edge_number;
      while (changes.size() != 0 && changes[0].at < edge_number) begin
        ct_change_t change;
        change = changes.pop_front();
        if (change.kind == 0) enable_effect = change.value != 0;
        else begin
          tick_cycles = change.value;
          prescaler = 0;
          restart = 1'b1;
        end
      end
      if (enable_effect && !restart) begin
        if (prescaler >= tick_cycles - 1) begin
          prescaler = 0;
          tick++;
          tick_reached[tick%65536] = edge_number;
        end else prescaler++;
      end
      tick_hist[edge_number%65536] = tick;
    endfunction

    function longint tick_at(longint edge_number);
      if (edge_number < 0) return 0;
      if (edge_number > now) return tick_hist[now%65536];
      return tick_hist[edge_number%65536];
    endfunction

    // Edge from which a tick is surely reached, for removal latency.
    function longint edge_of_tick(longint t);
      if (t > tick) return -1;
      return tick_reached[t%65536];
    endfunction

    // HASH AND ROWS
    function logic [31:0] way_hash(int way, canon_t c);
      logic [351:0] data;
      data = '0;
      data[CanonBits-1:0] = c;
      return toeplitz(hash_key[way], HashWords, data, CanonBits);
    endfunction

    function int row_of(int way, canon_t c);
      return int'(way_hash(way, c) & (rows - 1));
    endfunction

    // TIMEOUTS SEEN BY AN OPERATION
    function void timeouts_for(int state, longint first_edge, output int low, output int high);
      low = timeout[state];
      high = timeout[state];
      if (state >= StateCount) return;
      if (first_edge <= timeout_change[state] + TickSlack) begin
        if (timeout_prev[state] < low) low = timeout_prev[state];
        if (timeout_prev[state] > high) high = timeout_prev[state];
      end
    endfunction

    // Liveness of an entry for an operation whose tick lies in [tl, th], first seen at first_edge.
    function void liveness(ct_entry_t e, longint tl, longint th, longint first_edge, bit view_epoch,
                           output bit live_possible, output bit dead_possible);
      int low;
      int high;
      longint age_min;
      longint age_max;
      if (e.epoch != view_epoch) begin
        live_possible = 1'b0;
        dead_possible = 1'b1;
        return;
      end
      timeouts_for(e.state, first_edge, low, high);
      age_min = tl - e.stamp_hi;
      age_max = th - e.stamp_lo;
      if (age_min < 0) age_min = 0;
      live_possible = (age_min % 65536) <= high;
      dead_possible = (age_max % 65536) > low || age_max >= 65536;
    endfunction

    // Limits an operation first seen at first_edge may see.
    function void limits_for(int tenant, longint first_edge, output int low, output int high);
      low = limit[tenant];
      high = limit[tenant];
      if (first_edge <= limit_change[tenant] + TickSlack) begin
        if (limit_prev[tenant] < low) low = limit_prev[tenant];
        if (limit_prev[tenant] > high) high = limit_prev[tenant];
      end
    endfunction

    // COUNTS
    function int dead_possible_count(int tenant, longint th);
      int dead;
      dead = 0;
      foreach (entries[c]) begin
        if (entries[c].tenant == tenant) begin
          bit lp;
          bit dp;
          liveness(entries[c], th, th, now, epoch[tenant], lp, dp);
          if (dp) dead++;
        end
      end
      return dead;
    endfunction

    function int total_entries();
      return entries.size();
    endfunction

    function int live_entries(int tenant);
      int live;
      live = 0;
      foreach (entries[c]) begin
        if (entries[c].tenant == tenant) begin
          bit lp;
          bit dp;
          liveness(entries[c], tick, tick, now, epoch[tenant], lp, dp);
          if (!dp) live++;
        end
      end
      return live;
    endfunction

    // ROW INDEX
    function void index_add(canon_t c, int r0, int r1);
      rows0[r0].push_back(c);
      rows1[r1].push_back(c);
    endfunction

    function void index_remove(canon_t c, int r0, int r1);
      if (rows0.exists(r0))
        for (int i = 0; i < rows0[r0].size(); i++)
        if (rows0[r0][i] == c) begin
          rows0[r0].delete(i);
          break;
        end
      if (rows1.exists(r1))
        for (int i = 0; i < rows1[r1].size(); i++)
        if (rows1[r1][i] == c) begin
          rows1[r1].delete(i);
          break;
        end
    endfunction

    // Both rows of a key could be full of other entries, counting pending INSERTs too.
    function bit rows_could_be_full(canon_t key, int r0, int r1, canon_t skip, bit use_skip);
      canon_t a[$];
      canon_t b[$];
      int both;
      if (rows0.exists(r0))
        for (int i = 0; i < rows0[r0].size(); i++)
        if (rows0[r0][i] != key && !(use_skip && rows0[r0][i] == skip)) a.push_back(rows0[r0][i]);
      if (rows1.exists(r1))
        for (int i = 0; i < rows1[r1].size(); i++)
        if (rows1[r1][i] != key && !(use_skip && rows1[r1][i] == skip)) b.push_back(rows1[r1][i]);
      foreach (pending_insert[p]) begin
        if (pending_insert[p] == key) continue;
        if (row_of(0, pending_insert[p]) == r0) a.push_back(pending_insert[p]);
        if (row_of(1, pending_insert[p]) == r1) b.push_back(pending_insert[p]);
      end
      both = 0;
      foreach (a[i]) foreach (b[j]) if (a[i] == b[j]) both++;
      return a.size() >= SlotsPerRow && b.size() >= SlotsPerRow && a.size() + b.size() - both >= 2 * SlotsPerRow;
    endfunction

    // The stash can be closed to a tenant only when it holds two entries, which needs two entries whose own
    // rows could be full.
    function bit stash_could_be_closed();
      int stashable;
      stashable = 0;
      foreach (entries[c]) begin
        if (rows_could_be_full(c, entries[c].row0, entries[c].row1, c, 1'b0)) stashable++;
        if (stashable >= StashCap) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit full_possible(canon_t key, canon_t skip, bit use_skip);
      if (!rows_could_be_full(key, row_of(0, key), row_of(1, key), skip, use_skip)) return 1'b0;
      return stash_could_be_closed();
    endfunction

    // ENTRY CHANGES
    function void add_entry(ct_entry_t e);
      entries[e.canon] = e;
      index_add(e.canon, e.row0, e.row1);
      count[e.tenant]++;
    endfunction

    function void drop_entry(canon_t c);
      ct_entry_t e;
      e = entries[c];
      index_remove(c, e.row0, e.row1);
      count[e.tenant]--;
      entries.delete(c);
    endfunction

    function ct_entry_t make_entry(canon_t c, int tenant, int protocol, logic [127:0] orig_addr, int orig_port,
                                   logic [127:0] peer_addr, int peer_port, bit orig_is_lo, int state, longint tl,
                                   longint th);
      ct_entry_t e;
      e.canon = c;
      e.tenant = tenant;
      e.protocol = protocol;
      e.orig_addr = orig_addr;
      e.orig_port = orig_port;
      e.peer_addr = peer_addr;
      e.peer_port = peer_port;
      e.orig_is_lo = orig_is_lo;
      e.state = state;
      e.stamp_lo = tl;
      e.stamp_hi = th;
      e.epoch = epoch[tenant];
      e.row0 = row_of(0, c);
      e.row1 = row_of(1, c);
      return e;
    endfunction

    function void to_ghost(canon_t c, bit optional, bit may_replace);
      ct_ghost_t g;
      g.entry = entries[c];
      g.optional = optional;
      g.may_replace = may_replace;
      g.since = now;
      ghosts.push_back(g);
      drop_entry(c);
    endfunction

    // FLUSH PLACEMENT
    function void commit_flush(int tenant);
      if (!flush_open[tenant]) return;
      flush_open[tenant] = 1'b0;
      epoch[tenant] = !epoch[tenant];
      if (trace) $display("model: FLUSH of tenant %0d placed at edge %0d", tenant, now);
    endfunction

    // KEY OUTCOMES
    function void key_outcomes(ct_key_t k, canon_t c, bit src_is_lo, longint tl, longint th, longint first_edge,
                               bit view_epoch, ref ct_outcome_t list[$]);
      bit has;
      bit lp;
      bit dp;
      ct_entry_t e;
      ct_outcome_t o;
      int cls;
      int opening;
      bit opens;
      int tenant;
      tenant = k.tenant;
      has = entries.exists(c);
      lp = 1'b0;
      dp = 1'b1;
      if (has) begin
        e = entries[c];
        liveness(e, tl, th, first_edge, view_epoch, lp, dp);
      end
      cls = tcp_class(k.flags);
      if (has && lp) begin
        bit reply;
        int next;
        reply = src_is_lo != e.orig_is_lo;
        if (k.protocol == 6) next = tcp_next(e.state, cls, reply);
        else next = (e.state == StUnreplied && reply) ? StReplied : e.state;
        if (next < 0) o = '{StatusInvalid, e.state, reply, ActNone};
        else o = '{StatusHit, next, reply, ActUpdate};
        list.push_back(o);
      end
      if (!has || dp) begin
        opens = k.protocol != 6 || cls == ClsSyn;
        opening = k.protocol == 6 ? StSynSent : StUnreplied;
        if (!k.create) list.push_back('{StatusMiss, StNone, 0, ActNone});
        else if (!opens) list.push_back('{StatusInvalid, StNone, 0, ActNone});
        else begin
          int limit_low;
          int limit_high;
          limits_for(tenant, first_edge, limit_low, limit_high);
          if (has) begin
            // reuse in place, or the scanner took the dead entry first
            list.push_back('{StatusNew, opening, 0, ActCreate});
            if (count[tenant] - 1 >= limit_low) list.push_back('{StatusLimit, StNone, 0, ActGone});
            if (count[tenant] - 1 < limit_high && full_possible(c, c, 1'b1))
              list.push_back('{StatusFull, StNone, 0, ActGone});
          end else begin
            int high;
            int low;
            high = count[tenant];
            low = high;
            if (high >= limit_low) low = high - dead_possible_count(tenant, th);
            if (low < limit_high) begin
              list.push_back('{StatusNew, opening, 0, ActCreate});
              if (full_possible(c, c, 1'b0)) list.push_back('{StatusFull, StNone, 0, ActNone});
            end
            if (high >= limit_low) list.push_back('{StatusLimit, StNone, 0, ActNone});
          end
        end
      end
    endfunction

    function int match_outcome(ref ct_outcome_t list[$], input int status, input int state, input int reply);
      foreach (list[i]) if (list[i].status == status && list[i].state == state && list[i].reply == reply) return i;
      return -1;
    endfunction

    function string outcomes_text(ref ct_outcome_t list[$]);
      string s;
      s = "";
      foreach (list[i]) s = {s, (i == 0) ? "" : " or ", status_name(list[i].status), " ", state_name(list[i].state),
                             " reply ", $sformatf("%0d", list[i].reply)};
      return s;
    endfunction

    function void apply_key(ct_key_t k, canon_t c, bit src_is_lo, longint tl, longint th, ct_outcome_t o);
      case (o.action)
        ActUpdate: begin
          entries[c].state = o.state;
          entries[c].stamp_lo = tl;
          entries[c].stamp_hi = th;
        end
        ActCreate: begin
          ct_entry_t e;
          if (entries.exists(c)) to_ghost(c, 1'b0, 1'b1);
          e = make_entry(c, k.tenant, k.protocol, k.src_addr, k.src_port, k.dst_addr, k.dst_port, src_is_lo, o.state,
                         tl, th);
          add_entry(e);
          if (entries.size() > capacity)
            ct_fail($sformatf("NEW makes %0d connections, above the capacity %0d", entries.size(), capacity));
        end
        ActGone: if (entries.exists(c)) to_ghost(c, 1'b0, 1'b0);
        default: ;
      endcase
    endfunction

    // Checks one result against the model and moves the model on. Returns 1 on a match.
    function bit key_result(ct_key_t k, longint hs, longint rv, logic [31:0] r, string where);
      canon_t c;
      bit src_is_lo;
      longint tl;
      longint th;
      int status;
      int state;
      int reply;
      ct_outcome_t pre[$];
      ct_outcome_t post[$];
      int pick;
      bit ok;
      status = int'(r[7:5]);
      state = int'(r[3:0]);
      reply = int'(r[4]);
      ct_check(int'(r[11:8]) == k.tenant && int'(r[27:12]) == (k.tag & 'hFFFF) && r[31:28] == 0, $sformatf(
               "%s: result %s (0x%08h) does not carry the key's tenant %0d and tag %0d", where, result_text(r), r,
               k.tenant, k.tag & 'hFFFF));
      c = key_canon(k, src_is_lo);
      tl = tick_at(hs - TickSlack);
      th = tick_at(rv + TickSlack);

      // flush placement
      if (flush_open[k.tenant] && flush_done_at[k.tenant] >= 0 && hs > flush_done_at[k.tenant])
        commit_flush(k.tenant);
      key_outcomes(k, c, src_is_lo, tl, th, hs, epoch[k.tenant], pre);
      pick = match_outcome(pre, status, state, reply);
      if (flush_open[k.tenant] && rv >= flush_written[k.tenant]) begin
        key_outcomes(k, c, src_is_lo, tl, th, hs, !epoch[k.tenant], post);
        if (pick < 0 && match_outcome(post, status, state, reply) >= 0) begin
          commit_flush(k.tenant);
          pre = post;
          pick = match_outcome(pre, status, state, reply);
        end
      end
      if (pre.size() > 1) ambiguous_keys++;
      ok = pick >= 0;
      ct_check(ok, $sformatf("%s: key %s handshake %0d result valid %0d ticks %0d..%0d: expected %s, seen %s", where,
                             key_text(k), hs, rv, tl, th, outcomes_text(pre), result_text(r)));
      if (status < StatusKinds) status_count[status][k.tenant]++;
      if (ok) apply_key(k, c, src_is_lo, tl, th, pre[pick]);
      else begin
        mismatches++;
        // follow the design, so one fault gives one report
        if (status == StatusNew) apply_key(k, c, src_is_lo, tl, th, '{StatusNew, state, 0, ActCreate});
        else if (status == StatusHit && entries.exists(c))
          apply_key(k, c, src_is_lo, tl, th, '{StatusHit, state, reply, ActUpdate});
      end
      if (trace)
        $display("model: edge %0d key %s -> %s (%s)", now, key_text(k), result_text(r), ok ? "match" : "MISMATCH");
      return ok;
    endfunction

    // EVENTS
    function bit event_matches(ct_entry_t e, ct_event_t ev);
      return ev.tenant == e.tenant && ev.protocol == e.protocol && ev.src_addr == e.orig_addr &&
          ev.src_port == e.orig_port && ev.dst_addr == e.peer_addr && ev.dst_port == e.peer_port;
    endfunction

    function void note_removal_latency(ct_entry_t e, longint arrival);
      int low;
      int high;
      longint dead_tick;
      longint dead_edge;
      if (e.epoch != epoch[e.tenant]) return;
      timeouts_for(e.state, now, low, high);
      dead_tick = e.stamp_hi + high + 1;
      dead_edge = edge_of_tick(dead_tick);
      if (dead_edge < 0) return;
      // a lowered timeout kills from the cycle after its write, not from the tick it names
      if (dead_edge <= timeout_change[e.state] + 1) dead_edge = timeout_change[e.state] + 1;
      if (arrival - dead_edge > removal_latency_max) removal_latency_max = arrival - dead_edge;
      removal_latency_count++;
    endfunction

    // Returns 0 when the event matches nothing yet and is parked.
    function bit event_seen(ct_event_t ev, longint arrival, bit retry);
      canon_t c;
      bit orig_is_lo;
      int found;
      string what;
      what = $sformatf("event at edge %0d: %s", arrival, event_text(ev));
      if (!retry) begin
        events_seen++;
        if (ev.cause < 3) begin
          events_by_cause[ev.cause]++;
          last_arrival_by_cause[ev.cause] = arrival;
        end
        ct_check(ev.upper == 0 && ev.cause < 3, $sformatf("%s: unused bits or cause set", what));
      end
      c = canon_of(ev.tenant, ev.protocol, ev.src_addr, ev.src_port, ev.dst_addr, ev.dst_port, orig_is_lo);
      if (flush_open[ev.tenant] && ev.cause == CauseFlushed) commit_flush(ev.tenant);

      // a removed connection waiting for its event comes first
      // An optional ghost that does not match is one whose event never came: events of one key leave in the
      // order of their operations, so it is dropped.
      found = -1;
      for (int i = 0; i < ghosts.size(); i++) begin
        if (ghosts[i].entry.canon != c) continue;
        if (ghosts[i].optional && !(event_matches(ghosts[i].entry, ev) && ev.state == ghosts[i].entry.state)) begin
          ghosts.delete(i);
          i--;
          continue;
        end
        found = i;
        break;
      end
      if (found >= 0) begin
        ct_ghost_t g;
        bit cause_ok;
        g = ghosts[found];
        ghosts.delete(found);
        ct_check(event_matches(g.entry, ev) && ev.state == g.entry.state, $sformatf(
                 "%s: expected originator %0h:%0d and last state %s", what, g.entry.orig_addr[AddrBits-1:0],
                 g.entry.orig_port, state_name(g.entry.state)));
        if (g.entry.epoch != epoch[g.entry.tenant]) cause_ok = ev.cause == CauseFlushed || (g.may_replace && ev.cause == CauseReplaced);
        else cause_ok = ev.cause == CauseAged || (g.may_replace && ev.cause == CauseReplaced);
        ct_check(cause_ok, $sformatf("%s: cause not possible for the removed connection (epoch %0d, tenant epoch %0d)",
                                     what, g.entry.epoch, epoch[g.entry.tenant]));
        if (ev.cause == CauseAged) begin
          ct_check(((tick_at(arrival) - g.entry.stamp_lo) % 65536) > timeout_min[g.entry.state], $sformatf(
                   "%s: removed as AGED at tick %0d, stamp %0d..%0d, timeout %0d", what, tick_at(arrival),
                   g.entry.stamp_lo, g.entry.stamp_hi, timeout_min[g.entry.state]));
          note_removal_latency(g.entry, arrival);
        end
        removals_seen++;
        return 1'b1;
      end

      if (entries.exists(c)) begin
        ct_entry_t e;
        bit lp;
        bit dp;
        e = entries[c];
        if (ev.cause == CauseReplaced) begin
          // an INSERT whose completion is not yet read
          if (pending_insert.size() != 0) begin
            parked.push_back('{ev, arrival});
            return 1'b0;
          end
          ct_fail($sformatf("%s: REPLACED for a connection that no create has met", what));
        end
        ct_check(event_matches(e, ev) && ev.state == e.state, $sformatf(
                 "%s: expected originator %0h:%0d and last state %s", what, e.orig_addr[AddrBits-1:0], e.orig_port,
                 state_name(e.state)));
        if (e.epoch != epoch[e.tenant]) ct_check(ev.cause == CauseFlushed, $sformatf(
                                                 "%s: the connection is of an old epoch, FLUSHED expected", what));
        else if (ev.cause == CauseFlushed) ct_fail($sformatf("%s: FLUSHED for a connection of the current epoch", what));
        else if (ev.cause == CauseAged) begin
          ct_check(((tick_at(arrival) - e.stamp_lo) % 65536) > timeout_min[e.state], $sformatf(
                   "%s: removed as AGED at tick %0d, stamp %0d..%0d, timeout %0d", what, tick_at(arrival), e.stamp_lo,
                   e.stamp_hi, timeout_min[e.state]));
          note_removal_latency(e, arrival);
        end
        drop_entry(c);
        removals_seen++;
        return 1'b1;
      end

      if (pending_insert.size() != 0 || mbox_pending) begin
        parked.push_back('{ev, arrival});
        return 1'b0;
      end
      ct_fail($sformatf("%s: no such connection in the model", what));
      return 1'b1;
    endfunction

    function void retry_parked();
      ct_parked_t list[$];
      list = parked;
      parked.delete();
      foreach (list[i]) void'(event_seen(list[i].ev, list[i].cycle, 1'b1));
    endfunction

    // MAILBOX
    function void mailbox_key(output ct_key_t k);
      k.tenant = int'(mbox_tenant[3:0]);
      k.protocol = int'(mbox_tenant[15:8]);
      k.dst_port = int'(mbox_ports[15:0]);
      k.src_port = int'(mbox_ports[31:16]);
      k.src_addr = '0;
      k.dst_addr = '0;
      for (int i = 0; i < AddrWords; i++) begin
        k.src_addr[32*i+:32] = mbox_src[i];
        k.dst_addr[32*i+:32] = mbox_dst[i];
      end
      k.flags = 0;
      k.create = 1'b0;
      k.tag = 0;
    endfunction

    function void mailbox_started(longint edge_number);
      ct_key_t k;
      bit lo;
      int command;
      command = int'(mbox_command[1:0]);
      mailbox_key(k);
      mbox_pending = 1'b1;
      if (command == CmdInsert) pending_insert.push_back(key_canon(k, lo));
      if (command == CmdFlush) begin
        flush_open[k.tenant] = 1'b1;
        flush_written[k.tenant] = edge_number;
        flush_done_at[k.tenant] = -1;
        flush_pending[k.tenant] = 1'b1;
      end
    endfunction

    // Checks the MBOX_STATUS of a command written at edge wb and seen complete at edge rd.
    function bit mailbox_done(logic [31:0] status_word, longint wb, longint rd, string where);
      ct_key_t k;
      canon_t c;
      bit src_is_lo;
      longint tl;
      longint th;
      int command;
      int insert_state;
      bit has;
      bit lp;
      bit dp;
      ct_entry_t e;
      ct_outcome_t list[$];
      int status;
      int state;
      int reply;
      int pick;
      bit ok;
      command = int'(mbox_command[1:0]);
      insert_state = int'(mbox_command[7:4]);
      mailbox_key(k);
      c = key_canon(k, src_is_lo);
      tl = tick_at(wb - TickSlack);
      th = tick_at(rd + TickSlack);
      status = int'(status_word[6:4]);
      reply = int'(status_word[7]);
      state = int'(status_word[11:8]);
      mbox_pending = 1'b0;
      foreach (pending_insert[i]) if (pending_insert[i] == c) begin
        pending_insert.delete(i);
        break;
      end
      ct_check(status_word[0] == 1'b0 && status_word[3:1] == 0 && status_word[31:12] == 0, $sformatf(
               "%s: MBOX_STATUS 0x%08h has PENDING or unused bits set", where, status_word));
      if (command == CmdFlush) begin
        flush_done_at[k.tenant] = rd;
        ok = status == StatusHit;
        ct_check(ok, $sformatf("%s: FLUSH of tenant %0d gave %s, HIT expected", where, k.tenant, status_name(status)));
        mbox_status = status_word;
        return ok;
      end
      has = entries.exists(c);
      lp = 1'b0;
      dp = 1'b1;
      if (has) begin
        e = entries[c];
        liveness(e, tl, th, wb, epoch[k.tenant], lp, dp);
      end
      case (command)
        CmdLookup: begin
          if (has && lp) list.push_back('{StatusHit, e.state, src_is_lo != e.orig_is_lo, ActNone});
          if (!has || dp) list.push_back('{StatusMiss, StNone, 0, ActNone});
        end
        CmdInsert: begin
          if (has && lp) list.push_back('{StatusHit, insert_state, src_is_lo != e.orig_is_lo, ActOverwrite});
          if (!has || dp) begin
            if (has) begin
              list.push_back('{StatusNew, insert_state, 0, ActCreate});
              if (count[k.tenant] - 1 >= limit[k.tenant]) list.push_back('{StatusLimit, StNone, 0, ActGone});
              else if (full_possible(c, c, 1'b1)) list.push_back('{StatusFull, StNone, 0, ActGone});
            end else begin
              int high;
              int low;
              high = count[k.tenant];
              low = high;
              if (high >= limit[k.tenant]) low = high - dead_possible_count(k.tenant, th);
              if (low < limit[k.tenant]) begin
                list.push_back('{StatusNew, insert_state, 0, ActCreate});
                if (full_possible(c, c, 1'b0)) list.push_back('{StatusFull, StNone, 0, ActNone});
              end
              if (high >= limit[k.tenant]) list.push_back('{StatusLimit, StNone, 0, ActNone});
            end
          end
        end
        default: begin
          if (has && lp) list.push_back('{StatusHit, -1, -1, ActDelete});
          if (!has || dp) list.push_back('{StatusMiss, -1, -1, ActDelete});
        end
      endcase
      pick = -1;
      foreach (list[i])
      if (list[i].status == status && (list[i].state < 0 || list[i].state == state) &&
          (list[i].reply < 0 || list[i].reply == reply)) begin
        pick = i;
        break;
      end
      ok = pick >= 0;
      ct_check(ok, $sformatf("%s: %s of %s ticks %0d..%0d: expected %s, MBOX_STATUS 0x%08h (%s %s reply %0d)", where,
                             command == CmdLookup ? "LOOKUP" : command == CmdInsert ? "INSERT" : "DELETE",
                             key_text(k), tl, th, outcomes_text(list), status_word, status_name(status),
                             state_name(state), reply));
      mbox_status = status_word;
      if (trace)
        $display("model: edge %0d mailbox %0d state %0d %s ticks %0d..%0d -> 0x%08h (%s)", now, command, insert_state,
                 key_text(k), tl, th, status_word, ok ? "match" : "MISMATCH");
      if (!ok) begin
        mismatches++;
        if (command == CmdInsert && status == StatusNew) pick = match_outcome(list, StatusNew, insert_state, 0);
        if (command == CmdInsert && status == StatusHit && has) list[0] = '{StatusHit, insert_state, 0, ActOverwrite};
        if (command == CmdInsert && status == StatusHit && has) pick = 0;
        if (command == CmdDelete && has) begin
          list[0] = '{status, 0, 0, ActDelete};
          pick = 0;
        end
        if (pick < 0) return ok;
      end
      case (list[pick].action)
        ActOverwrite: begin
          entries[c].state = insert_state;
          entries[c].stamp_lo = tl;
          entries[c].stamp_hi = th;
        end
        ActCreate: begin
          ct_entry_t n;
          if (has) to_ghost(c, 1'b0, 1'b1);
          n = make_entry(c, k.tenant, k.protocol, k.src_addr, k.src_port, k.dst_addr, k.dst_port, src_is_lo,
                         insert_state, tl, th);
          add_entry(n);
        end
        ActGone: if (has) to_ghost(c, 1'b0, 1'b0);
        ActDelete: begin
          if (has) begin
            // a dead one may have met the scanner first
            if (dp) to_ghost(c, 1'b1, 1'b0);
            else drop_entry(c);
          end
          deletes_done++;
        end
        default: ;
      endcase
      retry_parked();
      return ok;
    endfunction

    // REGISTER RULES
    function bit scan_rule(longint tc, longint sg, longint mg);
      return longint'(rows) * (sg + 4 * mg + 32) <= 16384 * tc;
    endfunction

    function bit any_count();
      for (int t = 0; t < TenantCount; t++) if (count[t] != 0) return 1'b1;
      return 1'b0;
    endfunction

    // Register kinds: 0 unused, 1 read-only, 2 read-write.
    function int reg_kind(int addr);
      if (addr[1:0] != 0 || addr < 0 || addr > 'hFFF) return 0;
      if (addr <= RegScanPasses) begin
        if (addr == RegCtrl || addr == RegTickCycles || addr == RegScanGap || addr == RegMaintGap || addr == RegMaxWalk)
          return 2;
        return 1;
      end
      if (addr >= RegTimeout && addr < RegTimeout + 4 * StateCount) return 2;
      if (addr >= RegStashCharge && addr < RegStashCharge + 4 * TenantCount) return 1;
      if (addr >= RegHashKey0 && addr < RegHashKey0 + 4 * HashWords) return 2;
      if (addr >= RegHashKey1 && addr < RegHashKey1 + 4 * HashWords) return 2;
      if (addr >= RegLimit && addr < RegLimit + 4 * TenantCount) return 2;
      if (addr >= RegCount && addr < RegCount + 4 * TenantCount) return 1;
      if (addr == RegMboxTenant || addr == RegMboxPorts || addr == RegMboxCommand) return 2;
      if (addr >= RegMboxSrcAddr && addr < RegMboxSrcAddr + 4 * AddrWords) return 2;
      if (addr >= RegMboxDstAddr && addr < RegMboxDstAddr + 4 * AddrWords) return 2;
      if (addr == RegMboxStatus) return 1;
      if (addr >= RegResults && addr < RegResults + 'h40 * StatusKinds) return 1;
      return 0;
    endfunction

    // Expected response of a write, with the model's knowledge of CLEAR_BUSY and PENDING.
    function logic [1:0] write_response(int addr, logic [31:0] data, logic [3:0] strobe, bit clear_busy);
      if (reg_kind(addr) != 2 || strobe != 4'hF) return RespSlverr;
      case (addr)
        RegCtrl: if (data[0] && clear_busy) return RespSlverr;
        RegTickCycles: if (data[23:0] == 0 || !scan_rule(data[23:0], scan_gap, maint_gap)) return RespSlverr;
        RegScanGap: if (data[15:0] == 0 || !scan_rule(tick_cycles_reg, data[15:0], maint_gap)) return RespSlverr;
        RegMaintGap:
        if (data[4:0] < 2 || data[4:0] > 16 || !scan_rule(tick_cycles_reg, scan_gap, data[4:0])) return RespSlverr;
        RegMaxWalk: if (data[7:0] == 0) return RespSlverr;
        RegMboxTenant, RegMboxPorts: if (mbox_pending) return RespSlverr;
        RegMboxCommand: begin
          if (mbox_pending || clear_busy) return RespSlverr;
          if (data[1:0] == CmdInsert) begin
            if (mbox_tenant[15:8] == 6 && data[7:4] > 7) return RespSlverr;
            if (mbox_tenant[15:8] != 6 && data[7:4] != 8 && data[7:4] != 9) return RespSlverr;
          end
          if (data[1:0] == CmdFlush && flush_pending[mbox_tenant[3:0]]) return RespSlverr;
        end
        default: ;
      endcase
      if (addr >= RegTimeout && addr < RegTimeout + 4 * StateCount && data[31:15] != 0) return RespSlverr;
      if (addr >= RegLimit && addr < RegLimit + 4 * TenantCount && data[19:0] > capacity) return RespSlverr;
      if ((addr >= RegHashKey0 && addr < RegHashKey0 + 4 * HashWords) ||
          (addr >= RegHashKey1 && addr < RegHashKey1 + 4 * HashWords))
        if (enable || clear_busy || mbox_pending || any_count()) return RespSlverr;
      if ((addr >= RegMboxSrcAddr && addr < RegMboxSrcAddr + 4 * AddrWords) ||
          (addr >= RegMboxDstAddr && addr < RegMboxDstAddr + 4 * AddrWords))
        if (mbox_pending) return RespSlverr;
      return RespOkay;
    endfunction

    // An accepted write, whose response came at edge_number.
    function void write_accepted(int addr, logic [31:0] data, longint edge_number);
      case (addr)
        RegCtrl: begin
          enable = data[0];
          changes.push_back('{edge_number, 0, int'(data[0])});
        end
        RegTickCycles: changes.push_back('{edge_number, 1, int'(data[23:0])});
        RegScanGap: scan_gap = int'(data[15:0]);
        RegMaintGap: maint_gap = int'(data[4:0]);
        RegMaxWalk: max_walk = int'(data[7:0]);
        RegMboxTenant: mbox_tenant = data & 32'h0000_FF0F;
        RegMboxPorts: mbox_ports = data;
        RegMboxCommand: begin
          mbox_command = data & 32'h0000_00F3;
          mailbox_started(edge_number);
        end
        default: ;
      endcase
      // TICK_CYCLES acts through the mirror but reads back at once
      if (addr == RegTickCycles) tick_cycles_reg = int'(data[23:0]);
      if (addr >= RegTimeout && addr < RegTimeout + 4 * StateCount) begin
        int s;
        s = (addr - RegTimeout) / 4;
        timeout_prev[s] = timeout[s];
        timeout_change[s] = edge_number;
        timeout[s] = int'(data[14:0]);
        if (timeout[s] < timeout_min[s]) timeout_min[s] = timeout[s];
      end
      if (addr >= RegHashKey0 && addr < RegHashKey0 + 4 * HashWords) hash_key[0][(addr-RegHashKey0)/4] = data;
      if (addr >= RegHashKey1 && addr < RegHashKey1 + 4 * HashWords) hash_key[1][(addr-RegHashKey1)/4] = data;
      if (addr >= RegLimit && addr < RegLimit + 4 * TenantCount) begin
        limit_prev[(addr-RegLimit)/4] = limit[(addr-RegLimit)/4];
        limit_change[(addr-RegLimit)/4] = edge_number;
        limit[(addr-RegLimit)/4] = int'(data[19:0]);
      end
      if (addr >= RegMboxSrcAddr && addr < RegMboxSrcAddr + 4 * AddrWords) mbox_src[(addr-RegMboxSrcAddr)/4] = data;
      if (addr >= RegMboxDstAddr && addr < RegMboxDstAddr + 4 * AddrWords) mbox_dst[(addr-RegMboxDstAddr)/4] = data;
    endfunction

    // Expected value of a read where the model knows it. mask 0 where it does not.
    function void read_expect(int addr, output logic [31:0] value, output logic [31:0] mask);
      value = '0;
      mask = '1;
      case (addr)
        RegId: value = IdValue;
        RegConfig: value = {VariantNumber == 6, 14'b0, 17'(rows)};
        RegCtrl: value = {31'b0, enable};
        RegStatus: begin
          value = {30'b0, mbox_pending, 1'b0};
          if (!clear_done) mask = 32'hFFFF_FFFE;
        end
        RegTickCycles: value = tick_cycles_reg;
        RegTick: mask = 32'hFFFF_0000;
        RegScanGap: value = scan_gap;
        RegMaintGap: value = maint_gap;
        RegMaxWalk: value = max_walk;
        RegFlushPending: mask = 32'hFFFF_0000;
        RegEpochs: begin
          for (int t = 0; t < TenantCount; t++) value[t] = epoch[t] ^ flush_open[t];
          for (int t = 0; t < TenantCount; t++) if (flush_open[t]) mask[t] = 1'b0;
        end
        RegStashUsed: mask = 32'hFFFF_FFC0;
        RegEventsSent, RegEventsDropped, RegMoves, RegWalkLimits, RegScanPasses: mask = '0;
        RegMboxTenant: value = mbox_tenant;
        RegMboxPorts: value = mbox_ports;
        RegMboxCommand: value = mbox_command;
        RegMboxStatus: begin
          value = mbox_pending ? 32'h1 : mbox_status;
          if (mbox_pending) mask = 32'h1;
        end
        default: begin
          if (addr >= RegTimeout && addr < RegTimeout + 4 * StateCount) value = timeout[(addr-RegTimeout)/4];
          else if (addr >= RegStashCharge && addr < RegStashCharge + 4 * TenantCount) mask = 32'hFFFF_FFFC;
          else if (addr >= RegHashKey0 && addr < RegHashKey0 + 4 * HashWords) value = hash_key[0][(addr-RegHashKey0)/4];
          else if (addr >= RegHashKey1 && addr < RegHashKey1 + 4 * HashWords) value = hash_key[1][(addr-RegHashKey1)/4];
          else if (addr >= RegLimit && addr < RegLimit + 4 * TenantCount) value = limit[(addr-RegLimit)/4];
          else if (addr >= RegCount && addr < RegCount + 4 * TenantCount) mask = 32'hFFF0_0000;
          else if (addr >= RegMboxSrcAddr && addr < RegMboxSrcAddr + 4 * AddrWords) value = mbox_src[(addr-RegMboxSrcAddr)/4];
          else if (addr >= RegMboxDstAddr && addr < RegMboxDstAddr + 4 * AddrWords) value = mbox_dst[(addr-RegMboxDstAddr)/4];
          else if (addr >= RegResults && addr < RegResults + 'h40 * StatusKinds)
            value = status_count[(addr-RegResults)/'h40][((addr-RegResults)%'h40)/4];
          else value = '0;
        end
      endcase
    endfunction
  endclass

endpackage
