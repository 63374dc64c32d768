// Egress testbench top, scenario resets.

module tb_egress_resets;
  egr_bench #(
      .NAME    ("tb_egress_resets"),
      .SCENARIO(1)
  ) bench ();
endmodule
