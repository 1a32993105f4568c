// Widths, structs and encodings shared by every unit of both variants.
package pac_pkg;

  // VARIANT
`ifdef PAC_V6
  localparam bit IsV6 = 1'b1;
  localparam int AddrWidth = 128;
  localparam int PrefixWidth = 8;
  localparam int RuleIndexWidth = 14;
  localparam int Slots = 4;
  localparam int BanksPerSlot = 2;
  localparam int SelectPositionWidth = 8;
  localparam int KeyTdataWidth = 320;
`else
  localparam bit IsV6 = 1'b0;
  localparam int AddrWidth = 32;
  localparam int PrefixWidth = 6;
  localparam int RuleIndexWidth = 15;
  localparam int Slots = 8;
  localparam int BanksPerSlot = 1;
  localparam int SelectPositionWidth = 6;
  localparam int KeyTdataWidth = 128;
`endif

  // BLOCK SIZES
  localparam int Tenants = 16;
  localparam int TenantWidth = 4;
  localparam int Sources = 4;
  localparam int SourceWidth = 2;
`ifdef PAC_SMALL
  localparam int Entries = 16;              // proof size
  localparam int EntryWidth = 4;
  localparam int RobSlots = 4;
  localparam int RobSlotWidth = 2;
`else
  localparam int Entries = 128;             // key buffer
  localparam int EntryWidth = 7;
  localparam int RobSlots = 2048;           // per source
  localparam int RobSlotWidth = 11;
`endif
  localparam int Banks = 8;
  localparam int BankWidth = 192;
  localparam int RowDataWidth = Banks * BankWidth;
  localparam int RuleWidth = BankWidth * BanksPerSlot;
  localparam int SlotWidth = 3;             // slot field, V6 uses values 0 to 3
  localparam int RowWidth = 12;
  localparam int IndexAddrWidth = 16;
  localparam int MaxChain = 4;
  localparam int ChainWidth = 3;            // chain length 1 to 4
  localparam int RowsLeftWidth = 2;         // buckets still to read after this pass
  localparam int SelectBits = 16;
  localparam int SelectSpace = 2 * AddrWidth;
  localparam int IndexWidthMin = 10;
  localparam int IndexWidthMax = 16;
  localparam int IndexWidthFieldWidth = 5;
  localparam int SpillEntries = 64;
  localparam int SpillEntryWidth = 6;

  // PIPELINE DEPTHS, CYCLES BETWEEN THE STAGE SIGNALS OF THE TOP LEVEL
  localparam int GrantToKs0 = 2;            // SC0 grant to key buffer output
  localparam int Ks0ToIx0 = 2;
  localparam int Ix0ToBk0 = 2;
  localparam int Bk0ToRb0 = 6;              // BK0 to the registered RS0 decision
  localparam int SpillLatency = 7;          // IX0 to RS0

  // FIELD WIDTHS
  localparam int PortWidth = 16;
  localparam int ProtoWidth = 8;
  localparam int TagWidth = 16;
  localparam int PriorityWidth = 12;
  localparam int ActionWidth = 8;
  localparam int ResultIndexWidth = 15;
  localparam int ResultWidth = 64;
  localparam int WeightWidth = 8;
  localparam int BudgetWidth = 8;
  localparam int CounterWidth = 48;
  localparam int GapWidth = 7;

  // UPDATE PORT
  localparam int UpdateDataWidth = 256;
  localparam int UpdateHeaderWidth = 64;
  localparam int UpdateMaxBeats = 7;
  localparam int UpdateBeatWidth = 3;

  // AXI4-LITE
  localparam int AxilAddrWidth = 12;
  localparam int AxilDataWidth = 32;

  // RESET VALUES
  localparam logic [WeightWidth-1:0] DefaultWeight = 8'd1;
  localparam logic [BudgetWidth-1:0] DefaultLimit = 8'd24;
`ifdef PAC_SMALL
  localparam logic [BudgetWidth-1:0] DefaultReserve = 8'd0;  // proof size, 16 reserves of 4 do not fit
`else
  localparam logic [BudgetWidth-1:0] DefaultReserve = 8'd4;
