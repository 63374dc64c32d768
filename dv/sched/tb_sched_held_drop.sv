// Scheduler testbench top: too-long copies while the statistics input is held (RR-14).
module tb_sched_held_drop;
  sched_bench #(
      .NAME    ("tb_sched_held_drop"),
      .SCENARIO(9)
  ) bench ();
endmodule
