// Egress testbench top, scenario random.

module tb_egress_random;
  egr_bench #(
      .NAME    ("tb_egress_random"),
      .SCENARIO(0)
  ) bench ();
endmodule
