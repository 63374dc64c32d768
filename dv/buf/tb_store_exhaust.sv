// Store test top.

module tb_store_exhaust;
  store_bench #(
      .NAME    ("tb_store_exhaust"),
      .SCENARIO(7)
  ) bench ();
endmodule
