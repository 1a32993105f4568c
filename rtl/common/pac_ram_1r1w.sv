// RAM with one read and one write port, built from flops or from ASAP7 fakeregfile macros.
module pac_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  // MAPPING
  localparam int FlopBitsMax = 4096;
  localparam int MacroDepth = 128;  // fakeregfile_128x64
  localparam int MacroWidth = 64;
  localparam bit UseFlops = DEPTH * WIDTH <= FlopBitsMax;
  localparam bit UseMacros = !UseFlops && DEPTH == MacroDepth;
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int PaddedWidth = Columns * MacroWidth;

  if (UseFlops) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_q <= memory[read_address];
      end
    end

    assign read_data = read_data_q;

  end else if (UseMacros) begin : g_macros

    // MACRO ROW
    logic [PaddedWidth-1:0] write_data_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] read_data_padded;  // padding bits are never read
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      write_data_padded = '0;
      write_data_padded[WIDTH-1:0] = write_data;
    end

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_address),
          .rdata_out(read_data_padded[column*MacroWidth+:MacroWidth]),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_address),
          .wdata_in (write_data_padded[column*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end

    assign read_data = read_data_padded[WIDTH-1:0];

  end else begin : g_unsupported

    $error("pac_ram_1r1w: no mapping for DEPTH %0d and WIDTH %0d", DEPTH, WIDTH);

  end

endmodule
