// MALFORMED UPDATE COMMANDS
tb_rule_t malformed_rules          [TenantCount][$];
int       malformed_case_count = 0;

function automatic tb_rule_t garbage_rule();
  tb_rule_t r;
  r = empty_rule();
  r.src_port_hi = 65535;
  r.dst_port_hi = 65535;
  r.proto_any = 1'b1;
  r.rule_priority = 4095;
  r.rule_index = 7777;
  r.action = 'hEE;
  return r;
endfunction

function automatic void garbage_row(int tenant, int row, ref tb_beat_t beats[$]);
  logic [RuleBits-1:0] image[SlotsPerRow];
  /*verilator unroll_disable*/
  for (int s = 0; s < SlotsPerRow; s++) image[s] = rule_image(garbage_rule(), tenant, 1'b1);
  row_write_beats(tenant, row, image, beats);
endfunction

// Sends one malformed command, then a FENCE that must go through, and checks the error bits, the
// drop count, the interrupt and that the lookups of tenants 0 and 1 still follow their rule lists.
task automatic malformed_case(tb_update_request request);
  logic [31:0] status;
  logic [31:0] count_before;
  logic [31:0] count_after;
  bit ok;
  malformed_case_count++;
  reg_write(RegErrStatus, 32'h7F);
  repeat (3) @(posedge clk);
  check(!irq, $sformatf("%s: irq still high after ERR_STATUS was cleared", request.name));
  reg_read(RegUpdateErrorCount, count_before);

  update_raw(request, ok);
  check(ok, $sformatf("%s: beats not taken", request.name));
  fence_barrier(0);

  reg_read(RegErrStatus, status);
  reg_read(RegUpdateErrorCount, count_after);
  judge_malformed(request, status, count_before, count_after);

  // write one to clear
  reg_write(RegErrStatus, {25'b0, status[6:0]});
  reg_expect(RegErrStatus, 32'h0, 32'h7F, $sformatf("%s: ERR_STATUS after clear", request.name));

  // nothing was written
  push_keys(0, malformed_rules[0], 40, 100);
  push_keys(1, malformed_rules[1], 40, 100);
  drain();
endtask

function automatic void judge_malformed(tb_update_request request, logic [31:0] status, logic [31:0] count_before,
                                        logic [31:0] count_after);
  if (request.exact)
    check(status[6:0] == request.expected, $sformatf(
          "%s: ERR_STATUS 0x%02h, expected 0x%02h", request.name, status[6:0], request.expected));
  else
    check((status[6:0] & request.expected) == request.expected, $sformatf(
          "%s: ERR_STATUS 0x%02h, expected bits 0x%02h set", request.name, status[6:0], request.expected));
  if (request.drops >= 0)
    check(count_after - count_before == request.drops, $sformatf(
          "%s: UPDATE_ERROR_COUNT went from %0d to %0d, %0d drop expected",
          request.name,
          count_before,
          count_after,
          request.drops
          ));
  else $display("%s: UPDATE_ERROR_COUNT went from %0d to %0d", request.name, count_before, count_after);
  check(irq, $sformatf("%s: irq low with ERR_STATUS 0x%02h and IRQ_ENABLE 0x7F", request.name, status[6:0]));
endfunction

// A case framed as a normal command.
function automatic void add_case(ref tb_update_request cases[$], input string name, input tb_beat_t beats[$],
                                 input int error_bit);
  tb_update_request request;
  request = new();
  request.name = name;
  request.frame(beats);
  request.expected = 7'(1 << error_bit);
  request.exact = 1'b1;
  request.drops = 1;
  cases.push_back(request);
endfunction

// A case with its own framing.
function automatic void add_framed_case(ref tb_update_request cases[$], input string name, input tb_beat_t beats[$],
                                        input bit user[$], input bit last[$], input int error_bit, input bit exact,
                                        input int drops);
  tb_update_request request;
  request = new();
  request.name = name;
  request.beats = beats;
  request.user = user;
  request.last = last;
  request.expected = 7'(1 << error_bit);
  request.exact = exact;
  request.drops = drops;
  cases.push_back(request);
endfunction

function automatic void malformed_cases(int row[2], int entry[2], ref tb_update_request cases[$]);
  tb_beat_t beats[$];
  tb_beat_t fence[$];
  bit user[$];
  bit last[$];
  int unknown_opcodes[4] = '{0, 7, 8, 15};
  logic [RuleBits-1:0] image[SlotsPerRow];

  // unknown opcodes
  foreach (unknown_opcodes[i]) begin
    command_beats(header_value(unknown_opcodes[i], 0), '0, 0, beats);
    add_case(cases, $sformatf("opcode %0d", unknown_opcodes[i]), beats, ErrOpcode);
  end
  // The beats behind an unknown opcode may be taken as stray beats (FRAMING) or as the tail of a
  // one-beat command without TLAST (LENGTH), so only OPCODE is required here.
  command_beats(header_value(9, 0), '0, 2 * BeatBits, beats);
  add_framed_case(cases, "opcode 9 over three beats", beats, '{1'b1, 1'b0, 1'b0}, '{1'b0, 1'b0, 1'b1}, ErrOpcode, 1'b0,
                  1);

  // wrong beat counts
  garbage_row(0, row[0], beats);
  beats = beats[0:3];
  add_framed_case(cases, "ROW_WRITE with TLAST on beat 4 of 7", beats, '{1'b1, 1'b0, 1'b0, 1'b0},
                  '{1'b0, 1'b0, 1'b0, 1'b1}, ErrLength, 1'b1, 1);
  garbage_row(0, row[0], beats);
  beats.push_back(beats[0]);
  user.delete();
  last.delete();
  foreach (beats[k]) begin
    user.push_back(k == 0);
    last.push_back(k == beats.size() - 1);
  end
  add_framed_case(cases, "ROW_WRITE without TLAST on its last beat", beats, user, last, ErrLength, 1'b1, 1);

  // TUSER inside a command starts the next one
  garbage_row(0, row[0], beats);
  beats = beats[0:2];
  control_beats(OpFence, 0, fence);
  beats.push_back(fence[0]);
  add_framed_case(cases, "ROW_WRITE cut by a FENCE with TUSER", beats, '{1'b1, 1'b0, 1'b0, 1'b1},
                  '{1'b0, 1'b0, 1'b0, 1'b1}, ErrLength, 1'b1, 1);

  // no TUSER on a first beat
  index_write_beats(0, entry[0], 0, 0, 1'b0, beats);
  // a run of stray beats is not a command, so its effect on UPDATE_ERROR_COUNT is only shown
  add_framed_case(cases, "INDEX_WRITE without TUSER", beats, '{1'b0}, '{1'b1}, ErrFraming, 1'b1, -1);
  garbage_row(0, row[0], beats);
  user.delete();
  last.delete();
  foreach (beats[k]) begin
    user.push_back(1'b0);
    last.push_back(k == beats.size() - 1);
  end
  add_framed_case(cases, "ROW_WRITE without TUSER", beats, user, last, ErrFraming, 1'b1, -1);

  // a one-beat command without TLAST, then stray beats up to TLAST
  index_write_beats(0, entry[0], 0, 0, 1'b0, beats);
  beats.push_back(beats[0]);
  beats.push_back(beats[0]);
  add_framed_case(cases, "INDEX_WRITE without TLAST and two beats to TLAST", beats, '{1'b1, 1'b0, 1'b0},
                  '{1'b0, 1'b0, 1'b1}, ErrLength, 1'b1, 1);

  // a command dropped for its length gets no further checks
  garbage_row(0, BUCKET_ROWS, beats);
  beats = beats[0:1];
  add_framed_case(cases, "ROW_WRITE at row BUCKET_ROWS with TLAST on beat 2", beats, '{1'b1, 1'b0}, '{1'b0, 1'b1},
                  ErrLength, 1'b1, 1);

  // every fault found is reported, and the command counts once
  /*verilator unroll_disable*/
  for (int s = 0; s < SlotsPerRow; s++) image[s] = rule_image(garbage_rule(), 0, 1'b1);
  image[1] = rule_image(garbage_rule(), 4, 1'b1);
  row_write_beats(0, BUCKET_ROWS, image, beats);
  add_case(cases, "ROW_WRITE at row BUCKET_ROWS with a tenant 4 rule", beats, ErrRange);
  cases[$].expected |= 7'(1 << ErrTenant);

  // rules of another tenant
  slot_write_beats(0, row[0], 0, rule_image(garbage_rule(), 1, 1'b1), beats);
  add_case(cases, "SLOT_WRITE of a tenant 1 rule for tenant 0", beats, ErrTenant);
  /*verilator unroll_disable*/
  for (int s = 0; s < SlotsPerRow; s++) image[s] = rule_image(garbage_rule(), 0, 1'b1);
  image[SlotsPerRow-1] = rule_image(empty_rule(), 3, 1'b0);
  row_write_beats(0, row[0], image, beats);
  add_case(cases, "ROW_WRITE with an invalid slot of tenant 3", beats, ErrTenant);
  spill_write_beats(0, 5, rule_image(garbage_rule(), 2, 1'b1), beats);
  add_case(cases, "SPILL_WRITE of a tenant 2 rule for tenant 0", beats, ErrTenant);

  // index addresses outside the tenant's regions
  index_write_beats(0, 5000, row[0], 1, 1'b1, beats);
  add_case(cases, "INDEX_WRITE outside every region", beats, ErrRegion);
  index_write_beats(0, 1024 + entry[1], 0, 0, 1'b0, beats);
  add_case(cases, "INDEX_WRITE into tenant 1's region", beats, ErrRegion);
  if (INDEX_DEPTH < 65536) begin
    index_write_beats(0, INDEX_DEPTH, row[0], 1, 1'b1, beats);
    add_case(cases, "INDEX_WRITE at INDEX_DEPTH", beats, ErrRegion);
  end

  // out of range
  garbage_row(0, BUCKET_ROWS, beats);
  add_case(cases, "ROW_WRITE at row BUCKET_ROWS", beats, ErrRange);
  garbage_row(0, 'hFFFF, beats);
  add_case(cases, "ROW_WRITE at row 0xFFFF", beats, ErrRange);
  if (SlotsPerRow < 8) begin
    slot_write_beats(0, row[0], SlotsPerRow, rule_image(garbage_rule(), 0, 1'b1), beats);
    add_case(cases, "SLOT_WRITE at slot 4", beats, ErrRange);
  end
  spill_write_beats(0, SpillCount, rule_image(garbage_rule(), 0, 1'b1), beats);
  add_case(cases, "SPILL_WRITE at entry 64", beats, ErrRange);
  spill_write_beats(0, 255, rule_image(garbage_rule(), 0, 1'b1), beats);
  add_case(cases, "SPILL_WRITE at entry 255", beats, ErrRange);
  index_write_beats(0, entry[0], row[0], 0, 1'b1, beats);
  add_case(cases, "INDEX_WRITE of length 0", beats, ErrRange);
  index_write_beats(0, entry[0], row[0], 5, 1'b1, beats);
  add_case(cases, "INDEX_WRITE of length 5", beats, ErrRange);
  index_write_beats(0, entry[0], BUCKET_ROWS - 1, 2, 1'b1, beats);
  add_case(cases, "INDEX_WRITE past the last row", beats, ErrRange);
endfunction

task automatic test_update_malformed();
  tb_layout layout[2];
  tb_update_request cases[$];
  int entry[2];
  int row[2];
  logic [31:0] done_before;
  logic [31:0] done_after;
  watchdog(3000000);
  reg_write(RegUpdateGap, 2);
  /*verilator unroll_disable*/
  for (int t = 0; t < 2; t++) begin
    layout[t] = cluster_layout(seed * 7 + t, 32, 10, t * 1024, t * 64, t * 1000, malformed_rules[t]);
    check(layout[t] != null, "cluster layout failed");
    if (layout[t] == null) return;
    load_tenant(t, layout[t], malformed_rules[t]);
    entry[t] = -1;
    foreach (layout[t].index_valid[e]) if (entry[t] < 0 && layout[t].index_valid[e]) entry[t] = e;
    row[t] = layout[t].index_pointer[entry[t]];
  end
  reg_write(RegIrqEnable, 32'h7F);
  u_update.gap_percent = 20;
  malformed_cases(row, entry, cases);

  foreach (cases[i]) begin
    bit cut_by_fence;
    cut_by_fence = cases[i].name == "ROW_WRITE cut by a FENCE with TUSER";
    if (cut_by_fence) reg_read(tenant_register(0, TenantDoneCount), done_before);
    malformed_case(cases[i]);
    if (cut_by_fence) begin
      reg_read(tenant_register(0, TenantDoneCount), done_after);
      check(done_after[15:0] == 16'(done_before[15:0] + 2), $sformatf(
            "FENCE that cut a command: fence count went from %0d to %0d, 2 fences expected",
            done_before[15:0],
            done_after[15:0]
            ));
    end
  end

  // both error counters
  reg_expect(RegLookupErrorCount, 0, '1, "LOOKUP_ERROR_COUNT");
  $display("update_malformed: %0d cases", malformed_case_count);
endtask

// REGISTER ERRORS
task automatic expect_slverr_write(int address, logic [31:0] data, string what);
  reg_write(address, data, RespSlverr);
endtask

task automatic test_register_errors();
  tb_rule_t rules[$];
  tb_rule_t chain[$];
  tb_rule_t none[$];
  tb_layout layout;
  tb_layout chain_layout;
  tb_layout moved;
  logic [31:0] data;
  logic [31:0] flip_before;
  int read_only[$];
  int unmapped[$];
  logic [3:0] strobes[4] = '{4'h0, 4'h1, 4'h7, 4'hE};
  int unaligned[4] = '{'h001, 'h006, 'h10A, 'h803};
  int bad_gaps[4] = '{0, 1, 65, 127};
  watchdog(3000000);
  reg_write(RegUpdateGap, 2);

  // read-only registers
  read_only = '{
      RegId,
      RegUpdateErrorCount,
      RegLookupErrorCount,
      RegFencePending,
      RegFlipPending,
      RegActiveEpoch,
      RegXoff,
      RegBucketRows,
      RegIndexDepth,
      tenant_register(3, TenantStatus),
      tenant_register(3, TenantDoneCount)
  };
  /*verilator unroll_disable*/
  for (int c = 0; c < CounterKinds; c++) begin
    read_only.push_back(counter_register(3, c, 1'b0));
    read_only.push_back(counter_register(3, c, 1'b1));
  end
  foreach (read_only[i]) expect_slverr_write(read_only[i], 32'hFFFF_FFFF, "read-only");
  reg_expect(RegId, {8'h01, 8'(VariantNumber), 16'hAC1D}, '1, "ID after a write");
  reg_expect(RegBucketRows, BUCKET_ROWS, '1, "BUCKET_ROWS after a write");
  reg_expect(RegIndexDepth, INDEX_DEPTH, '1, "INDEX_DEPTH after a write");
  reg_expect(RegActiveEpoch, 0, '1, "ACTIVE_EPOCH after a write");
  reg_expect(RegUpdateErrorCount, 0, '1, "UPDATE_ERROR_COUNT after a write");
  reg_expect(tenant_register(3, TenantDoneCount), 0, '1, "DONE_COUNT after a write");
  /*verilator unroll_disable*/
  for (int c = 0; c < CounterKinds; c++) reg_expect(counter_register(3, c, 1'b0), 0, '1, "counter after a write");

  // unmapped addresses
  unmapped = '{
      'h030,
      'h034,
      'h0FC,
      tenant_register(5, 'h38),
      tenant_register(5, 'h3C),
      'h500,
      'h6A0,
      'h7FC,
      CounterBlockBase + 2 * TenantBlockStride + 'h28,
      CounterBlockBase + 2 * TenantBlockStride + 'h3C,
      'hC00,
      'hFFC
  };
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], data, RespSlverr);
    check(data === 32'h0, $sformatf("unmapped read 0x%03h: RDATA 0x%08h, 0 expected", unmapped[i], data));
    expect_slverr_write(unmapped[i], 32'hFFFF_FFFF, "unmapped");
  end
  /*verilator unroll_disable*/
  for (int i = 0; i < $size(unaligned); i++) begin
    reg_read(unaligned[i], data, RespSlverr);
    check(data === 32'h0, $sformatf("unaligned read 0x%03h: RDATA 0x%08h, 0 expected", unaligned[i], data));
    expect_slverr_write(unaligned[i], 32'hFFFF_FFFF, "unaligned");
  end
  reg_expect(RegIrqEnable, 0, '1, "IRQ_ENABLE after unmapped writes");
  reg_expect(RegUpdateGap, 2, '1, "UPDATE_GAP after unaligned writes");

  // reserved bits are ignored on write and read as 0
  reg_write(RegUpdateGap, 32'hFFFF_FF85);
  reg_expect(RegUpdateGap, 5, '1, "UPDATE_GAP written with reserved bits set");
  reg_write(RegUpdateGap, 2);
  reg_write(RegIrqEnable, 32'hFFFF_FF80);
  reg_expect(RegIrqEnable, 0, '1, "IRQ_ENABLE written with only reserved bits set");
  reg_write(tenant_register(9, TenantConfig), 32'hABCD_03FE);
  reg_expect(tenant_register(9, TenantConfig), config_value(1'b0, 3), '1, "CONFIG written with reserved bits set");
  reg_write(tenant_register(9, TenantConfig), config_value(1'b0, DefaultWeight));
  reg_write(tenant_register(9, TenantBuffer), 32'hFF03_0418);
  reg_expect(tenant_register(9, TenantBuffer), buffer_value(DefaultLimit, DefaultReserve, DefaultXoffLevel), '1,
             "BUFFER written with reserved bits set");
  reg_expect(RegUpdateGap, 2, '1, "UPDATE_GAP after unmapped writes");

  // partial strobes
  /*verilator unroll_disable*/
  for (int i = 0; i < $size(strobes); i++) begin
    logic [3:0] strobe;
    strobe = strobes[i];
    reg_write_strobe(RegIrqEnable, 32'h7F, strobe, RespSlverr);
    reg_write_strobe(tenant_register(2, TenantBuffer), buffer_value(LimitMax, 5, 2), strobe, RespSlverr);
  end
  reg_expect(RegIrqEnable, 0, '1, "IRQ_ENABLE after partial-strobe writes");
  reg_expect(tenant_register(2, TenantBuffer), buffer_value(DefaultLimit, DefaultReserve, DefaultXoffLevel), '1,
             "BUFFER after partial-strobe writes");
  reg_write(RegIrqEnable, 32'h7F);
  reg_expect(RegIrqEnable, 32'h7F, '1, "IRQ_ENABLE");
  reg_write(RegIrqEnable, 32'h0);

  // update gap
  /*verilator unroll_disable*/
  for (int i = 0; i < $size(bad_gaps); i++) begin
    int gap;
    gap = bad_gaps[i];
    expect_slverr_write(RegUpdateGap, gap, "UPDATE_GAP");
    reg_expect(RegUpdateGap, 2, '1, $sformatf("UPDATE_GAP after writing %0d", gap));
  end
  reg_write(RegUpdateGap, 64);
  reg_expect(RegUpdateGap, 64, '1, "UPDATE_GAP");
  reg_write(RegUpdateGap, 2);

  // weight and enable
  expect_slverr_write(tenant_register(2, TenantConfig), config_value(1'b0, 0), "WEIGHT 0");
  expect_slverr_write(tenant_register(2, TenantConfig), config_value(1'b1, 3), "enable without a valid epoch set");
  reg_expect(tenant_register(2, TenantConfig), config_value(1'b0, DefaultWeight), 32'hFF01,
             "CONFIG after refused writes");
  reg_write(tenant_register(2, TenantConfig), config_value(1'b0, 255));
  reg_expect(tenant_register(2, TenantConfig), config_value(1'b0, 255), 32'hFF01, "CONFIG weight 255");
  reg_write(tenant_register(2, TenantConfig), config_value(1'b0, DefaultWeight));

  // buffer limits, one broken rule per write
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(3, 3, 1), "LIMIT 3");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(LimitMax + 1, 4, 3), "LIMIT 29");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(68, 4, 3), "LIMIT 68");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(255, 4, 3), "LIMIT 255");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(10, 3, 1), "RESERVE 3");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(10, 11, 1), "RESERVE above LIMIT");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(4, 5, 1), "LIMIT below RESERVE");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(24, 4, 4), "XOFF_LEVEL at RESERVE");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(24, 4, 10), "XOFF_LEVEL between RESERVE and LIMIT");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(24, 4, 24), "XOFF_LEVEL at LIMIT");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(4, 4, 4), "XOFF_LEVEL at both");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(24, 4, 69), "XOFF_LEVEL 69");
  expect_slverr_write(tenant_register(4, TenantBuffer), buffer_value(24, 4, 255), "XOFF_LEVEL 255");
  reg_expect(tenant_register(4, TenantBuffer), BufferResetValue, 32'hFFFFFF, "BUFFER after refused writes");

  // the edges of each range are taken
  reg_write(tenant_register(4, TenantBuffer), buffer_value(LimitMin, ReserveMin, ReserveMin - 1));
  reg_expect(tenant_register(4, TenantBuffer), buffer_value(LimitMin, ReserveMin, ReserveMin - 1), 32'hFFFFFF,
             "BUFFER at the lowest LIMIT and RESERVE");
  reg_write(tenant_register(4, TenantBuffer), buffer_value(LimitMax, ReserveMin, 0));
  reg_expect(tenant_register(4, TenantBuffer), buffer_value(LimitMax, ReserveMin, 0), 32'hFFFFFF,
             "BUFFER at LIMIT 28 and XOFF_LEVEL 0");
  reg_write(tenant_register(4, TenantBuffer), buffer_value(LimitMax, LimitMax, LimitMax - 1));
  reg_expect(tenant_register(4, TenantBuffer), buffer_value(LimitMax, LimitMax, LimitMax - 1), 32'hFFFFFF,
             "BUFFER with RESERVE 28 and XOFF_LEVEL 27");
  reg_write(tenant_register(4, TenantBuffer), BufferResetValue);

  // With every tenant idle the free shared entries are 116 less the reserves, and a raise may take
  // them less four. Tenants 0 to 14 go to RESERVE 7, a sum of 109 with 7 free.
  /*verilator unroll_disable*/
  for (int t = 0; t < TenantCount - 1; t++) reg_write(tenant_register(t, TenantBuffer), buffer_value(24, 7, 3));
  expect_slverr_write(tenant_register(15, TenantBuffer), buffer_value(24, 8, 3), "RESERVE raised by 4 with 7 free");
  reg_expect(tenant_register(15, TenantBuffer), BufferResetValue, 32'hFFFFFF, "BUFFER after a refused RESERVE");
  reg_write(tenant_register(15, TenantBuffer), buffer_value(24, 7, 3));
  reg_expect(tenant_register(15, TenantBuffer), buffer_value(24, 7, 3), 32'hFFFFFF, "BUFFER raised by 3 with 7 free");

  // reserves now sum to 112, so no raise is left, and a sum above 116 is refused as well
  expect_slverr_write(tenant_register(14, TenantBuffer), buffer_value(24, 8, 3), "RESERVE raised by 1 with 4 free");
  expect_slverr_write(tenant_register(13, TenantBuffer), buffer_value(24, 12, 3), "RESERVE sum 117");
  expect_slverr_write(tenant_register(12, TenantBuffer), buffer_value(LimitMax, LimitMax, 3), "RESERVE sum 133");
  reg_expect(tenant_register(14, TenantBuffer), buffer_value(24, 7, 3), 32'hFFFFFF, "BUFFER after a refused raise");
  reg_expect(tenant_register(13, TenantBuffer), buffer_value(24, 7, 3), 32'hFFFFFF, "BUFFER after a refused sum");
  reg_write(tenant_register(14, TenantBuffer), buffer_value(24, 5, 3));
  reg_write(tenant_register(15, TenantBuffer), buffer_value(24, 8, 3));
  reg_expect(tenant_register(15, TenantBuffer), buffer_value(24, 8, 3), 32'hFFFFFF, "BUFFER raised after a lower one");
  /*verilator unroll_disable*/
  for (int t = 0; t < TenantCount; t++) reg_write(tenant_register(t, TenantBuffer), BufferResetValue);

  // epoch sets of an enabled tenant
  layout = cluster_layout(seed, 24, 10, 0, 0, 0, rules);
  check(layout != null, "cluster layout failed");
  if (layout == null) return;
  load_tenant(0, layout, rules);
  expect_slverr_write(epoch_region_register(0, 0), region_value(0, 11, 1'b1), "active REGION of an enabled tenant");
  expect_slverr_write(epoch_select_register(0, 0, 0), 32'h0, "active SELECT of an enabled tenant");
  reg_expect(epoch_region_register(0, 0), region_value(0, 10, 1'b1), 32'h801F_FFFF,
             "active REGION after refused writes");
  reg_expect(epoch_select_register(0, 0, 0), select_value(layout.position, 0), '1,
             "active SELECT0 after a refused write");
  expect_slverr_write(epoch_region_register(0, 1), region_value(0, 10, 1'b1), "REGION over the active region");
  expect_slverr_write(epoch_region_register(0, 1), region_value(0, 12, 1'b1), "REGION around the active region");
  expect_slverr_write(epoch_region_register(0, 1), region_value(2048, 9, 1'b1), "REGION WIDTH 9");
  expect_slverr_write(epoch_region_register(0, 1), region_value(2048, 17, 1'b1), "REGION WIDTH 17");
  expect_slverr_write(epoch_region_register(0, 1), region_value(2048 + 512, 10, 1'b1), "REGION BASE not aligned");
  if (INDEX_DEPTH < 65536)
    expect_slverr_write(epoch_region_register(0, 1), region_value(INDEX_DEPTH, 10, 1'b1), "REGION past INDEX_DEPTH");
  reg_expect(epoch_region_register(0, 1), 0, 32'h801F_FFFF, "inactive REGION after refused writes");
  reg_write(epoch_region_register(0, 1), region_value(2048, 10, 1'b1));
  reg_expect(epoch_region_register(0, 1), region_value(2048, 10, 1'b1), 32'h801F_FFFF, "inactive REGION");
  if (PositionBits < 8) expect_slverr_write(epoch_select_register(0, 1, 2), 32'h0000_4000, "V4 SELECT above 63");
  reg_write(epoch_select_register(0, 1, 2), 32'h0102_0304);
  reg_expect(epoch_select_register(0, 1, 2), 32'h0102_0304, '1, "inactive SELECT2");

  // overlap with sets of other tenants, enabled or not, either epoch
  expect_slverr_write(epoch_region_register(5, 0), region_value(0, 10, 1'b1), "REGION over tenant 0's active set");
  expect_slverr_write(epoch_region_register(5, 0), region_value(2048, 11, 1'b1), "REGION over tenant 0's inactive set");
  expect_slverr_write(epoch_region_register(5, 1), region_value(0, 16, 1'b1), "REGION over the whole index");
  reg_write(epoch_region_register(5, 0), region_value(4096, 10, 1'b1));
  reg_write(epoch_region_register(5, 0), region_value(4096, 10, 1'b0));
  reg_write(epoch_region_register(0, 1), region_value(2048, 10, 1'b0));
  reg_expect(epoch_region_register(0, 1), region_value(2048, 10, 1'b0), 32'h8000_0000, "invalidated REGION");
  push_keys(0, rules, 100, 80);
  drain();

  // tenant 6 with four-pass keys at weight 1 behind disabled tenant 7 at weight 255
  /*verilator unroll_disable*/
  for (int k = 0; k < ChainLimit * SlotsPerRow; k++) begin
    tb_rule_t r;
    r = empty_rule();
    r.dst_len = AddressBits;
    r.dst_addr = 128'(k + 1);
    r.src_port_hi = 65535;
    r.dst_port_hi = 65535;
    r.proto_any = 1'b1;
    r.rule_priority = 100 + k;
    r.rule_index = 300 + k;
    r.action = k;
    chain.push_back(r);
  end
  chain_layout = new();
  chain_layout.width = 10;
  chain_layout.base = 6144;
  msb_positions(10, chain_layout.position);
  /*verilator unroll_disable*/
  for (int e = 0; e < 1024; e++) begin
    chain_layout.index_pointer.push_back(200);
    chain_layout.index_length.push_back(ChainLimit);
    chain_layout.index_valid.push_back(1'b1);
  end
  tb_sort_rules(chain);
  /*verilator unroll_disable*/
  for (int k = 0; k < ChainLimit; k++) begin
    chain_layout.row_number.push_back(200 + k);
    /*verilator unroll_disable*/
    for (int s = 0; s < SlotsPerRow; s++) begin
      chain_layout.row_slot.push_back(chain[k*SlotsPerRow+s]);
      chain_layout.row_slot_valid.push_back(1'b1);
    end
  end
  load_tenant(6, chain_layout, chain, 1'b1, 1);
  reg_write(tenant_register(7, TenantConfig), config_value(1'b0, 255));

  // the same chain under a second region for the flip
  moved = new();
  moved.width = 10;
  moved.base = 7168;
  moved.position = chain_layout.position;
  moved.index_pointer = chain_layout.index_pointer;
  moved.index_length = chain_layout.index_length;
  moved.index_valid = chain_layout.index_valid;
  program_epoch(6, 1, moved);
  write_region(6, moved);

  set_sources(1'b0, 0);
  /*verilator unroll_disable*/
  for (int i = 0; i < 6000; i++) push_key(7, tb_lib::random_key(int'(next_random())), 1 + random_below(3));
  /*verilator unroll_disable*/
  for (int i = 0; i < 40; i++) push_key(6, tb_lib::random_key(int'(next_random())), 0);
  repeat (400) @(posedge clk);

  // both tenants now hold entries
  expect_slverr_write(tenant_register(6, TenantBuffer), buffer_value(24, 5, 3), "RESERVE of a tenant holding keys");
  expect_slverr_write(epoch_region_register(7, 0), region_value(3072, 10, 1'b1),
                      "active REGION of a disabled tenant holding keys");
  reg_expect(tenant_register(6, TenantBuffer), buffer_value(DefaultLimit, DefaultReserve, DefaultXoffLevel), 32'hFFFFFF,
             "BUFFER after a refused RESERVE");
  reg_write(tenant_register(6, TenantBuffer), buffer_value(LimitMax, DefaultReserve, 2));
  reg_expect(tenant_register(6, TenantBuffer), buffer_value(LimitMax, DefaultReserve, 2), 32'hFFFFFF,
             "BUFFER LIMIT and XOFF_LEVEL changed while the tenant holds keys");

  // inactive set while a flip is pending; tenant 6 may have no key in flight at the moment the flip
  // arrives, so the flip is repeated until one stays pending across the write
  begin
    bit judged;
    int flips;
    judged = 1'b0;
    flips  = 0;
    /*verilator unroll_disable*/
    for (int attempt = 0; attempt < 10 && !judged; attempt++) begin
      logic [31:0] active;
      logic [31:0] pending_before;
      logic [31:0] pending_after;
      logic [31:0] status;
      logic [1:0] response;
      bit ok;
      int inactive;
      reg_read(RegActiveEpoch, active);
      inactive = active[6] ? 0 : 1;
      reg_read(tenant_register(6, TenantDoneCount), flip_before);
      send_control(OpEpochFlip, 6);
      flips++;

      // the command may still be staged, so wait for the pending bit or the flip itself
      begin
        longint start;
        start = cycle;
        do begin
          reg_read(RegFlipPending, pending_before);
          reg_read(tenant_register(6, TenantDoneCount), data);
        end while (!pending_before[6] && data[31:16] == flip_before[31:16] && cycle - start < 5000);
      end
      reg_read(tenant_register(6, TenantStatus), status);
      axil_write_raw(epoch_region_register(6, inactive), region_value(inactive != 0 ? 7168 : 6144, 10, 1'b1), 4'hF,
                     response, ok);
      reg_read(RegFlipPending, pending_after);
      $display("register_errors: EPOCH_FLIP attempt %0d, FLIP_PENDING[6] %b before and %b after the write (BRESP %b)",
               attempt, pending_before[6], pending_after[6], response);
      if (pending_before[6] && pending_after[6]) begin
        judged = 1'b1;
        check(status[1], "STATUS bit 1 low while FLIP_PENDING is set");
        check(ok && response == RespSlverr, $sformatf(
              "inactive REGION write while a flip is pending: BRESP %b", response));
        axil_write_raw(epoch_select_register(6, inactive, 0), select_value(moved.position, 0), 4'hF, response, ok);
        reg_read(RegFlipPending, pending_after);
        if (pending_after[6])
          check(ok && response == RespSlverr, $sformatf(
                "inactive SELECT write while a flip is pending: BRESP %b", response));
      end
      begin
        longint start;
        start = cycle;
        do
        reg_read(tenant_register(6, TenantDoneCount), data);
        while (data[31:16] == flip_before[31:16] && cycle - start < 400000);
        check(data[31:16] == 16'(flip_before[31:16] + 1), $sformatf(
              "flip count 0x%04h before, 0x%04h after", flip_before[31:16], data[31:16]));
      end
    end
    check(judged, "no EPOCH_FLIP stayed pending long enough to judge a write to the inactive set");

    // release the flood
    u_source1.clear();
    u_source2.clear();
    u_source3.clear();
    reg_expect(RegActiveEpoch, (flips % 2 != 0) ? 32'h40 : 32'h0, 32'hFFFF, "ACTIVE_EPOCH after the flips");
    reg_expect(RegFlipPending, 32'h0, 32'hFFFF, "FLIP_PENDING after the flips");
    reg_expect(tenant_register(6, TenantStatus), (flips % 2 != 0) ? 32'h4 : 32'h0, 32'h7, "STATUS after the flips");
    reg_expect(tenant_register(6, TenantDoneCount), 32'(flips) << 16, 32'hFFFF_0000, "flip count");
  end
  drain(600000);
endtask

// RESET UNDER TRAFFIC
longint first_accept[string];
longint reset_release_cycle = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if ((|(key_tvalid & key_tready)) && !first_accept.exists("key")) first_accept["key"] = cycle;
    if (update_tvalid && update_tready && !first_accept.exists("update")) first_accept["update"] = cycle;
    if (s_axil_awvalid && s_axil_awready && !first_accept.exists("aw")) first_accept["aw"] = cycle;
    if (s_axil_wvalid && s_axil_wready && !first_accept.exists("w")) first_accept["w"] = cycle;
    if (s_axil_arvalid && s_axil_arready && !first_accept.exists("ar")) first_accept["ar"] = cycle;
  end
end

// Checks registers against their reset values.
task automatic check_reset_values(string when);
  reg_expect(RegId, {8'h01, 8'(VariantNumber), 16'hAC1D}, '1, {when, ": ID"});
  reg_expect(RegUpdateGap, DefaultUpdateGap, '1, {when, ": UPDATE_GAP"});
  reg_expect(RegErrStatus, 0, 32'h7F, {when, ": ERR_STATUS"});
  reg_expect(RegIrqEnable, 0, '1, {when, ": IRQ_ENABLE"});
  reg_expect(RegUpdateErrorCount, 0, '1, {when, ": UPDATE_ERROR_COUNT"});
  reg_expect(RegLookupErrorCount, 0, '1, {when, ": LOOKUP_ERROR_COUNT"});
  reg_expect(RegFencePending, 0, 32'hFFFF, {when, ": FENCE_PENDING"});
  reg_expect(RegFlipPending, 0, 32'hFFFF, {when, ": FLIP_PENDING"});
  reg_expect(RegActiveEpoch, 0, 32'hFFFF, {when, ": ACTIVE_EPOCH"});
  reg_expect(RegXoff, 0, 32'hFFFF, {when, ": XOFF"});
  reg_expect(RegBucketRows, BUCKET_ROWS, '1, {when, ": BUCKET_ROWS"});
  reg_expect(RegIndexDepth, INDEX_DEPTH, '1, {when, ": INDEX_DEPTH"});
  /*verilator unroll_disable*/
  for (int t = 0; t < TenantCount; t++) begin
    reg_expect(tenant_register(t, TenantConfig), config_value(1'b0, DefaultWeight), 32'hFF01, $sformatf(
               "%s: tenant %0d CONFIG", when, t));
    reg_expect(tenant_register(t, TenantBuffer), BufferResetValue, '1, $sformatf("%s: tenant %0d BUFFER", when, t));
    reg_expect(tenant_register(t, TenantStatus), 0, 32'h7, $sformatf("%s: tenant %0d STATUS", when, t));
    reg_expect(tenant_register(t, TenantDoneCount), 0, '1, $sformatf("%s: tenant %0d DONE_COUNT", when, t));
    reg_expect(epoch_region_register(t, 0), 0, 32'h801F_FFFF, $sformatf("%s: tenant %0d EPOCH0_REGION", when, t));
    reg_expect(epoch_region_register(t, 1), 0, 32'h801F_FFFF, $sformatf("%s: tenant %0d EPOCH1_REGION", when, t));
    /*verilator unroll_disable*/
    for (int c = 0; c < CounterKinds; c++) begin
      reg_expect(counter_register(t, c, 1'b0), 0, '1, $sformatf("%s: tenant %0d counter %0d", when, t, c));
      reg_expect(counter_register(t, c, 1'b1), 0, 32'hFFFF, $sformatf("%s: tenant %0d counter %0d high", when, t, c));
    end
  end
  check(key_xoff === '0, $sformatf("%s: key_xoff %04h", when, key_xoff));
  check(irq === 1'b0, $sformatf("%s: irq %b", when, irq));
endtask

task automatic test_reset_values();
  tb_rule_t rules[$];
  tb_rule_t none[$];
  tb_layout layout;
  watchdog(1000000);
  check_reset_values("after the first reset");
  /*verilator unroll_disable*/
  for (int t = 0; t < TenantCount; t++) push_keys(t, none, 8, 0);
  drain();
  check(status_total(StatusDisabled) == u_scoreboard.results, "keys before any load must all be DISABLED");

  // dirty the registers, reset again
  reg_write(RegUpdateGap, 5);
  reg_write(RegIrqEnable, 32'h7F);
  layout = cluster_layout(seed, 24, 10, 0, 0, 0, rules);
  check(layout != null, "cluster layout failed");
  if (layout == null) return;
  reg_write(tenant_register(3, TenantBuffer), buffer_value(LimitMax, 6, 3));
  load_tenant(0, layout, rules, 1'b1, 9);
  push_keys(0, rules, 200, 80);
  drain();
  apply_reset(3);
  check_reset_values("after the second reset");

  // the index and rows survive reset, the configuration does not
  push_keys(0, rules, 40, 80);
  drain();
  program_epoch(0, 0, layout);
  enable_tenant(0, rules);
  push_keys(0, rules, 300, 80);
  drain();
  check_counters(0, 1'b0);
endtask

task automatic test_reset_traffic();
  tb_rule_t rules[2][$];
  tb_layout layout[2];
  bit background;
  int entry0;
  string first_ports[5] = '{"key", "update", "aw", "w", "ar"};
  watchdog(3000000);
  reg_write(RegUpdateGap, 2);
  /*verilator unroll_disable*/
  for (int t = 0; t < 2; t++) begin
    layout[t] = cluster_layout(seed * 3 + t, 32, 10, t * 1024, t * 64, t * 1000, rules[t]);
    check(layout[t] != null, "cluster layout failed");
    if (layout[t] == null) return;
    load_tenant(t, layout[t], rules[t]);
  end
  entry0 = -1;
  foreach (layout[0].index_valid[e]) if (entry0 < 0 && layout[0].index_valid[e]) entry0 = e;

  for (int round = 0; round < 3; round++) begin
    tb_update_request request;
    int hold;
    bit ok;
    logic [1:0] response;
    logic [31:0] data;
    tb_beat_t beats[$];
    $display("reset_traffic: round %0d", round);
    u_sink.ready_percent = (round == 1) ? 0 : 60;
    u_sink.stall = (round == 1);
    set_sources(1'b1, 10);
    push_keys(0, rules[0], 300, 80);
    push_keys(1, rules[1], 300, 80);

    // writes that leave every structure as it was, cut anywhere by the reset
    background = 1'b1;
    fork
      begin
        int k;
        k = 0;
        while (background && rst_n) begin
          logic [RuleBits-1:0] image[SlotsPerRow];
          int slot_row;
          slot_row = layout[0].index_pointer[entry0];
          /*verilator unroll_disable*/
          for (int s = 0; s < SlotsPerRow; s++)
          image[s] = rule_image(layout[0].row_slot[s], 0, layout[0].row_slot_valid[s]);
          if (k % 2 == 0) row_write_beats(0, layout[0].row_number[0], image, beats);
          else index_write_beats(0, entry0, slot_row, layout[0].index_length[entry0], 1'b1, beats);
          request = new();
          request.frame(beats);
          update_raw(request, ok);
          k++;
        end
      end
      begin
        while (background && rst_n) begin
          axil_read_raw(RegId, data, response, ok);
          if (ok) check(data == {8'h01, 8'(VariantNumber), 16'hAC1D}, "ID read under traffic");
          axil_write_raw(RegIrqEnable, 32'h0, 4'hF, response, ok);
        end
      end
      begin
        repeat (200 + random_below(500)) @(posedge clk);
        background = 1'b0;

        // reset in mid-traffic
        @(negedge clk);
        rst_n = 1'b0;
        hold  = (round == 2) ? 1 : 3;
        repeat (hold) @(negedge clk);
      end
    join
    u_sink.stall = 1'b0;
    u_sink.ready_percent = 100;
    first_accept.delete();
    u_axil.delay_limit   = 0;
    u_update.gap_percent = 0;

    // keys queued at release, because the round may have sent all of its own
    push_keys(0, rules[0], 8, 80);
    push_keys(1, rules[1], 8, 80);
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;

    // a transfer offered on every port from the first cycle
    fork
      begin
        axil_write_raw(RegIrqEnable, 32'h7F, 4'hF, response, ok);
        check(ok && response == RespOkay, "IRQ_ENABLE write in the first cycle after reset");
      end
      begin
        axil_read_raw(RegId, data, response, ok);
        check(ok && response == RespOkay && data == {8'h01, 8'(VariantNumber), 16'hAC1D}, $sformatf(
              "ID read in the first cycle after reset: 0x%08h", data));
      end
      begin
        control_beats(OpFence, 1, beats);
        request = new();
        request.frame(beats);
        update_raw(request, ok);
        check(ok, "FENCE in the first cycle after reset");
      end
    join
    repeat (40) @(posedge clk);
    foreach (first_accept[port])
    $display(
        "reset_traffic: first %s handshake on rising edge %0d after rst_n rose",
        port,
        first_accept[port] - reset_release_cycle + 1
    );
    foreach (first_ports[p]) begin
      longint edge_number;
      edge_number = first_accept.exists(first_ports[p]) ? first_accept[first_ports[p]] - reset_release_cycle + 1 : -1;
      check(edge_number == longint'(ResetSyncEdges) + 1, $sformatf(
            "%s port: a transfer offered since rst_n rose was taken on rising edge %0d, not %0d",
            first_ports[p],
            edge_number,
            ResetSyncEdges + 1
            ));
    end
    reg_expect(RegIrqEnable, 32'h7F, '1, "IRQ_ENABLE written in the first cycle");
    reg_expect(tenant_register(1, TenantDoneCount), 1, 32'hFFFF, "FENCE sent in the first cycle");

    // beats left over from a cut command are framing errors
    index_write_beats(0, entry0, 0, 0, 1'b0, beats);
    request = new();
    request.frame(beats);
    request.user[0] = 1'b0;
    update_raw(request, ok);
    fence_barrier(0);
    reg_expect(RegErrStatus, 32'(1 << ErrFraming), 32'h7F, "ERR_STATUS after a beat without TUSER");
    check(irq, "irq low after a framing error with IRQ_ENABLE set");
    reg_write(RegErrStatus, 32'h7F);
    reg_write(RegIrqEnable, 32'h0);

    // keys left in the sources answer DISABLED, then tenant 0 returns over its kept RAM
    drain(400000);
    program_epoch(0, 0, layout[0]);
    enable_tenant(0, rules[0]);
    program_epoch(1, 0, layout[1]);
    enable_tenant(1, rules[1]);
    push_keys(0, rules[0], 150, 80);
    push_keys(1, rules[1], 150, 80);
    drain(400000);
  end
  check_counters(0, 1'b0);
endtask

// ERROR RESULTS
// A flip onto an epoch set that is not valid leaves an enabled tenant whose keys all return ERROR.
task automatic test_lookup_error();
  tb_rule_t rules[$];
  tb_layout layout;
  tb_layout second;
  logic [31:0] data;
  logic [31:0] done_before;
  longint errors_seen;
  watchdog(1000000);
  reg_write(RegUpdateGap, 2);
  reg_write(RegIrqEnable, 32'(1 << ErrLookup));
  layout = cluster_layout(seed, 32, 10, 0, 0, 0, rules);
  check(layout != null, "cluster layout failed");
  if (layout == null) return;
  load_tenant(0, layout, rules);
  push_keys(0, rules, 200, 80);
  drain();
  check(!irq, "irq high before any ERROR result");

  // flip onto the empty epoch 1
  reg_read(tenant_register(0, TenantDoneCount), done_before);
  u_scoreboard.open_version(0, 1'b1, rules, 1'b1);
  send_control(OpEpochFlip, 0);
  begin
    longint start;
    start = cycle;
    do
    reg_read(tenant_register(0, TenantDoneCount), data);
    while (data[31:16] == done_before[31:16] && cycle - start < 20000);
    check(data[31:16] == 16'(done_before[31:16] + 1), "EPOCH_FLIP onto an invalid set did not complete");
  end
  u_scoreboard.settle(0);
  push_keys(0, rules, 200, 80);
  drain();
  errors_seen = u_scoreboard.status_count[0][StatusError];
  check(errors_seen == 200, $sformatf("%0d ERROR results after the flip, 200 expected", errors_seen));
  repeat (4) @(posedge clk);
  reg_expect(RegErrStatus, 32'(1 << ErrLookup), 32'h7F, "ERR_STATUS after ERROR results");
  reg_expect(RegLookupErrorCount, 32'(errors_seen), '1, "LOOKUP_ERROR_COUNT");
  check(irq, "irq low with ERR_STATUS.LOOKUP set and enabled");
  reg_write(RegErrStatus, 32'(1 << ErrLookup));
  repeat (3) @(posedge clk);
  check(!irq, "irq high after ERR_STATUS was cleared");

  // repair: disable, fill epoch 1 in the same rows, enable
  disable_tenant(0);
  push_keys(0, rules, 50, 80);
  drain();
  second = new();
  second.width = 10;
  second.base = 2048;
  second.position = layout.position;
  second.index_pointer = layout.index_pointer;
  second.index_length = layout.index_length;
  second.index_valid = layout.index_valid;
  program_epoch(0, 1, second);
  write_region(0, second);
  fence_barrier(0);
  enable_tenant(0, rules);
  push_keys(0, rules, 300, 80);
  drain();
  reg_expect(RegLookupErrorCount, 32'(errors_seen), '1, "LOOKUP_ERROR_COUNT after the repair");
  check_counters(0, 1'b0);
endtask
