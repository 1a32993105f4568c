// Simulation model of the ASAP7 fakeram7_2048x39 single-port macro.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int Words = 2048;
  localparam int Bits = 39;

  logic [Bits-1:0] memory[Words];  // no initial value, so an unwritten word reads as X

  // ACCESS
  // Unknown controls make the access unknown. A possible write to an unknown
  // address spoils every word, so a later read shows the fault.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (we_in === 1'b0) begin
        rd_out <= (ce_in === 1'b1) ? memory[addr_in] : 'x;
      end else begin
        rd_out <= 'x;
        if ($isunknown(addr_in)) begin
          for (int word = 0; word < Words; word++) begin
            memory[word] <= 'x;
          end
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          memory[addr_in] <= wd_in;
        end else begin
          memory[addr_in] <= 'x;
        end
      end
      if ($isunknown({ce_in, we_in})) begin
        $warning("fakeram7_2048x39: unknown control at an access");
      end
    end
  end

endmodule
