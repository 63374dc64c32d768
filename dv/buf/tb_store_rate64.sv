// Store test top.

module tb_store_rate64;
  store_bench #(
      .NAME    ("tb_store_rate64"),
      .SCENARIO(1)
  ) bench ();
endmodule
