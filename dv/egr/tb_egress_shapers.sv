// Egress testbench top, scenario shapers.

module tb_egress_shapers;
  egr_bench #(
      .NAME    ("tb_egress_shapers"),
      .SCENARIO(2)
  ) bench ();
endmodule
