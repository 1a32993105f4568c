// Assertions on the ports of the RAM wrappers.
module pac_ram_checker #(
    parameter int DEPTH = 256,
    parameter bit TWO_PORT = 1'b0
) (
    input logic                     clk,
    input logic                     read_enable,
    input logic                     write_enable,
    input logic [$clog2(DEPTH)-1:0] read_address,
    input logic [$clog2(DEPTH)-1:0] write_address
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
  end

endmodule

bind pac_ram_sp pac_ram_checker #(
    .DEPTH(DEPTH),
    .TWO_PORT(1'b0)
) u_checker (
    .clk          (clk),
    .read_enable  (enable && !write),
    .write_enable (enable && write),
    .read_address (address),
    .write_address(address)
);

bind pac_ram_1r1w pac_ram_checker #(
    .DEPTH(DEPTH),
    .TWO_PORT(1'b1)
) u_checker (
    .clk          (clk),
    .read_enable  (read_enable),
    .write_enable (write_enable),
    .read_address (read_address),
    .write_address(write_address)
);
