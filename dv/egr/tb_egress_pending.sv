// Egress testbench top, scenario pending.

module tb_egress_pending;
  egr_bench #(
      .NAME    ("tb_egress_pending"),
      .SCENARIO(4)
  ) bench ();
endmodule
