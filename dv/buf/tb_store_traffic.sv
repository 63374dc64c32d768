// Store test top.

module tb_store_traffic;
  store_bench #(
      .NAME    ("tb_store_traffic"),
      .SCENARIO(0)
  ) bench ();
endmodule
