// Simulation model of the ASAP7 fakeregfile_128x64 register file, one read and one write port.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int Words = 128;
  localparam int Bits = 64;

  logic [Bits-1:0] memory[Words];  // no initial value, so an unwritten word reads as X

  // WRITE PORT
  // A set mask bit writes its data bit. Unknown controls spoil the words that
  // the write may have reached.
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int word = 0; word < Words; word++) begin
          memory[word] <= 'x;
        end
      end else if (wen_in === 1'b1) begin
        memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        memory[waddr_in] <= 'x;
      end
      if ($isunknown(wen_in)) begin
        $warning("fakeregfile_128x64: unknown write enable");
      end
    end
  end

  // READ PORT
  // A read of the word being written in the same cycle returns X. The check
  // assumes that both ports run on one clock, as they do in this design.
  logic write_may_hit;

  assign write_may_hit = wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in));

  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in === 1'b1 && !write_may_hit) begin
        rdata_out <= memory[raddr_in];
      end else begin
        rdata_out <= 'x;
      end
      if ($isunknown(ren_in)) begin
        $warning("fakeregfile_128x64: unknown read enable");
      end
    end
  end

endmodule
