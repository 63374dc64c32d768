// Store test top.

module tb_store_congestion;
  store_bench #(
      .NAME    ("tb_store_congestion"),
      .SCENARIO(4)
  ) bench ();
endmodule
