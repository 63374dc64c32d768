// Store test top.

module tb_store_pool;
  store_bench #(
      .NAME    ("tb_store_pool"),
      .SCENARIO(9)
  ) bench ();
endmodule
