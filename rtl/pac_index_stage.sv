// Index RAM access and chain bounds check.
module pac_index_stage
  import pac_pkg::*;
#(
    parameter int BUCKET_ROWS = 4096,
    parameter int INDEX_DEPTH = 65536
) (
    input  logic        clk,
    input  logic        rst_n,
    input  pac_pass_t   ks_pass_ix0,
    input  logic        ks_update_select_ix0,
    // Only the index write fields of the command are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pac_update_t upd_command,
    /* verilator lint_on UNUSEDSIGNAL */
    output pac_pass_t   ix_bm_pass_bk0,
    output logic        ix_update_select_bk0
);

  localparam int IndexRamAddrWidth = $clog2(INDEX_DEPTH);
  localparam int ChainEndWidth = RowWidth + 1;
  localparam logic [ChainEndWidth-1:0] ChainEndMax = ChainEndWidth'(BUCKET_ROWS);
  localparam logic [ChainWidth-1:0] LengthMax = ChainWidth'(MaxChain);

  // IX0 INDEX ACCESS
  logic                                     read_ix0;
  logic                                     write_ix0;
  logic                                     enable_ix0;
  logic             [IndexRamAddrWidth-1:0] index_address_ix0;
  pac_index_entry_t                         index_entry_ix1;

  // A reset can clear the slot kind just before an edge. The write pin and the address
  // select come from the key select's flop without reset and the held command, so a write
  // under way when reset asserts lands whole at its own address.
  assign read_ix0 = ks_pass_ix0.kind == PassFirst && !ks_pass_ix0.disabled && !ks_pass_ix0.error;
  assign write_ix0 = ks_update_select_ix0 && upd_command.opcode == OpIndexWrite;
  assign enable_ix0 = read_ix0 || write_ix0;
  assign index_address_ix0 = ks_update_select_ix0
                           ? upd_command.index_address[IndexRamAddrWidth-1:0]
                           : ks_pass_ix0.index_address[IndexRamAddrWidth-1:0];

  pac_ram_sp #(
      .DEPTH(INDEX_DEPTH),
      .WIDTH(IndexEntryWidth)
  ) u_index_ram (
      .clk       (clk),
      .enable    (enable_ix0),
      .write     (write_ix0),
      .address   (index_address_ix0),
      .write_data(upd_command.index_entry),
      .read_data (index_entry_ix1)
  );

  // IX1 REGISTERS
  pac_pass_kind_e kind_ix1;
  pac_pass_t      pass_ix1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_ix1 <= PassNone;
    end else begin
      kind_ix1 <= ks_pass_ix0.kind;
    end
  end

  always_ff @(posedge clk) begin
    if (ks_pass_ix0.kind != PassNone) begin
      pass_ix1 <= ks_pass_ix0;
    end
  end

  // IX1 CHAIN CHECK
  // Written with operators rather than branches on the entry, so an unwritten
  // entry (X in simulation) shows up in skip and error.
  logic                          read_ix1;
  logic      [ChainEndWidth-1:0] chain_end_ix1;
  logic                          chain_bad_ix1;
  pac_pass_t                     pass_next_ix1;

  assign read_ix1 = kind_ix1 == PassFirst && !pass_ix1.disabled && !pass_ix1.error;
  assign chain_end_ix1 = ChainEndWidth'(index_entry_ix1.pointer)
                       + ChainEndWidth'(index_entry_ix1.length);
  assign chain_bad_ix1 = index_entry_ix1.length == '0
                      || index_entry_ix1.length > LengthMax
                      || chain_end_ix1 > ChainEndMax;

  always_comb begin
    pass_next_ix1 = pass_ix1;
    if (read_ix1) begin
      pass_next_ix1.skip = !index_entry_ix1.valid;
      pass_next_ix1.error = index_entry_ix1.valid && chain_bad_ix1;
      pass_next_ix1.chain.row = index_entry_ix1.pointer;
      pass_next_ix1.chain.rows_left = RowsLeftWidth'(index_entry_ix1.length - 1'b1);
    end
  end

  // BK0 OUTPUT REGISTERS
  pac_pass_kind_e kind_bk0;
  pac_pass_t      pass_bk0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_bk0 <= PassNone;
    end else begin
      kind_bk0 <= kind_ix1;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_ix1 != PassNone) begin
      pass_bk0 <= pass_next_ix1;
    end
  end

  // The bank address select has no reset, because a reset in mid-cycle must not move the
  // address of a row write. It is loaded every cycle and is known one edge into reset.
  always_ff @(posedge clk) begin
    ix_update_select_bk0 <= kind_ix1 == PassUpdate;
  end

  always_comb begin
    ix_bm_pass_bk0 = pass_bk0;
    ix_bm_pass_bk0.kind = kind_bk0;
  end

endmodule
