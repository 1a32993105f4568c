/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_ct_top;
  import pac_ct_tb_pkg::*;

  parameter int ROWS_PER_WAY = 1024;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Reset falls before the first clock edge, so every flop sees an edge of its asynchronous reset.
  initial #0.5 rst_n = 1'b0;

  // PORTS
  wire                  key_tvalid;
  wire                  key_tready;
  wire [   KeyBits-1:0] key_tdata;
  wire                  result_tvalid;
  wire                  result_tready;
  wire [ResultBits-1:0] result_tdata;
  wire                  event_tvalid;
  wire                  event_tready;
  wire [ EventBits-1:0] event_tdata;
  wire [          11:0] s_axil_awaddr;
  wire                  s_axil_awvalid;
  wire                  s_axil_awready;
  wire [          31:0] s_axil_wdata;
  wire [           3:0] s_axil_wstrb;
  wire                  s_axil_wvalid;
  wire                  s_axil_wready;
  wire [           1:0] s_axil_bresp;
  wire                  s_axil_bvalid;
  wire                  s_axil_bready;
  wire [          11:0] s_axil_araddr;
  wire                  s_axil_arvalid;
  wire                  s_axil_arready;
  wire [          31:0] s_axil_rdata;
  wire [           1:0] s_axil_rresp;
  wire                  s_axil_rvalid;
  wire                  s_axil_rready;

  // DESIGN
  pac_ct_top #(
      .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .key_tvalid    (key_tvalid),
      .key_tready    (key_tready),
      .key_tdata     (key_tdata),
      .result_tvalid (result_tvalid),
      .result_tready (result_tready),
      .result_tdata  (result_tdata),
      .event_tvalid  (event_tvalid),
      .event_tready  (event_tready),
      .event_tdata   (event_tdata),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready)
  );

  // BUS-FUNCTIONAL MODELS
  tb_ct_key_source u_keys (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_tvalid(key_tvalid),
      .key_tready(key_tready),
      .key_tdata (key_tdata)
  );

  tb_ct_stream_sink #(
      .WIDTH(ResultBits),
      .SINK (0)
  ) u_results (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(result_tvalid),
      .tready(result_tready),
      .tdata (result_tdata)
  );

  tb_ct_stream_sink #(
      .WIDTH(EventBits),
      .SINK (1)
  ) u_events (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(event_tvalid),
      .tready(event_tready),
      .tdata (event_tdata)
  );

  tb_ct_axil_master u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awaddr (s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  tb_ct_scoreboard #(
      .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_board (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .key_tvalid   (key_tvalid),
      .key_tready   (key_tready),
      .key_tdata    (key_tdata),
      .result_tvalid(result_tvalid),
      .result_tready(result_tready),
      .result_tdata (result_tdata),
      .event_tvalid (event_tvalid),
      .event_tready (event_tready),
      .event_tdata  (event_tdata),
      .axil_awready (s_axil_awready),
      .axil_wready  (s_axil_wready),
      .axil_arready (s_axil_arready),
      .axil_bvalid  (s_axil_bvalid),
      .axil_rvalid  (s_axil_rvalid)
  );

  // TEST STATE
  string       test_name = "";
  int          seed = 1;
  int unsigned random_state = 32'h1;
  longint      deadline = 3_000_000;
  int          next_tag = 0;
  longint      reset_end = 0;  // edge at which the block left reset
  int          figures = 0;
  bit          found = 1'b0;
  bit          no_final_counters = 1'b0;  // set by tests that leave the counters unknown

  // HANDSHAKE EDGES
  longint aw_edge = -1;
  longint w_edge = -1;
  longint ar_edge = -1;

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_edge = cycle;
    if (s_axil_wvalid && s_axil_wready) w_edge = cycle;
    if (s_axil_arvalid && s_axil_arready) ar_edge = cycle;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > deadline) $fatal(1, "TEST FAILED %s: watchdog expired at cycle %0d", test_name, cycle);
  end

  task automatic watchdog(longint cycles);
    deadline = cycle + cycles;
  endtask

  // RANDOM NUMBERS
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int random_below(int limit);
    if (limit <= 1) return 0;
    return int'(next_random() % limit);
  endfunction

  function automatic logic [127:0] random_address();
    logic [127:0] a;
    a = {next_random(), next_random(), next_random(), next_random()};
    if (AddrBits == 32) a[127:32] = '0;
    return a;
  endfunction

  function automatic void figure(string name, real value);
    $display("FIGURE %s %0.4f", name, value);
    figures++;
  endfunction

  // CONNECTIONS
  typedef struct {
    int           tenant;
    int           protocol;
    logic [127:0] a_addr;
    int           a_port;
    logic [127:0] b_addr;
    int           b_port;
  } ct_conn_t;

  function automatic ct_conn_t random_conn(int tenant, int protocol);
    ct_conn_t c;
    c.tenant = tenant;
    c.protocol = protocol;
    c.a_addr = random_address();
    c.b_addr = random_address();
    c.a_port = random_below(65536);
    c.b_port = random_below(65536);
    return c;
  endfunction

  // Key of a connection; reply 0 sends from a to b.
  function automatic ct_key_t conn_key(ct_conn_t c, bit reply, int flags, bit create);
    ct_key_t k;
    k.tenant = c.tenant;
    k.protocol = c.protocol;
    k.src_addr = reply ? c.b_addr : c.a_addr;
    k.src_port = reply ? c.b_port : c.a_port;
    k.dst_addr = reply ? c.a_addr : c.b_addr;
    k.dst_port = reply ? c.a_port : c.b_port;
    k.flags = flags;
    k.create = create;
    k.tag = 0;
    return k;
  endfunction

  function automatic canon_t conn_canon(ct_conn_t c);
    bit lo;
    return canon_of(c.tenant, c.protocol, c.a_addr, c.a_port, c.b_addr, c.b_port, lo);
  endfunction

  function automatic int conn_row(ct_conn_t c, int way);
    return u_board.model.row_of(way, conn_canon(c));
  endfunction

  // A random connection whose row in way 0 is row0 (and in way 1 is row1 unless negative).
  function automatic ct_conn_t conn_in_rows(int tenant, int protocol, int row0, int row1);
    ct_conn_t c;
    for (int tries = 0; tries < 4_000_000; tries++) begin
      c = random_conn(tenant, protocol);
      if ((row0 < 0 || conn_row(c, 0) == row0) && (row1 < 0 || conn_row(c, 1) == row1)) return c;
    end
    ct_fail($sformatf("no connection found for rows %0d and %0d", row0, row1));
    return c;
  endfunction

  // A connection whose rows are exactly row0 and row1, solved from the linearity of the hash. The low endpoint
  // is a and the addresses differ in their top bit, so the 64 free bits (both ports and the low 16 bits of both
  // addresses) never change the canonical order.
  logic [31:0] row_columns[64];
  bit          row_columns_valid = 1'b0;

  function automatic int free_bit_position(int j);
    if (j < 16) return j;
    if (j < 32) return 16 + (j - 16);
    if (j < 48) return 16 + AddrBits + (j - 32);
    return 32 + AddrBits + (j - 48);
  endfunction

  function automatic logic [31:0] row_pair(canon_t k);
    int bits;
    bits = $clog2(ROWS_PER_WAY);
    return 32'(u_board.model.row_of(1, k)) << bits | 32'(u_board.model.row_of(0, k));
  endfunction

  function automatic ct_conn_t conn_with_rows(int tenant, int protocol, int row0, int row1);
    ct_conn_t c;
    logic [31:0] basis[32];
    logic [63:0] basis_flips[32];
    bit have[32];
    logic [31:0] v;
    logic [63:0] flips;
    int bits;
    bits = $clog2(ROWS_PER_WAY);
    if (!row_columns_valid) begin
      for (int j = 0; j < 64; j++) begin
        canon_t unit;
        unit = '0;
        unit[free_bit_position(j)] = 1'b1;
        row_columns[j] = row_pair(unit);
      end
      row_columns_valid = 1'b1;
    end
    foreach (have[b]) have[b] = 1'b0;
    for (int j = 0; j < 64; j++) begin
      v = row_columns[j];
      flips = 64'b1 << j;
      for (int b = 2 * bits - 1; b >= 0; b--) begin
        if (!v[b]) continue;
        if (have[b]) begin
          v ^= basis[b];
          flips ^= basis_flips[b];
        end else begin
          have[b] = 1'b1;
          basis[b] = v;
          basis_flips[b] = flips;
          break;
        end
      end
    end

    c = random_conn(tenant, protocol);
    c.a_addr[AddrBits-1] = 1'b0;
    c.b_addr[AddrBits-1] = 1'b1;
    v = row_pair(conn_canon(c)) ^ (32'(row1) << bits | 32'(row0));
    flips = '0;
    for (int b = 2 * bits - 1; b >= 0; b--) begin
      if (!v[b]) continue;
      if (!have[b]) begin
        ct_fail($sformatf("rows %0d and %0d cannot be reached with this secret key", row0, row1));
        return c;
      end
      v ^= basis[b];
      flips ^= basis_flips[b];
    end
    for (int j = 0; j < 16; j++) if (flips[j]) c.b_port ^= 1 << j;
    for (int j = 16; j < 32; j++) if (flips[j]) c.b_addr[j-16] ^= 1'b1;
    for (int j = 32; j < 48; j++) if (flips[j]) c.a_port ^= 1 << (j - 32);
    for (int j = 48; j < 64; j++) if (flips[j]) c.a_addr[j-48] ^= 1'b1;
    ct_check(conn_row(c, 0) == row0 && conn_row(c, 1) == row1, $sformatf(
             "solved connection has rows %0d and %0d, %0d and %0d wanted", conn_row(c, 0), conn_row(c, 1), row0, row1));
    return c;
  endfunction

  // The model's state of a connection, or StNone.
  function automatic int model_state(ct_conn_t c);
    canon_t k;
    k = conn_canon(c);
    if (!u_board.model.entries.exists(k)) return StNone;
    return u_board.model.entries[k].state;
  endfunction

  // KEYS
  function automatic int send(ct_key_t k);
    k.tag = next_tag;
    next_tag = (next_tag + 1) % 65536;
    u_keys.push(k);
    return k.tag;
  endfunction

  // A key whose outcome the specification states directly, checked on top of the model.
  function automatic int send_expect(ct_key_t k, int status, int state);
    int tag;
    tag = next_tag;
    u_board.expect_word[tag] = status << 8 | state;
    void'(send(k));
    return tag;
  endfunction

  function automatic int keys_waiting();
    return u_keys.waiting() + u_board.outstanding();
  endfunction

  task automatic drain(int limit = 200000);
    longint start;
    start = cycle;
    while ((u_keys.waiting() != 0 || u_board.outstanding() != 0) && cycle - start < longint'(limit)) @(posedge clk);
    ct_check(u_keys.waiting() == 0 && u_board.outstanding() == 0, $sformatf(
             "drain: %0d keys not taken and %0d without a processed result after %0d cycles", u_keys.waiting(),
             u_board.outstanding(), limit));
    repeat (4) @(posedge clk);
  endtask

  // Waits until no event has come for quiet cycles with the event port ready.
  task automatic settle_events(int quiet = 200, int limit = 100000);
    longint start;
    bit stall_before;
    stall_before = u_events.stall;
    u_events.stall = 1'b0;
    start = cycle;
    while (cycle - start < longint'(limit) && (event_tvalid || cycle - u_board.last_event_edge < quiet))
      @(posedge clk);
    ct_check(!event_tvalid, $sformatf("events still coming after %0d cycles", limit));
    u_events.stall = stall_before;
  endtask

  // REGISTER REQUESTS
  // One process serves each channel, so the tasks of the master are built once.
  typedef struct {
    int          address;
    logic [31:0] data;
    logic [3:0]  strobe;
    bit          apply;  // tell the model when the predicted OKAY comes
  } ct_request_t;

  ct_request_t write_queue[$];
  ct_request_t read_queue[$];
  int          write_tickets = 0;
  int          write_served = 0;
  int          read_tickets = 0;
  int          read_served = 0;
  logic [1:0]  write_response[64];
  bit          write_ok[64];
  longint      write_edge[64];
  logic [1:0]  read_response[64];
  logic [31:0] read_data[64];
  bit          read_ok[64];
  longint      read_request_edge[64];
  longint      read_edge[64];

  initial begin
    forever begin
      ct_request_t request;
      logic [1:0] response;
      bit ok;
      longint response_edge;
      while (write_queue.size() == 0) @(posedge clk);
      request = write_queue.pop_front();
      u_axil.write(request.address, request.data, request.strobe, response, ok, response_edge);
      // in the cycle of the response, so the model and the key_tready check see the exact edge
      if (request.apply && ok && response === RespOkay) begin
        u_board.model.write_accepted(request.address, request.data, response_edge);
        if (request.address == RegCtrl && request.data[0]) u_board.enable_known = 1'b1;
      end
      write_response[write_served%64] = response;
      write_ok[write_served%64] = ok;
      write_edge[write_served%64] = response_edge;
      write_served++;
    end
  end

  initial begin
    forever begin
      ct_request_t request;
      logic [1:0] response;
      logic [31:0] data;
      bit ok;
      longint request_edge;
      longint response_edge;
      while (read_queue.size() == 0) @(posedge clk);
      request = read_queue.pop_front();
      u_axil.read(request.address, data, response, ok, request_edge, response_edge);
      read_data[read_served%64] = data;
      read_response[read_served%64] = response;
      read_ok[read_served%64] = ok;
      read_request_edge[read_served%64] = request_edge;
      read_edge[read_served%64] = response_edge;
      read_served++;
    end
  end

  task automatic axil_write(int address, logic [31:0] data, logic [3:0] strobe, output logic [1:0] response,
                            output bit ok, output longint response_edge, input bit apply = 1'b0);
    int ticket;
    ticket = write_tickets++;
    write_queue.push_back('{address, data, strobe, apply});
    while (write_served <= ticket) @(posedge clk);
    response = write_response[ticket%64];
    ok = write_ok[ticket%64];
    response_edge = write_edge[ticket%64];
  endtask

  task automatic axil_read(int address, output logic [31:0] data, output logic [1:0] response, output bit ok,
                           output longint request_edge, output longint response_edge);
    int ticket;
    ticket = read_tickets++;
    read_queue.push_back('{address, '0, '0, 1'b0});
    while (read_served <= ticket) @(posedge clk);
    data = read_data[ticket%64];
    response = read_response[ticket%64];
    ok = read_ok[ticket%64];
    request_edge = read_request_edge[ticket%64];
    response_edge = read_edge[ticket%64];
  endtask

  // REGISTER ACCESS
  // The model predicts the response; expected, where given, is the test's own reading of the rule.
  task automatic reg_write_full(int address, logic [31:0] data, logic [3:0] strobe, int expected,
                                output logic [1:0] response);
    logic [1:0] predicted;
    bit ok;
    longint response_edge;
    predicted = u_board.model.write_response(address, data, strobe, !u_board.model.clear_done);
    if (expected >= 0)
      ct_check(predicted == 2'(expected), $sformatf("write 0x%03h data 0x%08h: the model predicts %s, the test %s",
                                                    address, data, resp_name(predicted), resp_name(2'(expected))));
    axil_write(address, data, strobe, response, ok, response_edge, predicted === RespOkay);
    ct_check(ok, $sformatf("AXI4-Lite write 0x%03h did not complete", address));
    if (!ok) return;
    ct_check(response === predicted, $sformatf("write 0x%03h data 0x%08h strobe %b at cycle %0d: expected %s, seen %s",
                                              address, data, strobe, response_edge, resp_name(predicted),
                                              resp_name(response)));
    if (response === RespOkay && predicted === RespOkay && address == RegCtrl && !data[0]) begin
      while (cycle <= response_edge + 1) @(posedge clk);
      u_board.enable_known = 1'b0;
    end
  endtask

  task automatic reg_write(int address, logic [31:0] data, int expected = -1);
    logic [1:0] response;
    reg_write_full(address, data, 4'hF, expected, response);
  endtask

  // Reads and checks the value where the model knows it.
  task automatic reg_read(int address, output logic [31:0] data, input bit check_value = 1'b1);
    logic [1:0] response;
    bit ok;
    longint request_edge;
    longint response_edge;
    logic [31:0] value;
    logic [31:0] mask;
    bit used;
    axil_read(address, data, response, ok, request_edge, response_edge);
    ct_check(ok, $sformatf("AXI4-Lite read 0x%03h did not complete", address));
    if (!ok) return;
    used = u_board.model.reg_kind(address) != 0;
    ct_check(response === (used ? RespOkay : RespSlverr), $sformatf("read 0x%03h: expected %s, seen %s", address,
                                                                   used ? "OKAY" : "SLVERR", resp_name(response)));
    if (!used) begin
      ct_check(data === 32'h0, $sformatf("refused read 0x%03h returned 0x%08h, 0 expected", address, data));
      return;
    end
    if (!check_value) return;
    u_board.model.read_expect(address, value, mask);
    if (address >= RegResults && u_board.outstanding() != 0) mask = '0;
    if (address == RegStatus && u_board.model.mbox_pending) mask[1] = 1'b0;
    if (address == RegMboxStatus && u_board.model.mbox_pending) mask = '0;
    ct_check((data & mask) === (value & mask), $sformatf(
             "read 0x%03h at cycle %0d: expected 0x%08h under mask 0x%08h, seen 0x%08h", address, response_edge, value,
             mask, data));
    if (address == RegTick) begin
      longint low;
      longint high;
      low = u_board.model.tick_at(request_edge - 3 * TickSlack);
      high = u_board.model.tick_at(response_edge) + 1;
      ct_check(tick_within(data[15:0], low, high), $sformatf(
               "TICK 0x%04h read between cycles %0d and %0d, the mirror gives %0d to %0d", data[15:0], request_edge,
               response_edge, low, high));
    end
  endtask

  function automatic bit tick_within(logic [15:0] value, longint low, longint high);
    for (longint t = low; t <= high; t++) if (16'(t) == value) return 1'b1;
    return 1'b0;
  endfunction

  task automatic reg_read_raw(int address, output logic [31:0] data, output logic [1:0] response,
                              output longint request_edge, output longint response_edge);
    bit ok;
    axil_read(address, data, response, ok, request_edge, response_edge);
    ct_check(ok, $sformatf("AXI4-Lite read 0x%03h did not complete", address));
  endtask

  task automatic reg_value(int address, output logic [31:0] data);
    logic [1:0] response;
    longint request_edge;
    longint response_edge;
    reg_read_raw(address, data, response, request_edge, response_edge);
    ct_check(response === RespOkay, $sformatf("read 0x%03h: %s", address, resp_name(response)));
  endtask

  // RESET AND SET-UP
  task automatic reset_block(int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (ResetSyncEdges) @(posedge clk);
    reset_end = cycle;
  endtask

  // Polls CLEAR_BUSY and returns the cycles from the end of reset to the first read that saw it clear.
  task automatic wait_clear(output longint cycles);
    logic [31:0] data;
    logic [1:0] response;
    longint request_edge;
    longint response_edge;
    longint limit;
    limit = ROWS_PER_WAY / 4 + 16;
    cycles = -1;
    for (int polls = 0; polls < ROWS_PER_WAY; polls++) begin
      reg_read_raw(RegStatus, data, response, request_edge, response_edge);
      if (!data[0]) begin
        cycles = response_edge - reset_end;
        break;
      end
      ct_check(request_edge - reset_end <= limit, $sformatf(
               "CLEAR_BUSY still 1 when read at cycle %0d, %0d cycles after reset ended, limit %0d", request_edge,
               request_edge - reset_end, limit));
    end
    ct_check(cycles >= 0, "CLEAR_BUSY never fell");
    u_board.model.clear_done = 1'b1;
  endtask

  task automatic set_hash(logic [31:0] key0[11], logic [31:0] key1[11]);
    row_columns_valid = 1'b0;
    for (int i = 0; i < HashWords; i++) reg_write(RegHashKey0 + 4 * i, key0[i]);
    for (int i = 0; i < HashWords; i++) reg_write(RegHashKey1 + 4 * i, key1[i]);
  endtask

  task automatic set_random_hash(bit same_ways = 1'b0);
    logic [31:0] key0[11];
    logic [31:0] key1[11];
    foreach (key0[i]) key0[i] = next_random();
    foreach (key1[i]) key1[i] = same_ways ? key0[i] : next_random();
    set_hash(key0, key1);
  endtask

  task automatic enable(bit on);
    reg_write(RegCtrl, {31'b0, on});
  endtask

  // Reset, clear, secret keys, then enable.
  task automatic start(bit same_ways = 1'b0, int tick_cycles = 0);
    longint cycles;
    reset_block();
    wait_clear(cycles);
    set_random_hash(same_ways);
    if (tick_cycles > 0) reg_write(RegTickCycles, tick_cycles);
    enable(1'b1);
  endtask

  // MAILBOX
  task automatic mailbox_key(ct_conn_t c, bit reply);
    ct_key_t k;
    k = conn_key(c, reply, 0, 1'b0);
    reg_write(RegMboxTenant, {16'b0, 8'(c.protocol), 4'b0, 4'(c.tenant)});
    reg_write(RegMboxPorts, {16'(k.src_port), 16'(k.dst_port)});
    for (int i = 0; i < AddrWords; i++) reg_write(RegMboxSrcAddr + 4 * i, k.src_addr[32*i+:32]);
    for (int i = 0; i < AddrWords; i++) reg_write(RegMboxDstAddr + 4 * i, k.dst_addr[32*i+:32]);
  endtask

  // Runs one command and returns MBOX_STATUS; the model checks it.
  task automatic mailbox_run(int command, int state, output logic [31:0] status_word, input int poll_limit = 5000);
    logic [1:0] response;
    logic [31:0] data;
    longint request_edge;
    longint response_edge;
    longint written;
    logic [1:0] predicted;
    bit ok;
    predicted = u_board.model.write_response(RegMboxCommand, {24'b0, 4'(state), 2'b0, 2'(command)}, 4'hF,
                                             !u_board.model.clear_done);
    axil_write(RegMboxCommand, {24'b0, 4'(state), 2'b0, 2'(command)}, 4'hF, response, ok, written,
               predicted === RespOkay);
    ct_check(ok && response === predicted, $sformatf("MBOX_COMMAND %0d state %0d: expected %s, seen %s", command,
                                                     state, resp_name(predicted), resp_name(response)));
    status_word = '0;
    if (response !== RespOkay || predicted !== RespOkay) return;
    for (int polls = 0; polls < poll_limit; polls++) begin
      reg_read_raw(RegMboxStatus, data, response, request_edge, response_edge);
      if (!data[0]) break;
    end
    ct_check(!data[0], $sformatf("mailbox command %0d still PENDING after %0d polls", command, poll_limit));
    if (data[0]) return;
    status_word = data;
    void'(u_board.model.mailbox_done(data, written, response_edge, "mailbox"));
  endtask

  task automatic mailbox(int command, ct_conn_t c, bit reply, int state, output logic [31:0] status_word);
    mailbox_key(c, reply);
    mailbox_run(command, state, status_word);
  endtask

  task automatic flush_tenant(int tenant, output logic [31:0] status_word);
    reg_write(RegMboxTenant, {28'b0, 4'(tenant)});
    mailbox_run(CmdFlush, 0, status_word);
  endtask

  // CHECKS AT THE END
  // Counters against the model, once keys and events are done.
  task automatic check_counters();
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] mask;
    for (int k = 0; k < StatusKinds; k++)
    for (int t = 0; t < TenantCount; t++) reg_read(RegResults + 'h40 * k + 4 * t, data);
    reg_value(RegEventsSent, data);
    ct_check(data == 32'(u_board.model.events_seen), $sformatf("EVENTS_SENT %0d, %0d events seen on the port", data,
                                                              u_board.model.events_seen));
    for (int t = 0; t < TenantCount; t++) begin
      int high;
      int low;
      reg_value(RegCount + 4 * t, data);
      high = u_board.model.count[t];
      low = high - u_board.model.dead_possible_count(t, u_board.model.tick);
      ct_check(int'(data) >= low && int'(data) <= high, $sformatf(
               "COUNT[%0d] %0d, the model has %0d connections of which %0d may be removed", t, data, high, high - low));
    end
    reg_value(RegStashUsed, data);
    ct_check(data <= StashEntries, $sformatf("STASH_USED %0d above %0d", data, StashEntries));
    for (int t = 0; t < TenantCount; t++) begin
      reg_value(RegStashCharge + 4 * t, value);
      ct_check(value <= StashCap, $sformatf("STASH_CHARGE[%0d] %0d above %0d", t, value, StashCap));
    end
  endtask

  task automatic finish_test(bit counters = 1'b1);
    drain();
    settle_events();
    if (counters) check_counters();
    ct_check(u_board.model.parked.size() == 0, $sformatf("%0d events never matched a connection",
                                                        u_board.model.parked.size()));
    $display("results %0d, events %0d (AGED %0d, FLUSHED %0d, REPLACED %0d), latency %0d to %0d, ambiguous keys %0d",
             u_board.results, u_board.events, u_board.model.events_by_cause[CauseAged],
             u_board.model.events_by_cause[CauseFlushed], u_board.model.events_by_cause[CauseReplaced],
             u_board.latency_min, u_board.latency_max, u_board.model.ambiguous_keys);
    if (ct_failures == 0 && ct_checks > 0) $display("TEST PASSED %s %s (%0d checks, %0d results)", top_name(), test_name,
                                                    ct_checks, u_board.results);
    else $error("TEST FAILED %s: %0d failures in %0d checks", test_name, ct_failures, ct_checks);
    $finish;
  endtask

  function automatic string top_name();
    string path;
    path = $sformatf("%m");
    for (int c = 0; c < path.len(); c++) if (path[c] == ".") return path.substr(0, c - 1);
    return path;
  endfunction

  `include "tb_ct_tests_basic.svh"
  `include "tb_ct_tests_targets.svh"
  `include "tb_ct_tests_corners.svh"
  `include "tb_ct_tests_edges.svh"
  `include "tb_ct_tests_rules.svh"
  `include "tb_ct_tests_model.svh"

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    ct_test_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'(seed) * 32'h9E37_79B9 + 32'h2F;
    if (random_state == 0) random_state = 32'h1;
    u_keys.set_seed(seed);
    u_results.set_seed(seed);
    u_events.set_seed(seed);
    u_axil.set_seed(seed);
    $display("test %s seed %0d variant V%0d ROWS_PER_WAY %0d", test_name, seed, VariantNumber, ROWS_PER_WAY);
    repeat (2) @(posedge clk);
    if ($test$plusargs("trace")) u_board.model.trace = 1'b1;
    found = 1'b0;
    run_basic_test(test_name, found);
    if (!found) run_target_test(test_name, found);
    if (!found) run_corner_test(test_name, found);
    if (!found) run_edge_test(test_name, found);
    if (!found) run_rule_test(test_name, found);
    if (!found) run_model_test(test_name, found);
    if (!found) $fatal(1, "TEST FAILED %s: no such test", test_name);
    finish_test(!no_final_counters);
  end

endmodule
