// Egress testbench top, scenario express starts.

module tb_egress_express;
  egr_bench #(
      .NAME    ("tb_egress_express"),
      .SCENARIO(8)
  ) bench ();
endmodule
