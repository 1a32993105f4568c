/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_ct_model_selftest;
  import pac_ct_tb_pkg::*;

  logic [31:0] words[11];
  int unsigned random_state = 32'h1;
  int seed = 1;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic logic [127:0] random_address();
    logic [127:0] a;
    a = {next_random(), next_random(), next_random(), next_random()};
    if (AddrBits == 32) a[127:32] = '0;
    return a;
  endfunction

  // RSS KEY
  // The 40-byte key and the IPv4 vectors of the common RSS verification suite.
  task automatic check_rss();
    logic [31:0] rss[11];
    logic [351:0] data;
    logic [31:0] expected[4];
    logic [95:0] input_bits[4];
    int widths[4];
    rss = '{32'h6d5a56da, 32'h255b0ec2, 32'h4167253d, 32'h43a38fb0, 32'hd0ca2bcb, 32'hae7b30b4, 32'h77cb2da3,
            32'h8030f20c, 32'h6a42b73b, 32'hbeac01fa, 32'h0};
    input_bits[0] = {8'd66, 8'd9, 8'd149, 8'd187, 8'd161, 8'd142, 8'd100, 8'd80, 16'd2794, 16'd1766};
    input_bits[1] = {32'b0, 8'd66, 8'd9, 8'd149, 8'd187, 8'd161, 8'd142, 8'd100, 8'd80};
    input_bits[2] = {8'd199, 8'd92, 8'd111, 8'd2, 8'd65, 8'd69, 8'd140, 8'd83, 16'd14230, 16'd4739};
    input_bits[3] = {32'b0, 8'd199, 8'd92, 8'd111, 8'd2, 8'd65, 8'd69, 8'd140, 8'd83};
    widths = '{96, 64, 96, 64};
    expected = '{32'h51ccc178, 32'h323e8fc2, 32'hc626b0ea, 32'hd718262a};
    for (int v = 0; v < 4; v++) begin
      data = '0;
      data[95:0] = input_bits[v];
      ct_check(toeplitz(rss, 10, data, widths[v]) == expected[v], $sformatf(
               "RSS vector %0d: window form 0x%08h, expected 0x%08h", v, toeplitz(rss, 10, data, widths[v]),
               expected[v]));
      ct_check(toeplitz_serial(rss, 10, data, widths[v]) == expected[v], $sformatf(
               "RSS vector %0d: serial form 0x%08h, expected 0x%08h", v, toeplitz_serial(rss, 10, data, widths[v]),
               expected[v]));
    end
  endtask

  // HAND-WORKED HASHES
  task automatic check_hand_hashes();
    logic [351:0] data;
    canon_t c;
    bit lo;
    foreach (words[i]) words[i] = '0;
    words[0] = 32'h8000_0000;
    words[1] = 32'h8000_0000;
    // d[0] alone picks k[0..31]
    data = '0;
    data[CanonBits-1] = 1'b1;
    ct_check(toeplitz(words, HashWords, data, CanonBits) == 32'h8000_0000, "d[0] alone: W(0) expected 0x80000000");
    // d[1] alone picks k[1..32], whose last bit is bit 31 of word 1
    data = '0;
    data[CanonBits-2] = 1'b1;
    ct_check(toeplitz(words, HashWords, data, CanonBits) == 32'h0000_0001, "d[1] alone: W(1) expected 0x00000001");
    // d[0] and d[1] together
    data[CanonBits-1] = 1'b1;
    ct_check(toeplitz(words, HashWords, data, CanonBits) == 32'h8000_0001, "d[0] and d[1]: expected 0x80000001");
    // the last data bit takes k[N-1..N+30]
    foreach (words[i]) words[i] = '0;
    words[(CanonBits-1)/32] = 32'h1 << (31 - (CanonBits - 1) % 32);
    data = '0;
    data[0] = 1'b1;
    ct_check(toeplitz(words, HashWords, data, CanonBits) == 32'h8000_0000, "d[N-1] alone: expected 0x80000000");

    // canonical keys worked outside the simulator with the RSS key words
    words = '{32'h6d5a56da, 32'h255b0ec2, 32'h4167253d, 32'h43a38fb0, 32'hd0ca2bcb, 32'hae7b30b4, 32'h77cb2da3,
              32'h8030f20c, 32'h6a42b73b, 32'hbeac01fa, 32'h12345678};
`ifdef PAC_V6
    c = canon_of(3, 6, 128'h20010db8000000000000000000000001, 1234, 128'h20010db8000000000000000000000002, 80, lo);
    ct_check(lo && c == 300'h30620010db800000000000000000000000104d220010db80000000000000000000000020050,
             $sformatf("canonical key 0x%0h", c));
    data = '0;
    data[CanonBits-1:0] = c;
    ct_check(toeplitz(words, HashWords, data, CanonBits) == 32'hbd7e99d4, "V6 canonical hash 1");
    c = canon_of(15, 17, 128'hfe800000000000000000000000001234, 53, 128'h20014860486000000000000000008888, 5353, lo);
    ct_check(!lo, "V6 second key: the destination is the low endpoint");
    data[CanonBits-1:0] = c;
    ct_check(toeplitz(words, HashWords, data, CanonBits) == 32'h096bdf92, "V6 canonical hash 2");
    c = canon_of(0, 6, 128'h20010db8000000000000000000000002, 80, 128'h20010db8000000000000000000000001, 1234, lo);
    data[CanonBits-1:0] = c;
    ct_check(!lo && toeplitz(words, HashWords, data, CanonBits) == 32'h62c5746d, "V6 canonical hash 3");
`else
    c = canon_of(3, 6, 32'h0a000001, 1234, 32'h0a000002, 80, lo);
    ct_check(lo && c == 108'h3060a00000104d20a0000020050, $sformatf("canonical key 0x%0h", c));
    data = '0;
    data[CanonBits-1:0] = c;
    ct_check(toeplitz(words, HashWords, data, CanonBits) == 32'h82071580, "V4 canonical hash 1");
    c = canon_of(15, 17, 32'hc0a80101, 53, 32'h08080808, 5353, lo);
    ct_check(!lo, "V4 second key: the destination is the low endpoint");
    data[CanonBits-1:0] = c;
    ct_check(toeplitz(words, HashWords, data, CanonBits) == 32'hce24e23e, "V4 canonical hash 2");
    c = canon_of(0, 6, 32'h0a000002, 80, 32'h0a000001, 1234, lo);
    data[CanonBits-1:0] = c;
    ct_check(!lo && toeplitz(words, HashWords, data, CanonBits) == 32'h5dbcf839, "V4 canonical hash 3");
`endif
  endtask

  // Window and serial forms on random keys and data.
  task automatic check_random_hashes(int rounds);
    logic [351:0] data;
    for (int r = 0; r < rounds; r++) begin
      foreach (words[i]) words[i] = next_random();
      data = '0;
      for (int b = 0; b < CanonBits; b++) data[b] = next_random() % 2;
      ct_check(toeplitz(words, HashWords, data, CanonBits) == toeplitz_serial(words, HashWords, data, CanonBits),
               $sformatf("round %0d: the two hash forms differ", r));
      // linearity: h(a ^ b) == h(a) ^ h(b)
      begin
        logic [351:0] other;
        other = '0;
        for (int b = 0; b < CanonBits; b++) other[b] = next_random() % 2;
        ct_check(toeplitz(words, HashWords, data ^ other, CanonBits) ==
                     (toeplitz(words, HashWords, data, CanonBits) ^ toeplitz(words, HashWords, other, CanonBits)),
                 $sformatf("round %0d: the hash is not linear", r));
      end
    end
  endtask

  // CANONICAL KEY
  task automatic check_canonical(int rounds);
    for (int r = 0; r < rounds; r++) begin
      logic [127:0] a;
      logic [127:0] b;
      int pa;
      int pb;
      bit lo_ab;
      bit lo_ba;
      canon_t c_ab;
      canon_t c_ba;
      a = random_address();
      b = (r % 4 == 0) ? a : random_address();
      pa = next_random() % 65536;
      pb = (r % 8 == 0) ? pa : next_random() % 65536;
      c_ab = canon_of(r % 16, 6, a, pa, b, pb, lo_ab);
      c_ba = canon_of(r % 16, 6, b, pb, a, pa, lo_ba);
      ct_check(c_ab == c_ba, $sformatf("round %0d: both directions must give one canonical key", r));
      if (a == b && pa == pb) ct_check(lo_ab && lo_ba, "equal endpoints: the source is the low one");
      else ct_check(lo_ab != lo_ba, $sformatf("round %0d: exactly one direction has its source low", r));
      ct_check(c_ab[CanonBits-1-:4] == r % 16 && c_ab[CanonBits-5-:8] == 6, "tenant and protocol on top");
    end
  endtask

  // TCP TABLE
  // Columns: RST, SYNACK, SYN, FIN, ACK, NONE, each original then reply. -1 is INVALID.
  task automatic check_tcp_table();
    int table_rows[8][12];
    table_rows[StSynSent] = '{7, 7, -1, 1, 0, -1, -1, -1, -1, -1, -1, -1};
    table_rows[StSynRecv] = '{7, 7, -1, 1, -1, -1, 3, -1, 2, -1, -1, -1};
    table_rows[StEstablished] = '{7, 7, -1, -1, -1, -1, 3, 4, 2, 2, -1, -1};
    table_rows[StFinWait] = '{7, 7, -1, -1, -1, -1, 3, 5, 3, 3, -1, -1};
    table_rows[StCloseWait] = '{7, 7, -1, -1, -1, -1, 5, 4, 4, 4, -1, -1};
    table_rows[StLastAck] = '{7, 7, -1, -1, -1, -1, 5, 5, 6, 6, -1, -1};
    table_rows[StTimeWait] = '{7, 7, -1, -1, 0, -1, 6, 6, 6, 6, -1, -1};
    table_rows[StClose] = '{7, 7, -1, -1, 0, -1, -1, -1, -1, -1, -1, -1};
    for (int s = 0; s < 8; s++)
    for (int col = 0; col < 12; col++)
    ct_check(tcp_next(s, col / 2, col % 2) == table_rows[s][col], $sformatf(
             "TCP table %s class %0d %s: model %0d, table %0d", state_name(s), col / 2, col % 2 ? "R" : "O",
             tcp_next(s, col / 2, col % 2), table_rows[s][col]));
    // class order
    ct_check(tcp_class(FlagRst | FlagSyn | FlagAck | FlagFin) == ClsRst, "RST wins");
    ct_check(tcp_class(FlagSyn | FlagAck | FlagFin) == ClsSynAck, "SYNACK before SYN and FIN");
    ct_check(tcp_class(FlagSyn | FlagFin) == ClsSyn, "SYN before FIN");
    ct_check(tcp_class(FlagFin | FlagAck) == ClsFin, "FIN before ACK");
    ct_check(tcp_class(FlagAck | 'hE8) == ClsAck, "other flags ignored");
    ct_check(tcp_class('hE8) == ClsNone, "no known flag");
    for (int cls = 0; cls < 6; cls++) ct_check(tcp_class(class_flags(cls)) == cls, "flags of a class");
  endtask

  // KEY AND EVENT PACKING
  task automatic check_packing(int rounds);
    for (int r = 0; r < rounds; r++) begin
      ct_key_t k;
      ct_key_t back;
      logic [KeyBits-1:0] v;
      k.tenant = next_random() % 16;
      k.protocol = next_random() % 256;
      k.src_addr = random_address();
      k.dst_addr = random_address();
      k.src_port = next_random() % 65536;
      k.dst_port = next_random() % 65536;
      k.flags = next_random() % 256;
      k.create = next_random() % 2;
      k.tag = next_random() % 65536;
      v = key_pack(k, next_random());
      back = key_unpack(v);
      ct_check(back == k, $sformatf("round %0d: key unpack differs", r));
      ct_check(v[KeyCreateBit] == k.create && v[KeyTagLsb+:16] == k.tag[15:0], "create and tag bits");
    end
`ifdef PAC_V6
    ct_check(KeyCreateBit == 308 && KeyTagLsb == 309 && KeyFlagsLsb == 300 && EventCauseLsb == 304, "V6 key layout");
`else
    ct_check(KeyCreateBit == 116 && KeyTagLsb == 117 && KeyFlagsLsb == 108 && EventCauseLsb == 112, "V4 key layout");
`endif
  endtask

  // MODEL SCENARIOS
  function automatic ct_key_t make_key(int tenant, int protocol, logic [127:0] sa, int sp, logic [127:0] da, int dp,
                                       int flags, bit create);
    ct_key_t k;
    k.tenant = tenant;
    k.protocol = protocol;
    k.src_addr = sa;
    k.dst_addr = da;
    k.src_port = sp;
    k.dst_port = dp;
    k.flags = flags;
    k.create = create;
    k.tag = 0;
    return k;
  endfunction

  task automatic expect_key(ct_model m, ct_key_t k, longint edge_number, int status, int state, int reply,
                            string what);
    logic [31:0] r;
    int failures_before;
    r = result_word(status, state, reply, k.tenant, k.tag);
    failures_before = ct_failures;
    void'(m.key_result(k, edge_number, edge_number + 10, r, what));
    ct_check(ct_failures == failures_before, $sformatf("%s: the model refused its own expectation", what));
  endtask

  task automatic expect_outcomes(ct_model m, ct_key_t k, longint edge_number, string expected, string what);
    ct_outcome_t list[$];
    canon_t c;
    bit lo;
    c = key_canon(k, lo);
    m.key_outcomes(k, c, lo, m.tick_at(edge_number), m.tick_at(edge_number + 10), edge_number, m.epoch[k.tenant],
                   list);
    ct_check(m.outcomes_text(list) == expected, $sformatf("%s: outcomes %s, expected %s", what, m.outcomes_text(list),
                                                         expected));
  endtask

  task automatic check_model();
    ct_model m;
    ct_key_t syn;
    ct_key_t synack;
    ct_key_t ack;
    ct_key_t udp;
    ct_key_t udp_back;
    longint e;
    m = new(1024);
    syn = make_key(2, 6, 32'h0a000009, 40000, 32'h0a000001, 443, FlagSyn, 1'b1);
    synack = make_key(2, 6, 32'h0a000001, 443, 32'h0a000009, 40000, FlagSyn | FlagAck, 1'b0);
    ack = make_key(2, 6, 32'h0a000009, 40000, 32'h0a000001, 443, FlagAck, 1'b0);
    udp = make_key(5, 17, 32'h0a000003, 53, 32'h0a000004, 5353, 'hFF, 1'b1);
    udp_back = make_key(5, 17, 32'h0a000004, 5353, 32'h0a000003, 53, 0, 1'b0);
    for (e = 1; e < 100; e++) m.clock(e);

    // the originator is the high endpoint here, so its packets go in the original direction
    expect_outcomes(m, ack, 100, "MISS NONE reply 0", "ACK without a connection");
    syn.create = 1'b0;
    expect_outcomes(m, syn, 100, "MISS NONE reply 0", "SYN without create");
    syn.create = 1'b1;
    expect_outcomes(m, synack, 100, "MISS NONE reply 0", "SYNACK without create");
    synack.create = 1'b1;
    expect_outcomes(m, synack, 100, "INVALID NONE reply 0", "SYNACK with create");
    synack.create = 1'b0;
    expect_key(m, syn, 100, StatusNew, StSynSent, 0, "SYN opens");
    expect_key(m, syn, 101, StatusHit, StSynSent, 0, "second SYN");
    expect_outcomes(m, ack, 102, "INVALID SYN_SENT reply 0", "ACK in SYN_SENT");
    expect_key(m, synack, 102, StatusHit, StSynRecv, 1, "SYNACK reply");
    expect_key(m, ack, 103, StatusHit, StEstablished, 0, "ACK original");
    ct_check(m.count[2] == 1 && m.entries.size() == 1, "one connection counted");

    // other protocols: flags ignored, reply turns UNREPLIED into REPLIED
    expect_key(m, udp, 104, StatusNew, StUnreplied, 0, "UDP opens");
    expect_key(m, udp, 105, StatusHit, StUnreplied, 0, "UDP original keeps UNREPLIED");
    expect_key(m, udp_back, 106, StatusHit, StReplied, 1, "UDP reply");
    expect_key(m, udp, 107, StatusHit, StReplied, 0, "REPLIED stays");

    // limit: a tenant at its limit gets LIMIT for a new key, not for a live one
    m.limit[5] = 1;
    begin
      ct_key_t other;
      other = make_key(5, 17, 32'h0a000003, 54, 32'h0a000004, 5353, 0, 1'b1);
      expect_outcomes(m, other, 108, "LIMIT NONE reply 0", "create at the limit");
      expect_outcomes(m, udp, 108, "HIT REPLIED reply 0", "live key at the limit");
    end
    m.limit[5] = m.capacity;

    // aging: enable the mirror at one tick per 4 cycles, UNREPLIED times out after 3 ticks
    m.write_accepted(RegTickCycles, 4, 200);
    m.write_accepted(RegTimeout + 4 * StUnreplied, 3, 200);
    m.write_accepted(RegCtrl, 1, 200);
    for (e = 100; e < 300; e++) m.clock(e);
    ct_check(m.tick == (299 - 201) / 4, $sformatf("tick mirror %0d after 98 enabled edges, %0d expected", m.tick,
                                                  (299 - 201) / 4));
    begin
      ct_key_t fresh;
      fresh = make_key(7, 17, 32'h0a000005, 1, 32'h0a000006, 2, 0, 1'b1);
      expect_key(m, fresh, 300, StatusNew, StUnreplied, 0, "UDP for aging");
      for (e = 300; e < 400; e++) m.clock(e);
      fresh.create = 1'b0;
      expect_outcomes(m, fresh, 390, "MISS NONE reply 0", "expired after 20 ticks");
      fresh.create = 1'b1;
      expect_outcomes(m, fresh, 390, "NEW UNREPLIED reply 0", "create over the expired entry");
      // its AGED event removes it
      begin
        ct_event_t ev;
        ev.src_addr = fresh.src_addr;
        ev.dst_addr = fresh.dst_addr;
        ev.src_port = 1;
        ev.dst_port = 2;
        ev.protocol = 17;
        ev.tenant = 7;
        ev.state = StUnreplied;
        ev.cause = CauseAged;
        ev.upper = 0;
        void'(m.event_seen(ev, 395, 1'b0));
        ct_check(m.count[7] == 0, "AGED event removes the entry");
      end
    end

    // the hash of the model follows its secret key registers
    m.write_accepted(RegHashKey0, 32'h8000_0000, 400);
    begin
      canon_t c;
      bit lo;
      c = key_canon(make_key(8, 0, 0, 0, 0, 0, 0, 1'b0), lo);
      ct_check(m.way_hash(0, c) == 32'h8000_0000 && m.row_of(0, c) == 0, "tenant 8 alone hashes to W(0)");
      ct_check(m.way_hash(1, c) == 0, "way 1 key is still 0");
    end

    // register rules
    ct_check(m.write_response(RegTickCycles, 0, 4'hF, 1'b0) == RespSlverr, "TICK_CYCLES 0");
    ct_check(m.write_response(RegTickCycles, 3, 4'hF, 1'b0) == RespSlverr, "TICK_CYCLES 3 breaks the scan rule");
    ct_check(m.write_response(RegTickCycles, 4, 4'hF, 1'b0) == RespOkay, "TICK_CYCLES 4 meets the scan rule");
    ct_check(m.write_response(RegMaintGap, 17, 4'hF, 1'b0) == RespSlverr, "MAINT_GAP 17");
    ct_check(m.write_response(RegCtrl, 1, 4'hF, 1'b1) == RespSlverr, "ENABLE while clearing");
    ct_check(m.write_response(RegCtrl, 1, 4'h7, 1'b0) == RespSlverr, "partial strobe");
    ct_check(m.write_response(RegId, 1, 4'hF, 1'b0) == RespSlverr, "read-only");
    ct_check(m.write_response(RegHashKey0 + 4 * HashWords, 1, 4'hF, 1'b0) == RespSlverr, "hash word past the last");
    ct_check(m.write_response(RegTimeout + 4, 32'h8000, 4'hF, 1'b0) == RespSlverr, "timeout bit 15");
    ct_check(m.write_response(RegLimit, m.capacity + 1, 4'hF, 1'b0) == RespSlverr, "limit above capacity");
    ct_check(m.write_response(RegLimit, m.capacity, 4'hF, 1'b0) == RespOkay, "limit at capacity");
    ct_check(m.write_response(RegCtrl + 1, 1, 4'hF, 1'b0) == RespSlverr, "unaligned");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'(seed) * 32'h9E37_79B9 + 32'h2F;
    if (random_state == 0) random_state = 32'h1;
    ct_test_name = "model_selftest";
    $display("model self-test V%0d seed %0d", VariantNumber, seed);
    check_rss();
    check_hand_hashes();
    check_random_hashes(200);
    check_canonical(200);
    check_tcp_table();
    check_packing(100);
    check_model();
    if (ct_failures == 0 && ct_checks > 0) $display("TEST PASSED tb_ct_model_selftest (%0d checks)", ct_checks);
    else $error("TEST FAILED model_selftest: %0d failures in %0d checks", ct_failures, ct_checks);
    $finish;
  end

endmodule
