// Egress testbench top, scenario tx resets of several ports at once.

module tb_egress_resets_multi;
  egr_bench #(
      .NAME    ("tb_egress_resets_multi"),
      .SCENARIO(7)
  ) bench ();
endmodule
