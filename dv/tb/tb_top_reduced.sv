module tb_top_reduced;

  tb_top #(
      .BUCKET_ROWS(512),
      .INDEX_DEPTH(8192)
  ) u_bench ();

endmodule
