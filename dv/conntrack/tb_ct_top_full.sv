module tb_ct_top_full;
  import pac_ct_tb_pkg::*;

  tb_ct_top #(.ROWS_PER_WAY(RowsDefault)) u_bench ();

endmodule
