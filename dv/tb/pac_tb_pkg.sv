package pac_tb_pkg;
  import pac_tb_rule_pkg::*;
  import pac_tb_builder_pkg::*;

  // VARIANT
`ifdef PAC_V6
  localparam int AddressBits = 128;
  localparam int KeyBits = 320;
  localparam int RuleBits = 384;
  localparam int SlotsPerRow = 4;
  localparam int PositionBits = 8;
  localparam int RuleIndexBits = 14;
  localparam int VariantNumber = 6;
`else
  localparam int AddressBits = 32;
  localparam int KeyBits = 128;
  localparam int RuleBits = 192;
  localparam int SlotsPerRow = 8;
  localparam int PositionBits = 6;
  localparam int RuleIndexBits = 15;
  localparam int VariantNumber = 4;
`endif

  // PORTS
  localparam int SourceCount = 4;
  localparam int TenantCount = 16;
  localparam int ResultBits = 64;
  localparam int BeatBits = 256;
  localparam int HeaderBits = 64;
  localparam int RowBits = 1536;
  localparam int SpillCount = 64;
  localparam int ChainLimit = 4;
  localparam int BufferEntries = 128;
  localparam int ResetSyncEdges = 2;

  // KEY BUFFER AND REORDER SLOTS
  localparam int HeadroomPerSource = 3;
  localparam int HeadroomPerTenant = 3;  // over all sources
  localparam int HeadroomEntries = SourceCount * HeadroomPerSource;
  localparam int OrdinaryEntries = BufferEntries - HeadroomEntries;  // reserves and the shared pool
  localparam int StopWindow = 1;
  localparam int SliceDepth = 2;
  localparam int TransitKeys = StopWindow + SliceDepth;  // keys of a tenant per source after its xoff rises
  localparam int BudgetCutDelay = TransitKeys;
  localparam int ReserveRaiseMargin = TransitKeys + 1;
  localparam int OutputStageDepth = 2;
  localparam int RobSlots = 2048;  // ROB_SLOTS default, which the testbench leaves in place

  typedef logic [BeatBits-1:0] tb_beat_t;

  typedef class tb_lib;

  // CHECK STATE
  string tb_test_name = "";
  int tb_checks = 0;  // checks that ran, so a test that checks nothing is visible
  int tb_failures = 0;

  // RESULT STATUS
  localparam int StatusMiss = 0;
  localparam int StatusHit = 1;
  localparam int StatusDisabled = 2;
  localparam int StatusError = 3;

  // OPCODES
  localparam int OpRowWrite = 1;
  localparam int OpSlotWrite = 2;
  localparam int OpIndexWrite = 3;
  localparam int OpSpillWrite = 4;
  localparam int OpEpochFlip = 5;
  localparam int OpFence = 6;

  // ERROR STATUS BITS
  localparam int ErrOpcode = 0;
  localparam int ErrLength = 1;
  localparam int ErrTenant = 2;
  localparam int ErrRegion = 3;
  localparam int ErrRange = 4;
  localparam int ErrFraming = 5;
  localparam int ErrLookup = 6;
  localparam int ErrBitCount = 7;

  // AXI RESPONSES
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // GLOBAL REGISTERS
  localparam int RegId = 'h000;
  localparam int RegUpdateGap = 'h004;
  localparam int RegErrStatus = 'h008;
  localparam int RegIrqEnable = 'h00C;
  localparam int RegUpdateErrorCount = 'h010;
  localparam int RegLookupErrorCount = 'h014;
  localparam int RegFencePending = 'h018;
  localparam int RegFlipPending = 'h01C;
  localparam int RegActiveEpoch = 'h020;
  localparam int RegXoff = 'h024;
  localparam int RegBucketRows = 'h028;
  localparam int RegIndexDepth = 'h02C;

  // TENANT REGISTERS
  localparam int TenantBlockBase = 'h100;
  localparam int TenantBlockStride = 'h40;
  localparam int TenantConfig = 'h00;
  localparam int TenantBuffer = 'h04;
  localparam int TenantStatus = 'h08;
  localparam int TenantDoneCount = 'h0C;
  localparam int TenantEpochBase = 'h10;
  localparam int TenantEpochStride = 'h14;

  // COUNTERS
  localparam int CounterBlockBase = 'h800;
  localparam int CounterPass = 0;
  localparam int CounterHit = 1;
  localparam int CounterMiss = 2;
  localparam int CounterBackpressure = 3;
  localparam int CounterUpdateSlot = 4;
  localparam int CounterKinds = 5;

  // BUFFER RESET VALUES AND RANGES
  localparam int DefaultLimit = 24;
  localparam int DefaultReserve = 4;
  localparam int DefaultXoffLevel = 3;
  localparam logic [31:0] BufferResetValue = 32'h0003_0418;
  localparam int LimitMin = 4;
  localparam int LimitMax = 28;
  localparam int ReserveMin = 4;
  localparam int DefaultWeight = 1;
  localparam int DefaultUpdateGap = 8;

  function automatic int tenant_register(int tenant, int offset);
    return TenantBlockBase + tenant * TenantBlockStride + offset;
  endfunction

  function automatic int epoch_region_register(int tenant, int epoch);
    return tenant_register(tenant, TenantEpochBase + epoch * TenantEpochStride);
  endfunction

  function automatic int epoch_select_register(int tenant, int epoch, int word);
    return tenant_register(tenant, TenantEpochBase + epoch * TenantEpochStride + 4 + 4 * word);
  endfunction

  function automatic int counter_register(int tenant, int counter, bit high);
    return CounterBlockBase + tenant * TenantBlockStride + counter * 8 + (high ? 4 : 0);
  endfunction

  function automatic logic [31:0] region_value(int base, int width, bit valid);
    logic [31:0] value;
    value = '0;
    value[15:0] = 16'(base);
    value[20:16] = 5'(width);
    value[31] = valid;
    return value;
  endfunction

  function automatic logic [31:0] config_value(bit enable, int weight);
    logic [31:0] value;
    value = '0;
    value[0] = enable;
    value[15:8] = 8'(weight);
    return value;
  endfunction

  function automatic logic [31:0] buffer_value(int limit, int reserve, int xoff_level);
    logic [31:0] value;
    value = '0;
    value[7:0] = 8'(limit);
    value[15:8] = 8'(reserve);
    value[23:16] = 8'(xoff_level);
    return value;
  endfunction

  function automatic logic [31:0] select_value(int position[16], int word);
    logic [31:0] value;
    value = '0;
    for (int lane = 0; lane < 4; lane++) value[lane*8+:8] = 8'(position[word*4+lane]);
    return value;
  endfunction

  // KEYS
  typedef struct {
    int      tenant;
    int      tag;
    tb_key_t key;
  } tb_port_key_t;

  function automatic logic [KeyBits-1:0] key_pack(tb_port_key_t item);
    logic [KeyBits-1:0] data;
    data = '0;
    data[15:0] = 16'(item.tag);
    data[23:16] = 8'(item.key.proto);
    data[39:24] = 16'(item.key.dst_port);
    data[55:40] = 16'(item.key.src_port);
    data[56+:AddressBits] = item.key.dst_addr[AddressBits-1:0];
    data[56+AddressBits+:AddressBits] = item.key.src_addr[AddressBits-1:0];
    data[56+2*AddressBits+:4] = 4'(item.tenant);
    return data;
  endfunction

  function automatic tb_port_key_t key_unpack(logic [KeyBits-1:0] data);
    tb_port_key_t item;
    item.tag = int'(data[15:0]);
    item.key.proto = int'(data[23:16]);
    item.key.dst_port = int'(data[39:24]);
    item.key.src_port = int'(data[55:40]);
    item.key.dst_addr = '0;
    item.key.src_addr = '0;
    item.key.dst_addr[AddressBits-1:0] = data[56+:AddressBits];
    item.key.src_addr[AddressBits-1:0] = data[56+AddressBits+:AddressBits];
    item.tenant = int'(data[56+2*AddressBits+:4]);
    return item;
  endfunction

  function automatic string key_string(tb_key_t k);
    return $sformatf(
        "src %h dst %h sport %0d dport %0d proto %0d",
        k.src_addr[AddressBits-1:0],
        k.dst_addr[AddressBits-1:0],
        k.src_port,
        k.dst_port,
        k.proto
    );
  endfunction

  // RESULTS
  typedef struct {
    int tag;
    int action;
    int rule_index;
    int rule_priority;
    int tenant;
    int source;
    int status;
    int reserved;
  } tb_result_t;

  function automatic tb_result_t result_unpack(logic [ResultBits-1:0] data);
    tb_result_t result;
    result.tag = int'(data[15:0]);
    result.action = int'(data[23:16]);
    result.rule_index = int'(data[38:24]);
    result.rule_priority = int'(data[50:39]);
    result.tenant = int'(data[54:51]);
    result.source = int'(data[56:55]);
    result.status = int'(data[58:57]);
    result.reserved = int'(data[63:59]);
    return result;
  endfunction

  function automatic string status_name(int status);
    case (status)
      StatusMiss: return "MISS";
      StatusHit: return "HIT";
      StatusDisabled: return "DISABLED";
      default: return "ERROR";
    endcase
  endfunction

  function automatic string result_string(tb_result_t result);
    if (result.status == StatusHit)
      return $sformatf(
          "%s rule %0d priority %0d action %0d",
          status_name(
              result.status
          ),
          result.rule_index,
          result.rule_priority,
          result.action
      );
    return $sformatf(
        "%s (rule %0d priority %0d action %0d)",
        status_name(
            result.status
        ),
        result.rule_index,
        result.rule_priority,
        result.action
    );
  endfunction

  // UPDATE COMMANDS
  function automatic logic [HeaderBits-1:0] header_value(int opcode, int tenant);
    logic [HeaderBits-1:0] header;
    header = '0;
    header[3:0] = 4'(opcode);
    header[7:4] = 4'(tenant);
    return header;
  endfunction

  function automatic void command_beats(logic [HeaderBits-1:0] header, logic [RowBits-1:0] payload, int payload_bits,
                                        ref tb_beat_t beats[$]);
    tb_lib::beats_of(header, payload, payload_bits, beats);
  endfunction

  function automatic void split_beats(logic [HeaderBits-1:0] header, logic [RowBits-1:0] payload, int payload_bits,
                                      ref tb_beat_t beats[$]);
    logic [2047:0] image;
    int count;
    image = {448'b0, payload, header};
    count = (HeaderBits + payload_bits + BeatBits - 1) / BeatBits;
    beats.delete();
    for (int k = 0; k < count; k++) beats.push_back(image[k*BeatBits+:BeatBits]);
  endfunction

  function automatic void row_write_beats(int tenant, int row, logic [RuleBits-1:0] slot_image[SlotsPerRow],
                                          ref tb_beat_t beats[$]);
    logic [HeaderBits-1:0] header;
    logic [RowBits-1:0] payload;
    header = header_value(OpRowWrite, tenant);
    header[31:16] = 16'(row);
    payload = '0;
    for (int s = 0; s < SlotsPerRow; s++) payload[s*RuleBits+:RuleBits] = slot_image[s];
    command_beats(header, payload, RowBits, beats);
  endfunction

  function automatic void slot_write_beats(int tenant, int row, int slot, logic [RuleBits-1:0] image,
                                           ref tb_beat_t beats[$]);
    logic [HeaderBits-1:0] header;
    logic [RowBits-1:0] payload;
    header = header_value(OpSlotWrite, tenant);
    header[31:16] = 16'(row);
    header[34:32] = 3'(slot);
    payload = '0;
    payload[RuleBits-1:0] = image;
    command_beats(header, payload, RuleBits, beats);
  endfunction

  function automatic void index_write_beats(int tenant, int address, int pointer, int length, bit valid,
                                            ref tb_beat_t beats[$]);
    logic [HeaderBits-1:0] header;
    header = header_value(OpIndexWrite, tenant);
    header[31:16] = 16'(address);
    header[47:32] = 16'(pointer);
    header[50:48] = 3'(length);
    header[51] = valid;
    command_beats(header, '0, 0, beats);
  endfunction

  function automatic void spill_write_beats(int tenant, int entry, logic [RuleBits-1:0] image, ref tb_beat_t beats[$]);
    logic [HeaderBits-1:0] header;
    logic [RowBits-1:0] payload;
    header = header_value(OpSpillWrite, tenant);
    header[23:16] = 8'(entry);
    payload = '0;
    payload[RuleBits-1:0] = image;
    command_beats(header, payload, RuleBits, beats);
  endfunction

  function automatic void control_beats(int opcode, int tenant, ref tb_beat_t beats[$]);
    command_beats(header_value(opcode, tenant), '0, 0, beats);
  endfunction

  function automatic logic [RuleBits-1:0] rule_image(tb_rule_t r, int tenant, bit valid);
    return tb_lib::image(r, tenant, valid);
  endfunction

  function automatic tb_rule_t empty_rule();
    return tb_lib::blank_rule();
  endfunction

  function automatic tb_rule_t make_empty_rule();
    tb_rule_t r;
    r.src_addr = '0;
    r.src_len = 0;
    r.dst_addr = '0;
    r.dst_len = 0;
    r.src_port_lo = 0;
    r.src_port_hi = 0;
    r.dst_port_lo = 0;
    r.dst_port_hi = 0;
    r.proto = 0;
    r.proto_any = 1'b0;
    r.rule_priority = 0;
    r.rule_index = 0;
    r.action = 0;
    return r;
  endfunction

  // An update transfer with its framing; malformed cases also carry what they must report.
  class tb_update_request;
    string                      name;
    tb_beat_t                   beats    [$];
    bit                         user     [$];
    bit                         last     [$];
    logic     [ErrBitCount-1:0] expected;
    bit                         exact;
    int                         drops;

    function void frame(tb_beat_t command[$]);
      beats = command;
      user.delete();
      last.delete();
      foreach (command[k]) begin
        user.push_back(k == 0);
        last.push_back(k == command.size() - 1);
      end
    endfunction
  endclass

  // REQUEST QUEUES
  // Tests post register and update transfers here, and server processes in the testbench carry them
  // out, so the code that the simulator inlines at every call site stays short.
  typedef struct {
    int          address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } tb_axil_request_t;

  class tb_requests;
    localparam int Ring = 64;
    static tb_axil_request_t        write_queue   [   $];
    static tb_axil_request_t        read_queue    [   $];
    static tb_update_request        update_queue  [   $];
    static int                      write_tickets         = 0;
    static int                      write_served          = 0;
    static int                      read_tickets          = 0;
    static int                      read_served           = 0;
    static int                      update_tickets        = 0;
    static int                      update_served         = 0;
    static logic             [ 1:0] write_response[Ring];
    static bit                      write_ok      [Ring];
    static logic             [ 1:0] read_response [Ring];
    static logic             [31:0] read_data     [Ring];
    static bit                      read_ok       [Ring];
    static bit                      update_ok     [Ring];

    static function int post_write(int address, logic [31:0] data, logic [3:0] strobe);
      tb_axil_request_t request;
      request.address = address;
      request.data = data;
      request.strobe = strobe;
      write_queue.push_back(request);
      return write_tickets++;
    endfunction

    static function int post_read(int address);
      tb_axil_request_t request;
      request.address = address;
      request.data = '0;
      request.strobe = '0;
      read_queue.push_back(request);
      return read_tickets++;
    endfunction

    static function int post_update(tb_update_request request);
      update_queue.push_back(request);
      return update_tickets++;
    endfunction

    static function void serve_write(logic [1:0] response, bit ok);
      write_response[write_served%Ring] = response;
      write_ok[write_served%Ring] = ok;
      write_served++;
    endfunction

    static function void serve_read(logic [31:0] data, logic [1:0] response, bit ok);
      read_data[read_served%Ring] = data;
      read_response[read_served%Ring] = response;
      read_ok[read_served%Ring] = ok;
      read_served++;
    endfunction

    static function void serve_update(bit ok);
      update_ok[update_served%Ring] = ok;
      update_served++;
    endfunction

    static function void take_write(int ticket, output logic [1:0] response, output bit ok);
      response = write_response[ticket%Ring];
      ok = write_ok[ticket%Ring];
    endfunction

    static function void take_read(int ticket, output logic [31:0] data, output logic [1:0] response, output bit ok);
      data = read_data[ticket%Ring];
      response = read_response[ticket%Ring];
      ok = read_ok[ticket%Ring];
    endfunction

    static function bit take_update(int ticket);
      return update_ok[ticket%Ring];
    endfunction
  endclass

  // REFERENCE MODEL
  typedef struct {
    int status;
    int rule_index;
    int rule_priority;
    int action;
  } tb_expect_t;

  class tb_version;
    int       number;
    bit       enabled;
    bit       broken;  // active epoch set not valid, every key returns ERROR
    tb_rule_t rules                                                          [$];
    longint   start_cycle;
    longint   end_cycle;  // -1 while still current
  endclass

  // Linear search in the total order over the whole list, without any layout.
  function automatic tb_expect_t reference_lookup(tb_version version, tb_key_t key);
    tb_expect_t expect_value;
    int best;
    expect_value.status = StatusMiss;
    expect_value.rule_index = 0;
    expect_value.rule_priority = 0;
    expect_value.action = 0;
    if (!version.enabled) begin
      expect_value.status = StatusDisabled;
      return expect_value;
    end
    if (version.broken) begin
      expect_value.status = StatusError;
      return expect_value;
    end
    best = -1;
    foreach (version.rules[i]) begin
      if (tb_rule_matches(version.rules[i], key)) begin
        if (best < 0) best = i;
        else if (tb_rule_better(version.rules[i], version.rules[best])) best = i;
      end
    end
    if (best >= 0) begin
      expect_value.status = StatusHit;
      expect_value.rule_index = version.rules[best].rule_index;
      expect_value.rule_priority = version.rules[best].rule_priority;
      expect_value.action = version.rules[best].action;
    end
    return expect_value;
  endfunction

  function automatic bit expect_equal(tb_expect_t expect_value, tb_result_t result);
    return expect_value.status == result.status && expect_value.rule_index == result.rule_index &&
        expect_value.rule_priority == result.rule_priority && expect_value.action == result.action;
  endfunction

  function automatic string expect_string(tb_expect_t expect_value);
    if (expect_value.status == StatusHit)
      return $sformatf(
          "HIT rule %0d priority %0d action %0d",
          expect_value.rule_index,
          expect_value.rule_priority,
          expect_value.action
      );
    return status_name(expect_value.status);
  endfunction

  // DIRECTED RULE SETS

  // Rules come in clusters that share a destination prefix, so a key made for one rule often matches
  // several others and the priority and index order decide. Every destination prefix fixes the top
  // width bits, so a layout over the top destination bits places each cluster in one index entry.
  function automatic void tb_gen_cluster(int count, int cluster_size, int width, int seed, int first_index,
                                         ref tb_rule_t rules[$]);
    longint unsigned state;
    int used_entries[int];
    logic [127:0] cluster_dst;
    int cluster_len;
    state = tb_seed_state(seed, 11);
    rules.delete();
    cluster_dst = '0;
    cluster_len = AddressBits;
    for (int i = 0; i < count; i++) begin
      tb_rule_t r;
      if (i % cluster_size == 0) begin
        int entry;
        do begin
          cluster_dst = tb_random_address(state);
          entry = int'((cluster_dst >> (AddressBits - width)) & ((128'd1 << width) - 1));
        end while (used_entries.exists(
            entry
        ));
        used_entries[entry] = 1;
        cluster_len = tb_random_range(state, width, AddressBits);
      end
      r.dst_len  = tb_random_chance(state, 70) ? cluster_len : tb_random_range(state, width, AddressBits);
      r.dst_addr = cluster_dst & tb_prefix_mask(r.dst_len);
      r.src_len  = tb_random_chance(state, 40) ? 0 : tb_random_range(state, 1, AddressBits);
      r.src_addr = tb_random_address(state) & tb_prefix_mask(r.src_len);
      if (tb_random_chance(state, 50)) begin
        r.src_port_lo = 0;
        r.src_port_hi = 65535;
      end else begin
        r.src_port_lo = tb_random_range(state, 0, 60000);
        r.src_port_hi = r.src_port_lo + tb_random_range(state, 0, 5000);
      end
      if (tb_random_chance(state, 30)) begin
        r.dst_port_lo = 0;
        r.dst_port_hi = 65535;
      end else begin
        r.dst_port_lo = tb_random_range(state, 0, 65000);
        r.dst_port_hi = r.dst_port_lo + tb_random_range(state, 0, 500);
      end
      r.proto_any = tb_random_chance(state, 30);
      r.proto = r.proto_any ? 0 : (tb_random_chance(state, 70) ? 6 : 17);
      r.rule_priority = tb_random_range(state, 0, 7) * 512;
      r.rule_priority += tb_random_range(state, 0, 1);
      r.rule_index = first_index + i;
      r.action = tb_random_range(state, 0, 255);
      rules.push_back(r);
    end
  endfunction

  function automatic void msb_positions(int width, ref int position[16]);
    for (int i = 0; i < 16; i++) position[i] = (i < width) ? AddressBits - width + i : 0;
  endfunction

  // Places every rule into each index entry whose selected bits it does not contradict, shares
  // identical sub-tables and moves rules that replicate into more than spill_threshold entries to the
  // spill list. Returns null when a chain would need more than four rows or rows run out.
  function automatic tb_layout tb_spread_layout(tb_rule_t rules_in[$], int position[16], int width, int base,
                                                int first_row, int row_limit, int spill_threshold);
    tb_layout layout;
    tb_rule_t rules[$];
    tb_rule_t placed[$];
    int fixed_mask[$];
    int fixed_value[$];
    int chain_for[string];
    int chain_length_for[string];
    int next_row;
    int chains;
    int chain_total;
    int filled;
    rules = rules_in;
    tb_sort_rules(rules);
    layout = new();
    layout.width = width;
    layout.base = base;
    for (int i = 0; i < 16; i++) layout.position[i] = position[i];

    // fixed selected bits per rule
    foreach (rules[r]) begin
      int mask;
      int value;
      int free_bits;
      mask = 0;
      value = 0;
      free_bits = 0;
      for (int j = 0; j < width; j++) begin
        int fixed;
        fixed = tb_rule_select_bit(rules[r], position[j]);
        if (fixed >= 0) begin
          mask |= 1 << j;
          value |= fixed << j;
        end else begin
          free_bits++;
        end
      end
      if ((longint'(1) << free_bits) > longint'(spill_threshold)) begin
        layout.spill.push_back(rules[r]);
      end else begin
        placed.push_back(rules[r]);
        fixed_mask.push_back(mask);
        fixed_value.push_back(value);
      end
    end

    // sub-tables
    next_row = first_row;
    chains = 0;
    chain_total = 0;
    layout.largest_chain = 0;
    for (int entry = 0; entry < (1 << width); entry++) begin
      int members[$];
      string signature;
      int length;
      signature = "";
      foreach (placed[r]) begin
        if ((entry & fixed_mask[r]) == fixed_value[r]) begin
          members.push_back(r);
          signature = {signature, $sformatf("%0d,", r)};
        end
      end
      if (members.size() == 0) begin
        layout.index_pointer.push_back(0);
        layout.index_length.push_back(0);
        layout.index_valid.push_back(1'b0);
        continue;
      end
      if (!chain_for.exists(signature)) begin
        length = (members.size() + SlotsPerRow - 1) / SlotsPerRow;
        if (length > ChainLimit || next_row + length > row_limit) return null;
        chain_for[signature] = next_row;
        chain_length_for[signature] = length;
        for (int k = 0; k < length; k++) begin
          layout.row_number.push_back(next_row + k);
          for (int s = 0; s < SlotsPerRow; s++) begin
            int member;
            member = k * SlotsPerRow + s;
            if (member < members.size()) begin
              layout.row_slot.push_back(placed[members[member]]);
              layout.row_slot_valid.push_back(1'b1);
            end else begin
              layout.row_slot.push_back(empty_rule());
              layout.row_slot_valid.push_back(1'b0);
            end
          end
        end
        next_row += length;
        if (length > layout.largest_chain) layout.largest_chain = length;
      end
      layout.index_pointer.push_back(chain_for[signature]);
      layout.index_length.push_back(chain_length_for[signature]);
      layout.index_valid.push_back(1'b1);
      chains++;
      chain_total += chain_length_for[signature];
    end
    layout.mean_chain = (chains == 0) ? 0.0 : real'(chain_total) / real'(chains);
    layout.rows_used = next_row - first_row;
    layout.rows_left = row_limit - next_row;
    filled = 0;
    foreach (layout.row_slot_valid[i]) filled += layout.row_slot_valid[i];
    layout.fill = (layout.rows_used == 0) ? 0.0 : real'(filled) / real'(layout.rows_used * SlotsPerRow);
    layout.replicas = 0;
    return layout;
  endfunction

  // Heavy routines behind static methods, which the simulator compiles once instead of inlining them
  // at every call site.
  class tb_lib;
    static function logic [RuleBits-1:0] image(tb_rule_t r, int tenant, bit valid);
      logic [383:0] packed_rule;
      packed_rule = tb_rule_pack(r, tenant, valid);
      return packed_rule[RuleBits-1:0];
    endfunction

    static function tb_rule_t blank_rule();
      return make_empty_rule();
    endfunction

    static function tb_key_t key_for_rule(tb_rule_t r, int seed);
      return tb_key_for_rule(r, seed);
    endfunction

    static function tb_key_t random_key(int seed);
      return tb_random_key(seed);
    endfunction

    static function tb_layout spread_layout(tb_rule_t rules[$], int position[16], int width, int base, int first_row,
                                            int row_limit, int spill_threshold);
      return tb_spread_layout(rules, position, width, base, first_row, row_limit, spill_threshold);
    endfunction

    static function void gen_cluster(int count, int cluster_size, int width, int seed, int first_index,
                                     ref tb_rule_t rules[$]);
      tb_gen_cluster(count, cluster_size, width, seed, first_index, rules);
    endfunction

    static function logic [127:0] random_address(int seed);
      longint unsigned state;
      state = tb_seed_state(seed, 23);
      return tb_random_address(state);
    endfunction

    static function tb_layout build(tb_rule_t rules[$], int width, int method, int base, int first_row, int row_limit,
                                    int spill_limit, int replication_threshold);
      return tb_build(rules, width, method, base, first_row, row_limit, spill_limit, replication_threshold);
    endfunction

    static function string response_name(logic [1:0] response);
      return (response == RespOkay) ? "OKAY" : (response == RespSlverr) ? "SLVERR" : $sformatf("%b", response);
    endfunction
    static function void beats_of(logic [HeaderBits-1:0] header, logic [RowBits-1:0] payload, int payload_bits,
                                  ref tb_beat_t beats[$]);
      split_beats(header, payload, payload_bits, beats);
    endfunction

    static function void gen_acl(int count, int seed, ref tb_rule_t rules[$]);
      tb_gen_acl(count, seed, rules);
    endfunction

    static function void gen_firewall(int count, int seed, ref tb_rule_t rules[$]);
      tb_gen_firewall(count, seed, rules);
    endfunction

    // CHECKS
    static function void fail(string message);
      tb_failures++;
      $error("%s", message);
      if (tb_failures > 30) $fatal(1, "TEST FAILED %s: too many failures", tb_test_name);
    endfunction

    static function void check(bit condition, string message);
      tb_checks++;
      if (!condition) fail(message);
    endfunction

    static function void check_write(int address, logic [31:0] data, logic [3:0] strobe, logic [1:0] expected,
                                     logic [1:0] response, bit ok);
      check(ok, $sformatf("AXI4-Lite write 0x%03h did not complete", address));
      if (ok)
        check(response === expected, $sformatf(
              "AXI4-Lite write 0x%03h data 0x%08h strobe %b: expected %s, seen %s",
              address,
              data,
              strobe,
              response_name(
                  expected
              ),
              response_name(
                  response
              )
              ));
    endfunction

    static function void check_read(int address, logic [1:0] expected, logic [1:0] response, bit ok);
      check(ok, $sformatf("AXI4-Lite read 0x%03h did not complete", address));
      if (ok)
        check(response === expected, $sformatf(
              "AXI4-Lite read 0x%03h: expected %s, seen %s", address, response_name(expected), response_name(response)
              ));
    endfunction

    static function void check_value(int address, logic [31:0] data, logic [31:0] value, logic [31:0] mask,
                                     string what);
      check((data & mask) === (value & mask), $sformatf(
            "%s (0x%03h): expected 0x%08h under mask 0x%08h, seen 0x%08h", what, address, value, mask, data));
    endfunction
  endclass

endpackage
