// Store test top.

module tb_store_rate1518;
  store_bench #(
      .NAME    ("tb_store_rate1518"),
      .SCENARIO(3)
  ) bench ();
endmodule
