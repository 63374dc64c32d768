// Store test top.

module tb_store_entries;
  store_bench #(
      .NAME    ("tb_store_entries"),
      .SCENARIO(5)
  ) bench ();
endmodule
