// Store test top.

module tb_store_core_reset;
  store_bench #(
      .NAME    ("tb_store_core_reset"),
      .SCENARIO(6)
  ) bench ();
endmodule
