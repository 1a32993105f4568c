module tb_ct_axil_master
  import pac_ct_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  longint      cycle,
    output logic [11:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  // SETTINGS
  int          delay_limit = 0;  // random delay per channel, 0 to this many cycles
  int          address_lead = 0;  // cycles the address leads the data, negative for data first
  int          wait_limit = 2000;
  int unsigned random_state = 32'h5151_A0A0;

  // STATE
  bit          write_busy = 1'b0;
  bit          read_busy = 1'b0;
  longint      writes = 0;
  longint      reads = 0;
  int          resets = 0;

  always @(negedge rst_n) resets++;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void set_seed(int seed);
    random_state = 32'(seed) * 32'h6C07_8965 + 32'h11;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  function automatic int random_delay();
    if (delay_limit <= 0) return 0;
    return int'(next_random() % (delay_limit + 1));
  endfunction

  initial begin
    awaddr  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  // WRITE
  // ok is 0 when reset cut the transfer or a handshake timed out. response_edge is the cycle of the B handshake.
  task automatic write(input int address, input logic [31:0] data, input logic [3:0] strobe,
                       output logic [1:0] response, output bit ok, output longint response_edge);
    bit address_done;
    bit data_done;
    int waited;
    int resets_at_start;
    int address_delay;
    int data_delay;
    while (write_busy) @(posedge clk);
    resets_at_start = resets;
    write_busy = 1'b1;
    response = 2'bxx;
    response_edge = -1;
    ok = 1'b1;
    address_done = 1'b0;
    data_done = 1'b0;
    address_delay = random_delay() + (address_lead < 0 ? -address_lead : 0);
    data_delay = random_delay() + (address_lead > 0 ? address_lead : 0);
    fork
      begin : address_channel
        repeat (address_delay) @(posedge clk);
        if (rst_n && resets == resets_at_start) begin
          awaddr  <= 12'(address);
          awvalid <= 1'b1;
          waited = 0;
          do begin
            @(posedge clk or negedge rst_n);
            waited++;
          end while (rst_n && !awready && waited < wait_limit);
          awvalid <= 1'b0;
          address_done = rst_n && awready;
        end
      end
      begin : data_channel
        int data_waited;
        repeat (data_delay) @(posedge clk);
        if (rst_n && resets == resets_at_start) begin
          wdata  <= data;
          wstrb  <= strobe;
          wvalid <= 1'b1;
          data_waited = 0;
          do begin
            @(posedge clk or negedge rst_n);
            data_waited++;
          end while (rst_n && !wready && data_waited < wait_limit);
          wvalid <= 1'b0;
          data_done = rst_n && wready;
        end
      end
    join
    if (!address_done || !data_done || resets != resets_at_start) begin
      if (rst_n && resets == resets_at_start)
        ct_fail($sformatf("AXI4-Lite write 0x%03h: AW or W not taken within %0d cycles", address, wait_limit));
      ok = 1'b0;
      write_busy = 1'b0;
      return;
    end

    // response
    repeat (random_delay()) @(posedge clk);
    bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk or negedge rst_n);
      waited++;
    end while (rst_n && !bvalid && waited < wait_limit);
    bready <= 1'b0;
    if (!rst_n || !bvalid || resets != resets_at_start) begin
      if (rst_n && resets == resets_at_start)
        ct_fail($sformatf("AXI4-Lite write 0x%03h: no BVALID within %0d cycles", address, wait_limit));
      ok = 1'b0;
    end else begin
      response = bresp;
      response_edge = cycle;
      writes++;
    end
    write_busy = 1'b0;
  endtask

  // READ
  task automatic read(input int address, output logic [31:0] data, output logic [1:0] response, output bit ok,
                      output longint request_edge, output longint response_edge);
    int waited;
    int resets_at_start;
    while (read_busy) @(posedge clk);
    resets_at_start = resets;
    read_busy = 1'b1;
    response = 2'bxx;
    data = 'x;
    ok = 1'b1;
    request_edge = -1;
    response_edge = -1;
    repeat (random_delay()) @(posedge clk);
    araddr  <= 12'(address);
    arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk or negedge rst_n);
      waited++;
    end while (rst_n && !arready && waited < wait_limit);
    arvalid <= 1'b0;
    if (!rst_n || !arready || resets != resets_at_start) begin
      if (rst_n && resets == resets_at_start)
        ct_fail($sformatf("AXI4-Lite read 0x%03h: AR not taken within %0d cycles", address, wait_limit));
      ok = 1'b0;
      read_busy = 1'b0;
      return;
    end
    request_edge = cycle;
    repeat (random_delay()) @(posedge clk);
    rready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk or negedge rst_n);
      waited++;
    end while (rst_n && !rvalid && waited < wait_limit);
    rready <= 1'b0;
    if (!rst_n || !rvalid || resets != resets_at_start) begin
      if (rst_n && resets == resets_at_start)
        ct_fail($sformatf("AXI4-Lite read 0x%03h: no RVALID within %0d cycles", address, wait_limit));
      ok = 1'b0;
    end else begin
      data = rdata;
      response = rresp;
      response_edge = cycle;
      reads++;
    end
    read_busy = 1'b0;
  endtask

  // PROTOCOL CHECKS
  logic        bvalid_held;
  logic [ 1:0] bresp_held;
  logic        rvalid_held;
  logic [31:0] rdata_held;
  logic [ 1:0] rresp_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_held <= 1'b0;
      rvalid_held <= 1'b0;
    end else begin
      if (bvalid_held && (!bvalid || bresp !== bresp_held))
        ct_fail("AXI4-Lite: BVALID dropped or BRESP changed before BREADY");
      if (rvalid_held && (!rvalid || rdata !== rdata_held || rresp !== rresp_held))
        ct_fail("AXI4-Lite: RVALID dropped or RDATA/RRESP changed before RREADY");
      bvalid_held <= bvalid && !bready;
      bresp_held  <= bresp;
      rvalid_held <= rvalid && !rready;
      rdata_held  <= rdata;
      rresp_held  <= rresp;
    end
  end

endmodule
