// Store test top.

module tb_store_arbiter;
  store_bench #(
      .NAME    ("tb_store_arbiter"),
      .SCENARIO(8)
  ) bench ();
endmodule
