// Store test top at the drive bridge's sizes.

module tb_store_bridge;
  store_bench #(
      .NAME        ("tb_store_bridge"),
      .SCENARIO    (0),
      .N_LINE_PORTS(2),
      .N_GMII      (2),
      .N_CELLS     (512),
      .N_QENTRIES  (512)
  ) bench ();
endmodule
