// Scheduler testbench top: changes at the setup margin with long frames, and steps (CR-4).
module tb_sched_change;
  sched_bench #(
      .NAME    ("tb_sched_change"),
      .SCENARIO(7),
      .N_LINE  (2),
      .N_GMII  (1)
  ) bench ();
endmodule
