// Assertions on the ports of the RAM wrappers.
module pac_ram_checker #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter bit TWO_PORT = 1'b0,
    parameter int READ_LATENCY = 1
) (
    input logic                     clk,
    input logic                     read_enable,
    input logic                     write_enable,
    input logic [$clog2(DEPTH)-1:0] read_address,
    input logic [$clog2(DEPTH)-1:0] write_address,
    input logic [        WIDTH-1:0] read_data
);

  default clocking @(posedge clk);
  endclocking

  // ACCESS CONTROL
  // The wrappers have no reset, so the checks take their enables as found.
  // An enable that is unknown before reset does not trigger them.
  a_read_address :
  assert property (read_enable |-> !$isunknown(read_address) && int'(read_address) < DEPTH)
  else $error("RAM read at %h, depth %0d", read_address, DEPTH);

  a_write_address :
  assert property (write_enable |-> !$isunknown(write_address) && int'(write_address) < DEPTH)
  else $error("RAM write at %h, depth %0d", write_address, DEPTH);

  if (TWO_PORT) begin : g_two_port
    a_no_collision :
    assert property (!(read_enable && write_enable && read_address == write_address))
    else $error("RAM read and write of word %h in one cycle", read_address);

    // READ DATA HOLD
    // Callers keep a result in the read register, so read data may change
    // only READ_LATENCY cycles after a read. The read stages start in any
    // state, so the check waits until every stage has been loaded once.
    // Unknown data, as of an unwritten word, is left out.
    logic [READ_LATENCY-1:0] read_history;  // read enables of the last cycles, newest in bit 0
    bit                      settled;

    always_ff @(posedge clk) begin
      read_history <= READ_LATENCY'({read_history, read_enable});
    end

    initial begin
      settled = 1'b0;
      repeat (READ_LATENCY + 1) @(posedge clk);
      settled = 1'b1;
    end

    a_read_hold :
    assert property (settled && !read_history[READ_LATENCY-1] && !$isunknown($past(read_data))
        |-> $stable(read_data))
    else $error("RAM read data changed from %h to %h without a read", $past(read_data), read_data);
  end

endmodule

bind pac_ram_sp pac_ram_checker #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .TWO_PORT(1'b0)
) u_checker (
    .clk          (clk),
    .read_enable  (enable && !write),
    .write_enable (enable && write),
    .read_address (address),
    .write_address(address),
    .read_data    (read_data)
);

bind pac_ram_1r1w pac_ram_checker #(
    .DEPTH       (DEPTH),
    .WIDTH       (WIDTH),
    .TWO_PORT    (1'b1),
    .READ_LATENCY(READ_LATENCY)
) u_checker (
    .clk          (clk),
    .read_enable  (read_enable),
    .write_enable (write_enable),
    .read_address (read_address),
    .write_address(write_address),
    .read_data    (read_data)
);
