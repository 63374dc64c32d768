// Scheduler testbench top: copies waiting at a gate change that closes their class.

module tb_sched_closing;
  sched_bench #(
      .NAME    ("tb_sched_closing"),
      .SCENARIO(8)
  ) bench ();
endmodule
