// Store test top.

module tb_store_rate65;
  store_bench #(
      .NAME    ("tb_store_rate65"),
      .SCENARIO(2)
  ) bench ();
endmodule