`endif
  localparam logic [BudgetWidth-1:0] DefaultXoffLevel = 8'd3;
  localparam logic [GapWidth-1:0] DefaultUpdateGap = 7'd8;
  localparam int LimitMin = 4;
  localparam int LimitMax = 28;
  localparam int ReserveMin = 4;

  // TRANSIT AND HEADROOM
  // A sender stops starting keys of a tenant one cycle after its xoff bit rises, so a
  // source can hold StopWindow keys on the port and two in its slice.
  localparam int StopWindow = 1;
  localparam int SliceDepth = 2;
  localparam int TransitKeys = StopWindow + SliceDepth;
`ifdef PAC_SMALL
  localparam int HeadroomPerSource = 2;     // proof size
`else
  localparam int HeadroomPerSource = TransitKeys;
`endif
  localparam int HeadroomEntries = Sources * HeadroomPerSource;
  localparam int HeadroomPerTenant = HeadroomPerSource;  // over all sources, bounds the residence
  localparam int ReserveSumMax = Entries - HeadroomEntries;
  localparam int BudgetCutDelay = TransitKeys;  // cycles before a budget cut reaches admission
  localparam int ReserveRaiseMargin = TransitKeys + 1;
  localparam int UpdateGapMin = 2;
  localparam int UpdateGapMax = 64;

  // KEY
  typedef struct packed {
    logic [TenantWidth-1:0] tenant;
    logic [AddrWidth-1:0]   src_addr;
    logic [AddrWidth-1:0]   dst_addr;
    logic [PortWidth-1:0]   src_port;
    logic [PortWidth-1:0]   dst_port;
    logic [ProtoWidth-1:0]  proto;
    logic [TagWidth-1:0]    tag;
  } pac_key_t;

  localparam int KeyWidth = $bits(pac_key_t);

  // RULE
  typedef struct packed {
`ifndef PAC_V6
    logic [2:0]                pad;
`endif
    logic [AddrWidth-1:0]      src_addr;
    logic [PrefixWidth-1:0]    src_len;
    logic [AddrWidth-1:0]      dst_addr;
    logic [PrefixWidth-1:0]    dst_len;
    logic [PortWidth-1:0]      src_port_lo;
    logic [PortWidth-1:0]      src_port_hi;
    logic [PortWidth-1:0]      dst_port_lo;
    logic [PortWidth-1:0]      dst_port_hi;
    logic [ProtoWidth-1:0]     proto;
    logic                      proto_any;
    logic                      valid;
    logic [TenantWidth-1:0]    tenant;
    logic [PriorityWidth-1:0]  rule_priority;
    logic [RuleIndexWidth-1:0] rule_index;
    logic [ActionWidth-1:0]    action;
  } pac_rule_t;

  // MATCH
  typedef struct packed {
    logic                      hit;
    logic [PriorityWidth-1:0]  rule_priority;
    logic [RuleIndexWidth-1:0] rule_index;
    logic [ActionWidth-1:0]    action;
  } pac_match_t;

  // RESULT
  typedef enum logic [1:0] {
    StatusMiss     = 2'd0,
    StatusHit      = 2'd1,
    StatusDisabled = 2'd2,
    StatusError    = 2'd3
  } pac_status_e;

  typedef struct packed {
    logic [4:0]                  pad;
    pac_status_e                 status;
    logic [SourceWidth-1:0]      source;
    logic [TenantWidth-1:0]      tenant;
    logic [PriorityWidth-1:0]    rule_priority;
    logic [ResultIndexWidth-1:0] rule_index;
    logic [ActionWidth-1:0]      action;
    logic [TagWidth-1:0]         tag;
  } pac_result_t;

  // INDEX ENTRY
  typedef struct packed {
    logic                  valid;
    logic [ChainWidth-1:0] length;
    logic [RowWidth-1:0]   pointer;
  } pac_index_entry_t;

  localparam int IndexEntryWidth = $bits(pac_index_entry_t);

  // KEY SELECTION, ONE EPOCH OF ONE TENANT
  typedef struct packed {
    logic                                          valid;
    logic [IndexWidthFieldWidth-1:0]               width;
    logic [IndexAddrWidth-1:0]                     base;
    logic [SelectBits-1:0][SelectPositionWidth-1:0] position;
  } pac_epoch_cfg_t;

  // TENANT CONFIGURATION
  typedef struct packed {
    logic                   enable;
    logic [WeightWidth-1:0] weight;
    logic [BudgetWidth-1:0] limit;
    logic [BudgetWidth-1:0] reserve;
    logic [BudgetWidth-1:0] xoff_level;
  } pac_tenant_cfg_t;

  // PIPELINE SLOT
  typedef enum logic [1:0] {
    PassNone   = 2'd0,
    PassFirst  = 2'd1,
    PassNext   = 2'd2,
    PassUpdate = 2'd3
  } pac_pass_kind_e;

  // Context of a chained key, stored per key buffer entry between passes
  typedef struct packed {
    logic [RowWidth-1:0]      row;
    logic [RowsLeftWidth-1:0] rows_left;
    pac_match_t               spill;
    logic                     epoch;
  } pac_context_t;

  // Key as held in the key buffer
  typedef struct packed {
    logic [SourceWidth-1:0]  source;
    logic [RobSlotWidth-1:0] rob_slot;
    pac_key_t                key;
  } pac_stored_key_t;

  // One slot as it moves from the key buffer to the bucket match
  typedef struct packed {
    pac_pass_kind_e             kind;
    logic [EntryWidth-1:0]      entry;
    logic [TenantWidth-1:0]     tenant;
    logic                       generation;
    logic [SourceWidth-1:0]     source;
    logic [RobSlotWidth-1:0]    rob_slot;
    pac_key_t                   key;
    logic                       disabled;  // tenant disabled at key select
    logic                       error;     // index entry out of range
    logic                       skip;      // no bucket read (invalid index entry)
    logic [IndexAddrWidth-1:0]  index_address;
    pac_context_t               chain;
  } pac_pass_t;

  // Key finished or sent round again, from the last pipeline stage
  typedef struct packed {
    logic                    valid;
    logic                    recirculate;
    logic [EntryWidth-1:0]   entry;
    logic [TenantWidth-1:0]  tenant;
    logic                    generation;
    logic [SourceWidth-1:0]  source;
    logic [RobSlotWidth-1:0] rob_slot;
    pac_context_t            chain;
    pac_result_t             result;
  } pac_complete_t;

  // UPDATE COMMANDS
  typedef enum logic [3:0] {
    OpNone       = 4'd0,
    OpRowWrite   = 4'd1,
    OpSlotWrite  = 4'd2,
    OpIndexWrite = 4'd3,
    OpSpillWrite = 4'd4,
    OpEpochFlip  = 4'd5,
    OpFence      = 4'd6
  } pac_opcode_e;

  // Staged command, held stable from slot grant until the slot retires
  typedef struct packed {
    pac_opcode_e                  opcode;
    logic [TenantWidth-1:0]       tenant;
    logic [RowWidth-1:0]          row;
    logic [Banks-1:0]             bank_mask;
    logic [IndexAddrWidth-1:0]    index_address;
    pac_index_entry_t             index_entry;
    logic [SpillEntryWidth-1:0]   spill_entry;
  } pac_update_t;

  // Fence and flip requests to the scheduler
  typedef enum logic [0:0] {
    ControlFence = 1'b0,
    ControlFlip  = 1'b1
  } pac_control_e;

  // ERROR STATUS BITS
  localparam int ErrOpcode  = 0;
  localparam int ErrLength  = 1;
  localparam int ErrTenant  = 2;
  localparam int ErrRegion  = 3;
  localparam int ErrRange   = 4;
  localparam int ErrFraming = 5;
  localparam int ErrLookup  = 6;
  localparam int ErrBits    = 7;

  // PER-TENANT COUNTERS
  localparam int CountPass = 0;
  localparam int CountHit = 1;
  localparam int CountMiss = 2;
  localparam int CountBackpressure = 3;
  localparam int CountUpdateSlot = 4;
  localparam int CountKinds = 5;

  // Total order, where the action takes no part
  // Larger priority first, then lower rule index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pac_outranks(pac_match_t a, pac_match_t b);
    logic higher;
    logic tie_lower;
    higher = a.rule_priority > b.rule_priority;
    tie_lower = (a.rule_priority == b.rule_priority) && (a.rule_index < b.rule_index);
    return a.hit && (!b.hit || higher || tie_lower);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Beats of each command on the 256-bit update port
  function automatic int unsigned pac_command_beats(pac_opcode_e opcode);
    case (opcode)
      OpRowWrite:   return UpdateMaxBeats;
      OpSlotWrite:  return IsV6 ? 2 : 1;
      OpSpillWrite: return IsV6 ? 2 : 1;
      default:      return 1;
    endcase
  endfunction

endpackage
