// Assertions on the index stage.
module pac_index_stage_checker
  import pac_pkg::*;
#(
    parameter int BUCKET_ROWS = 4096,
    parameter int INDEX_DEPTH = 65536
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input pac_pass_t                             ks_pass_ix0,
    input logic                                  ks_update_select_ix0,
    // Only the index write fields of the command are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pac_update_t                           upd_command,
    /* verilator lint_on UNUSEDSIGNAL */
    input pac_pass_t                             ix_bm_pass_bk0,
    input logic                                  ix_update_select_bk0,
    input logic                                  read_ix0,
    input logic                                  write_ix0,
    input logic                                  enable_ix0,
    input logic        [$clog2(INDEX_DEPTH)-1:0] index_address_ix0
);

  localparam int Last = Ix0ToBk0 - 1;
  localparam int IndexRamAddrWidth = $clog2(INDEX_DEPTH);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW PIPELINE
  logic      [Ix0ToBk0-1:0] history_q;
  pac_pass_t [Ix0ToBk0-1:0] pass_q;
  pac_pass_t                sent_bk0;
  logic                     settled_bk0;
  logic                     first_bk0;
  logic                     chained_bk0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q[0] <= 1'b1;
      for (int stage = 1; stage < Ix0ToBk0; stage++) begin
        history_q[stage] <= history_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pass_q[0] <= ks_pass_ix0;
    for (int stage = 1; stage < Ix0ToBk0; stage++) begin
      pass_q[stage] <= pass_q[stage-1];
    end
  end

  assign settled_bk0 = history_q[Last];
  assign sent_bk0 = pass_q[Last];
  assign first_bk0 = ix_bm_pass_bk0.kind == PassFirst;
  assign chained_bk0 = first_bk0 && !ix_bm_pass_bk0.disabled && !ix_bm_pass_bk0.error
                    && !ix_bm_pass_bk0.skip;

  // INDEX RAM ACCESS
  a_no_read_on_write :
  assert property (!(read_ix0 && write_ix0))
  else $error("index read and write in one cycle");

  a_read_in_range :
  assert property (read_ix0 |-> int'(ks_pass_ix0.index_address) < INDEX_DEPTH)
  else $error("index read at %h beyond INDEX_DEPTH", ks_pass_ix0.index_address);

  a_write_in_range :
  assert property (write_ix0 |-> int'(upd_command.index_address) < INDEX_DEPTH)
  else $error("index write at %h beyond INDEX_DEPTH", upd_command.index_address);

  a_write_known :
  assert property (write_ix0 |-> !$isunknown({upd_command.index_address, upd_command.index_entry}))
  else $error("index write with unknown address or entry");

  // RAM PINS
  // The address selects have no reset, so they can differ from the kind until the first edge
  a_write_enabled :
  assert property (write_ix0 |-> enable_ix0)
  else $error("index write pin high with the enable low");

  a_write_address :
  assert property (write_ix0
                   |-> index_address_ix0 == upd_command.index_address[IndexRamAddrWidth-1:0])
  else
    $error("index write at %h, command address %h", index_address_ix0, upd_command.index_address);

  a_input_select :
  assert property (history_q[0] |-> ks_update_select_ix0 == (ks_pass_ix0.kind == PassUpdate))
  else $error("ks_update_select_ix0 %b with slot kind %0d", ks_update_select_ix0, ks_pass_ix0.kind);

  a_output_select :
  assert property (history_q[0] |-> ix_update_select_bk0 == (ix_bm_pass_bk0.kind == PassUpdate))
  else
    $error("ix_update_select_bk0 %b with slot kind %0d", ix_update_select_bk0, ix_bm_pass_bk0.kind);

  // SLOT FLOW
  a_kind_known :
  assert property (!$isunknown(ix_bm_pass_bk0.kind))
  else $error("ix_bm_pass_bk0.kind unknown");

  a_kind_latency :
  assert property (settled_bk0 |-> ix_bm_pass_bk0.kind == sent_bk0.kind)
  else $error("ix_bm_pass_bk0.kind does not follow ks_pass_ix0 by %0d cycles", Ix0ToBk0);

  a_other_unchanged :
  assert property (settled_bk0 && (ix_bm_pass_bk0.kind == PassNext
                                   || ix_bm_pass_bk0.kind == PassUpdate)
                   |-> ix_bm_pass_bk0 == sent_bk0)
  else $error("next pass or update marker changed in the index stage");

  // FIRST PASS OUTCOME
  a_one_outcome :
  assert property (first_bk0 |-> $onehot0(
      {ix_bm_pass_bk0.disabled, ix_bm_pass_bk0.error, ix_bm_pass_bk0.skip}
  ))
  else $error("first pass with more than one of disabled, error and skip");

  a_chain_in_range :
  assert property (chained_bk0 |-> int'(ix_bm_pass_bk0.chain.row)
                                   + int'(ix_bm_pass_bk0.chain.rows_left) < BUCKET_ROWS)
  else
    $error(
        "chain from row %0d with %0d rows left runs past BUCKET_ROWS",
        ix_bm_pass_bk0.chain.row,
        ix_bm_pass_bk0.chain.rows_left
    );

endmodule

bind pac_index_stage pac_index_stage_checker #(
    .BUCKET_ROWS(BUCKET_ROWS),
    .INDEX_DEPTH(INDEX_DEPTH)
) u_checker (.*);
