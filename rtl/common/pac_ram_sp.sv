// Single-port RAM, built from flops or from ASAP7 fakeram macros by its size.
module pac_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  // MAPPING
  localparam int AddressWidth = $clog2(DEPTH);
  localparam int FlopBitsMax = 4096;
  localparam int DeepMacroDepth = 2048;  // fakeram7_2048x39
  localparam int DeepMacroWidth = 39;
  localparam int WideMacroDepth = 256;  // fakeram7_256x256
  localparam int WideMacroWidth = 256;
  localparam bit UseFlops = DEPTH * WIDTH <= FlopBitsMax;
  localparam bit UseDeep = !UseFlops && DEPTH % DeepMacroDepth == 0;
  localparam bit UseWide = !UseFlops && !UseDeep && DEPTH % WideMacroDepth == 0;
  localparam int MacroDepth = UseDeep ? DeepMacroDepth : WideMacroDepth;
  localparam int MacroWidth = UseDeep ? DeepMacroWidth : WideMacroWidth;
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int Rows = DEPTH / MacroDepth;
  localparam int RowSelectWidth = Rows > 1 ? $clog2(Rows) : 1;
  localparam int PaddedWidth = Columns * MacroWidth;

  if (UseFlops) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data_q <= memory[address];
      end
    end

    assign read_data = read_data_q;

  end else if (UseDeep || UseWide) begin : g_macros

    // MACRO GRID
    logic [             Rows-1:0]                  row_enable;
    logic [   RowSelectWidth-1:0]                  row_select;
    logic [   RowSelectWidth-1:0]                  row_select_q;  // output mux, one cycle behind
    logic [MacroAddressWidth-1:0]                  macro_address;
    logic [      PaddedWidth-1:0]                  write_data_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [             Rows-1:0][PaddedWidth-1:0] row_read_data;  // padding bits are never read
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_address = address[MacroAddressWidth-1:0];
    always_comb begin
      write_data_padded = '0;
      write_data_padded[WIDTH-1:0] = write_data;
    end

    if (Rows > 1) begin : g_row_select
      assign row_select = address[AddressWidth-1:MacroAddressWidth];
    end else begin : g_single_row
      assign row_select = '0;
    end

    always_comb begin
      for (int row = 0; row < Rows; row++) begin
        row_enable[row] = enable && row_select == RowSelectWidth'(unsigned'(row));
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        row_select_q <= row_select;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (UseDeep) begin : g_deep
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (row_read_data[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (row_read_data[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // OUTPUT MUX
    assign read_data = row_read_data[row_select_q][WIDTH-1:0];

  end else begin : g_unsupported

    $error("pac_ram_sp: no mapping for DEPTH %0d and WIDTH %0d", DEPTH, WIDTH);

  end

endmodule
