// Widths, structs and encodings shared by every unit of the connection tracker.
package pac_ct_pkg;

  // VARIANT
`ifdef PAC_V6
  localparam bit IsV6 = 1'b1;
  localparam int AddrWidth = 128;
  localparam int RowsPerWayDefault = 4096;
  localparam int KeyTdataWidth = 328;
  localparam int EventTdataWidth = 312;
`else
  localparam bit IsV6 = 1'b0;
  localparam int AddrWidth = 32;
  localparam int RowsPerWayDefault = 8192;
  localparam int KeyTdataWidth = 136;
  localparam int EventTdataWidth = 120;
`endif

  // BLOCK SIZES
  localparam int Tenants = 16;
  localparam int TenantWidth = 4;
  localparam int Ways = 2;
  localparam int SlotsPerRow = 4;
  localparam int SlotWidth = 2;
  localparam int SlotsPerOp = Ways * SlotsPerRow;  // candidate slots of one op
  localparam int BanksPerWay = 4;
  localparam int BankWidth = 2;                  // bank = low row bits
  localparam int RowFieldWidth = 16;             // row fields, ROWS_PER_WAY at most 65536
  localparam int RowsPerWayMin = 1024;
  localparam int StashEntries = 32;
  localparam int StashIndexWidth = 5;
  localparam int StashCap = 2;                   // charged entries per tenant
  localparam int ChargeWidth = 2;
  localparam int WriteQueueDepth = 16;           // row writes per way
  localparam int ResultQueueDepth = 16;
  localparam int EventQueueDepth = 16;           // events waiting at the port
  localparam int EventStagingDepth = 32;
  localparam int EventsPerOp = SlotsPerOp + 1;   // a scan: two rows and one stash entry
  localparam int CountWidth = 20;                // connections of one tenant
  localparam int LimitWidth = 20;

  // KEY FIELDS
  localparam int PortWidth = 16;
  localparam int ProtocolWidth = 8;
  localparam int TagWidth = 16;
  localparam int FlagsWidth = 8;
  localparam logic [ProtocolWidth-1:0] ProtocolTcp = 8'd6;
  localparam int FlagFin = 0;
  localparam int FlagSyn = 1;
  localparam int FlagRst = 2;
  localparam int FlagAck = 4;
  localparam int EndpointWidth = AddrWidth + PortWidth;
  localparam int CkeyWidth = TenantWidth + ProtocolWidth + 2 * EndpointWidth;  // 108 or 300

  // HASH
  localparam int HashWidth = 32;
  localparam int HashKeyBits = CkeyWidth + HashWidth - 1;
  localparam int HashKeyWords = (HashKeyBits + 31) / 32;  // 5 or 11 register words
  localparam int HashKeyWidth = HashKeyWords * 32;
  localparam int HashLatency = 2;                // pac_ct_hash, input to output

  // AGING
  localparam int StampWidth = 16;
  localparam int TimeoutWidth = 15;
  localparam int TickCyclesWidth = 24;
  localparam int ScanGapWidth = 16;
  localparam int MaintGapWidth = 5;
  localparam int MaintGapMin = 2;
  localparam int MaintGapMax = 16;
  localparam int MaxWalkWidth = 8;
  localparam int ScanPassTicksLog2 = 14;         // a scan pass ends within 2^14 ticks
  localparam int TickCyclesDefault = 4500000;    // 10 ms at 450 MHz
  localparam int ScanGapDefault = 16;
  localparam int MaintGapDefault = 4;
  localparam int MaxWalkDefault = 32;

  // REGISTER BUS
  localparam int AxilAddrWidth = 12;
  localparam int AxilDataWidth = 32;

  // PIPELINE DEPTHS, ISSUE AT CS0
  localparam int IssueToCommit = 7;              // CS0 to CC0
  localparam int TableDepth = 4;                 // CR0 to CT0
  localparam int QueueUsedWidth = $clog2(WriteQueueDepth + 1);
  localparam int ResultUsedWidth = $clog2(ResultQueueDepth + 1);
  localparam int StagingFreeWidth = $clog2(EventStagingDepth + 1);

  // STATES
  typedef enum logic [3:0] {
    StateSynSent     = 4'd0,
    StateSynRecv     = 4'd1,
    StateEstablished = 4'd2,
    StateFinWait     = 4'd3,
    StateCloseWait   = 4'd4,
    StateLastAck     = 4'd5,
    StateTimeWait    = 4'd6,
    StateClose       = 4'd7,
    StateUnreplied   = 4'd8,
    StateReplied     = 4'd9,
    StateNone        = 4'd15
  } pac_ct_state_e;
  localparam int States = 10;                    // states with a timeout

  // TCP PACKET CLASS, IN PRIORITY ORDER FROM THE FLAGS
  typedef enum logic [2:0] {
    ClassNone   = 3'd0,
    ClassAck    = 3'd1,
    ClassFin    = 3'd2,
    ClassSyn    = 3'd3,
    ClassSynAck = 3'd4,
    ClassRst    = 3'd5
  } pac_ct_class_e;

  // RESULT STATUS
  typedef enum logic [2:0] {
    StatusHit     = 3'd0,
    StatusNew     = 3'd1,
    StatusMiss    = 3'd2,
    StatusInvalid = 3'd3,
    StatusFull    = 3'd4,
    StatusLimit   = 3'd5
  } pac_ct_status_e;

  // EVENT CAUSE
  typedef enum logic [1:0] {
    CauseAged     = 2'd0,
    CauseFlushed  = 2'd1,
    CauseReplaced = 2'd2
  } pac_ct_cause_e;

  // MAILBOX COMMANDS
  typedef enum logic [1:0] {
    CommandLookup = 2'd0,
    CommandInsert = 2'd1,
    CommandDelete = 2'd2,
    CommandFlush  = 2'd3
  } pac_ct_command_e;

  // OP KINDS
  typedef enum logic [2:0] {
    OpKey    = 3'd0,
    OpLookup = 3'd1,                             // mailbox
    OpInsert = 3'd2,                             // mailbox
    OpDelete = 3'd3,                             // mailbox
    OpFlush  = 3'd4,                             // mailbox
    OpMove   = 3'd5,
    OpScan   = 3'd6
  } pac_ct_op_e;

  // PORT WORDS
  typedef struct packed {
    logic [TagWidth-1:0]      tag;
    logic                     create;
    logic [FlagsWidth-1:0]    tcp_flags;
    logic [ProtocolWidth-1:0] protocol;
    logic [PortWidth-1:0]     dst_port;
    logic [PortWidth-1:0]     src_port;
    logic [AddrWidth-1:0]     dst_addr;
    logic [AddrWidth-1:0]     src_addr;
    logic [TenantWidth-1:0]   tenant;
  } pac_ct_packet_t;

  typedef struct packed {
    logic [TagWidth-1:0]    tag;
    logic [TenantWidth-1:0] tenant;
    pac_ct_status_e         status;
    logic                   reply;               // packet in the reply direction
    pac_ct_state_e          state;
  } pac_ct_result_t;
  localparam int ResultTdataWidth = 32;

  typedef struct packed {
    pac_ct_cause_e            cause;
    pac_ct_state_e            state;
    logic [TenantWidth-1:0]   tenant;
    logic [ProtocolWidth-1:0] protocol;
    logic [PortWidth-1:0]     dst_port;          // originator's peer
    logic [PortWidth-1:0]     src_port;          // originator
    logic [AddrWidth-1:0]     dst_addr;
    logic [AddrWidth-1:0]     src_addr;
  } pac_ct_event_t;

  // CANONICAL KEY, HASHED FROM ITS MOST SIGNIFICANT BIT
  typedef struct packed {
    logic [TenantWidth-1:0]   tenant;
    logic [ProtocolWidth-1:0] protocol;
    logic [AddrWidth-1:0]     lo_addr;
    logic [PortWidth-1:0]     lo_port;
    logic [AddrWidth-1:0]     hi_addr;
    logic [PortWidth-1:0]     hi_port;
  } pac_ct_ckey_t;

  // TABLE ENTRY, IN A ROW SLOT OR THE STASH
  typedef struct packed {
    logic                  valid;
    logic                  epoch;                // flush epoch of its tenant at creation
    logic                  originator_hi;        // the hi endpoint opened the connection
    pac_ct_state_e         state;
    logic [StampWidth-1:0] stamp;                // tick of the last hit
    pac_ct_ckey_t          ckey;
  } pac_ct_entry_t;

  typedef pac_ct_entry_t [SlotsPerRow-1:0] pac_ct_row_t;
  localparam int RowWidth = $bits(pac_ct_row_t);

  typedef struct packed {
    pac_ct_entry_t          entry;
    logic [TenantWidth-1:0] charge;              // tenant whose create filled the entry
  } pac_ct_stash_entry_t;

  // OP, FROM ISSUE TO COMMIT
  typedef struct packed {
    pac_ct_op_e                         kind;
    pac_ct_ckey_t                       ckey;
    logic                               from_hi;      // source endpoint is the hi one
    pac_ct_class_e                      tcp_class;
    logic                               create;
    logic [TagWidth-1:0]                tag;
    logic [Ways-1:0][RowFieldWidth-1:0] row;
    pac_ct_state_e                      insert_state; // mailbox INSERT
    logic [StashIndexWidth-1:0]         stash_index;  // MOVE and SCAN
    logic                               victim_way;   // MOVE
    logic [SlotWidth-1:0]               victim_slot;  // MOVE
    logic [StampWidth-1:0]              tick;         // set at issue
    logic [Tenants-1:0]                 epochs;       // set at issue
  } pac_ct_op_t;

  // ROW WRITE OF ONE WAY AT COMMIT
  typedef struct packed {
    logic                     valid;
    logic [RowFieldWidth-1:0] row;
    pac_ct_row_t              image;
  } pac_ct_row_write_t;

  // STASH WRITE AT COMMIT, AT MOST ONE ENTRY PER OP
  typedef struct packed {
    logic                       valid;
    logic [StashIndexWidth-1:0] index;
    pac_ct_stash_entry_t        value;
  } pac_ct_stash_write_t;

  // MOVE OUTCOME FOR THE CUCKOO ENGINE
  typedef enum logic [1:0] {
    MoveStale   = 2'd0,                          // stash entry no longer held the key
    MovePlaced  = 2'd1,                          // moved into a free slot, or removed dead
    MoveSwapped = 2'd2                           // victim now in the stash entry
  } pac_ct_move_e;

  typedef struct packed {
    pac_ct_move_e               outcome;
    logic [StashIndexWidth-1:0] stash_index;
    pac_ct_ckey_t               victim_ckey;
    logic                       victim_way;      // way the victim left
  } pac_ct_move_result_t;

  // MAILBOX
  typedef struct packed {
    pac_ct_command_e        command;
    pac_ct_state_e          insert_state;
    pac_ct_packet_t         packet;              // tenant, 5-tuple; other fields zero
  } pac_ct_mailbox_t;

  typedef struct packed {
    pac_ct_status_e status;
    logic           reply;
    pac_ct_state_e  state;
  } pac_ct_mailbox_reply_t;

  // COUNTERS
  localparam int CountKinds = 6;                 // one per result status

  // ORIGIN OF AN ENTRY IN A COMMIT, FOR THE OP ONE BEHIND
  typedef enum logic [1:0] {
    SourceKept  = 2'd0,                          // as the op read it
    SourceFresh = 2'd1,                          // the op's own key, stamp and epoch
    SourceMoved = 2'd2,                          // slot: the move's stash entry, stash: the victim
    SourceEmpty = 2'd3                           // removed or moved away
  } pac_ct_source_e;
  localparam int StateCodes = 16;                // every 4-bit state code

endpackage
