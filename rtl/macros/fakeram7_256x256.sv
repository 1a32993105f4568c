// Simulation model of the ASAP7 fakeram7_256x256 single-port macro.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int Words = 256;
  localparam int Bits = 256;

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
        $warning("fakeram7_256x256: unknown control at an access");
      end
    end
  end

endmodule
