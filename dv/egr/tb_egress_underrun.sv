// Egress testbench top, scenario underrun.

module tb_egress_underrun;
  egr_bench #(
      .NAME    ("tb_egress_underrun"),
      .SCENARIO(3)
  ) bench ();
endmodule
