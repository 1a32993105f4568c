// RAM with one read and one write port, built from flops or from ASAP7 fakeregfile macros.
module pac_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter int READ_LATENCY = 1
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
  // Read data holds until the data of the next read replaces it, in every
  // mapping. Callers use the read register as a holding stage.
  localparam int AddressWidth = $clog2(DEPTH);
  localparam int FlopBitsMax = 4096;
  localparam int MacroDepth = 128;  // fakeregfile_128x64
  localparam int MacroAddressWidth = 7;
  localparam int MacroWidth = 64;
  localparam bit UseFlops = DEPTH * WIDTH <= FlopBitsMax;
  localparam int Rows = DEPTH / MacroDepth;
  localparam int RowWidth = Rows > 1 ? $clog2(Rows) : 1;
  localparam bit RowsFit = DEPTH % MacroDepth == 0 && Rows >= 1;
  localparam bit UseMacroRow = !UseFlops && RowsFit && Rows == 1;
  localparam bit UseMacroRows = !UseFlops && RowsFit && Rows > 1 && READ_LATENCY == 2;
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int PaddedWidth = Columns * MacroWidth;

  logic [WIDTH-1:0] stage_data;  // data one cycle after a read

  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : g_bad_latency
    $error("pac_ram_1r1w: READ_LATENCY %0d, expected 1 or 2", READ_LATENCY);
  end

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

    assign stage_data = read_data_q;

  end else if (UseMacroRow) begin : g_macros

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

    assign stage_data = read_data_padded[WIDTH-1:0];

  end else if (UseMacroRows) begin : g_macro_rows

    // ROW DECODE
    // Only the addressed row is enabled, so a macro of another row never sees
    // a read and a write of the same word in one cycle.
    logic [         RowWidth-1:0] read_row;
    logic [         RowWidth-1:0] write_row;
    logic [MacroAddressWidth-1:0] read_word;
    logic [MacroAddressWidth-1:0] write_word;
    logic [             Rows-1:0] read_row_enable;
    logic [             Rows-1:0] write_row_enable;
    logic [      PaddedWidth-1:0] write_data_padded;

    assign read_row   = read_address[AddressWidth-1:MacroAddressWidth];
    assign write_row  = write_address[AddressWidth-1:MacroAddressWidth];
    assign read_word  = read_address[MacroAddressWidth-1:0];
    assign write_word = write_address[MacroAddressWidth-1:0];

    always_comb begin
      read_row_enable = '0;
      write_row_enable = '0;
      read_row_enable[read_row] = read_enable;
      write_row_enable[write_row] = write_enable;
      write_data_padded = '0;
      write_data_padded[WIDTH-1:0] = write_data;
    end

    // MACRO ARRAY
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][PaddedWidth-1:0] row_data;  // padding bits are never read
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_row_enable[row]),
            .raddr_in (read_word),
            .rdata_out(row_data[row][column*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (write_row_enable[row]),
            .waddr_in (write_word),
            .wdata_in (write_data_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end

    // ROW SELECT
    // The row of the last read picks the macro output, which the output
    // register below takes. Macro outputs and the row both hold between reads,
    // so the register does too.
    logic [RowWidth-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    assign stage_data = row_data[read_row_q][WIDTH-1:0];

  end else begin : g_unsupported

    $error(
        "pac_ram_1r1w: no mapping for DEPTH %0d, WIDTH %0d and READ_LATENCY %0d",
        DEPTH,
        WIDTH,
        READ_LATENCY
    );

  end

  // OUTPUT REGISTER
  if (READ_LATENCY == 2) begin : g_output
    logic [WIDTH-1:0] output_q;

    always_ff @(posedge clk) begin
      output_q <= stage_data;
    end

    assign read_data = output_q;
  end else begin : g_direct
    assign read_data = stage_data;
  end

endmodule
