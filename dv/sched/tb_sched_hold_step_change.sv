// Scheduler testbench top: hold after steps into the old list of a pending change.
module tb_sched_hold_step_change;
  sched_bench #(
      .NAME    ("tb_sched_hold_step_change"),
      .SCENARIO(12),
      .N_LINE  (2),
      .N_GMII  (1)
  ) bench ();
endmodule
