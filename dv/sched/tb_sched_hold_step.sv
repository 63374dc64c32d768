// Scheduler testbench top: hold after steps that land just before a hold entry.
module tb_sched_hold_step;
  sched_bench #(
      .NAME    ("tb_sched_hold_step"),
      .SCENARIO(11),
      .N_LINE  (2),
      .N_GMII  (1)
  ) bench ();
endmodule
